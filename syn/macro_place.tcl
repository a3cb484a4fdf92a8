# data memory macros as one compact array at the centre of the core, the program TCM, cache
# and BTB macros in a row along the top edge

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# ASAP7 placement grid, so that macro edges fall on rows and sites
set site_w 0.054
set row_h 0.270

proc snap {value step} {
  return [expr {floor($value / $step) * $step}]
}

proc macro_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDefUnits]
  return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}

# The router finds no access to macro pins that lie off the M4 and M5 tracks (pitch 0.048 um,
# offset 0.012 um). The corner moves down and left onto a grid of 0.432 um by 2.16 um, which
# holds the sites and rows as well as the tracks, so that every pin centre lies on a track.
proc put {inst x y orient} {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient -exact
  set dbu [[ord::get_db_block] getDefUnits]
  set grid_x [expr {int(round(0.432 * $dbu))}]
  set grid_y [expr {int(round(2.16 * $dbu))}]
  set box [$inst getBBox]
  set left [expr {([$box xMin] / $grid_x) * $grid_x}]
  set bottom [expr {([$box yMin] / $grid_y) * $grid_y}]
  $inst setPlacementStatus PLACED
  $inst setLocation $left $bottom
  $inst setPlacementStatus LOCKED
}

# sort the macros: data and check macros of each half-bank, the rest
set dmem {}
set chk {}
set others {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  # the database keeps the backslashes of escaped names
  set index {g_hb\\?\[(\d+)\\?\][./](u_ram|u_chk)[./].*g_row\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]}
  if {[regexp "u_dmem.*$index" $name -> hb array tile col]} {
    if {$array eq "u_ram"} {
      lappend dmem [list $hb $tile $col $inst]
    } else {
      lappend chk [list $hb $tile $inst]
    }
  } else {
    lappend others $inst
  }
}

