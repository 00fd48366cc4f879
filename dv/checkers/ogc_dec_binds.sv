// Binds for the decoder core checkers

bind ogc_dec ogc_dec_chk #(
    .MAX_L      (MAX_L),
    .SLOT_W     (SLOT_W),
    .ENABLE_SRCH(ENABLE_SRCH)
) u_dec_chk (.*);

bind ogc_llr ogc_llr_chk #(
    .MAX_L (MAX_L),
    .SLOT_W(SLOT_W)
) u_llr_chk (.*);

bind ogc_psum_trace ogc_psum_chk #(.MAX_L(MAX_L)) u_psum_chk (.*);

bind ogc_dec_ptr ogc_dec_ptr_chk #(
    .MAX_L (MAX_L),
    .SLOT_W(SLOT_W),
    .LEVELS(LEVELS)
) u_ptr_chk (.*);

bind ogc_psum_store ogc_psum_store_chk #(.MAX_L(MAX_L)) u_store_chk (.*);

bind ogc_psum ogc_dl_chk #(
    .MAX_L      (MAX_L),
    .SLOT_W     (SLOT_W),
    .ENABLE_SRCH(ENABLE_SRCH)
) u_dl_chk (.*);

bind ogc_dl_walk ogc_dl_walk_chk #(
    .DEPTH(DEPTH),
    .AW   (AW)
) u_walk_chk (.*);
