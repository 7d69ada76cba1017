# =============================================================================
# port_reference.tcl : port budgets timed from the built clock tree
# =============================================================================

# From clock tree synthesis on, each port budget counts from the clock's
# arrival at a flop of the unit that the port serves. The SoC's flop beside
# the port is clocked by a tree balanced with this one, so that arrival stands
# for its clock at every corner. The reset joins the data ports here, once
# placement has buffered its fan-out.

set period     [get_property [get_clocks clk] period]
set port_max   [expr {0.30 * $period}]
set port_min   0
set walk_depth 12

set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Unit of each port
# -----------------------------------------------------------------------------

# The unit is the first path component of a cell inside a module. Top-level
# cells (port buffers, glue) are walked through, breadth first, so that the
# nearest unit is found.
proc unit_of_cell {name} {
  set name [string map {\\ ""} $name]
  set cut  [string first / $name]
  if {$cut < 0} {
    return ""
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

proc next_nets {inst direction} {
  set nets {}
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || [$iterm getIoType] ne $direction} {
      continue
    }
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    lappend nets $net
  }
  return $nets
}

proc port_unit {bterm depth_limit} {
  set forward [expr {[$bterm getIoType] eq "INPUT"}]
  set nets    [list [$bterm getNet]]
  set seen    {}
  for {set depth 0} {$depth < $depth_limit && [llength $nets] > 0} {incr depth} {
    set units {}
    set next  {}
    foreach net $nets {
      foreach iterm [$net getITerms] {
        set io [$iterm getIoType]
        if {($forward && $io ne "INPUT") || (!$forward && $io ne "OUTPUT")} {
          continue
        }
        set inst [$iterm getInst]
        set unit [unit_of_cell [$inst getName]]
        if {$unit ne ""} {
          lappend units $unit
        } elseif {![dict exists $seen [$inst getName]]} {
          dict set seen [$inst getName] 1
          lappend next {*}[next_nets $inst [expr {$forward ? "OUTPUT" : "INPUT"}]]
        }
      }
    }
    if {[llength $units] > 0} {
      return [lindex [lsort $units] 0]
    }
    set nets $next
  }
  if {[llength $nets] > 0} {
    error "port [$bterm getName] reaches no unit within $depth_limit cells"
  }
  return ""
}

# -----------------------------------------------------------------------------
# Reference flop of each unit
# -----------------------------------------------------------------------------

# The flop of the unit with the first name stands for all its flops. RAM
# macros also have clock-to-output arcs, and are passed over.
set reference {}
set reference_name {}
foreach pin [all_registers -clock clk -clock_pins] {
  set name [get_full_name $pin]
  set unit [unit_of_cell $name]
  if {$unit eq ""} {
    continue
  }
  if {[dict exists $reference $unit] && [string compare $name [dict get $reference_name $unit]] > 0} {
    continue
  }
  set cell [get_cells -of_objects $pin]
  if {[get_property $cell is_memory] || [get_property $cell is_macro]} {
    continue
  }
  dict set reference      $unit $pin
  dict set reference_name $unit $name
}

# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------

# A port that reaches no unit (an input that nothing reads, a tied output)
# takes the first unit's flop, as any flop of the balanced tree stands for the
# far side
if {[dict size $reference] == 0} {
  error "no flop of a unit is clocked by clk"
}
set first_unit [lindex [lsort [dict keys $reference]] 0]
set groups {}
set apart  {}
foreach bterm [$block getBTerms] {
  set port [$bterm getName]
  if {$port eq "i_clk" || [$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  set unit [port_unit $bterm $walk_depth]
  if {$unit eq ""} {
    lappend apart $port
    set unit $first_unit
  } elseif {![dict exists $reference $unit]} {
    error "port $port reaches unit $unit, which has no flop clocked by clk"
  }
  dict lappend groups [list [$bterm getIoType] $unit] $port
}
if {[llength $apart] > 0} {
  puts "port reference of $first_unit for [llength $apart] ports that reach no unit,\
    such as [lrange $apart 0 7]"
}

unset_input_delay  -clock soc_clk [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
unset_output_delay -clock soc_clk [all_outputs]
delete_clock soc_clk

dict for {key ports} $groups {
  lassign $key direction unit
  set ports [get_ports $ports]
  set pin   [dict get $reference $unit]
  if {$direction eq "INPUT"} {
    set_input_delay  -clock clk -reference_pin $pin -max $port_max $ports
    set_input_delay  -clock clk -reference_pin $pin -min $port_min $ports
  } else {
    set_output_delay -clock clk -reference_pin $pin -max $port_max $ports
    set_output_delay -clock clk -reference_pin $pin -min $port_min $ports
  }
  puts [format "port reference %-48s %5d %s ports" [dict get $reference_name $unit] [llength $ports] [string tolower $direction]]
}
