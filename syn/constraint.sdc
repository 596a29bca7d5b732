current_design $::env(DESIGN_NAME)

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGET
# The ports of tev_top get a fixed budget. A path there is given 2.5 ns in the sending
# unit from the clock edge to its port, 2.5 ns of wire and clock skew, and 7.5 ns in the
# receiving unit, so an input arrives at 5.0 ns and an output must leave the receiver
# its 7.5 ns. For hold, the other end is a flop of the neighbouring unit beside the port.
# Its clock arrives at least 0.3 ns after the edge when it launches (0.5 ns with its
# clock-to-output) and at most 0.5 ns after the edge when it captures.
set input_max [expr {$clk_period * 0.4}]
set input_min 0.5
set output_max [expr {$clk_period * 0.8}]
set output_min -0.5
set data_inputs [all_inputs -no_clocks]

# The reset enters tev_top through the reset synchronizer, whose two flops retime its
# release, so it has no timed path from the port. Inside a unit the reset comes from a
# flop of the synchronizer and is budgeted like data.
if { $::env(DESIGN_NAME) eq "tev_top" } {
  set_false_path -from [get_ports rst_n]
}

# CLOCK LATENCY BUDGET
# Every register of the block sees the clock at one common insertion delay, which the
# clock tree of the block delivers by driving each unit's clock pin early by the
# unit's own insertion delay. A unit laid out alone therefore times its ports against
# virtual clocks at its own insertion delay, UNIT_CLOCK_LATENCY from syn/pnr.mk, so
# that its neighbours count as clocked together with its registers. The insertion
# delay at the fast corner is about half of that at the slow corner, and a latency
# cannot be set per corner. The inputs take the slow figure, since the fast one would
# ask for hold delay on every input at the slow corner, where the unit's registers are
# clocked that much later. The outputs take the slow figure as the early latency and
# the fast one as the late latency, so their setup at the slow corner and their hold
# at the fast corner see the delay of their own corner. Until clock-tree synthesis the
# unit's clock is ideal at the slow figure.
#
# For hold, a register of a neighbouring unit sees the clock within 0.1 ns of the
# unit's own registers (the skew allowance of make pnr-top). Outputs change no
# earlier than 0.2 ns after the unit's own clock, so inputs change no earlier than
# 0.1 ns after it.
set input_clock clk
set output_clock clk
if { $::env(DESIGN_NAME) ne "tev_top" } {
  if { ![info exists ::env(UNIT_CLOCK_LATENCY)] || [llength $::env(UNIT_CLOCK_LATENCY)] != 2 } {
    error "clock latency: UNIT_CLOCK_LATENCY is not 'slow fast' in ns for $::env(DESIGN_NAME)"
  }
  lassign $::env(UNIT_CLOCK_LATENCY) latency_slow latency_fast
  if { ![string is double -strict $latency_slow] || ![string is double -strict $latency_fast]
       || $latency_fast > $latency_slow } {
    error "clock latency: UNIT_CLOCK_LATENCY '$::env(UNIT_CLOCK_LATENCY)' is not 'slow fast' in ns"
  }
  create_clock -name input_clk -period $clk_period
  create_clock -name output_clk -period $clk_period
  set_clock_latency -source $latency_slow [get_clocks input_clk]
  set_clock_latency -source -min $latency_slow [get_clocks output_clk]
  set_clock_latency -source -max $latency_fast [get_clocks output_clk]
  set_clock_latency $latency_slow [get_clocks clk]
  set input_clock input_clk
  set output_clock output_clk
  set input_min 0.1
  set output_min -0.2
}

set_input_delay -max $input_max -clock $input_clock $data_inputs
set_input_delay -min $input_min -clock $input_clock $data_inputs
set_output_delay -max $output_max -clock $output_clock [all_outputs]
set_output_delay -min $output_min -clock $output_clock [all_outputs]

# UNIT BUDGET
# A unit laid out alone takes the maximum delay of each port from syn/port_budget.txt,
# which syn/budget.sh derives from the timing of the whole block by sharing the slack
# of every path between units among its segments, with 0.5 ns of wire at each
# crossing. A port that no timed path crosses keeps the budget of tev_top. The minimum
# delays stay those above.
if { $::env(DESIGN_NAME) ne "tev_top" } {
  set ports_of [dict create]
  foreach port [concat $data_inputs [all_outputs]] {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} base
    dict lappend ports_of $base $port
  }
  set budget_file [open $::env(PORT_BUDGET)]
  foreach line [split [read $budget_file] "\n"] {
    if { [string match "#*" $line] || [llength $line] != 5 } {
      continue
    }
    lassign $line unit port direction delay
    if { $unit ne $::env(DESIGN_NAME) } {
      continue
    }
    if { ![dict exists $ports_of $port] } {
      error "port budget: $unit has no port $port"
    }
    set ports [dict get $ports_of $port]
    if { $direction eq "input" } {
      set_input_delay -max $delay -clock $input_clock $ports
    } else {
      set_output_delay -max $delay -clock $output_clock $ports
    }
  }
  close $budget_file

  # An output that leaves tev_top keeps the hold of the block's own outputs, 0.5 ns
  # after a register of the block plus the 0.1 ns skew allowance, which make pnr-top
  # checks with the unit's clock pin early by its own insertion delay.
  set block_outputs {}
  if { [info exists ::env(UNIT_BLOCK_OUTPUTS)] } {
    set block_outputs $::env(UNIT_BLOCK_OUTPUTS)
  }
  foreach port $block_outputs {
    if { ![dict exists $ports_of $port] } {
      error "block outputs: $::env(DESIGN_NAME) has no output $port"
    }
    set_output_delay -min -0.6 -clock $output_clock [dict get $ports_of $port]
  }
}

# PORT DRIVE AND LOAD
# Each port is driven by, or drives, a repeater of the wire between units.
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]
