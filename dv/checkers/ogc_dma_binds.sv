// Binds for the DMA checkers

bind ogc_dma ogc_dma_chk #(
    .ADDR_WIDTH (ADDR_WIDTH),
    .NUM_CLIENTS(NUM_CLIENTS)
) u_dma_chk (.*);

bind ogc_dma ogc_axi_chk #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .ID_WIDTH  (4)
) u_axi_chk (.*);

bind ogc_dma_bitq ogc_dma_bitq_chk #(
    .DEPTH(DEPTH),
    .CW   (CW)
) u_bitq_chk (.*);
