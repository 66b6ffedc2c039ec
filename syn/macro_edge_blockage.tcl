# Macro pin edge obstruction

# The register-file macros obstruct their pin layer (M4) only from 0.1 um
# inside their outline, although their M4 power rails start 48 nm from the
# pin edge. The router then lands vias and minimum-area patches of pin
# connections in that strip, against the rails. Extend such obstructions to
# the outline, as the single-port RAM macros have them, so that every pin is
# reached from outside the macro.
set max_gap_um 1.0

set block [ord::get_db_block]
set max_gap [expr {round($max_gap_um * [$block getDbUnitsPerMicron])}]

# Collect the macro masters of the design
set masters [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict set masters [$master getName] $master
  }
}

# Close each narrow gap between a routing-layer obstruction and the outline
set count 0
dict for {name master} $masters {
  set width [$master getWidth]
  set height [$master getHeight]
  set strips {}
  foreach box [$master getObstructions] {
    set layer [$box getTechLayer]
    if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
      continue
    }
    set x0 [$box xMin]
    set y0 [$box yMin]
    set x1 [$box xMax]
    set y1 [$box yMax]
    if {$x0 > 0 && $x0 <= $max_gap} {
      lappend strips [list $layer 0 $y0 $x0 $y1]
    }
    if {$x1 < $width && $width - $x1 <= $max_gap} {
      lappend strips [list $layer $x1 $y0 $width $y1]
    }
    if {$y0 > 0 && $y0 <= $max_gap} {
      lappend strips [list $layer $x0 0 $x1 $y0]
    }
    if {$y1 < $height && $height - $y1 <= $max_gap} {
      lappend strips [list $layer $x0 $y1 $x1 $height]
    }
  }
  foreach strip $strips {
    lassign $strip layer x0 y0 x1 y1
    odb::dbBox_create $master $layer $x0 $y0 $x1 $y1
    puts [format "obstructing %s %s from (%d %d) to (%d %d)" $name [$layer getName] $x0 $y0 $x1 $y1]
    incr count
  }
}
puts "closed $count macro obstruction gaps"
