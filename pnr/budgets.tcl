# ============================================================================
# budgets.tcl : unit port delays from the timing of dld_top
# ============================================================================

# The synthesized netlist of dld_top is timed at the slow corner with the
# unit tops kept, so every unit port is a pin of the hierarchy. Each unit
# port gets the share of the period that its paths in dld_top leave it, and
# one SDC fragment per unit is written into BUDGET_OUT.
foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design -hier dld_top
read_sdc $::env(BUDGET_SDC)

set period [get_property [get_clocks core_clk] period]

# ============================================================================
# Shares of a boundary
# ============================================================================
# A path that crosses a boundary with arrival A and required time R there
# has R - A to spare. The spare time of the worst path through a unit input
# is shared equally among the unit segments of that path, so a unit that the
# path only passes through keeps a share for its port wires as well as a unit
# that launches or captures it. At the boundary in front of segment k of n
# the split is A + (R - A) (k - 1) / n, which is the half split for a path
# between two units.
proc finite {value} {
  expr {[string is double -strict $value] && abs($value) < 1e20}
}

proc late_arrival {pin} {
  set worst ""
  foreach edge {rise fall} {
    set value [get_property $pin arrival_max_$edge]
    if {[finite $value] && ($worst eq "" || $value > $worst)} {
      set worst $value
    }
  }
  return $worst
}

proc early_required {pin} {
  set worst ""
  foreach edge {rise fall} {
    set value [get_property $pin required_max_$edge]
    if {[finite $value] && ($worst eq "" || $value < $worst)} {
      set worst $value
    }
  }
  return $worst
}

# Boundary time between the two sides of a path through one boundary
proc split_time {arrival required} {
  expr {$arrival + ($required - $arrival) / 2.0}
}

# Unit segments of a path in launch order, as instance names, and the index
# of the segment that the first of the given pins belongs to. Cells of
# dld_top's own glue belong to no unit and are passed over.
proc path_units {path_end entry_pins} {
  set names {}
  foreach pin [[$path_end path] pins] {
    set names [linsert $names 0 [get_full_name $pin]]
  }
  set units {}
  set entry -1
  foreach name $names {
    set parts [split $name /]
    if {[llength $parts] < 2 || ![string match "u_*" [lindex $parts 0]]} {
      continue
    }
    if {[lindex $units end] ne [lindex $parts 0]} {
      lappend units [lindex $parts 0]
    }
    if {$entry < 0 && $name in $entry_pins} {
      set entry [expr {[llength $units] - 1}]
    }
  }
  list $units $entry
}

# Boundary time at a unit input on one path, which enters the unit at one of
# its loads
proc path_time {path_end entry_pins arrival required} {
  lassign [path_units $path_end $entry_pins] units before
  if {[llength $units] < 2 || $before < 1} {
    return [split_time $arrival $required]
  }
  expr {$arrival + ($required - $arrival) * $before / double([llength $units])}
}

# Boundary time at a unit input: the earlier of that of the worst path
# through it and that of the worst path through it that also leaves the unit.
# The second keeps the split of a chain of feed-throughs consistent where the
# worst path through the input ends in the unit itself.
proc path_split {pin loads unit_outputs arrival required} {
  set entry_pins {}
  foreach load $loads {
    lappend entry_pins [get_full_name $load]
  }
  set times {}
  set ends [find_timing_paths -through $pin -path_delay max \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] > 0} {
    lappend times [path_time [lindex $ends 0] $entry_pins $arrival $required]
  }
  set ends [find_timing_paths -through $pin -through $unit_outputs -path_delay max \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] > 0} {
    lappend times [path_time [lindex $ends 0] $entry_pins $arrival $required]
  }
  if {[llength $times] == 0} {
    return [split_time $arrival $required]
  }
  tcl::mathfunc::min {*}$times
}

proc leaf_pins {net direction} {
  set pins {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![get_property $pin is_hierarchical]
        && [get_property $pin direction] eq $direction} {
      lappend pins $pin
    }
  }
  return $pins
}

# Ports with a timing of their own in the unit constraints. The core reset
# is one net without buffers before layout, so its timing here says nothing
# of the reset tree that layout builds.
proc budgeted_port {name} {
  expr {$name ni {clk rst_n} && ![string match "adc_*" $name]}
}

proc inside_net {instance port} {
  set net [get_nets -quiet "$instance/$port"]
  if {[llength $net] != 1} {
    error "no net of port $port inside $instance"
  }
  return $net
}

# ============================================================================
# Inputs: the boundary time at each unit input
# ============================================================================
set units $::env(BUDGET_UNITS)
array set split_at {}
set rows {}

