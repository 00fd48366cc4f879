// Decode sequencer checker

`include "ogc_defines.vh"

module ogc_seq_chk #(
    parameter ADDR_WIDTH  = 40,
    parameter MAX_L       = 8,
    parameter ENABLE_SRCH = 1
) (
    input wire clk,
    input wire rst_n,
    input wire pend_in_valid,
    input wire pend_in_ready,
    input wire pend_out_valid,
    input wire record_open,
    input wire wr_done_valid,
    input wire done_in_valid,
    input wire done_in_ready,
    input wire dec_start,
    input wire dec_busy,
    input wire dec_done_valid,
    input wire dec_done_ready,
    input wire be_done_valid,
    input wire be_done_ready,
    input wire [36:0] done_out_data,
    input wire comb_end_valid,
    input wire tb_valid,
    input wire join_ready,
    input wire [3:0] join_state,
    input wire join_cancel,
    input wire start_second,
    input wire [4:0] push_sources,
    input wire [15:0] pend_cycles,

    // Result write port of the back end, which ogc_seq shares with ogc_rmd
    input wire wr_cmd_valid,
    input wire wr_cmd_ready,
    input wire [ADDR_WIDTH-1:0] wr_cmd_addr,
    input wire [15:0] wr_cmd_len,
    input wire wr_data_valid,
    input wire wr_data_ready,
    input wire [127:0] wr_data,
    input wire wr_data_last,

    // Where a segmented job's codewords are
    input wire dec_abort_valid,
    input wire [3:0] dec_abort_id,
    input wire [3:0] fe_state,
    input wire [3:0] fe_id,
    input wire fe_seg,
    input wire fe_cw,
    input wire [2:0] slot_state0,
    input wire [2:0] slot_state1,
    input wire [3:0] slot_id0,
    input wire [3:0] slot_id1,
    input wire slot_seg0,
    input wire slot_seg1,
    input wire slot_cw0,
    input wire slot_cw1,
    input wire slot_search0,
    input wire slot_search1,
    input wire claim,
    input wire claim_source,
    input wire fe_slot,
    input wire [2:0] be_state,
    input wire be_slot,
    input wire [3:0] be_id,
    input wire join_seg,
    input wire join_cw,

    // Second pass at MAX_L
    input wire start_new,
    input wire restart,
    input wire pick_slot,
    input wire read_slot,
    input wire [1:0] dec_log2l,
    input wire slot_adapt0,
    input wire slot_adapt1,
    input wire [1:0] slot_log2l0,
    input wire [1:0] slot_log2l1,
    input wire verdict_valid,
    input wire verdict_pass,
    input wire verdict_taken,
    input wire join_load,
    input wire tb_done,
    input wire dec_cycles_valid,
    input wire [31:0] dec_cycles,
    input wire [3:0] dec_done_status,
    input wire dec_done_seg,
    input wire [1:0] dec_done_retry,

    // LEAF and mask-word flags
    input wire dec_job_valid,
    input wire dec_job_ready,
    input wire [3:0] dec_job_id,
    input wire dec_job_leaf,
    input wire [3:0] read_id,
    input wire dec_leaf,
    input wire dec_abort,
    input wire [3:0] dec_log2n,
    input wire take,
    input wire take_slot,
    input wire mask_slot_wr,
    input wire mask_wr_slot,
    input wire [4:0] mask_wr_addr,
    input wire [31:0] mask_wr_data,
    input wire [63:0] mask_flags,

    // Search jobs
    input wire                  dec_job_search,
    input wire [3:0]            dec_job_nrnti,
    input wire                  dec_dl,
    input wire                  dec_crc11,
    input wire [1:0]            dec_npc,
    input wire [29:0]           dec_pc_pos,
    input wire [10:0]           dec_k,
    input wire [23:0]           dec_syn0,
    input wire [3:0]            dec_rmask,
    input wire [3:0]            read_ent,
    input wire                  srch_rd_en,
    input wire [3:0]            srch_rd_ent,
    input wire                  ent_load,
    input wire                  fe_search,
    input wire [3:0]            fe_ent,
    input wire                  fe_end,
    input wire [3:0]            fe_end_status,
    input wire                  record_start,
    input wire                  record_load,
    input wire [3:0]            record_entry,
    input wire [1:0]            pend_count,
    input wire [ADDR_WIDTH-1:0] record_base,
    input wire                  push_srch,
    input wire [3:0]            dec_done_id,
    input wire [3:0]            srch_hits,
    input wire [3:0]            dec_done_hits,
    input wire [3:0]            dec_done_early,
    input wire                  verdict_early,
    input wire                  dec_full,
    input wire [63:0]           dec_rnti,
    input wire [3:0]            srch_rd_id,
    input wire [2:0]            search_events
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam [3:0] FE_IDLE = 4'd0;
  localparam [3:0] FE_CC_REQ = 4'd1;
  localparam [3:0] FE_CC_WAIT = 4'd2;
  localparam [3:0] FE_CB_REQ = 4'd3;
  localparam [3:0] FE_CB_WAIT = 4'd4;
  localparam [3:0] FE_RR_REQ = 4'd5;
  localparam [3:0] FE_RR_WAIT = 4'd6;
  localparam [3:0] FE_CLAIM = 4'd7;
  localparam [3:0] FE_REPORT = 4'd8;
  localparam [2:0] SL_FREE = 3'd0;
  localparam [2:0] SL_FULL = 3'd2;
  localparam [2:0] SL_DEC = 3'd3;
  localparam [2:0] BE_DEC = 3'd1;
  localparam [2:0] BE_TB = 3'd2;
  localparam [2:0] BE_ABORT = 3'd3;
  localparam [2:0] BE_STOP = 3'd4;
  localparam [1:0] MAX_LOG2L = (MAX_L >= 8) ? 2'd3 : (MAX_L >= 4) ? 2'd2 : (MAX_L >= 2) ? 2'd1 : 2'd0;
  localparam [3:0] JOIN_FILL = 4'd1;
  localparam [3:0] JOIN_HOLD = 4'd2;
  localparam [3:0] JOIN_DATA = 4'd7;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Queues never overflow or underflow
  a_pending_room: assert property (pend_in_valid |-> pend_in_ready);
  a_pending_match: assert property (wr_done_valid && !record_open |-> pend_out_valid);
  a_done_room: assert property (done_in_valid |-> done_in_ready);
  a_one_push: assert property ($onehot0(push_sources));

  // A written result comes from a decode, so it carries its decode cycles
  a_pending_cycles: assert property (pend_in_valid |-> pend_cycles != 16'd0);

  // The decoder is started only when idle
  a_start_idle: assert property (dec_start |-> !dec_busy);

  // Traceback bits only land in a loaded payload buffer
  a_tb_buffer: assert property (tb_valid |-> !join_ready);

  // A second codeword decodes only onto its first codeword's held payload
  a_second_held: assert property (start_new && start_second |-> join_state == JOIN_HOLD);
  a_cancel_idle: assert property (join_cancel |-> join_ready);

  // Completion held until taken
  a_done_stable: assert property (be_done_valid && !be_done_ready |=> be_done_valid && $stable(done_out_data));

  // A context end goes out only with the hand-over of its completion
  a_end_at_handover: assert property (comb_end_valid |-> be_done_valid && be_done_ready);

  // Beats owed on the accepted write command
  wire cmd_done = wr_cmd_valid && wr_cmd_ready;
  wire beat_done = wr_data_valid && wr_data_ready;
  wire [12:0] cmd_beats = (wr_cmd_len + 16'd15) >> 4;
  reg [12:0] owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= 13'd0;
    end else if (cmd_done) begin
      owed_reg <= cmd_beats;
    end else if (beat_done) begin
      owed_reg <= owed_reg - 13'd1;
    end
  end

  // Every beat of an accepted command is delivered, last on the last, and a
  // command is raised only once the one before it is paid
  a_wr_cmd_paid: assert property (wr_cmd_valid |-> owed_reg == 13'd0);
  a_wr_cmd_len: assert property (wr_cmd_valid |-> wr_cmd_len != 16'd0);
  a_wr_cmd_stable: assert property (wr_cmd_valid && !wr_cmd_ready |=>
                                    wr_cmd_valid && $stable(wr_cmd_addr) && $stable(wr_cmd_len));
  a_wr_data_owed: assert property (wr_data_valid |-> owed_reg != 13'd0);
  a_wr_data_last: assert property (wr_data_valid |-> wr_data_last == (owed_reg == 13'd1));
  a_wr_data_stable: assert property (wr_data_valid && !wr_data_ready |=>
                                     wr_data_valid && $stable(wr_data) && $stable(wr_data_last));
  a_wr_no_cancel: assert property (owed_reg != 13'd0 |-> join_state == JOIN_DATA);

  c_abort_in_write: cover property (dec_abort_valid && owed_reg != 13'd0);

  // Codewords of the segmented job named by an abort
  wire fe_busy = (fe_state != FE_IDLE) && (fe_state != FE_REPORT);
  wire fe_job = dec_abort_valid && fe_busy && fe_seg && (fe_id == dec_abort_id);
  wire be_cw_now = be_slot ? slot_cw1 : slot_cw0;
  wire be_seg_now = be_slot ? slot_seg1 : slot_seg0;
  wire [3:0] be_id_now = be_slot ? slot_id1 : slot_id0;
  wire full0 = dec_abort_valid && (slot_state0 == SL_FULL) && slot_seg0 && (slot_id0 == dec_abort_id);
  wire full1 = dec_abort_valid && (slot_state1 == SL_FULL) && slot_seg1 && (slot_id1 == dec_abort_id);
  wire be_job = dec_abort_valid && (be_state == BE_DEC) && be_seg_now && (be_id_now == dec_abort_id);

  wire first_cc = fe_job && !fe_cw && ((fe_state == FE_CC_REQ) || (fe_state == FE_CC_WAIT));
  wire first_rr = fe_job && !fe_cw && (fe_state >= FE_CB_REQ) && (fe_state <= FE_RR_WAIT);
  wire first_full = (full0 && !slot_cw0) || (full1 && !slot_cw1);
  wire first_dec = be_job && !be_cw_now;
  wire first_tb = dec_abort_valid && (be_state == BE_TB) && (be_id == dec_abort_id) &&
                  (join_state == JOIN_FILL) && join_seg && !join_cw;
  wire first_held = dec_abort_valid && (join_state == JOIN_HOLD) && (be_id == dec_abort_id);

  wire second_none = fe_job && !fe_cw;
  wire second_fill = fe_job && fe_cw;
  wire second_full = (full0 && slot_cw0) || (full1 && slot_cw1);
  wire second_dec = be_job && be_cw_now;

  c_abort_seg_cc_none: cover property (first_cc && second_none);
  c_abort_seg_rr_none: cover property (first_rr && second_none);
  c_abort_seg_full_none: cover property (first_full && second_none);
  c_abort_seg_full_fill: cover property (first_full && second_fill);
  c_abort_seg_full_full: cover property (first_full && second_full);
  c_abort_seg_dec_fill: cover property (first_dec && second_fill);
  c_abort_seg_dec_full: cover property (first_dec && second_full);
  c_abort_seg_tb_fill: cover property (first_tb && second_fill);
  c_abort_seg_tb_full: cover property (first_tb && second_full);
  c_abort_seg_held_fill: cover property (first_held && second_fill);
  c_abort_seg_held_full: cover property (first_held && second_full);
  c_abort_seg_held_dec: cover property (first_held && second_dec);

  // The second codeword is claimed by the time the first one decodes, and
  // never decodes ahead of it
  a_abort_seg_claimed: assert property ((first_dec || first_tb || first_held) |-> !second_none);

  // The claim copies the job from the slot of its first codeword, or of the
  // entry before it, which the front end has just filled
  wire [2:0] source_state = claim_source ? slot_state1 : slot_state0;
  wire source_seg = claim_source ? slot_seg1 : slot_seg0;
  wire source_cw = claim_source ? slot_cw1 : slot_cw0;
  wire source_search = claim_source ? slot_search1 : slot_search0;
  a_claim_source: assert property (claim |-> source_state != SL_FREE && fe_slot == claim_source &&
                                              (source_search ? !source_seg && !source_cw :
                                                               source_seg && !source_cw));
  a_abort_seg_order: assert property ((first_cc || first_rr || first_full) |-> !second_dec);

  // Passes of the codeword in decode, counted from the decoder starts
  reg [1:0] passes_reg;
  reg first_slot_reg;
  reg retry_due_reg;
  reg [31:0] now_reg;
  reg [31:0] pass_start_reg;
  reg [31:0] cycles_sum_reg;

  wire [2:0] slot_state_now = be_slot ? slot_state1 : slot_state0;
  wire adapt_now = be_slot ? slot_adapt1 : slot_adapt0;
  wire [1:0] log2l_now = be_slot ? slot_log2l1 : slot_log2l0;
  wire pass_verdict = verdict_valid && (be_state == BE_DEC);
  wire retry_due = pass_verdict && !verdict_pass && adapt_now && (log2l_now < MAX_LOG2L) && (passes_reg == 2'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      passes_reg     <= 2'd0;
      retry_due_reg  <= 1'b0;
      now_reg        <= 32'd0;
      cycles_sum_reg <= 32'd0;
    end else begin
      now_reg <= now_reg + 32'd1;
      if (start_new) begin
        passes_reg     <= 2'd1;
        first_slot_reg <= pick_slot;
        retry_due_reg  <= 1'b0;
        cycles_sum_reg <= 32'd0;
      end else if (restart) begin
        passes_reg    <= passes_reg + 2'd1;
        retry_due_reg <= 1'b0;
      end else if (retry_due) begin
        retry_due_reg <= 1'b1;
      end
      if (dec_start) begin
        pass_start_reg <= now_reg;
      end
      if (pass_verdict) begin
        cycles_sum_reg <= cycles_sum_reg + (now_reg - pass_start_reg);
      end
    end
  end

  // A second pass follows a failing first verdict of an adaptive codeword below
  // MAX_L, once per codeword, on the same slot at MAX_L
  a_retry_cause: assert property (restart |-> retry_due_reg);
  a_retry_once: assert property (restart |-> passes_reg == 2'd1);
  a_retry_slot: assert property (restart |-> be_slot == first_slot_reg && read_slot == first_slot_reg &&
                                 slot_state_now == SL_DEC && dec_log2l == MAX_LOG2L);

  // A first-pass verdict that leads to a retry frees nothing and reports nothing
  a_retry_hold: assert property (retry_due |-> !verdict_taken && !join_load && !dec_cycles_valid);
  a_retry_slot_kept: assert property (retry_due |=> slot_state_now == SL_DEC &&
                                      (be_state == BE_STOP || be_state == BE_ABORT));

  // Traceback reaches the back end only from a pass whose verdict was taken
  a_tb_taken: assert property ((tb_valid || tb_done) |-> be_state == BE_TB);

  // Decode cycles add each pass from its start to its verdict
  a_retry_cycles: assert property (dec_cycles_valid |->
                                   dec_cycles == cycles_sum_reg + (now_reg - pass_start_reg));

  // Retry flags only on a decoded record, and the second only when segmented
  wire decoded_status = (dec_done_status == `OGC_ST_OK) || (dec_done_status == `OGC_ST_CRC_FAIL) ||
                        (dec_done_status == `OGC_ST_WRITE_ERR);
  a_retry_flags_status: assert property (dec_done_valid && !decoded_status |-> dec_done_retry == 2'b00);
  a_retry_flags_seg: assert property (dec_done_valid && !dec_done_seg |-> !dec_done_retry[1]);

  // LEAF of each job entry as dispatched
  reg job_leaf_reg[0:15];

  always @(posedge clk) begin
    if (dec_job_valid && dec_job_ready) begin
      job_leaf_reg[dec_job_id] <= dec_job_leaf;
    end
  end

  // Every pass of every codeword, the second codeword's and the retry's
  // included, decodes with the LEAF of its job
  a_leaf_start: assert property (dec_start |-> dec_leaf == job_leaf_reg[read_id]);

  // Mask words written into each slot since it was taken, and the flags
  // formed here from each word
  reg [31:0] words_written_reg[0:1];
  reg [63:0] flags_formed_reg[0:1];

  always @(posedge clk) begin
    if (mask_slot_wr) begin
      flags_formed_reg[mask_wr_slot][2*mask_wr_addr+`OGC_MASK_FLAG_ZERO] <= (mask_wr_data == 32'd0);
      flags_formed_reg[mask_wr_slot][2*mask_wr_addr+`OGC_MASK_FLAG_LAST] <=
          (mask_wr_data == 32'h8000_0000);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      words_written_reg[0] <= 32'd0;
      words_written_reg[1] <= 32'd0;
    end else begin
      if (take) begin
        words_written_reg[take_slot] <= 32'd0;
      end
      if (mask_slot_wr) begin
        words_written_reg[mask_wr_slot][mask_wr_addr] <= 1'b1;
      end
    end
  end

  // The flags of the N / 32 words that a pass reads are written before it starts
  wire [5:0] words_used = 6'd1 << (dec_log2n - 4'd5);
  wire [31:0] words_needed = 32'hFFFF_FFFF >> (6'd32 - words_used);
  a_flags_written: assert property (dec_start |->
      (words_written_reg[read_slot] & words_needed) == words_needed);

  // The pass starts with the flags formed from its own slot's words
  reg [63:0] start_bits;

  always @(*) begin
    for (int word = 0; word < 32; word++) begin
      start_bits[2*word+:2] = {2{words_needed[word]}};
    end
  end

  a_flags_value: assert property (dec_start |->
      ((mask_flags ^ flags_formed_reg[read_slot]) & start_bits) == 64'd0);

  // Flag bits read by the pass in its walk, from its start to its verdict
  reg walk_reg;
  reg [63:0] walk_bits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg <= 1'b0;
    end else if (dec_start) begin
      walk_reg <= 1'b1;
      walk_bits_reg <= start_bits;
    end else if (verdict_valid || dec_abort) begin
      walk_reg <= 1'b0;
    end
  end

  a_flags_stable: assert property (walk_reg |-> ((mask_flags ^ $past(mask_flags)) & walk_bits_reg) == 64'd0);

  // Search jobs, checked where the search is built
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      // s0(A): 24 ones and then A zeros through a CRC24C register, bit j the
      // coefficient of x^(23 - j)
      function automatic [23:0] syndrome_start(input [10:0] a);
        reg [23:0] crc;
        reg feedback;
        crc = 24'd0;
        for (int step = 0; step < 24 + 164; step++) begin
          if (step < 24 + a) begin
            feedback = (step < 24) ^ crc[23];
            crc = {crc[22:0], 1'b0} ^ (feedback ? 24'hB2B117 : 24'd0);
          end
        end
        for (int bit_index = 0; bit_index < 24; bit_index++) begin
          syndrome_start[bit_index] = crc[23-bit_index];
        end
      endfunction

      // A search entry decodes in downlink mode with its own s0(A), the start
      // mask of its job and no parity-check or CRC11 fields
      reg [3:0] job_rmask_reg[0:15];

      always @(posedge clk) begin
        if (dec_job_valid && dec_job_ready && dec_job_search) begin
          job_rmask_reg[dec_job_id] <= 4'b1111 >> (3'd4 - dec_job_nrnti[2:0]);
        end
      end

      a_srch_start_fields: assert property (dec_start && dec_dl |->
          !dec_crc11 && dec_npc == 2'd0 && dec_pc_pos == 30'd0 && dec_rmask == job_rmask_reg[read_id]);
      a_srch_start_syn0: assert property (dec_start && dec_dl |-> dec_syn0 == syndrome_start(dec_k - 11'd24));

      // Entries are read in order, one read for each entry the front end takes
      a_srch_read_order: assert property (srch_rd_en |-> srch_rd_ent == fe_ent && fe_search);
      a_srch_read_load: assert property (srch_rd_en |=> ent_load);

      // At most one record write open, and it is the only write open, counted
      // from the write port's commands and answers
      reg [2:0] writes_open_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          writes_open_reg <= 3'd0;
        end else begin
          writes_open_reg <= writes_open_reg + {2'd0, wr_cmd_valid && wr_cmd_ready} - {2'd0, wr_done_valid};
        end
      end

      a_srch_one_record: assert property (record_start |-> !record_open && pend_count == 2'd0 &&
                                                           writes_open_reg == 3'd0);

      // Records of one search in entry order, each at OUT_ADDR + 32 h
      reg [4:0] last_record_reg;
      reg [3:0] records_reg;
      reg [ADDR_WIDTH-1:0] record_base_reg;

      always @(posedge clk) begin
        if (record_load) begin
          record_base_reg <= record_base;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          last_record_reg <= 5'd0;
          records_reg     <= 4'd0;
        end else if (push_srch) begin
          last_record_reg <= 5'd0;
          records_reg     <= 4'd0;
        end else begin
          if (record_load) begin
            last_record_reg <= {1'b0, record_entry} + 5'd1;
          end
          if (record_start) begin
            records_reg <= records_reg + 4'd1;
          end
        end
      end

      a_srch_record_order: assert property (record_load |-> {1'b0, record_entry} >= last_record_reg);
      a_srch_record_addr: assert property (record_start |-> wr_cmd_addr == record_base_reg + {records_reg, 5'd0} &&
                                                             wr_cmd_len == 16'd32);

      // The completion counts exactly the records whose write started
      a_srch_hit_count: assert property (push_srch |-> srch_hits == records_reg);

      // No entry of a search decodes after an entry before it hit a read error
      reg read_err_reg;
      reg [3:0] read_err_id_reg;
      reg [3:0] read_err_ent_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          read_err_reg <= 1'b0;
        end else if (fe_end && fe_search && fe_end_status == `OGC_ST_READ_ERR) begin
          read_err_reg     <= 1'b1;
          read_err_id_reg  <= fe_id;
          read_err_ent_reg <= fe_ent;
        end else if (dec_done_valid && dec_done_ready && dec_done_id == read_err_id_reg) begin
          read_err_reg <= 1'b0;
        end
      end

      a_srch_no_decode_after_error: assert property (dec_start && dec_dl && read_err_reg &&
                                                     read_id == read_err_id_reg |-> read_ent < read_err_ent_reg);
    end else begin : g_no_search
      // Every search output stays 0, and no search is taken
      a_no_search_outputs: assert property (!dec_dl && !srch_rd_en && !record_start && !push_srch &&
                                            dec_syn0 == 24'd0 && !dec_full && dec_rnti == 64'd0 &&
                                            dec_rmask == 4'd0 && srch_rd_id == 4'd0 &&
                                            search_events == 3'd0);
      a_no_search_counts: assert property (dec_done_valid |-> dec_done_hits == 4'd0 && dec_done_early == 4'd0);
      a_no_search_taken: assert property (dec_job_valid && dec_job_ready |-> !dec_job_search);
    end
  endgenerate

  // One completion for every search dispatched, none for a search not held
  reg [15:0] search_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      search_held_reg <= 16'd0;
    end else begin
      if (dec_job_valid && dec_job_ready && dec_job_search) begin
        search_held_reg[dec_job_id] <= 1'b1;
      end
      if (dec_done_valid && dec_done_ready) begin
        search_held_reg[dec_done_id] <= 1'b0;
      end
    end
  end

  a_srch_dispatch_free: assert property (dec_job_valid && dec_job_ready && dec_job_search |->
                                         !search_held_reg[dec_job_id]);
  a_srch_counts_only_search: assert property (dec_done_valid && !search_held_reg[dec_done_id] |->
                                              dec_done_hits == 4'd0 && dec_done_early == 4'd0);

endmodule

bind ogc_seq ogc_seq_chk #(
    .ADDR_WIDTH (ADDR_WIDTH),
    .MAX_L      (MAX_L),
    .ENABLE_SRCH(ENABLE_SRCH)
) u_seq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pend_in_valid (u_back.pend_in_valid),
    .pend_in_ready (u_back.pend_in_ready),
    .pend_out_valid(u_back.pend_out_valid),
    .record_open   (u_back.record_open),
    .wr_done_valid (be_wr_done_valid),
    .done_in_valid (u_back.done_in_valid),
    .done_in_ready (u_back.done_in_ready),
    .dec_start     (dec_start),
    .dec_busy      (dec_busy),
    .dec_done_valid(dec_done_valid),
    .dec_done_ready(dec_done_ready),
    .be_done_valid (be_done_valid),
    .be_done_ready (be_done_ready),
    .done_out_data (u_back.done_out_data[36:0]),
    .comb_end_valid(comb_end_valid),
    .tb_valid      (tb_valid),
    .join_ready    (u_back.join_ready),
    .join_state    (u_back.u_join.state_reg),
    .join_cancel   (u_back.join_cancel),
    .start_second  (slot_cw_reg[pick_slot]),
    .push_sources  ({u_back.push_wr, u_back.push_drop, u_back.push_fe, u_back.push_be, u_back.push_skip}),
    .pend_cycles   (u_back.be_cycles_reg),
    .wr_cmd_valid  (be_wr_cmd_valid),
    .wr_cmd_ready  (be_wr_cmd_ready),
    .wr_cmd_addr   (be_wr_cmd_addr),
    .wr_cmd_len    (be_wr_cmd_len),
    .wr_data_valid (be_wr_data_valid),
    .wr_data_ready (be_wr_data_ready),
    .wr_data       (be_wr_data),
    .wr_data_last  (be_wr_data_last),
    .dec_abort_valid(dec_abort_valid),
    .dec_abort_id  (dec_abort_id),
    .fe_state      (u_front.fe_state_reg),
    .fe_id         (slot_id_reg[u_front.fe_slot_reg]),
    .fe_seg        (u_front.fe_seg_reg),
    .fe_cw         (u_front.fe_cw_reg),
    .slot_state0   (slot_state_reg[0]),
    .slot_state1   (slot_state_reg[1]),
    .slot_id0      (slot_id_reg[0]),
    .slot_id1      (slot_id_reg[1]),
    .slot_seg0     (slot_seg_reg[0]),
    .slot_seg1     (slot_seg_reg[1]),
    .slot_cw0      (slot_cw_reg[0]),
    .slot_cw1      (slot_cw_reg[1]),
    .slot_search0  (slot_search[0]),
    .slot_search1  (slot_search[1]),
    .claim         (claim),
    .claim_source  (other_slot),
    .fe_slot       (u_front.fe_slot_reg),
    .be_state      (u_back.be_state_reg),
    .be_slot       (u_back.be_slot_reg),
    .be_id         (u_back.be_id_reg),
    .join_seg      (u_back.u_join.load_seg_reg),
    .join_cw       (u_back.u_join.cw_reg),
    .start_new     (start),
    .restart       (restart),
    .pick_slot     (pick_slot),
    .read_slot     (read_slot),
    .dec_log2l     (dec_log2l),
    .slot_adapt0   (slot_adapt_reg[0]),
    .slot_adapt1   (slot_adapt_reg[1]),
    .slot_log2l0   (slot_log2l_reg[0]),
    .slot_log2l1   (slot_log2l_reg[1]),
    .verdict_valid (verdict_valid),
    .verdict_pass  (verdict_pass),
    .verdict_taken (verdict_taken),
    .join_load     (u_back.u_join.load_valid),
    .tb_done       (tb_done),
    .dec_cycles_valid(dec_cycles_valid),
    .dec_cycles    (dec_cycles),
    .dec_done_status(dec_done_status),
    .dec_done_seg  (dec_done_seg),
    .dec_done_retry(dec_done_retry),
    .dec_job_valid (dec_job_valid),
    .dec_job_ready (dec_job_ready),
    .dec_job_id    (dec_job_id),
    .dec_job_leaf  (dec_job_leaf),
    .read_id       (slot_id_reg[read_slot]),
    .dec_leaf      (dec_leaf),
    .dec_abort     (dec_abort),
    .dec_log2n     (dec_log2n),
    .take          (accept || claim),
    .take_slot     (free_slot),
    .mask_slot_wr  (mask_slot_wr),
    .mask_wr_slot  (mask_wr_target[0]),
    .mask_wr_addr  (mask_wr_addr),
    .mask_wr_data  (mask_wr_data),
    .mask_flags    (mask_flags),
    .dec_job_search(dec_job_search),
    .dec_job_nrnti ({1'b0, dec_job_nrnti}),
    .dec_dl        (dec_dl),
    .dec_crc11     (dec_crc11),
    .dec_npc       (dec_npc),
    .dec_pc_pos    (dec_pc_pos),
    .dec_k         (dec_k),
    .dec_syn0      (dec_syn0),
    .dec_rmask     (dec_rmask),
    .read_ent      (read_ent),
    .srch_rd_en    (srch_rd_en),
    .srch_rd_ent   (srch_rd_ent),
    .ent_load      (ent_load),
    .fe_search     (fe_search),
    .fe_ent        (srch_rd_ent),
    .fe_end        (fe_end),
    .fe_end_status (u_front.fe_end_status),
    .record_start  (u_back.join_record_start),
    .record_load   (u_back.join_load && u_back.be_search),
    .record_entry  (read_ent),
    .pend_count    (u_back.pend_count),
    .record_base   (u_back.be_out_addr),
    .push_srch     (u_back.push_srch),
    .dec_done_id   (dec_done_id),
    .srch_hits     (u_back.srch_hits),
    .dec_done_hits (dec_done_hits),
    .dec_done_early(dec_done_early),
    .verdict_early (verdict_early),
    .dec_full      (dec_full),
    .dec_rnti      (dec_rnti),
    .srch_rd_id    (srch_rd_id),
    .search_events ({srch_ent_event, srch_early_event, srch_hit_event})
);
