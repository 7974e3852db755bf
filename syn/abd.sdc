# Abha-D2D timing constraints (ASAP7 works in picoseconds)

# Adapter clock, 333 MHz
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
# Every port faces a flop of a neighbouring block on the same clock tree, and
# we model that flop as clocked exactly when our reference flop is. The port
# delays are therefore given against the clock at that flop (-reference_pin),
# so after CTS they move with the real insertion delay of this block's tree
# instead of an assumed one. Before CTS the clock is ideal and the reference
# adds nothing. The far side of each port gets 30% of the cycle, and the
# minimum values model a neighbouring flop with 40 ps clock-to-output and a
# 20 ps hold requirement.
set io_budget [expr {$clock_period * 0.3}]
set data_inputs [all_inputs -no_clocks]
set flops [get_cells -quiet -hierarchical -filter "ref_name =~ DFF*"]
set reference {}
if {[llength $flops] > 0} {
  set reference_flop [get_pins -of_objects [lindex $flops 0] -filter "name == CLK"]
  set reference [list -reference_pin $reference_flop]
}

set_input_delay -max $io_budget -clock clk {*}$reference $data_inputs
set_input_delay -min 40 -clock clk {*}$reference $data_inputs
set_output_delay -max $io_budget -clock clk {*}$reference [all_outputs]
set_output_delay -min -20 -clock clk {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The sideband receive bit is asynchronous and enters through the
# synchronizer wrapper, so it has no timing relation to clk.
if {[llength [get_ports -quiet sb_rx]] > 0} {
  set_false_path -from [get_ports sb_rx]
}
