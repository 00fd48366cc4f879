// Skid buffer checker

module ogc_skid_chk #(
    parameter WIDTH = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Output holds while stalled
  a_out_stable: assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // Input is never refused while the output is empty
  a_no_needless_stall: assert property (!out_valid |-> in_ready);

endmodule
