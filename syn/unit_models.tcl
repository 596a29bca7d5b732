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
write_timing_model -library_name ${unit}_$::env(MODEL_CORNER) -cell_name $unit $::env(MODEL_OUT)
puts "MODEL $unit $::env(MODEL_CORNER) written"

# EARLIEST OUTPUTS
# The model has a single delay per arc, the latest, so hold at the next unit would be
# timed from the latest clock-to-output. The earliest delay of every output from a
# register, and from an input through the unit, is written beside the model for
# make pnr-top to time hold with. Inputs that arrive 1000 ns late leave only the
# register paths, and 1000 ns early only the paths from inputs.
set data_inputs [all_inputs -no_clocks]
set earliest [open $::env(MODEL_OUT).min w]
foreach {source offset} {register 1000.0 input -1000.0} {
  set_input_delay -min $offset -clock [all_clocks] $data_inputs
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
close $earliest
puts "MODEL $unit $::env(MODEL_CORNER) earliest outputs written"
