// Simplified-node cover points

`include "ogc_defines.vh"

module ogc_cover_node #(
    parameter MAX_L       = 8,
    parameter SLOT_W      = 3,
    parameter ENABLE_SRCH = 1
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             dec_start,
    input wire                             dec_leaf,
    input wire                             dec_abort,
    input wire                             verdict_valid,
    input wire                             verdict_early,
    input wire [                      1:0] log2l_reg,
    input wire [                MAX_L-1:0] live,
    input wire [         `OGC_PM_W*MAX_L-1:0] pm,
    input wire                             leaf_valid,
    input wire                             nd_valid,
    input wire [                      1:0] nd_kind,
    input wire [                      3:0] nd_level,
    input wire [                      9:0] nd_index,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] nd_p0,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] nd_p1,
    input wire                             sp_valid,
    input wire                             sp_zero,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] sp_keep,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] sp_flip,
    input wire                             nc_valid,
    input wire                             nc_spc,
    input wire [         SLOT_W*MAX_L-1:0] nc_entry,
    input wire                             info_done,
    input wire [         SLOT_W*MAX_L-1:0] info_parent,
    input wire [                MAX_L-1:0] info_live,
    input wire                             rows_pending,
    input wire                             rows_many,
    input wire                             dl_reg,
    input wire                             walk_check,
    input wire                             row_hold,
    input wire                             walk_hold
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // A decode ends at an abort, or at the early stop of a search entry (a verdict
  // with verdict_early). Either restarts the metrics and the live mask at the
  // next edge, so a metric step in the cycle of the end has no effect to check.
  wire early_stop = verdict_valid && verdict_early;
  wire dec_end = dec_abort || early_stop;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam PM_W = `OGC_PM_W;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam SUM_W = PEN_W + 2;
  localparam [SUM_W-1:0] PM_MAX = `OGC_PM_MAX;
  localparam [1:0] KIND_RATE0 = 2'd0;
  localparam [1:0] KIND_REP = 2'd1;
  localparam [1:0] KIND_RATE1 = 2'd2;
  localparam [1:0] KIND_SPC = 2'd3;

  // Metric steps: leaves, rate-0 and repetition nodes, splits and single steps
  wire rate0_step = nd_valid && nd_kind == KIND_RATE0;
  wire rep_step = nd_valid && nd_kind == KIND_REP;
  wire rate1_entry = nd_valid && nd_kind == KIND_RATE1;
  wire spc_entry = nd_valid && nd_kind == KIND_SPC;
  wire metric_step = leaf_valid || rate0_step || rep_step || sp_valid || sp_zero;

  // Shadow the pending normalization M of the decoder specification
  reg [PM_W-1:0] norm_reg;
  reg [PM_W-1:0] live_min;
  integer min_slot;

  always @(*) begin
    live_min = {PM_W{1'b1}};
    for (min_slot = 0; min_slot < MAX_L; min_slot = min_slot + 1)
      if (live[min_slot] && pm[min_slot*PM_W+:PM_W] < live_min) live_min = pm[min_slot*PM_W+:PM_W];
  end

  // It restarts at a start and at the end of a decode, where the decoder
  // restarts its own, so a step in the cycle of the end changes nothing.
  always @(posedge clk) begin
    if (!rst_n || dec_start || dec_end) norm_reg <= {PM_W{1'b0}};
    else if (metric_step) norm_reg <= live_min - norm_reg;
  end

  function automatic [PM_W-1:0] clamp(input [SUM_W-1:0] metric);
    clamp = metric >= PM_MAX ? PM_MAX[PM_W-1:0] : metric[PM_W-1:0];
  endfunction

  function automatic [PM_W*MAX_L-1:0] live_bits(input [MAX_L-1:0] mask);
    integer index;
    for (index = 0; index < MAX_L; index = index + 1) live_bits[index*PM_W+:PM_W] = {PM_W{mask[index]}};
  endfunction

  // Form both candidate metrics of every slot before the clamp, from the
  // node sums for a repetition node and from the split penalties for a split
  wire [PEN_W*MAX_L-1:0] pen0 = (sp_valid || sp_zero) ? sp_keep : nd_p0;
  wire [PEN_W*MAX_L-1:0] pen1 = sp_valid ? sp_flip : nd_p1;
  reg [SUM_W*MAX_L-1:0] metric0;
  reg [SUM_W*MAX_L-1:0] metric1;
  reg [SUM_W-1:0] base;
  reg tie_any;
  reg metric_tie_any;
  reg both_saturated_any;
  reg zero_saturates_any;
  reg clone_any;
  integer slot;

  always @(*) begin
    tie_any = 1'b0;
    metric_tie_any = 1'b0;
    both_saturated_any = 1'b0;
    zero_saturates_any = 1'b0;
    clone_any = 1'b0;
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      base = {{(SUM_W - PM_W) {1'b0}}, pm[slot*PM_W+:PM_W]} - {{(SUM_W - PM_W) {1'b0}}, norm_reg};
      metric0[slot*SUM_W+:SUM_W] = base + {2'b00, pen0[slot*PEN_W+:PEN_W]};
      metric1[slot*SUM_W+:SUM_W] = base + {2'b00, pen1[slot*PEN_W+:PEN_W]};
      if (live[slot] && slot < (1 << log2l_reg)) begin
        if (pen0[slot*PEN_W+:PEN_W] == pen1[slot*PEN_W+:PEN_W]) tie_any = 1'b1;
        if (clamp(metric0[slot*SUM_W+:SUM_W]) == clamp(metric1[slot*SUM_W+:SUM_W])) metric_tie_any = 1'b1;
        if (metric0[slot*SUM_W+:SUM_W] >= PM_MAX && metric1[slot*SUM_W+:SUM_W] >= PM_MAX)
          both_saturated_any = 1'b1;
        if (base < PM_MAX && metric0[slot*SUM_W+:SUM_W] >= PM_MAX && pen0[slot*PEN_W+:PEN_W] != 0)
          zero_saturates_any = 1'b1;
        if (nc_entry[slot*SLOT_W+:SLOT_W] != slot) clone_any = 1'b1;
      end
    end
  end

  // Check the shadow against the metrics of every step without candidates
  // (rate-0 node, single step of a node without splits), so that the
  // saturation and tie points below mean what they say
  reg [PM_W*MAX_L-1:0] plain_expect;
  reg [PM_W*MAX_L-1:0] plain_expect_reg;
  reg [MAX_L-1:0] plain_live_reg;
  reg plain_check_reg;
  integer plain_slot;

  always @(*) begin
    for (plain_slot = 0; plain_slot < MAX_L; plain_slot = plain_slot + 1)
      plain_expect[plain_slot*PM_W+:PM_W] = clamp(metric0[plain_slot*SUM_W+:SUM_W]);
  end

  always @(posedge clk) begin
    plain_check_reg  <= rst_n && !dec_end && (rate0_step || sp_zero);
    plain_expect_reg <= plain_expect;
    plain_live_reg   <= live;
  end

  // The end of a decode drops a step in flight: no check is armed in its cycle,
  // and the checks are off in the cycle of an end and of the next decode's start
  a_node_rate0_metric :
  assert property (disable iff (!rst_n || !reset_seen || dec_end || dec_start) plain_check_reg |-> (live == plain_live_reg) &&
                   ((pm ^ plain_expect_reg) & live_bits(live)) == 0);

  // Check every split: each survivor holds the keep or the flip metric of its parent
  reg [PM_W*MAX_L-1:0] keep_reg;
  reg [PM_W*MAX_L-1:0] flip_reg;
  reg split_wait_reg;
  reg split_check_reg;
  reg [SLOT_W*MAX_L-1:0] parent_reg;
  reg [MAX_L-1:0] survivor_reg;
  integer split_slot;

  always @(posedge clk) begin
    if (sp_valid) begin
      for (split_slot = 0; split_slot < MAX_L; split_slot = split_slot + 1) begin
        keep_reg[split_slot*PM_W+:PM_W] <= clamp(metric0[split_slot*SUM_W+:SUM_W]);
        flip_reg[split_slot*PM_W+:PM_W] <= clamp(metric1[split_slot*SUM_W+:SUM_W]);
      end
    end
    if (!rst_n || dec_start || dec_end) split_wait_reg <= 1'b0;
    else if (sp_valid) split_wait_reg <= 1'b1;
    else if (info_done) split_wait_reg <= 1'b0;
    split_check_reg <= rst_n && !dec_end && info_done && split_wait_reg;
    parent_reg <= info_parent;
    survivor_reg <= info_live;
  end

  function automatic logic split_metrics_ok(input [PM_W*MAX_L-1:0] metric, input [MAX_L-1:0] alive,
                                            input [SLOT_W*MAX_L-1:0] parent, input [PM_W*MAX_L-1:0] keep,
                                            input [PM_W*MAX_L-1:0] flip);
    integer s;
    integer p;
    split_metrics_ok = 1'b1;
    for (s = 0; s < MAX_L; s = s + 1) begin
      p = int'(parent[s*SLOT_W+:SLOT_W]);
      if (alive[s] && metric[s*PM_W+:PM_W] != keep[p*PM_W+:PM_W] && metric[s*PM_W+:PM_W] != flip[p*PM_W+:PM_W])
        split_metrics_ok = 1'b0;
    end
  endfunction

  a_node_split_metric :
  assert property (disable iff (!rst_n || !reset_seen || dec_end || dec_start) split_check_reg |-> live == survivor_reg &&
                   split_metrics_ok(pm, live, parent_reg, keep_reg, flip_reg));

  // Kind of the rate-1 or SPC node that has entered and not committed
  reg [1:0] wide_kind_reg;
  reg wide_open_reg;

  always @(posedge clk) begin
    if (!rst_n || dec_start) wide_open_reg <= 1'b0;
    else if (rate1_entry || spc_entry) wide_open_reg <= 1'b1;
    else if (nc_valid) wide_open_reg <= 1'b0;
    if (rate1_entry || spc_entry) wide_kind_reg <= nd_kind;
  end

  // Decision steps three cycles back, to meet rows still buffered at their info_done
  reg [2:0] rows_at_step_reg;

  always @(posedge clk) begin
    rows_at_step_reg <= {rows_at_step_reg[1:0], rst_n && rows_pending};
  end

  // Node kinds by level, list size and side
  wire left_step = nd_valid && !nd_index[nd_level];
  wire [5:0] level_list = {nd_level, log2l_reg};

  covergroup cg_node_rate0 @(posedge clk iff (rst_n && rate0_step));
    cp_node_rate0_level: coverpoint nd_level {
      bins t1 = {1}; bins t2 = {2}; bins t3 = {3}; bins t4 = {4}; bins t5 = {5};
      bins t6 = {6}; bins t7 = {7}; bins t8 = {8}; bins t9 = {9};
    }
    cp_node_rate0_list: coverpoint log2l_reg {bins l1 = {0}; bins l2 = {1}; bins l4 = {2}; bins l8 = {3};}
  endgroup

  covergroup cg_node_rep @(posedge clk iff (rst_n && rep_step));
    cp_node_rep_level: coverpoint nd_level {
      bins t1 = {1}; bins t2 = {2}; bins t3 = {3}; bins t4 = {4}; bins t5 = {5};
      bins t6 = {6}; bins t7 = {7}; bins t8 = {8}; bins t9 = {9};
    }
    cp_node_rep_list: coverpoint log2l_reg {bins l1 = {0}; bins l2 = {1}; bins l4 = {2}; bins l8 = {3};}
  endgroup

  covergroup cg_node_left @(posedge clk iff (rst_n && left_step));
    cp_node_left_level: coverpoint nd_level {bins t5 = {5}; bins t6 = {6}; bins t7 = {7}; bins t8 = {8}; bins t9 = {9};}
  endgroup

  // Level and run-time L of rate-1 and SPC nodes, as {level, log2 L}
  covergroup cg_node_rate1 @(posedge clk iff (rst_n && rate1_entry));
    cp_node_rate1_level_list: coverpoint level_list {
      bins t1_l1 = {6'h04}; bins t1_l2 = {6'h05}; bins t1_l4 = {6'h06}; bins t1_l8 = {6'h07};
      bins t2_l1 = {6'h08}; bins t2_l2 = {6'h09}; bins t2_l4 = {6'h0a}; bins t2_l8 = {6'h0b};
      bins t3_l1 = {6'h0c}; bins t3_l2 = {6'h0d}; bins t3_l4 = {6'h0e}; bins t3_l8 = {6'h0f};
      bins t4_l1 = {6'h10}; bins t4_l2 = {6'h11}; bins t4_l4 = {6'h12}; bins t4_l8 = {6'h13};
    }
  endgroup

  covergroup cg_node_spc @(posedge clk iff (rst_n && spc_entry));
    cp_node_spc_level_list: coverpoint level_list {
      bins t2_l1 = {6'h08}; bins t2_l2 = {6'h09}; bins t2_l4 = {6'h0a}; bins t2_l8 = {6'h0b};
      bins t3_l1 = {6'h0c}; bins t3_l2 = {6'h0d}; bins t3_l4 = {6'h0e}; bins t3_l8 = {6'h0f};
      bins t4_l1 = {6'h10}; bins t4_l2 = {6'h11}; bins t4_l4 = {6'h12}; bins t4_l8 = {6'h13};
    }
  endgroup

  cg_node_rate0 cg_node_rate0_inst = new;
  cg_node_rep cg_node_rep_inst = new;
  cg_node_left cg_node_left_inst = new;
  cg_node_rate1 cg_node_rate1_inst = new;
  cg_node_spc cg_node_spc_inst = new;

  // Penalties and metrics of a node step
  cp_node_rep_tie: cover property (rep_step && tie_any);
  cp_node_rep_both_saturate: cover property (rep_step && both_saturated_any);
  cp_node_rate0_saturate: cover property (rate0_step && zero_saturates_any);

  // Rate-1 and SPC nodes
  cp_node_rate1_one_path: cover property (rate1_entry && log2l_reg != 0 && $countones(live) == 1);
  cp_node_rate1_split_clone: cover property (sp_valid && wide_kind_reg == KIND_RATE1 && log2l_reg == 3 && clone_any);
  cp_node_spc_split_clone: cover property (sp_valid && wide_kind_reg == KIND_SPC && log2l_reg == 3 && clone_any);
  cp_node_split_tie: cover property (sp_valid && metric_tie_any);
  cp_node_rate1_single: cover property (sp_zero && !nc_spc);
  cp_node_spc_single: cover property (sp_zero && nc_spc);
  cp_node_rows_at_step: cover property (info_done && rows_at_step_reg[2]);

  // A decode with LEAF
  cp_node_leaf_job: cover property (dec_start && dec_leaf);

  // Downlink CRC bits decided inside a node, from its commit to the end of its drain
  reg rep_open_reg;
  reg wide_bits_reg;

  always @(posedge clk) begin
    if (!rst_n || dec_start) rep_open_reg <= 1'b0;
    else if (rep_step) rep_open_reg <= 1'b1;
    else if (info_done) rep_open_reg <= 1'b0;
    if (!rst_n || dec_start) wide_bits_reg <= 1'b0;
    else if (nc_valid) wide_bits_reg <= 1'b1;
    else if (!rows_pending) wide_bits_reg <= 1'b0;
  end

  wire wide_bits = nc_valid || (wide_bits_reg && rows_pending);

  // Rate-0 steps and single steps in the cycle of an early stop; the top-level
  // test that makes them meet reads the count
  wire step_at_stop = early_stop && (rate0_step || sp_zero);
  int stop_steps = 0;

  always @(posedge clk) if (rst_n && reset_seen && step_at_stop) stop_steps++;

  // Downlink CRC steps and holds, only where the search is built
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      cp_node_step_at_stop: cover property (step_at_stop);

      cp_dl_crc_rep: cover property (dl_reg && rep_open_reg && info_done && walk_check);
      cp_dl_crc_rate1: cover property (dl_reg && wide_bits && !nc_spc && walk_check);
      cp_dl_crc_spc: cover property (dl_reg && wide_bits && nc_spc && walk_check);

      // A downlink step held while a node's rows and syndrome bits drain, or while the walk fills
      cp_dl_drain_hold: cover property (dl_reg && row_hold && rows_many);
      cp_dl_walk_hold: cover property (dl_reg && row_hold && walk_hold);
    end
  endgenerate

endmodule

bind ogc_dec ogc_cover_node #(
    .MAX_L      (MAX_L),
    .SLOT_W     (SLOT_W),
    .ENABLE_SRCH(ENABLE_SRCH)
) u_cover_node (
    .walk_check(u_psum.walk_check),
    .row_hold  (u_sched.row_hold),
    .walk_hold (u_sched.walk_hold),
    .*
);
