# =============================================================================
# signoff_routing.tcl : unrouted nets and ports without delays
# =============================================================================
# Appends two lines to the summary that signoff.tcl writes. It needs the
# block and REPORTS_DIR, so a finished layout can be checked again alone.

set report_dir $::env(REPORTS_DIR)
set block      [ord::get_db_block]

# -----------------------------------------------------------------------------
# Nets without wires
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire was left unrouted.
set unrouted_nets 0
set handle [open $report_dir/signoff_unrouted.rpt w]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    puts $handle [$net getName]
    incr unrouted_nets
  }
}
close $handle

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The check lists every port that lacks a minimum or a maximum delay.
set ports_report $report_dir/signoff_port_delays.rpt
sta::redirect_file_begin $ports_report
check_setup -no_input_delay -no_output_delay -verbose
sta::redirect_file_end

set ports_without_delay 0
set handle [open $ports_report r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^\s+\S+$} $line]} {
    incr ports_without_delay
  }
}
close $handle

set handle [open $report_dir/signoff_summary.rpt a]
puts $handle [format "%-24s %d" unrouted_nets $unrouted_nets]
puts $handle [format "%-24s %d" ports_without_delay $ports_without_delay]
close $handle
