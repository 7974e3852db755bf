# Abha-D2D timing constraints (ASAP7 works in picoseconds)

# Adapter clock, 333 MHz
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Expected insertion delay of a unit clock tree, 600 ps at the slow corner
# and 350 ps at the fast one. The port delays below contain it, because the
# flops on the far side of every port hang on the same tree. Setup and input
# hold are worst at the slow corner and output hold at the fast one, so each
# delay uses the latency of its own worst corner.
#
# Before CTS the clock is ideal with no latency, so input paths look 600 ps
# tighter and output paths 600 ps looser than they are. The tools drop
# -network_latency_included when they rewrite this file, so we cannot use it
# to correct that.
set latency_slow 600
set latency_fast 350

# Port budgets
# The far side of each synchronous port gets 30% of the cycle. The minimum
# values model a neighbouring flop with 40 ps clock-to-output and a 20 ps
# hold requirement.
set io_budget [expr {$clock_period * 0.3}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -max [expr {$latency_slow + $io_budget}] -clock clk $data_inputs
set_input_delay -min [expr {$latency_slow + 40}] -clock clk $data_inputs
set_output_delay -max [expr {$io_budget - $latency_slow}] -clock clk [all_outputs]
set_output_delay -min [expr {-$latency_fast - 20}] -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The sideband receive bit is asynchronous and enters through the
# synchronizer wrapper, so it has no timing relation to clk.
if {[llength [get_ports -quiet sb_rx]] > 0} {
  set_false_path -from [get_ports sb_rx]
}
