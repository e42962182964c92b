# =============================================================================
# synth.tcl : gatesyn synthesis of one build at one size
# =============================================================================
# gatesyn tools/synth.tcl TOP FILELIST SIZE_VH SDC OUT_DIR [NAME=VALUE ..] [hierarchy]

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
if {[llength $argv] < 5} {
  puts stderr "synth.tcl: TOP FILELIST SIZE_VH SDC OUT_DIR \[NAME=VALUE ..\] \[hierarchy\]"
  exit 2
}
lassign $argv top file_list size_file sdc_file out_dir
set overrides {}
set keep_modules 0
foreach word [lrange $argv 5 end] {
  if {$word eq "hierarchy"} {
    set keep_modules 1
  } else {
    lappend overrides $word
  }
}

set platform       /opt/orfs/flow/platforms/asap7
set lib_dir        $platform/lib/NLDM
set lef_dir        $platform/lef
set macro          fakeregfile_128x64
set endpoint_count 20000
set threads        [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 8}]

file mkdir $out_dir

# -----------------------------------------------------------------------------
# Parameters from the size file
# -----------------------------------------------------------------------------
# Each line "localparam integer CFG_NAME = value;" gives parameter NAME.
set params [dict create]
set handle [open $size_file r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {localparam\s+integer\s+CFG_(\w+)\s*=\s*(\d+)\s*;} $line -> name value]} {
    dict set params $name $value
  }
}
close $handle
dict unset params TOF_ENTRIES

foreach word $overrides {
  if {![regexp {^(\w+)=(\d+)$} $word -> name value] || ![dict exists $params $name]} {
    puts stderr "synth.tcl: bad override $word"
    exit 2
  }
  dict set params $name $value
}

# -----------------------------------------------------------------------------
# Sources from the file list
# -----------------------------------------------------------------------------
set sources  {}
set includes {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend includes [string trimright $dir +]
  } else {
    lappend sources $line
  }
}
close $handle

# -----------------------------------------------------------------------------
# Libraries, slow corner, macros last
# -----------------------------------------------------------------------------
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

foreach lib $cell_libs {
  read_liberty $lib
}
read_liberty $lib_dir/$macro.lib

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $lef_dir/$macro.lef

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set read_args [list -top $top -define AO_USE_MACROS -language 1364-2005]
foreach dir $includes {
  lappend read_args -include $dir
}

# SYNTH_BOXES names modules kept as black boxes, one box for each set of
# parameters, so that the logic around them can be checked alone.
if {[info exists env(SYNTH_BOXES)] && $env(SYNTH_BOXES) ne ""} {
  foreach module $env(SYNTH_BOXES) {
    lappend read_args -blackbox $module
  }
  lappend read_args -boxes_by_parameters
}

dict for {name value} $params {
  lappend read_args -parameter $name=$value
}
read_rtl {*}$read_args {*}$sources

if {$keep_modules} {
  set_keep_hierarchy -all -across
}
set_design_rules -same_polarity -no_loops
set_reset_inputs aresetn
set_thread_count $threads

read_sdc $sdc_file

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
# SYNTH_STAGES names a folder for the inner stages that guide equivalence
# checking. They leave the netlist unchanged.
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

report_results                          > $out_dir/results.txt
report_cell_usage                       > $out_dir/cells.txt
report_memories                         > $out_dir/memories.txt
report_estimate -path_count 4           > $out_dir/estimate.txt
report_checks -group_count 20 -as_given > $out_dir/paths.txt
report_check_types                      > $out_dir/design_rules.txt
report_checks -group_count $endpoint_count -format end -as_given > $out_dir/endpoints.txt

# Matching loop: every path from the registered request vector of an arbiter
set separator [expr {$keep_modules ? "/" : "."}]
set handle [open $out_dir/matching.txt w]
close $handle
foreach side {u_img_arbiter u_acc_arbiter} {
  report_checks -from [get_cells -quiet "${side}${separator}arb_request*"] \
    -format end -group_count 1 -as_given >> $out_dir/matching.txt
}

set handle [open $out_dir/parameters.txt w]
dict for {name value} $params {
  puts $handle [format "%-14s %s" $name $value]
}
close $handle

write_netlist $out_dir/$top.v

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set results [dict create]
set handle [open $out_dir/results.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^(cells|registers|area) (\S+)$} $line -> name value]} {
    dict set results $name $value
  }
}
close $handle

set macros [llength [get_cells -quiet -filter {is_macro == true} *]]

# Worst endpoint of each unit, by the first level of the instance name. Clear
# and set pins are left out because the reset tree is only built in layout.
set unit_worst [dict create]
set unit_fails [dict create]
set handle [open $out_dir/endpoints.txt r]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    continue
  }
  if {[regexp {/(SETN|RESETN)$} $end]} {
    continue
  }
  if {[regexp {^(g_bank)\[\d+\]\.(u_\w+)} $end -> outer inner]} {
    set unit $outer/$inner
  } elseif {[regexp {^(g_\w+)\[\d+\]} $end -> outer]} {
    set unit $outer
  } elseif {[regexp {^(u_\w+)} $end -> outer]} {
    set unit $outer
  } else {
    set unit (top)
  }
  if {![dict exists $unit_worst $unit] || $slack < [lindex [dict get $unit_worst $unit] 0]} {
    dict set unit_worst $unit [list $slack $start $end]
  }
  if {$slack < 0} {
    dict incr unit_fails $unit
  }
}
close $handle

set handle [open $out_dir/summary.txt w]
puts $handle [format "%-22s %s" parameters [dict values [dict map {name value} $params {set value "$name=$value"}]]]
puts $handle [format "%-22s %s" hierarchy [expr {$keep_modules ? "kept" : "flat"}]]
puts $handle [format "%-22s %s" cells [dict get $results cells]]
puts $handle [format "%-22s %s" registers [dict get $results registers]]
puts $handle [format "%-22s %s" macros $macros]
puts $handle [format "%-22s %s" area_um2 [dict get $results area]]
puts $handle [format "%-22s %.1f" worst_slack_ps [worst_slack -as_given]]
set handle_in [open $out_dir/matching.txt r]
foreach line [split [read $handle_in] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    puts $handle [format "%-22s %.1f %s -> %s" matching_loop_ps $slack $start $end]
  }
}
close $handle_in
puts $handle ""
puts $handle "Worst data endpoint of each unit among the $endpoint_count worst, ideal clock,"
puts $handle "before repair (ps); a unit that is missing has more slack than all of these:"
puts $handle [format "%-16s %9s %8s  %s" unit slack failing "start -> end"]
foreach unit [lsort [dict keys $unit_worst]] {
  lassign [dict get $unit_worst $unit] slack start end
  set fails [expr {[dict exists $unit_fails $unit] ? [dict get $unit_fails $unit] : 0}]
  puts $handle [format "%-16s %9.1f %8d  %s -> %s" $unit $slack $fails $start $end]
}
close $handle
