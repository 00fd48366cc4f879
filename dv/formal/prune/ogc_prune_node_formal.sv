// Formal harness of the pruner with leaf and node steps

`include "ogc_defines.vh"

module ogc_prune_node_formal #(
    parameter MAX_L = 4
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
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] node_p1
);

  localparam PM_W = `OGC_PM_W;
  localparam LLR_W = `OGC_LLR_W;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam SLOT_W = $clog2(MAX_L);
  localparam PATH_W = $clog2(MAX_L);
  localparam KEY_W = PM_W + PATH_W + 1;
  localparam [PM_W-1:0] PM_MAX = `OGC_PM_MAX;
  localparam PEN_MAX = 127 * 512;

  wire [  PM_W*MAX_L-1:0] pm;
  wire [       MAX_L-1:0] live;
  wire                    info_done;
  wire [SLOT_W*MAX_L-1:0] info_parent;
  wire [       MAX_L-1:0] info_bit;
  wire [       MAX_L-1:0] info_live;

  ogc_prune #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .log2l      (log2l),
      .leaf_valid (leaf_valid),
      .leaf_kind  (leaf_kind),
      .leaf_llr   (leaf_llr),
      .leaf_pcbit (leaf_pcbit),
      .node_valid (node_valid),
      .node_rep   (node_rep),
      .node_p0    (node_p0),
      .node_p1    (node_p1),
      .pm         (pm),
      .live       (live),
      .info_done  (info_done),
      .info_parent(info_parent),
      .info_bit   (info_bit),
      .info_live  (info_live)
  );

  // Reference state of the specification
  reg                     started_reg = 1'b0;
  reg                     open_reg;
  reg  [             1:0] log2l_reg;
  reg  [  PM_W*MAX_L-1:0] ref_pm_reg;
  reg  [       MAX_L-1:0] ref_live_reg;
  reg  [        PM_W-1:0] ref_norm_reg;
  reg  [             2:0] busy_reg;

  // Expected outcome of the decision step in flight
  reg  [  PM_W*MAX_L-1:0] exp_pm_reg;
  reg  [       MAX_L-1:0] exp_live_reg;
  reg  [SLOT_W*MAX_L-1:0] exp_parent_reg;
  reg  [       MAX_L-1:0] exp_bit_reg;
  reg  [        PM_W-1:0] exp_norm_reg;
  reg  [             3:0] exp_count_reg;
  reg                     step_tie_reg;
  reg                     step_saturated_reg;
  reg                     step_node_reg;

  wire                    leaf_info = leaf_valid && leaf_kind == `OGC_LEAF_INFO;
  wire                    leaf_fast = leaf_valid && leaf_kind != `OGC_LEAF_INFO;
  wire                    node_zero = node_valid && !node_rep;
  wire                    node_split = node_valid && node_rep;
  wire                    decision = leaf_info || node_split;
  wire [       MAX_L-1:0] below_l = (1 << (1 << log2l_reg)) - 1;

  integer count_before, count_after;

  // Drive steps within the timing contract of the pruner
  always @* begin : drive
    integer p;
    assume (started_reg || !rst_n);
    if (init) assume (log2l <= $clog2(MAX_L));
    if (leaf_valid || node_valid) begin
      assume (rst_n && !init && open_reg);
      assume (busy_reg == 3'd0);
    end
    assume (!(leaf_valid && node_valid));
    if (leaf_valid) assume (leaf_kind != 2'd3);
    for (p = 0; p < MAX_L; p = p + 1) begin
      assume (leaf_llr[p*LLR_W+:LLR_W] != {1'b1, {(LLR_W - 1) {1'b0}}});
      if (node_valid) begin
        assume ({1'b0, node_p0[p*PEN_W+:PEN_W]} + {1'b0, node_p1[p*PEN_W+:PEN_W]} <= PEN_MAX);
      end
    end
  end

  // Form both candidates of every path from the reference state
  reg [PM_W-1:0] agree;
  reg [PM_W+PEN_W:0] sum;
  reg [LLR_W-1:0] magnitude;
  reg hd;
  reg [PM_W-1:0] metric0[0:MAX_L-1];
  reg [PM_W-1:0] metric1[0:MAX_L-1];
  reg [PM_W-1:0] first_pm[0:MAX_L-1];
  reg [PM_W-1:0] second_pm[0:MAX_L-1];
  reg [MAX_L-1:0] first_bit;
  reg [PM_W*MAX_L-1:0] fast_pm;
  reg [MAX_L-1:0] valid;
  reg tie, saturated;

  always @* begin : candidates
    integer p;
    tie = 1'b0;
    saturated = 1'b0;
    for (p = 0; p < MAX_L; p = p + 1) begin
      agree = ref_pm_reg[p*PM_W+:PM_W] - ref_norm_reg;
      hd = leaf_llr[p*LLR_W+LLR_W-1];
      magnitude = hd ? -leaf_llr[p*LLR_W+:LLR_W] : leaf_llr[p*LLR_W+:LLR_W];
      valid[p] = ref_live_reg[p] && below_l[p];

      // Metrics of bits 0 and 1 of a node
      sum = agree + node_p0[p*PEN_W+:PEN_W];
      metric0[p] = sum > PM_MAX ? PM_MAX : sum[PM_W-1:0];
      sum = agree + node_p1[p*PEN_W+:PEN_W];
      metric1[p] = sum > PM_MAX ? PM_MAX : sum[PM_W-1:0];

      // Order the two candidates, d = 0 first
      if (node_split) begin
        first_bit[p] = metric1[p] < metric0[p];
        first_pm[p]  = first_bit[p] ? metric1[p] : metric0[p];
        second_pm[p] = first_bit[p] ? metric0[p] : metric1[p];
        if (valid[p] && metric0[p] == metric1[p]) begin
          if (metric0[p] == PM_MAX) saturated = 1'b1;
          else tie = 1'b1;
        end
      end else begin
        sum = agree + magnitude;
        first_bit[p] = hd;
        first_pm[p] = agree;
        second_pm[p] = sum > PM_MAX ? PM_MAX : sum[PM_W-1:0];
      end

      // Metric of a frozen or parity-check leaf, or of a rate-0 node
      if (node_zero) begin
        fast_pm[p*PM_W+:PM_W] = metric0[p];
      end else if ((leaf_kind == `OGC_LEAF_PC && leaf_pcbit[p]) != hd) begin
        fast_pm[p*PM_W+:PM_W] = second_pm[p];
      end else begin
        fast_pm[p*PM_W+:PM_W] = agree;
      end
      if (!ref_live_reg[p]) fast_pm[p*PM_W+:PM_W] = {PM_W{1'b0}};
    end
  end

  // Keep the L smallest keys (metric, p, d)
  reg [KEY_W-1:0] key[0:2*MAX_L-1];
  reg [2*MAX_L-1:0] survive;
  always @* begin : keys
    integer c, other, smaller;
    for (c = 0; c < 2 * MAX_L; c = c + 1) begin
      key[c] = {(c % 2) ? second_pm[c/2] : first_pm[c/2], c[PATH_W:1], c[0]};
    end
    for (c = 0; c < 2 * MAX_L; c = c + 1) begin
      smaller = 0;
      for (other = 0; other < 2 * MAX_L; other = other + 1) begin
        if (valid[other/2] && key[other] < key[c]) smaller = smaller + 1;
      end
      survive[c] = valid[c/2] && smaller < (1 << log2l_reg);
    end
  end

  // Assign slots: a parent keeps its own slot, a second child takes the lowest free one
  reg [MAX_L-1:0] slot_live;
  reg [SLOT_W*MAX_L-1:0] slot_parent;
  reg [MAX_L-1:0] slot_d;
  reg [MAX_L-1:0] slot_bit;
  reg [PM_W*MAX_L-1:0] slot_pm;
  reg placed;

  always @* begin : slots
    integer p, s;
    slot_live   = {MAX_L{1'b0}};
    slot_parent = {(SLOT_W * MAX_L) {1'b0}};
    slot_d      = {MAX_L{1'b0}};
    for (p = 0; p < MAX_L; p = p + 1) begin
      if (survive[2*p] || survive[2*p+1]) begin
        slot_live[p] = 1'b1;
        slot_parent[p*SLOT_W+:SLOT_W] = p;
        slot_d[p] = !survive[2*p];
      end
    end
    for (p = 0; p < MAX_L; p = p + 1) begin
      if (survive[2*p] && survive[2*p+1]) begin
        placed = 1'b0;
        for (s = 0; s < MAX_L; s = s + 1) begin
          if (!placed && below_l[s] && !slot_live[s]) begin
            slot_live[s] = 1'b1;
            slot_parent[s*SLOT_W+:SLOT_W] = p;
            slot_d[s] = 1'b1;
            placed = 1'b1;
          end
        end
      end
    end
    for (s = 0; s < MAX_L; s = s + 1) begin
      p = slot_parent[s*SLOT_W+:SLOT_W];
      slot_bit[s] = first_bit[p] ^ slot_d[s];
      slot_pm[s*PM_W+:PM_W] = slot_live[s] ? (slot_d[s] ? second_pm[p] : first_pm[p]) : {PM_W{1'b0}};
    end
  end

  // Take the smallest live metric, less the pending normalization
  reg [PM_W-1:0] live_min;

  always @* begin : minimum
    integer p;
    live_min = PM_MAX;
    count_before = 0;
    for (p = 0; p < MAX_L; p = p + 1) begin
      if (ref_live_reg[p]) begin
        count_before = count_before + 1;
        if (ref_pm_reg[p*PM_W+:PM_W] < live_min) live_min = ref_pm_reg[p*PM_W+:PM_W];
      end
    end
    count_after = 2 * count_before < (1 << log2l_reg) ? 2 * count_before : (1 << log2l_reg);
  end

  // Step the reference
  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n) begin
      open_reg <= 1'b0;
      busy_reg <= 3'd0;
    end else if (init) begin
      open_reg     <= 1'b1;
      log2l_reg    <= log2l;
      ref_pm_reg   <= {(PM_W * MAX_L) {1'b0}};
      ref_live_reg <= {{(MAX_L - 1) {1'b0}}, 1'b1};
      ref_norm_reg <= {PM_W{1'b0}};
      busy_reg     <= 3'd0;
    end else begin
      busy_reg <= {busy_reg[1:0], decision};
      if (leaf_fast || node_zero) begin
        ref_pm_reg   <= fast_pm;
        ref_norm_reg <= live_min - ref_norm_reg;
      end
      if (decision) begin
        exp_pm_reg         <= slot_pm;
        exp_live_reg       <= slot_live;
        exp_parent_reg     <= slot_parent;
        exp_bit_reg        <= slot_bit;
        exp_norm_reg       <= live_min - ref_norm_reg;
        exp_count_reg      <= count_after;
        step_node_reg      <= node_split;
        step_tie_reg       <= tie;
        step_saturated_reg <= saturated;
      end
      if (busy_reg[2]) begin
        ref_pm_reg   <= exp_pm_reg;
        ref_live_reg <= exp_live_reg;
        ref_norm_reg <= exp_norm_reg;
      end
    end
  end

  // Compare the outputs with the reference
  always @* begin : compare
    integer s, lives;
    if (started_reg && open_reg) begin
      assert (pm == ref_pm_reg);
      assert (live == ref_live_reg);
      assert (info_done == busy_reg[2]);
      if (busy_reg[2]) begin
        assert (info_live == exp_live_reg);
        lives = 0;
        for (s = 0; s < MAX_L; s = s + 1) begin
          if (info_live[s]) begin
            lives = lives + 1;
            assert (info_parent[s*SLOT_W+:SLOT_W] == exp_parent_reg[s*SLOT_W+:SLOT_W]);
            assert (info_bit[s] == exp_bit_reg[s]);
          end
        end
        assert (lives == exp_count_reg);
      end
    end
  end

  // Hold the invariants that the induction step needs
  // The pending normalization and the run-time L are not visible at the ports, so they
  // are tied to the two registers of the pruner that hold them.
  always @* begin : invariants
    integer p;
    if (started_reg && open_reg) begin
      assert (ref_live_reg != {MAX_L{1'b0}});
      assert ((ref_live_reg & ~below_l) == {MAX_L{1'b0}});
      assert (log2l_reg <= $clog2(MAX_L));
      for (p = 0; p < MAX_L; p = p + 1) begin
        if (ref_live_reg[p]) assert (ref_norm_reg <= ref_pm_reg[p*PM_W+:PM_W]);
      end
      assert (u_dut.norm_reg == ref_norm_reg);
      assert (u_dut.below_l_reg == below_l);
    end
  end

  // Reach a tie and two saturated metrics of a repetition node
  always @* begin
    if (started_reg && open_reg && busy_reg[2] && step_node_reg) begin
      c_tie : cover (step_tie_reg);
      c_saturated : cover (step_saturated_reg);
    end
  end

endmodule
