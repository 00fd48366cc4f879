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

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen || start);

  // Never take a value the walk has not yet found, nor overfill the FIFO
  a_walk_pop :
  assert property ({3'd0, pop} <= count_reg);
  a_walk_room :
  assert property (count_reg + push <= DEPTH);

endmodule
