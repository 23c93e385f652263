source $::env(PLATFORM_DIR)/pdn.tcl

# SRAM MACROS

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

# The macros bring their supplies out on vertical Metal4 bars. Horizontal Metal5 straps over each
# macro join the bars and are joined in turn to the core grid's TopMetal1 stripes.
define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -cells {RM_IHPSG13_.*} \
  -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.810} -pitch {20.0} -offset {5.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
