# =============================================================================
# signoff.tcl : routed timing, area, count and routing reports
# =============================================================================

set report_dir $::env(REPORTS_DIR)
set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Timing by corner
# -----------------------------------------------------------------------------
# Recovery and removal are part of the max and min path checks here.
set ::sta_recovery_removal_checks_enabled 1
set endpoint_limit 1000000

report_checks -scenes WC -path_delay max -group_path_count 1 -format end \
  > $report_dir/signoff_setup_worst.rpt
report_checks -scenes WC -path_delay max -slack_max 0 -group_path_count $endpoint_limit \
  -format end > $report_dir/signoff_setup_violators.rpt
report_checks -scenes WC -path_delay max -group_path_count 30 -format full \
  > $report_dir/signoff_setup_paths.rpt
report_checks -scenes BC -path_delay min -group_path_count 1 -format end \
  > $report_dir/signoff_hold_worst.rpt
report_checks -scenes BC -path_delay min -slack_max 0 -group_path_count $endpoint_limit \
  -format end > $report_dir/signoff_hold_violators.rpt
report_check_types -recovery -removal -violators \
  > $report_dir/signoff_reset_checks.rpt

# -----------------------------------------------------------------------------
# Antennas
# -----------------------------------------------------------------------------
set antenna_nets [check_antennas -report_file $report_dir/signoff_antenna.rpt]

# -----------------------------------------------------------------------------
# Area and counts
# -----------------------------------------------------------------------------
set physical_only [find_physical_only_masters]
set cell_count  0
set macro_count 0
set cell_area   0.0
set macro_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master getType] eq "BLOCK"} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

set handle [open $report_dir/signoff_summary.rpt w]
puts $handle [format "%-24s %s"   clock_period_ps [get_property [lindex [all_clocks] 0] period]]
puts $handle [format "%-24s %.1f" core_area_um2 $core_area]
puts $handle [format "%-24s %.1f" cell_area_um2 $cell_area]
puts $handle [format "%-24s %.1f" macro_area_um2 $macro_area]
puts $handle [format "%-24s %.2f" utilization_percent [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $handle [format "%-24s %d"   standard_cells $cell_count]
puts $handle [format "%-24s %d"   macros $macro_count]
puts $handle [format "%-24s %d"   antenna_violating_nets $antenna_nets]
close $handle

# -----------------------------------------------------------------------------
# Routing and port delays
# -----------------------------------------------------------------------------
source [file join [file dirname [info script]] signoff_routing.tcl]
