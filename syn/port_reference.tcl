# =============================================================================
# port_reference.tcl : port budgets timed from the built clock tree
# =============================================================================

# From clock tree synthesis on, each port budget counts from the clock's
# arrival at a flop of the unit that the port serves. The SoC's flop beside
# the port is clocked by a tree balanced with this one, so that arrival stands
# for its clock at every corner. The reset joins the data ports here, once
# placement has buffered its fan-out.

set port_max   [expr {0.30 * [get_property [get_clocks clk] period]}]
set port_min   0
set walk_depth 64

# Input hold is timed 30 ps harder than the budget. An input's capturing flop
# can lie far from its unit's reference flop, and detailed routing moved their
# clocks up to 43 ps further apart than the global routes that hold repair saw.
set input_hold_reserve 30

# -----------------------------------------------------------------------------
# Reference flop of each unit
# -----------------------------------------------------------------------------

# A unit is the first path component of a cell name. The flop of the unit
# with the first name stands for all its flops. RAM macros also have
# clock-to-output arcs, and are passed over.
proc unit_of {name} {
  set name [string map {\\ ""} $name]
  set cut  [string first / $name]
  expr {$cut < 0 ? "" : [string range $name 0 [expr {$cut - 1}]]}
}

set reference {}
foreach pin [all_registers -clock clk -clock_pins] {
  set cell [get_cells -of_objects $pin]
  set unit [unit_of [get_full_name $pin]]
  if {$unit eq "" || [get_property $cell is_memory] || [get_property $cell is_macro]} {
    continue
  }
  if {![dict exists $reference $unit]
      || [string compare [get_full_name $pin] [get_full_name [dict get $reference $unit]]] < 0} {
    dict set reference $unit $pin
  }
}
if {[dict size $reference] == 0} {
  error "no flop of a unit is clocked by clk"
}

# -----------------------------------------------------------------------------
# Unit of each port
# -----------------------------------------------------------------------------

# Top-level cells (port buffers, glue) are walked through, breadth first,
# until a unit cell is reached. A bus whose pins lie on the far edge from its
# unit reaches it through a long buffer chain, so the walk goes up to 64 cells.
proc port_unit {bterm depth_limit} {
  set into  [expr {[$bterm getIoType] eq "INPUT" ? "INPUT" : "OUTPUT"}]
  set out   [expr {$into eq "INPUT" ? "OUTPUT" : "INPUT"}]
  set nets  [list [$bterm getNet]]
  set seen  {}
  for {set depth 0} {$depth < $depth_limit && $nets ne ""} {incr depth} {
    set units {}
    set next  {}
    foreach net $nets {
      foreach iterm [$net getITerms] {
        if {[$iterm getIoType] ne $into} {
          continue
        }
        set inst [$iterm getInst]
        set unit [unit_of [$inst getName]]
        if {$unit ne ""} {
          lappend units $unit
        } elseif {![dict exists $seen [$inst getName]]} {
          dict set seen [$inst getName] 1
          foreach other [$inst getITerms] {
            set other_net [$other getNet]
            if {$other_net ne "NULL" && [$other getIoType] eq $out
                && [$other_net getSigType] ni {POWER GROUND}} {
              lappend next $other_net
            }
          }
        }
      }
    }
    if {$units ne ""} {
      return [lindex [lsort $units] 0]
    }
    set nets $next
  }
  if {$nets ne ""} {
    error "port [$bterm getName] reaches no unit within $depth_limit cells"
  }
  return ""
}

# A port that reaches no unit (an input that nothing reads, a tied output)
# takes the first unit's flop, as any flop of the balanced tree stands for
# the far side
set first_unit [lindex [lsort [dict keys $reference]] 0]
set groups {}
set apart  {}
foreach bterm [[ord::get_db_block] getBTerms] {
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
if {$apart ne ""} {
  puts "port reference of $first_unit for [llength $apart] ports that reach no unit,\
    such as [lrange $apart 0 7]"
}

# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------

unset_input_delay  -clock soc_clk [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
unset_output_delay -clock soc_clk [all_outputs]
delete_clock soc_clk

dict for {key ports} $groups {
  lassign $key direction unit
  set pin [dict get $reference $unit]
  if {$direction eq "INPUT"} {
    set command set_input_delay
    set min     [expr {$port_min - $input_hold_reserve}]
  } else {
    set command set_output_delay
    set min     $port_min
  }
  $command -clock clk -reference_pin $pin -max $port_max [get_ports $ports]
  $command -clock clk -reference_pin $pin -min $min [get_ports $ports]
  puts [format "port reference %-48s %5d %s ports" [get_full_name $pin] [llength $ports] \
    [string tolower $direction]]
}
