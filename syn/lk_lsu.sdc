# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries.

# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# The port budget is measured from the core's own registers, which share our clock tree, so it
# is given on a virtual clock of the same period rather than on the clock at its source.
create_clock -name clk_core -period $clock_period

# UNCERTAINTY
# Setup keeps 50 ps for the jitter and the skew that the clock tree leaves behind.
set_clock_uncertainty -setup 50 [all_clocks]
# Hold keeps 10 ps for the skew between neighbouring flops.
set_clock_uncertainty -hold 10 [all_clocks]

# PORT BUDGET
# The core spends the first 40% of the cycle on its side of every input, and its receiving logic
# needs the last 40% of every output, so our outputs are due at 60%. A route from an input to an
# output is then left a fifth of the period. The minimum input delay is a hold requirement on the
# core, which the interface specification states. It is about 100 ps more than the delay of one
# flop at the fast corner, so the core can't meet it with a flop alone.
set input_max [expr {0.40 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]
set output_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_core -max $input_max $data_inputs
set_input_delay -clock clk_core -min $input_min $data_inputs
set_output_delay -clock clk_core -max $output_max [all_outputs]
set_output_delay -clock clk_core -min $output_min [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# The port is asynchronous only where it feeds the synchronizer, in the whole block. In a unit
# layout rst_n is the synchronized reset and takes the port budget of every other input.
set reset_sync [get_cells -quiet -hierarchical u_reset_sync*]
if {[llength $reset_sync] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync
}

# Synthesis times no recovery or removal check, and until placement has buffered the reset net
# recovery misses by far. The layout takes this exception back before the clock tree, so that its
# repair, the router and sign-off time recovery and removal.
set_false_path -to [all_registers -async_pins]
