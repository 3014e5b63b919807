# Power grid for units with SRAM macros

source $::env(PLATFORM_DIR)/pdn.tcl

# Join the macro supplies
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# Cross the Metal4 pins of every macro with Metal5 stripes
define_pdn_grid -macro -default -name {sram} -voltage_domains {CORE} -halo {1.0 1.0 1.0 1.0}
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {20.0} -offset {5.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
