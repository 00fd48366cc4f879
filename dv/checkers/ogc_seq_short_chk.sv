// Sequencer checker for short-code jobs

`include "ogc_defines.vh"

module ogc_seq_short_chk (
    input wire clk,
    input wire rst_n,

    // Dispatch
    input wire                   dec_job_valid,
    input wire                   dec_job_ready,
    input wire [ `OGC_JOB_W-1:0] dec_job_id,
    input wire                   dec_job_short,
    input wire                   front_ready,
    input wire                   front_rd_free,
    input wire                   rmd_start_valid,
    input wire                   rmd_start_ready,
    input wire                   rmd_fetching,
    input wire                   short_event,

    // Read client: rate recovery, ogc_rmd and the DMA side
    input wire rr_rd_cmd_valid,
    input wire rr_rd_cmd_ready,
    input wire rr_rd_data_valid,
    input wire rr_rd_data_ready,
    input wire rmd_rd_cmd_valid,
    input wire rmd_rd_cmd_ready,
    input wire rmd_rd_data_valid,
    input wire rmd_rd_data_ready,
    input wire rd_cmd_valid,
    input wire rd_cmd_ready,
    input wire rd_data_valid,
    input wire rd_data_ready,
    input wire rd_data_last,

    // Result writer: back end, ogc_rmd and the DMA side
    input wire be_wr_cmd_valid,
    input wire be_wr_cmd_ready,
    input wire be_wr_data_valid,
    input wire be_wr_data_ready,
    input wire be_wr_done_valid,
    input wire rmd_wr_cmd_valid,
    input wire rmd_wr_cmd_ready,
    input wire rmd_wr_data_valid,
    input wire rmd_wr_data_ready,
    input wire rmd_wr_done_valid,
    input wire wr_cmd_valid,
    input wire wr_cmd_ready,
    input wire wr_data_valid,
    input wire wr_data_ready,
    input wire wr_done_valid,

    // Completions
    input wire                          be_done_valid,
    input wire                          be_done_ready,
    input wire [        `OGC_JOB_W-1:0] be_done_id,
    input wire                          rmd_done_valid,
    input wire                          rmd_done_ready,
    input wire [        `OGC_JOB_W-1:0] rmd_done_id,
    input wire                          dec_done_valid,
    input wire                          dec_done_ready,
    input wire [        `OGC_JOB_W-1:0] dec_done_id,
    input wire [     `OGC_STATUS_W-1:0] dec_done_status,
    input wire [                   1:0] dec_done_crc,
    input wire                          dec_done_seg,
    input wire [                   1:0] dec_done_retry,
    input wire [                  31:0] dec_done_cycles,
    input wire [                   3:0] dec_done_hits,
    input wire [                   3:0] dec_done_early,
    input wire [`OGC_SHORT_CORR_W-1:0] dec_done_corr,
    input wire [`OGC_SHORT_CORR_W-1:0] dec_done_margin
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam SHORT_CYCLES_MAX = 300;

  wire dispatch = dec_job_valid && dec_job_ready;
  wire done = dec_done_valid && dec_done_ready;
  wire rmd_done = rmd_done_valid && rmd_done_ready;
  wire be_done = be_done_valid && be_done_ready;

  // Dispatch in order on the read client: a short-code job only while no
  // polar job reads or waits to read, a polar job only while ogc_rmd does
  // not fetch
  a_short_dispatch: assert property (dispatch && dec_job_short |-> front_rd_free && rmd_start_ready);
  a_polar_dispatch: assert property (dispatch && !dec_job_short |-> front_ready && !rmd_fetching);
  a_short_start_valid: assert property (rmd_start_valid |-> dec_job_valid && dec_job_short);
  a_fetch_front_quiet: assert property (rmd_fetching |-> front_rd_free);
  a_rr_cmd_alone: assert property (rr_rd_cmd_valid |-> !rmd_fetching);

  // Read commands whose last beat has not arrived, per reader
  reg [2:0] rr_open_reg;
  reg [2:0] rmd_open_reg;
  wire rr_cmd = rr_rd_cmd_valid && rr_rd_cmd_ready;
  wire rmd_cmd = rmd_rd_cmd_valid && rmd_rd_cmd_ready;
  wire rr_last = rr_rd_data_valid && rr_rd_data_ready && rd_data_last;
  wire rmd_last = rmd_rd_data_valid && rmd_rd_data_ready && rd_data_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_open_reg  <= 3'd0;
      rmd_open_reg <= 3'd0;
    end else begin
      rr_open_reg  <= rr_open_reg + {2'd0, rr_cmd} - {2'd0, rr_last};
      rmd_open_reg <= rmd_open_reg + {2'd0, rmd_cmd} - {2'd0, rmd_last};
    end
  end

  // The read client is owned by one reader at a time, and no beat reaches
  // the other
  a_rd_one_owner: assert property (!(rr_open_reg != 3'd0 && rmd_open_reg != 3'd0));
  a_rd_rr_cmd_alone: assert property (rr_cmd |-> rmd_open_reg == 3'd0);
  a_rd_rmd_cmd_alone: assert property (rmd_cmd |-> rr_open_reg == 3'd0);
  a_rd_cmd_one: assert property (!(rr_cmd && rmd_cmd));
  a_rd_cmd_passed: assert property (rd_cmd_valid && rd_cmd_ready |-> rr_cmd || rmd_cmd);
  a_rd_rmd_owns: assert property (rmd_open_reg != 3'd0 |-> rmd_fetching);
  a_rd_beat_rr: assert property (rd_data_valid && rr_open_reg != 3'd0 |->
                                 rr_rd_data_valid && !rmd_rd_data_valid && rd_data_ready == rr_rd_data_ready);
  a_rd_beat_rmd: assert property (rd_data_valid && rmd_open_reg != 3'd0 |->
                                  rmd_rd_data_valid && !rr_rd_data_valid && rd_data_ready == rmd_rd_data_ready);
  a_rd_beat_owned: assert property (rd_data_valid |-> rr_open_reg != 3'd0 || rmd_open_reg != 3'd0);

  // Write commands whose answer has not arrived, per writer, and the beats
  // owed on the shared port
  reg be_wr_open_reg;
  reg rmd_wr_open_reg;
  wire be_wr_cmd = be_wr_cmd_valid && be_wr_cmd_ready;
  wire rmd_wr_cmd = rmd_wr_cmd_valid && rmd_wr_cmd_ready;
  wire be_beat = be_wr_data_valid && be_wr_data_ready;
  wire rmd_beat = rmd_wr_data_valid && rmd_wr_data_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      be_wr_open_reg  <= 1'b0;
      rmd_wr_open_reg <= 1'b0;
    end else begin
      if (be_wr_cmd) be_wr_open_reg <= 1'b1;
      else if (be_wr_done_valid) be_wr_open_reg <= 1'b0;
      if (rmd_wr_cmd) rmd_wr_open_reg <= 1'b1;
      else if (rmd_wr_done_valid) rmd_wr_open_reg <= 1'b0;
    end
  end

  // The result writer takes one command at a time from the back end or
  // ogc_rmd and keeps it until its answer, which goes to its owner alone
  a_wr_one_open: assert property (wr_cmd_valid |-> !be_wr_open_reg && !rmd_wr_open_reg);
  a_wr_cmd_one: assert property (!(be_wr_cmd && rmd_wr_cmd));
  a_wr_cmd_passed: assert property (wr_cmd_valid && wr_cmd_ready |-> be_wr_cmd || rmd_wr_cmd);
  a_wr_beat_be: assert property (be_beat |-> be_wr_open_reg && !rmd_beat);
  a_wr_beat_rmd: assert property (rmd_beat |-> rmd_wr_open_reg && !be_beat);
  a_wr_beat_passed: assert property (wr_data_valid && wr_data_ready |-> be_beat || rmd_beat);
  a_wr_no_stray: assert property (be_wr_open_reg |-> !(rmd_wr_data_valid && rmd_wr_data_ready));
  a_wr_done_be: assert property (be_wr_done_valid |-> be_wr_open_reg && wr_done_valid && !rmd_wr_done_valid);
  a_wr_done_rmd: assert property (rmd_wr_done_valid |-> rmd_wr_open_reg && wr_done_valid);
  a_wr_done_owned: assert property (wr_done_valid |-> be_wr_done_valid || rmd_wr_done_valid);

  // Job that ogc_rmd holds, from its start to its completion
  reg [`OGC_JOB_W-1:0] rmd_job_reg;
  reg                  rmd_busy_reg;

  // Exactly one completion per dispatched decode, from the engine that ran
  // it: the back end for a polar job or search, ogc_rmd for a short-code job
  reg [15:0] held_reg;
  reg [15:0] short_reg;
  reg [15:0] decided_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg    <= 16'd0;
      decided_reg <= 16'd0;
    end else begin
      if (done) held_reg[dec_done_id] <= 1'b0;
      if (dispatch) begin
        held_reg[dec_job_id]    <= 1'b1;
        decided_reg[dec_job_id] <= 1'b0;
      end
      if (short_event) decided_reg[rmd_job_reg] <= 1'b1;
    end
    if (dispatch) short_reg[dec_job_id] <= dec_job_short;
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      rmd_busy_reg <= 1'b0;
    end else if (rmd_start_valid && rmd_start_ready) begin
      rmd_busy_reg <= 1'b1;
    end else if (rmd_done) begin
      rmd_busy_reg <= 1'b0;
    end
    if (rmd_start_valid && rmd_start_ready) rmd_job_reg <= dec_job_id;
  end

  a_dispatch_free: assert property (dispatch |-> !held_reg[dec_job_id]);
  a_done_held: assert property (done |-> held_reg[dec_done_id]);
  a_done_one_source: assert property (done |-> be_done != rmd_done);
  a_done_be_first: assert property (be_done_valid |-> !rmd_done_ready);
  a_done_rmd_short: assert property (rmd_done |-> short_reg[rmd_done_id] && rmd_busy_reg &&
                                     rmd_done_id == rmd_job_reg);
  a_done_be_polar: assert property (be_done |-> !short_reg[be_done_id]);
  a_short_event_job: assert property (short_event |-> rmd_busy_reg && !decided_reg[rmd_job_reg]);

  // A short-code completion carries no CRC, segment, retry or search flags,
  // CYCLES of at most 300, and CORR and MARGIN only with its decision. Every
  // other completion has CORR and MARGIN 0.
  wire short_done = done && short_reg[dec_done_id];
  wire short_status = dec_done_status == `OGC_ST_OK || dec_done_status == `OGC_ST_READ_ERR ||
      dec_done_status == `OGC_ST_WRITE_ERR || dec_done_status == `OGC_ST_ABORTED;

  a_short_done_flags: assert property (short_done |-> dec_done_crc == 2'd0 && !dec_done_seg &&
                                       dec_done_retry == 2'd0 && dec_done_hits == 4'd0 &&
                                       dec_done_early == 4'd0 && short_status);
  a_short_done_cycles: assert property (short_done |-> dec_done_cycles <= SHORT_CYCLES_MAX);
  a_short_done_decision: assert property (short_done && !decided_reg[dec_done_id] |->
                                          dec_done_corr == 11'd0 && dec_done_margin == 11'd0);
  a_short_done_ok: assert property (short_done && dec_done_status == `OGC_ST_OK |-> decided_reg[dec_done_id]);
  a_polar_done_corr: assert property (done && !short_reg[dec_done_id] |->
                                      dec_done_corr == 11'd0 && dec_done_margin == 11'd0);

  // A short-code completion taken while the back end holds a polar decode
  // dispatched before it
  reg [31:0] dispatch_count_reg;
  reg [31:0] stamp_reg[0:15];
  reg [15:0] older_polar;
  integer job;

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch_count_reg <= 32'd0;
    end else if (dispatch) begin
      dispatch_count_reg <= dispatch_count_reg + 32'd1;
    end
    if (dispatch) stamp_reg[dec_job_id] <= dispatch_count_reg;
  end

  always @(*) begin
    for (job = 0; job < 16; job = job + 1) begin
      older_polar[job] = held_reg[job] && !short_reg[job] && stamp_reg[job] < stamp_reg[rmd_done_id];
    end
  end

  cp_seq_short_overtake: cover property (rmd_done && (|older_polar));

  // A short-code job waits for the read client behind the front end, and a
  // polar job waits for the read of a short-code job
  cp_seq_short_wait_front: cover property (dec_job_valid && dec_job_short && rmd_start_ready && !front_rd_free);
  cp_seq_polar_wait_short: cover property (dec_job_valid && !dec_job_short && front_ready && rmd_fetching);

endmodule

bind ogc_seq ogc_seq_short_chk u_seq_short_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dec_job_valid    (dec_job_valid),
    .dec_job_ready    (dec_job_ready),
    .dec_job_id       (dec_job_id),
    .dec_job_short    (dec_job_short),
    .front_ready      (front_ready),
    .front_rd_free    (front_rd_free),
    .rmd_start_valid  (rmd_start_valid),
    .rmd_start_ready  (rmd_start_ready),
    .rmd_fetching     (rmd_fetching),
    .short_event      (short_event),
    .rr_rd_cmd_valid  (rr_rd_cmd_valid),
    .rr_rd_cmd_ready  (rr_rd_cmd_ready),
    .rr_rd_data_valid (rr_rd_data_valid),
    .rr_rd_data_ready (rr_rd_data_ready),
    .rmd_rd_cmd_valid (rmd_rd_cmd_valid),
    .rmd_rd_cmd_ready (rmd_rd_cmd_ready),
    .rmd_rd_data_valid(rmd_rd_data_valid),
    .rmd_rd_data_ready(rmd_rd_data_ready),
    .rd_cmd_valid     (rd_cmd_valid),
    .rd_cmd_ready     (rd_cmd_ready),
    .rd_data_valid    (rd_data_valid),
    .rd_data_ready    (rd_data_ready),
    .rd_data_last     (rd_data_last),
    .be_wr_cmd_valid  (be_wr_cmd_valid),
    .be_wr_cmd_ready  (be_wr_cmd_ready),
    .be_wr_data_valid (be_wr_data_valid),
    .be_wr_data_ready (be_wr_data_ready),
    .be_wr_done_valid (be_wr_done_valid),
    .rmd_wr_cmd_valid (rmd_wr_cmd_valid),
    .rmd_wr_cmd_ready (rmd_wr_cmd_ready),
    .rmd_wr_data_valid(rmd_wr_data_valid),
    .rmd_wr_data_ready(rmd_wr_data_ready),
    .rmd_wr_done_valid(rmd_wr_done_valid),
    .wr_cmd_valid     (wr_cmd_valid),
    .wr_cmd_ready     (wr_cmd_ready),
    .wr_data_valid    (wr_data_valid),
    .wr_data_ready    (wr_data_ready),
    .wr_done_valid    (wr_done_valid),
    .be_done_valid    (be_done_valid),
    .be_done_ready    (be_done_ready),
    .be_done_id       (be_done_id),
    .rmd_done_valid   (rmd_done_valid),
    .rmd_done_ready   (rmd_done_ready),
    .rmd_done_id      (rmd_done_id),
    .dec_done_valid   (dec_done_valid),
    .dec_done_ready   (dec_done_ready),
    .dec_done_id      (dec_done_id),
    .dec_done_status  (dec_done_status),
    .dec_done_crc     (dec_done_crc),
    .dec_done_seg     (dec_done_seg),
    .dec_done_retry   (dec_done_retry),
    .dec_done_cycles  (dec_done_cycles),
    .dec_done_hits    (dec_done_hits),
    .dec_done_early   (dec_done_early),
    .dec_done_corr    (dec_done_corr),
    .dec_done_margin  (dec_done_margin)
);
