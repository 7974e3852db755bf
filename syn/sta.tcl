# Pre-layout timing of a synthesized block at the slow corner, run from the
# block's work directory

# Output pins with timing groups in the SIMPLE library
suppress_msg 1212

set flow_home $::env(FLOW_HOME)
set unit $::env(ABD_UNIT)
set lib_dir $flow_home/platforms/asap7/lib/NLDM
set results results/asap7/$unit/base

# Slow corner libraries
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
               SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach lib [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $lib
}

# The whole adapter comes as one file joined from the unit netlists
if {[info exists ::env(ABD_NETLIST)] && $::env(ABD_NETLIST) ne ""} {
  read_verilog $::env(ABD_NETLIST)
} else {
  read_verilog $results/1_2_yosys.v
}
link_design $unit
read_sdc $results/1_2_yosys.sdc

# rst_n fans out to thousands of flops with no buffer tree before placement,
# so its paths are left to the layout runs
set_false_path -from [get_ports rst_n]

# Give every clock sink the expected insertion delay that the port budgets
# assume (latency_slow in abd.sdc), so that port paths are timed as they
# will be after CTS
set clock_sinks [get_pins -of_objects [get_nets clk] -filter "direction == input"]
set_clock_latency 600 $clock_sinks

# Worst setup path in one line, with its logic depth in cells
proc worst_path_line {} {
  set path_end [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
  if {$path_end eq ""} {
    return "sta: no constrained path"
  }
  set pins [lreverse [[$path_end path] pins]]
  set start [lindex $pins 0]
  set start_cell ""
  if {![$start is_top_level_port]} {
    set start_cell [get_full_name [$start instance]]
  }
  set depth 0
  foreach pin $pins {
    if {[$pin is_top_level_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    if {[get_full_name [$pin instance]] ne $start_cell} {
      incr depth
    }
  }
  return [format "sta: worst setup %.1f ps from %s to %s, depth %d" \
    [expr {[$path_end slack] * 1e12}] [get_full_name $start] \
    [get_full_name [lindex $pins end]] $depth]
}

# Cell, flop and macro counts
proc cell_count_line {} {
  set cells 0
  set flops 0
  array set macros {}
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    incr cells
    set ref [get_property $cell ref_name]
    if {[string match DFF* $ref]} {
      incr flops
    } elseif {[string match fake* $ref]} {
      incr macros($ref)
    }
  }
  set macro_list {}
  foreach ref [lsort [array names macros]] {
    lappend macro_list "$macros($ref) $ref"
  }
  return "sta: cells $cells flops $flops macros [join $macro_list {, }]"
}

# Ports without delays, endpoints without a clock
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_clock

# Summary
puts [cell_count_line]
puts [worst_path_line]
report_units
report_tns
report_wns
report_worst_slack -max
report_checks -path_delay max -format end -group_path_count 40 \
  -endpoint_path_count 1 -unique_paths_to_endpoint

# Worst paths in full
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} \
  -digits 1

# Every failing endpoint, for the per-unit count
report_checks -path_delay max -format end -group_path_count 1000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0 > violators.rpt
