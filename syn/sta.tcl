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
set joined [expr {[info exists ::env(ABD_NETLIST)] && $::env(ABD_NETLIST) ne ""}]
if {$joined} {
  read_verilog $::env(ABD_NETLIST)
} else {
  read_verilog $results/1_2_yosys.v
}
link_design $unit
read_sdc $results/1_2_yosys.sdc

# rst_n fans out to thousands of flops with no buffer tree before placement,
# so its paths are left to the layout runs
set_false_path -from [get_ports rst_n]

# One path in one line, with its logic depth in cells. A path from a flop
# also lists the clock pins ahead of it, so it starts at the last clock pin.
proc path_line {label path_end} {
  if {$path_end eq ""} {
    return "sta: $label none"
  }
  set pins [lreverse [[$path_end path] pins]]
  set start [get_full_name [lindex $pins 0]]
  set start_cell ""
  set depth 0
  foreach pin $pins {
    if {[get_property $pin is_register_clock]} {
      set start_cell [get_full_name [$pin instance]]
      set start $start_cell
      set depth 0
      continue
    }
    if {[$pin is_top_level_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    if {[get_full_name [$pin instance]] ne $start_cell} {
      incr depth
    }
  }
  return [format "sta: %s %.1f ps from %s to %s, depth %d" $label \
    [expr {[$path_end slack] * 1e12}] $start \
    [get_full_name [lindex $pins end]] $depth]
}

# Cell, flop and macro counts, in total and per top-level instance. A leaf
# cell with no Liberty view is a module that no netlist defined, which
# OpenSTA would otherwise keep as an empty black box.
proc cell_count_lines {} {
  set cells 0
  set flops 0
  array set macros {}
  array set unit_cells {}
  array set unit_flops {}
  set black_boxes {}
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    set name [get_full_name $cell]
    if {[get_property $cell liberty_cell] eq "NULL"} {
      lappend black_boxes "$name ([get_property $cell ref_name])"
      continue
    }
    set top [lindex [split $name /] 0]
    incr cells
    incr unit_cells($top)
    set ref [get_property $cell ref_name]
    if {[string match DFF* $ref]} {
      incr flops
      incr unit_flops($top)
    } elseif {[string match fake* $ref]} {
      incr macros($ref)
    }
  }
  set macro_list {}
  foreach ref [lsort [array names macros]] {
    lappend macro_list "$macros($ref) $ref"
  }
  set lines [list "sta: cells $cells flops $flops macros [join $macro_list {, }]"]
  foreach black_box $black_boxes {
    lappend lines "sta: black box $black_box"
  }
  if {$::joined} {
    foreach inst [get_cells -filter "is_hierarchical == 1" *] {
      set top [get_full_name $inst]
      set count 0
      set flop_count 0
      if {[info exists unit_cells($top)]} {
        set count $unit_cells($top)
      }
      if {[info exists unit_flops($top)]} {
        set flop_count $unit_flops($top)
      }
      lappend lines "sta: unit $top [get_property $inst ref_name] cells $count flops $flop_count"
    }
  }
  return [list $lines [llength $black_boxes]]
}

# Ports without delays, endpoints without a clock
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_clock

# Summary
lassign [cell_count_lines] count_lines black_box_count
puts [join $count_lines \n]
if {$black_box_count > 0} {
  puts "sta: $black_box_count instances of modules with no netlist"
  exit 1
}
puts [path_line "worst setup" [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]]

# Worst path that leaves one unit and enters another
if {$joined} {
  set units [get_cells -filter "is_hierarchical == 1" *]
  set unit_outputs [get_pins -of_objects $units -filter "direction == output"]
  set unit_inputs [get_pins -of_objects $units -filter "direction == input"]
  set crossing [lindex [find_timing_paths -path_delay max -through $unit_outputs \
    -through $unit_inputs -group_path_count 1] 0]
  puts [path_line "worst crossing setup" $crossing]
  if {$crossing ne ""} {
    report_checks -path_delay max -through $unit_outputs -through $unit_inputs \
      -fields {fanout cap slew} -digits 1
  }
}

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
