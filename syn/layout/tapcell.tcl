# Tap and end-cap cells

# Drop row pieces narrower than the M5 strap pitch of the ASAP7 grid (5.4 um).
# Two macros placed a little more than their halos apart leave such a piece,
# and no strap may fall on it, so the power grid would be cut there.
tapcell \
  -distance 25 \
  -tapcell_master $::env(TAP_CELL_NAME) \
  -endcap_master $::env(TAP_CELL_NAME) \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width 5.4
