// FIFO checker

module ogc_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data,
    input wire [AW:0]      count
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Occupancy stays in range
  a_count_range: assert property (count <= DEPTH);

  // Ready and valid follow the count
  a_full_not_ready: assert property ((count == DEPTH) |-> !in_ready);
  a_empty_not_valid: assert property ((count == 0) |-> !out_valid);

  // Head entry is stable until popped. A reset empties the FIFO, and the
  // simulator applies the disable only at the check, so a one-cycle reset
  // is excluded on both cycles by hand.
  a_out_stable: assert property (rst_n && out_valid && !out_ready |=> !rst_n || (out_valid && $stable(out_data)));

endmodule
