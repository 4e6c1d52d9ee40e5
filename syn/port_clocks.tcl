# Port clocks from the built clock tree

# The budgets take every register as clocked at the same time, so each port's delays count from a
# register or macro at its other end. One port keeps one reference, so its other delay moves by the
# widest gap to its other registers and to the inputs that reach it, with the early and late
# arrivals that the timer uses. That times every path through a port at least as strictly as
# against its own register's clock, and more strictly where the clocks spread. The exception is a
# port whose reference is the register at its other end, where the timer credits the common clock
# path and the check is lenient by up to that clock's difference of late and early arrival.

# Find the budgets beside this script
set ::port_clocks_constraints [file join [file dirname [file normalize [info script]]] constraints.sdc]

# Time each register's clock, early and late, at each corner
proc port_clock_arrivals {instances} {
  set arrivals [dict create]
  foreach corner $::env(CORNERS) {
    foreach {delay edge} {max early min late} {
      set ends [find_timing_paths -to $instances -path_delay $delay -corner $corner \
        -group_path_count 100000000 -endpoint_path_count 1]
      foreach end $ends {
        if {![$end is_check]} {
          continue
        }
        set instance [get_full_name [[$end pin] instance]]
        dict set arrivals $instance $corner $edge [expr {[$end target_clk_delay] * 1e12}]
        if {![dict exists $arrivals $instance pin]} {
          dict set arrivals $instance pin [get_full_name [[$end target_clk_path] pin]]
        }
      }
    }
  }
  return $arrivals
}

# Rank a register by one arrival summed over the corners
proc port_clock_rank {arrivals name edge} {
  set sum 0.0
  foreach corner $::env(CORNERS) {
    set sum [expr {$sum + [dict get $arrivals $name $corner $edge]}]
  }
  return $sum
}

# Find the widest gaps over the corners between a reference and a port's registers, the reference
# launching late and capturing early and each register the other way
proc port_clock_gaps {arrivals names reference} {
  set up ""
  set down ""
  foreach name $names {
    foreach corner $::env(CORNERS) {
      set after [expr {[dict get $arrivals $name $corner early] - [dict get $arrivals $reference $corner late]}]
      set before [expr {[dict get $arrivals $name $corner late] - [dict get $arrivals $reference $corner early]}]
      if {$up eq "" || $after > $up} {
        set up $after
      }
      if {$down eq "" || $before < $down} {
        set down $before
      }
    }
  }
  return [list $up $down]
}

# Split the far ends of a port's paths into ports and registers
proc port_ends {port pins} {
  set ports [dict create]
  set names [dict create]
  foreach pin $pins {
    set name [get_full_name [$pin instance]]
    if {$name ne ""} {
      dict set names $name 1
    } elseif {[get_full_name $pin] ne [get_full_name $port]} {
      dict set ports [get_full_name $pin] 1
    }
  }
  return [list [dict keys $ports] [dict keys $names]]
}

