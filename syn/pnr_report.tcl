# ============================================================================
# pnr_report.tcl : layout figures and pass criteria after route
# ============================================================================

# The FF libraries group the XOR, XNOR and half-adder arcs differently from
# the SS ones. The arcs are still found at both corners, so the warning is
# dropped to keep the log readable.
suppress_message STA 1111

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set paths 10

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fillers, tap cells and other cells without logic are left out.
set physical_only [dict create]
foreach name [find_physical_only_masters] {
  dict set physical_only $name 1
}

set std_cells  0
set macros     0
set std_area   0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical_only [$master getName]]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr std_cells
    set std_area [expr {$std_area + $area}]
  }
}

set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set util      [expr {100.0 * ($std_area + $macro_area) / $core_area}]

# ----------------------------------------------------------------------------
# Route
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# The detailed router records its final violation count in its metrics.
set metrics_file $::env(LOG_DIR)/5_2_route.json
if {![file exists $metrics_file]} {
  error "no route metrics $metrics_file"
}
set channel [open $metrics_file]
set metrics [read $channel]
close $channel
if {![regexp {"detailedroute__route__drc_errors"\s*:\s*([0-9]+)} $metrics -> drc]} {
  error "$metrics_file holds no detailedroute__route__drc_errors"
}

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
set wc [sta::find_scene WC]
set bc [sta::find_scene BC]
if {$wc eq "NULL" || $bc eq "NULL"} {
  error "scenes WC and BC are not both defined"
}
set setup_ws  [expr {[sta::worst_slack_scene $wc max] * 1e12}]
set setup_tns [expr {[sta::total_negative_slack_scene_cmd $wc max] * 1e12}]
set hold_ws   [expr {[sta::worst_slack_scene $bc min] * 1e12}]

proc path_table {channel path_ends} {
  puts $channel [format "  %9s  %s" "slack ps" "start point -> end point"]
  foreach path_end $path_ends {
    set path [$path_end path]
    puts $channel [format "  %9.1f  %s" [expr {[$path_end slack] * 1e12}] \
      [get_full_name [[$path start_path] pin]]]
    puts $channel [format "  %9s  -> %s" "" [get_full_name [$path pin]]]
  }
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
set failures [list]
if {$unrouted > 0} {
  lappend failures "unrouted nets"
}
if {$drc > 0} {
  lappend failures "route DRC violations"
}
if {$setup_ws < 0} {
  lappend failures "setup at WC"
}
if {$hold_ws < 0} {
  lappend failures "hold at BC"
}

set channel [open $::env(SMB_PNR_SUMMARY) w]
puts $channel "Design                $::env(DESIGN_NAME) ($::env(SMB_CONFIG))"
puts $channel "Cells                 [expr {$std_cells + $macros}] ($std_cells standard cells, $macros macros)"
puts $channel "Area                  [format %.1f [expr {$std_area + $macro_area}]] um2\
  ([format %.1f $std_area] standard cells, [format %.1f $macro_area] macros)"
puts $channel "Utilization           [format %.1f $util]% of [format %.1f $core_area] um2 core"
puts $channel "Unrouted nets         $unrouted"
puts $channel "Route DRC violations  $drc"
puts $channel "Setup at WC"
puts $channel "  worst slack         [format %.1f $setup_ws] ps"
puts $channel "  total negative      [format %.1f $setup_tns] ps"
puts $channel "Hold at BC"
puts $channel "  worst slack         [format %.1f $hold_ws] ps"
puts $channel ""
puts $channel "Worst setup paths at WC"
path_table $channel [find_timing_paths -path_delay max -scenes WC \
  -group_path_count $paths -endpoint_path_count 1 -sort_by_slack]
puts $channel ""
puts $channel "Worst hold paths at BC"
path_table $channel [find_timing_paths -path_delay min -scenes BC \
  -group_path_count $paths -endpoint_path_count 1 -sort_by_slack]
puts $channel ""
if {[llength $failures] == 0} {
  puts $channel "Result                pass"
} else {
  puts $channel "Result                fail ([join $failures {, }])"
}
close $channel
