# Port delays count from the registers of the neighbouring units, which hang on the same clock
# tree. The virtual clock of the port budgets takes on the latency of this block's tree at every
# step from here on, and keeps it in the database.
align_virtual_clocks -follow
