// Job queue checker

module ogc_jobq_chk #(
    parameter ADDR_WIDTH = 40
) (
    input wire                  clk,
    input wire                  rst_n,
    // Ports
    input wire                  rd_cmd_valid,
    input wire                  rd_cmd_ready,
    input wire [ADDR_WIDTH-1:0] rd_cmd_addr,
    input wire [          15:0] rd_cmd_len,
    input wire                  rd_data_valid,
    input wire                  rd_data_ready,
    input wire [         127:0] rd_data,
    input wire                  rd_data_last,
    input wire                  rd_data_err,
    input wire                  wr_cmd_valid,
    input wire                  wr_cmd_ready,
    input wire [ADDR_WIDTH-1:0] wr_cmd_addr,
    input wire [          15:0] wr_cmd_len,
    input wire                  wr_data_valid,
    input wire                  wr_data_ready,
    input wire [         127:0] wr_data,
    input wire                  wr_data_last,
    input wire                  wr_done_valid,
    input wire                  wr_done_err,
    input wire                  dec_job_valid,
    input wire                  dec_job_ready,
    input wire [           3:0] dec_job_id,
    input wire [          10:0] dec_job_a,
    input wire [          13:0] dec_job_e,
    input wire [ADDR_WIDTH-1:0] dec_job_in_addr,
    input wire                  dec_job_adapt,
    input wire [           1:0] dec_job_comb_op,
    input wire [           4:0] dec_job_comb_ctx,
    input wire                  dec_job_seg,
    input wire                  dec_job_search,
    input wire                  dec_job_short,
    input wire [           3:0] dec_job_qm,
    input wire [          31:0] comb_busy,
    input wire                  dec_done_valid,
    input wire                  dec_done_ready,
    input wire [           3:0] dec_done_id,
    input wire [           3:0] dec_done_status,
    input wire [           1:0] dec_done_crc,
    input wire                  dec_done_seg,
    input wire [           1:0] dec_done_retry,
    input wire [          31:0] dec_done_cycles,
    input wire [          10:0] dec_done_corr,
    input wire [          10:0] dec_done_margin,
    input wire                  enc_job_valid,
    input wire                  enc_job_ready,
    input wire [           3:0] enc_job_id,
    input wire [          10:0] enc_job_a,
    input wire [          13:0] enc_job_e,
    input wire [ADDR_WIDTH-1:0] enc_job_in_addr,
    input wire                  enc_done_valid,
    input wire                  enc_done_ready,
    input wire [           3:0] enc_done_id,
    input wire [           3:0] enc_done_status,
    input wire                  dec_abort_valid,
    input wire [           3:0] dec_abort_id,
    input wire                  enc_abort_valid,
    input wire [           3:0] enc_abort_id,
    input wire                  abort_req_valid,
    input wire [           1:0] abort_req_ring,
    input wire [           7:0] abort_req_index,
    input wire [           1:0] abort_status,
    input wire                  abort_done_event,
    input wire [          31:0] ring_prod,
    input wire [          31:0] ring_cons,
    input wire [          15:0] ring_log2size,
    input wire                  ring_fatal,
    // Internal state
    input wire [           1:0] entry_state_reg  [0:15],
    input wire [           1:0] entry_ring_reg   [0:15],
    input wire [           3:0] entry_index_reg  [0:15],
    input wire [          15:0] entry_enc_reg,
    input wire [          15:0] entry_invalid_reg,
    input wire [          15:0] entry_abort_reg,
    input wire [          15:0] occupancy_flat,
    input wire [          11:0] waiting_flat,
    input wire                  commit,
    input wire [           3:0] desc_id_reg,
    input wire                  take_valid,
    input wire [           3:0] take_id,
    input wire                  free_valid,
    input wire [           3:0] free_id,
    input wire                  command_end,
    input wire [           1:0] desc_reg,
    input wire [           2:0] head_count,
    input wire                  head_valid,
    input wire                  abort_busy,
    input wire [           3:0] record_id,
    // Abort-bit RAM
    input wire                  bits_ready,
    input wire                  bits_set_en,
    input wire [           9:0] bits_set_addr,
    input wire                  bits_clear_en,
    input wire [           9:0] bits_clear_addr,
    input wire                  bits_read_valid,
    input wire                  bits_read_bit
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_ACTIVE = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;
  localparam [1:0] ST_CPL = 2'd3;

  // Jobs an engine holds, from its dispatch handshake to its result
  reg [15:0] running_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 16'd0;
    end else begin
      if (dec_done_valid && dec_done_ready) running_reg[dec_done_id] <= 1'b0;
      if (enc_done_valid && enc_done_ready) running_reg[enc_done_id] <= 1'b0;
      if (dec_job_valid && dec_job_ready) running_reg[dec_job_id] <= 1'b1;
      if (enc_job_valid && enc_job_ready) running_reg[enc_job_id] <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Nothing offered or accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !rd_cmd_valid && !rd_data_ready && !wr_cmd_valid &&
      !wr_data_valid && !dec_job_valid && !enc_job_valid && !dec_done_ready && !enc_done_ready &&
      !dec_abort_valid && !enc_abort_valid);

  // Handshake stability, own outputs
  a_rd_cmd_stable :
  assert property (rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      rd_cmd_addr
  ) && $stable(
      rd_cmd_len
  ));
  a_wr_cmd_stable :
  assert property (wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(
      wr_cmd_addr
  ) && $stable(
      wr_cmd_len
  ));
  a_wr_data_stable :
  assert property (wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ) && $stable(
      wr_data_last
  ));

  // A job offer holds until it is taken, or is withdrawn in the cycle that
  // the engine abort names its job
  a_dec_job_stable :
  assert property (dec_job_valid && !dec_job_ready |=> (dec_job_valid && $stable(
      dec_job_id
  ) && $stable(
      dec_job_a
  ) && $stable(
      dec_job_e
  ) && $stable(
      dec_job_in_addr
  ) && $stable(
      dec_job_adapt
  )) || (!dec_job_valid && dec_abort_valid && dec_abort_id == $past(
      dec_job_id
  )));
  a_enc_job_stable :
  assert property (enc_job_valid && !enc_job_ready |=> (enc_job_valid && $stable(
      enc_job_id
  ) && $stable(
      enc_job_a
  ) && $stable(
      enc_job_e
  ) && $stable(
      enc_job_in_addr
  )) || (!enc_job_valid && enc_abort_valid && enc_abort_id == $past(
      enc_job_id
  )));

  // Handshake stability, inputs from the DMA and the engines
  a_rd_data_stable :
  assert property (rd_data_valid && !rd_data_ready |=> rd_data_valid && $stable(
      rd_data
  ) && $stable(
      rd_data_last
  ) && $stable(
      rd_data_err
  ));
  a_dec_done_stable :
  assert property (dec_done_valid && !dec_done_ready |=> dec_done_valid && $stable(
      dec_done_id
  ) && $stable(
      dec_done_status
  ));
  a_enc_done_stable :
  assert property (enc_done_valid && !enc_done_ready |=> enc_done_valid && $stable(
      enc_done_id
  ) && $stable(
      enc_done_status
  ));

  // Descriptor reads are whole descriptors and end where counted
  a_rd_len :
  assert property (rd_cmd_valid |-> rd_cmd_len != 0 && rd_cmd_len <= 256 && rd_cmd_len[5:0] == 0);
  a_rd_data_owned :
  assert property (rd_data_valid |-> head_valid);
  a_command_end :
  assert property (command_end |-> {1'b0, desc_reg} == head_count - 3'd1);

  // Only validated jobs of the right type are offered, from the queued state
  a_dec_valid_job :
  assert property (dec_job_valid |->
      entry_state_reg[dec_job_id] == ST_ACTIVE && !running_reg[dec_job_id] &&
      !entry_invalid_reg[dec_job_id] && !entry_enc_reg[dec_job_id]);
  a_enc_valid_job :
  assert property (enc_job_valid |->
      entry_state_reg[enc_job_id] == ST_ACTIVE && !running_reg[enc_job_id] &&
      !entry_invalid_reg[enc_job_id] && entry_enc_reg[enc_job_id]);

  // A job whose abort bit is set is never offered, so no engine takes it
  a_dec_offer_not_aborted :
  assert property (dec_job_valid |-> !entry_abort_reg[dec_job_id]);
  a_enc_offer_not_aborted :
  assert property (enc_job_valid |-> !entry_abort_reg[enc_job_id]);

  // A combining decode is never offered on a busy context, including the
  // cycle of its handshake
  a_dec_ctx_free :
  assert property (dec_job_valid && dec_job_comb_op != 2'd0 |-> !comb_busy[dec_job_comb_ctx]);

  // Engines return only jobs they run
  a_dec_done_running :
  assert property (dec_done_valid && dec_done_ready |->
      entry_state_reg[dec_done_id] == ST_ACTIVE && running_reg[dec_done_id] && !entry_enc_reg[dec_done_id]);
  a_enc_done_running :
  assert property (enc_done_valid && enc_done_ready |->
      entry_state_reg[enc_done_id] == ST_ACTIVE && running_reg[enc_done_id] && entry_enc_reg[enc_done_id]);

  // Exactly one record per job: a record starts only from a finished job and
  // a place is freed only by its own record's response
  a_commit_free :
  assert property (commit |-> entry_state_reg[desc_id_reg] == ST_FREE);
  a_take_done :
  assert property (take_valid |-> entry_state_reg[take_id] == ST_DONE);
  a_free_cpl :
  assert property (free_valid |-> entry_state_reg[free_id] == ST_CPL);
  a_no_record_after_fatal :
  assert property (ring_fatal |-> !take_valid);

  // One record write outstanding at most: a command is offered only once the
  // previous record's response is in, and never after a failed one
  reg records_open_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      records_open_reg <= 1'b0;
    end else if (wr_cmd_valid && wr_cmd_ready) begin
      records_open_reg <= 1'b1;
    end else if (wr_done_valid) begin
      records_open_reg <= 1'b0;
    end
  end

  a_one_record_open :
  assert property (wr_cmd_valid |-> !records_open_reg);
  a_response_owed :
  assert property (wr_done_valid |-> records_open_reg);
  a_fatal_on_error :
  assert property (wr_done_valid && wr_done_err |=> ring_fatal);
  a_no_command_after_fatal :
  assert property (ring_fatal |-> !wr_cmd_valid && !wr_data_valid);

  genvar entry;
  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_entry
      wire [1:0] state = entry_state_reg[entry];
      wire       freed = free_valid && free_id == entry;
      wire       taken = take_valid && take_id == entry;

      reg  [1:0] last_state_reg;
      reg        last_freed_reg;
      reg        last_taken_reg;

      // Previous cycle, kept by hand for the transition checks
      // Forget the state from before a reset, which left the entry free
      always @(posedge clk) begin
        last_state_reg <= rst_n ? state : ST_FREE;
        last_freed_reg <= freed;
        last_taken_reg <= taken;
      end

      a_enter_free :
      assert property (state == ST_FREE && last_state_reg != ST_FREE |-> last_freed_reg);
      a_enter_cpl :
      assert property (state == ST_CPL && last_state_reg != ST_CPL |-> last_taken_reg);
      a_leave_cpl :
      assert property (last_state_reg == ST_CPL && state != ST_CPL |-> state == ST_FREE);
    end
  endgenerate

  // Records per ring in index order
  reg [7:0] next_record_reg[0:3];
  integer ring_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring_index = 0; ring_index < 4; ring_index = ring_index + 1)
      next_record_reg[ring_index] <= 8'd0;
    end else if (take_valid) begin
      next_record_reg[entry_ring_reg[take_id]] <= (next_record_reg[entry_ring_reg[take_id]] + 8'd1) &
          ((ring_log2size[4*entry_ring_reg[take_id]+:4] >= 4'd8) ? 8'hFF :
           ~(8'hFF << ring_log2size[4*entry_ring_reg[take_id]+:4]));
    end
  end
  a_record_order :
  assert property (take_valid |-> entry_index_reg[take_id] == next_record_reg[entry_ring_reg[take_id]][3:0]);

  // Table occupancy limits
  function automatic integer shared_used(input [15:0] occupancy);
    integer ring;
    begin
      shared_used = 0;
      for (ring = 0; ring < 4; ring = ring + 1) begin
        if (occupancy[4*ring+:4] > 2) shared_used = shared_used + occupancy[4*ring+:4] - 2;
      end
    end
  endfunction

  function automatic integer busy_entries(input integer unused);
    integer job;
    begin
      busy_entries = 0;
      for (job = 0; job < 16; job = job + 1) begin
        if (entry_state_reg[job] != ST_FREE) busy_entries = busy_entries + 1;
      end
    end
  endfunction

  a_shared_limit :
  assert property (shared_used(occupancy_flat) <= 8);
  a_entries_reserved :
  assert property (busy_entries(
      0
  ) <= occupancy_flat[3:0] + occupancy_flat[7:4] + occupancy_flat[11:8] + occupancy_flat[15:12]);
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_ring
      a_ring_limit :
      assert property (occupancy_flat[4*entry+:4] <= 10);
      a_waiting_limit :
      assert property (waiting_flat[3*entry+:3] <= 4);
    end
  endgenerate

  // Abort bits: nothing reads or writes the RAM before the sweep ends, one
  // update a cycle, and every read returns the bit that a flop array would
  a_bits_after_sweep :
  assert property ((bits_set_en || bits_clear_en || rd_cmd_valid) |-> bits_ready);
  a_bits_one_update :
  assert property (!(bits_set_en && bits_clear_en));
  a_bits_spacing :
  assert property (bits_set_en || bits_clear_en |=> !bits_set_en && !bits_clear_en);

  reg [1023:0] bits_shadow_reg;
  reg          bits_expect_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      bits_shadow_reg <= {1024{1'b0}};
    end else begin
      if (bits_clear_en) begin
        bits_expect_reg <= bits_shadow_reg[bits_clear_addr];
        bits_shadow_reg[bits_clear_addr] <= 1'b0;
      end
      if (bits_set_en) begin
        bits_shadow_reg[bits_set_addr] <= 1'b1;
      end
    end
  end
  a_bits_read :
  assert property (bits_read_valid |-> bits_read_bit == bits_expect_reg);

  // Records as they leave on the write port, checked against the rings and
  // the abort requests. The job-queue proof carries the same properties.
  localparam [3:0] ST_ABORTED = 4'd6;
  localparam [1:0] ABORT_FOUND = 2'd2;
  localparam [1:0] ABORT_NOT_FOUND = 2'd3;

  function automatic [7:0] index_mask(input [3:0] log2size);
    index_mask = (log2size >= 4'd8) ? 8'hFF : ~(8'hFF << log2size);
  endfunction

  wire          record = wr_data_valid && wr_data_ready;
  wire [   7:0] record_index = wr_data[39:32];
  wire [   1:0] record_ring = wr_data[41:40];
  wire [   3:0] record_status = wr_data[51:48];
  wire          record_aborted = record && record_status == ST_ABORTED;
  wire [   7:0] record_mask = index_mask(ring_log2size[4*record_ring+:4]);
  wire [   7:0] record_prod = ring_prod[8*record_ring+:8] & record_mask;

  reg  [   7:0] expect_reg                                                [0:3];
  wire [   7:0] record_expect = expect_reg[record_ring] & record_mask;

  // Keep the request, whether its job was posted, and its record if one left
  reg           abort_pending_reg;
  reg  [   1:0] abort_ring_reg;
  reg  [   7:0] abort_index_reg;
  reg           abort_exists_reg;
  reg           abort_recorded_reg;
  reg           abort_recorded_ok_reg;
  reg           abort_recorded_unflagged_reg;
  reg  [1023:0] found_reg;

  function automatic job_posted(input [1:0] ring, input [7:0] index, input [7:0] expect_index,
                                input [31:0] prod, input [15:0] log2size);
    reg [7:0] mask;
    begin
      mask = index_mask(log2size[4*ring+:4]);
      job_posted = (index & mask) == index &&
          ((index - expect_index) & mask) < ((prod[8*ring+:8] - expect_index) & mask);
    end
  endfunction

  wire abort_exists_now = job_posted(
      abort_ring_reg, abort_index_reg, expect_reg[abort_ring_reg], ring_prod, ring_log2size
  );
  wire abort_hits_record = abort_pending_reg && record && record_ring == abort_ring_reg &&
      record_index == abort_index_reg;
  wire abort_done = abort_done_event && abort_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring_index = 0; ring_index < 4; ring_index = ring_index + 1) begin
        expect_reg[ring_index] <= 8'd0;
      end
      abort_pending_reg <= 1'b0;
      found_reg         <= {1024{1'b0}};
    end else begin
      if (record) begin
        expect_reg[record_ring] <= (record_expect + 8'd1) & record_mask;
        found_reg[{record_ring, record_index}] <= 1'b0;
      end
      if (abort_done) begin
        abort_pending_reg <= 1'b0;
        if (abort_status == ABORT_FOUND && !abort_recorded_reg && !abort_hits_record) begin
          found_reg[{abort_ring_reg, abort_index_reg}] <= 1'b1;
        end
      end
      if (abort_req_valid) begin
        abort_pending_reg <= 1'b1;
        abort_ring_reg <= abort_req_ring;
        abort_index_reg <= abort_req_index;
        abort_exists_reg <= job_posted(
            abort_req_ring, abort_req_index, expect_reg[abort_req_ring], ring_prod, ring_log2size
        );
        abort_recorded_reg <= 1'b0;
        abort_recorded_ok_reg <= 1'b0;
        abort_recorded_unflagged_reg <= 1'b0;
      end
      if (abort_hits_record && !abort_done) begin
        abort_recorded_reg <= 1'b1;
        abort_recorded_ok_reg <= !record_aborted;
        abort_recorded_unflagged_reg <= record_aborted && !found_reg[{record_ring, record_index}];
      end
    end
  end

  // One record per posted job, in index order per ring
  a_record_next :
  assert property (record |-> record_index == record_expect);
  a_record_posted :
  assert property (record |-> record_prod != record_expect);

  // ABORTED only for a job whose abort was found or is being worked on
  a_aborted_found :
  assert property (record_aborted |-> found_reg[{record_ring, record_index}] || abort_hits_record);

  // A found abort gives ABORTED
  a_found_aborted :
  assert property (record && found_reg[{record_ring, record_index}] |-> record_status == ST_ABORTED);

  // Found names a posted job that has not completed normally
  a_found_posted :
  assert property (abort_done && abort_status == ABORT_FOUND |->
                   (abort_exists_reg || abort_exists_now) && !abort_recorded_ok_reg &&
                   !(abort_hits_record && !record_aborted));

  // Not found leaves the job as it was
  a_not_found_untouched :
  assert property (abort_done && abort_status == ABORT_NOT_FOUND |->
                   !abort_recorded_unflagged_reg &&
                   !(abort_hits_record && record_aborted && !found_reg[{record_ring, record_index}]));

  // Every request ends with one report
  a_abort_report :
  assert property (abort_done_event |->
                   abort_pending_reg && (abort_status == ABORT_FOUND || abort_status == ABORT_NOT_FOUND));

  // Abort requests are never lost
  a_abort_room :
  assert property (abort_req_valid |-> !abort_busy);

  // Short-code decodes: offered with A of 1 to 11, a valid Qm for A of 1 and
  // 2, and none of the polar-only fields. Every other decode has A of 12 or
  // more, or is a search.
  wire dec_job_qm_ok = (dec_job_qm == 4'd1) || (dec_job_qm == 4'd2) || (dec_job_qm == 4'd4) ||
      (dec_job_qm == 4'd6) || (dec_job_qm == 4'd8);

  a_short_job_fields :
  assert property (dec_job_valid && dec_job_short |->
                   dec_job_a != 11'd0 && dec_job_a <= 11'd11 && !dec_job_search && !dec_job_seg &&
                   !dec_job_adapt && dec_job_comb_op == 2'd0 && (dec_job_a > 11'd2 || dec_job_qm_ok));
  a_short_job_kind :
  assert property (dec_job_valid && !dec_job_short && !dec_job_search |-> dec_job_a >= 11'd12);

  // The record of a short-code decode that its engine answered has word 2
  // from the answer's 10 cycle bits, word 3 from its CORR and MARGIN with
  // OK and WRITE_ERR only, and no CRC, SEG or retry flags. Other records
  // carry no MARGIN bits.
  localparam [3:0] ST_OK = 4'd0;
  localparam [3:0] ST_WRITE_ERR = 4'd5;

  reg [15:0] short_reg;
  reg [15:0] answered_reg;
  reg [31:0] short_word2_reg[0:15];
  reg [31:0] short_word3_reg[0:15];

  always @(posedge clk) begin
    if (!rst_n) begin
      short_reg    <= 16'd0;
      answered_reg <= 16'd0;
    end else begin
      if (commit) begin
        short_reg[desc_id_reg]    <= 1'b0;
        answered_reg[desc_id_reg] <= 1'b0;
      end
      if (dec_job_valid && dec_job_ready) short_reg[dec_job_id] <= dec_job_short;
      if (dec_done_valid && dec_done_ready) answered_reg[dec_done_id] <= 1'b1;
    end
    if (dec_done_valid && dec_done_ready) begin
      short_word2_reg[dec_done_id] <= {22'd0, dec_done_cycles[9:0]};
      short_word3_reg[dec_done_id] <= {5'd0, dec_done_margin, 5'd0, dec_done_corr};
    end
  end

  wire record_short = short_reg[record_id] && answered_reg[record_id];
  wire record_decision = record_status == ST_OK || record_status == ST_WRITE_ERR;

  a_short_record_words :
  assert property (record && record_short |->
                   wr_data[60:56] == 5'd0 && wr_data[95:64] == short_word2_reg[record_id] &&
                   wr_data[127:96] == (record_decision ? short_word3_reg[record_id] : 32'd0));
  a_other_record_margin :
  assert property (record && !short_reg[record_id] |-> wr_data[122:112] == 11'd0);

  // A short-code decode is answered with CYCLES below 2^10, every other
  // decode with CORR and MARGIN 0
  a_short_done_cycles :
  assert property (dec_done_valid && short_reg[dec_done_id] |-> dec_done_cycles[31:10] == 22'd0);
  a_other_done_corr :
  assert property (dec_done_valid && !short_reg[dec_done_id] |->
                   dec_done_corr == 11'd0 && dec_done_margin == 11'd0);

endmodule
