# Tap cells and macro row cuts

# Cut every row piece shorter than 12 um. Such pieces lie in channels under
# 16 um wide between macros, whose cells can leave only above the macros'
# metal 4 blockage. A pocket of them between three macros and the die edge
# left the router with shorts on metal 6.
tapcell \
  -distance 25 \
  -tapcell_master $::env(TAP_CELL_NAME) \
  -endcap_master $::env(TAP_CELL_NAME) \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width 12
