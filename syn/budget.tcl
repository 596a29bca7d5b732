# Port budget of every laid-out unit from the timing of the whole block, run by OpenROAD.
foreach lef $::env(STA_LEFS) {
  read_lef $lef
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design -hier tev_top
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 0
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
repair_design

set period $clk_period
set wire $::env(BUDGET_WIRE)
set units $::env(BUDGET_UNITS)
set started [clock seconds]

# OWNERS
# Every leaf pin belongs to a unit instance, to a register outside the units (the
# reset synchronizers and the window registers of the pattern injector), or to the
# glue logic between them, which is given as "".
set port_owner ""
source [file join [file dirname [info script]] unit_owners.tcl]

proc worst_arrival {pins} {
  set worst ""
  foreach pin $pins {
    foreach rf {rise fall} {
      set value [get_property $pin arrival_max_$rf]
      if {[string is double -strict $value] && abs($value) < 1e6
          && ($worst eq "" || $value > $worst)} {
        set worst $value
      }
    }
  }
  return $worst
}

proc worst_slack {pins} {
  set worst ""
  foreach pin $pins {
    set value [get_property $pin slack_max]
    if {[string is double -strict $value] && abs($value) < 1e6
        && ($worst eq "" || $value < $worst)} {
      set worst $value
    }
  }
  return $worst
}

# Earliest required time over the loads of a net, from the arrival and slack there.
proc earliest_required {pins} {
  set earliest ""
  foreach pin $pins {
    set arrival [worst_arrival [list $pin]]
    set slack [worst_slack [list $pin]]
    if {$arrival ne "" && $slack ne "" && ($earliest eq "" || $arrival + $slack < $earliest)} {
      set earliest [expr {$arrival + $slack}]
    }
  }
  return $earliest
}

proc leaf_drivers {pin} {
  set drivers {}
  foreach object [get_fanin -to $pin -flat -pin_levels 1] {
    if {[get_property $object direction] eq "output" && ![is_port $object]} {
      lappend drivers $object
    }
  }
  return $drivers
}

proc leaf_loads {pin} {
  set loads {}
  foreach object [get_fanout -from $pin -flat -pin_levels 1] {
    if {[get_property $object direction] eq "input" && ![is_port $object]} {
      lappend loads $object
    }
  }
  return $loads
}

# BLOCK PORTS
# A unit pin on a net of a port of tev_top. Its unit sits at the edge of the block
# beside the pin, and the block's own budget already holds the wire outside.
proc at_block_port {hier_pin} {
  set net [get_full_name [get_nets -of_objects $hier_pin]]
  if {[string first "/" $net] >= 0 || [string first "\$" $net] >= 0} {
    return 0
  }
  return [expr {[llength [get_ports -quiet $net]] > 0}]
}

# DECLARED PORTS
set declared [dict create]
set ports_file [open $::env(BUDGET_PORTS)]
foreach line [split [read $ports_file] "\n"] {
  if {[llength $line] == 3} {
    dict set declared $line 1
  }
}
close $ports_file

# PORT BITS
# Every bit of a port is timed in every instance of its unit, at the loads inside the
# unit for an input and at the driver and the loads outside for an output. A port
# keeps the latest arrival, the earliest required time and the worst slack of its
# bits, apart from the bits on ports of tev_top, and the bit with the worst slack for
# the path search below.
set bits {}
set port_slack [dict create]
set timing [dict create]
set blocked [dict create]
set worst_bit [dict create]
set exit_keys [dict create]
set exit_arrival [dict create]
set entry_keys [dict create]
dict for {instance cell} $unit_cells {
  set module [dict get $module_of $instance]
  foreach hier_pin [get_pins -of_objects $cell] {
    # The hierarchical reader appends a number to a pin whose name a net of the parent
    # also has. No unit port ends in a number.
    set port [get_property $hier_pin lib_pin_name]
    regsub {_[0-9]+(\[[0-9]+\])?$} $port {\1} port
    regsub {\[[0-9]+\]$} $port {} base
    if {$base eq "clk" || $base eq "rst_n"} {
      continue
    }
    set direction [get_property $hier_pin direction]
    if {![dict exists $declared [list $module $direction $base]]} {
      puts "budget: [get_full_name $hier_pin] is no $direction of $module, left out"
      continue
    }
    set key [list $module $base $direction]
    set block [at_block_port $hier_pin]
    set boundary {}
    if {$direction eq "input"} {
      foreach load [leaf_loads $hier_pin] {
        if {[pin_owner $load] eq $instance} {
          lappend boundary $load
        }
      }
      set loads $boundary
    } else {
      foreach driver [leaf_drivers $hier_pin] {
        if {[pin_owner $driver] eq $instance} {
          lappend boundary $driver
        }
      }
      set loads {}
      foreach load [leaf_loads $hier_pin] {
        if {[pin_owner $load] ne $instance} {
          lappend loads $load
        }
      }
    }
    set arrival [worst_arrival $boundary]
    set required [earliest_required $loads]
    set slack [worst_slack $loads]
    if {$arrival eq ""} {
      continue
    }
    if {$block && $direction eq "output" && $required eq ""} {
      set slack [expr {$period - $output_max - $arrival}]
    }
    foreach pin $boundary {
      if {$direction eq "output"} {
        dict lappend exit_keys [get_full_name $pin] $key
        dict set exit_arrival [get_full_name $pin] $arrival
      } else {
        dict lappend entry_keys [get_full_name $pin] $key
      }
    }
    lappend bits [list $key $hier_pin $block $arrival]
    if {$slack ne "" && (![dict exists $port_slack $key] || $slack < [dict get $port_slack $key])} {
      dict set port_slack $key $slack
    }
    if {$block} {
      dict set blocked $key 1
    } else {
      if {![dict exists $timing $key]} {
        dict set timing $key [list $arrival $required $slack]
      }
      lassign [dict get $timing $key] latest earliest worst
      set latest [expr {max($latest, $arrival)}]
      if {$required ne "" && ($earliest eq "" || $required < $earliest)} {
        set earliest $required
      }
      if {$slack ne "" && ($worst eq "" || $slack < $worst)} {
        set worst $slack
      }
      dict set timing $key [list $latest $earliest $worst]
    }
    if {$slack ne "" && (![dict exists $worst_bit $key]
                         || $slack < [lindex [dict get $worst_bit $key] 1])} {
      dict set worst_bit $key [list $hier_pin $slack $boundary $block]
    }
  }
}
puts "budget: [llength $bits] timed port bits of [dict size $worst_bit] ports\
  ([expr {[clock seconds] - $started}] s)"

# CROSSINGS
# Splits a path at every change of owner. Glue logic belongs to the wire, a top-level
# port to the fixed budget of tev_top, and a path between two registers outside the
# units crosses no unit. Returns the crossings as index pairs into the path points,
# the last point before and the first point after each.
proc path_crossings {pins} {
  global glue_registers
  set crossings {}
  set current ""
  set current_index -1
  set index 0
  foreach pin $pins {
    set owner [expr {[is_port $pin] ? "port" : [pin_owner $pin]}]
    if {$owner ne ""} {
      if {$current ne "" && $owner ne $current && $current ne "port" && $owner ne "port"
          && !([dict exists $glue_registers $current] && [dict exists $glue_registers $owner])} {
        lappend crossings [list $current_index $index]
      }
      set current $owner
      set current_index $index
    }
    incr index
  }
  return $crossings
}

# The owners that a path passes through in order, a top-level port as "port" and
# glue logic left out.
proc path_owners {pins} {
  set owners {}
  foreach pin $pins {
    set owner [expr {[is_port $pin] ? "port" : [pin_owner $pin]}]
    if {$owner ne "" && $owner ne [lindex $owners end]} {
      lappend owners $owner
    }
  }
  return $owners
}

# SPLIT
# The worst path through each port gives the number of crossings k of the port's
# paths and which crossing j the port is. A path runs from s0 (the input delay of a
# port of tev_top, else the clock edge) to R (the required time at a port of tev_top,
# else the period, so that the setup time counts as logic), with L = R - s0 - slack of
# logic. Its spare time S = slack - k W is shared among the segments between the
# crossings: half in proportion to their logic delay (a factor 1 + S / 2L on every
# delay) and half in equal parts of S / 2(k + 1). A path with less slack than its
# wires (S < 0) has every delay scaled by 1 + S / L instead. A port whose worst path
# crosses to no other unit keeps the timing it has.
set split [dict create]
set worst_path_of [dict create]
set searched_paths {}
set crossing_counts [dict create]
set searched [clock seconds]
dict for {key worst} $worst_bit {
  lassign $worst hier_pin slack boundary block
  set direction [lindex $key 2]
  set path_ends [find_timing_paths -through $hier_pin -path_delay max -group_path_count 1]
  if {[llength $path_ends] == 0} {
    puts "budget: no path through [get_full_name $hier_pin]"
    continue
  }
  set path_end [lindex $path_ends 0]
  set pins {}
  set arrivals {}
  foreach point [get_property $path_end points] {
    lappend pins [get_property $point pin]
    lappend arrivals [get_property $point arrival]
  }
  set path_slack [get_property $path_end slack]
  set start [expr {[is_port [lindex $pins 0]] ? [lindex $arrivals 0] : 0.0}]
  set end [expr {[is_port [lindex $pins end]] ? [lindex $arrivals end] + $path_slack : $period}]
  set crossings [path_crossings $pins]
  set names {}
  foreach pin $boundary {
    lappend names [get_full_name $pin]
  }
  set side [expr {$direction eq "input" ? 1 : 0}]
  set number 0
  set found 0
  foreach pair $crossings {
    incr number
    if {[lsearch -exact $names [get_full_name [lindex $pins [lindex $pair $side]]]] >= 0} {
      set found $number
      break
    }
  }
  if {!$found} {
    if {!$block} {
      puts "budget: the worst path through [get_full_name $hier_pin] crosses no unit there"
    }
    dict set split $key {}
    continue
  }
  set count [llength $crossings]
  dict set split $key [list $found $count $start $end]
  lappend searched_paths [list $pins $arrivals $crossings]
  dict lappend crossing_counts $count $key
  dict set worst_path_of $key [list [get_full_name [lindex $pins 0]] [get_full_name [lindex $pins end]] \
    [path_owners $pins]]
}
puts "budget: [dict size $split] path searches ([expr {[clock seconds] - $searched}] s)"
foreach count [lsort -integer [dict keys $crossing_counts]] {
  puts "budget: [llength [dict get $crossing_counts $count]] ports on paths of $count crossings"
  if {$count >= 3} {
    foreach key [dict get $crossing_counts $count] {
      lassign [dict get $worst_path_of $key] from to owners
      puts "budget:   $key: $from to $to through [join $owners { > }]"
    }
  }
}

# Budget time of the sending side of crossing j of k, from the arrival and slack
# there, on a path from s0 to R. The receiving side is W later. Times are those of
# registers that see the clock at the block's common insertion delay, which the
# virtual clock of each unit layout reproduces (syn/constraint.sdc).
proc share {arrival slack number count start end} {
  global period wire
  if {$arrival < $start} {
    set start 0.0
  }
  if {$arrival + $slack > $end + 1e-6} {
    set end $period
  }
  # An SRAM input has a negative setup time, so the logic is at least the arrival.
  set logic [expr {max($end - $start - $slack, $arrival - $start, 0.01)}]
  set spare [expr {$slack - $count * $wire}]
  if {$spare >= 0} {
    set scale [expr {1.0 + $spare / (2.0 * $logic)}]
    set equal [expr {$spare / (2.0 * ($count + 1))}]
  } else {
    set scale [expr {1.0 + $spare / $logic}]
    set equal 0.0
  }
  return [expr {$start + ($arrival - $start) * $scale + $number * $equal + ($number - 1) * $wire}]
}

# PORT BUDGET
# A port gets its share from its latest arrival and its earliest required time, on a
# path like its worst one, but never an input arrival earlier than its latest arrival
# plus W, nor an output deadline later than its earliest required time less W. Bits on
# ports of tev_top get the block's fixed budget, and an output that nothing outside
# its unit reads must be valid by the period less W.
set arrive [dict create]
set leave [dict create]
foreach key [lsort -unique [concat [dict keys $timing] [dict keys $blocked]]] {
  set direction [lindex $key 2]
  set times {}
  if {[dict exists $blocked $key]} {
    lappend times [expr {$direction eq "input" ? $input_max : $period - $output_max}]
  }
  if {[dict exists $timing $key]} {
    lassign [dict get $timing $key] arrival required slack
    set parameters [expr {[dict exists $split $key] ? [dict get $split $key] : "none"}]
    if {$required eq ""} {
      lappend times [expr {$direction eq "input" ? $arrival + $wire : $period - $wire}]
    } elseif {$parameters eq ""} {
      lappend times [expr {$direction eq "input" ? $arrival : $required}]
    } elseif {$parameters eq "none"} {
      lappend times [expr {$direction eq "input" ? $arrival + $wire : $required - $wire}]
    } else {
      set time [share $arrival [expr {$required - $arrival}] {*}$parameters]
      if {$direction eq "input"} {
        lappend times [expr {max($time + $wire, $arrival + $wire)}]
      } else {
        lappend times [expr {min($time, $required - $wire)}]
      }
    }
  }
  if {$direction eq "input"} {
    dict set arrive $key [tcl::mathfunc::max {*}$times]
  } else {
    dict set leave $key [tcl::mathfunc::min {*}$times]
  }
}
dict for {declaration unused} $declared {
  lassign $declaration module direction base
  set key [list $module $base $direction]
  if {$direction eq "output" && ![dict exists $leave $key]} {
    puts "budget: $module $base drives nothing outside its unit"
    dict set leave $key [expr {$period - $wire}]
  }
}

# CONNECTIONS
# The sources of every input bit, back through the glue logic to the output bits of
# other units. The glue delay between them is bounded by the difference of their
# arrivals. Registers outside the units and ports of tev_top end the search.
proc glue_sources {driver} {
  global exit_keys glue_registers
  set name [get_full_name $driver]
  if {[dict exists $exit_keys $name]} {
    return [list $name]
  }
  if {[pin_owner $driver] ne "" || [dict exists $glue_registers [file dirname $name]]} {
    return {}
  }
  set sources {}
  foreach pin [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction==input"] {
    foreach source [leaf_drivers $pin] {
      lappend sources {*}[glue_sources $source]
    }
  }
  return $sources
}

set connections {}
foreach bit $bits {
  lassign $bit key hier_pin block arrival
  if {[lindex $key 2] ne "input" || $block} {
    continue
  }
  foreach driver [leaf_drivers $hier_pin] {
    foreach name [lsort -unique [glue_sources $driver]] {
      set glue [expr {max(0.0, $arrival - [dict get $exit_arrival $name])}]
      foreach source_key [lsort -unique [dict get $exit_keys $name]] {
        lappend connections [list $source_key $key $glue]
      }
    }
  }
}
set connections [lsort -unique $connections]

# SUM OF THE BUDGETS
# Along any path the budgets of its segments and the wire add up to at most the
# period when every input arrives no earlier than W and the glue delay after the
# deadline of each output that drives it. A connection that misses this, because its
# two ports took their budgets from different paths, is closed by moving both ports
# by half of the difference. Moving an arrival later or a deadline earlier only helps
# the other connections of that port, so one pass closes every connection.
set closed 0
set widest 0.0
foreach connection $connections {
  lassign $connection source_key key glue
  set gap [expr {[dict get $leave $source_key] + $wire + $glue - [dict get $arrive $key]}]
  if {$gap > 1e-6} {
    puts [format "budget: %s to %s closed by %.3f ns" $source_key $key $gap]
    incr closed
    set widest [expr {max($widest, $gap)}]
    dict set arrive $key [expr {[dict get $arrive $key] + $gap / 2}]
    dict set leave $source_key [expr {[dict get $leave $source_key] - $gap / 2}]
  }
}
puts [format "budget: %d connections between ports, %d closed by up to %.3f ns" \
  [llength $connections] $closed $widest]

# THROUGH PATHS
# A path that runs through a unit from an input to an output without a register is
# timed in the unit's layout against the sum of the two port delays, so the split of
# the ports alone does not hold it: the two ports may take their budgets from
# different paths. Every such pair of ports is found in the netlist, as an input load
# of a unit instance in the combinational fanin of one of its outputs, and timed over
# its instances. The worst path through both ports gives the slack and the split, and
# up to 20 paths of each instance the largest delay inside the unit.
set through_started [clock seconds]
set instance_pins [dict create]
foreach bit $bits {
  lassign $bit key hier_pin
  dict lappend instance_pins [list [file dirname [get_full_name $hier_pin]] $key] $hier_pin
}
set through_pairs [dict create]
dict for {group hier_pins} $instance_pins {
  lassign $group instance key
  if {[lindex $key 2] ne "output"} {
    continue
  }
  set drivers {}
  foreach hier_pin $hier_pins {
    foreach driver [leaf_drivers $hier_pin] {
      if {[pin_owner $driver] eq $instance} {
        lappend drivers $driver
      }
    }
  }
  if {[llength $drivers] == 0} {
    continue
  }
  foreach pin [get_fanin -to $drivers -flat -trace_arcs timing] {
    set name [get_full_name $pin]
    if {[dict exists $entry_keys $name] && [pin_owner $pin] eq $instance} {
      foreach input_key [lsort -unique [dict get $entry_keys $name]] {
        dict set through_pairs [list $input_key $key] $instance 1
      }
    }
  }
}

# Index of the first point of a path on a port of an instance, after a given point,
# from the entry or the exit pins of that port. The last match is taken for an exit.
proc port_point {pins keys key instance after last} {
  set found -1
  set index 0
  foreach pin $pins {
    if {$index > $after} {
      set name [get_full_name $pin]
      if {[dict exists $keys $name] && [lsearch -exact [dict get $keys $name] $key] >= 0
          && [pin_owner $pin] eq $instance} {
        set found $index
        if {!$last} {
          break
        }
      }
    }
    incr index
  }
  return $found
}

# The largest delay D of a pair is taken over its instances and up to 20 paths of
# each. The worst of those paths is kept for the sum check of the table. An end on
# the side of a port of tev_top that the path reaches without a crossing keeps its
# time, like a port of tev_top itself.
set throughs {}
set unbudgeted {}
set held [dict create]
dict for {pair instances} $through_pairs {
  lassign $pair input_key output_key
  set largest ""
  set worst ""
  foreach instance [dict keys $instances] {
    set path_ends [find_timing_paths \
      -through [dict get $instance_pins [list $instance $input_key]] \
      -through [dict get $instance_pins [list $instance $output_key]] \
      -path_delay max -group_path_count 20 -endpoint_path_count 5]
    foreach path_end $path_ends {
      set pins {}
      set arrivals {}
      foreach point [get_property $path_end points] {
        lappend pins [get_property $point pin]
        lappend arrivals [get_property $point arrival]
      }
      set entry [port_point $pins $entry_keys $input_key $instance -1 0]
      set exit [port_point $pins $exit_keys $output_key $instance $entry 1]
      if {$entry < 0 || $exit < 0} {
        continue
      }
      set delay [expr {[lindex $arrivals $exit] - [lindex $arrivals $entry]}]
      if {$largest eq "" || $delay > $largest} {
        set largest $delay
      }
      set slack [get_property $path_end slack]
      if {$worst eq "" || $slack < [lindex $worst 0]} {
        set worst [list $slack $pins $arrivals $entry $exit]
      }
    }
  }
  set name "[lindex $input_key 0] [lindex $input_key 1] to [lindex $output_key 1]"
  if {$worst eq ""} {
    lappend unbudgeted "$name has no timed path"
    continue
  }
  lassign $worst slack pins arrivals entry exit
  set crossings [path_crossings $pins]
  set count [llength $crossings]
  if {[lsearch -exact -index 1 $crossings $entry] < 0} {
    if {[is_port [lindex $pins 0]] && ($count == 0 || [lindex $crossings 0 0] >= $entry)} {
      dict set held $input_key 1
    } elseif {![dict exists $blocked $input_key]} {
      lappend unbudgeted "$name enters its unit at no crossing"
      continue
    }
  }
  if {[lsearch -exact -index 0 $crossings $exit] < 0} {
    if {[is_port [lindex $pins end]] && ($count == 0 || [lindex $crossings end 1] <= $exit)} {
      dict set held $output_key 1
    } elseif {![dict exists $blocked $output_key]} {
      lappend unbudgeted "$name leaves its unit at no crossing"
      continue
    }
  }
  lappend throughs [list $input_key $output_key $largest $slack \
    [expr {[dict get $leave $output_key] - [dict get $arrive $input_key]}]]
  lappend searched_paths [list $pins $arrivals $crossings]
}
puts "budget: [llength $throughs] through paths of [dict size $through_pairs] port pairs\
  ([expr {[clock seconds] - $through_started}] s)"

# CHAINS
# One delay per port joins paths that share a port but not a bit, for example
# link_reset_active to rcv in the recovery controller and rcv to inj_win_valid in the
# register file, so the share of a through path comes from the longest chain of ports
# through it rather than from its own worst path. The chain is timed forward and
# backward over the connections (W and the glue delay) and the through paths (D),
# from the latest arrival and the earliest required time of every port, with W at
# every crossing. Its spare time S and logic L are split like a path: the through
# path is given D (1 + S / 2L) + S / 2(k + 1), with k the wires of the chain.
set bounds [dict create]
dict for {key value} [dict merge $arrive $leave] {
  set latest ""
  set earliest ""
  if {[dict exists $timing $key]} {
    lassign [dict get $timing $key] latest earliest
  }
  if {[lindex $key 2] eq "input"} {
    set low [expr {$latest eq "" ? 0.0 : $latest + $wire}]
    set high [expr {$earliest eq "" ? $period : $earliest}]
    if {[dict exists $blocked $key]} {
      set low [expr {max($low, $input_max)}]
    }
    if {[dict exists $held $key]} {
      set low [expr {max($low, $value)}]
    }
    dict set bounds $key [list $low $high 1 0]
  } else {
    set low [expr {$latest eq "" ? 0.0 : $latest}]
    set high [expr {$earliest eq "" ? $period - $wire : $earliest - $wire}]
    if {[dict exists $blocked $key]} {
      set high [expr {min($high, $period - $output_max)}]
    }
    if {[dict exists $held $key]} {
      set high [expr {min($high, $value)}]
    }
    dict set bounds $key [list $low $high 0 1]
  }
}
set links {}
foreach connection $connections {
  lassign $connection source_key key glue
  lappend links [list $source_key $key [expr {$wire + $glue}] 1]
}
foreach through $throughs {
  lassign $through input_key output_key largest
  lappend links [list $input_key $output_key $largest 0]
}
set chain [dict create]
dict for {key bound} $bounds {
  lassign $bound low high before after
  dict set chain $key [list $low $before $high $after]
}
set settled 0
for {set pass 0} {$pass <= [dict size $chain] && !$settled} {incr pass} {
  set settled 1
  foreach link $links {
    lassign $link from to delay wires
    lassign [dict get $chain $from] from_arrival from_before from_required from_after
    lassign [dict get $chain $to] to_arrival to_before to_required to_after
    if {$from_arrival + $delay > $to_arrival + 1e-9} {
      dict set chain $to [list [expr {$from_arrival + $delay}] [expr {$from_before + $wires}] \
        $to_required $to_after]
      set settled 0
    }
    if {$to_required - $delay < $from_required - 1e-9} {
      lassign [dict get $chain $from] from_arrival from_before
      dict set chain $from [list $from_arrival $from_before [expr {$to_required - $delay}] \
        [expr {$to_after + $wires}]]
      set settled 0
    }
  }
}
if {!$settled} {
  error "budget: the through paths and connections form a loop"
}
set demands [dict create]
foreach through $throughs {
  lassign $through input_key output_key largest
  lassign [dict get $chain $input_key] arrival before
  lassign [dict get $chain $output_key] - - required after
  set spare [expr {$required - $arrival - $largest}]
  set name "[lindex $input_key 0] [lindex $input_key 1] to [lindex $output_key 1]"
  if {$spare < -1e-6} {
    lappend unbudgeted [format "%s is %.3f ns short on its chain of ports" $name [expr {-$spare}]]
    continue
  }
  set logic [expr {max($arrival - $before * $wire + $largest + $period - $required - $after * $wire,
                       $largest, 0.01)}]
  set wires [expr {$before + $after}]
  dict set demands [list $input_key $output_key] [expr {$largest * (1.0 + $spare / (2.0 * $logic))
                                                         + $spare / (2.0 * ($wires + 1))}]
}
foreach reason $unbudgeted {
  puts "budget: through path $reason"
}
if {[llength $unbudgeted] > 0} {
  error "budget: [llength $unbudgeted] through paths cannot be budgeted (above)"
}

# CLOSING
# The connections and through paths are then closed together, starting from the
# table above. A gap is closed by moving its two ports apart, each in proportion to
# its room: an input no earlier than its latest arrival plus W and no later than its
# earliest required time, an output no earlier than its latest arrival and no later
# than its earliest required time less W, and an end on the side of a port of tev_top
# not towards that port. A through path that finds too little room takes less than
# its share, but never less than D. Passes repeat until nothing moves.
set schedule [dict merge $arrive $leave]
set edges {}
foreach connection $connections {
  lassign $connection source_key key glue
  lappend edges [list $source_key $key [expr {$wire + $glue}] ""]
}
foreach through $throughs {
  lassign $through input_key output_key largest
  lappend edges [list $input_key $output_key [dict get $demands [list $input_key $output_key]] \
    $largest]
}
set short [dict create]
set passes 0
set moved 1
while {$moved} {
  if {[incr passes] > 1000} {
    error "budget: the through paths and connections do not settle in 1000 passes"
  }
  set moved 0
  set index 0
  foreach edge $edges {
    lassign $edge from to demand least
    set gap [expr {[dict get $schedule $from] + $demand - [dict get $schedule $to]}]
    if {$gap > 1e-6} {
      set early [expr {max(0.0, [dict get $schedule $from] - [lindex [dict get $bounds $from] 0])}]
      set late [expr {max(0.0, [lindex [dict get $bounds $to] 1] - [dict get $schedule $to])}]
      if {$early + $late < $gap} {
        set room [expr {[dict get $schedule $to] - [dict get $schedule $from] + $early + $late}]
        if {$least eq "" || $room < $least - 1e-6} {
          error [format "budget: %s to %s cannot be closed, %.3f ns short after the through\
            paths" $from $to [expr {$gap - $early - $late}]]
        }
        dict set short [list $from $to] $room
        lset edges $index 2 $room
        set gap [expr {$early + $late}]
      }
      if {$gap > 1e-6} {
        dict set schedule $from [expr {[dict get $schedule $from] - $gap * $early / ($early + $late)}]
        dict set schedule $to [expr {[dict get $schedule $to] + $gap * $late / ($early + $late)}]
        set moved 1
      }
    }
    incr index
  }
}
dict for {key value} $arrive {
  dict set arrive $key [dict get $schedule $key]
}
dict for {key value} $leave {
  dict set leave $key [dict get $schedule $key]
}
dict for {pair room} $short {
  puts [format "budget: through %s to %s takes %.3f ns, less than its share" {*}$pair $room]
}
puts "budget: through paths and connections closed in $passes passes"

# TABLE
# Delays are rounded up to 10 ps, which only tightens them, and the sum is checked
# again on the rounded figures.
proc round_up {value} {
  return [expr {ceil($value * 100.0 - 1e-6) / 100.0}]
}
set delays [dict create]
dict for {key time} $arrive {
  dict set delays $key [round_up $time]
}
dict for {key time} $leave {
  dict set delays $key [round_up [expr {$period - $time}]]
}
foreach connection $connections {
  lassign $connection source_key key glue
  set gap [expr {$period - [dict get $delays $source_key] + $wire + $glue
                 - [dict get $delays $key]}]
  if {$gap > 1e-6} {
    error [format "budget: %s to %s is %.3f ns past the period" $source_key $key $gap]
  }
}
foreach through $throughs {
  lassign $through input_key output_key largest slack before
  lassign $input_key module input
  set room [expr {$period - [dict get $delays $input_key] - [dict get $delays $output_key]}]
  puts [format "budget: through %s %s to %s: %.3f ns in the unit, %.3f ns of slack, %.2f ns\
    between the ports (%.2f ns before)" $module $input [lindex $output_key 1] $largest $slack \
    $room $before]
  if {$room < $largest - 1e-6} {
    error [format "budget: through %s %s to %s has %.3f ns for %.3f ns of logic" $module $input \
      [lindex $output_key 1] $room $largest]
  }
}
# The same sum along the worst path of every port, with the glue delay it has.
set worst_sum -1e9
foreach searched $searched_paths {
  lassign $searched pins arrivals crossings
  set sum 0.0
  foreach pair $crossings {
    lassign $pair exit entry
    set exit_name [get_full_name [lindex $pins $exit]]
    set entry_name [get_full_name [lindex $pins $entry]]
    if {![dict exists $exit_keys $exit_name] || ![dict exists $entry_keys $entry_name]} {
      continue
    }
    set glue [expr {[lindex $arrivals $entry] - [lindex $arrivals $exit]}]
    set gaps {}
    foreach source_key [dict get $exit_keys $exit_name] {
      foreach key [dict get $entry_keys $entry_name] {
        lappend gaps [expr {$period - [dict get $delays $source_key] + $wire + $glue
                            - [dict get $delays $key]}]
      }
    }
    set sum [expr {$sum + [tcl::mathfunc::max {*}$gaps]}]
  }
  set worst_sum [expr {max($worst_sum, $sum)}]
}
if {$worst_sum > 1e-6} {
  error [format "budget: a worst path adds up to %.3f ns past the period" $worst_sum]
}
puts [format "budget: the worst path of every port fits the period, the fullest with %.3f ns left"\
  [expr {max(0.0, -$worst_sum)}]]

set out [open $::env(BUDGET_OUT) w]
foreach key [lsort [dict keys $delays]] {
  lassign $key module port direction
  set slack [expr {[dict exists $port_slack $key]
                    ? [format %.2f [dict get $port_slack $key]] : "-"}]
  puts $out [format "%s %s %s %.2f %s" $module $port $direction [dict get $delays $key] $slack]
}
close $out
puts "budget: [dict size $delays] ports written ([expr {[clock seconds] - $started}] s)"

# PATH RULE
# A path may cross at most one unit between the unit that launches it and the unit
# that captures it. The longest path that the split above is made for is a valid from
# unit A through the combinational ready of unit B back into A: launch A, B between,
# capture A (or another unit C). A register outside the units counts as a unit of its
# own, as for the crossings, and a port of tev_top as the unit outside the block on its
# side, so that a path from an input of tev_top may cross one unit before the unit that
# captures it. A path with more units between is an error, unless it goes through the
# ready of a handshake that depends on its own valid and is listed below, by name and
# with its reason, and in doc/design.rst (Port budget). Every path of the block is
# counted, not only the worst path of each port: a delay of 1000 ns on the net into
# every receiving pin of a new owner makes the slack at a pin count the crossings of
# the path through it with the most of them, in one timing update. The table is
# written first, because these delays replace the timing of the block.
#
# An exception is {name units through reason}: the owners of the path in order (unit
# modules, a register outside the units by its instance name without bits, a port of
# tev_top as "port"), the ready output {module port} that the path passes and why the
# handshake cannot be cut. None is listed: of the long paths of the netlist of this
# revision none goes through a ready that depends on its own valid.
set rule_exceptions {
}
set rule_step 1000.0
set port_owner "port"

proc rule_module {owner} {
  global module_of
  if {[dict exists $module_of $owner]} {
    return [dict get $module_of $owner]
  }
  if {$owner eq "port"} {
    return "port"
  }
  regsub {\$.*$} $owner {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc rule_drivers {pin} {
  set drivers {}
  foreach object [get_fanin -to $pin -flat -pin_levels 1] {
    set direction [get_property $object direction]
    if {[is_port $object] ? $direction eq "input"
        : $direction eq "output" && ![get_property $object is_hierarchical]} {
      lappend drivers $object
    }
  }
  return $drivers
}

# Owners of the sources of a driver, back through the glue logic.
set rule_sources [dict create]
proc rule_source_owners {driver} {
  global rule_sources
  set name [get_full_name $driver]
  if {[dict exists $rule_sources $name]} {
    return [dict get $rule_sources $name]
  }
  set owners [pin_owner $driver]
  if {$owners eq ""} {
    foreach pin [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction==input"] {
      foreach source [rule_drivers $pin] {
        lappend owners {*}[rule_source_owners $source]
      }
    }
    set owners [lsort -unique $owners]
  }
  dict set rule_sources $name $owners
  return $owners
}

# The receiving pins: the loads inside a unit of each of its inputs, the data pins of
# the registers outside the units and the outputs of tev_top.
set rule_started [clock seconds]
set receivers {}
dict for {instance cell} $unit_cells {
  foreach hier_pin [get_pins -of_objects $cell -filter "direction==input"] {
    if {[regsub {_[0-9]+$} [get_property $hier_pin lib_pin_name] {}] eq "clk"} {
      continue
    }
    set loads {}
    foreach load [leaf_loads $hier_pin] {
      if {[pin_owner $load] eq $instance} {
        lappend loads $load
      }
    }
    lappend receivers [list $instance $hier_pin $loads]
  }
}
foreach pin [all_registers -data_pins] {
  set owner [pin_owner $pin]
  if {[dict exists $glue_registers $owner]} {
    lappend receivers [list $owner $pin [list $pin]]
  }
}
foreach port [all_outputs] {
  lappend receivers [list port $port [list $port]]
}
set stepped 0
foreach receiver $receivers {
  lassign $receiver owner pin loads
  set drivers [rule_drivers $pin]
  if {[llength $drivers] == 0} {
    continue
  }
  set driver [lindex $drivers 0]
  set crossing 0
  foreach source [rule_source_owners $driver] {
    if {$source ne $owner && $source ne ""
        && !([dict exists $glue_registers $source] && [dict exists $glue_registers $owner])} {
      set crossing 1
    }
  }
  if {$crossing} {
    foreach load $loads {
      set_assigned_delay -net -max -from $driver -to $load $rule_step
      incr stepped
    }
  }
}

# The owners of a path in order, and its crossings, each named by the unit ports (or the
# pins of a register outside the units, or a port of tev_top) on its two sides.
proc rule_port {pin side} {
  global exit_keys entry_keys glue_registers
  set name [get_full_name $pin]
  if {[is_port $pin]} {
    return "tev_top.$name"
  }
  set owner [pin_owner $pin]
  if {[dict exists $glue_registers $owner]} {
    return "[rule_module $owner].[file tail $name]"
  }
  set keys [expr {$side eq "exit" ? $exit_keys : $entry_keys}]
  if {![dict exists $keys $name]} {
    return $name
  }
  set ports {}
  foreach key [dict get $keys $name] {
    lappend ports "[lindex $key 0].[lindex $key 1]"
  }
  return [join [lsort -unique $ports] "|"]
}

proc rule_path {path_end} {
  global glue_registers
  set owners {}
  set crossings {}
  set previous ""
  set last ""
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set owner [pin_owner $pin]
    if {$owner eq ""} {
      continue
    }
    if {$previous ne "" && $owner ne $previous
        && !([dict exists $glue_registers $owner] && [dict exists $glue_registers $previous])} {
      lappend crossings "[rule_port $last exit] > [rule_port $pin entry]"
    }
    if {$owner ne [lindex $owners end]} {
      lappend owners $owner
    }
    set previous $owner
    set last $pin
  }
  return [list $owners $crossings]
}

proc rule_exception {owners crossings} {
  global rule_exceptions
  set modules [lmap owner $owners {rule_module $owner}]
  foreach exception $rule_exceptions {
    lassign $exception name units through
    if {$modules eq $units
        && [lsearch -glob $crossings "[join $through .] > *"] >= 0} {
      return $name
    }
  }
  return ""
}

# LONG CROSSINGS
# The slack at a receiving pin is about -1000 ns times the crossings of the path
# through it with the most of them. Every input port of a unit (over all its
# instances), register data pin and output of tev_top where that count exceeds two is
# searched once, through its pin with the least slack. A path that is a listed
# handshake, or that has fewer crossings counted on the path itself (a glue gate
# between two sources adds the step on every path through it), is followed by up to
# 100 more paths through that pin. Each kind of long path is reported once, with the
# number of receiving pins it was found at.
set worst_receiver [dict create]
foreach receiver $receivers {
  lassign $receiver owner pin loads
  foreach load $loads {
    set slack [get_property $load slack_max]
    if {![string is double -strict $slack] || $slack > -2.5 * $rule_step} {
      continue
    }
    set crossings [expr {round(-$slack / $rule_step)}]
    regsub {\[[0-9]+\]$} [rule_port $load entry] {} group
    if {![dict exists $worst_receiver $group] || $slack < [lindex [dict get $worst_receiver $group] 1]} {
      dict set worst_receiver $group [list $load $slack $crossings]
    }
  }
}
set groups [dict create]
set excused [dict create]
set capped {}
dict for {group worst} $worst_receiver {
  lassign $worst load slack
  set found 0
  foreach count {1 100} {
    set path_ends [find_timing_paths -through $load -path_delay max -group_path_count $count \
                     -endpoint_path_count $count -slack_max [expr {-2.5 * $rule_step}]]
    foreach path_end $path_ends {
      lassign [rule_path $path_end] owners crossings
      if {[llength $owners] <= 3} {
        continue
      }
      set name [rule_exception $owners $crossings]
      if {$name ne ""} {
        dict set excused $name 1
        continue
      }
      set signature [list [lmap owner $owners {rule_module $owner}] $crossings]
      if {![dict exists $groups $signature]} {
        dict set groups $signature [list [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]] $owners {}]
      }
      set entry [dict get $groups $signature]
      dict set groups $signature [lreplace $entry 3 3 [lsort -unique [concat [lindex $entry 3] $group]]]
      set found 1
      break
    }
    if {$found} {
      break
    }
    if {$count == 100 && [llength $path_ends] >= 100} {
      lappend capped [get_full_name $load]
    }
  }
}
puts "budget: path rule: [dict size $worst_receiver] receiving ports on paths through more than one unit\
  between launch and capture, of $stepped receiving pins ([expr {[clock seconds] - $rule_started}] s)"
foreach name [dict keys $excused] {
  puts "budget: path rule: listed handshake $name is a long path here"
}
foreach exception $rule_exceptions {
  if {![dict exists $excused [lindex $exception 0]]} {
    puts "budget: path rule: listed handshake [lindex $exception 0] is on no long path, remove it"
  }
}
foreach load $capped {
  puts "budget: path rule: more than 100 long paths through $load, the first 100 were read"
}
foreach signature [lsort [dict keys $groups]] {
  lassign [dict get $groups $signature] from to owners seen
  set between [expr {[llength $owners] - 2}]
  puts "budget: path rule: $between units between launch and capture: $from to $to"
  puts "budget: path rule:   units [join $owners { > }]"
  puts "budget: path rule:   crossings [join [lindex $signature 1] {, }]"
  puts "budget: path rule:   the worst path into [join $seen {, }]"
}
if {[dict size $groups] > 0} {
  error "budget: path rule: [dict size $groups] kinds of path cross more than one unit between\
    launch and capture (above), and none of them is a listed handshake"
}
puts "budget: path rule met"
