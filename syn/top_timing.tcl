# Timing of tev_top from the models of its routed units and its own glue logic at one
# corner, run by OpenSTA.
set corner $::env(TOP_CORNER)
set out $::env(TOP_OUT)
foreach lib $::env(TOP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TOP_NETLIST)
link_design tev_top
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
set wire $::env(TOP_WIRE)
set units $::env(TOP_UNITS)

# Units timed from their synthesized netlists have no reset tree, so their recovery
# and removal checks are left out.
if {$::env(TOP_SYNTHESIZED) ne ""} {
  set sta_recovery_removal_checks_enabled 0
}

# OWNERS
# A pin belongs to a unit instance (the model cell itself, or a cell inside a unit
# that is timed from its netlist), to a register outside the units, or to the glue
# logic between them, given as "".
set port_owner "port"
source [file join [file dirname [info script]] unit_owners.tcl]

proc leaf_drivers {pin} {
  set drivers {}
  foreach object [get_fanin -to $pin -flat -pin_levels 1] {
    set direction [get_property $object direction]
    if {[is_port $object] ? $direction eq "input" : $direction eq "output"} {
      lappend drivers $object
    }
  }
  return $drivers
}

proc leaf_loads {pin} {
  set loads {}
  foreach object [get_fanout -from $pin -flat -pin_levels 1] {
    if {![is_port $object] && [get_property $object direction] eq "input"} {
      lappend loads $object
    }
  }
  return $loads
}

# Owners of the sources of a driver, back through the glue logic.
set sources_cache [dict create]
proc source_owners {driver} {
  global sources_cache
  set name [get_full_name $driver]
  if {[dict exists $sources_cache $name]} {
    return [dict get $sources_cache $name]
  }
  set owners [pin_owner $driver]
  if {$owners eq ""} {
    foreach pin [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction==input"] {
      foreach source [leaf_drivers $pin] {
        lappend owners {*}[source_owners $source]
      }
    }
    set owners [lsort -unique $owners]
  }
  dict set sources_cache $name $owners
  return $owners
}

# RECEIVING PINS
# The input pins of every unit, with the pins that load them (the model pin itself, or
# the cells behind a hierarchical pin), and the data pins of the registers outside the
# units.
set receivers {}
dict for {instance cell} $unit_cells {
  set hierarchical [get_property $cell is_hierarchical]
  foreach pin [get_pins -of_objects $cell -filter "direction==input"] {
    if {$hierarchical} {
      set loads {}
      foreach load [leaf_loads $pin] {
        if {[pin_owner $load] eq $instance} {
          lappend loads $load
        }
      }
    } else {
      set loads [list $pin]
    }
    lappend receivers [list $instance $pin $loads]
  }
}
foreach pin [all_registers -data_pins] {
  set owner [pin_owner $pin]
  if {[dict exists $glue_registers $owner]} {
    lappend receivers [list $owner $pin [list $pin]]
  }
}

# WIRE ALLOWANCE
# Every crossing between two units, or between a unit and a register outside the
# units, gets W on the last net before the receiving pin, as make budget counts them.
# Glue logic on the way is timed as it is, and ports of tev_top keep their fixed
# budget. The allowance is a maximum delay only, since a longer wire would help hold.
set wired 0
set crossing_inputs {}
foreach receiver $receivers {
  lassign $receiver owner pin loads
  set drivers [leaf_drivers $pin]
  if {[llength $drivers] == 0} {
    continue
  }
  set driver [lindex $drivers 0]
  set crossing 0
  foreach source [source_owners $driver] {
    if {$source ne $owner && $source ne "port"
        && !([dict exists $glue_registers $source] && [dict exists $glue_registers $owner])} {
      set crossing 1
    }
  }
  if {!$crossing} {
    continue
  }
  foreach load $loads {
    set_assigned_delay -net -max -from $driver -to $load $wire
    incr wired
  }
  if {[dict exists $module_of $owner]} {
    lappend crossing_inputs [list $owner $pin $loads]
  }
}
puts "TOP $corner wire_allowance $wired loads"

