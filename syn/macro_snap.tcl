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
  set core [$block getCoreArea]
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
