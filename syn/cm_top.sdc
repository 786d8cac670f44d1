create_clock -name clk -period 2713 [get_ports clk]

# PORT BUDGETS
# ASAP7 libraries count time in ps and capacitance in fF.
set clk_period 2713
set input_max [expr {0.30 * $clk_period}]
set input_min 40
set output_max [expr {0.30 * $clk_period}]
set output_min -20

set clock_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# EXCEPTIONS
# rst_n is asserted asynchronously and its release is retimed by the reset
# synchronizer, so the port itself has no cycle relation to clk. The
# synchronized reset is still timed to every register by recovery and removal.
set_false_path -from [get_ports rst_n]
