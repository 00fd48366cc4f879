// Path metric and pruning checker

`include "ogc_defines.vh"

module ogc_prune_chk #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        init,
    input wire [                 1:0] log2l,
    input wire                        leaf_valid,
    input wire [                 1:0] leaf_kind,
    input wire [`OGC_LLR_W*MAX_L-1:0] leaf_llr,
    input wire [           MAX_L-1:0] leaf_pcbit,
    input wire [ `OGC_PM_W*MAX_L-1:0] pm,
    input wire [           MAX_L-1:0] live,
    input wire                        info_done,
    input wire [    SLOT_W*MAX_L-1:0] info_parent,
    input wire [           MAX_L-1:0] info_bit,
    input wire [           MAX_L-1:0] info_live,
    input wire [       `OGC_PM_W-1:0] norm_reg,
    input wire [           MAX_L-1:0] below_l_reg
);

  localparam PM_W = `OGC_PM_W;
  localparam LLR_W = `OGC_LLR_W;
  localparam CANDS = 2 * MAX_L;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [31:0] l_size = $countones(below_l_reg);
  wire leaf_info = leaf_valid && leaf_kind == `OGC_LEAF_INFO;

  // Smallest live metric
  function automatic integer min_live(input logic [PM_W*MAX_L-1:0] metrics,
                                      input logic [MAX_L-1:0] mask);
    integer s;
    min_live = `OGC_PM_MAX;
    for (s = 0; s < MAX_L; s = s + 1)
    if (mask[s] && int'(metrics[s*PM_W+:PM_W]) < min_live) min_live = int'(metrics[s*PM_W+:PM_W]);
  endfunction

  // Largest metric of any slot
  function automatic integer max_metric(input logic [PM_W*MAX_L-1:0] metrics);
    integer s;
    max_metric = 0;
    for (s = 0; s < MAX_L; s = s + 1)
    if (int'(metrics[s*PM_W+:PM_W]) > max_metric) max_metric = int'(metrics[s*PM_W+:PM_W]);
  endfunction

  // Metrics of dead slots read zero
  function automatic logic dead_zero(input logic [PM_W*MAX_L-1:0] metrics,
                                     input logic [MAX_L-1:0] mask);
    integer s;
    dead_zero = 1'b1;
    for (s = 0; s < MAX_L; s = s + 1) if (!mask[s] && metrics[s*PM_W+:PM_W] != '0) dead_zero = 1'b0;
  endfunction

  // Survivor mask by a full sort of the valid candidate keys
  function automatic logic [CANDS-1:0] full_sort_mask(
      input logic [PM_W*MAX_L-1:0] metrics, input logic [MAX_L-1:0] mask,
      input logic [PM_W-1:0] norm, input integer lsize, input logic [LLR_W*MAX_L-1:0] llr);
    integer metric[CANDS];
    integer index [CANDS];
    integer count, s, d, i, j, t, base, mag;
    logic signed [LLR_W-1:0] lambda;
    full_sort_mask = '0;
    count = 0;
    for (s = 0; s < MAX_L; s = s + 1) begin
      if (mask[s] && s < lsize) begin
        lambda = llr[s*LLR_W+:LLR_W];
        mag = lambda < 0 ? -int'(lambda) : int'(lambda);
        base = int'(metrics[s*PM_W+:PM_W]) - int'(norm);
        for (d = 0; d < 2; d = d + 1) begin
          metric[count] = base + d * mag > `OGC_PM_MAX ? `OGC_PM_MAX : base + d * mag;
          index[count] = 2 * s + d;
          count = count + 1;
        end
      end
    end
    for (i = 1; i < count; i = i + 1) begin
      for (j = i; j > 0; j = j - 1) begin
        if (metric[j] < metric[j-1] || (metric[j] == metric[j-1] && index[j] < index[j-1])) begin
          t = metric[j];
          metric[j] = metric[j-1];
          metric[j-1] = t;
          t = index[j];
          index[j] = index[j-1];
          index[j-1] = t;
        end
      end
    end
    for (i = 0; i < count && i < lsize; i = i + 1) full_sort_mask[index[i]] = 1'b1;
  endfunction

  // Candidate mask named by the slot outputs
  function automatic logic [CANDS-1:0] slot_mask(
      input logic [SLOT_W*MAX_L-1:0] parent, input logic [MAX_L-1:0] bits,
      input logic [MAX_L-1:0] mask, input logic [LLR_W*MAX_L-1:0] llr);
    integer s, p, d;
    slot_mask = '0;
    for (s = 0; s < MAX_L; s = s + 1) begin
      if (mask[s]) begin
        p = int'(parent[s*SLOT_W+:SLOT_W]);
        d = (bits[s] ^ llr[p*LLR_W+LLR_W-1]) ? 1 : 0;
        if (p < MAX_L) slot_mask[2*p+d] = 1'b1;
      end
    end
  endfunction

  // Lone survivors stay in their parent slot with d = 0
  function automatic logic lone_kept(
      input logic [CANDS-1:0] mask, input logic [SLOT_W*MAX_L-1:0] parent,
      input logic [MAX_L-1:0] bits, input logic [MAX_L-1:0] live_next,
      input logic [LLR_W*MAX_L-1:0] llr);
    integer p;
    lone_kept = 1'b1;
    for (p = 0; p < MAX_L; p = p + 1) begin
      if (mask[2*p] && !mask[2*p+1]) begin
        if (!live_next[p] || int'(parent[p*SLOT_W+:SLOT_W]) != p || bits[p] != llr[p*LLR_W+LLR_W-1])
          lone_kept = 1'b0;
      end
    end
  endfunction

  wire [CANDS-1:0] expected_mask = full_sort_mask(pm, live, norm_reg, l_size, leaf_llr);

  // Live count after an information leaf
  a_live_count :
  assert property (info_done |-> $countones(
      info_live
  ) == (2 * $countones(
      live
  ) < l_size ? 2 * $countones(
      live
  ) : l_size));

  // Survivors are the L best of a full sort
  a_survivors :
  assert property (info_done |-> slot_mask(
      info_parent, info_bit, info_live, $past(leaf_llr, 3)
  ) == $past(
      expected_mask, 3
  ) && $countones(
      info_live
  ) == $countones(
      $past(expected_mask, 3)
  ));

  // Lone survivors keep their slot, no slot at or above L
  a_lone_kept :
  assert property (info_done |-> lone_kept(
      $past(expected_mask, 3), info_parent, info_bit, info_live, $past(leaf_llr, 3)
  ));
  a_info_below_l :
  assert property (info_done |-> (info_live & ~below_l_reg) == '0);

  // No leaf while an information leaf is in flight
  a_info_gap :
  assert property (disable iff (!rst_n || init) leaf_info |=> !leaf_valid [* 3]);

  // Slot outputs only three cycles after an information leaf
  a_info_done :
  assert property (disable iff (!rst_n || init) info_done |-> $past(leaf_info, 3));

  // Known leaf kinds
  a_leaf_kind :
  assert property (leaf_valid |-> leaf_kind != 2'd3);

  // Metrics within 12 bits, normalization below every live metric
  a_pm_max :
  assert property (max_metric(pm) <= `OGC_PM_MAX);
  a_norm_bound :
  assert property (|live |-> int'(norm_reg) <= min_live(pm, live));

  a_dead_zero :
  assert property (dead_zero(pm, live));

  // Live slots below L
  a_live_below_l :
  assert property ((live & ~below_l_reg) == '0);

endmodule
