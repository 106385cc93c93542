# Die, macro places and standard-cell rows of a floorplan database.
read_db $::env(FLOORPLAN_ODB)
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]

proc um { value } {
  global dbu
  return [format "%.3f" [expr {$value / $dbu}]]
}

proc box_um { box } {
  return "[um [$box xMin]] [um [$box yMin]] [um [$box xMax]] [um [$box yMax]]"
}

set die [$block getDieArea]
set core [$block getCoreArea]
puts "die [box_um $die] ([um [$die dx]] x [um [$die dy]] um)"
puts "core [box_um $core]"

# MACROS
set macro_count 0
set macro_area 0.0
set unplaced 0
foreach inst [lsort -dictionary -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
    [$block getInsts]] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  incr macro_count
  set box [$inst getBBox]
  set macro_area [expr {$macro_area + [$box getDX] / $dbu * [$box getDY] / $dbu}]
  if { ![$inst isPlaced] } {
    incr unplaced
  }
  puts "macro [$master getName] [$inst getOrient] [box_um $box] [$inst getName]"
}
puts "macros $macro_count, [format %.0f $macro_area] um2, unplaced $unplaced"

# ROWS
set row_count 0
set row_area 0.0
foreach row [$block getRows] {
  set box [$row getBBox]
  incr row_count
  set row_area [expr {$row_area + [$box dx] / $dbu * [$box dy] / $dbu}]
}
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  set cell_area [expr {$cell_area + [$master getWidth] / $dbu * [$master getHeight] / $dbu}]
}
puts "rows $row_count, [format %.0f $row_area] um2 of sites"
puts "standard cells [format %.0f $cell_area] um2, [format %.1f [expr {100.0 * $cell_area / $row_area}]]% of the rows"

# RAIL VIAS
set rail_cuts 0
foreach net [$block getNets] {
  if { ![$net isSpecial] } {
    continue
  }
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      if { ![$sbox isVia] } {
        continue
      }
      set via [$sbox getBlockVia]
      if { $via eq "NULL" || [[$via getBottomLayer] getName] ne "M1" } {
        continue
      }
      set params [$via getViaParams]
      incr rail_cuts [expr {[$params getNumCutRows] * [$params getNumCutCols]}]
    }
  }
}
puts "rail vias $rail_cuts cuts, [format %.1f [expr {$rail_cuts / $row_area}]] per um2 of rows"
if { $unplaced > 0 } {
  error "floorplan: $unplaced macros unplaced"
}