# Within a half-bank the eight word columns stand in pairs with a routing channel between
# them, and the 256-row tiles of a column are stacked. The check macros form one more pair in
# the middle of the half-bank, even tiles on the left and odd on the right, since they are read
# and written with every word of the row. The half-banks form a grid whose number of columns
# keeps the array near square. Every macro keeps its pins on the left, because mirrored pins
# fall off the tracks.
if {[llength $dmem] > 0} {
  set gap 2.0
  set tiles 0
  set cols 0
  set hbs 0
  foreach entry $dmem {
    lassign $entry hb tile col inst
    set tiles [expr {max($tiles, $tile + 1)}]
    set cols [expr {max($cols, $col + 1)}]
    set hbs [expr {max($hbs, $hb + 1)}]
  }
  set chk_tiles 0
  foreach entry $chk {
    lassign $entry hb tile inst
    set chk_tiles [expr {max($chk_tiles, $tile + 1)}]
  }

  # the macros block M1 to M4 only, so wires leave the channels over them on M5 to M7
  set channel 10.0
  lassign [macro_size [lindex $dmem 0 3]] macro_w macro_h
  set pair_w [expr {2 * $macro_w + $channel + $gap}]
  set data_pairs [expr {$cols / 2}]
  # stacked tiles keep a pitch on the 2.16 um grid, so that the corners stay apart
  set tile_pitch [expr {ceil(($macro_h + $gap) / 2.16) * 2.16}]
  set hb_h [expr {$tiles * $tile_pitch}]
  set chk_w 0.0
  set chk_pair_w 0.0
  if {$chk_tiles > 0} {
    lassign [macro_size [lindex $chk 0 2]] chk_w chk_h
    set chk_pair_w [expr {2 * $chk_w + $channel + $gap}]
    set chk_pitch [expr {ceil(($chk_h + $gap) / 2.16) * 2.16}]
    set hb_h [expr {max($hb_h, (($chk_tiles + 1) / 2) * $chk_pitch)}]
  }
  set hb_w [expr {$data_pairs * $pair_w + $chk_pair_w}]

  set grid_cols 1
  set best 1e9
  foreach across {1 2 4 8} {
    if {$hbs % $across != 0} {
      continue
    }
    set skew [expr {abs($across * $hb_w - ($hbs / $across) * $hb_h)}]
    if {$skew < $best} {
      set best $skew
      set grid_cols $across
    }
  }
  set array_w [expr {$grid_cols * ($hb_w + $channel)}]
  set array_h [expr {($hbs / $grid_cols) * ($hb_h + $channel)}]
  set origin_x [snap [expr {($core_lx + $core_ux - $array_w) / 2}] $site_w]
  set origin_y [snap [expr {($core_ly + $core_uy - $array_h) / 2}] $row_h]
  set array_top [expr {$origin_y + $array_h}]
  puts "data memory array: $hbs half-banks, $grid_cols across,\
    [format %.1f $array_w] x [format %.1f $array_h] um, [llength $chk] check macros"

  # the check pair stands after the first half of the data pairs
  set chk_after [expr {$data_pairs / 2}]
  foreach entry $dmem {
    lassign $entry hb tile col inst
    set hb_x [expr {$origin_x + ($hb % $grid_cols) * ($hb_w + $channel)}]
    set hb_y [expr {$origin_y + ($hb / $grid_cols) * ($hb_h + $channel)}]
    set pair [expr {$col / 2}]
    set x [expr {$hb_x + $pair * $pair_w}]
    if {$pair >= $chk_after} {
      set x [expr {$x + $chk_pair_w}]
    }
    if {$col % 2 == 1} {
      set x [expr {$x + $macro_w + $channel}]
    }
    set y [expr {$hb_y + $tile * $tile_pitch}]
    put $inst [snap $x $site_w] [snap $y $row_h] R0
  }

  foreach entry $chk {
    lassign $entry hb tile inst
    set hb_x [expr {$origin_x + ($hb % $grid_cols) * ($hb_w + $channel)}]
    set hb_y [expr {$origin_y + ($hb / $grid_cols) * ($hb_h + $channel)}]
    set x [expr {$hb_x + $chk_after * $pair_w}]
    if {$tile % 2 == 1} {
      set x [expr {$x + $chk_w + $channel}]
    }
    set y [expr {$hb_y + ($tile / 2) * $chk_pitch}]
    put $inst [snap $x $site_w] [snap $y $row_h] R0
  }
}

# the other macros in rows along the top edge from the left, a new row below when one is full
set x [expr {$core_lx + 10.0}]
set row_top [expr {$core_uy - 10.0}]
set row_depth 0.0
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $others] {
  lassign [macro_size $inst] macro_w macro_h
  if {$x + $macro_w > $core_ux - 10.0 && $row_depth > 0} {
    set x [expr {$core_lx + 10.0}]
    set row_top [expr {$row_top - $row_depth - 12.0}]
    set row_depth 0.0
  }
  set y [snap [expr {$row_top - $macro_h}] $row_h]
  put $inst [snap $x $site_w] $y R0
  set x [expr {$x + $macro_w + 12.0}]
  set row_depth [expr {max($row_depth, $macro_h)}]
  set bottom [expr {[[$inst getBBox] yMin] / double($dbu)}]
  if {[info exists array_top] && $bottom < $array_top + 4.0} {
    error "macro [$inst getName] reaches into the data memory array"
  }
}

# fakeregfile_128x64 leaves M4 open along its pin side, where the router drops vias from M5
# onto the pins, but its power rails start 0.024 um from the pin column, too close for the M4
# cover of such a via. M5 is blocked over the column, so that every pin is reached on M4 from
# the left, as on the RAM macros.
set pin_side_blocked {fakeregfile_128x64}
set m5 [[$block getTech] findLayer M5]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ni $pin_side_blocked} {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMin]
  odb::dbObstruction_create $block $m5 [expr {$left - round(0.024 * $dbu)}] [$box yMin] \
    [expr {$left + round(0.200 * $dbu)}] [$box yMax]
}
