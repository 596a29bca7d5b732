# CORE GRID AND RING
source $::env(PLATFORM_DIR)/pdn.tcl

# MACRO SUPPLIES
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# MACRO GRID
# Metal5 stripes cross the Metal4 supply pins of every SRAM macro and join TopMetal1 above.
# The array supply pins of the 64-word macros are 19 um long, so the stripe pitch stays
# below that in either orientation.
set sram_cells {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] && [lsearch -exact $sram_cells [$master getName]] < 0 } {
    lappend sram_cells [$master getName]
  }
}
if { [llength $sram_cells] > 0 } {
  define_pdn_grid -macro -name {sram} -cells $sram_cells -voltage_domains {CORE} \
    -grid_over_boundary -halo {2.0 2.0}
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -spacing {2.0} -pitch {12.0} \
    -offset {2.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
