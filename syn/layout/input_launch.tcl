# launch of the unit inputs on the unit's own clock tree

proc launch_offset {} {
  set channel [open $::env(LAYOUT_SDC_FILE) r]
  set text [read $channel]
  close $channel
  if {![regexp -line {^set io_min_in_delay\s+(\S+)} $text -> offset]} {
    error "no io_min_in_delay in $::env(LAYOUT_SDC_FILE)"
  }
  return $offset
}

# early arrival of one clock edge at a pin, in ps after the ideal edge
proc edge_arrival {pin corner edge} {
  set clock [get_name [get_clocks clk]]
  set mark [expr {$edge eq "rise" ? "^" : "v"}]
  with_output_to_variable text { report_arrival -scene $corner -digits 3 $pin }
  foreach line [split $text "\n"] {
    if {[string first "($clock $mark)" $line] != 0} {
      continue
    }
    if {[regexp {(-?[0-9]+(?:\.[0-9]+)?):} $line -> arrival]} {
      if {$edge eq "fall"} {
        set arrival [expr {$arrival - [get_property [get_clocks clk] period] / 2.0}]
      }
      return $arrival
    }
  }
  error "no $edge arrival of $clock at [get_full_name $pin] at $corner"
}

# earliest rising arrival of each corner over every register clock pin, and
# the pin to count the minimum input delay from
# The delay counts from the falling edge at the chosen pin, so that pin's
# fall-to-rise difference is taken off as well as its distance from the
# earliest leaf. The pin with the smallest such shift over both corners is
# chosen, so the shift stays near the tree's own difference of edges.
proc tree_reference {corners} {
  set pins [all_registers -edge_triggered -clock_pins]
  foreach corner $corners {
    set earliest($corner) ""
  }
  foreach pin $pins {
    set name [get_full_name $pin]
    foreach corner $corners {
      set rise($name,$corner) [edge_arrival $pin $corner rise]
      set fall($name,$corner) [edge_arrival $pin $corner fall]
      if {$earliest($corner) eq "" || $rise($name,$corner) < $earliest($corner)} {
        set earliest($corner) $rise($name,$corner)
      }
    }
  }
  set best_pin ""
  set best_shift ""
  foreach pin $pins {
    set name [get_full_name $pin]
    set shift ""
    foreach corner $corners {
      set need [expr {$fall($name,$corner) - $earliest($corner)}]
      if {$shift eq "" || $need > $shift} {
        set shift $need
      }
    }
    if {$best_shift eq "" || $shift < $best_shift} {
      set best_pin $pin
      set best_shift $shift
    }
  }
  set result [dict create pin $best_pin shift $best_shift]
  foreach corner $corners {
    dict set result earliest $corner $earliest($corner)
    dict set result fall $corner [set fall([get_full_name $best_pin],$corner)]
  }
  return $result
}

# launch of the minimum input delay at one corner, as the hold report
# gives it
proc input_launch {corner} {
  with_output_to_variable text {
    report_checks -path_delay min -from [all_inputs -no_clocks] -scenes $corner \
      -group_path_count 1 -digits 3
  }
  if {![regexp -line {^\s*\S+\s+(\S+)\s+[v^]\s+input external delay} $text -> launch]} {
    error "no hold path from an input at $corner"
  }
  return $launch
}