foreach unit $units {
  set instance u_$unit
  if {[llength [get_cells -quiet $instance]] != 1} {
    error "dld_top has no instance $instance"
  }
  set unit_outputs {}
  foreach pin [get_pins $instance/*] {
    if {[get_property $pin direction] eq "output"} {
      lappend unit_outputs $pin
    }
  }
  foreach pin [get_pins $instance/*] {
    set port [string range [get_full_name $pin] [string length $instance/] end]
    if {[get_property $pin direction] ne "input" || ![budgeted_port $port]} {
      continue
    }
    set outside [get_nets -quiet -of_objects $pin]
    set top_ports [get_ports -quiet -of_objects $outside]
    set loads [leaf_pins [inside_net $instance $port] input]
    set arrival ""
    set required ""
    foreach load $loads {
      set value [late_arrival $load]
      if {$value ne "" && ($arrival eq "" || $value > $arrival)} {
        set arrival $value
      }
      set value [early_required $load]
      if {$value ne "" && ($required eq "" || $value < $required)} {
        set required $value
      }
    }

    # A port of dld_top keeps the delay of dld_top's own constraints
    if {[llength $top_ports] > 0} {
      set arrival [late_arrival [lindex $top_ports 0]]
      set kind top
      set split $arrival
    } elseif {[llength $loads] == 0} {
      set kind unused
      set split ""
    } elseif {$arrival eq "" || $required eq ""} {
      set kind untimed
      set split ""
    } else {
      set kind split
      set split [path_split $pin $loads $unit_outputs $arrival $required]
    }
    if {$split ne ""} {
      set split_at([get_full_name $pin]) $split
    }
    lappend rows [list $unit $port input $kind $arrival $required $split]
  }
}

# ============================================================================
# Outputs: the earliest boundary time among the loads of each unit output
# ============================================================================
foreach unit $units {
  set instance u_$unit
  foreach pin [get_pins $instance/*] {
    set port [string range [get_full_name $pin] [string length $instance/] end]
    if {[get_property $pin direction] ne "output" || ![budgeted_port $port]} {
      continue
    }
    set arrival ""
    set drivers [leaf_pins [inside_net $instance $port] output]
    foreach driver $drivers {
      set value [late_arrival $driver]
      if {$value ne "" && ($arrival eq "" || $value > $arrival)} {
        set arrival $value
      }
    }

    set outside [get_nets -quiet -of_objects $pin]
    set split ""
    set required ""
    set kind untimed
    foreach load [get_pins -quiet -of_objects $outside] {
      set name [get_full_name $load]
      if {$name eq [get_full_name $pin]} {
        continue
      }
      if {[get_property $load is_hierarchical]} {
        if {[info exists split_at($name)]} {
          set time $split_at($name)
          set kind split
        } else {
          continue
        }
      } elseif {[get_property $load direction] eq "input"} {
        set value [early_required $load]
        if {$arrival eq "" || $value eq ""} {
          continue
        }
        set time [split_time $arrival $value]
        set kind split
      } else {
        continue
      }
      if {$split eq "" || $time < $split} {
        set split $time
      }
    }
    foreach top_port [get_ports -quiet -of_objects $outside] {
      if {[get_property $top_port direction] ne "output"} {
        continue
      }
      set value [early_required $top_port]
      if {$value ne "" && ($split eq "" || $value < $split)} {
        set split $value
        set kind top
      }
    }
    foreach load [leaf_pins $outside input] {
      set value [early_required $load]
      if {$value ne "" && ($required eq "" || $value < $required)} {
        set required $value
      }
    }
    if {[llength $drivers] == 0} {
      set kind unused
    }
    lappend rows [list $unit $port output $kind $arrival $required $split]
  }
}

# ============================================================================
# Fragments and table
# ============================================================================
file mkdir $::env(BUDGET_OUT)
set table [open $::env(BUDGET_OUT)/budgets.txt w]
puts $table [format "%-9s %-34s %-6s %-8s %9s %9s %9s %9s" \
  unit port dir kind arrival required split delay]

proc figure {value} {
  if {$value eq ""} {
    return -
  }
  format %.1f $value
}

foreach unit $units {
  set handle [open $::env(BUDGET_OUT)/dld_$unit.sdc w]
  puts $handle "# Port budgets of dld_$unit from the timing of dld_top, written by"
  puts $handle "# pnr/budgets.tcl. The file that reads it sets budget_clock and"
  puts $handle "# budget_untimed_max, which serves ports that dld_top does not time."
  set count 0
  foreach row $rows {
    lassign $row row_unit port direction kind arrival required split
    if {$row_unit ne $unit} {
      continue
    }
    if {$split eq ""} {
      set delay {$budget_untimed_max}
      set shown -
    } elseif {$direction eq "input"} {
      set delay [format %.1f $split]
      set shown $delay
    } else {
      set delay [format %.1f [expr {$period - $split}]]
      set shown $delay
    }
    set command [expr {$direction eq "input" ? "set_input_delay" : "set_output_delay"}]
    puts $handle "$command -clock \$budget_clock -max $delay \[get_ports {$port}\]"
    puts $table [format "%-9s %-34s %-6s %-8s %9s %9s %9s %9s" $unit $port \
      $direction $kind [figure $arrival] [figure $required] [figure $split] $shown]
    incr count
  }
  puts $handle "set budget_port_count $count"
  close $handle
  puts "dld_$unit: $count ports"
}
close $table