proc set_port_clocks {} {
  # Read the budgets
  set ::port_budgets_only 1
  uplevel #0 [list source $::port_clocks_constraints]
  unset ::port_budgets_only

  # Find the registers and macros at the other end of each port, and the ports it reaches
  set ends [dict create]
  set instances [dict create]
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  foreach port $inputs {
    dict set ends [get_full_name $port] [port_ends $port [get_fanout -from $port -endpoints_only -flat]]
  }
  foreach port $outputs {
    dict set ends [get_full_name $port] [port_ends $port [get_fanin -to $port -startpoints_only -flat]]
  }
  dict for {port end} $ends {
    foreach name [lindex $end 1] {
      dict set instances $name 1
    }
  }
  if {[dict size $instances] == 0} {
    error "port clocks: no register or macro reaches a port"
  }

  # Time their clocks
  set arrivals [port_clock_arrivals [get_cells [dict keys $instances]]]
  foreach name [dict keys $instances] {
    foreach corner $::env(CORNERS) {
      foreach edge {early late} {
        if {![dict exists $arrivals $name $corner $edge]} {
          error "port clocks: no clock arrival at $name, $edge at $corner"
        }
      }
    }
  }

  # Take the median register for ports that reach no register
  set order [lsort -real -index 1 [lmap name [dict keys $instances] {
    list $name [port_clock_rank $arrivals $name early]
  }]]
  set median [lindex $order [expr {[llength $order] / 2}] 0]

  # Drop the delays counted from the ideal clock
  set clock [get_clocks core_clock]
  suppress_message STA 3442
  set failed [catch {
    foreach old {io_clock core_clock} {
      unset_input_delay -clock [get_clocks $old] $inputs
      unset_output_delay -clock [get_clocks $old] $outputs
    }
  } message options]
  unsuppress_message STA 3442
  if {$failed} {
    return -options $options $message
  }

  # Clock each input at its earliest register
  set moves [dict create]
  set references [dict create]
  set widest 0.0
  foreach port $inputs {
    lassign [dict get $ends [get_full_name $port]] ports names
    set reference $median
    set up 0.0
    set down 0.0
    if {[llength $names] > 0} {
      set reference [lindex [lsort -real -index 1 [lmap name $names {
        list $name [port_clock_rank $arrivals $name early]
      }]] 0 0]
      lassign [port_clock_gaps $arrivals $names $reference] up down
    }
    dict set moves [get_full_name $port] [list $reference $up $down]
    dict set references $reference 1
    set pin [get_pins [dict get $arrivals $reference pin]]
    set arrival [port_arrival $port]
    set_input_delay -max [expr {$arrival + $up}] -clock $clock -reference_pin $pin $port
    set_input_delay -min [expr {$::arrival_min + $down}] -clock $clock -reference_pin $pin -add_delay $port
    set widest [expr {max($widest, abs($up), abs($down))}]
  }

  # Clock each output at its latest register, moved further for the inputs that reach it
  foreach port $outputs {
    lassign [dict get $ends [get_full_name $port]] ports names
    set reference $median
    set up ""
    set down ""
    if {[llength $names] > 0} {
      set reference [lindex [lsort -real -decreasing -index 1 [lmap name $names {
        list $name [port_clock_rank $arrivals $name late]
      }]] 0 0]
      lassign [port_clock_gaps $arrivals $names $reference] up down
    }
    foreach input $ports {
      lassign [dict get $moves $input] input_reference input_up input_down
      foreach corner $::env(CORNERS) {
        set skew_setup [expr {[dict get $arrivals $input_reference $corner late] \
          - [dict get $arrivals $reference $corner early]}]
        set skew_hold [expr {[dict get $arrivals $input_reference $corner early] \
          - [dict get $arrivals $reference $corner late]}]
        set bound_down [expr {$input_up + $skew_setup}]
        set bound_up [expr {$input_down + $skew_hold}]
        if {$down eq "" || $bound_down < $down} {
          set down $bound_down
        }
        if {$up eq "" || $bound_up > $up} {
          set up $bound_up
        }
      }
    }
    if {$up eq ""} {
      set up 0.0
      set down 0.0
    }
    dict set references $reference 1
    set pin [get_pins [dict get $arrivals $reference pin]]
    set arrival [port_arrival $port]
    set_output_delay -max [expr {$::budget - $arrival - $down}] -clock $clock -reference_pin $pin $port
    set_output_delay -min [expr {-$::arrival_min - $up}] -clock $clock -reference_pin $pin -add_delay $port
    set widest [expr {max($widest, abs($up), abs($down))}]
  }

  # Report the median register, the references and the widest move
  set line [list port_clock [dict get $arrivals $median pin]]
  foreach corner $::env(CORNERS) {
    lappend line ${corner}_ps [format %.1f [dict get $arrivals $median $corner early]]
  }
  lappend line registers [dict size $instances] references [dict size $references] \
    widest_move_ps [format %.1f $widest]
  puts [join $line " "]
  return [join $line " "]
}
