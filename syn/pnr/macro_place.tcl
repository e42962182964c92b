# =============================================================================
# macro_place.tcl : register-file macro placement
# =============================================================================

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
# Macros go in pairs, both unmirrored with their pins on the west edge,
# because mirrored macros left thousands of M4 spacing violations at their
# east-facing pins in detailed routing. Each pair sits at the east end of its
# slot, so every pin edge faces a channel about 20 um wide, which leaves rows
# wide enough for tap cells. Stacked macros are 4 um apart, which the 2 um
# halos close completely.
set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set core       [$block getCoreArea]
set core_left  [expr {double([$core xMin]) / $dbu}]
set core_low   [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_high  [expr {double([$core yMax]) / $dbu}]

set macro_width  8.360
set macro_height 33.600
set pair_gap     20.0
set row_gap      4.0
set edge_gap     0.5

set pair_width  [expr {2 * $macro_width + $pair_gap}]
set row_pitch   [expr {$macro_height + $row_gap}]
set bank_count  16
set bank_pitch  [expr {($core_right - $core_left) / ($bank_count / 2)}]

# The west edge of a macro sits 88 nm into the 144 nm period that the M3
# (36 nm) and M5 (48 nm) tracks share, and its base on the M4 track grid. In
# the first layouts some macro columns had about a thousand M4 spacing
# violations at their pins and others almost none, depending only on where
# the west edge fell against the M3 and M5 tracks. The six columns at this
# offset had at most three each.
set track_period_nm 144
set edge_offset_nm  88
set base_pitch_nm   48

proc place_pair_slot {inst left low side} {
  global macro_width pair_gap track_period_nm edge_offset_nm base_pitch_nm
  set x_nm [expr {round(1000.0 * ($left + $side * ($macro_width + $pair_gap)))}]
  set x_nm [expr {$x_nm - $x_nm % $track_period_nm + $edge_offset_nm}]
  set y_nm [expr {round(1000.0 * $low)}]
  set y_nm [expr {$y_nm - $y_nm % $base_pitch_nm}]
  place_macro -macro_name [$inst getName] -orientation R0 -exact \
    -location [list [expr {$x_nm / 1000.0}] [expr {$y_nm / 1000.0}]]
}

# -----------------------------------------------------------------------------
# Bank macros
# -----------------------------------------------------------------------------
# Banks 0 to 7 sit along the bottom edge and 8 to 15 along the top, each in
# a column of three pairs: image tiles, then accumulator tiles 0-1 and 2-3.
# The read-modify-write logic of a bank is placed in the channels beside it.
set placed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set name [string map {\\ ""} [$inst getName]]

  if {[regexp {^g_bank\[(\d+)\]\.u_(rmw|img_ram)[./].*g_tile\[(\d+)\]} $name -> bank kind tile]} {
    if {$kind eq "img_ram"} {
      set row  0
      set side $tile
    } else {
      set row  [expr {1 + $tile / 2}]
      set side [expr {$tile % 2}]
    }
    set column [expr {$bank % ($bank_count / 2)}]
    set left [expr {$core_left + ($column + 1) * $bank_pitch - $pair_width - $edge_gap}]
    if {$bank < $bank_count / 2} {
      set low [expr {$core_low + $edge_gap + $row * $row_pitch}]
    } else {
      set low [expr {$core_high - $edge_gap - ($row + 1) * $row_pitch + $row_gap}]
    }
    place_pair_slot $inst $left $low $side
    incr placed
    continue
  }

  # ---------------------------------------------------------------------------
  # Setup macros
  # ---------------------------------------------------------------------------
  # The in-ring table and the setup FIFO sit on the west side between the
  # two bank rows, the table nearer the edge.
  if {[regexp {^u_setup[./].*u_(inring|fifo)[./].*g_tile\[(\d+)\]\.g_column\[(\d+)\]} $name -> kind tile column]} {
    set slot [expr {$kind eq "inring" ? $tile : $column}]
    set pair_column [expr {$kind eq "inring" ? 0 : 1}]
    set left [expr {$core_left + ($pair_column + 1) * $bank_pitch - $pair_width - $edge_gap}]
    set low [expr {$core_low + 3 * $row_pitch + 20.0 + ($slot / 2) * $row_pitch}]
    place_pair_slot $inst $left $low [expr {$slot % 2}]
    incr placed
    continue
  }

  # ---------------------------------------------------------------------------
  # Sweep output FIFO of the sens build
  # ---------------------------------------------------------------------------
  # It takes the next column east of the setup FIFO, at the same height.
  if {[regexp {^u_sweep[./].*u_fifo_ram[./].*g_column\[(\d+)\]} $name -> column]} {
    set left [expr {$core_left + 3 * $bank_pitch - $pair_width - $edge_gap}]
    set low [expr {$core_low + 3 * $row_pitch + 20.0 + ($column / 2) * $row_pitch}]
    place_pair_slot $inst $left $low [expr {$column % 2}]
    incr placed
    continue
  }

  puts "macro_place.tcl: no slot for macro $name"
}
puts "macro_place.tcl: $placed macros placed"
