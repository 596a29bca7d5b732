# Pre-placement timing of the synthesized netlist at one corner, run by OpenROAD.
# Nets are repaired for slew and capacitance with wire-load estimates, on top of the
# fanout buffers that synthesis put in. Reset nets are not buffered before placement,
# so recovery and removal checks are left to make pnr.
set corner $::env(STA_CORNER)
foreach lef $::env(STA_LEFS) {
  read_lef $lef
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 0
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

repair_design

report_checks -path_delay max -group_path_count 5 -digits 3 > $::env(STA_OUT)/setup_$corner.rpt
report_checks -path_delay min -group_path_count 5 -digits 3 > $::env(STA_OUT)/hold_$corner.rpt
report_checks -path_delay max -to [all_outputs] -digits 3 > $::env(STA_OUT)/setup_outputs_$corner.rpt
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 -format end \
  -slack_max 0 > $::env(STA_OUT)/setup_violators_$corner.rpt
report_checks -path_delay min -group_path_count 100000 -endpoint_path_count 1 -format end \
  -slack_max 0 > $::env(STA_OUT)/hold_violators_$corner.rpt

# SUMMARY
foreach {check delay} {setup max hold min} {
  puts [format "STA %s %s worst_slack %.3f ns tns %.3f ns failing_endpoints %d" $corner $check \
    [sta::worst_slack -$delay] [sta::total_negative_slack -$delay] \
    [sta::endpoint_violation_count $delay]]
}
