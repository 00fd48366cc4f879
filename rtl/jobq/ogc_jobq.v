// Job queues

`include "ogc_defines.vh"

module ogc_jobq #(
    parameter ADDR_WIDTH    = 40,
    parameter ENABLE_ENC    = 1,
    parameter ENABLE_COMB   = 1,
    parameter MAX_L         = 8,
    // Ring index bits kept per abort bit, enough for the largest ring in use
    parameter ABORT_INDEX_W = `OGC_RING_IDX_W
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Registers
    input  wire [`OGC_NUM_RINGS*ADDR_WIDTH-1:0] ring_base,
    input  wire [                         15:0] ring_log2size,
    input  wire [                         31:0] ring_prod,
    input  wire [           `OGC_NUM_RINGS-1:0] ring_enable,
    input  wire [           `OGC_NUM_RINGS-1:0] ring_enable_set,
    input  wire [               ADDR_WIDTH-1:0] cq_base,
    input  wire [                          3:0] cq_log2size,
    input  wire [            `OGC_CQ_IDX_W-1:0] cq_cons,
    input  wire                                 abort_req_valid,
    input  wire [              `OGC_RING_W-1:0] abort_req_ring,
    input  wire [          `OGC_RING_IDX_W-1:0] abort_req_index,
    output wire                                 abort_req_ready,
    output wire [                         31:0] ring_cons,
    output wire [           `OGC_NUM_RINGS-1:0] ring_halted,
    output wire                                 ring_fatal,
    output wire [            `OGC_CQ_IDX_W-1:0] cq_prod,
    output wire                                 cpl_event,
    output wire [            `OGC_STATUS_W-1:0] cpl_status,
    output wire [           `OGC_NUM_RINGS-1:0] halt_event,
    output wire                                 fatal_event,
    output wire                                 fetch_err_event,
    output wire [                          1:0] abort_status,
    output wire                                 abort_done_event,
    // DMA client read port
    output wire                                 rd_cmd_valid,
    input  wire                                 rd_cmd_ready,
    output wire [               ADDR_WIDTH-1:0] rd_cmd_addr,
    output wire [           `OGC_DMA_LEN_W-1:0] rd_cmd_len,
    input  wire                                 rd_data_valid,
    output wire                                 rd_data_ready,
    // Reserved descriptor bits above the RNTI are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `OGC_AXI_DATA_W-1:0] rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                 rd_data_last,
    input  wire                                 rd_data_err,
    // DMA client write port
    output wire                                 wr_cmd_valid,
    input  wire                                 wr_cmd_ready,
    output wire [               ADDR_WIDTH-1:0] wr_cmd_addr,
    output wire [           `OGC_DMA_LEN_W-1:0] wr_cmd_len,
    output wire                                 wr_data_valid,
    input  wire                                 wr_data_ready,
    output wire [          `OGC_AXI_DATA_W-1:0] wr_data,
    output wire                                 wr_data_last,
    input  wire                                 wr_done_valid,
    input  wire                                 wr_done_err,
    // Decode jobs
    output wire                                 dec_job_valid,
    input  wire                                 dec_job_ready,
    output wire [               `OGC_JOB_W-1:0] dec_job_id,
    output wire [                 `OGC_A_W-1:0] dec_job_a,
    output wire [                 `OGC_E_W-1:0] dec_job_e,
    output wire                                 dec_job_seg,
    output wire [                 `OGC_K_W-1:0] dec_job_k,
    output wire [                          1:0] dec_job_npc,
    output wire [                          1:0] dec_job_log2l,
    output wire                                 dec_job_ibil,
    output wire [                          2:0] dec_job_scale,
    output wire                                 dec_job_adapt,
    output wire                                 dec_job_leaf,
    output wire [                          1:0] dec_job_comb_op,
    output wire [                          4:0] dec_job_comb_ctx,
    output wire [               ADDR_WIDTH-1:0] dec_job_in_addr,
    output wire [               ADDR_WIDTH-1:0] dec_job_out_addr,
    output wire                                 dec_job_search,
    output wire                                 dec_job_full,
    output wire [                 `OGC_A_W-1:0] dec_job_a1,
    output wire [          `OGC_SRCH_ENT_W-1:0] dec_job_nent,
    output wire [                          2:0] dec_job_nrnti,
    output wire [                         63:0] dec_job_rnti,
    output wire                                 dec_job_short,
    output wire [                `OGC_QM_W-1:0] dec_job_qm,
    // Search inputs are unread without the downlink side
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                 srch_rd_en,
    input  wire [               `OGC_JOB_W-1:0] srch_rd_id,
    input  wire [          `OGC_SRCH_ENT_W-1:0] srch_rd_ent,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              `OGC_SENT_W-1:0] srch_rd_data,
    input  wire                                 dec_done_valid,
    output wire                                 dec_done_ready,
    input  wire [               `OGC_JOB_W-1:0] dec_done_id,
    input  wire [            `OGC_STATUS_W-1:0] dec_done_status,
    input  wire [                          1:0] dec_done_crc,
    input  wire                                 dec_done_seg,
    input  wire [                          1:0] dec_done_retry,
    input  wire [                         31:0] dec_done_cycles,
    input  wire [        `OGC_SHORT_CORR_W-1:0] dec_done_corr,
    input  wire [        `OGC_SHORT_CORR_W-1:0] dec_done_margin,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                          3:0] dec_done_hits,
    input  wire [                          3:0] dec_done_early,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                 dec_abort_valid,
    output wire [               `OGC_JOB_W-1:0] dec_abort_id,
    // Combining contexts in use
    input  wire [           `OGC_COMB_CTXS-1:0] comb_busy,
    // Encode jobs
    output wire                                 enc_job_valid,
    input  wire                                 enc_job_ready,
    output wire [               `OGC_JOB_W-1:0] enc_job_id,
    output wire                                 enc_job_bch,
    output wire [                 `OGC_A_W-1:0] enc_job_a,
    output wire [                 `OGC_E_W-1:0] enc_job_e,
    output wire [                         15:0] enc_job_rnti,
    output wire [               ADDR_WIDTH-1:0] enc_job_in_addr,
    output wire [               ADDR_WIDTH-1:0] enc_job_out_addr,
    input  wire                                 enc_done_valid,
    output wire                                 enc_done_ready,
    input  wire [               `OGC_JOB_W-1:0] enc_done_id,
    input  wire [            `OGC_STATUS_W-1:0] enc_done_status,
    output wire                                 enc_abort_valid,
    output wire [               `OGC_JOB_W-1:0] enc_abort_id
);

  localparam JOBS = `OGC_JOBS;
  localparam JOB_W = `OGC_JOB_W;
  localparam RINGS = `OGC_NUM_RINGS;
  localparam RING_W = `OGC_RING_W;
  localparam IDX_W = `OGC_RING_IDX_W;
  localparam AW = ADDR_WIDTH;
  localparam FIELD_W = 3 * 16 + 3 + `OGC_SRCH_ENT_W + 2;
  localparam RESULT_W = 44;

  // Entry states. A job is active from its commit until its engine or the
  // release returns it.
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_ACTIVE = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;
  localparam [1:0] ST_CPL = 2'd3;

  integer job_index;
  genvar ring;
  genvar entry;

  // Job table state. An entry keeps the low bits of its ring index, which
  // name it among the jobs of its ring in the table.
  reg [       1:0] entry_state_reg   [ 0:JOBS-1];
  reg [RING_W-1:0] entry_ring_reg    [ 0:JOBS-1];
  reg [ JOB_W-1:0] entry_index_reg   [ 0:JOBS-1];
  reg [  JOBS-1:0] entry_enc_reg;
  reg [  JOBS-1:0] entry_invalid_reg;
  reg [  JOBS-1:0] entry_abort_reg;
  // An entry that never ran is marked ran and invalid when its descriptor
  // read failed
  reg [  JOBS-1:0] entry_ran_reg;

  // Ring state
  reg [ IDX_W-1:0] commit_index_reg  [0:RINGS-1];
  reg [       3:0] occupancy_reg     [0:RINGS-1];
  reg [       2:0] waiting_reg       [0:RINGS-1];
  reg [ RINGS-1:0] halted_reg;

  function [IDX_W-1:0] ring_mask;
    input [3:0] log2size;
    begin
      ring_mask = (log2size >= IDX_W) ? {IDX_W{1'b1}} : ~({IDX_W{1'b1}} << log2size);
    end
  endfunction

  // Fetch issue, held off until the abort bits are cleared
  wire              fatal;
  wire              bits_ready;
  wire              issue_valid;
  wire [RING_W-1:0] issue_ring;
  wire [       2:0] issue_count;
  wire [RING_W-1:0] head_ring;

  // Read heads are checked by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire              head_valid;
  wire [       2:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              head_pop;
  wire [      15:0] occupancy_flat;
  wire [      11:0] waiting_flat;
  wire [      31:0] commit_index_flat;
  // Index masks of the ring sizes, decoded once for every part
  wire [      31:0] ring_index_mask;

  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_flat
      assign occupancy_flat[4*ring+:4] = occupancy_reg[ring];
      assign waiting_flat[3*ring+:3] = waiting_reg[ring];
      assign commit_index_flat[IDX_W*ring+:IDX_W] = commit_index_reg[ring];
      assign ring_index_mask[IDX_W*ring+:IDX_W] = ring_mask(ring_log2size[4*ring+:4]);
    end
  endgenerate

  ogc_jobq_fetch #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .ring_base      (ring_base),
      .ring_index_mask(ring_index_mask),
      .ring_prod      (ring_prod),
      .ring_enable    (ring_enable),
      .ring_halted    (halted_reg),
      .fatal          (fatal),
      .start          (bits_ready),
      .ring_occupancy (occupancy_flat),
      .ring_waiting   (waiting_flat),
      .rd_cmd_valid   (rd_cmd_valid),
      .rd_cmd_ready   (rd_cmd_ready),
      .rd_cmd_addr    (rd_cmd_addr),
      .rd_cmd_len     (rd_cmd_len),
      .issue_valid    (issue_valid),
      .issue_ring     (issue_ring),
      .issue_count    (issue_count),
      .head_valid     (head_valid),
      .head_ring      (head_ring),
      .head_count     (head_count),
      .head_pop       (head_pop)
  );

  // Descriptor beats
  reg              release_reg;
  reg              release_err_reg;
  reg [       1:0] release_ptr_reg;
  reg [       1:0] release_last_reg;
  reg [RING_W-1:0] release_ring_reg;
  reg [       1:0] beat_reg;
  reg [       1:0] desc_reg;
  reg [ JOB_W-1:0] desc_id_reg;
  reg [      10:0] desc_flags_reg;
  reg              check_valid_reg;
  reg              check_enc_reg;
  reg [ JOB_W-1:0] pending_id_reg   [0:3];

  assign rd_data_ready = rst_n && !release_reg;

  wire rd_fire = rd_data_valid && rd_data_ready;
  wire desc_first = rd_fire && (beat_reg == 2'd0);
  wire desc_addr = rd_fire && (beat_reg == 2'd1);
  wire commit = rd_fire && (beat_reg == 2'd2);
  wire desc_last = rd_fire && (beat_reg == 2'd3);
  wire command_end = desc_last && rd_data_last;
  assign head_pop = command_end;

  // Check the descriptor as its first beat arrives
  wire check_valid;
  wire check_enc;
  wire check_search;
  wire check_short;
  // Size ratings serve only the search
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] check_size_bad;
  wire [1:0] check_size_long;
  /* verilator lint_on UNUSEDSIGNAL */

  ogc_jobq_check #(
      .ENABLE_ENC (ENABLE_ENC),
      .ENABLE_COMB(ENABLE_COMB),
      .MAX_L      (MAX_L)
  ) u_check (
      .opcode     (rd_data[`OGC_D0_OPCODE]),
      .log2l      (rd_data[`OGC_D0_LOG2L]),
      .comb_op    (rd_data[`OGC_D0_COMB_OP]),
      .a          (rd_data[64+:`OGC_A_W]),
      .e          (rd_data[64+16+:`OGC_E_W]),
      .qm         (rd_data[`OGC_D0_QM]),
      .nent       (rd_data[`OGC_D0_NENT]),
      .nrnti      (rd_data[`OGC_D0_NRNTI]),
      .desc_valid (check_valid),
      .desc_enc   (check_enc),
      .desc_search(check_search),
      .desc_short (check_short),
      .size_bad   (check_size_bad),
      .size_long  (check_size_long)
  );

  // Pick the lowest free entry
  reg [JOB_W-1:0] free_pick;
  always @(*) begin
    free_pick = {JOB_W{1'b0}};
    for (job_index = JOBS - 1; job_index >= 0; job_index = job_index - 1) begin
      if (entry_state_reg[job_index] == ST_FREE) begin
        free_pick = job_index[JOB_W-1:0];
      end
    end
  end

  wire [IDX_W-1:0] commit_index = commit_index_reg[head_ring] &
      ring_index_mask[IDX_W*head_ring+:IDX_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg         <= 2'd0;
      desc_reg         <= 2'd0;
      release_reg      <= 1'b0;
      release_err_reg  <= 1'b0;
      release_ptr_reg  <= 2'd0;
      release_last_reg <= 2'd0;
    end else begin
      if (rd_fire) begin
        beat_reg <= beat_reg + 1'b1;
        if (beat_reg == 2'd3) begin
          desc_reg <= rd_data_last ? 2'd0 : desc_reg + 1'b1;
        end
      end
      if (command_end) begin
        release_reg      <= 1'b1;
        release_err_reg  <= rd_data_err;
        release_ptr_reg  <= 2'd0;
        release_last_reg <= desc_reg;
        release_ring_reg <= head_ring;
      end else if (release_reg) begin
        release_ptr_reg <= release_ptr_reg + 1'b1;
        if (release_ptr_reg == release_last_reg) begin
          release_reg <= 1'b0;
        end
      end
    end
  end

  // The entry is picked on the first beat, because an entry freed before
  // the commit would change the lowest free one
  always @(posedge clk) begin
    if (desc_first) begin
      desc_id_reg <= free_pick;
      // A search ignores ADAPT, IBIL and the combining fields, so it never
      // waits on a context. A short-code decode ignores ADAPT too.
      desc_flags_reg <= {
        rd_data[`OGC_D0_LEAF],
        rd_data[`OGC_D0_ADAPT] && !check_search && !check_short,
        rd_data[`OGC_D0_COMB_CTX],
        rd_data[`OGC_D0_COMB_OP] & {2{!check_search}},
        rd_data[`OGC_D0_IBIL] && !check_search,
        rd_data[`OGC_D0_OPCODE] == `OGC_OP_ENC_BCH
      };
      check_valid_reg <= check_valid;
      check_enc_reg <= check_enc;
    end
    if (commit) begin
      pending_id_reg[desc_reg] <= desc_id_reg;
    end
  end

  // Store descriptor fields beat by beat. ADAPT and LEAF ride in the high
  // word, because one more bit in the low word would no longer fit its RAM
  // macro. A short-code decode has no RNTI, so its Qm takes that field.
  wire [15:0] desc_rnti_qm = check_short ? {12'd0, rd_data[`OGC_D0_QM]} : rd_data[96+:16];
  wire [45:0] desc_low = {
    desc_rnti_qm,
    rd_data[64+16+:`OGC_E_W],
    rd_data[64+:`OGC_A_W],
    rd_data[`OGC_D0_SCALE],
    rd_data[`OGC_D0_LOG2L]
  };
  wire [2*AW+10:0] desc_high = {rd_data[64+:AW], rd_data[AW-1:0], desc_flags_reg};

  // Release one committed descriptor per cycle
  wire [JOB_W-1:0] release_id = pending_id_reg[release_ptr_reg];
  wire [RING_W-1:0] release_ring = release_ring_reg;
  wire release_run = release_reg && !release_err_reg && !entry_abort_reg[release_id] &&
      !entry_invalid_reg[release_id];
  wire release_drop = release_reg && !release_run;
  wire release_dec = release_run && !entry_enc_reg[release_id];
  wire release_enc = release_run && entry_enc_reg[release_id];

  // Search entries and fields, built only with the downlink side
  wire search_bad;
  wire field_wr_en;
  wire [JOB_W-1:0] field_wr_id;
  wire [FIELD_W-1:0] field_wr_data;

  generate
    if (ENABLE_ENC != 0) begin : g_search
      ogc_jobq_search #(
          .FIELD_W(FIELD_W)
      ) u_search (
          .clk            (clk),
          .beat_data      (rd_data),
          .beat_first     (desc_first),
          .beat_low       (commit),
          .beat_high      (desc_last),
          .beat_id        (desc_id_reg),
          .first_search   (check_search),
          .first_size_bad (check_size_bad),
          .first_size_long(check_size_long),
          .entries_bad    (search_bad),
          .field_wr_en    (field_wr_en),
          .field_wr_id    (field_wr_id),
          .field_wr_data  (field_wr_data),
          .srch_rd_en     (srch_rd_en),
          .srch_rd_id     (srch_rd_id),
          .srch_rd_ent    (srch_rd_ent),
          .srch_rd_data   (srch_rd_data)
      );
    end else begin : g_no_search
      assign search_bad    = 1'b0;
      assign field_wr_en   = 1'b0;
      assign field_wr_id   = {JOB_W{1'b0}};
      assign field_wr_data = {FIELD_W{1'b0}};
      assign srch_rd_data  = {`OGC_SENT_W{1'b0}};
    end
  endgenerate

  // Dispatch
  wire dec_drop;
  wire [JOB_W-1:0] dec_drop_id;
  wire enc_drop;
  wire [JOB_W-1:0] enc_drop_id;
  wire dec_accept;
  wire enc_accept;
  wire [RINGS-1:0] dec_pop;
  wire [RINGS-1:0] enc_pop;

  ogc_jobq_dispatch #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .ENABLE_ENC (ENABLE_ENC),
      .ENABLE_COMB(ENABLE_COMB),
      .FIELD_W    (FIELD_W)
  ) u_dispatch (
      .clk             (clk),
      .rst_n           (rst_n),
      .low_wr_en       (desc_first),
      .low_wr_id       (free_pick),
      .low_wr_data     (desc_low),
      .high_wr_en      (desc_addr),
      .high_wr_id      (desc_id_reg),
      .high_wr_data    (desc_high),
      .field_wr_en     (field_wr_en),
      .field_wr_id     (field_wr_id),
      .field_wr_data   (field_wr_data),
      .release_dec     (release_dec),
      .release_enc     (release_enc),
      .release_ring    (release_ring),
      .release_id      (release_id),
      .entry_abort     (entry_abort_reg),
      .comb_busy       (comb_busy),
      .dec_drop        (dec_drop),
      .dec_drop_id     (dec_drop_id),
      .enc_drop        (enc_drop),
      .enc_drop_id     (enc_drop_id),
      .dec_accept      (dec_accept),
      .enc_accept      (enc_accept),
      .dec_pop         (dec_pop),
      .enc_pop         (enc_pop),
      .dec_job_valid   (dec_job_valid),
      .dec_job_ready   (dec_job_ready),
      .dec_job_id      (dec_job_id),
      .dec_job_a       (dec_job_a),
      .dec_job_e       (dec_job_e),
      .dec_job_seg     (dec_job_seg),
      .dec_job_k       (dec_job_k),
      .dec_job_npc     (dec_job_npc),
      .dec_job_log2l   (dec_job_log2l),
      .dec_job_ibil    (dec_job_ibil),
      .dec_job_scale   (dec_job_scale),
      .dec_job_adapt   (dec_job_adapt),
      .dec_job_leaf    (dec_job_leaf),
      .dec_job_comb_op (dec_job_comb_op),
      .dec_job_comb_ctx(dec_job_comb_ctx),
      .dec_job_in_addr (dec_job_in_addr),
      .dec_job_out_addr(dec_job_out_addr),
      .dec_job_search  (dec_job_search),
      .dec_job_full    (dec_job_full),
      .dec_job_a1      (dec_job_a1),
      .dec_job_nent    (dec_job_nent),
      .dec_job_nrnti   (dec_job_nrnti),
      .dec_job_rnti    (dec_job_rnti),
      .dec_job_short   (dec_job_short),
      .dec_job_qm      (dec_job_qm),
      .enc_job_valid   (enc_job_valid),
      .enc_job_ready   (enc_job_ready),
      .enc_job_id      (enc_job_id),
      .enc_job_bch     (enc_job_bch),
      .enc_job_a       (enc_job_a),
      .enc_job_e       (enc_job_e),
      .enc_job_rnti    (enc_job_rnti),
      .enc_job_in_addr (enc_job_in_addr),
      .enc_job_out_addr(enc_job_out_addr)
  );

  // Engine results share one store port, so an encode result waits for a
  // decode result in the same cycle
  assign dec_done_ready = rst_n;
  assign enc_done_ready = rst_n && !dec_done_valid;

  wire dec_done_fire = dec_done_valid && dec_done_ready;
  wire enc_done_fire = enc_done_valid && enc_done_ready;
  wire [JOB_W-1:0] done_id = dec_done_fire ? dec_done_id : enc_done_id;
  // A decode gives no search counts and a search no decode flags, so the two
  // share their bits of the result store
  wire [7:0] done_flags;

  generate
    if (ENABLE_ENC != 0) begin : g_done_counts
      assign done_flags = {3'd0, dec_done_retry, dec_done_seg, dec_done_crc} |
          {dec_done_early, dec_done_hits};
    end else begin : g_done_flags
      assign done_flags = {3'd0, dec_done_retry, dec_done_seg, dec_done_crc};
    end
  endgenerate

  // A short-code decode packs CORR and MARGIN above its 10 cycle bits. Every
  // other decode gives them 0, and a short-code decode has no cycle bits
  // above bit 9, so one OR packs both kinds.
  wire [31:0] done_cycles = dec_done_cycles | {
      dec_done_margin, dec_done_corr, {`OGC_SHORT_CYC_W{1'b0}}
  };
  wire [RESULT_W-1:0] done_result = dec_done_fire ?
      {done_flags, dec_done_status, done_cycles} : {8'd0, enc_done_status, 32'd0};

  // Completion writer
  wire [2*JOBS-1:0] entry_state_flat;
  wire [JOBS-1:0] entry_done_flat;
  wire [JOBS*RING_W-1:0] entry_ring_flat;
  wire [JOBS*JOB_W-1:0] entry_index_flat;
  wire take_valid;
  wire [JOB_W-1:0] take_id;
  wire free_valid;
  wire [JOB_W-1:0] free_id;
  wire [RING_W-1:0] free_ring;

  generate
    for (entry = 0; entry < JOBS; entry = entry + 1) begin : g_entry_flat
      assign entry_state_flat[2*entry+:2]          = entry_state_reg[entry];
      assign entry_done_flat[entry]                = (entry_state_reg[entry] == ST_DONE);
      assign entry_ring_flat[entry*RING_W+:RING_W] = entry_ring_reg[entry];
      assign entry_index_flat[entry*JOB_W+:JOB_W]  = entry_index_reg[entry];
    end
  endgenerate

  ogc_jobq_cpl #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ENABLE_ENC(ENABLE_ENC)
  ) u_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_done     (entry_done_flat),
      .entry_ring     (entry_ring_flat),
      .entry_tag      (entry_index_flat),
      .entry_invalid  (entry_invalid_reg),
      .entry_abort    (entry_abort_reg),
      .entry_ran      (entry_ran_reg),
      .ring_index_mask(ring_index_mask),
      .tag_wr_en      (desc_first),
      .tag_wr_id      (free_pick),
      .tag_wr_data    ({check_short, check_search, rd_data[63:32]}),
      .result_wr_en   (dec_done_fire || enc_done_fire),
      .result_wr_id   (done_id),
      .result_wr_data (done_result),
      .cq_base        (cq_base),
      .cq_log2size    (cq_log2size),
      .cq_cons        (cq_cons),
      .cq_prod        (cq_prod),
      .ring_cons      (ring_cons),
      .take_valid     (take_valid),
      .take_id        (take_id),
      .free_valid     (free_valid),
      .free_id        (free_id),
      .free_ring      (free_ring),
      .wr_cmd_valid   (wr_cmd_valid),
      .wr_cmd_ready   (wr_cmd_ready),
      .wr_cmd_addr    (wr_cmd_addr),
      .wr_cmd_len     (wr_cmd_len),
      .wr_data_valid  (wr_data_valid),
      .wr_data_ready  (wr_data_ready),
      .wr_data        (wr_data),
      .wr_data_last   (wr_data_last),
      .wr_done_valid  (wr_done_valid),
      .wr_done_err    (wr_done_err),
      .fatal          (fatal),
      .fatal_event    (fatal_event),
      .cpl_event      (cpl_event),
      .cpl_status     (cpl_status)
  );

  // Abort requests
  wire             abort_flag;
  wire [JOB_W-1:0] abort_flag_id;
  wire             commit_abort_valid;
  wire             commit_abort;

  // Act only in a cycle in which nothing else moves a job between states,
  // and not next to a commit, so that abort-bit updates are two cycles apart.
  // A withdrawn offer may still be dropped in that cycle, which is safe
  // because its job is flagged already.
  reg              commit_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_last_reg <= 1'b0;
    end else begin
      commit_last_reg <= commit;
    end
  end

  wire abort_stall = rd_fire || release_reg || (|dec_pop) || (|enc_pop) || dec_accept ||
      enc_accept || dec_done_fire || enc_done_fire || take_valid || beat_reg == 2'd2 ||
      commit_last_reg;

  ogc_jobq_abort #(
      .ABORT_INDEX_W(ABORT_INDEX_W)
  ) u_abort (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort_req_valid   (abort_req_valid),
      .abort_req_ring    (abort_req_ring),
      .abort_req_index   (abort_req_index),
      .abort_req_ready   (abort_req_ready),
      .abort_status      (abort_status),
      .abort_done_event  (abort_done_event),
      .ring_prod         (ring_prod),
      .ring_index_mask   (ring_index_mask),
      .commit_index_flat (commit_index_flat),
      .ring_cons         (ring_cons),
      .entry_state_flat  (entry_state_flat),
      .entry_ring_flat   (entry_ring_flat),
      .entry_tag_flat    (entry_index_flat),
      .entry_enc         (entry_enc_reg),
      .stall             (abort_stall),
      .flag_valid        (abort_flag),
      .flag_id           (abort_flag_id),
      .commit            (commit),
      .commit_ring       (head_ring),
      .commit_index      (commit_index),
      .commit_abort_valid(commit_abort_valid),
      .commit_abort      (commit_abort),
      .bits_ready        (bits_ready),
      .dec_abort_valid   (dec_abort_valid),
      .dec_abort_id      (dec_abort_id),
      .enc_abort_valid   (enc_abort_valid),
      .enc_abort_id      (enc_abort_id)
  );

  // Update the job table
  always @(posedge clk) begin
    if (!rst_n) begin
      for (job_index = 0; job_index < JOBS; job_index = job_index + 1) begin
        entry_state_reg[job_index] <= ST_FREE;
        entry_ring_reg[job_index]  <= {RING_W{1'b0}};
        entry_index_reg[job_index] <= {JOB_W{1'b0}};
      end
      entry_enc_reg     <= {JOBS{1'b0}};
      entry_invalid_reg <= {JOBS{1'b0}};
      entry_abort_reg   <= {JOBS{1'b0}};
      entry_ran_reg     <= {JOBS{1'b0}};
    end else begin
      if (commit) begin
        entry_state_reg[desc_id_reg]   <= ST_ACTIVE;
        entry_ring_reg[desc_id_reg]    <= head_ring;
        entry_index_reg[desc_id_reg]   <= commit_index[JOB_W-1:0];
        entry_enc_reg[desc_id_reg]     <= check_enc_reg;
        entry_invalid_reg[desc_id_reg] <= !check_valid_reg || search_bad;
        entry_abort_reg[desc_id_reg]   <= 1'b0;
        entry_ran_reg[desc_id_reg]     <= 1'b0;
      end
      if (desc_last && search_bad) begin
        entry_invalid_reg[desc_id_reg] <= 1'b1;
      end
      if (release_drop) begin
        entry_state_reg[release_id] <= ST_DONE;
        if (release_err_reg) begin
          entry_invalid_reg[release_id] <= 1'b1;
          entry_ran_reg[release_id]     <= 1'b1;
        end
      end
      if (dec_drop) begin
        entry_state_reg[dec_drop_id] <= ST_DONE;
      end
      if (enc_drop) begin
        entry_state_reg[enc_drop_id] <= ST_DONE;
      end
      if (dec_done_fire || enc_done_fire) begin
        entry_state_reg[done_id] <= ST_DONE;
        entry_ran_reg[done_id]   <= 1'b1;
      end
      if (commit_abort_valid && commit_abort) begin
        entry_abort_reg[desc_id_reg] <= 1'b1;
      end
      if (abort_flag) begin
        entry_abort_reg[abort_flag_id] <= 1'b1;
      end
      if (take_valid) begin
        entry_state_reg[take_id] <= ST_CPL;
      end
      if (free_valid) begin
        entry_state_reg[free_id] <= ST_FREE;
      end
    end
  end

  // Ring counters
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      wire issued = issue_valid && issue_ring == ring;
      wire [2:0] popped = {2'd0, dec_pop[ring]} + {2'd0, enc_pop[ring]} +
          {2'd0, release_drop && release_ring == ring};
      wire halt_now = command_end && rd_data_err && head_ring == ring;

      assign halt_event[ring] = halt_now;

      always @(posedge clk) begin
        if (!rst_n) begin
          commit_index_reg[ring] <= {IDX_W{1'b0}};
          occupancy_reg[ring]    <= 4'd0;
          waiting_reg[ring]      <= 3'd0;
          halted_reg[ring]       <= 1'b0;
        end else begin
          if (commit && head_ring == ring) begin
            commit_index_reg[ring] <= (commit_index + 1'b1) & ring_index_mask[IDX_W*ring+:IDX_W];
          end
          occupancy_reg[ring] <= occupancy_reg[ring] + (issued ? {1'b0, issue_count} : 4'd0) -
              ((free_valid && free_ring == ring) ? 4'd1 : 4'd0);
          waiting_reg[ring] <= waiting_reg[ring] + (issued ? issue_count : 3'd0) - popped;
          if (halt_now) begin
            halted_reg[ring] <= 1'b1;
          end else if (ring_enable_set[ring]) begin
            halted_reg[ring] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign ring_halted     = halted_reg;
  assign ring_fatal      = fatal;
  assign fetch_err_event = command_end && rd_data_err;

endmodule
