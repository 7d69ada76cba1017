# =============================================================================
# io_pins.tcl : pin edges of the wide data buses
# =============================================================================

# The pin placer put three of the four 1,024-bit buses on one edge, behind a
# row of host port macros, and global routing overflowed there. Each bus now
# has an edge of its own, and the other ports are left to the placer.
proc bus_pins {patterns} {
  set names {}
  foreach term [[ord::get_db_block] getBTerms] {
    set name [$term getName]
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend names $name
        break
      }
    }
  }
  return $names
}

set_io_pin_constraint -region right:*  -pin_names [bus_pins {i_host_wdata* i_host_wstrb*}]
set_io_pin_constraint -region top:*    -pin_names [bus_pins {o_host_rdata*}]
set_io_pin_constraint -region left:*   -pin_names [bus_pins {i_mem_rdata*}]
set_io_pin_constraint -region bottom:* -pin_names [bus_pins {o_mem_wdata* o_mem_wstrb*}]