# CLOCK LATENCY
# Every register of the block sees the clock at the common insertion delay T, so the
# clock has a source latency of T, which also moves the fixed budget of the ports of
# tev_top with it. The registers outside the units, and those of a unit timed from its
# netlist, are reached through the clock net of the top, which has no delay of its own
# here, so they are clocked at T. The clock pin of a routed unit gets a latency of
# minus its own insertion delay I at this corner (make pnr-top measures it beside the
# model), so the pin sees the clock at T - I, and its registers at T within half the
# unit's skew. The arcs of the model start at the pin and hold the unit's tree, so
# they are used as they are: with a propagated clock, OpenSTA takes the latency of a
# pin as the clock arrival there and does not apply the clock tree arcs of the model.
# The skew allowance between units is a clock uncertainty on setup and on hold. Every
# path of this run runs between two units, a unit and a register outside the units or
# a port of tev_top, apart from the two flops of each reset synchronizer and the paths
# inside a unit timed from its netlist, which take the allowance as well.
set target $::env(TOP_TARGET)
set clock [get_clocks clk]
set_clock_latency -source $target $clock
set_clock_uncertainty -setup $::env(TOP_SKEW_SETUP) $clock
set_clock_uncertainty -hold $::env(TOP_SKEW_HOLD) $clock
puts [format "TOP %s clock_target %.3f ns skew_setup %.3f ns skew_hold %.3f ns" $corner $target \
  $::env(TOP_SKEW_SETUP) $::env(TOP_SKEW_HOLD)]
set insertions [dict create]
dict for {instance cell} $unit_cells {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set module [dict get $module_of $instance]
  if {![dict exists $insertions $module]} {
    set file [open $::env(TOP_MODELS)/${module}_$corner.lib.clock]
    set line [gets $file]
    close $file
    if {[lindex $line 0] ne "insertion" || ![string is double -strict [lindex $line 1]]} {
      error "pnr-top: no clock insertion delay of $module at the $corner corner"
    }
    set insertion [lindex $line 1]
    if {$insertion > $target} {
      error [format "pnr-top: the insertion delay of %s, %.3f ns at the %s corner, exceeds the\
        target of %.3f ns" $module $insertion $corner $target]
    }
    dict set insertions $module [list $insertion 0]
  }
  lassign [dict get $insertions $module] insertion count
  dict set insertions $module [list $insertion [expr {$count + 1}]]
  set_clock_latency [expr {-$insertion}] [get_pins $instance/clk]
}
dict for {module entry} $insertions {
  lassign $entry insertion count
  puts [format "TOP %s clock %s insertion %.3f ns pin_latency %.3f ns instances %d" $corner $module \
    $insertion [expr {$target - $insertion}] $count]
}

# EARLIEST OUTPUTS
# A model has the latest delay of each arc only. Hold is timed with the earliest
# delay of each output of the routed unit, from a register and from an input, which
# make pnr-top writes beside the model. An output that a tie cell drives in the routed
# unit has no arc, so it is held at its value, and what it drives is constant.
set earliest_arcs 0
set unused [dict create]
set constants [dict create]
dict for {instance cell} $unit_cells {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set pins [dict create]
  foreach pin [get_pins -of_objects $cell] {
    dict set pins [file tail [get_full_name $pin]] $pin
  }
  set file [open $::env(TOP_MODELS)/[dict get $module_of $instance]_$corner.lib.min]
  foreach line [split [read $file] "\n"] {
    if {[llength $line] != 3} {
      continue
    }
    lassign $line source port delay
    set to [dict get $pins $port]
    if {$source eq "unused"} {
      dict set unused [get_full_name $to] 1
      continue
    }
    if {$source eq "constant"} {
      set_case_analysis $delay $to
      dict set constants [get_full_name $to] $delay
      continue
    }
    foreach edge [get_timing_edges -to $to] {
      set from [get_property $edge from_pin]
      set from_name [file tail [get_full_name $from]]
      if {($source eq "register") == ($from_name eq "clk")} {
        set_assigned_delay -cell -min -from $from -to $to $delay
        incr earliest_arcs
      }
    }
  }
  close $file
}
puts "TOP $corner earliest_arcs $earliest_arcs"
dict for {name value} $constants {
  puts "TOP $corner constant $name $value"
}
puts "TOP $corner constant_outputs [dict size $constants]"

