# Power grid: the platform's kind of core grid (Metal1 rails, TopMetal1 and TopMetal2 stripes and a
# ring) and a grid over each SRAM macro whose Metal5 stripes join the macro's Metal4 rails VDD!,
# VDDARRAY! and VSS! to the TopMetal1 stripes above.

add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VDD -pin_pattern {^VDD!$}
add_global_connection -net VDD -pin_pattern {^VDDARRAY!$}
add_global_connection -net VSS -pin_pattern {^VSS$} -ground
add_global_connection -net VSS -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

define_pdn_grid -name core_grid -voltage_domains CORE -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid core_grid -layers {TopMetal1 TopMetal2} -widths 5.0 -spacings 2.0 \
  -core_offsets 4.5
add_pdn_stripe -grid core_grid -layer Metal1 -width 0.44 -pitch 7.56 -offset 0 -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid core_grid -layer TopMetal1 -width 2.2 -pitch 75.6 -offset 13.6 \
  -extend_to_core_ring
add_pdn_stripe -grid core_grid -layer TopMetal2 -width 2.2 -pitch 75.6 -offset 13.6 \
  -extend_to_core_ring
add_pdn_connect -grid core_grid -layers {Metal1 TopMetal1}
add_pdn_connect -grid core_grid -layers {TopMetal1 TopMetal2}

# The VDDARRAY! rails span 21.4 um of the macro's 74.9 um height and the VDD! rails 47 um: stripes of
# one net every 15 um cross both in either orientation.
set sram_cells {}
foreach master [[ord::get_db] getLibs] {
  foreach cell [$master getMasters] {
    if {[$cell isBlock]} {
      lappend sram_cells [$cell getName]
    }
  }
}
if {[llength $sram_cells] > 0} {
  define_pdn_grid -name sram_grid -voltage_domains CORE -macro -cells $sram_cells \
    -halo {1.0 1.0} -grid_over_boundary
  add_pdn_stripe -grid sram_grid -layer Metal5 -width 2.0 -pitch 15.0 -offset 3.0
  add_pdn_connect -grid sram_grid -layers {Metal4 Metal5}
  add_pdn_connect -grid sram_grid -layers {Metal5 TopMetal1}
}
