# Power grid of the whole block's floorplan (make synth), where the flow places the macros

# The platform grid reaches a macro's M4 power pins only through the M5 stripes above them,
# 5.4 um apart, and can miss a 4.18 um wide fakeram_512x8 wherever the macro placer puts it.
# Those macros get M5 stripes of their own.
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

define_pdn_grid -name {narrow_macros} -voltage_domains {CORE} -macro -cells {fakeram_512x8} \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_stripe -grid {narrow_macros} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.4} \
  -offset {0.6}
add_pdn_connect -grid {narrow_macros} -layers {M4 M5}
add_pdn_connect -grid {narrow_macros} -layers {M5 M6}