# CHECKS
# Every input of a unit that another unit or a register outside the units drives
# must end in a check or an arc of its model, unless the unit reads nothing of it, and
# no endpoint may be unconstrained outside the units timed from their netlists.
set open_pins {}
foreach receiver $crossing_inputs {
  lassign $receiver owner pin loads
  set timed [expr {[dict exists $unused [get_full_name $pin]] || [llength $loads] == 0}]
  foreach load $loads {
    if {[llength [get_timing_edges -from $load]] + [llength [get_timing_edges -to $load]] > 0} {
      set timed 1
      break
    }
  }
  if {!$timed} {
    lappend open_pins [get_full_name $pin]
  }
}
check_setup -verbose -unconstrained_endpoints > $out/check_setup_$corner.rpt
set file [open $out/check_setup_$corner.rpt]
set unconstrained 0
foreach line [split [read $file] "\n"] {
  if {[regexp {^\s+(\S+)\s*$} $line -> name]} {
    set owner [instance_owner [file dirname $name]]
    if {$owner eq "" || ![dict exists $unit_cells $owner]
        || ![get_property [dict get $unit_cells $owner] is_hierarchical]} {
      incr unconstrained
      puts "TOP $corner unconstrained $name"
    }
  }
}
close $file
foreach name $open_pins {
  puts "TOP $corner open $name"
}
puts "TOP $corner unconstrained_endpoints $unconstrained open_unit_inputs [llength $open_pins]"

# The clock arrival at the registers outside the units and at those of units timed
# from their netlists, to see that they are clocked at T. The clock pin of a model is
# left out: its arrival property does not show the latency of the pin, which the paths
# take.
set clocked [dict create]
foreach pin [all_registers -clock_pins] {
  set owner [pin_owner $pin]
  if {$owner eq "" || ([dict exists $unit_cells $owner]
                        && ![get_property [dict get $unit_cells $owner] is_hierarchical])} {
    continue
  }
  set name [expr {[dict exists $glue_registers $owner] ? "outside_units" : [dict get $module_of $owner]}]
  set arrival [get_property $pin arrival_max_rise]
  if {![string is double -strict $arrival] || abs($arrival) > 1e6} {
    continue
  }
  if {![dict exists $clocked $name]} {
    dict set clocked $name [list $arrival $arrival 0]
  }
  lassign [dict get $clocked $name] earliest latest count
  dict set clocked $name [list [expr {min($earliest, $arrival)}] [expr {max($latest, $arrival)}] \
    [expr {$count + 1}]]
}
dict for {name entry} $clocked {
  lassign $entry earliest latest count
  puts [format "TOP %s clock %s registers %d at %.3f to %.3f ns" $corner $name $count $earliest $latest]
}

# SETUP AND HOLD
# Worst slack, total negative slack and failing endpoints, and how many of those
# fail on a path between two owners. The worst paths are listed with the units they
# cross.
proc crossings {path_end} {
  set owners {}
  foreach point [get_property $path_end points] {
    set owner [pin_owner [get_property $point pin]]
    if {$owner ne "" && $owner ne [lindex $owners end]} {
      lappend owners $owner
    }
  }
  return [join $owners " > "]
}

foreach {check delay} {setup max hold min} {
  set failing 0
  set between 0
  set violators [open $out/${check}_violators_$corner.txt w]
  foreach path_end [find_timing_paths -path_delay $delay -group_path_count 1000000 \
                      -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
    if {[get_property $path_end slack] < 0} {
      incr failing
      set via [crossings $path_end]
      if {[string first " > " $via] >= 0} {
        incr between
      }
      puts $violators [format "%.3f %s %s: %s" [get_property $path_end slack] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]] $via]
    }
  }
  close $violators
  set paths [open $out/${check}_crossings_$corner.txt w]
  foreach path_end [find_timing_paths -path_delay $delay -group_path_count 20 \
                      -endpoint_path_count 1 -sort_by_slack] {
    puts $paths [format "%.3f %s %s: %s" [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]] [crossings $path_end]]
  }
  close $paths
  report_checks -path_delay $delay -group_path_count 20 -endpoint_path_count 1 \
    -fields {slew cap fanout input_pin} -digits 3 > $out/${check}_paths_$corner.rpt
  puts [format "TOP %s %s worst_slack %.3f ns tns %.3f ns failing_endpoints %d between_units %d" \
    $corner $check [sta::worst_slack -$delay] [sta::total_negative_slack -$delay] $failing $between]
}
