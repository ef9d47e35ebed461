# M5 TRACKS
set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set tracks [$grid getGridX]
set origin [lindex $tracks 0]
set pitch [expr {[lindex $tracks 1] - $origin}]
set outside [expr {$pitch / 4}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]

  # PIN EDGE
  set side ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL" || [$iterm getNet] eq "NULL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      set side left
    } elseif {[$pin xMax] == [$box xMax]} {
      set side right
    }
    break
  }
  if {$side eq ""} {
    continue
  }

  # FACING
  # A macro whose pins face the nearer side of the core is mirrored, so that its pins face the core.
  # Pins toward the core edge leave the router a halo-wide strip beside the boundary, where it
  # left spacing faults and shorts at the register files.
  set core [$block getCoreArea]
  set middle [expr {([$core xMin] + [$core xMax]) / 2}]
  set centre [expr {([$box xMin] + [$box xMax]) / 2}]
  if {($side eq "left" && $centre < $middle) || ($side eq "right" && $centre > $middle)} {
    set mirror [dict create R0 MY MY R0 MX R180 R180 MX]
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setOrient [dict get $mirror [$inst getOrient]]
    $inst setLocation $x $y
    $inst setPlacementStatus $status
    set side [expr {$side eq "left" ? "right" : "left"}]
    set box [$inst getBBox]
    puts "macro [$inst getName]: mirrored, pins now on the $side edge"
  }

  # SHIFT
  # The macro moves by less than one M5 pitch, so that a track runs a quarter pitch outside its pin
  # edge and none over the pins. The register-file pins are half a pitch wide with supply shapes
  # 24 nm further in, and the router cannot repair the M4 corner and end-of-line faults that an
  # access via on a track over a pin makes against them.
  lassign [$inst getLocation] x y
  if {$side eq "right"} {
    set shift [expr {($origin - $outside - [$box xMax]) % $pitch}]
  } else {
    set shift [expr {-(([$box xMin] - $outside - $origin) % $pitch)}]
  }
  if {[$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift - $pitch}]
  } elseif {[$box xMin] + $shift < [$core xMin]} {
    set shift [expr {$shift + $pitch}]
  }
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro [$inst getName]: pins on the $side edge, moved by [ord::dbu_to_microns $shift] um"
}
