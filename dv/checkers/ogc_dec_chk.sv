// Decoder core checker

`include "ogc_defines.vh"

module ogc_dec_chk #(
    parameter MAX_L       = 8,
    parameter SLOT_W      = 3,
    parameter ENABLE_SRCH = 1
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             dec_start,
    input wire                             dec_abort,
    input wire                             dec_busy,
    input wire                             go_reg,
    input wire [                      1:0] log2l_reg,
    input wire [         `OGC_LOG2N_W-1:0] log2n_reg,
    input wire                             leaf_mode_reg,
    input wire [                      1:0] npc_reg,
    input wire [         3*`OGC_POS_W-1:0] pc_pos_reg,
    input wire                             leaf_valid,
    input wire                             ex_node,
    input wire [         `OGC_LOG2N_W-1:0] ex_level,
    input wire                             nd_valid,
    input wire                             nd_rep,
    input wire                             nd_short,
    input wire [                      1:0] nd_kind,
    input wire                             node_busy,
    input wire                             node_active,
    input wire                             sp_valid,
    input wire                             sp_zero,
    input wire                             nc_valid,
    input wire                             nc_spc,
    input wire [             16*MAX_L-1:0] nc_code,
    input wire [         SLOT_W*MAX_L-1:0] nc_entry,
    input wire [         SLOT_W*MAX_L-1:0] info_parent,
    input wire [         `OGC_LOG2N_W-1:0] nd_level,
    input wire [           `OGC_POS_W-1:0] nd_index,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] nd_p0,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] nd_p1,
    input wire                             verdict_valid,
    input wire                             verdict_pass,
    input wire [                      1:0] verdict_rnti,
    input wire [            `OGC_PM_W-1:0] verdict_metric,
    input wire                             verdict_early,
    input wire                             dl_reg,
    input wire [             `OGC_K_W-1:0] k_reg,
    input wire                             tb_valid,
    input wire [           `OGC_POS_W-1:0] tb_index,
    input wire                             tb_done,
    input wire                             info_done,
    input wire [                MAX_L-1:0] info_live,
    input wire [                MAX_L-1:0] live
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Hold the disable one cycle past an abort, whose effect shows a cycle later
  reg abort_reg;

  always @(posedge clk) begin
    abort_reg <= rst_n && dec_abort;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen || dec_abort || abort_reg);

  localparam POS_W = `OGC_POS_W;
  localparam PEN_W = `OGC_NODE_PEN_W;

  // Live paths after each decision step, an information leaf or a repetition node
  integer info_count;
  integer live_expect;
  integer list_size;

  always @(posedge clk) begin
    if (!rst_n || go_reg) begin
      info_count  <= 0;
      live_expect <= 1;
    end else if (info_done) begin
      info_count  <= info_count + 1;
      live_expect <= (info_count + 1 >= log2l_reg) ? (1 << log2l_reg) : (1 << (info_count + 1));
    end
  end

  // A search entry that stops early restarts the metrics and the live mask at
  // the next edge, as an abort does, so a decision step in the cycle of the
  // early stop has no effect to check
  wire early_stop = verdict_valid && verdict_early;

  a_live_count :
  assert property (info_done && !early_stop |=> $countones(live) == live_expect);
  a_live_below_l :
  assert property (info_done |-> (info_live >> (1 << log2l_reg)) == 0);

  // Node steps: never with a leaf, nothing else while a repetition node decides
  a_node_alone :
  assert property (nd_valid |-> !leaf_valid);
  a_node_rep_gap :
  assert property (nd_valid && nd_rep |=> !(leaf_valid || nd_valid) [* 3]);
  a_node_leaf_mode :
  assert property (nd_valid || ex_node |-> !leaf_mode_reg);

  // A node lies inside the tree below the root, aligned to its size
  wire [POS_W-1:0] node_low = ~({POS_W{1'b1}} << nd_level);
  a_node_level :
  assert property (nd_valid |-> nd_level >= 1 && nd_level < log2n_reg);
  a_node_index :
  assert property (nd_valid |-> (nd_index & node_low) == node_low && nd_index < (1 << log2n_reg));

  // No parity-check position inside a node
  function automatic logic node_holds_pc(input logic [1:0] count, input logic [3*POS_W-1:0] pos,
                                         input logic [POS_W-1:0] last, input logic [POS_W-1:0] low);
    integer j;
    node_holds_pc = 1'b0;
    for (j = 0; j < 3; j = j + 1) begin
      if (j < count && (pos[j*POS_W+:POS_W] | low) == last) node_holds_pc = 1'b1;
    end
  endfunction

  a_node_pc :
  assert property (nd_valid |-> !node_holds_pc(npc_reg, pc_pos_reg, nd_index, node_low));

  // The penalty sums take three cycles for a chunk of up to eight LLRs and four for one
  // of 16, and no other node chunk enters execute meanwhile
  a_node_sum_gap :
  assert property (ex_node |=> !ex_node [* 2]);
  a_node_sum_gap_wide :
  assert property (ex_node && ex_level >= 4'd4 |=> !ex_node [* 3]);

  // Node penalties of a rate-0 or repetition node: P0 + P1 is the sum of 2^t magnitudes
  // of at most 127
  function automatic logic penalty_bound(input logic [PEN_W*MAX_L-1:0] p0,
                                         input logic [PEN_W*MAX_L-1:0] p1, input integer level);
    integer s;
    penalty_bound = 1'b1;
    for (s = 0; s < MAX_L; s = s + 1) begin
      if (int'(p0[s*PEN_W+:PEN_W]) + int'(p1[s*PEN_W+:PEN_W]) > (`OGC_LLR_MAX << level))
        penalty_bound = 1'b0;
    end
  endfunction

  a_node_penalty :
  assert property (nd_short |-> penalty_bound(nd_p0, nd_p1, int'(nd_level)));

  // Rate-1 and SPC nodes: splits alone, entry slot copied from the parent on every split
  wire wide_entry = nd_valid && nd_kind[1];
  integer split_count;
  integer split_expect;

  function automatic integer wide_splits(input logic spc, input integer level, input integer log2l);
    integer size, list;
    size = 1 << level;
    list = 1 << log2l;
    if (spc) wide_splits = ((list < size) ? list : size) - 1;
    else wide_splits = (list - 1 < size) ? list - 1 : size;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || go_reg) begin
      split_count <= 0;
    end else if (wide_entry) begin
      split_count  <= 0;
      split_expect <= wide_splits(nd_kind[0], int'(nd_level), int'(log2l_reg));
    end else if (sp_valid) begin
      split_count <= split_count + 1;
    end
  end

  a_wide_level :
  assert property (wide_entry |-> nd_level >= 1 && nd_level <= 4 && !(nd_kind[0] && nd_level < 2));
  a_wide_alone :
  assert property (node_busy |-> !leaf_valid && !nd_valid && !ex_node);
  a_wide_commit_alone :
  assert property (nc_valid |-> !info_done && !leaf_valid && !nd_valid && !sp_valid);
  a_wide_split_count :
  assert property (nc_valid |-> split_count == split_expect);
  a_wide_single :
  assert property (sp_zero |-> nc_valid && split_expect == 0);
  a_wide_gap :
  assert property (sp_valid |=> !(leaf_valid || nd_valid || sp_valid || nc_valid) [* 3]);

  function automatic logic entry_copied(
      input logic [SLOT_W*MAX_L-1:0] now, input logic [SLOT_W*MAX_L-1:0] previous,
      input logic [SLOT_W*MAX_L-1:0] parent, input logic [MAX_L-1:0] alive);
    integer s;
    entry_copied = 1'b1;
    for (s = 0; s < MAX_L; s = s + 1) begin
      if (alive[s] && now[s*SLOT_W+:SLOT_W] != previous[int'(parent[s*SLOT_W+:SLOT_W])*SLOT_W+:SLOT_W])
        entry_copied = 1'b0;
    end
  endfunction

  a_wide_entry_copy :
  assert property (info_done && node_active && !early_stop |=> entry_copied(
      nc_entry, $past(nc_entry), $past(info_parent), $past(info_live)
  ));

  // An SPC node commits codewords of even parity
  function automatic logic even_codes(input logic [16*MAX_L-1:0] code,
                                      input logic [MAX_L-1:0] alive, input integer level);
    integer s;
    even_codes = 1'b1;
    for (s = 0; s < MAX_L; s = s + 1) begin
      if (alive[s] && ^(code[s*16+:16] & ~(16'hffff << level))) even_codes = 1'b0;
    end
  endfunction

  a_spc_even :
  assert property (nc_valid && nc_spc |-> even_codes(nc_code, live, 1 << int'(nd_level)));

  // Start, verdict and traceback order
  a_start_idle :
  assert property (dec_start |-> !dec_busy);
  a_verdict_pulse :
  assert property (verdict_valid |=> !verdict_valid);
  a_verdict_busy :
  assert property (verdict_valid |-> dec_busy);
  a_tb_busy :
  assert property (tb_valid |-> dec_busy);
  // The traceback antecedents take the sampled reset, because disable iff
  // reads the reset after the edge where it ends
  a_tb_step :
  assert property (rst_n && !dl_reg && tb_valid && tb_index != 0 |=> tb_valid && tb_index == $past(tb_index) - 1);
  a_tb_last :
  assert property (rst_n && !dl_reg && tb_valid && tb_index == 0 |=> tb_done && !tb_valid);

  // A downlink hit gives K beats back to back, in pattern order, and a miss none
  integer beats;

  always @(posedge clk) begin
    if (!rst_n || verdict_valid) beats <= 0;
    else if (tb_valid) beats <= beats + 1;
  end

  a_dl_tb_count :
  assert property (dl_reg && tb_done |-> beats == k_reg);
  a_dl_tb_run :
  assert property (dl_reg && tb_valid && beats + 1 < k_reg |=> tb_valid);
  a_dl_miss_idle :
  assert property (dl_reg && verdict_valid && !verdict_pass |=> !dec_busy && !tb_valid);
  a_done_idle :
  assert property (tb_done |=> !dec_busy);
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dec_abort |=> !dec_busy);

  // Without the search the decoder stays uplink and its search outputs stay 0
  generate
    if (ENABLE_SRCH == 0) begin : g_no_search
      a_no_search_out :
      assert property (@(posedge clk) !dl_reg && verdict_rnti == 2'd0 && verdict_metric == {`OGC_PM_W{1'b0}} &&
                       !verdict_early);
    end
  endgenerate

endmodule
