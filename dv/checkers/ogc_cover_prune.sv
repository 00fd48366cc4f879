// Path metric cover points

`include "ogc_defines.vh"

module ogc_cover_prune #(
    parameter MAX_L  = 8,
    parameter RANK_W = `OGC_PM_W + 1
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [                    1:0] log2l,
    input wire                           leaf_info,
    input wire                           norm_step,
    input wire [          MAX_L-1:0]     live,
    input wire [          MAX_L-1:0]     below_l,
    input wire [`OGC_PM_W*MAX_L-1:0]     pm,
    input wire [2*MAX_L*RANK_W-1:0]      cand_rank
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam PM_W = `OGC_PM_W;

  // Every candidate of the L live paths with one metric
  reg all_equal;
  reg any_saturated;
  integer slot;
  always @(*) begin
    all_equal     = 1'b1;
    any_saturated = 1'b0;
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (below_l[slot]) begin
        if (!live[slot]) all_equal = 1'b0;
        if (cand_rank[2*slot*RANK_W+:RANK_W] != cand_rank[0+:RANK_W]) all_equal = 1'b0;
        if (cand_rank[(2*slot+1)*RANK_W+:RANK_W] != cand_rank[0+:RANK_W]) all_equal = 1'b0;
      end
      if (live[slot] && pm[slot*PM_W+:PM_W] == `OGC_PM_MAX) any_saturated = 1'b1;
    end
  end

  cp_prune_all_equal: cover property (leaf_info && log2l != 2'd0 && all_equal);

  // Normalization with a path metric at saturation
  cp_prune_norm_saturated: cover property (norm_step && any_saturated);

endmodule

bind ogc_prune ogc_cover_prune #(
    .MAX_L(MAX_L)
) u_cover_prune (
    .leaf_info(leaf_info),
    .norm_step(norm_step),
    .live     (live_reg),
    .below_l  (below_l_reg),
    .pm       (pm_reg),
    .cand_rank(cand_rank_next),
    .*
);
