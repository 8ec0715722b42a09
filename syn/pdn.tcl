# Power grid with straps over every macro

# Build the platform's grid
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# Strap each unrotated macro on M5
# The core grid's M5 pairs repeat every 5.4 um, so a fakeram7_64x21 is
# joined through one pair, or none when the pair lands on its edge. These
# pairs are placed from the macro's own edge, 2.16 um apart, which gives
# the narrowest macro three wherever it is placed. They replace the core
# pairs over the macro and reach the core grid's M6 stripes.
add_pdn_stripe -grid {CORE_macro_grid_1} -layer {M5} -width {0.12} -spacing {0.072} \
  -pitch {2.16} -offset {0.5}
add_pdn_connect -grid {CORE_macro_grid_1} -layers {M5 M6}
