// Path metric and pruning checker

`include "ogc_defines.vh"

module ogc_prune_chk #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             init,
    input wire [                      1:0] log2l,
    input wire                             leaf_valid,
    input wire [                      1:0] leaf_kind,
    input wire [     `OGC_LLR_W*MAX_L-1:0] leaf_llr,
    input wire [                MAX_L-1:0] leaf_pcbit,
    input wire                             node_valid,
    input wire                             node_rep,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] node_p0,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] node_p1,
    input wire [      `OGC_PM_W*MAX_L-1:0] pm,
    input wire [                MAX_L-1:0] live,
    input wire                             info_done,
    input wire [         SLOT_W*MAX_L-1:0] info_parent,
    input wire [                MAX_L-1:0] info_bit,
    input wire [                MAX_L-1:0] info_live,
    input wire [            `OGC_PM_W-1:0] norm_reg,
    input wire [                MAX_L-1:0] below_l_reg
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam PM_W = `OGC_PM_W;
  localparam LLR_W = `OGC_LLR_W;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam CANDS = 2 * MAX_L;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  wire [31:0] l_size = $countones(below_l_reg);
  wire leaf_info = leaf_valid && leaf_kind == `OGC_LEAF_INFO;
  wire node_zero = node_valid && !node_rep;
  wire node_split = node_valid && node_rep;
  wire info_step = leaf_info || node_split;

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

  // Metric of a path after one step: sat12(PM - M + penalty)
  function automatic integer step_metric(input integer base, input integer penalty);
    step_metric = base + penalty > `OGC_PM_MAX ? `OGC_PM_MAX : base + penalty;
  endfunction

  // Penalties of both candidates of every slot, d = 0 first, and the bit taken with d = 0.
  // A leaf gives (0, |lambda|) and its hard decision, a repetition node its cheaper bit
  // first, bit 0 on a tie.
  function automatic logic [2*MAX_L*32+MAX_L-1:0] step_penalty(
      input logic split_node, input logic [PM_W*MAX_L-1:0] metrics, input logic [PM_W-1:0] norm,
      input logic [LLR_W*MAX_L-1:0] llr, input logic [PEN_W*MAX_L-1:0] p0,
      input logic [PEN_W*MAX_L-1:0] p1);
    integer s, base, m0, m1;
    logic signed [LLR_W-1:0] lambda;
    step_penalty = '0;
    for (s = 0; s < MAX_L; s = s + 1) begin
      base = int'(metrics[s*PM_W+:PM_W]) - int'(norm);
      if (split_node) begin
        m0 = step_metric(base, int'(p0[s*PEN_W+:PEN_W]));
        m1 = step_metric(base, int'(p1[s*PEN_W+:PEN_W]));
        step_penalty[2*MAX_L*32+s] = m1 < m0;
        step_penalty[(2*s)*32+:32] = m1 < m0 ? int'(p1[s*PEN_W+:PEN_W]) : int'(p0[s*PEN_W+:PEN_W]);
        step_penalty[(2*s+1)*32+:32] = m1 < m0 ? int'(p0[s*PEN_W+:PEN_W]) : int'(p1[s*PEN_W+:PEN_W]);
      end else begin
        lambda = llr[s*LLR_W+:LLR_W];
        step_penalty[2*MAX_L*32+s] = lambda < 0;
        step_penalty[(2*s+1)*32+:32] = lambda < 0 ? -int'(lambda) : int'(lambda);
      end
    end
  endfunction

  // Survivor mask by a full sort of the valid candidate keys
  function automatic logic [CANDS-1:0] full_sort_mask(
      input logic [PM_W*MAX_L-1:0] metrics, input logic [MAX_L-1:0] mask,
      input logic [PM_W-1:0] norm, input integer lsize, input logic [2*MAX_L*32-1:0] penalty);
    integer metric[CANDS];
    integer index [CANDS];
    integer count, s, d, i, j, t, base;
    full_sort_mask = '0;
    count = 0;
    for (s = 0; s < MAX_L; s = s + 1) begin
      if (mask[s] && s < lsize) begin
        base = int'(metrics[s*PM_W+:PM_W]) - int'(norm);
        for (d = 0; d < 2; d = d + 1) begin
          metric[count] = step_metric(base, int'(penalty[(2*s+d)*32+:32]));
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
      input logic [MAX_L-1:0] mask, input logic [MAX_L-1:0] first_bit);
    integer s, p, d;
    slot_mask = '0;
    for (s = 0; s < MAX_L; s = s + 1) begin
      if (mask[s]) begin
        p = int'(parent[s*SLOT_W+:SLOT_W]);
        d = (bits[s] ^ first_bit[p]) ? 1 : 0;
        if (p < MAX_L) slot_mask[2*p+d] = 1'b1;
      end
    end
  endfunction

  // Lone survivors stay in their parent slot with d = 0
  function automatic logic lone_kept(
      input logic [CANDS-1:0] mask, input logic [SLOT_W*MAX_L-1:0] parent,
      input logic [MAX_L-1:0] bits, input logic [MAX_L-1:0] live_next,
      input logic [MAX_L-1:0] first_bit);
    integer p;
    lone_kept = 1'b1;
    for (p = 0; p < MAX_L; p = p + 1) begin
      if (mask[2*p] && !mask[2*p+1]) begin
        if (!live_next[p] || int'(parent[p*SLOT_W+:SLOT_W]) != p || bits[p] != first_bit[p])
          lone_kept = 1'b0;
      end
    end
  endfunction

  // Rate-0 node metrics: sat12(PM - M + P0) for live slots, zero for dead ones
  function automatic logic [PM_W*MAX_L-1:0] zero_node_pm(
      input logic [PM_W*MAX_L-1:0] metrics, input logic [MAX_L-1:0] mask,
      input logic [PM_W-1:0] norm, input logic [PEN_W*MAX_L-1:0] p0);
    integer s;
    zero_node_pm = '0;
    for (s = 0; s < MAX_L; s = s + 1) begin
      if (mask[s]) begin
        zero_node_pm[s*PM_W+:PM_W] =
            PM_W'(step_metric(int'(metrics[s*PM_W+:PM_W]) - int'(norm), int'(p0[s*PEN_W+:PEN_W])));
      end
    end
  endfunction

  wire [2*MAX_L*32+MAX_L-1:0] penalty = step_penalty(
      node_split, pm, norm_reg, leaf_llr, node_p0, node_p1
  );
  wire [MAX_L-1:0] first_bit = penalty[2*MAX_L*32+:MAX_L];
  wire [CANDS-1:0] expected_mask = full_sort_mask(
      pm, live, norm_reg, l_size, penalty[2*MAX_L*32-1:0]
  );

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
      info_parent, info_bit, info_live, $past(first_bit, 3)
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
      $past(expected_mask, 3), info_parent, info_bit, info_live, $past(first_bit, 3)
  ));
  a_info_below_l :
  assert property (info_done |-> (info_live & ~below_l_reg) == '0);

  // No leaf or node while a decision step is in flight, and never both in one cycle
  a_info_gap :
  assert property (disable iff (!rst_n || !reset_seen || init) info_step |=> !(leaf_valid || node_valid) [* 3]);
  a_node_alone :
  assert property (node_valid |-> !leaf_valid);

  // Slot outputs only three cycles after an information leaf or a repetition node
  a_info_done :
  assert property (disable iff (!rst_n || !reset_seen || init) info_done |-> $past(info_step, 3));

  // A rate-0 node adds P0 to every live metric and keeps the live mask. An init in the
  // node's own cycle, as an abort gives, restarts the metrics instead.
  a_zero_node :
  assert property (disable iff (!rst_n || !reset_seen) node_zero && !init |=> pm == $past(
      zero_node_pm(pm, live, norm_reg, node_p0)
  ) && live == $past(
      live
  ));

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
