source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(KD_STAGE)
set report_file $::env(KD_REPORT)
set path_count 20

# DESIGN AND PARASITICS
if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc
  source [file join [file dirname [info script]] reset_untimed.tcl]
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set block [ord::get_db_block]
set lines [list "design $::env(DESIGN_NAME)" "stage $stage"]

# Bit indices and cell suffixes are dropped, so one line stands for a whole register.
proc register_of { name } {
  regsub -all {\[[0-9]+\]} $name "" name
  regsub {\$_.*$} $name "" name
  regsub {/[A-Za-z0-9_]+$} $name "" name
  return $name
}

# The shared units sit under the core instance, so it is skipped and they are named directly.
proc unit_of { name } {
  set parts [split $name "."]
  if { [lindex $parts 0] == "u_core" } {
    set parts [lrange $parts 1 end]
  }
  if { [llength $parts] < 2 } {
    return "(top)"
  }
  return [lindex $parts 0]
}

# Logic depth counts cell outputs after the launch point.
proc logic_depth { path_end } {
  set outputs 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { ![$pin is_top_level_port] && [get_property $pin direction] == "output" } {
      incr outputs
    }
  }
  if { ![[get_property $path_end startpoint] is_top_level_port] } {
    incr outputs -1
  }
  return $outputs
}

# SUMMARY
set setup_slack [sta::worst_slack -max -corner WC]
lappend lines [format "worst setup slack %.1f ps (WC)" $setup_slack]
if { $stage != "synth" } {
  set hold_slack [sta::worst_slack -min -corner BC]
  lappend lines [format "worst hold slack %.1f ps (BC)" $hold_slack]
}
lappend lines "cells [llength [$block getInsts]]"
set macros 0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}
lappend lines "macros $macros"

# WORST PATHS
proc path_table { title path_ends path_count } {
  set rows [list "" $title [format "%-9s %-5s %-50s %s" slack depth startpoint endpoint]]
  set seen [dict create]
  foreach path_end $path_ends {
    set start [register_of [get_full_name [get_property $path_end startpoint]]]
    set end [register_of [get_full_name [get_property $path_end endpoint]]]
    if { [dict exists $seen "$start $end"] } {
      continue
    }
    dict set seen "$start $end" 1
    lappend rows [format "%-9.1f %-5d %-50s %s" [get_property $path_end slack] \
      [logic_depth $path_end] $start $end]
    if { [dict size $seen] == $path_count } {
      break
    }
  }
  return $rows
}

lappend lines {*}[path_table "worst paths" [find_timing_paths -path_delay max -corner WC \
  -sort_by_slack -group_path_count 2000 -endpoint_path_count 1] 10]
lappend lines {*}[path_table "worst register to register paths" [find_timing_paths \
  -path_delay max -corner WC -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -sort_by_slack -group_path_count 5000 -endpoint_path_count 1] $path_count]

# FAILING ENDPOINTS BY UNIT
set failing [find_timing_paths -path_delay max -corner WC -slack_max 0 \
  -group_path_count 100000 -endpoint_path_count 1]
set unit_worst [dict create]
set unit_count [dict create]
foreach path_end $failing {
  set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
  set slack [get_property $path_end slack]
  dict incr unit_count $unit
  if { ![dict exists $unit_worst $unit] || $slack < [dict get $unit_worst $unit] } {
    dict set unit_worst $unit $slack
  }
}
lappend lines "" "failing endpoints [llength $failing]"
foreach unit [lsort [dict keys $unit_worst]] {
  lappend lines [format "  %-12s %6d endpoints, worst %.1f ps" $unit \
    [dict get $unit_count $unit] [dict get $unit_worst $unit]]
}

# ROUTING
if { $stage != "synth" } {
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  set drc_count 0
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if { [file exists $drc_file] } {
    set channel [open $drc_file r]
    set drc_count [regexp -all -line {^\s*violation type} [read $channel]]
    close $channel
  }
  set result [expr { $setup_slack >= 0 && $hold_slack >= 0 && $unrouted == 0 && $drc_count == 0 }]
  lappend lines "" "unrouted nets $unrouted" "drc violations $drc_count" \
    "result [expr { $result ? "pass" : "fail" }]"
}

# OUTPUT
set channel [open $report_file w]
puts $channel [join $lines "\n"]
close $channel
puts [join $lines "\n"]
