// Downlink pattern walk checker

module ogc_dl_walk_chk #(
    parameter DEPTH = 16,
    parameter AW    = 4
) (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire [ 1:0] pop,
    input wire [ 1:0] push,
    input wire [AW:0] count_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || start);

  // Never take a value the walk has not yet found, nor overfill the FIFO
  a_walk_pop :
  assert property ({3'd0, pop} <= count_reg);
  a_walk_room :
  assert property (count_reg + push <= DEPTH);

endmodule
