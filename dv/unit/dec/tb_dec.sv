// Decoder core testbench

`timescale 1ns / 1ps
`include "ogc_defines.vh"

module tb_dec;

  parameter MAX_L = 8;
  parameter ENABLE_SRCH = 1;

  localparam POS_W = `OGC_POS_W;
  localparam PM_W = `OGC_PM_W;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam WATCHDOG = 40000;

  reg                         clk = 1'b0;
  reg                         rst_n = 1'b0;

  reg                         dec_start = 1'b0;
  reg  [    `OGC_LOG2N_W-1:0] dec_log2n = 4'd5;
  reg  [                 1:0] dec_log2l = 2'd0;
  reg  [        `OGC_K_W-1:0] dec_k = 11'd1;
  reg                         dec_crc11 = 1'b0;
  reg  [                 1:0] dec_npc = 2'd0;
  reg  [         3*POS_W-1:0] dec_pc_pos = {3{10'd1023}};
  reg                         dec_leaf = 1'b1;
  reg  [`OGC_MASK_FLAGS_W-1:0] mask_flags = {`OGC_MASK_FLAGS_W{1'b0}};
  reg                         dec_abort = 1'b0;
  reg                         dec_dl = 1'b0;
  reg                         dec_full = 1'b0;
  reg  [    `OGC_CRC24_W-1:0] dec_syn0 = {`OGC_CRC24_W{1'b0}};
  reg  [                63:0] dec_rnti = 64'd0;
  reg  [                 3:0] dec_rmask = 4'd0;
  wire [                 1:0] verdict_rnti;
  wire [           PM_W-1:0] verdict_metric;
  wire                        verdict_early;
  wire                        chan_rd_en;
  wire [`OGC_CHAN_ROW_AW-1:0] chan_rd_row;
  reg  [ `OGC_CHAN_ROW_W-1:0] chan_rd_data;
  wire                        mask_rd_en;
  wire [    `OGC_MASK_AW-1:0] mask_rd_addr;
  reg  [                31:0] mask_rd_data;
  wire                        dec_busy;
  wire                        verdict_valid;
  wire                        verdict_pass;
  wire                        tb_valid;
  wire [           POS_W-1:0] tb_index;
  wire                        tb_bit;
  wire                        tb_done;

  ogc_dec #(
      .MAX_L      (MAX_L),
      .ENABLE_SRCH(ENABLE_SRCH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_start    (dec_start),
      .dec_log2n    (dec_log2n),
      .dec_log2l    (dec_log2l),
      .dec_k        (dec_k),
      .dec_crc11    (dec_crc11),
      .dec_npc      (dec_npc),
      .dec_pc_pos   (dec_pc_pos),
      .dec_leaf     (dec_leaf),
      .mask_flags   (mask_flags),
      .dec_abort    (dec_abort),
      .dec_dl       (dec_dl),
      .dec_full     (dec_full),
      .dec_syn0     (dec_syn0),
      .dec_rnti     (dec_rnti),
      .dec_rmask    (dec_rmask),
      .verdict_rnti (verdict_rnti),
      .verdict_metric(verdict_metric),
      .verdict_early(verdict_early),
      .chan_rd_en   (chan_rd_en),
      .chan_rd_row  (chan_rd_row),
      .chan_rd_data (chan_rd_data),
      .mask_rd_en   (mask_rd_en),
      .mask_rd_addr (mask_rd_addr),
      .mask_rd_data (mask_rd_data),
      .dec_busy     (dec_busy),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .tb_valid     (tb_valid),
      .tb_index     (tb_index),
      .tb_bit       (tb_bit),
      .tb_done      (tb_done)
  );

  always #1.5625 clk = !clk;

  // Node kind and the rate-1 and SPC steps, as the decoder shows them
  localparam NODE_RATE0 = 0;
  localparam NODE_REP = 1;
  localparam NODE_RATE1 = 2;
  localparam NODE_SPC = 3;

`ifdef OGC_TB_SPLIT
  wire [           1:0] node_kind = dut.nd_kind;
  wire                  split_valid = dut.sp_valid;
  wire                  split_zero = dut.sp_zero;
  wire [PEN_W*MAX_L-1:0] split_keep = dut.sp_keep;
  wire [PEN_W*MAX_L-1:0] split_flip = dut.sp_flip;
  wire                  commit_valid = dut.nc_valid;
  wire [   16*MAX_L-1:0] commit_code = dut.nc_code;
  wire [    3*MAX_L-1:0] commit_entry = dut.nc_entry;
`else
  // A decoder without rate-1 and SPC nodes has only the repetition flag
  wire [           1:0] node_kind = {1'b0, dut.nd_rep};
  wire                  split_valid = 1'b0;
  wire                  split_zero = 1'b0;
  wire [PEN_W*MAX_L-1:0] split_keep = {PEN_W * MAX_L{1'b0}};
  wire [PEN_W*MAX_L-1:0] split_flip = {PEN_W * MAX_L{1'b0}};
  wire                  commit_valid = 1'b0;
  wire [   16*MAX_L-1:0] commit_code = {16 * MAX_L{1'b0}};
  wire [    3*MAX_L-1:0] commit_entry = {3 * MAX_L{1'b0}};
`endif

  // Channel buffer and mask RAM of the slot
  reg [`OGC_CHAN_ROW_W-1:0] chan_mem[0:31];
  reg [               31:0] mask_mem[0:31];

  always @(posedge clk) begin
    if (chan_rd_en) chan_rd_data <= chan_mem[chan_rd_row];
    if (mask_rd_en) mask_rd_data <= mask_mem[mask_rd_addr];
  end

  // Expected values of one case
  reg     [      31:0] cfg_mem             [  0:31];
  reg     [       0:0] bits_mem            [0:1023];
  reg     [8*PM_W-1:0] pm_mem              [0:1023];
  reg     [       7:0] live_mem            [0:1023];
  reg     [      31:0] count_mem           [   0:0];
  reg     [      16:0] step_mem            [0:1023];
  reg     [     255:0] pen_mem             [0:1023];
  reg     [     151:0] code_mem            [0:1023];
  reg     [       0:0] points_mem          [ 0:319];
  reg     [       9:0] order_mem           [0:1023];
  reg     [     223:0] syn_mem             [0:1023];
  reg     [      31:0] require_mem         [   0:0];

  string               dir;
  integer              errors = 0;
  integer              checks = 0;
  integer              case_errors;
  integer              leaf_no;
  integer              leaf_dump;
  reg                  leaf_pending = 1'b0;
  integer              k_value;
  integer              expect_index;
  integer              got_bits;
  integer              cycles;
  integer              verdict_seen;
  integer              idx;
  integer              slot;
  integer              max_cycles;
  integer              abort_at;
  integer              abort_after;
  integer              worst_cycles = 0;
  reg                  aborting = 1'b0;

  // Step kinds, as in the case files
  localparam STEP_FROZEN = 0;
  localparam STEP_INFO = 1;
  localparam STEP_PC = 2;
  localparam STEP_RATE0 = 3;
  localparam STEP_REP = 4;
  localparam STEP_RATE1 = 5;
  localparam STEP_SPC = 6;
  localparam STEP_COMMIT = 7;
  localparam STEP_KINDS = 8;

  integer     pending_kind;
  integer     decision_kind = STEP_INFO;
  integer     split_kind = STEP_RATE1;
  reg         commit_pending = 1'b0;
  reg [16*MAX_L-1:0] commit_code_seen;
  reg [ 3*MAX_L-1:0] commit_entry_seen;
  reg [        13:0] commit_step_seen;
  reg [        15:0] beta_mask;
  integer     kind_count        [0:STEP_KINDS-1];
  integer     kind_total        [0:STEP_KINDS-1];
  reg         point_seen        [0:319];
  integer     split_clones = 0;
  reg         split_moved;
  integer     expect_count;
  integer     node_first;
  integer     node_left;
  integer     node_point;
  integer     live_slots;
  reg         same_metrics;
  integer     rep_ties = 0;
  integer     rep_equal = 0;
  integer     big_penalty       [0:1];
  integer     rate0_saturated = 0;
  integer     kind;
  integer     leaf_run = 0;
  integer     node_run = 0;

  // Downlink cases: expected verdict, the step count of the model's trace, and a syndrome
  // check held back while a node's bits still drain in
  reg         dl_case = 1'b0;
  reg         dl_hit;
  reg [1:0]   dl_rnti;
  reg         dl_early;
  reg [PM_W-1:0] dl_metric;
  integer     step_total = 0;
  integer     syn_defer = -1;
  integer     dl_runs = 0;
  integer     dl_hits = 0;
  integer     dl_stops = 0;
  integer     syn_checks = 0;

  // Count downlink cycles in which a step waits for a node's drain, and for the walk
  integer drain_holds = 0;
  integer walk_holds = 0;

  always @(negedge clk) begin
    if (rst_n && !aborting && dut.dl_reg && dut.u_sched.row_hold) begin
      if (dut.rows_many) drain_holds = drain_holds + 1;
      if (dut.u_sched.walk_hold) walk_holds = walk_holds + 1;
    end
  end

  // Compare syndrome and RNTI mask of every live slot with the model's state after a step
  task automatic compare_syn(input integer step);
    integer s;
    begin
      for (s = 0; s < MAX_L; s = s + 1) begin
        if (live_mem[step][s] && dut.u_psum.crc_reg[s*28+:28] !== syn_mem[step][s*28+:28]) begin
          if (case_errors < 8) begin
            $display("ERROR: step %0d (leaf %0d) slot %0d: syndrome %h mask %h, expected syndrome %h mask %h", step,
                     step_mem[step][9:0], s, dut.u_psum.crc_reg[s*28+:24], dut.u_psum.crc_reg[s*28+24+:4],
                     syn_mem[step][s*28+:24], syn_mem[step][s*28+24+:4]);
          end
          case_errors = case_errors + 1;
        end
      end
      syn_checks = syn_checks + 1;
    end
  endtask

  // Check now, or once the drain of the last commit has ended
  task automatic check_syn(input integer step);
    begin
      if (dl_case && step < step_total) begin
        if (dut.u_psum.drain_valid) syn_defer = step;
        else compare_syn(step);
      end
    end
  endtask

  initial begin
    for (kind = 0; kind < STEP_KINDS; kind = kind + 1) kind_total[kind] = 0;
    for (kind = 0; kind < 320; kind = kind + 1) point_seen[kind] = 1'b0;
    big_penalty[0] = 0;
    big_penalty[1] = 0;
  end

  // Compare kind, metrics and live slots after every step
  always @(negedge clk) begin
    if (syn_defer >= 0 && !dut.u_psum.drain_valid) begin
      compare_syn(syn_defer);
      syn_defer = -1;
    end
    if (leaf_pending && leaf_dump != 0 && leaf_no < step_total) begin
      // The single step of a node without splits lands with its commit, which is checked next
      if (!commit_pending) check_syn(leaf_no);
      if (pending_kind != step_mem[leaf_no][16:14]) begin
        if (case_errors < 8) begin
          $display("ERROR: step %0d is of kind %0d, expected kind %0d at leaf %0d", leaf_no,
                   pending_kind, step_mem[leaf_no][16:14], step_mem[leaf_no][9:0]);
        end
        case_errors = case_errors + 1;
      end
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot] !== live_mem[leaf_no][slot] ||
            (live_mem[leaf_no][slot] && dut.pm[slot*PM_W+:PM_W] !== pm_mem[leaf_no][slot*PM_W+:PM_W])) begin
          if (case_errors < 8) begin
            $display("ERROR: step %0d (leaf %0d) slot %0d: live %b pm %0d, expected live %b pm %0d",
                     leaf_no, step_mem[leaf_no][9:0], slot, dut.live[slot],
                     dut.pm[slot*PM_W+:PM_W], live_mem[leaf_no][slot],
                     pm_mem[leaf_no][slot*PM_W+:PM_W]);
          end
          case_errors = case_errors + 1;
        end
      end
      if (pending_kind == STEP_RATE0) begin
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          if (dut.live[slot] && dut.pm[slot*PM_W+:PM_W] == `OGC_PM_MAX) begin
            rate0_saturated = rate0_saturated + 1;
          end
        end
      end
      checks = checks + 1;
    end
    if (leaf_pending && !aborting && leaf_no < step_total) kind_count[pending_kind] = kind_count[pending_kind] + 1;
    if (leaf_pending) leaf_no = leaf_no + 1;

    // Check a commit: codeword and entry slot of every live slot, metrics unchanged
    if (commit_pending && leaf_dump != 0 && leaf_no < step_total) begin
      check_syn(leaf_no);
      if (step_mem[leaf_no] !== {3'd7, commit_step_seen}) begin
        if (case_errors < 8) begin
          $display("ERROR: step %0d is a commit at level %0d leaf %0d, expected kind %0d level %0d leaf %0d",
                   leaf_no, commit_step_seen[13:10], commit_step_seen[9:0], step_mem[leaf_no][16:14],
                   step_mem[leaf_no][13:10], step_mem[leaf_no][9:0]);
        end
        case_errors = case_errors + 1;
      end

      // Lanes at and above 2^t are not part of a node at level t
      beta_mask = 16'hffff >> (16 - (1 << step_mem[leaf_no][13:10]));
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot] !== live_mem[leaf_no][slot] ||
            (live_mem[leaf_no][slot] &&
             (dut.pm[slot*PM_W+:PM_W] !== pm_mem[leaf_no][slot*PM_W+:PM_W] ||
              (commit_code_seen[16*slot+:16] & beta_mask) !== code_mem[leaf_no][16*slot+:16] ||
              commit_entry_seen[3*slot+:3] !== code_mem[leaf_no][128+3*slot+:3]))) begin
          if (case_errors < 8) begin
            $display("ERROR: commit step %0d (leaf %0d) slot %0d: live %b pm %0d beta %h entry %0d, expected live %b pm %0d beta %h entry %0d",
                     leaf_no, step_mem[leaf_no][9:0], slot, dut.live[slot], dut.pm[slot*PM_W+:PM_W],
                     commit_code_seen[16*slot+:16], commit_entry_seen[3*slot+:3], live_mem[leaf_no][slot],
                     pm_mem[leaf_no][slot*PM_W+:PM_W], code_mem[leaf_no][16*slot+:16],
                     code_mem[leaf_no][128+3*slot+:3]);
          end
          case_errors = case_errors + 1;
        end
      end
      checks = checks + 1;
    end
    if (commit_pending && !aborting && leaf_no < step_total) kind_count[STEP_COMMIT] = kind_count[STEP_COMMIT] + 1;
    if (commit_pending) leaf_no = leaf_no + 1;
    commit_pending = 1'b0;

    // Check a split or the single step of a node without splits, with its keep and flip penalties
    if ((split_valid || split_zero) && !aborting && leaf_dump != 0 && leaf_no < step_total) begin
      if (step_mem[leaf_no][16:14] != split_kind) begin
        if (case_errors < 8) begin
          $display("ERROR: step %0d is a split of kind %0d, expected kind %0d at leaf %0d", leaf_no, split_kind,
                   step_mem[leaf_no][16:14], step_mem[leaf_no][9:0]);
        end
        case_errors = case_errors + 1;
      end
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot] &&
            (split_keep[slot*PEN_W+:PEN_W] !== pen_mem[leaf_no][slot*PEN_W+:PEN_W] ||
             (split_valid && split_flip[slot*PEN_W+:PEN_W] !== pen_mem[leaf_no][128+slot*PEN_W+:PEN_W]))) begin
          if (case_errors < 8) begin
            $display("ERROR: step %0d slot %0d: keep %0d flip %0d, expected keep %0d flip %0d", leaf_no, slot,
                     split_keep[slot*PEN_W+:PEN_W], split_flip[slot*PEN_W+:PEN_W],
                     pen_mem[leaf_no][slot*PEN_W+:PEN_W], pen_mem[leaf_no][128+slot*PEN_W+:PEN_W]);
          end
          case_errors = case_errors + 1;
        end
      end
      checks = checks + 1;
    end

    // Check the node against the next expected step, with its penalties
    if (dut.nd_valid && !aborting) begin
      node_first = dut.nd_index - (1 << dut.nd_level) + 1;
      node_left  = ((node_first >> dut.nd_level) & 1) == 0;
      node_point = ((node_kind * 10 + dut.nd_level) * 4 + dut.log2l_reg) * 2 + node_left;
      if (node_point < 320) point_seen[node_point] = 1'b1;
      if (node_kind == NODE_RATE1) split_kind = STEP_RATE1;
      if (node_kind == NODE_SPC) split_kind = STEP_SPC;
      if (dut.leaf_valid) begin
        $display("ERROR: node and leaf in one cycle at leaf %0d", dut.nd_index);
        case_errors = case_errors + 1;
      end
      if (leaf_dump != 0 && leaf_no < step_total) begin
        if (step_mem[leaf_no] !== {3'd3 + {1'b0, node_kind}, dut.nd_level, dut.nd_index}) begin
          if (case_errors < 8) begin
            $display("ERROR: step %0d: node kind %0d level %0d last leaf %0d, expected kind %0d level %0d last leaf %0d",
                     leaf_no, node_kind + 3, dut.nd_level, dut.nd_index, step_mem[leaf_no][16:14],
                     step_mem[leaf_no][13:10], step_mem[leaf_no][9:0]);
          end
          case_errors = case_errors + 1;
        end

        // Rate-1 and SPC penalties are checked per split
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          if (dut.live[slot] && node_kind <= NODE_REP &&
              (dut.nd_p0[slot*PEN_W+:PEN_W] !== pen_mem[leaf_no][slot*PEN_W+:PEN_W] ||
               dut.nd_p1[slot*PEN_W+:PEN_W] !== pen_mem[leaf_no][128+slot*PEN_W+:PEN_W])) begin
            if (case_errors < 8) begin
              $display("ERROR: step %0d slot %0d: P0 %0d P1 %0d, expected P0 %0d P1 %0d", leaf_no, slot,
                       dut.nd_p0[slot*PEN_W+:PEN_W], dut.nd_p1[slot*PEN_W+:PEN_W],
                       pen_mem[leaf_no][slot*PEN_W+:PEN_W], pen_mem[leaf_no][128+slot*PEN_W+:PEN_W]);
            end
            case_errors = case_errors + 1;
          end
        end
        checks = checks + 1;
      end

      // Count the node corner cases that the RTL shows
      live_slots   = 0;
      same_metrics = 1'b1;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot]) begin
          live_slots = live_slots + 1;
          if (node_kind <= NODE_REP &&
              (dut.nd_p0[slot*PEN_W+:PEN_W] > `OGC_PM_MAX || dut.nd_p1[slot*PEN_W+:PEN_W] > `OGC_PM_MAX)) begin
            big_penalty[node_kind] = big_penalty[node_kind] + 1;
          end
          if (node_kind == NODE_REP && dut.nd_p0[slot*PEN_W+:PEN_W] == dut.nd_p1[slot*PEN_W+:PEN_W]) begin
            rep_ties = rep_ties + 1;
          end
          if (dut.pm[slot*PM_W+:PM_W] != dut.pm[0+:PM_W] ||
              dut.nd_p0[slot*PEN_W+:PEN_W] != dut.nd_p0[0+:PEN_W] ||
              dut.nd_p1[slot*PEN_W+:PEN_W] != dut.nd_p0[0+:PEN_W]) begin
            same_metrics = 1'b0;
          end
        end
      end
      if (node_kind == NODE_REP && same_metrics && live_slots == (1 << dut.log2l_reg) && live_slots > 1) begin
        rep_equal = rep_equal + 1;
      end
    end

    // Find the step that completes in this cycle
    leaf_pending = 1'b0;
    if (dut.leaf_valid && dut.ex_leaf_kind != `OGC_LEAF_INFO) begin
      leaf_pending = 1'b1;
      pending_kind = dut.ex_leaf_kind == `OGC_LEAF_PC ? STEP_PC : STEP_FROZEN;
    end
    if (dut.nd_valid && node_kind == NODE_RATE0) begin
      leaf_pending = 1'b1;
      pending_kind = STEP_RATE0;
    end
    if (split_zero) begin
      leaf_pending = 1'b1;
      pending_kind = split_kind;
    end
    if (dut.info_done) begin
      leaf_pending = 1'b1;
      pending_kind = decision_kind;

      // Count splits of a full list at the largest L whose survivors move into other slots
      if (decision_kind != STEP_INFO && decision_kind != STEP_REP && !aborting &&
          (1 << dut.log2l_reg) == MAX_L && $countones(dut.live) == MAX_L) begin
        split_moved = 1'b0;
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          if (dut.info_live[slot] && dut.info_parent[slot*3+:3] != slot) split_moved = 1'b1;
        end
        if (split_moved) split_clones = split_clones + 1;
      end
    end
    if (commit_valid) begin
      commit_pending    = 1'b1;
      commit_code_seen  = commit_code;
      commit_entry_seen = commit_entry;
      commit_step_seen  = {dut.nd_level, dut.nd_index};
    end

    // Name the decision step that the next info_done ends
    if (dut.nd_valid && node_kind == NODE_REP) decision_kind = STEP_REP;
    else if (split_valid) decision_kind = split_kind;
    else if (dut.leaf_valid && dut.ex_leaf_kind == `OGC_LEAF_INFO) decision_kind = STEP_INFO;
  end

  // Count reads through a pointer that names another slot, per level, and
  // information leaves at which every live path splits into a full list
  integer shared_llr[1:9];
  integer shared_psum[5:8];
  integer full_splits = 0;
  integer saturated_cycles = 0;
  integer equal_leaves = 0;
  integer live_count;
  reg     all_equal;
  integer read_level;
  integer level;
  integer parents;
  integer survivors;
  reg     [MAX_L-1:0] parent_seen;
  reg                 shared;

  initial begin
    for (level = 1; level <= 9; level = level + 1) shared_llr[level] = 0;
    for (level = 5; level <= 8; level = level + 1) shared_psum[level] = 0;
  end

  always @(negedge clk) begin
    if (rst_n && !aborting && dut.ex_valid) begin
      read_level = dut.ex_leaf ? 1 : dut.ex_level + 1;
      if (read_level < dut.log2n_reg) begin
        shared = 1'b0;
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          if (dut.live[slot] && dut.u_llr.ptr_reg[(slot*9+read_level-1)*3+:3] != slot) shared = 1'b1;
        end
        if (shared) shared_llr[read_level] = shared_llr[read_level] + 1;
      end
    end
    if (rst_n && !aborting && dut.u_psum.u_store.ex_valid_reg) begin
      for (level = 5; level <= 8; level = level + 1) begin
        shared = 1'b0;
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          if (dut.live[slot] && dut.u_psum.u_store.use_reg[level-5] &&
              dut.u_psum.u_store.q_reg[(slot*4+level-5)*3+:3] != slot) begin
            shared = 1'b1;
          end
        end
        if (shared) shared_psum[level] = shared_psum[level] + 1;
      end
    end
    if (rst_n && !aborting && dut.dec_busy) begin
      shared = 1'b0;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot] && dut.pm[slot*PM_W+:PM_W] == `OGC_PM_MAX) shared = 1'b1;
      end
      if (shared) saturated_cycles = saturated_cycles + 1;
    end
    if (rst_n && !aborting && dut.leaf_valid && dut.ex_leaf_kind == `OGC_LEAF_INFO) begin
      all_equal  = 1'b1;
      live_count = 0;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot]) begin
          live_count = live_count + 1;
          if (dut.leaf_llr[slot*`OGC_LLR_W+:`OGC_LLR_W] != 0 ||
              dut.pm[slot*PM_W+:PM_W] != dut.pm[0+:PM_W]) begin
            all_equal = 1'b0;
          end
        end
      end
      if (all_equal && live_count == (1 << dut.log2l_reg) && live_count > 1) begin
        equal_leaves = equal_leaves + 1;
      end
    end
    if (rst_n && !aborting && dut.info_done && dut.log2l_reg != 0) begin
      parent_seen = {MAX_L{1'b0}};
      survivors = 0;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.info_live[slot]) begin
          parent_seen[dut.info_parent[slot*3+:3]] = 1'b1;
          survivors = survivors + 1;
        end
      end
      parents = $countones(parent_seen);
      if (survivors == (1 << dut.log2l_reg) && dut.live == parent_seen &&
          2 * parents == survivors) begin
        full_splits = full_splits + 1;
      end
    end
  end

  // Check the decoded bits as they stream out
  always @(negedge clk) begin
    if (tb_valid && !aborting) begin
      if (expect_index < 0 || tb_index !== order_mem[expect_index]) begin
        $display("ERROR: traceback index %0d, expected %0d", tb_index,
                 expect_index < 0 ? -1 : order_mem[expect_index]);
        case_errors = case_errors + 1;
      end else if (tb_bit !== bits_mem[expect_index][0]) begin
        if (case_errors < 8)
          $display(
              "ERROR: bit %0d (row %0d) is %b, expected %b", tb_index, expect_index, tb_bit,
              bits_mem[expect_index][0]
          );
        case_errors = case_errors + 1;
      end
      expect_index = expect_index - 1;
      got_bits = got_bits + 1;
      checks = checks + 1;
    end
  end

  task automatic run_case(input integer number);
    string  name;
    integer wait_cycles;
    begin
      name = $sformatf("%s/case_%0d", dir, number);
      $readmemh({name, ".cfg"}, cfg_mem);
      $readmemh({name, ".chan"}, chan_mem);
      $readmemh({name, ".mask"}, mask_mem);
      $readmemh({name, ".bits"}, bits_mem);
      $readmemh({name, ".order"}, order_mem);
      leaf_dump = cfg_mem[9];
      dl_case   = cfg_mem[23][0];
      dl_hit    = cfg_mem[29][0];
      dl_rnti   = cfg_mem[29][2:1];
      dl_early  = cfg_mem[29][3];
      dl_metric = cfg_mem[29][4+:PM_W];
      step_total = cfg_mem[13];
      syn_defer = -1;
      if (dl_case && ENABLE_SRCH == 0) begin
        $display("ERROR: case %0d is a search entry, but the search is not built", number);
        errors = errors + 1;
      end
      if (dl_case) begin
        dl_runs = dl_runs + 1;
        if (dl_hit) dl_hits = dl_hits + 1;
        if (dl_early) dl_stops = dl_stops + 1;
        $readmemh({name, ".syn"}, syn_mem);
      end
      if (leaf_dump != 0) begin
        $readmemh({name, ".pm"}, pm_mem);
        $readmemh({name, ".live"}, live_mem);
        $readmemh({name, ".step"}, step_mem);
        $readmemh({name, ".pen"}, pen_mem);
        $readmemh({name, ".code"}, code_mem);
      end
      // Search entries are not part of the uplink suites' corner-case counts
      if (cfg_mem[23][0] == 1'b0) begin
        if (cfg_mem[12] != 0) leaf_run = leaf_run + 1;
        else node_run = node_run + 1;
      end
      k_value    = cfg_mem[2];
      max_cycles = cfg_mem[10];
      abort_at   = cfg_mem[11];
      abort_after = cfg_mem[19];

      // Abort a first run part way when asked, and expect silence after it
      if (abort_at != 0 || abort_after != 0) begin
        leaf_dump = 0;
        aborting  = 1'b1;
        start_decode();
        if (abort_after != 0) begin
          wait_cycles = 0;
          while (!verdict_valid && wait_cycles < WATCHDOG) begin
            @(posedge clk);
            #0.1;
            wait_cycles = wait_cycles + 1;
          end
          repeat (abort_after) @(posedge clk);
        end else begin
          repeat (abort_at) @(posedge clk);
        end
        if (dec_busy !== 1'b1) begin
          $display("ERROR: case %0d: the abort came while the decoder was idle", number);
          errors = errors + 1;
        end
        dec_abort <= 1'b1;
        @(posedge clk);
        dec_abort <= 1'b0;
        repeat (8) begin
          @(posedge clk);
          #0.1;
          if (dec_busy !== 1'b0 || tb_valid !== 1'b0 || verdict_valid !== 1'b0 || tb_done !== 1'b0) begin
            $display("ERROR: case %0d: output after abort", number);
            errors = errors + 1;
          end
        end
        aborting  = 1'b0;
        leaf_dump = cfg_mem[9];
      end

      case_errors  = 0;
      leaf_no      = 0;
      decision_kind = STEP_INFO;
      commit_pending = 1'b0;
      for (kind = 0; kind < STEP_KINDS; kind = kind + 1) kind_count[kind] = 0;
      expect_index = k_value - 1;
      got_bits     = 0;
      verdict_seen = 0;
      start_decode();
      cycles = 0;
      while (!verdict_valid && cycles < WATCHDOG) begin
        @(posedge clk);
        #0.1;
        cycles = cycles + 1;
      end
      if (!verdict_valid) begin
        $display("ERROR: case %0d: no verdict within %0d cycles", number, WATCHDOG);
        case_errors = case_errors + 1;
      end else begin
        if (verdict_pass !== cfg_mem[8][0]) begin
          $display("ERROR: case %0d: verdict %b, expected %b", number, verdict_pass, cfg_mem[8][0]);
          case_errors = case_errors + 1;
        end
        if (dl_case && (verdict_early !== dl_early || (dl_hit && (verdict_rnti !== dl_rnti ||
                                                                 verdict_metric !== dl_metric)))) begin
          $display("ERROR: case %0d: early %b RNTI %0d metric %0d, expected early %b RNTI %0d metric %0d", number,
                   verdict_early, verdict_rnti, verdict_metric, dl_early, dl_rnti, dl_metric);
          case_errors = case_errors + 1;
        end
        if (!dl_case && (verdict_early !== 1'b0 || verdict_rnti !== 2'd0 || verdict_metric !== {PM_W{1'b0}})) begin
          $display("ERROR: case %0d: downlink outputs set on an uplink verdict", number);
          case_errors = case_errors + 1;
        end
        checks = checks + 1;
      end
      if (max_cycles != 0 && cycles > max_cycles) begin
        $display("ERROR: case %0d: %0d cycles to the verdict, limit %0d", number, cycles,
                 max_cycles);
        case_errors = case_errors + 1;
      end
      if (cycles > worst_cycles) worst_cycles = cycles;
      wait_cycles = 0;
      if (dl_case && !dl_hit) begin
        // A downlink miss has no traceback, and the decoder is idle the cycle after
        @(posedge clk);
        #0.1;
        if (dec_busy !== 1'b0) begin
          $display("ERROR: case %0d: busy the cycle after a downlink miss", number);
          case_errors = case_errors + 1;
        end
        repeat (40) begin
          @(posedge clk);
          #0.1;
          if (tb_valid !== 1'b0 || tb_done !== 1'b0 || verdict_valid !== 1'b0) begin
            $display("ERROR: case %0d: output after a downlink miss", number);
            case_errors = case_errors + 1;
          end
        end
      end else begin
        while (!tb_done && wait_cycles < 2000) begin
          @(posedge clk);
          #0.1;
          wait_cycles = wait_cycles + 1;
        end
        if (!tb_done) begin
          $display("ERROR: case %0d: traceback did not finish", number);
          case_errors = case_errors + 1;
        end
        @(posedge clk);
        #0.1;
      end
      if (syn_defer >= 0) begin
        $display("ERROR: case %0d: a syndrome check was never made", number);
        case_errors = case_errors + 1;
      end
      if (dec_busy !== 1'b0 || got_bits != ((dl_case && !dl_hit) ? 0 : k_value) ||
          (dl_case && dl_early ? leaf_no < cfg_mem[13] : leaf_no != cfg_mem[13])) begin
        $display("ERROR: case %0d: busy %b, %0d bits, %0d steps, expected %0d", number, dec_busy,
                 got_bits, leaf_no, cfg_mem[13]);
        case_errors = case_errors + 1;
      end

      // Require every step kind of the model, and name a node kind that never came
      for (kind = 0; kind < STEP_KINDS; kind = kind + 1) begin
        expect_count = kind < STEP_RATE1 ? cfg_mem[14+kind] : cfg_mem[20+kind-STEP_RATE1];
        if (kind_count[kind] != expect_count) begin
          $display("ERROR: case %0d: %0d steps of kind %0d, expected %0d%s", number, kind_count[kind],
                   kind, expect_count,
                   kind >= STEP_RATE0 && kind_count[kind] == 0 ? " (node kind not seen)" : "");
          case_errors = case_errors + 1;
        end
        kind_total[kind] = kind_total[kind] + kind_count[kind];
      end
      $display("case %0d: N %0d L %0d K %0d %s%s pass %b: %0d cycles to verdict, steps %0d frozen %0d info %0d pc %0d rate-0 %0d rep %0d rate-1 %0d SPC %0d commits, %0d errors",
               number, 1 << cfg_mem[0], 1 << cfg_mem[1], k_value, cfg_mem[12] != 0 ? "leaf" : "nodes",
               dl_case ? (cfg_mem[24][0] ? " search full" : (verdict_early ? " search early" : " search")) : "",
               cfg_mem[8][0], cycles, kind_count[STEP_FROZEN], kind_count[STEP_INFO], kind_count[STEP_PC],
               kind_count[STEP_RATE0], kind_count[STEP_REP], kind_count[STEP_RATE1], kind_count[STEP_SPC],
               kind_count[STEP_COMMIT], case_errors);
      errors = errors + case_errors;
      repeat (3) @(posedge clk);
    end
  endtask

  // Flag every mask word below N / 32 that is all frozen or has only leaf 31 information
  function automatic [`OGC_MASK_FLAGS_W-1:0] flags_of_mask(input integer log2n);
    integer word;
    begin
      flags_of_mask = {`OGC_MASK_FLAGS_W{1'b0}};
      for (word = 0; word < 32; word = word + 1) begin
        if (word == 0 || word < (1 << log2n) / 32) begin
          flags_of_mask[2*word+`OGC_MASK_FLAG_ZERO] = mask_mem[word] == 32'd0;
          flags_of_mask[2*word+`OGC_MASK_FLAG_LAST] = mask_mem[word] == 32'h8000_0000;
        end
      end
    end
  endfunction

  task automatic start_decode;
    begin
      @(posedge clk);
      dec_start  <= 1'b1;
      dec_log2n  <= cfg_mem[0][3:0];
      dec_log2l  <= cfg_mem[1][1:0];
      dec_k      <= cfg_mem[2][10:0];
      dec_crc11  <= cfg_mem[3][0];
      dec_npc    <= cfg_mem[4][1:0];
      dec_pc_pos <= {cfg_mem[7][9:0], cfg_mem[6][9:0], cfg_mem[5][9:0]};
      dec_leaf   <= cfg_mem[12][0];
      mask_flags <= flags_of_mask(cfg_mem[0]);
      dec_dl     <= cfg_mem[23][0];
      dec_full   <= cfg_mem[24][0];
      dec_syn0   <= cfg_mem[25][`OGC_CRC24_W-1:0];
      dec_rnti   <= {cfg_mem[27], cfg_mem[26]};
      dec_rmask  <= cfg_mem[28][3:0];
      @(posedge clk);
      dec_start <= 1'b0;
    end
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) begin
      $display("FAIL: no +dir= given");
      $finish;
    end
    $readmemh({dir, "/count.hex"}, count_mem);
    $readmemh({dir, "/points.hex"}, points_mem);
    $readmemh({dir, "/require.hex"}, require_mem);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    $display("decoder with MAX_L = %0d, search %0s", MAX_L, ENABLE_SRCH != 0 ? "built" : "not built");
    for (idx = 0; idx < count_mem[0]; idx = idx + 1) begin
      run_case(idx);
    end
    $display("%0d cases, %0d checks, %0d errors, longest verdict %0d cycles", count_mem[0], checks,
             errors, worst_cycles);
    if (dl_runs != 0) begin
      $display("search entries: %0d, %0d hits, %0d early stops, %0d syndrome checks, %0d cycles held for a drain, %0d for the walk",
               dl_runs, dl_hits, dl_stops, syn_checks, drain_holds, walk_holds);
      if (syn_checks == 0 || drain_holds == 0) begin
        $display("ERROR: no syndrome was checked, or no step waited for a drain");
        errors = errors + 1;
      end
    end

    $display("steps: %0d frozen, %0d information, %0d parity-check, %0d rate-0, %0d repetition, %0d rate-1, %0d SPC, %0d commits",
             kind_total[STEP_FROZEN], kind_total[STEP_INFO], kind_total[STEP_PC], kind_total[STEP_RATE0],
             kind_total[STEP_REP], kind_total[STEP_RATE1], kind_total[STEP_SPC], kind_total[STEP_COMMIT]);

    // Require every node cover point that the model's cases hold
    for (idx = 0; idx < 320; idx = idx + 1) begin
      if (points_mem[idx][0] && !point_seen[idx]) begin
        $display("ERROR: no %s node at level %0d, L %0d, as a %s child",
                 idx / 80 == 0 ? "rate-0" : idx / 80 == 1 ? "repetition" : idx / 80 == 2 ? "rate-1" : "SPC",
                 (idx / 8) % 10, 1 << ((idx / 2) % 4), idx % 2 ? "left" : "right");
        errors = errors + 1;
      end
    end

    // Require the corner cases that the model's cases hold, as the RTL shows them
    if (node_run != 0) begin
      $display("%0d repetition slots with P0 = P1, %0d rate-0 and %0d repetition slots with a penalty above 4095",
               rep_ties, big_penalty[0], big_penalty[1]);
      $display("%0d repetition nodes with all 2L candidates equal, %0d slots saturated by a rate-0 node",
               rep_equal, rate0_saturated);
      $display("%0d splits of a full list at L = %0d with survivors in other slots", split_clones, MAX_L);
      if ((require_mem[0][0] && rep_ties == 0) || (require_mem[0][1] && big_penalty[0] == 0) ||
          (require_mem[0][2] && big_penalty[1] == 0) || (require_mem[0][3] && rep_equal == 0) ||
          (require_mem[0][4] && rate0_saturated == 0) || (require_mem[0][5] && split_clones == 0)) begin
        $display("ERROR: a node corner case of the suite never came (required %h)", require_mem[0]);
        errors = errors + 1;
      end
    end
    if (leaf_run == 0) begin
      $display("no LEAF case: clone, saturation and split counts are not required");
    end

    // Require every clone pattern of the suite to have happened
    for (level = 1; level <= 9 && leaf_run != 0; level = level + 1) begin
      $display("LLR level %0d: %0d reads through a shared pointer", level, shared_llr[level]);
      if (shared_llr[level] == 0) begin
        $display("ERROR: no shared read of LLR level %0d", level);
        errors = errors + 1;
      end
    end
    for (level = 5; level <= 8 && leaf_run != 0; level = level + 1) begin
      $display("partial-sum level %0d: %0d reads through a shared pointer", level,
               shared_psum[level]);
      if (shared_psum[level] == 0) begin
        $display("ERROR: no shared read of partial-sum level %0d", level);
        errors = errors + 1;
      end
    end
    $display("%0d cycles with a live metric at 4095, %0d information leaves with all 2L candidates equal",
             saturated_cycles, equal_leaves);
    if (leaf_run != 0 && (saturated_cycles == 0 || equal_leaves == 0)) begin
      $display("ERROR: no saturated metric or no information leaf with equal candidates");
      errors = errors + 1;
    end
    $display("%0d information leaves at which every live path splits into a full list", full_splits);
    if (leaf_run != 0 && full_splits == 0) begin
      $display("ERROR: no information leaf at which every live path splits into a full list");
      errors = errors + 1;
    end
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
