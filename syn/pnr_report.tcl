# Figures of one unit's layout at the slow and fast corners, run by OpenROAD.
define_corners slow fast
foreach corner {slow fast} {
  foreach lib $::env(PNR_LIBS_[string toupper $corner]) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(PNR_ODB)
read_sdc $::env(PNR_SDC)
if { $::env(PNR_SPEF) ne "" } {
  read_spef $::env(PNR_SPEF)
} else {
  source $::env(FLOW_HOME)/platforms/ihp-sg13g2/setRC.tcl
  estimate_parasitics -placement
}
set_propagated_clock [all_clocks]

# CELLS AND NETS
# Fill and decap cells are not counted. A signal net with two or more pins and no wire
# is unrouted.
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master getType] ne "CORE_SPACER" && ![string match "*decap*" [$master getName]] } {
    incr cells
  }
}
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "PNR cells $cells macros $macros"
puts "PNR unrouted $unrouted"

# AREA
puts "PNR die_area [ord::get_die_area]"
puts "PNR core_area [ord::get_core_area]"
report_design_area

# CLOCK INSERTION
# The unit's own insertion delay at the slow corner, as syn/unit_models.tcl measures it
# for make pnr-top: the middle of the earliest and the latest rising clock arrival at
# the clock pins of the registers and macros, clock gates left out. The arrival of a
# pin is its latest over the two corners, which is that of the slow corner.
set arrivals {}
foreach pin [all_registers -clock_pins] {
  if { [string match "*gcp*" [get_property [get_cells -of_objects $pin] ref_name]] } {
    continue
  }
  set arrival [get_property $pin arrival_max_rise]
  if { [string is double -strict $arrival] && abs($arrival) < 1e6 } {
    lappend arrivals $arrival
  }
}
if { [llength $arrivals] > 0 } {
  set earliest [tcl::mathfunc::min {*}$arrivals]
  set latest [tcl::mathfunc::max {*}$arrivals]
  puts [format "PNR clock_insertion %.3f earliest %.3f latest %.3f sinks %d" \
    [expr {($earliest + $latest) / 2.0}] $earliest $latest [llength $arrivals]]
}

# TIMING AND POWER
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    set violators [open $::env(PNR_OUT)/${check}_violators_$corner.txt w]
    set failing 0
    foreach path_end [find_timing_paths -corner $corner -path_delay $delay \
                        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      set slack [get_property $path_end slack]
      if { $slack < 0 } {
        incr failing
        puts $violators [format "%.3f %s %s" $slack \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
      }
    }
    close $violators
    report_checks -corner $corner -path_delay $delay -group_path_count 20 \
      -endpoint_path_count 1 -fields {slew cap fanout} -digits 3 \
      > $::env(PNR_OUT)/${check}_paths_$corner.rpt
    puts [format "PNR %s %s worst_slack %.3f ns tns %.3f ns failing_endpoints %d" $corner $check \
      [sta::worst_slack -corner $corner -$delay] \
      [sta::total_negative_slack -corner $corner -$delay] \
      $failing]
  }
  report_power -corner $corner > $::env(PNR_OUT)/power_$corner.rpt
}
