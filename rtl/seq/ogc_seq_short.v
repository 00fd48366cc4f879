// Sequencer short-code side

`include "ogc_defines.vh"

module ogc_seq_short #(
    parameter ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Dispatch between the front end and ogc_rmd
    input  wire dec_job_valid,
    output wire dec_job_ready,
    input  wire dec_job_short,
    output wire front_valid,
    input  wire front_ready,
    input  wire front_rd_free,
    output wire rmd_start_valid,
    input  wire rmd_start_ready,
    input  wire rmd_fetching,

    // Read port of rate recovery
    input  wire                      rr_rd_cmd_valid,
    output wire                      rr_rd_cmd_ready,
    input  wire [    ADDR_WIDTH-1:0] rr_rd_cmd_addr,
    input  wire [`OGC_DMA_LEN_W-1:0] rr_rd_cmd_len,
    output wire                      rr_rd_data_valid,
    input  wire                      rr_rd_data_ready,

    // Read port of ogc_rmd
    input  wire                      rmd_rd_cmd_valid,
    output wire                      rmd_rd_cmd_ready,
    input  wire [    ADDR_WIDTH-1:0] rmd_rd_cmd_addr,
    input  wire [`OGC_DMA_LEN_W-1:0] rmd_rd_cmd_len,
    output wire                      rmd_rd_data_valid,
    input  wire                      rmd_rd_data_ready,

    // DMA read client of rate recovery
    output wire                      rd_cmd_valid,
    input  wire                      rd_cmd_ready,
    output wire [    ADDR_WIDTH-1:0] rd_cmd_addr,
    output wire [`OGC_DMA_LEN_W-1:0] rd_cmd_len,
    input  wire                      rd_data_valid,
    output wire                      rd_data_ready,

    // Result writes of the back end
    input  wire                       be_wr_cmd_valid,
    output wire                       be_wr_cmd_ready,
    input  wire [     ADDR_WIDTH-1:0] be_wr_cmd_addr,
    input  wire [ `OGC_DMA_LEN_W-1:0] be_wr_cmd_len,
    input  wire                       be_wr_data_valid,
    output wire                       be_wr_data_ready,
    input  wire [`OGC_AXI_DATA_W-1:0] be_wr_data,
    input  wire                       be_wr_data_last,
    output wire                       be_wr_done_valid,

    // Result writes of ogc_rmd
    input  wire                       rmd_wr_cmd_valid,
    output wire                       rmd_wr_cmd_ready,
    input  wire [     ADDR_WIDTH-1:0] rmd_wr_cmd_addr,
    input  wire [ `OGC_DMA_LEN_W-1:0] rmd_wr_cmd_len,
    input  wire                       rmd_wr_data_valid,
    output wire                       rmd_wr_data_ready,
    // Bytes beyond the two of a short-code payload are not written
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`OGC_AXI_DATA_W-1:0] rmd_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       rmd_wr_data_last,
    output wire                       rmd_wr_done_valid,

    // DMA write client of the result writer
    output wire                       wr_cmd_valid,
    input  wire                       wr_cmd_ready,
    output wire [     ADDR_WIDTH-1:0] wr_cmd_addr,
    output wire [ `OGC_DMA_LEN_W-1:0] wr_cmd_len,
    output wire                       wr_data_valid,
    input  wire                       wr_data_ready,
    output wire [`OGC_AXI_DATA_W-1:0] wr_data,
    output wire                       wr_data_last,
    input  wire                       wr_done_valid,

    // Completions of the back end
    input  wire                     be_done_valid,
    output wire                     be_done_ready,
    input  wire [   `OGC_JOB_W-1:0] be_done_id,
    input  wire [`OGC_STATUS_W-1:0] be_done_status,
    input  wire [              1:0] be_done_crc,
    input  wire                     be_done_seg,
    input  wire [              1:0] be_done_retry,
    input  wire [             31:0] be_done_cycles,
    input  wire [              3:0] be_done_hits,
    input  wire [              3:0] be_done_early,

    // Completions of ogc_rmd
    input  wire                         rmd_done_valid,
    output wire                         rmd_done_ready,
    input  wire [       `OGC_JOB_W-1:0] rmd_done_id,
    input  wire [    `OGC_STATUS_W-1:0] rmd_done_status,
    input  wire [ `OGC_SHORT_CYC_W-1:0] rmd_done_cycles,
    input  wire [`OGC_SHORT_CORR_W-1:0] rmd_done_corr,
    input  wire [`OGC_SHORT_CORR_W-1:0] rmd_done_margin,

    // Completions to the job queues
    output wire                         dec_done_valid,
    input  wire                         dec_done_ready,
    output wire [       `OGC_JOB_W-1:0] dec_done_id,
    output wire [    `OGC_STATUS_W-1:0] dec_done_status,
    output wire [                  1:0] dec_done_crc,
    output wire                         dec_done_seg,
    output wire [                  1:0] dec_done_retry,
    output wire [                 31:0] dec_done_cycles,
    output wire [                  3:0] dec_done_hits,
    output wire [                  3:0] dec_done_early,
    output wire [`OGC_SHORT_CORR_W-1:0] dec_done_corr,
    output wire [`OGC_SHORT_CORR_W-1:0] dec_done_margin
);

  // Hand out jobs in dispatch order on the read client. A short-code job
  // waits until no polar job fetches or waits in the front end, and a polar
  // job waits while ogc_rmd fetches.
  assign front_valid = dec_job_valid && !dec_job_short && !rmd_fetching;
  assign rmd_start_valid = dec_job_valid && dec_job_short && front_rd_free;
  assign dec_job_ready   = dec_job_short ? (rmd_start_ready && front_rd_free) :
                                           (front_ready && !rmd_fetching);

  // Read client, owned by ogc_rmd while it fetches
  assign rd_cmd_valid = rmd_fetching ? rmd_rd_cmd_valid : rr_rd_cmd_valid;
  assign rd_cmd_addr = rmd_fetching ? rmd_rd_cmd_addr : rr_rd_cmd_addr;
  assign rd_cmd_len = rmd_fetching ? rmd_rd_cmd_len : rr_rd_cmd_len;
  assign rd_data_ready = rmd_fetching ? rmd_rd_data_ready : rr_rd_data_ready;
  assign rr_rd_cmd_ready = rd_cmd_ready && !rmd_fetching;
  assign rr_rd_data_valid = rd_data_valid && !rmd_fetching;
  assign rmd_rd_cmd_ready = rd_cmd_ready && rmd_fetching;
  assign rmd_rd_data_valid = rd_data_valid && rmd_fetching;

  // Result writer, one command at a time
  //
  // The first offer picks the owner, the back end first, and the owner keeps
  // the port until the answer of its command, so every beat and the answer
  // belong to the command open.
  // ogc_rmd writes ceil(A / 8) bytes, two at most, and the DMA writes only
  // the bytes of the command, so only its low 16 data bits are carried
  localparam RMD_DATA_W = 16;

  reg  wr_owned_reg;
  reg  wr_rmd_reg;
  reg  wr_sent_reg;

  wire wr_rmd = wr_owned_reg ? wr_rmd_reg : !be_wr_cmd_valid;
  wire wr_offer = wr_rmd ? rmd_wr_cmd_valid : be_wr_cmd_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_owned_reg <= 1'b0;
      wr_rmd_reg   <= 1'b0;
      wr_sent_reg  <= 1'b0;
    end else begin
      if (wr_owned_reg && wr_done_valid) begin
        wr_owned_reg <= 1'b0;
        wr_sent_reg  <= 1'b0;
      end else begin
        if (!wr_owned_reg && wr_offer) begin
          wr_owned_reg <= 1'b1;
          wr_rmd_reg   <= wr_rmd;
        end
        if (wr_cmd_valid && wr_cmd_ready) begin
          wr_sent_reg <= 1'b1;
        end
      end
    end
  end

  assign wr_cmd_valid = wr_offer && !wr_sent_reg;
  assign wr_cmd_addr = wr_rmd ? rmd_wr_cmd_addr : be_wr_cmd_addr;
  assign wr_cmd_len = wr_rmd ? rmd_wr_cmd_len : be_wr_cmd_len;
  assign wr_data_valid = wr_rmd ? rmd_wr_data_valid : be_wr_data_valid;
  assign wr_data = {
    be_wr_data[`OGC_AXI_DATA_W-1:RMD_DATA_W] & {(`OGC_AXI_DATA_W - RMD_DATA_W) {!wr_rmd}},
    wr_rmd ? rmd_wr_data[RMD_DATA_W-1:0] : be_wr_data[RMD_DATA_W-1:0]
  };
  assign wr_data_last = wr_rmd ? rmd_wr_data_last : be_wr_data_last;
  assign be_wr_cmd_ready = wr_cmd_ready && !wr_rmd && !wr_sent_reg;
  assign rmd_wr_cmd_ready = wr_cmd_ready && wr_rmd && !wr_sent_reg;
  assign be_wr_data_ready = wr_data_ready && !wr_rmd;
  assign rmd_wr_data_ready = wr_data_ready && wr_rmd;
  assign be_wr_done_valid = wr_done_valid && wr_owned_reg && !wr_rmd_reg;
  assign rmd_wr_done_valid = wr_done_valid && wr_owned_reg && wr_rmd_reg;

  // Completions, the back end first
  assign dec_done_valid = be_done_valid || rmd_done_valid;
  assign be_done_ready = dec_done_ready;
  assign rmd_done_ready = dec_done_ready && !be_done_valid;
  assign dec_done_id = be_done_valid ? be_done_id : rmd_done_id;
  assign dec_done_status = be_done_valid ? be_done_status : rmd_done_status;
  assign dec_done_crc = be_done_valid ? be_done_crc : 2'd0;
  assign dec_done_seg = be_done_valid && be_done_seg;
  assign dec_done_retry = be_done_valid ? be_done_retry : 2'd0;
  assign dec_done_hits = be_done_valid ? be_done_hits : 4'd0;
  assign dec_done_early = be_done_valid ? be_done_early : 4'd0;
  assign dec_done_cycles = be_done_valid ? be_done_cycles :
      {{(32 - `OGC_SHORT_CYC_W) {1'b0}}, rmd_done_cycles};
  assign dec_done_corr = be_done_valid ? {`OGC_SHORT_CORR_W{1'b0}} : rmd_done_corr;
  assign dec_done_margin = be_done_valid ? {`OGC_SHORT_CORR_W{1'b0}} : rmd_done_margin;

endmodule
