# CLOCKS
# ASAP7 libraries count time in ps and capacitance in fF.
set clk_period 2713
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets count from the registers of the neighbouring logic, which sit on the same
# clock tree. They are given on a virtual clock of the same period, whose latency the
# router aligns with the tree of this block.
create_clock -name clk_neighbour -period $clk_period

# PORT BUDGETS
# The neighbour's logic takes 30% of the period on either side. The earliest input is a
# neighbour's flop clock-to-q at the fast corner, and an output must hold for a
# neighbour's flop hold time.
set input_max [expr {0.30 * $clk_period}]
set input_min 35
set output_max [expr {0.30 * $clk_period}]
set output_min -20

set clock_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -clock clk_neighbour -max $input_max $data_inputs
set_input_delay -clock clk_neighbour -min $input_min $data_inputs
set_output_delay -clock clk_neighbour -max $output_max [all_outputs]
set_output_delay -clock clk_neighbour -min $output_min [all_outputs]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# EXCEPTIONS
# The rst_n port of cm_top is asserted asynchronously and its release is retimed by the
# reset synchronizer, so it has no cycle relation to clk. The synchronized reset is still
# timed to every register by recovery and removal. Inside the chip a unit's rst_n comes
# from that synchronizer's register, so a unit laid out or synthesized alone times it like
# any other input.
if {![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) eq "cm_top"} {
  set_false_path -from [get_ports rst_n]
}
