# 360 MHz core clock; ASAP7 libraries are in picoseconds
set clk_period 2777.8
set io_max [expr {0.30 * $clk_period}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk_i]

# Port delays refer to a virtual clock of the same period, so they count from
# the clock at the registers. The core faces neighbours on the same clock tree,
# and a port delay from the clock source would ask for hold buffers on every
# registered input.
create_clock -name clk_io -period $clk_period

# Hold is checked on the propagated clock tree, where skew is computed, so its
# uncertainty is only a margin for jitter. Setup keeps room for the tree and
# the wires that synthesis cannot see.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

set_input_delay -max $io_max -clock clk_io [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_io [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# the same constraints serve the core and the modules synthesized alone, so the
# asynchronous inputs are looked up quietly and left out where a module lacks them

# the resets are asserted asynchronously and released through synchronizers
set reset_ports [get_ports -quiet {rst_ni dbg_rst_ni}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# interrupt inputs are asynchronous and pass two-flop synchronizers
set irq_ports [get_ports -quiet irq_i*]
if {[llength $irq_ports] > 0} {
  set_false_path -from $irq_ports
}
