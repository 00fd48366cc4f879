// Soft-combining store cover points

`include "ogc_defines.vh"

module ogc_cover_comb (
    input wire                      clk,
    input wire                      rst_n,
    input wire [              15:0] comb_timeout,
    input wire                      slot_tick,
    input wire                      comb_start_valid,
    input wire                      comb_start_ready,
    input wire [               4:0] comb_start_ctx,
    input wire [`OGC_LOG2N_W-1:0]   comb_start_log2n,
    input wire                      comb_start_seg,
    input wire [               2:0] comb_start_scale,
    input wire                      comb_done_valid,
    input wire                      comb_done_rd_err,
    input wire                      comb_done_wr_err,
    input wire                      comb_abort,
    input wire [               2:0] table_state,
    input wire [              31:0] table_valid,
    input wire [              31:0] table_busy,
    input wire [              15:0] table_tick,
    input wire                      table_mismatch,
    input wire                      table_port_free,
    input wire [               4:0] check_ctx,
    input wire [               1:0] check_op,
    input wire [`OGC_LOG2N_W-1:0]   check_log2n,
    input wire [  `OGC_E_W-1:0]     check_e,
    input wire                      check_seg,
    input wire [               2:0] check_scale,
    input wire [`OGC_LOG2N_W-1:0]   held_log2n,
    input wire [  `OGC_E_W-1:0]     held_e,
    input wire                      held_seg,
    input wire [               2:0] held_scale,
    input wire [               3:0] old_count,
    input wire                      end_pop,
    input wire [               1:0] end_code,
    input wire                      sweep_eval,
    input wire [               3:0] sweep_word,
    input wire                      expired_even,
    input wire                      expired_odd,
    input wire [               2:0] engine_state,
    input wire                      engine_acc,
    input wire                      engine_fetch_settled
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam [2:0] T_CHECK_CAP = 3'd2;
  localparam [2:0] T_CHECK_WR = 3'd3;
  localparam [2:0] EN_RUN = 3'd2;
  localparam [2:0] EN_SPILL_CMD = 3'd3;
  localparam [2:0] EN_SPILL_WAIT = 3'd5;

  // Code length, scale and the last two contexts of combining jobs
  wire start_fire = comb_start_valid && comb_start_ready;

  covergroup cg_comb_start @(posedge clk iff (rst_n && start_fire));
    cp_comb_length: coverpoint comb_start_log2n {bins n128 = {7}; bins n256 = {8}; bins n512 = {9}; bins n1024 = {10};}
    cp_comb_scale: coverpoint comb_start_scale {bins s0 = {0}; bins s1 = {1}; bins s2 = {2};}
  endgroup

  covergroup cg_comb_seg_context @(posedge clk iff (rst_n && start_fire && comb_start_seg));
    cp_comb_seg_last_contexts: coverpoint comb_start_ctx {bins ctx30 = {30}; bins ctx31 = {31};}
  endgroup

  cg_comb_start cg_comb_start_inst = new;
  cg_comb_seg_context cg_comb_seg_context_inst = new;

  // Context rules at the check
  wire capture = table_state == T_CHECK_CAP;
  wire acc = check_op == `OGC_COMB_ACC;
  wire ctx_valid = table_valid[check_ctx];
  cp_comb_first_overwrite: cover property (capture && check_op == `OGC_COMB_FIRST && ctx_valid);
  cp_comb_acc_combine: cover property (capture && acc && !table_mismatch);
  cp_comb_acc_invalid: cover property (capture && acc && !ctx_valid);
  cp_comb_acc_mismatch_n: cover property (capture && acc && ctx_valid && held_log2n != check_log2n);
  cp_comb_acc_mismatch_e: cover property (capture && acc && ctx_valid && held_e != check_e);
  cp_comb_acc_mismatch_seg: cover property (capture && acc && ctx_valid && held_seg != check_seg);
  cp_comb_acc_mismatch_scale: cover property (capture && acc && ctx_valid && held_scale != check_scale);
  cp_comb_count_saturate: cover property (table_state == T_CHECK_WR && table_port_free && acc &&
                                          old_count == 4'hF);

  // Ends of jobs, expiry and the slot tick
  cp_comb_end_free: cover property (end_pop && end_code == `OGC_COMB_END_FREE);
  cp_comb_end_keep: cover property (end_pop && end_code == `OGC_COMB_END_KEEP);
  wire [4:0] even_ctx = {sweep_word, 1'b0};
  wire [4:0] odd_ctx = {sweep_word, 1'b1};
  cp_comb_timeout_free: cover property (
      (expired_even && table_valid[even_ctx] && !table_busy[even_ctx]) ||
      (expired_odd && table_valid[odd_ctx] && !table_busy[odd_ctx]));
  cp_comb_timeout_busy: cover property (
      (expired_even && table_valid[even_ctx] && table_busy[even_ctx]) ||
      (expired_odd && table_valid[odd_ctx] && table_busy[odd_ctx]));
  cp_comb_timeout_zero: cover property (slot_tick && comb_timeout == 16'd0 && |table_valid);
  cp_comb_tick_wrap: cover property (slot_tick && table_tick == 16'hFFFF);

  // Faults on the stored sums
  cp_comb_fault_read_err: cover property (comb_done_valid && comb_done_rd_err);
  cp_comb_fault_write_err: cover property (comb_done_valid && comb_done_wr_err);
  cp_comb_fault_abort_prefetch: cover property (comb_abort && engine_state == EN_RUN && engine_acc &&
                                                !engine_fetch_settled);
  cp_comb_fault_abort_spill: cover property (comb_abort && engine_state >= EN_SPILL_CMD &&
                                             engine_state <= EN_SPILL_WAIT);

endmodule

bind ogc_comb ogc_cover_comb u_cover_comb (
    .table_state         (u_table.state_reg),
    .table_valid         (u_table.valid_reg),
    .table_busy          (u_table.busy_reg),
    .table_tick          (u_table.tick_reg),
    .table_mismatch      (u_table.mismatch),
    .table_port_free     (u_table.port_free),
    .check_ctx           (u_table.check_ctx),
    .check_op            (u_table.check_op),
    .check_log2n         (u_table.check_log2n),
    .check_e             (u_table.check_e),
    .check_seg           (u_table.check_seg),
    .check_scale         (u_table.check_scale),
    .held_log2n          (u_table.read_half[0+:`OGC_LOG2N_W]),
    .held_e              (u_table.read_half[`OGC_LOG2N_W+:`OGC_E_W]),
    .held_seg            (u_table.read_half[`OGC_LOG2N_W+`OGC_E_W]),
    .held_scale          (u_table.read_half[`OGC_LOG2N_W+`OGC_E_W+1+:3]),
    .old_count           (u_table.old_count),
    .end_pop             (u_table.end_pop),
    .end_code            (u_table.head_code),
    .sweep_eval          (u_table.sweep_eval_reg),
    .sweep_word          (u_table.sweep_eval_word_reg),
    .expired_even        (u_table.old0),
    .expired_odd         (u_table.old1),
    .engine_state        (u_engine.state_reg),
    .engine_acc          (u_engine.acc_reg),
    .engine_fetch_settled(u_engine.fetch_settled),
    .*
);
