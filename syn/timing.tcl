# Rancocas-LBIST timing after synthesis

source $::env(SCRIPTS_DIR)/load.tcl

# Load the synthesized netlist, or a placed design with estimated wires
set stage_odb [expr {[info exists ::env(RLB_TIMING_ODB)] ? $::env(RLB_TIMING_ODB) : "1_synth.odb"}]
load_design $stage_odb 1_synth.sdc
if { $stage_odb != "1_synth.odb" } {
  estimate_parasitics -placement
}

set report_stem [file rootname $stage_odb]
set report_file $::env(REPORTS_DIR)/${report_stem}_timing.rpt
set path_file $::env(REPORTS_DIR)/${report_stem}_paths.rpt
set worst_count 10
set search_count 20000

# Name the unit of an instance path, or return the empty string outside a unit
# A unit of a memory or host generate block takes the block's index as a suffix,
# and the units inside a host wrapper take their own names.
proc unit_of_name { name } {
  if { [regexp {^\\?(u_[a-z_]+)[./]} $name match unit] } {
    return $unit
  }
  if { [regexp {^\\?g_host\[([0-9]+)\][./]u_host[./](u_[a-z_]+)[./]} $name match index unit] } {
    return "${unit}_$index"
  }
  if { [regexp {^\\?g_(mem|host)\[([0-9]+)\][./](u_[a-z_]+)[./]} $name match kind index unit] } {
    return "${unit}_$index"
  }
  return ""
}

# Name the unit of a pin from its instance path
proc unit_of { pin } {
  set name [get_full_name $pin]
  set unit [unit_of_name $name]
  if { $unit != "" } {
    return $unit
  }
  if { [regexp {^[a-z_]+(\[[0-9]+\])?$} $name] } {
    return port
  }
  return top
}

# Find the startpoint of a path
# A path lists its pins from the endpoint back to the clock port, so a path
# from a flop ends with the ideal clock port and the flop's clock pin.
proc path_start { path_end } {
  set pins [[$path_end path] pins]
  set start [lindex $pins end]
  if { [$start is_top_level_port] && [get_full_name $start] == "clk" } {
    set start [lindex $pins end-1]
  }
  return $start
}

# Count the cells on a path, not counting its start flop
proc logic_depth { path_end } {
  set depth 0
  foreach pin [[$path_end path] pins] {
    if { ![$pin is_top_level_port] && [$pin is_driver] } {
      incr depth
    }
  }
  if { ![[path_start $path_end] is_top_level_port] } {
    incr depth -1
  }
  return $depth
}

# Name a bus rather than one of its bits
proc bus_name { pin } {
  regsub -all {\[[0-9]+\]} [get_full_name $pin] {[*]} name
  regsub {/[A-Z]+$} $name {} name
  return $name
}

# Write one table row for the worst path of each start and end bus
proc path_table { channel path_ends rows } {
  puts $channel [format "%-4s %9s %6s %-16s %-16s %s" rank slack depth start_unit end_unit \
    "start -> end (worst bit)"]
  set seen {}
  set rank 1
  foreach path_end $path_ends {
    set start [path_start $path_end]
    set end [$path_end pin]
    set class "[bus_name $start] [bus_name $end]"
    if { [lsearch -exact $seen $class] >= 0 } {
      continue
    }
    lappend seen $class
    puts $channel [format "%-4d %9.1f %6d %-16s %-16s %s -> %s" $rank \
      [sta::time_sta_ui [$path_end slack]] [logic_depth $path_end] \
      [unit_of $start] [unit_of $end] [get_full_name $start] [get_full_name $end]]
    incr rank
    if { $rank > $rows } {
      break
    }
  }
}

set out [open $report_file w]

# Summarize the netlist
# The macros have setup and hold checks, so all_registers lists them too.
set macro_filter {ref_name =~ fakeram*}
set macros [get_cells -filter $macro_filter *]
set flop_cells {}
foreach register [all_registers -cells] {
  if { [lsearch -exact $macros $register] < 0 } {
    lappend flop_cells $register
  }
}
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set macro_area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    set macro_area [expr {$macro_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  }
}
set area [expr {[rsz::design_area] * 1e12}]
puts $out "cells [llength [get_cells *]]"
puts $out "standard_cells [expr {[llength [get_cells *]] - [llength $macros]}]"
puts $out "macros [llength $macros]"
puts $out "flops [llength $flop_cells]"
puts $out [format "area_um2 %.1f" $area]
puts $out [format "standard_cell_area_um2 %.1f" [expr {$area - $macro_area}]]
puts $out [format "macro_area_um2 %.1f" $macro_area]

# Count the flops of each unit
set unit_flops [dict create]
foreach flop $flop_cells {
  set unit [unit_of_name [get_full_name $flop]]
  if { $unit == "" } {
    set unit top
  }
  dict incr unit_flops $unit
}
foreach unit [lsort [dict keys $unit_flops]] {
  puts $out "flops_$unit [dict get $unit_flops $unit]"
}

