# Timing model of one routed unit at one corner, run by OpenROAD.
# Each corner runs alone, because with two corners loaded write_timing_model takes the
# clock-to-output delays of both and so writes the slow ones into the fast model.
foreach lib $::env(MODEL_LIBS) {
  read_liberty $lib
}
read_db $::env(MODEL_ODB)
read_sdc $::env(MODEL_SDC)
read_spef $::env(MODEL_SPEF)

# The model takes the unit's own clock tree, so its clock-to-output arcs hold the
# insertion delay and its setup and hold arcs are measured at the clock port. The
# writer sets the port delays and loads of the SDC aside, so the port budget does not
# enter the model. The driving cell of the inputs stays and sets their slew.
set_propagated_clock [all_clocks]
report_clock_latency
puts [format "MODEL %s %s setup_slack %.3f hold_slack %.3f" $::env(MODEL_UNIT) $::env(MODEL_CORNER) \
  [sta::worst_slack -max] [sta::worst_slack -min]]

set unit $::env(MODEL_UNIT)
set corner $::env(MODEL_CORNER)
write_timing_model -library_name ${unit}_$corner -cell_name $unit $::env(MODEL_OUT)
puts "MODEL $unit $corner written"

# CLOCK INSERTION
# The unit's own insertion delay at this corner, from its clock pin to the clock pins
# of its registers and macros on the routed tree (rising edge), for make pnr-top to
# drive the clock pin that much ahead of the block's common insertion delay. The
# insertion delay is the middle of the earliest and the latest arrival: a register of
# the unit may launch or capture any path between units, and the middle leaves every
# register within half the unit's skew of the common insertion delay, the least that
# one number can. The mean and the extremes are written beside it. Clock gates are
# left out, since they pass the clock on to registers that are counted.
set clock [get_clocks -filter "is_virtual==0"]
if {[llength $clock] != 1} {
  error "MODEL $unit $corner has [llength $clock] clocks with a source, not one"
}
set arrivals {}
foreach pin [all_registers -clock_pins] {
  if {[string match "*gcp*" [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  set arrival [get_property $pin arrival_max_rise]
  if {[string is double -strict $arrival] && abs($arrival) < 1e6} {
    lappend arrivals $arrival
  }
}
if {[llength $arrivals] == 0} {
  error "MODEL $unit $corner has no register clock pin with a clock arrival"
}
set earliest_clock [tcl::mathfunc::min {*}$arrivals]
set latest_clock [tcl::mathfunc::max {*}$arrivals]
set insertion [expr {($earliest_clock + $latest_clock) / 2.0}]
set mean [expr {[tcl::mathop::+ {*}$arrivals] / [llength $arrivals]}]
set file [open $::env(MODEL_OUT).clock w]
puts $file [format "insertion %.4f earliest %.4f latest %.4f mean %.4f sinks %d" \
  $insertion $earliest_clock $latest_clock $mean [llength $arrivals]]
close $file
puts [format "MODEL %s %s clock insertion %.3f ns (earliest %.3f, latest %.3f, mean %.3f, %d sinks)" \
  $unit $corner $insertion $earliest_clock $latest_clock $mean [llength $arrivals]]

# EARLIEST OUTPUTS
# The model has a single delay per arc, the latest, so hold at the next unit would be
# timed from the latest clock-to-output. The earliest delay of every output from a
# register, and from an input through the unit, is written beside the model for
# make pnr-top to time hold with. Inputs that arrive 1000 ns late leave only the
# register paths, and 1000 ns early only the paths from inputs. The input delays of
# the SDC, against the virtual clock of the ports, are removed first, and the offsets
# refer to the unit's own clock, which has no source latency.
set data_inputs [all_inputs -no_clocks]
unset_input_delay $data_inputs
set earliest [open $::env(MODEL_OUT).min w]
foreach {source offset} {register 1000.0 input -1000.0} {
  set_input_delay -min $offset -clock $clock $data_inputs
  foreach port [all_outputs] {
    set path_ends [find_timing_paths -to $port -path_delay min -group_path_count 1]
    if {[llength $path_ends] == 0} {
      continue
    }
    set arrival [get_property [lindex [get_property [lindex $path_ends 0] points] end] arrival]
    if {$source eq "register" && $arrival < 500.0} {
      puts $earliest [format "register %s %.4f" [get_full_name $port] $arrival]
    } elseif {$source eq "input" && $arrival < -500.0} {
      puts $earliest [format "input %s %.4f" [get_full_name $port] [expr {$arrival - $offset}]]
    }
  }
}

# An input that nothing inside the unit reads has no arc in the model, which
# make pnr-top would otherwise take for an untimed path.
foreach port $data_inputs {
  set loads 0
  foreach object [get_fanout -from $port -flat -pin_levels 1] {
    if {[get_full_name $object] ne [get_full_name $port]} {
      incr loads
    }
  }
  if {$loads == 0} {
    puts $earliest "unused [get_full_name $port] 0"
  }
}

# An output that a tie cell drives has no arc in the model either. It is written with
# its value, for make pnr-top to hold the pin at that value.
foreach bterm [[ord::get_db_block] getBTerms] {
  set net [$bterm getNet]
  if {[$bterm getIoType] ne "OUTPUT" || $net eq "NULL"} {
    continue
  }
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] ne "OUTPUT"} {
      continue
    }
    switch -glob [[[$iterm getInst] getMaster] getName] {
      sg13g2_tiehi* { puts $earliest "constant [$bterm getName] 1" }
      sg13g2_tielo* { puts $earliest "constant [$bterm getName] 0" }
    }
  }
}
close $earliest
puts "MODEL $unit $::env(MODEL_CORNER) earliest outputs written"
