# 360 MHz core clock; ASAP7 libraries are in picoseconds
set clk_period 2780
set io_max [expr {0.30 * $clk_period}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [remove_from_collection [all_inputs] [get_ports {clk_i rst_ni dbg_rst_ni irq_i*}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# the resets are asserted asynchronously and released through synchronizers
set_false_path -from [get_ports {rst_ni dbg_rst_ni}]
# interrupt inputs are asynchronous and pass two-flop synchronizers
set_false_path -from [get_ports irq_i*]