# Setup at the slow corner
# Path ends are freed by the next search, so each table is written at once.
puts "rlb: setup at the slow corner"
puts $out [format "setup_wns_WC_ps %.1f" [sta::worst_slack -corner WC -max]]
puts $out [format "setup_tns_WC_ps %.1f" [sta::total_negative_slack -corner WC -max]]
puts $out [format "setup_failing_endpoints_WC %d" [llength [find_timing_paths -path_delay max \
  -corner WC -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]]

# Hold at the fast corner
# Hold at a port includes the skew allowance of the constraints, which the
# layout's hold repair covers once the clock tree is built, so only hold
# between the block's own flops is judged here, and make pnr judges every path.
puts "rlb: hold at the fast corner"
puts $out [format "hold_wns_BC_ps %.1f" [sta::worst_slack -corner BC -min]]
set internal_hold [find_timing_paths -path_delay min -corner BC -from [all_registers] \
  -to [all_registers] -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
if { [llength $internal_hold] == 0 } {
  puts "rlb: no hold path between flops"
  exit 1
}
set internal_hold_wns [sta::time_sta_ui [[lindex $internal_hold 0] slack]]
puts $out [format "hold_wns_flop_to_flop_BC_ps %.1f" $internal_hold_wns]
puts $out [format "hold_failing_endpoints_BC %d" [llength [find_timing_paths -path_delay min \
  -corner BC -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]]

# List the worst paths
puts $out "\nworst setup paths, slow corner, one per start and end bus"
path_table $out [find_timing_paths -path_delay max -corner WC -group_path_count $search_count \
  -endpoint_path_count 1 -sort_by_slack] $worst_count
puts $out "\nworst setup paths between flops, slow corner, one per start and end bus"
path_table $out [find_timing_paths -path_delay max -corner WC -from [all_registers] \
  -to [all_registers] -group_path_count $search_count -endpoint_path_count 1 -sort_by_slack] \
  $worst_count
puts $out "\nworst hold paths, fast corner, one per start and end bus"
path_table $out [find_timing_paths -path_delay min -corner BC -group_path_count $search_count \
  -endpoint_path_count 1 -sort_by_slack] $worst_count

# Time the paths through the mask table, the ring, the start check and the trees
proc macro_pins { macros pattern } {
  set pins {}
  foreach macro $macros {
    lappend pins {*}[get_pins -of_objects $macro -filter "name =~ $pattern"]
  }
  return $pins
}

proc focus_row { channel label delay corner args } {
  set path_ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
  if { [llength $path_ends] == 0 } {
    puts $channel [format "%-40s none" $label]
    incr ::missing_paths
    return
  }
  set path_end [lindex $path_ends 0]
  puts $channel [format "%-40s %9.1f %6d %s -> %s" $label [sta::time_sta_ui [$path_end slack]] \
    [logic_depth $path_end] [get_full_name [path_start $path_end]] [get_full_name [$path_end pin]]]
}

if { $::env(DESIGN_NAME) == "rlb_top" } {
  # Expect one macro per 256 chains where the table is over the 4,096 bits that
  # rlb_ram_sp keeps in flops
  set top_params [dict create {*}$::env(VERILOG_TOP_PARAMS)]
  set chains [dict get $top_params NUM_CHAINS]
  set mask_entries [dict get $top_params MASK_ENTRIES]
  set expected_macros [expr {$chains * $mask_entries > 4096 ? ($chains + 255) / 256 : 0}]

  # Time a table in flops from its read flops and into its words
  # The address of a flop table ends at the read flops, through the word select.
  set missing_paths 0
  if { $expected_macros > 0 } {
    set table_kind macro
    set read_data [macro_pins $macros rd_out*]
    set write_data [macro_pins $macros wd_in*]
    set macro_controls [concat [macro_pins $macros addr_in*] [macro_pins $macros ce_in] \
      [macro_pins $macros we_in]]
  } else {
    set table_kind "table flop"
    set read_data [get_cells -quiet u_compactor.u_mask_table.*read_data*]
    set write_data [get_cells -quiet u_compactor.u_mask_table.*memory*]
    set macro_controls $read_data
  }
  set active_mask [get_cells -quiet u_compactor.active_mask_q*]
  # Yosys names the ring after prpg_state where the PRPG spans the whole ring
  set ring [get_cells -quiet {u_pattern_gen.ring* u_pattern_gen.prpg_state*}]
  set channel_flops [get_cells -quiet u_pattern_gen.chan_q*]
  set phase_flops [get_cells -quiet u_pattern_gen.scan.ps_data*]
  set register_data [get_cells -quiet u_compactor.mask.rdata*]
  set unload_flops [get_cells -quiet u_chain_if.scan.so_data*]
  set tree_flops [get_cells -quiet u_compactor.comp.data*]
  set start_flops [get_cells -quiet {u_session_ctrl.ctl.start* u_session_ctrl.causes_q* \
    u_session_ctrl.ctl.seed_load*}]

  # Count an empty group as missing, because an empty -from or -to times the whole design
  foreach group {read_data write_data macro_controls active_mask register_data ring channel_flops \
    phase_flops unload_flops tree_flops start_flops} {
    if { [llength [set $group]] == 0 } {
      puts "rlb: no objects in $group"
      incr missing_paths
    }
  }

  puts $out "\nfocus paths, setup at the slow corner, hold at the fast corner"
  puts $out [format "%-40s %9s %6s %s" path slack depth "start -> end (worst bit)"]
  focus_row $out "mask read to active mask" max WC -from $read_data -to $active_mask
  focus_row $out "mask read-modify-write" max WC -from $read_data -to $write_data
  focus_row $out "mask read to register read data" max WC -from $read_data -to $register_data
  focus_row $out "$table_kind address and enables" max WC -to $macro_controls
  focus_row $out "ring step" max WC -from [all_registers] -to $ring
  focus_row $out "injectors into the ring" max WC -from $channel_flops -to $ring
  focus_row $out "ring to phase shifter" max WC -from $ring -to $phase_flops
  focus_row $out "start check into start_q" max WC -to $start_flops
  focus_row $out "active mask into compactor trees" max WC -from $active_mask -to $tree_flops
  focus_row $out "unload flops into compactor trees" max WC -from $unload_flops -to $tree_flops
  focus_row $out "hold at $table_kind inputs" min BC -to [concat $macro_controls $write_data]
  focus_row $out "hold from $table_kind outputs" min BC -from $read_data
} else {
  # Time the paths into each unit of the SRAM BIST block or the streaming-scan
  # network, neither of which has a macro
  set expected_macros 0
  puts $out "\nfocus paths, setup at the slow corner, hold at the fast corner"
  puts $out [format "%-40s %9s %6s %s" path slack depth "start -> end (worst bit)"]
  set missing_paths 0
  set register_names [dict create]
  foreach register [all_registers -cells] {
    dict set register_names [get_full_name $register] 1
  }
  if { $::env(DESIGN_NAME) == "rlb_mbist_top" } {
    set unit_groups {
      "into the register file" u_regfile.*
      "into the controller" u_ctrl.*
      "into the sequencer" u_seq.*
      "into the fail log" u_fail_log.*
      "into the memory ports" g_mem*u_port.*
      "into the analyzers" g_mem*u_bira.*
    }
  } else {
    set unit_groups {
      "into the register file" u_regfile.*
      "into the controller" u_ctrl.*
      "into the input stage" u_input.*
      "into the host nodes" g_host*u_node.*
      "into the host scan units" g_host*u_scan.*
    }
  }
  foreach {label pattern} $unit_groups {
    set flops {}
    foreach cell [get_cells -quiet $pattern] {
      if { [dict exists $register_names [get_full_name $cell]] } {
        lappend flops $cell
      }
    }
    if { [llength $flops] == 0 } {
      puts "rlb: no flops match $pattern"
      incr missing_paths
      continue
    }
    focus_row $out $label max WC -to $flops
  }
  focus_row $out "hold anywhere" min BC
}
close $out

# Keep the full paths for reading
report_checks -path_delay max -corner WC -group_path_count $worst_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $path_file
report_checks -path_delay max -corner WC -from [all_registers] -to [all_registers] \
  -group_path_count $worst_count -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $path_file
report_checks -path_delay min -corner BC -group_path_count $worst_count -endpoint_path_count 1 \
  -digits 1 >> $path_file
if { $::env(DESIGN_NAME) == "rlb_top" } {
  report_checks -path_delay max -corner WC -from $read_data -to $write_data -fields {fanout cap slew} \
    -digits 1 >> $path_file
  report_checks -path_delay max -corner WC -from $read_data -to $active_mask \
    -fields {fanout cap slew} -digits 1 >> $path_file
  report_checks -path_delay max -corner WC -from [all_registers] -to $ring \
    -fields {fanout cap slew} -digits 1 >> $path_file
  report_checks -path_delay max -corner WC -to $start_flops -fields {fanout cap slew} -digits 1 \
    >> $path_file
  report_checks -path_delay max -corner WC -from $active_mask -to $tree_flops \
    -fields {fanout cap slew} -digits 1 >> $path_file
}

puts "rlb: wrote $report_file and $path_file"

# Fail on a wrong macro count or a missing path group, which would otherwise read as a pass
if { [llength $macros] != $expected_macros || $missing_paths > 0 } {
  puts "rlb: [llength $macros] macros for $expected_macros expected and $missing_paths path groups with no path"
  exit 1
}

# Fail on any negative slack
set setup_wns [sta::worst_slack -corner WC -max]
if { $setup_wns < 0 || $internal_hold_wns < 0 } {
  puts "rlb: negative slack, setup $setup_wns ps at WC, hold $internal_hold_wns ps at BC between flops"
  exit 1
}
