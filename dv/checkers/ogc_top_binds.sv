// Binds for the top-level checkers

bind ogc_top ogc_top_chk #(
    .ADDR_WIDTH(ADDR_WIDTH)
) u_top_chk (.*);

bind ogc_top ogc_axi_chk #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .ID_WIDTH  (4)
) u_top_axi_chk (.*);
