# Inputs are launched for hold at the clock pin of the earliest sink of the tree (see the
# constraints). The tree exists only after CTS, so the reference named in the constraints is moved
# here, after CTS and before every hold repair and check.

# Earliest sink of core_clock at one corner, as the pin name and its latency
proc agd_earliest_sink { corner } {
  sta::redirect_string_begin
  report_clock_latency -clocks core_clock -scenes $corner -digits 3
  set text [sta::redirect_string_end]

  # The first network latency line of the rise section holds the minimum.
  if { ![regexp -line {^\s*([-0-9.]+)\s+network latency (\S+)\s*$} $text -> latency name] } {
    error "no clock latency of core_clock at $corner"
  }
  regexp -line {^\s*([-0-9.]+)\s+[-0-9.]+\s+source latency} $text -> source
  return [list $name [expr { $source + $latency }]]
}

# Launch time of the inputs at one corner, read from the worst hold path of an input
proc agd_input_launch { inputs corner } {
  set path_ends [find_timing_paths -path_delay min -from $inputs -scenes $corner \
    -group_path_count 1 -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    error "no hold path from an input at $corner"
  }
  set first [lindex [get_property [lindex $path_ends 0] points] 0]
  return [get_property $first arrival]
}

# The minimum delays of the inputs stay one input delay per port, which is only given a new
# reference and never removed. OpenSTA leaves a removed input delay in its table of reference
# pins, and the flow's CTS report stopped with ORD-2018 when the delays were removed and set
# again. With -add_delay the smaller of the old and the new value is kept.
proc agd_set_input_hold { inputs name delay } {
  set pin [sta::find_pin $name]
  if { $pin eq "NULL" } {
    error "no pin $name"
  }
  set_input_delay -clock core_clock -min $delay -reference_pin $pin -add_delay $inputs
}

# Refer the minimum input delays to the earliest sink. Where the earliest sink differs between
# the corners, the pin that is late by less at the other corner is taken, and the delay is
# lowered by that difference, so that no input launches later than the earliest sink at either
# corner. Returns the pin, the delay and the latency of the earliest sink at each corner.
proc agd_refer_input_hold { } {
  set inputs [all_inputs -no_clocks]
  set corners {WC BC}
  set delay $::env(AGD_INPUT_DELAY_MIN)
  set candidates {}
  foreach corner $corners {
    lassign [agd_earliest_sink $corner] name($corner) earliest($corner)
    if { [lsearch -exact $candidates $name($corner)] < 0 } {
      lappend candidates $name($corner)
    }
  }

  # REFERENCE PIN
  # Each candidate is compared with the earliest sink of each corner by the launch time of the
  # inputs, so the delay cancels out.
  set best [lindex $candidates 0]
  set best_late 0.0
  if { [llength $candidates] > 1 } {
    foreach corner $corners {
      agd_set_input_hold $inputs $name($corner) $delay
      set first_launch($corner) [agd_input_launch $inputs $corner]
    }
    set best ""
    foreach candidate $candidates {
      agd_set_input_hold $inputs $candidate $delay
      set late 0.0
      foreach corner $corners {
        set excess [expr { [agd_input_launch $inputs $corner] - $first_launch($corner) }]
        set late [expr { max($late, $excess) }]
      }
      if { $best eq "" || $late < $best_late } {
        set best $candidate
        set best_late $late
      }
    }
  }
  agd_set_input_hold $inputs $best [expr { $delay - $best_late }]

  # Delay in force, measured at a corner where the reference is the earliest sink
  foreach corner $corners {
    if { $name($corner) eq $best } {
      set applied [expr { [agd_input_launch $inputs $corner] - $earliest($corner) }]
      break
    }
  }
  return [list $best $applied $earliest(WC) $earliest(BC)]
}
