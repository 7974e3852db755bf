# Layout sign-off of one block: every net routed, no router DRC violation,
# and no negative setup or hold slack at either corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set failures 0

# Extracted parasitics
# Without them the slacks below would come from placement estimates, so a
# missing or unreadable SPEF fails the sign-off.
set spef $::env(RESULTS_DIR)/6_final.spef
if {[catch {read_spef $spef} message]} {
  puts "signoff: parasitics unreadable: $spef ($message)"
  incr failures
  estimate_parasitics -placement
}

# Routed nets
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr open_nets
  }
}
puts "signoff: unrouted nets $open_nets"
if {$open_nets > 0} {
  incr failures
}

# Router DRC
# A missing or unreadable report is a failure, never a zero count
set drc_count 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[catch {set handle [open $drc_file r]; set drc_text [read $handle]; close $handle} message]} {
  puts "signoff: router DRC report unreadable: $drc_file ($message)"
  incr failures
} else {
  foreach line [split $drc_text "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc_count
    }
  }
  puts "signoff: router DRC violations $drc_count"
  if {$drc_count > 0} {
    incr failures
  }
}

# Size and insertion delay of the real clock tree, for the layout table
report_design_area
set instances 0
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  incr instances
  if {[lsearch -exact {CORE_SPACER CORE_WELLTAP} [[$inst getMaster] getType]] < 0} {
    incr cells
  }
}
puts "signoff: instances $instances, cells $cells without filler, decap and tap cells"

# The port delays of the SDC are given against the clock at one reference
# flop, so the spread of the tree around that flop is what the port budgets
# do not see. We print both for each corner.
set reference_pin ""
set sdc_file $::env(RESULTS_DIR)/6_final.sdc
if {![catch {open $sdc_file r} handle]} {
  regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} [read $handle] -> reference_pin
  close $handle
}
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 1
  set latency_report [sta::redirect_string_end]
  puts $latency_report
  set tree "unknown"
  if {[regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $latency_report -> early late]} {
    set tree "$early to $late ps"
  }
  set reference "none"
  if {$reference_pin ne ""} {
    sta::redirect_string_begin
    report_arrival -scene $corner -digits 1 [get_pins $reference_pin]
    set arrival_report [sta::redirect_string_end]
    if {[regexp {\^\) r (-?[0-9.]+):(-?[0-9.]+)} $arrival_report -> early late]} {
      set reference "$early to $late ps at $reference_pin"
    }
  }
  puts "signoff: corner $corner clock latency $tree, reference flop $reference"
}

# Slack per corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts [format "signoff: corner %s setup %.1f ps hold %.1f ps" $corner $setup $hold]
  if {$setup < 0 || $hold < 0} {
    incr failures
  }

  # A corner without a constrained path reports an infinite slack
  if {$setup > 1e6 || $hold > 1e6} {
    puts "signoff: corner $corner has no constrained path"
    incr failures
  }
}

if {$failures > 0} {
  puts "signoff: FAIL"
  exit 1
}
puts "signoff: PASS"
