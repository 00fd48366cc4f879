// Job dispatch to the engines

`include "ogc_defines.vh"

module ogc_jobq_dispatch #(
    parameter ADDR_WIDTH  = 40,
    parameter ENABLE_ENC  = 1,
    parameter ENABLE_COMB = 1,
    parameter FIELD_W     = 3 * 16 + 3 + `OGC_SRCH_ENT_W + 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Descriptor store, written as the beats arrive
    input  wire                       low_wr_en,
    input  wire [     `OGC_JOB_W-1:0] low_wr_id,
    input  wire [               45:0] low_wr_data,
    input  wire                       high_wr_en,
    input  wire [     `OGC_JOB_W-1:0] high_wr_id,
    input  wire [  2*ADDR_WIDTH+10:0] high_wr_data,
    // Search fields, unread without the downlink side
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       field_wr_en,
    input  wire [     `OGC_JOB_W-1:0] field_wr_id,
    input  wire [        FIELD_W-1:0] field_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Released jobs
    input  wire                       release_dec,
    // Never set without the encoder
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       release_enc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `OGC_RING_W-1:0] release_ring,
    input  wire [     `OGC_JOB_W-1:0] release_id,
    input  wire [      `OGC_JOBS-1:0] entry_abort,
    input  wire [ `OGC_COMB_CTXS-1:0] comb_busy,
    // Table updates
    output wire                       dec_drop,
    output wire [     `OGC_JOB_W-1:0] dec_drop_id,
    output wire                       enc_drop,
    output wire [     `OGC_JOB_W-1:0] enc_drop_id,
    output wire                       dec_accept,
    output wire                       enc_accept,
    output wire [ `OGC_NUM_RINGS-1:0] dec_pop,
    output wire [ `OGC_NUM_RINGS-1:0] enc_pop,
    // Decode jobs
    output wire                       dec_job_valid,
    input  wire                       dec_job_ready,
    output wire [     `OGC_JOB_W-1:0] dec_job_id,
    output wire [       `OGC_A_W-1:0] dec_job_a,
    output wire [       `OGC_E_W-1:0] dec_job_e,
    output wire                       dec_job_seg,
    output wire [       `OGC_K_W-1:0] dec_job_k,
    output wire [                1:0] dec_job_npc,
    output wire [                1:0] dec_job_log2l,
    output wire                       dec_job_ibil,
    output wire [                2:0] dec_job_scale,
    output wire                       dec_job_adapt,
    output wire                       dec_job_leaf,
    output wire [                1:0] dec_job_comb_op,
    output wire [`OGC_COMB_CTX_W-1:0] dec_job_comb_ctx,
    output wire [     ADDR_WIDTH-1:0] dec_job_in_addr,
    output wire [     ADDR_WIDTH-1:0] dec_job_out_addr,
    output wire                       dec_job_search,
    output wire                       dec_job_full,
    output wire [       `OGC_A_W-1:0] dec_job_a1,
    output wire [`OGC_SRCH_ENT_W-1:0] dec_job_nent,
    output wire [                2:0] dec_job_nrnti,
    output wire [               63:0] dec_job_rnti,
    output wire                       dec_job_short,
    output wire [      `OGC_QM_W-1:0] dec_job_qm,
    // Encode jobs
    output wire                       enc_job_valid,
    input  wire                       enc_job_ready,
    output wire [     `OGC_JOB_W-1:0] enc_job_id,
    output wire                       enc_job_bch,
    output wire [       `OGC_A_W-1:0] enc_job_a,
    output wire [       `OGC_E_W-1:0] enc_job_e,
    output wire [               15:0] enc_job_rnti,
    output wire [     ADDR_WIDTH-1:0] enc_job_in_addr,
    output wire [     ADDR_WIDTH-1:0] enc_job_out_addr
);

  localparam JOB_W = `OGC_JOB_W;
  localparam RINGS = `OGC_NUM_RINGS;
  localparam RING_W = `OGC_RING_W;
  localparam CTX_W = `OGC_COMB_CTX_W;
  localparam AW = ADDR_WIDTH;
  localparam LOW_W = 46;
  localparam HIGH_W = 2 * AW + 11;

  // Descriptor fields, low word
  localparam LOW_LOG2L = 0;
  localparam LOW_SCALE = 2;
  localparam LOW_A = 5;
  localparam LOW_E = LOW_A + `OGC_A_W;
  localparam LOW_RNTI = LOW_E + `OGC_E_W;

  // Descriptor fields, high word
  localparam HIGH_BCH = 0;
  localparam HIGH_IBIL = 1;
  localparam HIGH_COMB_OP = 2;
  localparam HIGH_COMB_CTX = 4;
  localparam HIGH_ADAPT = 9;
  localparam HIGH_LEAF = 10;
  localparam HIGH_IN = 11;
  localparam HIGH_OUT = 11 + AW;

  genvar ring;
  integer              ring_index;

  // Descriptor store
  wire                 read_en;
  wire    [ JOB_W-1:0] read_id;
  wire    [ LOW_W-1:0] low_rd_data;
  wire    [HIGH_W-1:0] high_rd_data;

  ogc_ram_1r1w #(
      .DEPTH(`OGC_JOBS),
      .WIDTH(LOW_W)
  ) u_low_ram (
      .clk    (clk),
      .wr_en  (low_wr_en),
      .wr_addr(low_wr_id),
      .wr_data(low_wr_data),
      .rd_en  (read_en),
      .rd_addr(read_id),
      .rd_data(low_rd_data)
  );

  ogc_ram_1r1w #(
      .DEPTH(`OGC_JOBS),
      .WIDTH(HIGH_W)
  ) u_high_ram (
      .clk    (clk),
      .wr_en  (high_wr_en),
      .wr_addr(high_wr_id),
      .wr_data(high_wr_data),
      .rd_en  (read_en),
      .rd_addr(read_id),
      .rd_data(high_rd_data)
  );

  wire dec_take;
  wire [JOB_W-1:0] dec_head;

  // Search fields, read only for decodes. Their read data holds from one
  // decode read to the next, which covers the offer and its handshake.
  wire [FIELD_W-1:0] field_rd_data;

  generate
    if (ENABLE_ENC != 0) begin : g_field
      ogc_ram_1r1w #(
          .DEPTH(`OGC_JOBS),
          .WIDTH(FIELD_W)
      ) u_field_ram (
          .clk    (clk),
          .wr_en  (field_wr_en),
          .wr_addr(field_wr_id),
          .wr_data(field_wr_data),
          .rd_en  (dec_take),
          .rd_addr(dec_head),
          .rd_data(field_rd_data)
      );
    end else begin : g_no_field
      assign field_rd_data = {FIELD_W{1'b0}};
    end
  endgenerate

  // Waiting queues per ring and engine. Encode queues exist only with the
  // encoder, because an encode is invalid without it.
  wire [RINGS-1:0] dec_queue_valid;
  wire [RINGS-1:0] enc_queue_valid;
  wire [JOB_W-1:0] dec_queue_head  [0:RINGS-1];
  wire [JOB_W-1:0] enc_queue_head  [0:RINGS-1];

  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_queue
      // At most four jobs of a ring wait, so a queue is never full on a push
      /* verilator lint_off UNUSEDSIGNAL */
      wire       dec_ready;
      wire [2:0] dec_count;
      /* verilator lint_on UNUSEDSIGNAL */

      ogc_fifo #(
          .WIDTH(JOB_W),
          .DEPTH(`OGC_RING_MAX_WAITING)
      ) u_dec_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (release_dec && release_ring == ring),
          .in_ready (dec_ready),
          .in_data  (release_id),
          .out_valid(dec_queue_valid[ring]),
          .out_ready(dec_pop[ring]),
          .out_data (dec_queue_head[ring]),
          .count    (dec_count)
      );

      if (ENABLE_ENC != 0) begin : g_enc
        /* verilator lint_off UNUSEDSIGNAL */
        wire       enc_ready;
        wire [2:0] enc_count;
        /* verilator lint_on UNUSEDSIGNAL */

        ogc_fifo #(
            .WIDTH(JOB_W),
            .DEPTH(`OGC_RING_MAX_WAITING)
        ) u_enc_queue (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (release_enc && release_ring == ring),
            .in_ready (enc_ready),
            .in_data  (release_id),
            .out_valid(enc_queue_valid[ring]),
            .out_ready(enc_pop[ring]),
            .out_data (enc_queue_head[ring]),
            .count    (enc_count)
        );
      end else begin : g_no_enc
        assign enc_queue_valid[ring] = 1'b0;
        assign enc_queue_head[ring]  = {JOB_W{1'b0}};
      end
    end
  endgenerate

  // Rings whose head decode waits for a busy combining context. Every 16
  // cycles the held rings are let go and their heads read out again, which
  // checks the context once more, so a held ring costs one read in 16 cycles.
  reg  [RINGS-1:0] ring_held_reg;
  reg  [      3:0] retry_count_reg;
  wire [RINGS-1:0] dec_ready_ring = dec_queue_valid & ~ring_held_reg;
  wire             retry = (retry_count_reg == 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_count_reg <= 4'd0;
    end else begin
      retry_count_reg <= retry_count_reg + 1'b1;
    end
  end

  // Pick a ring per engine, ring 0 first
  reg [RING_W-1:0] dec_ring;
  reg [RING_W-1:0] enc_ring;
  always @(*) begin
    dec_ring = {RING_W{1'b0}};
    enc_ring = {RING_W{1'b0}};
    for (ring_index = RINGS - 1; ring_index >= 0; ring_index = ring_index - 1) begin
      if (dec_ready_ring[ring_index]) begin
        dec_ring = ring_index[RING_W-1:0];
      end
      if (enc_queue_valid[ring_index]) begin
        enc_ring = ring_index[RING_W-1:0];
      end
    end
  end

  // Dispatch stages
  reg dec_read_reg;
  reg dec_valid_reg;
  reg [RING_W-1:0] dec_read_ring_reg;
  reg [JOB_W-1:0] dec_id_reg;
  reg enc_read_reg;
  reg enc_valid_reg;
  reg [JOB_W-1:0] enc_id_reg;

  // Each engine takes its own fields of the shared descriptor layout
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_W-1:0] dec_low;
  wire [HIGH_W-1:0] dec_high;
  wire [LOW_W-1:0] enc_low;
  wire [HIGH_W-1:0] enc_high;
  /* verilator lint_on UNUSEDSIGNAL */

  // Withdraw an offered job once its abort bit is set, and drop it. The bit
  // comes with the engine abort that names the job, so no engine takes it
  // after the abort is found.
  wire dec_withdraw = dec_valid_reg && entry_abort[dec_id_reg];
  wire enc_withdraw = enc_valid_reg && entry_abort[enc_id_reg];
  wire dec_offered = dec_valid_reg && !entry_abort[dec_id_reg];
  wire enc_offered = enc_valid_reg && !entry_abort[enc_id_reg];

  // A decode head is read out first and popped only once its context is free.
  // An encode head skip waits for a withdrawal, which takes the drop port.
  wire dec_idle = !dec_read_reg && !dec_valid_reg;
  wire dec_any = |dec_ready_ring;
  wire enc_any = |enc_queue_valid;
  assign dec_head = dec_queue_head[dec_ring];
  wire [JOB_W-1:0] enc_head = enc_queue_head[enc_ring];
  wire dec_skip = dec_idle && dec_any && entry_abort[dec_head];
  wire enc_skip = enc_any && entry_abort[enc_head] && !enc_withdraw;
  assign dec_take = dec_idle && dec_any && !entry_abort[dec_head];
  wire enc_take = enc_any && !entry_abort[enc_head] && !enc_read_reg && !enc_valid_reg && !dec_take;

  // Check the context in the cycle the descriptor is read out. A context
  // turns busy only after a dispatch, which cannot happen while this job
  // is read or offered, so the bit stays valid until the handshake.
  wire [1:0] read_comb_op = high_rd_data[HIGH_COMB_OP+:2];
  wire [CTX_W-1:0] read_comb_ctx = high_rd_data[HIGH_COMB_CTX+:CTX_W];
  wire dec_blocked = (ENABLE_COMB != 0) && dec_read_reg && read_comb_op != `OGC_COMB_NONE &&
      comb_busy[read_comb_ctx];
  wire dec_offer = dec_read_reg && !dec_blocked;

  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_pop
      assign dec_pop[ring] = (dec_skip && dec_ring == ring) || (dec_offer && dec_read_ring_reg == ring);
      assign enc_pop[ring] = (enc_skip || enc_take) && enc_ring == ring;

      always @(posedge clk) begin
        if (!rst_n) begin
          ring_held_reg[ring] <= 1'b0;
        end else if (dec_blocked && dec_read_ring_reg == ring) begin
          ring_held_reg[ring] <= 1'b1;
        end else if (retry) begin
          ring_held_reg[ring] <= 1'b0;
        end
      end
    end
  endgenerate

  assign read_en = dec_take || enc_take;
  assign read_id = dec_take ? dec_head : enc_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_read_reg  <= 1'b0;
      dec_valid_reg <= 1'b0;
      enc_read_reg  <= 1'b0;
      enc_valid_reg <= 1'b0;
    end else begin
      dec_read_reg <= dec_take;
      enc_read_reg <= enc_take;
      if (dec_offer) begin
        dec_valid_reg <= 1'b1;
      end else if (dec_accept || dec_withdraw) begin
        dec_valid_reg <= 1'b0;
      end
      if (enc_read_reg) begin
        enc_valid_reg <= 1'b1;
      end else if (enc_accept || enc_withdraw) begin
        enc_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dec_take) begin
      dec_id_reg        <= dec_head;
      dec_read_ring_reg <= dec_ring;
    end
    if (enc_take) begin
      enc_id_reg <= enc_head;
    end
  end

  // Hold the fields of each offer. An encode read changes the store's read
  // data while a decode is offered, so with the encoder each engine keeps
  // its own copy. Without it only decodes read the store, and its read data
  // holds from one decode read to the next, which covers the offer.
  generate
    if (ENABLE_ENC != 0) begin : g_fields
      reg [ LOW_W-1:0] dec_low_reg;
      reg [HIGH_W-1:0] dec_high_reg;
      reg [ LOW_W-1:0] enc_low_reg;
      reg [HIGH_W-1:0] enc_high_reg;

      always @(posedge clk) begin
        if (dec_offer) begin
          dec_low_reg  <= low_rd_data;
          dec_high_reg <= high_rd_data;
        end
        if (enc_read_reg) begin
          enc_low_reg  <= low_rd_data;
          enc_high_reg <= high_rd_data;
        end
      end

      assign dec_low  = dec_low_reg;
      assign dec_high = dec_high_reg;
      assign enc_low  = enc_low_reg;
      assign enc_high = enc_high_reg;
    end else begin : g_read_fields
      assign dec_low  = low_rd_data;
      assign dec_high = high_rd_data;
      assign enc_low  = {LOW_W{1'b0}};
      assign enc_high = {HIGH_W{1'b0}};
    end
  endgenerate

  assign dec_accept       = dec_offered && dec_job_ready;
  assign enc_accept       = enc_offered && enc_job_ready;
  assign dec_drop         = dec_skip || dec_withdraw;
  assign dec_drop_id      = dec_withdraw ? dec_id_reg : dec_head;
  assign enc_drop         = enc_skip || enc_withdraw;
  assign enc_drop_id      = enc_withdraw ? enc_id_reg : enc_head;

  assign dec_job_valid    = rst_n && dec_offered;
  assign dec_job_id       = dec_id_reg;
  assign dec_job_log2l    = dec_low[LOW_LOG2L+:2];
  assign dec_job_scale    = dec_low[LOW_SCALE+:3];
  assign dec_job_adapt    = dec_high[HIGH_ADAPT];
  assign dec_job_leaf     = dec_high[HIGH_LEAF];
  assign dec_job_a        = dec_low[LOW_A+:`OGC_A_W];
  assign dec_job_e        = dec_low[LOW_E+:`OGC_E_W];
  assign dec_job_ibil     = dec_high[HIGH_IBIL];
  assign dec_job_comb_op  = dec_high[HIGH_COMB_OP+:2];
  assign dec_job_comb_ctx = dec_high[HIGH_COMB_CTX+:CTX_W];
  assign dec_job_in_addr  = dec_high[HIGH_IN+:AW];
  assign dec_job_out_addr = dec_high[HIGH_OUT+:AW];

  // Derive the code of the dispatched decode. A search never segments,
  // even with an unchecked A0 that no entry selects.
  wire dec_code_seg;

  ogc_uci_code u_dec_code (
      .a  (dec_job_a),
      .e  (dec_job_e),
      .seg(dec_code_seg),
      .k  (dec_job_k),
      .npc(dec_job_npc)
  );

  assign dec_job_seg = dec_code_seg && !dec_job_search;

  // Search fields. A1 is the low part of the stored E field, and RNTI0 the
  // stored RNTI. Without the downlink side every search field is 0.
  wire [15:0] dec_rnti0 = dec_low[LOW_RNTI+:16] & {16{dec_job_search}};

  assign dec_job_search   = field_rd_data[0];
  assign dec_job_full     = field_rd_data[1];
  assign dec_job_nent     = field_rd_data[2+:`OGC_SRCH_ENT_W];
  assign dec_job_nrnti    = field_rd_data[2+`OGC_SRCH_ENT_W+:3];
  assign dec_job_rnti     = {field_rd_data[FIELD_W-1-:48], dec_rnti0};
  assign dec_job_a1       = dec_low[LOW_E+:`OGC_A_W] & {`OGC_A_W{ENABLE_ENC != 0}};

  // Short-code decode. A validated decode has A of 1 or more, and a search
  // keeps A0 in the A field, which may be below 12 when no entry selects it.
  // Qm is stored in the RNTI field.
  assign dec_job_short    = (dec_job_a < `OGC_DEC_A_MIN) && !dec_job_search;
  assign dec_job_qm       = dec_low[LOW_RNTI+:`OGC_QM_W];

  assign enc_job_valid    = rst_n && enc_offered;
  assign enc_job_id       = enc_id_reg;
  assign enc_job_bch      = enc_high[HIGH_BCH];
  // A valid encode has A of at most 140, which fits in 8 bits
  assign enc_job_a        = {3'd0, enc_low[LOW_A+:8]};
  assign enc_job_e        = enc_low[LOW_E+:`OGC_E_W];
  assign enc_job_rnti     = enc_low[LOW_RNTI+:16];
  assign enc_job_in_addr  = enc_high[HIGH_IN+:AW];
  assign enc_job_out_addr = enc_high[HIGH_OUT+:AW];

endmodule
