// Decode sequencer cover points

`include "ogc_defines.vh"

module ogc_cover_seq #(
    parameter ENABLE_SRCH = 1
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    dec_job_valid,
    input wire                    dec_job_ready,
    input wire [ `OGC_JOB_W-1:0]  dec_job_id,
    input wire [  `OGC_A_W-1:0]   dec_job_a,
    input wire [  `OGC_E_W-1:0]   dec_job_e,
    input wire                    dec_job_seg,
    input wire                    dec_job_adapt,
    input wire [           1:0]   dec_job_comb_op,
    input wire [           4:0]   dec_job_comb_ctx,
    input wire                    dec_abort_valid,
    input wire [ `OGC_JOB_W-1:0]  dec_abort_id,
    input wire                    dec_done_valid,
    input wire                    dec_done_ready,
    input wire [           1:0]   dec_done_crc,
    input wire                    dec_done_seg,
    input wire [`OGC_STATUS_W-1:0] dec_done_status,
    input wire [ `OGC_JOB_W-1:0]  dec_done_id,
    input wire [           1:0]   dec_done_retry,
    input wire                    comb_end_valid,
    input wire [           4:0]   comb_end_ctx,
    input wire [           1:0]   comb_end_code,
    input wire                    cc_req_valid,
    input wire                    cc_req_ready,
    input wire [  `OGC_K_W-1:0]   cc_req_k,
    input wire [  `OGC_E_W-1:0]   cc_req_e,
    input wire                    cc_done_valid,
    input wire [`OGC_LOG2N_W-1:0] cc_done_log2n,
    input wire [           1:0]   cc_done_rm_mode,
    input wire                    dec_start,
    input wire [`OGC_LOG2N_W-1:0] dec_log2n,
    input wire [           1:0]   dec_log2l,
    input wire [  `OGC_K_W-1:0]   dec_k,
    input wire                    verdict_valid,
    input wire                    verdict_pass,
    input wire [           3:0]   fe_state,
    input wire [           2:0]   be_state,
    input wire [ `OGC_JOB_W-1:0]  be_job_id,
    input wire                    abort_fe,
    input wire                    abort_full,
    input wire                    abort_be,
    input wire                    claim,
    input wire                    restart,
    input wire                    be_slot,
    input wire                    be_seg,
    input wire                    be_cw,
    input wire                    retry_armed,
    input wire                    second_pass,
    input wire                    dec_job_search,
    input wire [           3:0]   dec_job_nent,
    input wire [           2:0]   dec_job_nrnti,
    input wire                    ent_load,
    input wire                    ent_last,
    input wire [`OGC_SENT_W-1:0]  srch_rd_data,
    input wire                    fe_search,
    input wire [           3:0]   fe_ent,
    input wire                    fe_end,
    input wire [`OGC_STATUS_W-1:0] fe_end_status,
    input wire                    be_search,
    input wire                    join_search,
    input wire [           3:0]   join_state,
    input wire                    join_drop,
    input wire [ `OGC_JOB_W-1:0]  record_id,
    input wire                    record_open,
    input wire                    wr_done_valid,
    input wire                    wr_done_err,
    input wire                    verdict_early,
    input wire                    abort_full_search
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam [3:0] FE_CC_REQ = 4'd1;
  localparam [3:0] FE_CC_WAIT = 4'd2;
  localparam [3:0] FE_CB_REQ = 4'd3;
  localparam [3:0] FE_CB_WAIT = 4'd4;
  localparam [3:0] FE_RR_REQ = 4'd5;
  localparam [3:0] FE_RR_WAIT = 4'd6;
  localparam [3:0] FE_CLAIM = 4'd7;
  localparam [2:0] BE_DEC = 3'd1;
  localparam [2:0] BE_TB = 3'd2;
  localparam [2:0] BE_STOP = 3'd4;

  // List size and code length of every decode, and its verdict
  covergroup cg_dec_start @(posedge clk iff (rst_n && dec_start));
    cp_dec_list: coverpoint dec_log2l {bins l1 = {0}; bins l2 = {1}; bins l4 = {2}; bins l8 = {3};}
    cp_dec_length: coverpoint dec_log2n {
      bins n32 = {5}; bins n64 = {6}; bins n128 = {7}; bins n256 = {8}; bins n512 = {9}; bins n1024 = {10};
    }
  endgroup

  covergroup cg_dec_verdict @(posedge clk iff (rst_n && verdict_valid));
    cp_dec_crc: coverpoint verdict_pass {bins pass = {1}; bins fail = {0};}
  endgroup

  cg_dec_start cg_dec_start_inst = new;
  cg_dec_verdict cg_dec_verdict_inst = new;

  cp_dec_latency_case: cover property (dec_start && dec_log2n == 4'd10 && dec_log2l == 2'd3 &&
                                       dec_k == 11'd512);

  // Rate matching of each code construction, from the request's K and E
  reg [`OGC_K_W-1:0] k_reg;
  reg [`OGC_E_W-1:0] e_reg;
  always @(posedge clk) begin
    if (cc_req_valid && cc_req_ready) begin
      k_reg <= cc_req_k;
      e_reg <= cc_req_e;
    end
  end

  wire built = cc_done_valid && fe_state == FE_CC_WAIT;
  wire [17:0] k16 = {3'd0, k_reg, 4'd0};
  wire [17:0] e7 = {4'd0, e_reg} * 18'd7;
  wire [24:0] n8 = 25'd8 << cc_done_log2n;
  cp_rm_repeat: cover property (built && cc_done_rm_mode == `OGC_RM_REPEAT);
  cp_rm_puncture: cover property (built && cc_done_rm_mode == `OGC_RM_PUNCTURE);
  cp_rm_shorten: cover property (built && cc_done_rm_mode == `OGC_RM_SHORTEN);
  cp_rm_switch_puncture: cover property (built && cc_done_rm_mode == `OGC_RM_PUNCTURE &&
                                         e7 - 18'd7 < k16);
  cp_rm_switch_shorten: cover property (built && cc_done_rm_mode == `OGC_RM_SHORTEN && e7 + 18'd7 >= k16);
  cp_rm_repeat_heavy: cover property (built && cc_done_rm_mode == `OGC_RM_REPEAT && {11'd0, e_reg} >= n8);
  cp_rm_e8192: cover property (built && cc_done_rm_mode == `OGC_RM_REPEAT && e_reg == `OGC_E_MAX);

  // Segmentation and combining at acceptance
  wire accept = dec_job_valid && dec_job_ready;
  cp_seg_job: cover property (accept && dec_job_seg);
  cp_seg_filler: cover property (accept && dec_job_seg && dec_job_a[0]);
  cp_seg_second: cover property (claim);
  cp_seg_edge_a1013: cover property (accept && dec_job_seg && dec_job_a == 11'd1013 && dec_job_e < 14'd1088);
  cp_seg_edge_a1012: cover property (accept && !dec_job_seg && dec_job_a == 11'd1012);
  cp_seg_edge_a360: cover property (accept && dec_job_seg && dec_job_a == 11'd360 && dec_job_e == 14'd1088);
  cp_seg_edge_a359: cover property (accept && !dec_job_seg && dec_job_a == 11'd359 && dec_job_e >= 14'd1088);
  cp_comb_first: cover property (accept && dec_job_comb_op == `OGC_COMB_FIRST);
  cp_comb_acc: cover property (accept && dec_job_comb_op == `OGC_COMB_ACC);

  covergroup cg_comb_crc @(posedge clk iff (rst_n && accept && dec_job_comb_op != `OGC_COMB_NONE));
    cp_comb_crc: coverpoint dec_job_a {bins crc6 = {[12 : 19]}; bins crc11 = {[20 : 1706]};}
  endgroup

  cg_comb_crc cg_comb_crc_inst = new;

  // CRC flags of segmented records
  wire seg_record = dec_done_valid && dec_done_ready && dec_done_seg &&
                    (dec_done_status == `OGC_ST_OK || dec_done_status == `OGC_ST_CRC_FAIL);

  covergroup cg_seg_crc @(posedge clk iff (rst_n && seg_record));
    cp_seg_crc: coverpoint dec_done_crc {bins both_pass = {3}; bins crc0_only = {1}; bins both_fail = {0};}
  endgroup

  cg_seg_crc cg_seg_crc_inst = new;

  // Abort of a decode in each sequencer state
  cp_seq_abort_construct: cover property (abort_fe && (fe_state == FE_CC_REQ || fe_state == FE_CC_WAIT));
  cp_seq_abort_check: cover property (abort_fe && (fe_state == FE_CB_REQ || fe_state == FE_CB_WAIT));
  cp_seq_abort_rr_start: cover property (abort_fe && fe_state == FE_RR_REQ);
  cp_seq_abort_fetch: cover property (abort_fe && fe_state == FE_RR_WAIT);
  cp_seq_abort_between: cover property (abort_fe && fe_state == FE_CLAIM);
  cp_seq_abort_full: cover property (abort_full);
  cp_seq_abort_decode: cover property (abort_be);
  cp_seq_abort_traceback: cover property (dec_abort_valid && be_state == BE_TB && be_job_id == dec_abort_id);

  // Second passes at MAX_L, by slot and codeword
  cp_seq_retry_slot0: cover property (restart && !be_slot);
  cp_seq_retry_slot1: cover property (restart && be_slot);
  cp_seq_retry_seg_first: cover property (restart && be_seg && !be_cw);
  cp_seq_retry_seg_second: cover property (restart && be_seg && be_cw);

  // Accumulates, their contexts and ADAPT by job entry
  localparam JOBS = 1 << `OGC_JOB_W;
  reg       acc_job_reg  [0:JOBS-1];
  reg       adapt_job_reg[0:JOBS-1];
  reg [4:0] job_ctx_reg  [0:JOBS-1];
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < JOBS; entry = entry + 1) begin
        acc_job_reg[entry]   <= 1'b0;
        adapt_job_reg[entry] <= 1'b0;
      end
    end else if (accept) begin
      acc_job_reg[dec_job_id]   <= dec_job_comb_op == `OGC_COMB_ACC;
      adapt_job_reg[dec_job_id] <= dec_job_adapt;
      job_ctx_reg[dec_job_id]   <= dec_job_comb_ctx;
    end
  end

  // End of a retried accumulate at its completion, which carries the end
  wire done_fire = dec_done_valid && dec_done_ready;
  wire retry_acc_end = done_fire && dec_done_retry != 2'b00 && acc_job_reg[dec_done_id] && comb_end_valid &&
                       comb_end_ctx == job_ctx_reg[dec_done_id];
  wire retry_acc_free = retry_acc_end && comb_end_code == `OGC_COMB_END_FREE && dec_done_status == `OGC_ST_OK;
  wire retry_acc_keep = retry_acc_end && comb_end_code == `OGC_COMB_END_KEEP &&
                        dec_done_status == `OGC_ST_CRC_FAIL;
  cp_comb_retry_end_free: cover property (retry_acc_free);
  cp_comb_retry_end_keep: cover property (retry_acc_keep);

  // Abort of an adaptive codeword in either pass and between them
  wire abort_restart = abort_be && be_state == BE_STOP;
  wire abort_second = abort_be && be_state == BE_DEC && second_pass;
  cp_seq_abort_retry_first: cover property (abort_be && be_state == BE_DEC && retry_armed);
  cp_seq_abort_retry_restart: cover property (abort_restart);
  cp_seq_abort_retry_second: cover property (abort_second);

  // Abort of a retried segmented codeword, and of an adaptive accumulate past its failing first verdict
  wire abort_seg_restart0 = abort_restart && be_seg && !be_cw;
  wire abort_seg_restart1 = abort_restart && be_seg && be_cw;
  wire abort_seg_second0 = abort_second && be_seg && !be_cw;
  wire abort_seg_second1 = abort_second && be_seg && be_cw;
  wire abort_acc_wait = (abort_restart || abort_second) && acc_job_reg[be_job_id] && adapt_job_reg[be_job_id];
  cp_seq_abort_retry_seg_restart0: cover property (abort_seg_restart0);
  cp_seq_abort_retry_seg_restart1: cover property (abort_seg_restart1);
  cp_seq_abort_retry_seg_second0: cover property (abort_seg_second0);
  cp_seq_abort_retry_seg_second1: cover property (abort_seg_second1);
  cp_seq_abort_retry_acc_wait: cover property (abort_acc_wait);

  // Search jobs, covered where the search is built
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      // Search entries by level and size, and searches by RNTI count and length
      wire [2:0] entry_alc = srch_rd_data[`OGC_SENT_ALC];
      cp_seq_srch_al1: cover property (ent_load && entry_alc == 3'd0);
      cp_seq_srch_al2: cover property (ent_load && entry_alc == 3'd1);
      cp_seq_srch_al4: cover property (ent_load && entry_alc == 3'd2);
      cp_seq_srch_al8: cover property (ent_load && entry_alc == 3'd3);
      cp_seq_srch_al16: cover property (ent_load && entry_alc == 3'd4);
      cp_seq_srch_size0: cover property (ent_load && !srch_rd_data[`OGC_SENT_SEL]);
      cp_seq_srch_size1: cover property (ent_load && srch_rd_data[`OGC_SENT_SEL]);
      cp_seq_srch_rnti1: cover property (accept && dec_job_search && dec_job_nrnti == 3'd1);
      cp_seq_srch_rnti2: cover property (accept && dec_job_search && dec_job_nrnti == 3'd2);
      cp_seq_srch_rnti3: cover property (accept && dec_job_search && dec_job_nrnti == 3'd3);
      cp_seq_srch_rnti4: cover property (accept && dec_job_search && dec_job_nrnti == 3'd4);
      cp_seq_srch_entries14: cover property (accept && dec_job_search && dec_job_nent == 4'd14);
      cp_seq_srch_early: cover property (verdict_valid && be_search && verdict_early);
      cp_seq_srch_hit: cover property (verdict_valid && be_search && verdict_pass);

      // Read error on the first, a middle and the last entry
      wire entry_read_err = fe_end && fe_search && fe_end_status == `OGC_ST_READ_ERR;
      cp_seq_srch_rd_err_first: cover property (entry_read_err && fe_ent == 4'd0);
      cp_seq_srch_rd_err_middle: cover property (entry_read_err && fe_ent != 4'd0 && !ent_last);
      cp_seq_srch_rd_err_last: cover property (entry_read_err && fe_ent != 4'd0 && ent_last);

      // Abort of a search in each phase
      localparam [3:0] FE_ENT_RD = 4'd9;
      localparam [3:0] FE_ENT_DATA = 4'd10;
      localparam [3:0] JOIN_CMD = 4'd6;
      localparam [3:0] JOIN_DATA = 4'd7;
      wire fe_construct = (fe_state == FE_ENT_RD) || (fe_state == FE_ENT_DATA) || (fe_state == FE_CC_REQ) ||
                          (fe_state == FE_CC_WAIT);
      wire record_writing = join_search && (join_state == JOIN_CMD || join_state == JOIN_DATA);
      cp_seq_srch_abort_construct: cover property (abort_fe && fe_search && fe_construct);
      cp_seq_srch_abort_fetch: cover property (abort_fe && fe_search && (fe_state == FE_RR_REQ || fe_state == FE_RR_WAIT));
      cp_seq_srch_abort_between: cover property (abort_fe && fe_search && fe_state == FE_CLAIM);
      cp_seq_srch_abort_full: cover property (abort_full_search);
      cp_seq_srch_abort_decode: cover property (abort_be && be_search);
      cp_seq_srch_abort_traceback: cover property (join_drop && join_search);
      cp_seq_srch_abort_record: cover property (dec_abort_valid && record_writing && record_id == dec_abort_id);

      // Record write answered with an error
      cp_seq_srch_wr_err: cover property (wr_done_valid && record_open && wr_done_err);
    end
  endgenerate

endmodule

bind ogc_seq ogc_cover_seq #(
    .ENABLE_SRCH(ENABLE_SRCH)
) u_cover_seq (
    .fe_state  (u_front.fe_state_reg),
    .be_state  (u_back.be_state_reg),
    .be_job_id (u_back.be_id),
    .abort_fe  (u_front.abort_fe),
    .abort_full(abort_full0 || abort_full1),
    .abort_be  (u_back.abort_be),
    .claim     (claim),
    .restart   (restart),
    .be_slot   (u_back.be_slot_reg),
    .be_seg    (u_back.be_seg),
    .be_cw     (u_back.be_cw),
    .retry_armed(u_back.retry_armed_reg),
    .second_pass(u_back.second_pass_reg),
    .fe_search (fe_search),
    .fe_ent    (srch_rd_ent),
    .fe_end    (fe_end),
    .fe_end_status(u_front.fe_end_status),
    .be_search (u_back.be_search),
    .join_search(u_back.join_search),
    .join_state(u_back.u_join.state_reg),
    .join_drop (u_back.join_drop),
    .record_id (u_back.be_id_reg),
    .record_open(u_back.record_open),
    .abort_full_search((abort_full0 && slot_search[0]) || (abort_full1 && slot_search[1])),
    .*
);
