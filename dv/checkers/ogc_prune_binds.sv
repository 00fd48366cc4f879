// Binds for the prune checker

bind ogc_prune ogc_prune_chk #(
    .MAX_L (MAX_L),
    .SLOT_W(SLOT_W)
) u_prune_chk (.*);
