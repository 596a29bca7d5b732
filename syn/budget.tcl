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

# DRIVER OF A UNIT PIN
# Returns the leaf pin or top-level port that drives the net of a hierarchical pin. A
# net inside a hierarchical cell is given a full name through its module, which
# report_net does not find, so it is named from the instance path instead.
proc driver_of {hier_pin parent} {
  set net [get_full_name [get_nets -of_objects $hier_pin]]
  if {[string first "\$" $net] >= 0} {
    set net "$parent/[lindex [split $net /] end]"
  }
  sta::redirect_string_begin
  report_net $net
  set text [sta::redirect_string_end]
  set in_drivers 0
  foreach line [split $text "\n"] {
    if {[string match "Driver pins*" $line]} {
      set in_drivers 1
    } elseif {$in_drivers && [string trim $line] ne ""} {
      return [lindex [string trim $line] 0]
    } elseif {$in_drivers} {
      return ""
    }
  }
  return ""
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

# ARRIVAL AND SLACK
# Worst arrival and worst slack at the driver. A top-level input has the block's own
# input budget, and its slack is left out of the table.
proc timing_of {driver} {
  global input_max
  set pin [get_pins -quiet $driver]
  if {$pin eq ""} {
    set port [get_ports -quiet $driver]
    if {$port eq ""} {
      return {}
    }
    return [list $input_max inf]
  }
  set rise [get_property $pin arrival_max_rise]
  set fall [get_property $pin arrival_max_fall]
  set slack [get_property $pin slack_max]
  if {![string is double -strict $rise] || ![string is double -strict $fall]
      || ![string is double -strict $slack] || abs($slack) > 1e6} {
    return {}
  }
  return [list [expr {max($rise, $fall)}] $slack]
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

# UNIT PORTS
# Every bit of a port is timed in every instance of its unit. An input is given the
# latest arrival, an output the earliest required time, each less the wire between.
set budget [dict create]
foreach cell [get_cells -hierarchical *] {
  regexp {^[^$]+} [get_property $cell ref_name] module
  if {[lsearch -exact $units $module] < 0} {
    continue
  }
  set parent [file dirname [get_full_name $cell]]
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
    if {[catch {timing_of [driver_of $hier_pin $parent]} timing]} {
      puts "budget: [get_full_name $hier_pin]: $timing"
      continue
    }
    if {$timing eq ""} {
      continue
    }
    lassign $timing arrival slack
    set allowance [expr {[at_block_port $hier_pin] ? 0.0 : $wire}]
    if {$direction eq "input"} {
      set delay [expr {$arrival + $allowance}]
      set key "$module $base input"
    } else {
      set delay [expr {$period - ($arrival + $slack - $allowance)}]
      set key "$module $base output"
    }
    if {[dict exists $budget $key]} {
      lassign [dict get $budget $key] worst_delay worst_slack
      set delay [expr {max($delay, $worst_delay)}]
      if {$worst_slack ne "inf" && ($slack eq "inf" || $worst_slack < $slack)} {
        set slack $worst_slack
      }
    }
    dict set budget $key [list $delay $slack]
  }
}

# TABLE
set out [open $::env(BUDGET_OUT) w]
foreach key [lsort [dict keys $budget]] {
  lassign $key module port direction
  lassign [dict get $budget $key] delay slack
  if {$slack ne "inf"} {
    set slack [format %.2f $slack]
  } else {
    set slack -
  }
  puts $out [format "%s %s %s %.2f %s" $module $port $direction $delay $slack]
}
close $out
