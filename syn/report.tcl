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

# Physical-only cells are left out of the cell count and the area.
proc is_logic_cell { master } {
  return [expr { [$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW CORE_ANTENNACELL BLOCK} }]
}

proc worst_of { path_ends } {
  if { [llength $path_ends] == 0 } {
    return "none"
  }
  return [format "%.1f ps" [get_property [lindex $path_ends 0] slack]]
}

# SUMMARY
if { $stage == "synth" } {
  set corners [list WC]
} else {
  set corners [list WC BC]
}
set setup_slack {}
set hold_slack {}
foreach corner $corners {
  set slack [sta::worst_slack -max -corner $corner]
  lappend setup_slack $slack
  lappend lines [format "worst setup slack %.1f ps (%s)" $slack $corner]
}
if { $stage != "synth" } {
  foreach corner $corners {
    set slack [sta::worst_slack -min -corner $corner]
    lappend hold_slack $slack
    lappend lines [format "worst hold slack %.1f ps (%s)" $slack $corner]
  }
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set registers_out [all_registers -clock_pins]
set registers_in [all_registers -data_pins]
lappend lines "worst setup slack register to register [worst_of [find_timing_paths \
  -path_delay max -corner WC -from $registers_out -to $registers_in -group_path_count 1]] (WC)"
lappend lines "worst setup slack from inputs [worst_of [find_timing_paths \
  -path_delay max -corner WC -from $inputs -group_path_count 1]] (WC)"
lappend lines "worst setup slack to outputs [worst_of [find_timing_paths \
  -path_delay max -corner WC -to $outputs -group_path_count 1]] (WC)"

set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![is_logic_cell $master] } {
    continue
  }
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
lappend lines "cells $cells" "macros $macros" \
  [format "area %.1f um2 (standard cells %.1f, macros %.1f)" \
    [expr { $cell_area + $macro_area }] $cell_area $macro_area]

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
# The DRC count is read from the router's own report, so a run without one fails.
if { $stage != "synth" } {
  set routed 0
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    } else {
      incr routed
    }
  }
  # The router may leave no report when it ends clean, so its log gives the count then.
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  set route_log $::env(LOG_DIR)/5_2_route.log
  if { [file exists $drc_file] } {
    set channel [open $drc_file r]
    set drc_count [regexp -all -line {^\s*violation type} [read $channel]]
    close $channel
  } elseif { [file exists $route_log] } {
    set channel [open $route_log r]
    set counts [regexp -all -inline -line {Number of violations = ([0-9]+)} [read $channel]]
    close $channel
    if { [llength $counts] == 0 } {
      error "no violation count in $route_log"
    }
    set drc_count [lindex $counts end]
  } else {
    error "neither $drc_file nor $route_log exists"
  }
  set result [expr { $unrouted == 0 && $drc_count == 0 }]
  foreach slack [concat $setup_slack $hold_slack] {
    if { $slack < 0 } {
      set result 0
    }
  }
  lappend lines "" "routed nets $routed" "unrouted nets $unrouted" "drc violations $drc_count"
}

# SECTIONS
set number {-?[0-9.]+}
set required [list "^cells \[0-9\]+$" "^area $number um2" \
  "^worst setup slack register to register ($number ps|none)" \
  "^worst setup slack from inputs ($number ps|none)" \
  "^worst setup slack to outputs ($number ps|none)"]
foreach corner $corners {
  lappend required "^worst setup slack $number ps \\($corner\\)$"
}
if { $stage != "synth" } {
  foreach corner $corners {
    lappend required "^worst hold slack $number ps \\($corner\\)$"
  }
  lappend required "^routed nets \[0-9\]+$" "^unrouted nets \[0-9\]+$" "^drc violations \[0-9\]+$"
}
foreach section $required {
  if { [lsearch -regexp $lines $section] < 0 } {
    error "report section missing: $section"
  }
}
if { $stage != "synth" } {
  lappend lines "result [expr { $result ? "pass" : "fail" }]"
}

# OUTPUT
set channel [open $report_file w]
puts $channel [join $lines "\n"]
close $channel
puts [join $lines "\n"]
