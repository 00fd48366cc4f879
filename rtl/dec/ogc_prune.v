// Path metrics and top-L pruning

`include "ogc_defines.vh"

module ogc_prune #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             init,
    input  wire [                      1:0] log2l,
    input  wire                             leaf_valid,
    input  wire [                      1:0] leaf_kind,
    input  wire [     `OGC_LLR_W*MAX_L-1:0] leaf_llr,
    input  wire [                MAX_L-1:0] leaf_pcbit,
    input  wire                             node_valid,
    input  wire                             node_rep,
    input  wire [`OGC_NODE_PEN_W*MAX_L-1:0] node_p0,
    input  wire [`OGC_NODE_PEN_W*MAX_L-1:0] node_p1,
    output wire [      `OGC_PM_W*MAX_L-1:0] pm,
    output wire [                MAX_L-1:0] live,
    output wire                             info_done,
    output wire [         SLOT_W*MAX_L-1:0] info_parent,
    output reg  [                MAX_L-1:0] info_bit,
    output wire [                MAX_L-1:0] info_live
);

  localparam PM_W = `OGC_PM_W;
  localparam LLR_W = `OGC_LLR_W;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam [PM_W-1:0] PM_MAX = `OGC_PM_MAX;
  localparam CANDS = 2 * MAX_L;
  localparam INDEX_W = $clog2(CANDS);
  localparam RANK_W = 1 + PM_W;
  localparam KEY_W = RANK_W + INDEX_W;
  localparam TREE = 2 * MAX_L - 1;

  reg  [   PM_W*MAX_L-1:0] pm_reg;
  reg  [   PM_W*MAX_L-1:0] pm_next;
  reg  [        MAX_L-1:0] live_reg;
  reg  [        MAX_L-1:0] live_next;
  reg  [         PM_W-1:0] norm_reg;
  wire [         PM_W-1:0] norm_next;
  reg  [        MAX_L-1:0] below_l_reg;
  reg                      info_stage1_reg;
  reg                      info_stage2_reg;
  reg                      info_stage3_reg;
  reg  [ CANDS*RANK_W-1:0] cand_rank_reg;
  reg  [ CANDS*RANK_W-1:0] cand_rank_next;
  reg  [        MAX_L-1:0] hd_reg;

  reg  [        MAX_L-1:0] hd;
  reg  [         PM_W-1:0] agree_pm                                              [0:MAX_L-1];
  reg  [         PM_W-1:0] disagree_pm                                           [0:MAX_L-1];
  reg  [           PM_W:0] disagree_sum;
  reg  [        LLR_W-1:0] magnitude;
  reg  [   PM_W*MAX_L-1:0] leaf_pm;
  reg  [         PM_W-1:0] min_tree                                              [ 0:TREE-1];
  reg  [   PM_W*MAX_L-1:0] info_pm;

  reg  [   PM_W*MAX_L-1:0] node_pm0;
  reg  [   PM_W*MAX_L-1:0] node_pm1;
  reg  [        MAX_L-1:0] node_bit;
  reg  [ CANDS*RANK_W-1:0] node_rank;
  reg  [          PEN_W:0] node_sum;

  wire                     leaf_info = leaf_valid && leaf_kind == `OGC_LEAF_INFO;
  wire                     leaf_fast = leaf_valid && leaf_kind != `OGC_LEAF_INFO;
  wire                     node_zero = node_valid && !node_rep;
  wire                     node_split = node_valid && node_rep;
  wire                     info_step = leaf_info || node_split;
  wire                     norm_step = leaf_fast || node_zero || info_stage3_reg;

  wire [  MAX_L*KEY_W-1:0] surv_key;
  reg  [        MAX_L-1:0] surv_valid;
  reg  [MAX_L*INDEX_W-1:0] surv_index;
  wire [        MAX_L-1:0] slot_split;
  wire [  MAX_L*MAX_L-1:0] slot_source;

  integer slot, node;

  // Form both candidates of every slot
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      hd[slot] = leaf_llr[slot*LLR_W+LLR_W-1];
      magnitude = hd[slot] ? -leaf_llr[slot*LLR_W+:LLR_W] : leaf_llr[slot*LLR_W+:LLR_W];
      agree_pm[slot] = pm_reg[slot*PM_W+:PM_W] - norm_reg;
      disagree_sum = {1'b0, agree_pm[slot]} + {{(PM_W + 1 - LLR_W) {1'b0}}, magnitude};
      disagree_pm[slot] = disagree_sum[PM_W] ? PM_MAX : disagree_sum[PM_W-1:0];
      cand_rank_next[2*slot*RANK_W+:RANK_W] = {
        !(live_reg[slot] && below_l_reg[slot]), agree_pm[slot]
      };
      cand_rank_next[(2*slot+1)*RANK_W+:RANK_W] = {
        !(live_reg[slot] && below_l_reg[slot]), disagree_pm[slot]
      };
    end
  end

  // Form the node metrics of both bits beside the leaf path
  // A repetition node puts its cheaper bit b0 at the d = 0 position, ties on bit 0.
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      node_sum = {{(PEN_W + 1 - PM_W) {1'b0}}, agree_pm[slot]} + {1'b0, node_p0[slot*PEN_W+:PEN_W]};
      node_pm0[slot*PM_W+:PM_W] = (node_sum > {{(PEN_W + 1 - PM_W) {1'b0}}, PM_MAX}) ? PM_MAX :
          node_sum[PM_W-1:0];
      node_sum = {{(PEN_W + 1 - PM_W) {1'b0}}, agree_pm[slot]} + {1'b0, node_p1[slot*PEN_W+:PEN_W]};
      node_pm1[slot*PM_W+:PM_W] = (node_sum > {{(PEN_W + 1 - PM_W) {1'b0}}, PM_MAX}) ? PM_MAX :
          node_sum[PM_W-1:0];
      node_bit[slot] = node_pm1[slot*PM_W+:PM_W] < node_pm0[slot*PM_W+:PM_W];
      node_rank[2*slot*RANK_W+:RANK_W] = {
        !(live_reg[slot] && below_l_reg[slot]),
        node_bit[slot] ? node_pm1[slot*PM_W+:PM_W] : node_pm0[slot*PM_W+:PM_W]
      };
      node_rank[(2*slot+1)*RANK_W+:RANK_W] = {
        !(live_reg[slot] && below_l_reg[slot]),
        node_bit[slot] ? node_pm0[slot*PM_W+:PM_W] : node_pm1[slot*PM_W+:PM_W]
      };
    end
  end

  // Apply the frozen or parity-check bit
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if ((leaf_kind == `OGC_LEAF_PC && leaf_pcbit[slot]) != hd[slot])
        leaf_pm[slot*PM_W+:PM_W] = disagree_pm[slot];
      else leaf_pm[slot*PM_W+:PM_W] = agree_pm[slot];
    end
  end

  // Find the smallest live metric
  // Dead slots hold the largest metric, so the tree reads the registers ungated.
  always @* begin
    for (node = 0; node < TREE; node = node + 1) begin
      if (node >= MAX_L - 1) begin
        min_tree[node] = pm_reg[(node-MAX_L+1)*PM_W+:PM_W];
      end
    end
    for (node = MAX_L - 2; node >= 0; node = node - 1) begin
      min_tree[node] = (min_tree[2*node+1] < min_tree[2*node+2]) ?
          min_tree[2*node+1] : min_tree[2*node+2];
    end
  end

  assign norm_next = min_tree[0] - norm_reg;

  // Split the filter outputs
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      surv_valid[slot] = !surv_key[slot*KEY_W+KEY_W-1];
      surv_index[slot*INDEX_W+:INDEX_W] = surv_key[slot*KEY_W+:INDEX_W];
    end
  end

  ogc_prune_filter #(
      .MAX_L  (MAX_L),
      .INDEX_W(INDEX_W),
      .RANK_W (RANK_W),
      .KEY_W  (KEY_W)
  ) u_filter (
      .clk      (clk),
      .cand_rank(cand_rank_reg),
      .below_l  (below_l_reg),
      .surv_key (surv_key)
  );

  ogc_prune_assign #(
      .MAX_L  (MAX_L),
      .SLOT_W (SLOT_W),
      .INDEX_W(INDEX_W)
  ) u_assign (
      .below_l    (below_l_reg),
      .surv_valid (surv_valid),
      .surv_index (surv_index),
      .slot_live  (info_live),
      .slot_parent(info_parent),
      .slot_split (slot_split),
      .slot_source(slot_source)
  );

  // Copy the parent candidate into each slot
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      info_pm[slot*PM_W+:PM_W] = {PM_W{1'b0}};
      info_bit[slot] = slot_split[slot];
      for (node = 0; node < MAX_L; node = node + 1) begin
        if (slot_source[slot*MAX_L+node]) begin
          info_pm[slot*PM_W+:PM_W] = info_pm[slot*PM_W+:PM_W] |
              cand_rank_reg[(2*node+slot_split[slot])*RANK_W+:PM_W];
          info_bit[slot] = hd_reg[node] ^ slot_split[slot];
        end
      end
    end
  end

  // Select the next metrics and live mask, dead slots at the largest metric
  always @* begin
    pm_next   = pm_reg;
    live_next = live_reg;
    if (info_stage3_reg) begin
      pm_next   = info_pm;
      live_next = info_live;
    end else if (leaf_fast) begin
      pm_next = leaf_pm;
    end else if (node_zero) begin
      pm_next = node_pm0;
    end
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (!live_next[slot]) pm_next[slot*PM_W+:PM_W] = PM_MAX;
    end
  end

  // Restart at init, step the metric state
  always @(posedge clk) begin
    if (!rst_n || init) begin
      pm_reg   <= {{(MAX_L - 1) {PM_MAX}}, {PM_W{1'b0}}};
      live_reg <= {{(MAX_L - 1) {1'b0}}, 1'b1};
      norm_reg <= {PM_W{1'b0}};
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        below_l_reg[slot] <= rst_n ? slot < (1 << log2l) : slot == 0;
      end
      info_stage1_reg <= 1'b0;
      info_stage2_reg <= 1'b0;
      info_stage3_reg <= 1'b0;
    end else begin
      pm_reg   <= pm_next;
      live_reg <= live_next;
      if (norm_step) norm_reg <= norm_next;
      info_stage1_reg <= info_step;
      info_stage2_reg <= info_stage1_reg;
      info_stage3_reg <= info_stage2_reg;
    end
  end

  // Hold the candidates until slot assignment
  always @(posedge clk) begin
    if (node_split) begin
      cand_rank_reg <= node_rank;
      hd_reg        <= node_bit;
    end else if (leaf_info) begin
      cand_rank_reg <= cand_rank_next;
      hd_reg        <= hd;
    end
  end

  // Show dead slots at zero
  genvar gp;
  generate
    for (gp = 0; gp < MAX_L; gp = gp + 1) begin : g_pm
      assign pm[gp*PM_W+:PM_W] = pm_reg[gp*PM_W+:PM_W] & {PM_W{live_reg[gp]}};
    end
  endgenerate

  assign live      = live_reg;
  assign info_done = info_stage3_reg;

endmodule
