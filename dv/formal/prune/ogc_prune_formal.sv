// Formal wrapper of the prune filter and slot assignment

`include "ogc_defines.vh"

module ogc_prune_formal #(
    parameter MAX_L = 4
) (
    input wire                         clk,
    input wire [2*MAX_L*`OGC_PM_W-1:0] cand_metric,
    input wire [            MAX_L-1:0] cand_live,
    input wire [                  1:0] log2l
);

  localparam PM_W = `OGC_PM_W;
  localparam SLOT_W = $clog2(MAX_L);
  localparam CANDS = 2 * MAX_L;
  localparam INDEX_W = $clog2(CANDS);
  localparam RANK_W = 1 + PM_W;
  localparam KEY_W = RANK_W + INDEX_W;

  // Constrain the inputs as the metric stage gives them
  integer p;
  always @* begin
    assume (log2l <= $clog2(MAX_L));
    for (p = 0; p < MAX_L; p = p + 1) begin
      assume (cand_metric[2*p*PM_W+:PM_W] <= cand_metric[(2*p+1)*PM_W+:PM_W]);
    end
  end

  // Form the candidate keys
  reg [CANDS*RANK_W-1:0] cand_rank;
  reg [CANDS*KEY_W-1:0] cand_key;
  integer c;
  always @* begin
    for (c = 0; c < CANDS; c = c + 1) begin
      cand_rank[c*RANK_W+:RANK_W] = {
        !(cand_live[c/2] && (c / 2) < (1 << log2l)), cand_metric[c*PM_W+:PM_W]
      };
      cand_key[c*KEY_W+:KEY_W] = {cand_rank[c*RANK_W+:RANK_W], c[INDEX_W-1:0]};
    end
  end

  // Delay the reference by the filter's two stages
  reg [CANDS*KEY_W-1:0] ref_key_a_reg;
  reg [CANDS*KEY_W-1:0] ref_key_b_reg;
  reg [            1:0] log2l_a_reg;
  reg [            1:0] log2l_b_reg;
  reg [            1:0] steps_reg = 2'd0;
  always @(posedge clk) begin
    ref_key_a_reg <= cand_key;
    ref_key_b_reg <= ref_key_a_reg;
    log2l_a_reg   <= log2l;
    log2l_b_reg   <= log2l_a_reg;
    if (steps_reg != 2'd3) steps_reg <= steps_reg + 2'd1;
  end
  wire checking = steps_reg >= 2'd2;

  wire [MAX_L*KEY_W-1:0] surv_key;
  wire [MAX_L-1:0] below_a = (1 << (1 << log2l_a_reg)) - 1;

  ogc_prune_filter #(
      .MAX_L  (MAX_L),
      .INDEX_W(INDEX_W),
      .RANK_W (RANK_W),
      .KEY_W  (KEY_W)
  ) u_filter (
      .clk      (clk),
      .cand_rank(cand_rank),
      .below_l  (below_a),
      .surv_key (surv_key)
  );

  // Sort the delayed keys by rank counting
  reg [KEY_W-1:0] sorted_key[0:CANDS-1];
  integer i, j, rank;
  always @* begin
    for (i = 0; i < CANDS; i = i + 1) sorted_key[i] = {KEY_W{1'b0}};
    for (j = 0; j < CANDS; j = j + 1) begin
      rank = 0;
      for (i = 0; i < CANDS; i = i + 1) begin
        if (ref_key_b_reg[i*KEY_W+:KEY_W] < ref_key_b_reg[j*KEY_W+:KEY_W]) rank = rank + 1;
      end
      sorted_key[rank] = sorted_key[rank] | ref_key_b_reg[j*KEY_W+:KEY_W];
    end
  end

  // Valid filter outputs below L are the valid keys among the L smallest
  integer o, r, other, valid_out, valid_ref;
  reg found;
  always @* begin
    if (checking) begin
      valid_out = 0;
      valid_ref = 0;
      for (o = 0; o < MAX_L; o = o + 1) begin
        if (o < (1 << log2l_b_reg) && !sorted_key[o][KEY_W-1]) valid_ref = valid_ref + 1;
        if (o >= (1 << log2l_b_reg)) assert (surv_key[o*KEY_W+KEY_W-1]);
        if (o < (1 << log2l_b_reg) && !surv_key[o*KEY_W+KEY_W-1]) begin
          valid_out = valid_out + 1;
          found = 1'b0;
          for (r = 0; r < MAX_L; r = r + 1) begin
            if (r < (1 << log2l_b_reg) && surv_key[o*KEY_W+:KEY_W] == sorted_key[r]) found = 1'b1;
          end
          assert (found);
          for (other = o + 1; other < MAX_L; other = other + 1) begin
            if (other < (1 << log2l_b_reg))
              assert (surv_key[o*KEY_W+:KEY_W] != surv_key[other*KEY_W+:KEY_W]);
          end
        end
      end
      assert (valid_out == valid_ref);
    end
  end

  // Slot assignment of the filter outputs
  reg [        MAX_L-1:0] surv_valid;
  reg [MAX_L*INDEX_W-1:0] surv_index;
  always @* begin
    for (o = 0; o < MAX_L; o = o + 1) begin
      surv_valid[o] = !surv_key[o*KEY_W+KEY_W-1];
      surv_index[o*INDEX_W+:INDEX_W] = surv_key[o*KEY_W+:INDEX_W];
    end
  end

  wire [MAX_L-1:0] below_b = (1 << (1 << log2l_b_reg)) - 1;
  wire [       MAX_L-1:0] slot_live;
  wire [MAX_L*SLOT_W-1:0] slot_parent;
  wire [       MAX_L-1:0] slot_split;
  wire [ MAX_L*MAX_L-1:0] slot_source;

  ogc_prune_assign #(
      .MAX_L  (MAX_L),
      .SLOT_W (SLOT_W),
      .INDEX_W(INDEX_W)
  ) u_assign (
      .below_l    (below_b),
      .surv_valid (surv_valid),
      .surv_index (surv_index),
      .slot_live  (slot_live),
      .slot_parent(slot_parent),
      .slot_split (slot_split),
      .slot_source(slot_source)
  );

  // Every survivor has one slot below L, a lone survivor its parent's
  integer s, holders, survivors, lives, q;
  reg [INDEX_W-1:0] index;
  reg keep_q, split_q;
  always @* begin
    if (checking) begin
      survivors = 0;
      for (o = 0; o < MAX_L; o = o + 1) begin
        if (o < (1 << log2l_b_reg) && surv_valid[o]) begin
          survivors = survivors + 1;
          index = surv_index[o*INDEX_W+:INDEX_W];
          holders = 0;
          for (s = 0; s < MAX_L; s = s + 1) begin
            if (slot_live[s] && slot_parent[s*SLOT_W+:SLOT_W] == index[INDEX_W-1:1] &&
                slot_split[s] == index[0])
              holders = holders + 1;
          end
          assert (holders == 1);
        end
      end

      lives = 0;
      for (s = 0; s < MAX_L; s = s + 1) begin
        if (slot_live[s]) lives = lives + 1;
        if (s >= (1 << log2l_b_reg)) assert (!slot_live[s]);
        if (slot_live[s]) assert (slot_source[s*MAX_L+slot_parent[s*SLOT_W+:SLOT_W]]);
      end
      assert (lives == survivors);

      for (q = 0; q < MAX_L; q = q + 1) begin
        keep_q  = 1'b0;
        split_q = 1'b0;
        for (o = 0; o < MAX_L; o = o + 1) begin
          if (o < (1 << log2l_b_reg) && surv_valid[o] && surv_index[o*INDEX_W+:INDEX_W] == 2 * q)
            keep_q = 1'b1;
          if (o < (1 << log2l_b_reg) && surv_valid[o] && surv_index[o*INDEX_W+:INDEX_W] == 2 * q + 1)
            split_q = 1'b1;
        end
        if (keep_q) assert (slot_live[q] && slot_parent[q*SLOT_W+:SLOT_W] == q && !slot_split[q]);
        if (split_q) assert (keep_q);
      end
    end
  end

endmodule
