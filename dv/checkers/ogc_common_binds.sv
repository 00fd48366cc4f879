// Binds for the common library checkers

bind ogc_fifo ogc_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW   (AW)
) u_fifo_chk (.*);
