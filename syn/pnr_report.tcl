# Rancocas-LBIST layout figures

source $::env(SCRIPTS_DIR)/load.tcl
package require json

# Load the routed design with its extracted parasitics
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  puts "rlb: missing $spef"
  exit 1
}
read_spef $spef
set_propagated_clock [get_clocks clk]

set failures {}
set out [open $::env(REPORTS_DIR)/6_rlb_layout.rpt w]

# Read one metric from a stage's metrics file
proc stage_metric { stage key } {
  set path $::env(LOG_DIR)/$stage.json
  if { ![file exists $path] } {
    return ""
  }
  set channel [open $path r]
  set metrics [json::json2dict [read $channel]]
  close $channel
  if { ![dict exists $metrics $key] } {
    return ""
  }
  return [dict get $metrics $key]
}

# Count the cells and the area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master getType] == "CORE" } {
    incr cells
  }
}
puts $out "standard_cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area_um2 %.1f" [expr {[rsz::design_area] * 1e12}]]
puts $out [format "die_area_um2 %.1f" $die_area]

# Count the signal nets without a route
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
if { $unrouted > 0 } {
  lappend failures "$unrouted unrouted nets"
}

# Take the router's violation count from its metrics
set drc [stage_metric 5_2_route detailedroute__route__drc_errors]
if { $drc == "" } {
  puts $out "route_drc_errors missing"
  lappend failures "no violation count in the detailed-route metrics"
} else {
  puts $out "route_drc_errors $drc"
  if { $drc > 0 } {
    lappend failures "$drc router DRC violations"
  }
}

# Time setup at both corners and hold at both corners
foreach corner {WC BC} {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $out [format "setup_wns_${corner}_ps %.1f" $setup]
  puts $out [format "setup_tns_${corner}_ps %.1f" [sta::total_negative_slack -corner $corner -max]]
  puts $out [format "hold_wns_${corner}_ps %.1f" $hold]
  if { $setup < 0 } {
    lappend failures "setup slack $setup ps at $corner"
  }
  if { $hold < 0 } {
    lappend failures "hold slack $hold ps at $corner"
  }
}
# Measure the routed clock tree against the skew allowance of the port constraints
set allowance ""
set sdc_channel [open $::env(SDC_FILE) r]
regexp -line {^set tree_skew ([0-9.]+)} [read $sdc_channel] -> allowance
close $sdc_channel
if { $allowance == "" } {
  puts $out "clock_skew_allowance_ps missing"
  lappend failures "no tree_skew allowance in $::env(SDC_FILE)"
} else {
  puts $out "clock_skew_allowance_ps $allowance"
}
foreach corner {WC BC} {
  sta::redirect_string_begin
  report_clock_skew -corner $corner -digits 1
  set text [sta::redirect_string_end]
  if { ![regexp -line {^\s*(-?[0-9.]+) setup skew} $text -> skew] } {
    puts $out "clock_skew_${corner}_ps missing"
    lappend failures "no clock skew at $corner"
    continue
  }
  puts $out "clock_skew_${corner}_ps $skew"
  if { $allowance != "" && $skew > $allowance } {
    lappend failures "clock skew $skew ps at $corner above the allowance of $allowance ps"
  }
}
close $out

# Keep the worst paths for reading
set path_file $::env(REPORTS_DIR)/6_rlb_layout_paths.rpt
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $path_file
report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 >> $path_file

if { [llength $failures] > 0 } {
  puts "rlb: layout fails: [join $failures {, }]"
  exit 1
}
puts "rlb: layout passes"
