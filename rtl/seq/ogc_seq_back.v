// Sequencer back end

`include "ogc_defines.vh"

module ogc_seq_back #(
    parameter ADDR_WIDTH  = 40,
    parameter MAX_L       = 8,
    parameter ENABLE_SRCH = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                  dec_abort_valid,
    input wire [`OGC_JOB_W-1:0] dec_abort_id,

    // Jobs taken by the sequencer
    input wire                  job_taken,
    input wire [`OGC_JOB_W-1:0] job_taken_id,

    // Slot table, ready slots and the picked slot
    input  wire [1:0] slot_ready,
    input  wire       slot0_younger,
    output wire       pick_slot,
    input  wire       pick_skipped,
    output wire       start,
    output wire       restart,
    output wire       skip_go,

    // Slot table, the slot being decoded
    output wire                  be_slot,
    output wire                  read_slot,
    input  wire [  `OGC_A_W-1:0] be_a,
    input  wire [ADDR_WIDTH-1:0] be_out_addr,
    input  wire                  be_spill_err,
    output wire                  verdict_taken,
    output wire                  be_release,

    // Slot table, the slot that read_slot names
    input wire [   `OGC_JOB_W-1:0] read_id,
    input wire                     read_named,
    input wire [`OGC_STATUS_W-1:0] read_status,
    input wire                     read_adapt,
    input wire [              1:0] read_log2l,
    input wire                     read_seg,
    input wire                     read_cw,
    input wire                     read_comb,
    input wire [              4:0] read_ctx,
    input wire                     read_search,
    input wire                     read_last,
    input wire [              3:0] read_ent,

    // Job that ended in the front end
    input  wire                     report_valid,
    output wire                     report_take,
    input  wire [   `OGC_JOB_W-1:0] report_id,
    input  wire [`OGC_STATUS_W-1:0] report_status,
    input  wire                     report_comb,
    input  wire [              4:0] report_ctx,
    input  wire                     report_touched,

    // Completions to the job queues
    output wire                     dec_done_valid,
    input  wire                     dec_done_ready,
    output wire [   `OGC_JOB_W-1:0] dec_done_id,
    output wire [`OGC_STATUS_W-1:0] dec_done_status,
    output wire [              1:0] dec_done_crc,
    output wire                     dec_done_seg,
    output wire [              1:0] dec_done_retry,
    output wire [             31:0] dec_done_cycles,
    output wire [              3:0] dec_done_hits,
    output wire [              3:0] dec_done_early,

    // Context release at the hand-over of the completion
    output wire       comb_end_valid,
    output wire [4:0] comb_end_ctx,
    output wire [1:0] comb_end_code,

    // Decoder
    output wire                  dec_abort,
    input  wire                  dec_busy,
    input  wire                  verdict_valid,
    input  wire                  verdict_pass,
    input  wire [           1:0] verdict_rnti,
    input  wire [ `OGC_PM_W-1:0] verdict_metric,
    input  wire                  verdict_early,
    input  wire                  tb_valid,
    input  wire [`OGC_POS_W-1:0] tb_index,
    input  wire                  tb_bit,
    input  wire                  tb_done,

    // Result writes, DMA client port
    output wire                       wr_cmd_valid,
    input  wire                       wr_cmd_ready,
    output wire [     ADDR_WIDTH-1:0] wr_cmd_addr,
    output wire [ `OGC_DMA_LEN_W-1:0] wr_cmd_len,
    output wire                       wr_data_valid,
    input  wire                       wr_data_ready,
    output wire [`OGC_AXI_DATA_W-1:0] wr_data,
    output wire                       wr_data_last,
    input  wire                       wr_done_valid,
    input  wire                       wr_done_err,

    // Decode cycle count to the registers
    output wire        dec_cycles_valid,
    output wire [31:0] dec_cycles,

    // Search entry verdicts to the registers
    output wire srch_ent_event,
    output wire srch_early_event,
    output wire srch_hit_event
);

  // Back-end states
  localparam [2:0] BE_IDLE = 3'd0;
  localparam [2:0] BE_DEC = 3'd1;
  localparam [2:0] BE_TB = 3'd2;
  localparam [2:0] BE_ABORT = 3'd3;
  localparam [2:0] BE_STOP = 3'd4;

  localparam [1:0] MAX_LOG2L = (MAX_L >= 8) ? 2'd3 : (MAX_L >= 4) ? 2'd2 : (MAX_L >= 2) ? 2'd1 : 2'd0;

  // A decode pass takes at most about 5,000 cycles, and a segmented job with
  // both codewords decoded twice four times that, so cycles are counted in 16
  // bits and reported zero-extended.
  localparam CYCLE_W = 16;
  localparam RESULT_W = `OGC_JOB_W + `OGC_STATUS_W + 5 + CYCLE_W;
  localparam COUNTS_W = (ENABLE_SRCH != 0) ? 8 : 0;
  localparam END_W = 8;
  localparam DONE_W = COUNTS_W + END_W + RESULT_W;

  // A pending write keeps its spill error instead of its status, because the
  // status follows from that flag and the CRC flags
  localparam PEND_FLAGS_W = 5 + CYCLE_W;
  localparam PEND_W = `OGC_JOB_W + 1 + PEND_FLAGS_W + 6;
  localparam PEND_SPILL = PEND_FLAGS_W + 6;
  localparam PENDING_DEPTH = 2;
  localparam DONE_DEPTH = 4;

  reg  [              2:0] be_state_reg;
  reg                      be_slot_reg;
  reg                      be_abort_pulse_reg;
  reg  [      CYCLE_W-1:0] cycle_count_reg;
  reg  [   `OGC_JOB_W-1:0] be_id_reg;
  reg  [              1:0] be_crc_reg;
  reg  [              1:0] be_retry_reg;
  reg                      retry_armed_reg;
  reg                      second_pass_reg;
  reg                      be_seg_reg;
  reg                      be_comb_reg;
  reg  [              4:0] be_ctx_reg;
  reg  [      CYCLE_W-1:0] be_cycles_reg;
  reg                      be_fail_reg;
  reg                      be_spill_err_reg;
  reg  [`OGC_STATUS_W-1:0] be_fail_status_reg;
  reg                      drop_pending_reg;

  // Search in the back end: its end, its completion, the hits so far, and
  // the one record write open
  wire                     srch_end;
  wire [     RESULT_W-1:0] srch_result;
  wire [              3:0] srch_hits;
  wire                     srch_summed;
  wire                     record_open;

  wire [      CYCLE_W-1:0] cycles_now = cycle_count_reg + 1'b1;

  // Done and pending-write queues
  wire                     pend_in_valid;
  wire                     pend_in_ready;
  wire [       PEND_W-1:0] pend_in_data;
  wire                     pend_out_valid;
  wire [       PEND_W-1:0] pend_out_data;
  wire [              1:0] pend_count;
  wire                     done_in_valid;
  wire                     done_in_ready;
  wire [       DONE_W-1:0] done_in_data;
  wire [        END_W-1:0] done_end;
  wire [       DONE_W-1:0] done_out_data;
  wire [              2:0] done_count;

  wire                     join_ready;
  wire                     join_held;
  wire                     join_assembling;
  wire                     join_dropped;
  wire                     join_sent;
  wire                     join_search_out;
  wire                     join_record_out;
  wire [   ADDR_WIDTH-1:0] join_addr;

  // Cut the search inputs here too, because synthesis keeps the parts apart
  // and would not see them constant
  wire                     join_search = (ENABLE_SRCH != 0) && join_search_out;
  wire                     join_record_start = (ENABLE_SRCH != 0) && join_record_out;

  // Oldest ready slot, and what the back end does with it
  assign pick_slot = slot_ready[1] && (!slot_ready[0] || slot0_younger);

  // The picked slot is read only in BE_IDLE and the slot in decode only
  // outside it, so both come from the one read of read_slot
  wire [`OGC_JOB_W-1:0] pick_id = read_id;
  wire [`OGC_STATUS_W-1:0] pick_status = read_status;
  wire pick_seg = read_seg;
  wire pick_cw = read_cw;
  wire pick_comb = read_comb;
  wire [4:0] pick_ctx = read_ctx;
  wire pick_adapt = read_adapt;
  wire [1:0] pick_log2l = read_log2l;
  wire [`OGC_JOB_W-1:0] be_id = read_id;
  wire be_seg = read_seg;
  wire be_cw = read_cw;
  wire be_comb = read_comb;
  wire [4:0] be_ctx = read_ctx;
  wire pick_search = (ENABLE_SRCH != 0) && read_search;
  wire be_search = (ENABLE_SRCH != 0) && read_search;

  wire pick_skip = pick_skipped || (pick_seg && pick_cw && be_fail_reg);
  wire pick_first_half = pick_seg && !pick_cw;
  wire be_pick = (be_state_reg == BE_IDLE) && !dec_busy && (slot_ready != 2'b00) && !dec_abort_valid &&
                 !srch_end;
  wire be_first_half = be_seg && !be_cw;

  // Abort of the codeword in decode
  //
  // The decoder takes a pulse and stops without a verdict. A verdict in the
  // abort cycle is dropped with the job. A stopped first codeword of a
  // segmented job reports nothing itself, and its second codeword is then
  // skipped and reports the job. A codeword between its two passes is
  // stopped the same way.
  wire be_decoding = (be_state_reg == BE_DEC) || (be_state_reg == BE_STOP);
  wire abort_be = dec_abort_valid && be_decoding && read_named;
  wire be_stopped = (be_state_reg == BE_ABORT) && !dec_busy && !be_abort_pulse_reg;
  wire be_report = be_stopped && !be_first_half && !be_search;

  // Second pass at MAX_L
  //
  // A failing first-pass verdict of an armed codeword is not taken. The
  // decoder and its traceback are stopped with the abort pulse, and once the
  // decoder is idle the same slot starts again with no pick, so the slot,
  // the join, the cycle count and the completion place stay as they are.
  wire verdict_in = (be_state_reg == BE_DEC) && verdict_valid && !abort_be;
  wire retry_take = verdict_in && retry_armed_reg && !verdict_pass;

  assign dec_abort     = be_abort_pulse_reg;
  assign verdict_taken = verdict_in && !retry_take;
  assign restart       = (be_state_reg == BE_STOP) && !dec_busy && !be_abort_pulse_reg && !abort_be;

  // Abort of the payload after the verdict
  //
  // Traceback and the join run on, and the join drops the payload instead of
  // raising its write command. The job then completes from here. An abort
  // that comes once the command is raised lets the write run to its end.
  wire join_drop = dec_abort_valid && join_assembling && (be_id_reg == dec_abort_id);

  // A search completes once traceback, the record and its answer are done
  wire srch_quiet = !record_open && join_ready && !join_held && (be_state_reg != BE_TB);

  // Completion sources, one push a cycle, written result first
  wire skip_report = be_pick && pick_skip && !pick_first_half && !pick_search;
  wire [1:0] pend_crc = pend_out_data[CYCLE_W+7:CYCLE_W+6];
  wire pend_seg = pend_out_data[CYCLE_W+8];
  wire pend_pass = pend_crc[0] && (pend_crc[1] || !pend_seg);
  wire [`OGC_STATUS_W-1:0] wr_status = (wr_done_err || pend_out_data[PEND_SPILL]) ? `OGC_ST_WRITE_ERR :
                                       pend_pass ? `OGC_ST_OK : `OGC_ST_CRC_FAIL;

  // Every pending write and queued completion has a place in the done queue,
  // and a decode starts only when its own result write will find a place
  wire [3:0] queued = {1'b0, done_count} + {2'b00, pend_count};
  wire room_for_other = (queued + 4'd1) < DONE_DEPTH;
  wire push_wr = wr_done_valid && !record_open;
  wire push_drop = drop_pending_reg && !push_wr && room_for_other;
  wire push_srch = srch_end && srch_quiet && !push_wr && !push_drop && room_for_other;
  wire push_fe = report_valid && !push_wr && !push_drop && !push_srch && room_for_other;
  wire push_be = be_report && !push_wr && !push_drop && !push_fe && room_for_other;
  wire push_skip = skip_report && !push_wr && !push_drop && !push_fe && !push_be && room_for_other;

  assign report_take = push_fe;
  assign be_release = push_be || (be_stopped && (be_first_half || be_search));

  // Skip a failed codeword, or the second codeword of a failed job. A search
  // entry is skipped at once, and the last one ends the search.
  assign skip_go = be_pick && pick_skip && (pick_first_half || pick_search || push_skip);

  // Failure pushes report the cycles of a first codeword that did decode, and
  // their retry, CRC and segmented flags read 0
  wire [`OGC_STATUS_W-1:0] skip_status = (pick_seg && be_fail_reg) ? be_fail_status_reg : pick_status;
  wire [CYCLE_W-1:0] skip_cycles = (pick_seg && !be_fail_reg) ? be_cycles_reg : {CYCLE_W{1'b0}};
  wire [CYCLE_W-1:0] stop_cycles = be_seg ? be_cycles_reg : {CYCLE_W{1'b0}};

  wire [RESULT_W-1:0] done_result = push_wr ? {pend_out_data[PEND_W-1 -: `OGC_JOB_W], wr_status,
                                               pend_out_data[PEND_SPILL-1:6]} :
                                    push_drop ? {be_id_reg, `OGC_ST_ABORTED, 5'b00000, be_cycles_reg} :
                                    push_srch ? srch_result :
                                    push_fe ? {report_id, report_status, 5'b00000, {CYCLE_W{1'b0}}} :
                                    push_be ? {be_id, `OGC_ST_ABORTED, 5'b00000, stop_cycles} :
                                              {pick_id, skip_status, 5'b00000, skip_cycles};

  assign done_in_valid = push_wr || push_drop || push_srch || push_fe || push_be || push_skip;

  // Context end of each push, queued with its completion
  wire push_comb = push_wr ? pend_out_data[5] :
                   push_drop ? be_comb_reg :
                   push_srch ? 1'b0 :
                   push_fe ? report_comb :
                   push_be ? be_comb : pick_comb;
  wire push_touched = push_fe ? report_touched : 1'b1;
  wire [`OGC_STATUS_W-1:0] push_status = done_result[RESULT_W-`OGC_JOB_W-1-:`OGC_STATUS_W];
  wire [4:0] push_ctx = push_wr ? pend_out_data[4:0] :
                        push_drop ? be_ctx_reg :
                        push_fe ? report_ctx :
                        push_be ? be_ctx : pick_ctx;
  wire [1:0] push_code = (!push_touched || push_status == `OGC_ST_COMB_ERR) ? `OGC_COMB_END_RELEASE :
                         (push_status == `OGC_ST_CRC_FAIL) ? `OGC_COMB_END_KEEP : `OGC_COMB_END_FREE;

  assign done_end = {push_comb, push_code, push_ctx};

  // Jobs named by an engine abort since they were taken
  reg [`OGC_JOBS-1:0] aborted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aborted_reg <= {`OGC_JOBS{1'b0}};
    end else begin
      if (job_taken) begin
        aborted_reg[job_taken_id] <= 1'b0;
      end
      if (dec_abort_valid) begin
        aborted_reg[dec_abort_id] <= 1'b1;
      end
    end
  end

  // Release the context when the completion is handed over
  //
  // An abort found after the job pushed its completion, or while its payload
  // write ran, still makes the job queues record it ABORTED. The end is
  // therefore given at the hand-over, where no later abort can reach the job,
  // and a kept context is freed when an engine abort named the job, including
  // one that arrives in the hand-over cycle.
  wire end_comb = done_out_data[RESULT_W+END_W-1];
  wire [1:0] end_code = done_out_data[RESULT_W+5+:2];
  wire end_aborted = aborted_reg[dec_done_id] || (dec_abort_valid && dec_abort_id == dec_done_id);

  assign comb_end_valid = dec_done_valid && dec_done_ready && end_comb;
  assign comb_end_ctx   = done_out_data[RESULT_W+:5];
  assign comb_end_code  = (end_aborted && end_code == `OGC_COMB_END_KEEP) ? `OGC_COMB_END_FREE : end_code;

  // Decode start when the decoder, the payload buffer and the queues allow it
  assign start = be_pick && !pick_skip && join_ready &&
                 (queued < DONE_DEPTH - 2) && !(report_valid || be_report || drop_pending_reg);

  // Decode, traceback and the stop after an abort or a failing first pass
  always @(posedge clk) begin
    if (!rst_n) begin
      be_state_reg       <= BE_IDLE;
      be_slot_reg        <= 1'b0;
      be_abort_pulse_reg <= 1'b0;
      be_fail_reg        <= 1'b0;
      drop_pending_reg   <= 1'b0;
      cycle_count_reg    <= {CYCLE_W{1'b0}};
      retry_armed_reg    <= 1'b0;
      second_pass_reg    <= 1'b0;
    end else begin
      if (join_dropped && !join_search) begin
        drop_pending_reg <= 1'b1;
      end else if (push_drop) begin
        drop_pending_reg <= 1'b0;
      end

      be_abort_pulse_reg <= 1'b0;
      case (be_state_reg)
        BE_IDLE: begin
          if (start) begin
            be_slot_reg     <= pick_slot;
            be_state_reg    <= BE_DEC;
            cycle_count_reg <= {CYCLE_W{1'b0}};
            retry_armed_reg <= pick_adapt && (pick_log2l < MAX_LOG2L);
            second_pass_reg <= 1'b0;
          end
        end
        BE_DEC: begin
          cycle_count_reg <= cycle_count_reg + 1'b1;
          if (abort_be) begin
            be_abort_pulse_reg <= 1'b1;
            be_state_reg       <= BE_ABORT;
          end else if (retry_take) begin
            be_abort_pulse_reg <= 1'b1;
            be_state_reg       <= BE_STOP;
          end else if (verdict_valid) begin
            be_state_reg <= (be_search && !verdict_pass) ? BE_IDLE : BE_TB;
          end
        end
        BE_STOP: begin
          // Keep the first pass's count, so the verdict reports both passes
          if (abort_be) begin
            be_abort_pulse_reg <= 1'b1;
            be_state_reg       <= BE_ABORT;
          end else if (restart) begin
            retry_armed_reg <= 1'b0;
            second_pass_reg <= 1'b1;
            be_state_reg    <= BE_DEC;
          end
        end
        BE_TB: begin
          if (tb_done) begin
            be_state_reg <= BE_IDLE;
          end
        end
        default: begin
          if (be_release) begin
            be_state_reg <= BE_IDLE;
          end
        end
      endcase

      // Remember a failed first codeword until its second one is skipped
      if (skip_go) begin
        be_fail_reg <= pick_first_half;
      end else if (be_stopped && be_first_half) begin
        be_fail_reg <= 1'b1;
      end else if (push_be) begin
        be_fail_reg <= 1'b0;
      end
    end
  end

  // A failed first codeword leaves the cycle count alone, because another
  // job's result may still be written and its completion takes the count
  // then. Its second codeword reports 0 cycles through the failure flag.
  always @(posedge clk) begin
    if (skip_go && pick_first_half) begin
      be_fail_status_reg <= pick_status;
    end else if (be_stopped && be_first_half) begin
      be_fail_status_reg <= `OGC_ST_ABORTED;
    end
  end

  always @(posedge clk) begin
    if (verdict_taken) begin
      be_cycles_reg <= ((be_seg && !be_first_half) || (be_search && srch_summed)) ?
                       be_cycles_reg + cycles_now : cycles_now;
    end
  end

  // Capture the verdict for the completion, both CRCs for a segmented job
  wire spill_err = be_spill_err || (be_seg && !be_first_half && be_spill_err_reg);

  always @(posedge clk) begin
    if (verdict_taken) begin
      be_id_reg <= be_id;
      be_spill_err_reg <= spill_err;
      be_crc_reg <= be_first_half || !be_seg ? {1'b0, verdict_pass} : {verdict_pass, be_crc_reg[0]};
      be_retry_reg <= be_first_half || !be_seg ? {1'b0, second_pass_reg} : {second_pass_reg, be_retry_reg[0]};
      be_seg_reg <= be_seg;
      be_comb_reg <= be_comb;
      be_ctx_reg <= be_ctx;
    end
  end

  // Search entries
  //
  // Entries of one search decode back to back. The search ends at the
  // verdict of its last entry, at the skip of an entry that ended in the
  // front end, or when an abort stops its last entry. Its completion waits
  // until traceback, the record and the record's answer are done, and no
  // other decode starts before it.
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      reg                      srch_end_reg;
      reg  [`OGC_STATUS_W-1:0] srch_status_reg;
      reg  [   `OGC_JOB_W-1:0] srch_id_reg;
      reg  [              3:0] srch_hits_reg;
      reg  [              3:0] srch_early_reg;
      reg                      srch_summed_reg;
      reg                      srch_wr_err_reg;
      reg                      record_open_reg;
      reg                      be_last_reg;

      wire                     be_last = read_last;
      wire                     srch_verdict = verdict_taken && be_search;
      wire                     srch_skip_end = be_pick && pick_skip && pick_search && read_last;
      wire                     srch_stop_end = be_stopped && be_search && be_last;
      wire                     srch_record_drop = join_dropped && join_search && be_last_reg;
      wire                     record_answer = wr_done_valid && record_open_reg;

      assign srch_ent_event   = srch_verdict;
      assign srch_early_event = srch_verdict && verdict_early;
      assign srch_hit_event   = srch_verdict && verdict_pass;

      always @(posedge clk) begin
        if (!rst_n) begin
          srch_end_reg    <= 1'b0;
          srch_hits_reg   <= 4'd0;
          srch_early_reg  <= 4'd0;
          srch_summed_reg <= 1'b0;
          srch_wr_err_reg <= 1'b0;
          record_open_reg <= 1'b0;
        end else begin
          if (push_srch) begin
            srch_end_reg    <= 1'b0;
            srch_hits_reg   <= 4'd0;
            srch_early_reg  <= 4'd0;
            srch_summed_reg <= 1'b0;
            srch_wr_err_reg <= 1'b0;
          end else begin
            if ((srch_verdict && be_last) || srch_skip_end || srch_stop_end) begin
              srch_end_reg <= 1'b1;
            end
            if (join_record_start) begin
              srch_hits_reg <= srch_hits_reg + 4'd1;
            end
            if (srch_verdict) begin
              srch_summed_reg <= 1'b1;
              srch_early_reg  <= srch_early_reg + {3'd0, verdict_early};
            end
            if (record_answer && wr_done_err) begin
              srch_wr_err_reg <= 1'b1;
            end
          end

          if (join_record_start) begin
            record_open_reg <= 1'b1;
          end else if (record_answer) begin
            record_open_reg <= 1'b0;
          end
        end
      end

      // Status and job of the search's end, ABORTED when its last record is dropped
      always @(posedge clk) begin
        if (srch_verdict && be_last) begin
          srch_status_reg <= `OGC_ST_OK;
          srch_id_reg     <= be_id;
        end else if (srch_skip_end) begin
          srch_status_reg <= pick_status;
          srch_id_reg     <= pick_id;
        end else if (srch_stop_end) begin
          srch_status_reg <= `OGC_ST_ABORTED;
          srch_id_reg     <= be_id;
        end else if (srch_record_drop) begin
          srch_status_reg <= `OGC_ST_ABORTED;
        end
      end

      always @(posedge clk) begin
        if (verdict_taken) begin
          be_last_reg <= be_last;
        end
      end

      // A search completes OK, WRITE_ERR after a record write error, or the
      // READ_ERR or ABORTED that stopped it
      wire [`OGC_STATUS_W-1:0] srch_status = (srch_status_reg == `OGC_ST_OK) && srch_wr_err_reg ?
                                             `OGC_ST_WRITE_ERR : srch_status_reg;
      wire [CYCLE_W-1:0] srch_cycles = srch_summed_reg ? be_cycles_reg : {CYCLE_W{1'b0}};

      assign srch_end    = srch_end_reg;
      assign srch_result = {srch_id_reg, srch_status, 5'b00000, srch_cycles};
      assign srch_hits   = srch_hits_reg;
      assign srch_summed = srch_summed_reg;
      assign record_open = record_open_reg;

      // Hit and early counts travel beside the result, 0 for every other job
      assign done_in_data = {push_srch ? {srch_hits_reg, srch_early_reg} : 8'd0, done_end, done_result};
      assign dec_done_hits = done_out_data[DONE_W-1-:4];
      assign dec_done_early = done_out_data[DONE_W-5-:4];

      // A hit loads its record at OUT_ADDR + 32 h
      assign join_addr = be_out_addr + {{(ADDR_WIDTH - 9) {1'b0}}, srch_hits, 5'd0};
    end else begin : g_no_search
      assign srch_ent_event   = 1'b0;
      assign srch_early_event = 1'b0;
      assign srch_hit_event   = 1'b0;
      assign srch_end         = 1'b0;
      assign srch_result      = {RESULT_W{1'b0}};
      assign srch_hits        = 4'd0;
      assign srch_summed      = 1'b0;
      assign record_open      = 1'b0;
      assign done_in_data     = {done_end, done_result};
      assign dec_done_hits    = 4'd0;
      assign dec_done_early   = 4'd0;
      assign join_addr        = be_out_addr;

      wire unused_search = &{1'b0, read_last, verdict_early, verdict_rnti, verdict_metric, read_ent,
                             join_record_start, srch_hits};
    end
  endgenerate

  // Present the picked slot in the start cycle, because the decoder latches it
  // then. A restart reads the slot already in decode.
  assign be_slot          = be_slot_reg;
  assign read_slot        = (be_state_reg == BE_IDLE) ? pick_slot : be_slot_reg;

  assign dec_cycles_valid = verdict_taken;
  assign dec_cycles       = {{(32 - CYCLE_W) {1'b0}}, cycles_now};

  // Drop the held first codeword when its job fails in the second. A job
  // whose first codeword never decoded has nothing held, and the join may be
  // writing another job's payload then, so cancel only a held payload.
  wire join_cancel = join_held && ((push_be && be_seg) || (push_skip && pick_seg));

  // Pass traceback to the join only in traceback, so that nothing of a
  // stopped pass can land in a held payload
  wire tb_live = (be_state_reg == BE_TB);
  wire join_tb_valid = tb_valid && tb_live;
  wire join_tb_done = tb_done && tb_live;

  // A search miss loads nothing. A record waits for the answer to every
  // write before it, so its own answer is the next one.
  wire join_load = verdict_taken && (!be_search || verdict_pass);
  wire record_allow = !record_open && (pend_count == 2'd0);

  // Payload buffer and result write
  ogc_rrec_join #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .ENABLE_SRCH(ENABLE_SRCH)
  ) u_join (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_valid   (join_load),
      .load_a       (be_a),
      .load_seg     (be_seg),
      .load_cw      (be_cw),
      .load_addr    (join_addr),
      .load_search  (be_search),
      .load_entry   (read_ent),
      .load_rnti    (verdict_rnti),
      .load_metric  (verdict_metric),
      .cancel       (join_cancel),
      .drop         (join_drop),
      .cmd_allow    (record_allow),
      .search       (join_search_out),
      .record_start (join_record_out),
      .ready        (join_ready),
      .held         (join_held),
      .assembling   (join_assembling),
      .dropped      (join_dropped),
      .sent         (join_sent),
      .tb_valid     (join_tb_valid),
      .tb_index     (tb_index),
      .tb_bit       (tb_bit),
      .tb_done      (join_tb_done),
      .wr_cmd_valid (wr_cmd_valid),
      .wr_cmd_ready (wr_cmd_ready),
      .wr_cmd_addr  (wr_cmd_addr),
      .wr_cmd_len   (wr_cmd_len),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_data_last (wr_data_last)
  );

  // Jobs whose result write awaits its response
  assign pend_in_valid = join_sent && !join_search;
  assign pend_in_data = {
    be_id_reg,
    be_spill_err_reg,
    be_retry_reg,
    be_seg_reg,
    be_crc_reg,
    be_cycles_reg,
    be_comb_reg,
    be_ctx_reg
  };

  ogc_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(PENDING_DEPTH)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_in_valid),
      .in_ready (pend_in_ready),
      .in_data  (pend_in_data),
      .out_valid(pend_out_valid),
      .out_ready(push_wr),
      .out_data (pend_out_data),
      .count    (pend_count)
  );

  // Completions to the job queues
  ogc_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_in_valid),
      .in_ready (done_in_ready),
      .in_data  (done_in_data),
      .out_valid(dec_done_valid),
      .out_ready(dec_done_ready),
      .out_data (done_out_data),
      .count    (done_count)
  );

  assign dec_done_id     = done_out_data[RESULT_W-1-:`OGC_JOB_W];
  assign dec_done_status = done_out_data[RESULT_W-`OGC_JOB_W-1-:`OGC_STATUS_W];
  assign dec_done_crc    = done_out_data[CYCLE_W+1:CYCLE_W];
  assign dec_done_seg    = done_out_data[CYCLE_W+2];
  assign dec_done_retry  = done_out_data[CYCLE_W+4:CYCLE_W+3];
  assign dec_done_cycles = {{(32 - CYCLE_W) {1'b0}}, done_out_data[CYCLE_W-1:0]};

endmodule
