// Binds for the short-code decoder checkers

bind ogc_rmd ogc_rmd_chk #(.ADDR_WIDTH(ADDR_WIDTH)) u_rmd_chk (.*);

bind ogc_rmd ogc_rmd_sat_chk #(
    .SLOTS(SLOTS),
    .HEADS(HEADS)
) u_sat_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .shift    (shift),
    .tail_zero(tail_zero),
    .scale    (scale),
    .block    (job_a >= 4'd3),
    .step     (sat_step),
    .sum_wide (u_ring.sum_wide)
);
