# Tap and end cells with the platform's settings, keeping no row segment
# narrower than one M5 power stripe pitch.

# A row segment between two macros that is narrower than the M5 stripe pitch
# (5.4 um) can miss the VSS or the VDD stripe, so its rails float and the
# IR-drop analysis of the final report stops. Such segments are dropped.
set row_min_width 6.0

tapcell \
  -distance 25 \
  -tapcell_master $::env(TAP_CELL_NAME) \
  -endcap_master $::env(TAP_CELL_NAME) \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width $row_min_width
