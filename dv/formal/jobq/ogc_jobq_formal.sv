// Formal harness of the job queues

`include "ogc_defines.vh"

module ogc_jobq_formal #(
    parameter ADDR_WIDTH = 16,
    parameter ENABLE_ENC = 1
) (
    input wire clk,
    input wire rst_n,

    // Software
    input wire [               31:0] ring_prod,
    input wire [ `OGC_NUM_RINGS-1:0] ring_enable,
    input wire [ `OGC_NUM_RINGS-1:0] ring_enable_set,
    input wire [  `OGC_CQ_IDX_W-1:0] cq_cons,
    input wire                       abort_req_valid,
    input wire [    `OGC_RING_W-1:0] abort_req_ring,
    input wire [`OGC_RING_IDX_W-1:0] abort_req_index,

    // Memory
    input wire       rd_cmd_ready,
    input wire       rd_data_valid,
    input wire [2:0] desc_opcode,
    input wire [1:0] desc_log2l,
    input wire [1:0] desc_comb_op,
    input wire       desc_comb_ctx,
    input wire       desc_bad,
    input wire       desc_adapt,
    input wire       desc_long,
    input wire       rd_data_last,
    input wire       rd_data_err,
    input wire       wr_cmd_ready,
    input wire       wr_data_ready,
    input wire       wr_done_valid,
    input wire       wr_done_err,

    // Engines
    input wire                      dec_job_ready,
    input wire                      dec_done_valid,
    input wire [    `OGC_JOB_W-1:0] dec_done_id,
    input wire [ `OGC_STATUS_W-1:0] dec_done_status,
    input wire [                1:0] dec_done_retry,
    input wire [                3:0] dec_done_hits,
    input wire                      srch_rd_en,
    input wire [    `OGC_JOB_W-1:0] srch_rd_id,
    input wire [`OGC_SRCH_ENT_W-1:0] srch_rd_ent,
    input wire [`OGC_COMB_CTXS-1:0] comb_busy,
    input wire                      enc_job_ready,
    input wire                      enc_done_valid,
    input wire [    `OGC_JOB_W-1:0] enc_done_id,
    input wire [ `OGC_STATUS_W-1:0] enc_done_status
);

  localparam RINGS = `OGC_NUM_RINGS;
  localparam JOBS = `OGC_JOBS;
  localparam JOB_W = `OGC_JOB_W;
  localparam IDX_W = `OGC_RING_IDX_W;
  localparam CQ_W = `OGC_CQ_IDX_W;
  localparam AW = ADDR_WIDTH;

  // Two rings of four entries and a completion ring of four records. A job
  // is named by its slot, the ring number above the ring index.
  localparam USED_RINGS = 2;
  localparam SIZE_W = 2;
  localparam SLOTS = 8;
  localparam [3:0] LOG2SIZE = 4'd2;

  // Ring 1 starts at 0x100, so a read address gives ring and index
  localparam [RINGS*AW-1:0] RING_BASE = {{(2 * AW) {1'b0}}, 16'h0100, 16'h0000};

  // Record writer timing. A record leaves within RECORD_CYCLES cycles per
  // ring in use in which the writer does not wait for memory or for room.
  localparam RECORD_CYCLES = 4;
  localparam PROGRESS_CYCLES = USED_RINGS * RECORD_CYCLES;

  // Bounds of the deep check: a record-write port is ready after at most
  // MEM_WAIT cycles of waiting, a response comes within RESP_WAIT cycles of
  // being owed, and an engine answers within ENGINE_WAIT cycles
  localparam [1:0] MEM_WAIT = 2'd2;
  localparam [2:0] RESP_WAIT = 3'd3;
  localparam [2:0] ENGINE_WAIT = 3'd6;
  localparam PROGRESS_TOTAL_CYCLES = 20;

  integer r;
  integer i;

  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  // Descriptor reads: beats owed and first slot of every read in flight
  reg [2:0] read_beats_reg[0:7];
  reg [2:0] read_slot_reg[0:7];
  reg [2:0] read_count_reg;
  reg [3:0] beat_reg;

  wire rd_cmd_valid;
  wire [AW-1:0] rd_cmd_addr;
  wire [`OGC_DMA_LEN_W-1:0] rd_cmd_len;
  wire rd_data_ready;
  wire read_cmd = rd_cmd_valid && rd_cmd_ready;
  wire read_beat = rd_data_valid && rd_data_ready;
  wire [2:0] cmd_slot = {rd_cmd_addr[8], rd_cmd_addr[7:6]};
  wire [4:0] head_beats = {read_beats_reg[0], 2'd0};
  wire head_last = ({1'b0, beat_reg} + 5'd1 == head_beats);
  wire [2:0] beat_slot = {read_slot_reg[0][2], read_slot_reg[0][1:0] + beat_reg[3:2]};
  wire [1:0] beat_in_desc = beat_reg[1:0];

  // Descriptor beats from a few free fields. A = 32 and E = 200 pass every
  // opcode's checks, E = 0 fails them all. A long descriptor (A = 360,
  // E = 1,088) is a valid segmented decode and an invalid encode. A search
  // has one RNTI and one entry (CCE 0 at AL 1 with A0) when it is not bad,
  // so the long one fails its size check. The tag and the input address
  // carry the slot, so records and dispatched jobs name their descriptor.
  wire [`OGC_A_W-1:0] desc_a = desc_long ? `OGC_A_W'd360 : `OGC_A_W'd32;
  wire [`OGC_E_W-1:0] desc_e = desc_bad ? `OGC_E_W'd0 : desc_long ? `OGC_E_W'd1088 : `OGC_E_W'd200;
  wire [31:0] desc_word0 = {
    1'b0,
    3'd1,
    3'd0,
    !desc_bad,
    3'd0,
    4'd0,
    desc_comb_ctx,
    2'd0,
    desc_comb_op,
    desc_adapt,
    5'd0,
    desc_log2l,
    1'd0,
    desc_opcode
  };
  wire [31:0] desc_tag = {28'd0, 1'b1, beat_slot};
  wire [31:0] desc_word2 = {2'd0, desc_e, 5'd0, desc_a};
  wire [31:0] desc_word4 = {29'd0, beat_slot};
  wire [`OGC_AXI_DATA_W-1:0] rd_data = (beat_in_desc == 2'd0) ?
      {32'd0, desc_word2, desc_tag, desc_word0} :
      (beat_in_desc == 2'd1) ? {96'd0, desc_word4} : {`OGC_AXI_DATA_W{1'b0}};

  wire abort_req_ready;
  wire [31:0] ring_cons;
  wire [RINGS-1:0] ring_halted;
  wire ring_fatal;
  wire [CQ_W-1:0] cq_prod;
  wire cpl_event;
  wire [`OGC_STATUS_W-1:0] cpl_status;
  wire [RINGS-1:0] halt_event;
  wire fatal_event;
  wire fetch_err_event;
  wire [1:0] abort_status;
  wire abort_done_event;
  wire wr_cmd_valid;
  wire [AW-1:0] wr_cmd_addr;
  wire [`OGC_DMA_LEN_W-1:0] wr_cmd_len;
  wire wr_data_valid;
  wire [`OGC_AXI_DATA_W-1:0] wr_data;
  wire wr_data_last;
  wire dec_job_valid;
  wire [JOB_W-1:0] dec_job_id;
  wire dec_job_seg;
  wire dec_job_search;
  wire dec_job_adapt;
  wire [1:0] dec_job_comb_op;
  wire [4:0] dec_job_comb_ctx;
  wire [AW-1:0] dec_job_in_addr;
  wire dec_done_ready;
  wire dec_abort_valid;
  wire [JOB_W-1:0] dec_abort_id;
  wire enc_job_valid;
  wire [JOB_W-1:0] enc_job_id;
  wire [AW-1:0] enc_job_in_addr;
  wire enc_done_ready;
  wire enc_abort_valid;
  wire [JOB_W-1:0] enc_abort_id;

  /* verilator lint_off PINCONNECTEMPTY */
  ogc_jobq #(
      .ADDR_WIDTH   (AW),
      .ENABLE_ENC   (ENABLE_ENC),
      .ENABLE_COMB  (1),
      .MAX_L        (8),
      .ABORT_INDEX_W(SIZE_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_base       (RING_BASE),
      .ring_log2size   ({RINGS{LOG2SIZE}}),
      .ring_prod       (ring_prod),
      .ring_enable     (ring_enable),
      .ring_enable_set (ring_enable_set),
      .cq_base         ({AW{1'b0}}),
      .cq_log2size     (LOG2SIZE),
      .cq_cons         (cq_cons),
      .abort_req_valid (abort_req_valid),
      .abort_req_ring  (abort_req_ring),
      .abort_req_index (abort_req_index),
      .abort_req_ready (abort_req_ready),
      .ring_cons       (ring_cons),
      .ring_halted     (ring_halted),
      .ring_fatal      (ring_fatal),
      .cq_prod         (cq_prod),
      .cpl_event       (cpl_event),
      .cpl_status      (cpl_status),
      .halt_event      (halt_event),
      .fatal_event     (fatal_event),
      .fetch_err_event (fetch_err_event),
      .abort_status    (abort_status),
      .abort_done_event(abort_done_event),
      .rd_cmd_valid    (rd_cmd_valid),
      .rd_cmd_ready    (rd_cmd_ready),
      .rd_cmd_addr     (rd_cmd_addr),
      .rd_cmd_len      (rd_cmd_len),
      .rd_data_valid   (rd_data_valid),
      .rd_data_ready   (rd_data_ready),
      .rd_data         (rd_data),
      .rd_data_last    (rd_data_last),
      .rd_data_err     (rd_data_err),
      .wr_cmd_valid    (wr_cmd_valid),
      .wr_cmd_ready    (wr_cmd_ready),
      .wr_cmd_addr     (wr_cmd_addr),
      .wr_cmd_len      (wr_cmd_len),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_data_last    (wr_data_last),
      .wr_done_valid   (wr_done_valid),
      .wr_done_err     (wr_done_err),
      .dec_job_valid   (dec_job_valid),
      .dec_job_ready   (dec_job_ready),
      .dec_job_id      (dec_job_id),
      .dec_job_a       (),
      .dec_job_e       (),
      .dec_job_seg     (dec_job_seg),
      .dec_job_k       (),
      .dec_job_npc     (),
      .dec_job_log2l   (),
      .dec_job_ibil    (),
      .dec_job_scale   (),
      .dec_job_adapt   (dec_job_adapt),
      .dec_job_leaf    (),
      .dec_job_comb_op (dec_job_comb_op),
      .dec_job_comb_ctx(dec_job_comb_ctx),
      .dec_job_in_addr (dec_job_in_addr),
      .dec_job_out_addr(),
      .dec_job_search  (dec_job_search),
      .dec_job_full    (),
      .dec_job_a1      (),
      .dec_job_nent    (),
      .dec_job_nrnti   (),
      .dec_job_rnti    (),
      .dec_job_short   (),
      .dec_job_qm      (),
      .srch_rd_en      (srch_rd_en),
      .srch_rd_id      (srch_rd_id),
      .srch_rd_ent     (srch_rd_ent),
      .srch_rd_data    (),
      .dec_done_valid  (dec_done_valid),
      .dec_done_ready  (dec_done_ready),
      .dec_done_id     (dec_done_id),
      .dec_done_status (dec_done_status),
      .dec_done_crc    (2'd0),
      .dec_done_seg    (1'b0),
      .dec_done_retry  (dec_done_retry),
      .dec_done_cycles (32'd0),
      .dec_done_corr   (11'd0),
      .dec_done_margin (11'd0),
      .dec_done_hits   (dec_done_hits),
      .dec_done_early  (4'd0),
      .dec_abort_valid (dec_abort_valid),
      .dec_abort_id    (dec_abort_id),
      .comb_busy       (comb_busy),
      .enc_job_valid   (enc_job_valid),
      .enc_job_ready   (enc_job_ready),
      .enc_job_id      (enc_job_id),
      .enc_job_bch     (),
      .enc_job_a       (),
      .enc_job_e       (),
      .enc_job_rnti    (),
      .enc_job_in_addr (enc_job_in_addr),
      .enc_job_out_addr(),
      .enc_done_valid  (enc_done_valid),
      .enc_done_ready  (enc_done_ready),
      .enc_done_id     (enc_done_id),
      .enc_done_status (enc_done_status),
      .enc_abort_valid (enc_abort_valid),
      .enc_abort_id    (enc_abort_id)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Completion records as they leave on the write port
  wire record = wr_data_valid && wr_data_ready;
  wire [31:0] record_tag = wr_data[31:0];
  wire [IDX_W-1:0] record_index = wr_data[32+:IDX_W];
  wire [`OGC_RING_W-1:0] record_ring = wr_data[40+:`OGC_RING_W];
  wire [`OGC_STATUS_W-1:0] record_status = wr_data[48+:`OGC_STATUS_W];
  wire record_aborted = record && (record_status == `OGC_ST_ABORTED);
  wire [2:0] record_slot = {record_ring[0], record_index[1:0]};
  wire [1:0] record_retry = {wr_data[32+`OGC_C1_RETRY1], wr_data[32+`OGC_C1_RETRY0]};
  wire record_keeps_flags = record_status == `OGC_ST_OK || record_status == `OGC_ST_CRC_FAIL ||
      record_status == `OGC_ST_WRITE_ERR;

  // Software ring state: producer, and the next index whose record is due
  reg [SIZE_W-1:0] prod_reg[0:USED_RINGS-1];
  reg [SIZE_W-1:0] expect_reg[0:USED_RINGS-1];
  wire [SIZE_W-1:0] prod[0:USED_RINGS-1];
  wire [SIZE_W-1:0] cons[0:USED_RINGS-1];
  wire [SIZE_W-1:0] held_before[0:USED_RINGS-1];
  wire [SIZE_W-1:0] held_after[0:USED_RINGS-1];
  wire [SIZE_W-1:0] unrecorded[0:USED_RINGS-1];

  genvar g;
  generate
    for (g = 0; g < USED_RINGS; g = g + 1) begin : g_ring
      assign prod[g]        = ring_prod[IDX_W*g+:SIZE_W];
      assign cons[g]        = ring_cons[IDX_W*g+:SIZE_W];
      assign held_before[g] = prod_reg[g] - cons[g];
      assign held_after[g]  = prod[g] - cons[g];
      assign unrecorded[g]  = prod[g] - expect_reg[g];
    end
  endgenerate

  // Test whether a slot holds a posted job whose record has not left
  function slot_posted;
    input [2:0] slot;
    begin
      slot_posted = (slot[1:0] - expect_reg[slot[2]]) < unrecorded[slot[2]];
    end
  endfunction

  // Record writes owing a response
  reg [2:0] write_cmds_reg;
  reg [2:0] write_beats_reg;
  wire [2:0] write_owed = (write_cmds_reg < write_beats_reg) ? write_cmds_reg : write_beats_reg;

  // Engine state: jobs held with their slots, and those sent an abort
  reg [JOBS-1:0] dec_held_reg;
  reg [JOBS-1:0] dec_told_reg;
  reg [2:0] dec_slot_reg[0:JOBS-1];
  reg [JOBS-1:0] enc_held_reg;
  reg [JOBS-1:0] enc_told_reg;
  reg [2:0] enc_slot_reg[0:JOBS-1];
  reg enc_wait_reg;
  reg [JOB_W-1:0] enc_wait_id_reg;
  reg [`OGC_STATUS_W-1:0] enc_wait_status_reg;

  wire dec_accept = dec_job_valid && dec_job_ready;
  wire enc_accept = enc_job_valid && enc_job_ready;
  wire dec_done = dec_done_valid && dec_done_ready;
  wire enc_done = enc_done_valid && enc_done_ready;
  wire [2:0] dec_job_slot = dec_job_in_addr[2:0];
  wire [2:0] enc_job_slot = enc_job_in_addr[2:0];
  wire [2:0] dec_done_slot = dec_slot_reg[dec_done_id];
  wire [2:0] enc_done_slot = enc_slot_reg[enc_done_id];

  // Combining contexts: busy from the cycle after a claim until some later cycle
  wire claim = dec_accept && dec_job_comb_op != 2'd0;
  reg claim_reg;
  reg [4:0] claim_ctx_reg;
  reg [`OGC_COMB_CTXS-1:0] busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_reg <= 1'b0;
      busy_reg  <= {`OGC_COMB_CTXS{1'b0}};
    end else begin
      claim_reg <= claim;
      busy_reg  <= comb_busy;
    end
    claim_ctx_reg <= dec_job_comb_ctx;
  end

  // Life of every slot, each bit cleared by the slot's record
  reg [SLOTS-1:0] fetched_reg;
  reg [SLOTS-1:0] dispatched_reg;
  reg [SLOTS-1:0] answered_reg;
  wire commit_beat = read_beat && beat_in_desc == 2'd2;

  // Retry state of every slot: whether its descriptor is a decode with
  // ADAPT, the ADAPT and segmented flags its decode was dispatched with, and
  // the retry flags of its engine answer (0 for an encode)
  reg [SLOTS-1:0] adaptive_reg;
  reg [SLOTS-1:0] job_adapt_reg;
  reg [SLOTS-1:0] job_seg_reg;
  reg [1:0] answer_retry_reg[0:SLOTS-1];
  // Slots whose descriptor is a search
  reg [SLOTS-1:0] search_reg;

  // Abort bookkeeping
  reg abort_pending_reg;
  reg abort_ring_reg;
  reg [IDX_W-1:0] abort_index_reg;
  reg abort_exists_reg;
  reg abort_recorded_reg;
  reg abort_recorded_ok_reg;
  reg abort_recorded_unflagged_reg;
  reg [SLOTS-1:0] found_reg;
  reg [SLOTS-1:0] found_waiting_reg;
  reg [SLOTS-1:0] found_running_reg;

  wire abort_hits_record = abort_pending_reg && record && record_ring == {1'b0, abort_ring_reg} &&
      record_index == abort_index_reg;
  wire [2:0] abort_slot = {abort_ring_reg, abort_index_reg[1:0]};
  wire abort_found = abort_done_event && abort_pending_reg && abort_status == 2'd2 &&
      !abort_recorded_reg && !abort_hits_record;

  // Progress: cycles since the oldest unrecorded job of a ring was answered,
  // all of them and those in which the writer does not wait
  wire writer_waits = ring_fatal || !dut.u_cpl.cq_room || (wr_cmd_valid && !wr_cmd_ready) ||
      (wr_data_valid && !wr_data_ready) || (write_beats_reg != 3'd0);
  reg [4:0] progress_reg[0:USED_RINGS-1];
  reg [4:0] progress_total_reg[0:USED_RINGS-1];
  wire [USED_RINGS-1:0] head_answered;

  generate
    for (g = 0; g < USED_RINGS; g = g + 1) begin : g_head
      assign head_answered[g] = answered_reg[{g[0], expect_reg[g]}];
    end
  endgenerate

  // Environment
  always @* begin
    assume (started_reg || !rst_n);
    if (started_reg) assume (rst_n);

    // Software uses rings 0 and 1, posts in order and keeps one slot empty
    for (r = USED_RINGS; r < RINGS; r = r + 1) begin
      assume (!ring_enable[r] && !ring_enable_set[r]);
      assume (ring_prod[IDX_W*r+:IDX_W] == {IDX_W{1'b0}});
    end
    for (r = 0; r < USED_RINGS; r = r + 1) begin
      assume (ring_prod[IDX_W*r+SIZE_W+:IDX_W-SIZE_W] == {(IDX_W - SIZE_W) {1'b0}});
      if (!rst_n) assume (prod[r] == {SIZE_W{1'b0}});
      assume (held_after[r] >= held_before[r]);
      assume (held_after[r] != {SIZE_W{1'b0}} || prod[r] == prod_reg[r]);
    end
    if (abort_pending_reg) assume (prod[abort_ring_reg] == prod_reg[abort_ring_reg]);

    // Software reads records from the completion ring in order
    assume (cq_cons[CQ_W-1:SIZE_W] == {(CQ_W - SIZE_W) {1'b0}});

    // One abort at a time, on the rings in use
    if (abort_req_valid) begin
      assume (rst_n && abort_req_ready);
      assume (abort_req_ring < USED_RINGS);
    end

    // Descriptor data answers the reads in order, four beats per descriptor
    if (rd_data_valid) begin
      assume (read_count_reg != 3'd0);
      assume (rd_data_last == head_last);
    end

    // A context turns busy only for a claim, and does so in the next cycle
    if (!rst_n || !started_reg) assume (comb_busy == {`OGC_COMB_CTXS{1'b0}});
    for (i = 0; i < `OGC_COMB_CTXS; i = i + 1) begin
      if (comb_busy[i] && !busy_reg[i]) assume (claim_reg && claim_ctx_reg == i);
      if (claim_reg && claim_ctx_reg == i) assume (comb_busy[i]);
    end

    // Write responses follow records
    if (wr_done_valid) assume (write_owed != 3'd0);

    // Engines finish only jobs they hold, ABORTED only after an abort
    if (dec_done_valid) begin
      assume (dec_held_reg[dec_done_id]);
      assume (dec_done_status == `OGC_ST_OK || dec_done_status == `OGC_ST_CRC_FAIL ||
              dec_done_status == `OGC_ST_READ_ERR || dec_done_status == `OGC_ST_WRITE_ERR ||
              dec_done_status == `OGC_ST_COMB_ERR ||
              (dec_done_status == `OGC_ST_ABORTED && dec_told_reg[dec_done_id]));
    end
    if (enc_done_valid) begin
      assume (enc_held_reg[enc_done_id]);
      assume (enc_done_status == `OGC_ST_OK || enc_done_status == `OGC_ST_READ_ERR ||
              enc_done_status == `OGC_ST_WRITE_ERR ||
              (enc_done_status == `OGC_ST_ABORTED && enc_told_reg[enc_done_id]));
    end
    if (enc_wait_reg) begin
      assume (enc_done_valid && enc_done_id == enc_wait_id_reg &&
              enc_done_status == enc_wait_status_reg);
    end

    // The decoder retries only a job it took with ADAPT, and the second
    // codeword only of a segmented one. Its flags are free otherwise, with
    // every status.
    if (dec_done_valid && dec_done_retry[0]) assume (job_adapt_reg[dec_done_slot]);
    // Only a search has hits, and a decode's result shares their bits
    if (dec_done_valid && !search_reg[dec_done_slot]) assume (dec_done_hits == 4'd0);
    if (dec_done_valid && dec_done_retry[1]) begin
      assume (job_adapt_reg[dec_done_slot] && job_seg_reg[dec_done_slot]);
    end
  end

`ifdef OGC_FORMAL_BOUNDED_ENV
  // Narrowed environment of the deep check. Software posts two jobs on each
  // ring right after reset and frees every record at once. Descriptor reads
  // stream one beat a cycle. Record writes are answered within the memory
  // bounds and without error. Engines take every offered job at once and
  // answer within ENGINE_WAIT cycles of their last answer. Descriptors use
  // no combining context.
  reg [1:0] cmd_wait_reg;
  reg [1:0] data_wait_reg;
  reg [2:0] resp_wait_reg;
  reg [2:0] dec_answer_wait_reg;
  reg [2:0] enc_answer_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_wait_reg <= 2'd0;
      data_wait_reg <= 2'd0;
      resp_wait_reg <= 3'd0;
      dec_answer_wait_reg <= 3'd0;
      enc_answer_wait_reg <= 3'd0;
    end else begin
      cmd_wait_reg <= (wr_cmd_valid && !wr_cmd_ready) ? cmd_wait_reg + 1'b1 : 2'd0;
      data_wait_reg <= (wr_data_valid && !wr_data_ready) ? data_wait_reg + 1'b1 : 2'd0;
      resp_wait_reg <= (write_owed != 3'd0 && !wr_done_valid) ? resp_wait_reg + 1'b1 : 3'd0;
      dec_answer_wait_reg <= (dec_held_reg != {JOBS{1'b0}} && !dec_done) ?
          dec_answer_wait_reg + 1'b1 : 3'd0;
      enc_answer_wait_reg <= (enc_held_reg != {JOBS{1'b0}} && !enc_done) ?
          enc_answer_wait_reg + 1'b1 : 3'd0;
    end
  end

  always @* begin
    assume (rd_cmd_ready);
    assume (rd_data_valid == (rst_n && read_count_reg != 3'd0));
    assume (!wr_done_err);
    assume (cq_cons == cq_prod);
    if (wr_cmd_valid && cmd_wait_reg == MEM_WAIT) assume (wr_cmd_ready);
    if (wr_data_valid && data_wait_reg == MEM_WAIT) assume (wr_data_ready);
    if (write_owed != 3'd0 && resp_wait_reg == RESP_WAIT) assume (wr_done_valid);

    if (dec_job_valid) assume (dec_job_ready);
    if (enc_job_valid) assume (enc_job_ready);
    if (dec_held_reg != {JOBS{1'b0}} && dec_answer_wait_reg == ENGINE_WAIT) assume (dec_done_valid);
    if (enc_held_reg != {JOBS{1'b0}} && enc_answer_wait_reg == ENGINE_WAIT) assume (enc_done_valid);
    if (dec_done_valid)
      assume (dec_done_status == `OGC_ST_OK || dec_done_status == `OGC_ST_ABORTED);
    if (enc_done_valid)
      assume (enc_done_status == `OGC_ST_OK || enc_done_status == `OGC_ST_ABORTED);

    if (rst_n) assume (ring_enable[USED_RINGS-1:0] == {USED_RINGS{1'b1}});
    if (rst_n) assume (prod[0] == 2'd2 && prod[1] == 2'd2);
    assume (ring_enable_set == {RINGS{1'b0}});
    assume (desc_log2l == 2'd0 && desc_comb_op == 2'd0 && !desc_comb_ctx);
  end
`endif

  // Software counterpart
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < USED_RINGS; r = r + 1) begin
        prod_reg[r]   <= {SIZE_W{1'b0}};
        expect_reg[r] <= {SIZE_W{1'b0}};
      end
    end else begin
      for (r = 0; r < USED_RINGS; r = r + 1) begin
        prod_reg[r] <= prod[r];
      end
      if (record && record_ring < USED_RINGS) begin
        expect_reg[record_ring[0]] <= expect_reg[record_ring[0]] + 1'b1;
      end
    end
  end

  // Memory counterpart
  always @(posedge clk) begin
    if (!rst_n) begin
      read_count_reg  <= 3'd0;
      beat_reg        <= 4'd0;
      write_cmds_reg  <= 3'd0;
      write_beats_reg <= 3'd0;
    end else begin
      if (read_cmd) begin
        read_beats_reg[read_count_reg-(read_beat&&head_last)] <= rd_cmd_len[8:6];
        read_slot_reg[read_count_reg-(read_beat&&head_last)]  <= cmd_slot;
      end
      if (read_beat && head_last) begin
        for (i = 0; i < 7; i = i + 1) begin
          read_beats_reg[i] <= (read_cmd && read_count_reg - 1'b1 == i) ? rd_cmd_len[8:6] :
              read_beats_reg[i+1];
          read_slot_reg[i] <= (read_cmd && read_count_reg - 1'b1 == i) ? cmd_slot :
              read_slot_reg[i+1];
        end
      end
      read_count_reg <= read_count_reg + read_cmd - (read_beat && head_last);
      if (read_beat) beat_reg <= head_last ? 4'd0 : beat_reg + 1'b1;

      // Count commands and beats not yet answered
      write_cmds_reg  <= write_cmds_reg + (wr_cmd_valid && wr_cmd_ready) - wr_done_valid;
      write_beats_reg <= write_beats_reg + record - wr_done_valid;
    end
  end

  // Engine counterpart
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_held_reg <= {JOBS{1'b0}};
      dec_told_reg <= {JOBS{1'b0}};
      enc_held_reg <= {JOBS{1'b0}};
      enc_told_reg <= {JOBS{1'b0}};
      enc_wait_reg <= 1'b0;
    end else begin
      if (dec_abort_valid && dec_held_reg[dec_abort_id]) dec_told_reg[dec_abort_id] <= 1'b1;
      if (enc_abort_valid && enc_held_reg[enc_abort_id]) enc_told_reg[enc_abort_id] <= 1'b1;
      if (dec_done) begin
        dec_held_reg[dec_done_id] <= 1'b0;
        dec_told_reg[dec_done_id] <= 1'b0;
      end
      if (enc_done) begin
        enc_held_reg[enc_done_id] <= 1'b0;
        enc_told_reg[enc_done_id] <= 1'b0;
      end
      if (dec_accept) begin
        dec_held_reg[dec_job_id] <= 1'b1;
        dec_told_reg[dec_job_id] <= 1'b0;
      end
      if (enc_accept) begin
        enc_held_reg[enc_job_id] <= 1'b1;
        enc_told_reg[enc_job_id] <= 1'b0;
      end
      enc_wait_reg        <= enc_done_valid && !enc_done_ready;
      enc_wait_id_reg     <= enc_done_id;
      enc_wait_status_reg <= enc_done_status;
    end
  end

  always @(posedge clk) begin
    if (dec_accept) dec_slot_reg[dec_job_id] <= dec_job_slot;
    if (enc_accept) enc_slot_reg[enc_job_id] <= enc_job_slot;
  end

  // Follow every slot from its descriptor beats to its record
  always @(posedge clk) begin
    if (!rst_n) begin
      fetched_reg    <= {SLOTS{1'b0}};
      dispatched_reg <= {SLOTS{1'b0}};
      answered_reg   <= {SLOTS{1'b0}};
    end else begin
      if (commit_beat) fetched_reg[beat_slot] <= 1'b1;
      if (dec_accept) dispatched_reg[dec_job_slot] <= 1'b1;
      if (enc_accept) dispatched_reg[enc_job_slot] <= 1'b1;
      if (dec_done) answered_reg[dec_done_slot] <= 1'b1;
      if (enc_done) answered_reg[enc_done_slot] <= 1'b1;
      if (record && record_ring < USED_RINGS) begin
        fetched_reg[record_slot]    <= 1'b0;
        dispatched_reg[record_slot] <= 1'b0;
        answered_reg[record_slot]   <= 1'b0;
      end
    end
  end

  // Follow the retry flags of every slot
  always @(posedge clk) begin
    if (!rst_n) begin
      adaptive_reg  <= {SLOTS{1'b0}};
      search_reg    <= {SLOTS{1'b0}};
      job_adapt_reg <= {SLOTS{1'b0}};
      job_seg_reg   <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) answer_retry_reg[i] <= 2'd0;
    end else begin
      if (read_beat && beat_in_desc == 2'd0) begin
        adaptive_reg[beat_slot] <= desc_adapt && {1'b0, desc_opcode} == `OGC_OP_DECODE;
        search_reg[beat_slot]   <= {1'b0, desc_opcode} == `OGC_OP_SEARCH;
      end
      if (dec_accept) begin
        job_adapt_reg[dec_job_slot] <= dec_job_adapt;
        job_seg_reg[dec_job_slot]   <= dec_job_seg;
      end
      if (dec_done) answer_retry_reg[dec_done_slot] <= dec_done_retry;
      if (enc_done) answer_retry_reg[enc_done_slot] <= 2'd0;
      if (record && record_ring < USED_RINGS) answer_retry_reg[record_slot] <= 2'd0;
    end
  end

  // Follow the abort request and what the records say of its job
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_pending_reg <= 1'b0;
      found_reg         <= {SLOTS{1'b0}};
      found_waiting_reg <= {SLOTS{1'b0}};
      found_running_reg <= {SLOTS{1'b0}};
    end else begin
      if (record && record_ring < USED_RINGS) begin
        found_reg[record_slot]         <= 1'b0;
        found_waiting_reg[record_slot] <= 1'b0;
        found_running_reg[record_slot] <= 1'b0;
      end
      if (abort_done_event && abort_pending_reg) begin
        abort_pending_reg <= 1'b0;
      end
      if (abort_found) begin
        found_reg[abort_slot] <= 1'b1;
        found_waiting_reg[abort_slot] <= fetched_reg[abort_slot] && !dispatched_reg[abort_slot];
        found_running_reg[abort_slot] <= dispatched_reg[abort_slot] && !answered_reg[abort_slot];
      end
      if (abort_req_valid) begin
        abort_pending_reg <= 1'b1;
        abort_ring_reg <= abort_req_ring[0];
        abort_index_reg <= abort_req_index;
        abort_exists_reg             <= abort_req_index < 4 &&
            abort_req_index[1:0] - expect_reg[abort_req_ring[0]] < unrecorded[abort_req_ring[0]];
        abort_recorded_reg <= 1'b0;
        abort_recorded_ok_reg <= 1'b0;
        abort_recorded_unflagged_reg <= 1'b0;
      end
      if (abort_hits_record && !abort_done_event) begin
        abort_recorded_reg <= 1'b1;
        abort_recorded_ok_reg <= !record_aborted;
        abort_recorded_unflagged_reg <= record_aborted && !found_reg[record_slot];
      end
    end
  end

  // Count the cycles that a ring's answered head waits for its record
  always @(posedge clk) begin
    for (r = 0; r < USED_RINGS; r = r + 1) begin
      if (!rst_n || (record && record_ring == r)) begin
        progress_reg[r]       <= 5'd0;
        progress_total_reg[r] <= 5'd0;
      end else if (head_answered[r]) begin
        if (!writer_waits && progress_reg[r] != 5'd31) progress_reg[r] <= progress_reg[r] + 1'b1;
        if (progress_total_reg[r] != 5'd31) progress_total_reg[r] <= progress_total_reg[r] + 1'b1;
      end
    end
  end

`ifdef OGC_FORMAL_COVER
  // The cover check narrows the environment further, so that the reach
  // marks it finds lie within the deep check's environment: memory answers
  // at once and without error, and aborts name indices within the ring
  always @* begin
    assume (wr_cmd_ready && wr_data_ready);
    assume (wr_done_valid == (write_owed != 3'd0));
    assume (!rd_data_err);
    assume (abort_req_index < 4);
  end

  // The decoder gives ABORTED with its retry flags 0, so a retried job
  // recorded ABORTED here was answered OK
  always @* begin
    if (dec_done_valid && dec_done_status == `OGC_ST_ABORTED) assume (dec_done_retry == 2'd0);
  end

  // Reach marks: two records per ring, an ABORTED record of each kind, a
  // record with both retry flags and a retried job recorded ABORTED
  reg [1:0] records_reg[0:USED_RINGS-1];
  reg aborted_waiting_reg;
  reg aborted_running_reg;
  reg retry_both_reg;
  reg retry_aborted_reg;
  reg search_ok_reg;
  reg search_invalid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < USED_RINGS; r = r + 1) records_reg[r] <= 2'd0;
      aborted_waiting_reg <= 1'b0;
      aborted_running_reg <= 1'b0;
      retry_both_reg <= 1'b0;
      retry_aborted_reg <= 1'b0;
      search_ok_reg <= 1'b0;
      search_invalid_reg <= 1'b0;
    end else begin
      if (record && search_reg[record_slot] && record_status == `OGC_ST_OK) begin
        search_ok_reg <= 1'b1;
      end
      if (record && search_reg[record_slot] && record_status == `OGC_ST_INVALID) begin
        search_invalid_reg <= 1'b1;
      end
      if (record && record_ring < USED_RINGS && records_reg[record_ring[0]] != 2'd3) begin
        records_reg[record_ring[0]] <= records_reg[record_ring[0]] + 1'b1;
      end
      if (record_aborted && found_waiting_reg[record_slot] && !dispatched_reg[record_slot]) begin
        aborted_waiting_reg <= 1'b1;
      end
      if (record_aborted && found_running_reg[record_slot]) begin
        aborted_running_reg <= 1'b1;
      end
      if (record && record_keeps_flags && record_retry == 2'b11) begin
        retry_both_reg <= 1'b1;
      end
      if (record_aborted && answer_retry_reg[record_slot] != 2'd0 && record_retry == 2'd0) begin
        retry_aborted_reg <= 1'b1;
      end
    end
  end

  wire two_per_ring = records_reg[0] >= 2'd2 && records_reg[1] >= 2'd2;

  always @(posedge clk) begin
    if (started_reg && rst_n) begin
      c_two_per_ring_both_aborts :
      cover (two_per_ring && aborted_waiting_reg && aborted_running_reg);
      c_retry_both : cover (retry_both_reg);
      c_retry_aborted : cover (retry_aborted_reg);
      c_search_ok_and_invalid : cover (search_ok_reg && search_invalid_reg);
    end
  end
`endif

  // Properties
`ifndef OGC_FORMAL_COVER
  always @(posedge clk) begin
    if (started_reg && rst_n) begin
`ifdef OGC_FORMAL_WIDE
      // Records of a ring leave once each, in index order, for posted jobs only
      if (record) begin
        a_record_ring : assert (record_ring < USED_RINGS);
        a_record_next :
        assert (record_index == {{(IDX_W - SIZE_W) {1'b0}}, expect_reg[record_ring[0]]});
        a_record_posted : assert (unrecorded[record_ring[0]] != {SIZE_W{1'b0}});
      end

      // A record carries its job's tag, or 0 after a failed descriptor read
      if (record) begin
        if (record_status == `OGC_ST_FETCH_ERR) begin
          a_tag_fetch_err : assert (record_tag == 32'd0);
        end else if (record_status == `OGC_ST_ABORTED) begin
          a_tag_aborted : assert (record_tag == 32'd0 || record_tag == {28'd0, 1'b1, record_slot});
        end else begin
          a_tag : assert (record_tag == {28'd0, 1'b1, record_slot});
        end
      end

      // A job an engine took is recorded only after the engine answered
      if (record && record_ring < USED_RINGS && dispatched_reg[record_slot]) begin
        a_record_answered : assert (answered_reg[record_slot]);
      end

      // Engines get fetched jobs of their own descriptors, each at most once
      if (dec_accept) begin
        a_dec_own_descriptor : assert (dec_job_in_addr[AW-1:3] == {(AW - 3) {1'b0}});
        a_dec_fetched : assert (slot_posted(dec_job_slot) && fetched_reg[dec_job_slot]);
        a_dec_once : assert (!dispatched_reg[dec_job_slot]);
      end
      if (enc_accept) begin
        a_enc_own_descriptor : assert (enc_job_in_addr[AW-1:3] == {(AW - 3) {1'b0}});
        a_enc_fetched : assert (slot_posted(enc_job_slot) && fetched_reg[enc_job_slot]);
        a_enc_once : assert (!dispatched_reg[enc_job_slot]);
      end
      if (dec_accept && enc_accept) begin
        a_one_slot : assert (dec_job_slot != enc_job_slot);
      end

      // No engine takes a job once its abort has been reported found
      if (dec_accept) begin
        a_dec_not_found :
        assert (!found_reg[dec_job_slot] && !(abort_found && abort_slot == dec_job_slot));
      end
      if (enc_accept) begin
        a_enc_not_found :
        assert (!found_reg[enc_job_slot] && !(abort_found && abort_slot == enc_job_slot));
      end

      // An answered job's record leaves within a bound once the ring's
      // earlier records have left, counted in cycles the writer does not wait
      a_progress_ring0 : assert (progress_reg[0] <= PROGRESS_CYCLES);
      a_progress_ring1 : assert (progress_reg[1] <= PROGRESS_CYCLES);

      // A record is ABORTED only for a job whose abort was found or is in progress
      if (record_aborted) begin
        a_aborted_found : assert (found_reg[record_slot] || abort_hits_record);
      end

      // Found names a posted job that did not complete normally meanwhile
      if (abort_done_event && abort_pending_reg && abort_status == 2'd2) begin
        a_found_posted : assert (abort_exists_reg);
        a_found_not_done : assert (!(abort_recorded_reg && abort_recorded_ok_reg));
        a_found_not_done_now : assert (!(abort_hits_record && !record_aborted));
      end

      // Not found leaves the job to complete as it would have
      if (abort_done_event && abort_pending_reg && abort_status == 2'd3) begin
        a_not_found_untouched : assert (!abort_recorded_unflagged_reg);
        a_not_found_untouched_now :
        assert (!(abort_hits_record && record_aborted && !found_reg[record_slot]));
      end

      // Decodes get the ADAPT bit of their own descriptor, and a search is
      // offered as one, with no combining context to wait for
      if (dec_accept) begin
        a_dec_adapt : assert (dec_job_adapt == adaptive_reg[dec_job_slot]);
        a_dec_search : assert (dec_job_search == search_reg[dec_job_slot]);
      end
      if (dec_job_valid && dec_job_search) begin
        a_search_no_context : assert (dec_job_comb_op == 2'd0 && !dec_job_seg);
      end

      // Without the downlink side a search is never offered, and its record
      // is INVALID unless its fetch failed or its abort was found
      if (ENABLE_ENC == 0 && dec_accept) begin
        a_search_not_offered : assert (!search_reg[dec_job_slot]);
      end
      if (ENABLE_ENC == 0 && record && search_reg[record_slot]) begin
        a_search_missing :
        assert (record_status == `OGC_ST_INVALID || record_status == `OGC_ST_FETCH_ERR ||
                record_status == `OGC_ST_ABORTED);
      end

      // A record whose status keeps flags carries the retry flags of its own
      // job's engine answer, and any other record carries them 0
      if (record && record_keeps_flags) begin
        a_retry_answered : assert (answered_reg[record_slot]);
        a_retry_kept : assert (record_retry == answer_retry_reg[record_slot]);
      end
      if (record && !record_keeps_flags) begin
        a_retry_cleared : assert (record_retry == 2'd0);
      end

      // Only the record of a decode with ADAPT has a retry flag set
      if (record && record_retry != 2'd0) begin
        a_retry_adapt : assert (adaptive_reg[record_slot]);
      end

      // A decode claims only a context that no other job holds
      if (claim) begin
        a_ctx_free : assert (!comb_busy[dec_job_comb_ctx]);
      end

      // Every abort request ends with a report
      if (abort_done_event) begin
        a_abort_report :
        assert (abort_pending_reg && (abort_status == 2'd2 || abort_status == 2'd3));
      end
`endif

`ifdef OGC_FORMAL_FOUND_ABORTED
      // A job whose abort was found leaves exactly one record, and it is
      // ABORTED. The wide check runs this one alone, so that a failure of it
      // leaves the others checked.
      if (record && record_ring < USED_RINGS && found_reg[record_slot]) begin
        a_found_aborted : assert (record_aborted);
      end
`endif

`ifdef OGC_FORMAL_BOUNDED_ENV
      // With memory bounded, the record also leaves within a bound counted
      // in all cycles
      a_progress_total_ring0 : assert (progress_total_reg[0] <= PROGRESS_TOTAL_CYCLES);
      a_progress_total_ring1 : assert (progress_total_reg[1] <= PROGRESS_TOTAL_CYCLES);
`endif
    end
  end
`endif

endmodule
