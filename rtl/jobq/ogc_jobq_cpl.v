// Completion record writer

`include "ogc_defines.vh"

module ogc_jobq_cpl #(
    parameter ADDR_WIDTH = 40,
    parameter ENABLE_ENC = 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Finished jobs in the table, each with the low bits of its ring index.
    // A job marked both ran and invalid had its descriptor read fail.
    input  wire [            `OGC_JOBS-1:0] entry_done,
    input  wire [`OGC_JOBS*`OGC_RING_W-1:0] entry_ring,
    input  wire [ `OGC_JOBS*`OGC_JOB_W-1:0] entry_tag,
    input  wire [            `OGC_JOBS-1:0] entry_invalid,
    input  wire [            `OGC_JOBS-1:0] entry_abort,
    input  wire [            `OGC_JOBS-1:0] entry_ran,
    input  wire [                     31:0] ring_index_mask,
    // Tag and engine result stores
    input  wire                             tag_wr_en,
    input  wire [           `OGC_JOB_W-1:0] tag_wr_id,
    // The tag, and above it whether the job is a search and whether it is a
    // short-code decode. The search bit and the search counts of a result
    // are unread without the downlink side.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     33:0] tag_wr_data,
    input  wire                             result_wr_en,
    input  wire [           `OGC_JOB_W-1:0] result_wr_id,
    input  wire [                     43:0] result_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Completion ring
    input  wire [           ADDR_WIDTH-1:0] cq_base,
    input  wire [                      3:0] cq_log2size,
    input  wire [        `OGC_CQ_IDX_W-1:0] cq_cons,
    output wire [        `OGC_CQ_IDX_W-1:0] cq_prod,
    output wire [                     31:0] ring_cons,
    // Table updates
    output wire                             take_valid,
    output wire [           `OGC_JOB_W-1:0] take_id,
    output wire                             free_valid,
    output wire [           `OGC_JOB_W-1:0] free_id,
    output wire [          `OGC_RING_W-1:0] free_ring,
    // Write port
    output wire                             wr_cmd_valid,
    input  wire                             wr_cmd_ready,
    output wire [           ADDR_WIDTH-1:0] wr_cmd_addr,
    output wire [       `OGC_DMA_LEN_W-1:0] wr_cmd_len,
    output wire                             wr_data_valid,
    input  wire                             wr_data_ready,
    output wire [      `OGC_AXI_DATA_W-1:0] wr_data,
    output wire                             wr_data_last,
    input  wire                             wr_done_valid,
    input  wire                             wr_done_err,
    // Events
    output wire                             fatal,
    output wire                             fatal_event,
    output wire                             cpl_event,
    output wire [        `OGC_STATUS_W-1:0] cpl_status
);

  localparam JOBS = `OGC_JOBS;
  localparam JOB_W = `OGC_JOB_W;
  localparam RINGS = `OGC_NUM_RINGS;
  localparam IDX_W = `OGC_RING_IDX_W;
  localparam CQ_W = `OGC_CQ_IDX_W;
  // Tag with the search and short bits, and cycles, status and eight flag
  // bits of an engine result. Without the search the tag store drops its
  // search bit and the result store keeps five flag bits.
  localparam SEARCH = (ENABLE_ENC != 0);
  localparam TAG_W = SEARCH ? 34 : 33;
  localparam RESULT_W = SEARCH ? 44 : 41;

  reg [IDX_W-1:0] next_index_reg[0:RINGS-1];
  reg [IDX_W-1:0] cons_index_reg[0:RINGS-1];
  reg [CQ_W-1:0] cq_write_reg;
  reg [CQ_W-1:0] cq_prod_reg;
  reg fatal_reg;
  reg fatal_event_reg;
  reg cpl_event_reg;
  reg [`OGC_STATUS_W-1:0] cpl_status_reg;

  // Record being built
  reg read_reg;
  reg stage_valid_reg;
  reg cmd_sent_reg;
  reg data_sent_reg;
  reg [JOB_W-1:0] stage_id_reg;
  reg [`OGC_RING_W-1:0] stage_ring_reg;
  reg [IDX_W-1:0] stage_index_reg;
  reg stage_fetch_err_reg;
  reg stage_invalid_reg;
  reg stage_abort_reg;
  reg stage_ran_reg;
  reg [CQ_W-1:0] stage_cq_reg;

  // Record whose write response is due
  reg answer_wait_reg;
  reg [JOB_W-1:0] answer_id_reg;
  reg [`OGC_STATUS_W-1:0] answer_status_reg;

  integer ring_index;
  integer job_index;

  wire [CQ_W-1:0] cq_mask = (cq_log2size >= CQ_W) ? {CQ_W{1'b1}} : ~({CQ_W{1'b1}} << cq_log2size);

  // Indices left over from a larger ring size are read modulo the new size
  wire [CQ_W-1:0] cq_write = cq_write_reg & cq_mask;
  wire [CQ_W-1:0] cq_prod_masked = cq_prod_reg & cq_mask;
  wire [IDX_W-1:0] next_index[0:RINGS-1];
  wire [IDX_W-1:0] cons_index[0:RINGS-1];

  genvar ring;
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_index
      assign next_index[ring] = next_index_reg[ring] & ring_index_mask[IDX_W*ring+:IDX_W];
      assign cons_index[ring] = cons_index_reg[ring] & ring_index_mask[IDX_W*ring+:IDX_W];
      assign ring_cons[ring*IDX_W+:IDX_W] = cons_index[ring];
    end
  endgenerate

  // Find entries next in their ring
  reg [JOBS-1:0] match;
  always @(*) begin
    for (job_index = 0; job_index < JOBS; job_index = job_index + 1) begin
      match[job_index] = entry_done[job_index] && (entry_tag[job_index*JOB_W+:JOB_W] ==
          next_index[entry_ring[job_index*`OGC_RING_W+:`OGC_RING_W]][JOB_W-1:0]);
    end
  end

  reg [RINGS-1:0] ring_request;
  always @(*) begin
    ring_request = {RINGS{1'b0}};
    for (job_index = 0; job_index < JOBS; job_index = job_index + 1) begin
      if (match[job_index]) begin
        ring_request[entry_ring[job_index*`OGC_RING_W+:`OGC_RING_W]] = 1'b1;
      end
    end
  end

  wire [RINGS-1:0] ring_grant;

  // The next record is read out and staged while the previous one waits for
  // its response, and only its command waits
  wire cq_room = (((cq_write + 1'b1) & cq_mask) != cq_cons);
  wire issue = !read_reg && !stage_valid_reg && !fatal_reg && cq_room && (|ring_request);

  ogc_arb_rr #(
      .N(RINGS)
  ) u_ring_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ring_request),
      .accept(issue),
      .grant (ring_grant)
  );

  // Pick the granted ring's entry
  reg [      JOB_W-1:0] pick_id;
  reg [`OGC_RING_W-1:0] pick_ring;
  always @(*) begin
    pick_id   = {JOB_W{1'b0}};
    pick_ring = {`OGC_RING_W{1'b0}};
    for (ring_index = 0; ring_index < RINGS; ring_index = ring_index + 1) begin
      if (ring_grant[ring_index]) begin
        pick_ring = ring_index[`OGC_RING_W-1:0];
      end
    end
    for (job_index = 0; job_index < JOBS; job_index = job_index + 1) begin
      if (match[job_index] && entry_ring[job_index*`OGC_RING_W+:`OGC_RING_W] == pick_ring) begin
        pick_id = job_index[JOB_W-1:0];
      end
    end
  end

  assign take_valid = issue;
  assign take_id    = pick_id;

  // Tag and engine result stores, whose read data holds until the next issue
  wire [TAG_W-1:0] tag_rd_data;
  wire [TAG_W-1:0] tag_write;
  wire             stage_short = tag_rd_data[TAG_W-1];

  generate
    if (SEARCH) begin : g_tag_search
      assign tag_write = tag_wr_data;
    end else begin : g_tag_plain
      assign tag_write = {tag_wr_data[33], tag_wr_data[31:0]};
    end
  endgenerate
  wire [RESULT_W-1:0] result_rd_data;

  ogc_ram_1r1w #(
      .DEPTH(JOBS),
      .WIDTH(TAG_W)
  ) u_tag_ram (
      .clk    (clk),
      .wr_en  (tag_wr_en),
      .wr_addr(tag_wr_id),
      .wr_data(tag_write),
      .rd_en  (issue),
      .rd_addr(pick_id),
      .rd_data(tag_rd_data)
  );

  ogc_ram_1r1w #(
      .DEPTH(JOBS),
      .WIDTH(RESULT_W)
  ) u_result_ram (
      .clk    (clk),
      .wr_en  (result_wr_en),
      .wr_addr(result_wr_id),
      .wr_data(result_wr_data[RESULT_W-1:0]),
      .rd_en  (issue),
      .rd_addr(pick_id),
      .rd_data(result_rd_data)
  );

  // Record stage
  wire cmd_fire = wr_cmd_valid && wr_cmd_ready;
  wire data_fire = wr_data_valid && wr_data_ready;
  wire cmd_done = cmd_sent_reg || cmd_fire;
  wire data_done = data_sent_reg || data_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg        <= 1'b0;
      stage_valid_reg <= 1'b0;
      cmd_sent_reg    <= 1'b0;
      data_sent_reg   <= 1'b0;
      cq_write_reg    <= {CQ_W{1'b0}};
      for (ring_index = 0; ring_index < RINGS; ring_index = ring_index + 1) begin
        next_index_reg[ring_index] <= {IDX_W{1'b0}};
      end
    end else begin
      read_reg <= issue;
      if (issue) begin
        cq_write_reg <= (cq_write + 1'b1) & cq_mask;
        next_index_reg[pick_ring] <= (next_index[pick_ring] + 1'b1) &
            ring_index_mask[IDX_W*pick_ring+:IDX_W];
      end
      if (read_reg) begin
        stage_valid_reg <= 1'b1;
        cmd_sent_reg    <= 1'b0;
        data_sent_reg   <= 1'b0;
      end else if (stage_valid_reg) begin
        if (cmd_done && data_done) begin
          stage_valid_reg <= 1'b0;
        end
        cmd_sent_reg  <= cmd_done;
        data_sent_reg <= data_done;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      stage_id_reg        <= pick_id;
      stage_ring_reg      <= pick_ring;
      stage_index_reg     <= next_index[pick_ring];
      stage_fetch_err_reg <= entry_ran[pick_id] && entry_invalid[pick_id];
      stage_invalid_reg   <= entry_invalid[pick_id];
      stage_abort_reg     <= entry_abort[pick_id];
      stage_ran_reg       <= entry_ran[pick_id] && !entry_invalid[pick_id];
      stage_cq_reg        <= cq_write;
    end
  end

  // Build the record fields. An abort reported found outranks every other
  // status, a failed descriptor read included.
  wire [`OGC_STATUS_W-1:0] result_status = result_rd_data[32+:`OGC_STATUS_W];
  wire [`OGC_STATUS_W-1:0] stage_status = stage_abort_reg ? `OGC_ST_ABORTED :
      stage_fetch_err_reg ? `OGC_ST_FETCH_ERR : stage_invalid_reg ? `OGC_ST_INVALID : result_status;

  // Only a decode that reached its verdict keeps its CRC, segment and retry
  // flags. A search that ran keeps its counts with every status.
  wire stage_search;
  wire result_flags = (result_status == `OGC_ST_OK) || (result_status == `OGC_ST_CRC_FAIL) ||
                      (result_status == `OGC_ST_WRITE_ERR);
  wire keep_flags = stage_ran_reg && !stage_abort_reg && result_flags && !stage_search;
  wire [1:0] stage_crc = keep_flags ? result_rd_data[36+:2] : 2'd0;
  wire stage_seg = keep_flags && result_rd_data[38];
  wire [1:0] stage_retry = keep_flags ? result_rd_data[39+:2] : 2'd0;
  wire [3:0] stage_hits;
  wire [3:0] stage_early;

  generate
    if (SEARCH) begin : g_search
      wire keep_counts = stage_ran_reg && stage_search;

      assign stage_search = tag_rd_data[TAG_W-2];
      assign stage_hits   = keep_counts ? result_rd_data[36+:4] : 4'd0;
      assign stage_early  = keep_counts ? result_rd_data[40+:4] : 4'd0;
    end else begin : g_no_search
      assign stage_search = 1'b0;
      assign stage_hits   = 4'd0;
      assign stage_early  = 4'd0;
    end
  endgenerate

  // A short-code decode keeps CORR and MARGIN above its 10 cycle bits, and
  // shows them only with a decision
  localparam CYC_W = `OGC_SHORT_CYC_W;
  localparam CORR_W = `OGC_SHORT_CORR_W;

  wire keep_short = stage_ran_reg && stage_short &&
      ((stage_status == `OGC_ST_OK) || (stage_status == `OGC_ST_WRITE_ERR));
  wire [CORR_W-1:0] stage_corr = keep_short ? result_rd_data[CYC_W+:CORR_W] : {CORR_W{1'b0}};
  wire [CORR_W-1:0] stage_margin = keep_short ? result_rd_data[CYC_W+CORR_W+:CORR_W] :
      {CORR_W{1'b0}};
  wire [31:0] stage_cycles = stage_short ? {{(32 - CYC_W) {1'b0}}, result_rd_data[CYC_W-1:0]} :
      result_rd_data[31:0];

  wire [31:0] record_word0 = stage_fetch_err_reg ? 32'd0 : tag_rd_data[31:0];
  wire [31:0] record_word2 = stage_ran_reg ? stage_cycles : 32'd0;

  reg [31:0] record_word1;
  always @(*) begin
    record_word1                 = 32'd0;
    record_word1[`OGC_C1_INDEX]  = stage_index_reg;
    record_word1[`OGC_C1_RING]   = stage_ring_reg;
    record_word1[`OGC_C1_STATUS] = stage_status;
    record_word1[`OGC_C1_CRC0]   = stage_crc[0];
    record_word1[`OGC_C1_CRC1]   = stage_crc[1];
    record_word1[`OGC_C1_SEG]    = stage_seg;
    record_word1[`OGC_C1_RETRY0] = stage_retry[0];
    record_word1[`OGC_C1_RETRY1] = stage_retry[1];
  end

  reg [31:0] record_word3;
  always @(*) begin
    record_word3                 = 32'd0;
    record_word3[`OGC_C3_HITS]   = stage_hits;
    record_word3[`OGC_C3_EARLY]  = stage_early;
    // A search has no CORR and a short-code decode no counts, so both share bits
    record_word3[`OGC_C3_CORR]   = record_word3[`OGC_C3_CORR] | stage_corr;
    record_word3[`OGC_C3_MARGIN] = stage_margin;
  end

  // Offer a command only with no record write unanswered, and none after a
  // failed one. A staged record then stays unwritten, which leaves CQ_PROD at
  // the failed record.
  assign wr_cmd_valid = rst_n && stage_valid_reg && !cmd_sent_reg && !answer_wait_reg && !fatal_reg;
  // The completion ring is set up while no job is in the block, so its base holds
  assign wr_cmd_addr = cq_base + {{(ADDR_WIDTH - CQ_W - 4) {1'b0}}, stage_cq_reg, 4'd0};
  assign wr_cmd_len = `OGC_CPL_BYTES;
  // Offer the record beat only once its command is taken, so no beat goes out unowed
  assign wr_data_valid = rst_n && stage_valid_reg && cmd_sent_reg && !data_sent_reg;
  assign wr_data = {record_word3, record_word2, record_word1, record_word0};
  assign wr_data_last = 1'b1;

  // Wait for the response of the record whose command was taken
  always @(posedge clk) begin
    if (!rst_n) begin
      answer_wait_reg <= 1'b0;
    end else if (cmd_fire) begin
      answer_wait_reg <= 1'b1;
    end else if (wr_done_valid) begin
      answer_wait_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_fire) begin
      answer_id_reg     <= stage_id_reg;
      answer_status_reg <= stage_status;
    end
  end

  wire [        JOB_W-1:0] done_id = answer_id_reg;
  wire [  `OGC_RING_W-1:0] done_ring = entry_ring[done_id*`OGC_RING_W+:`OGC_RING_W];
  wire [`OGC_STATUS_W-1:0] done_status = answer_status_reg;
  wire                     done_ok = wr_done_valid && !wr_done_err && !fatal_reg;

  // Advance the indices on the record's own response
  always @(posedge clk) begin
    if (!rst_n) begin
      cq_prod_reg     <= {CQ_W{1'b0}};
      fatal_reg       <= 1'b0;
      fatal_event_reg <= 1'b0;
      cpl_event_reg   <= 1'b0;
      cpl_status_reg  <= `OGC_ST_OK;
      for (ring_index = 0; ring_index < RINGS; ring_index = ring_index + 1) begin
        cons_index_reg[ring_index] <= {IDX_W{1'b0}};
      end
    end else begin
      fatal_event_reg <= wr_done_valid && wr_done_err && !fatal_reg;
      cpl_event_reg   <= done_ok;
      if (wr_done_valid && wr_done_err) begin
        fatal_reg <= 1'b1;
      end
      if (done_ok) begin
        cq_prod_reg <= (cq_prod_masked + 1'b1) & cq_mask;
        cpl_status_reg <= done_status;
        cons_index_reg[done_ring] <= (cons_index[done_ring] + 1'b1) &
            ring_index_mask[IDX_W*done_ring+:IDX_W];
      end
    end
  end

  assign free_valid  = done_ok;
  assign free_id     = done_id;
  assign free_ring   = done_ring;
  assign cq_prod     = cq_prod_masked;
  assign fatal       = fatal_reg;
  assign fatal_event = fatal_event_reg;
  assign cpl_event   = cpl_event_reg;
  assign cpl_status  = cpl_status_reg;

endmodule
