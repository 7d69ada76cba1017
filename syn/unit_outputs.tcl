# =============================================================================
# unit_outputs.tcl : drivers of unit outputs that no other unit reads
# =============================================================================

# A unit output bit that nothing outside the unit reads keeps its driver. The
# resizer takes such a driver for a cell that no timing path needs, and after
# clock tree synthesis a rebuilt driver has been seen to leave the unit output
# without one in the written netlist, which the unit's equivalence proof then
# refuses. The net and its driving cell are marked dont_touch, so that they are
# neither rebuilt nor buffered. A reader is a top-level cell input, a top
# output port, or an input of another unit that has a load inside it.

proc modnet_has_reader {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] eq "INPUT"} {
      return 1
    }
  }
  if {[llength [$net getBTerms]] > 0} {
    return 1
  }
  foreach mit [$net getModITerms] {
    set child [$mit getChildModBTerm]
    if {[$child getIoType] ne "INPUT"} {
      continue
    }
    set inner [$child getModNet]
    if {$inner ne "NULL" && [modnet_has_reader $inner]} {
      return 1
    }
  }
  return 0
}

proc modnet_driver {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] eq "OUTPUT"} {
      return $iterm
    }
  }
  foreach mit [$net getModITerms] {
    set child [$mit getChildModBTerm]
    if {[$child getIoType] ne "OUTPUT"} {
      continue
    }
    set inner [$child getModNet]
    if {$inner ne "NULL"} {
      set driver [modnet_driver $inner]
      if {$driver ne "NULL"} {
        return $driver
      }
    }
  }
  return "NULL"
}

proc keep_unread_unit_outputs {} {
  set top    [[ord::get_db_block] getTopModule]
  set unread 0
  set kept   0
  foreach unit [$top getChildren] {
    foreach mit [$unit getModITerms] {
      set port [$mit getChildModBTerm]
      if {[$port getIoType] ne "OUTPUT"} {
        continue
      }
      set outer [$mit getModNet]
      if {$outer ne "NULL" && [modnet_has_reader $outer]} {
        continue
      }
      incr unread
      set inner [$port getModNet]
      if {$inner eq "NULL"} {
        continue
      }
      set driver [modnet_driver $inner]
      if {$driver eq "NULL"} {
        continue
      }
      set net [$driver getNet]
      if {$net ne "NULL"} {
        $net setDoNotTouch 1
      }
      [$driver getInst] setDoNotTouch 1
      incr kept
    }
  }
  puts "unit output bits read by no other unit or port: $unread, drivers kept: $kept"
}

keep_unread_unit_outputs
