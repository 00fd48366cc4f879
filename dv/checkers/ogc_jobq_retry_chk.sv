// Retry flag checker of the job queue

module ogc_jobq_retry_chk (
    input wire         clk,
    input wire         rst_n,
    // Descriptor beats
    input wire [127:0] rd_data,
    input wire         desc_first,
    input wire [  3:0] free_pick,
    // Engines
    input wire         dec_job_valid,
    input wire         dec_job_ready,
    input wire [  3:0] dec_job_id,
    input wire         dec_job_adapt,
    input wire         dec_job_leaf,
    input wire         dec_done_valid,
    input wire         dec_done_ready,
    input wire [  3:0] dec_done_id,
    input wire [  1:0] dec_done_retry,
    input wire         enc_done_valid,
    input wire         enc_done_ready,
    input wire [  3:0] enc_done_id,
    // Completion records
    input wire         take_valid,
    input wire [  3:0] take_id,
    input wire         wr_data_valid,
    input wire         wr_data_ready,
    input wire [127:0] wr_data
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam [3:0] OP_DECODE = 4'd1;
  localparam [3:0] ST_OK = 4'd0;
  localparam [3:0] ST_CRC_FAIL = 4'd1;
  localparam [3:0] ST_WRITE_ERR = 4'd5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Records as they leave
  wire       record = wr_data_valid && wr_data_ready;
  wire [3:0] record_status = wr_data[51:48];
  wire [1:0] record_retry = wr_data[60:59];
  wire       record_keeps_flags = record_status == ST_OK || record_status == ST_CRC_FAIL ||
      record_status == ST_WRITE_ERR;

  // Per table entry: a decode with ADAPT, answered, and the answer's retry flags
  wire dec_accept = dec_job_valid && dec_job_ready;
  wire dec_done = dec_done_valid && dec_done_ready;
  wire enc_done = enc_done_valid && enc_done_ready;

  reg [15:0] adaptive_reg;
  reg [15:0] leaf_reg;
  reg [15:0] answered_reg;
  reg [ 1:0] answer_retry_reg[0:15];

  always @(posedge clk) begin
    if (!rst_n) begin
      answered_reg <= 16'd0;
    end else begin
      if (desc_first) answered_reg[free_pick] <= 1'b0;
      if (dec_done) answered_reg[dec_done_id] <= 1'b1;
      if (enc_done) answered_reg[enc_done_id] <= 1'b1;
    end
    // A short-code decode (A below 12) ignores ADAPT
    if (desc_first) adaptive_reg[free_pick] <= rd_data[11] && rd_data[3:0] == OP_DECODE &&
        rd_data[74:64] >= 11'd12;
    if (desc_first) leaf_reg[free_pick] <= rd_data[7];
    if (dec_done) answer_retry_reg[dec_done_id] <= dec_done_retry;
    if (enc_done) answer_retry_reg[enc_done_id] <= 2'd0;
  end

  // Take the entry of the next record as it is read out
  reg       expect_adaptive_reg;
  reg       expect_answered_reg;
  reg [1:0] expect_retry_reg;

  always @(posedge clk) begin
    if (take_valid) begin
      expect_adaptive_reg <= adaptive_reg[take_id];
      expect_answered_reg <= answered_reg[take_id];
      expect_retry_reg    <= answer_retry_reg[take_id];
    end
  end

  // Decodes get the ADAPT bit of their own descriptor
  a_dec_adapt :
  assert property (dec_accept |-> dec_job_adapt == adaptive_reg[dec_job_id]);

  // Decodes get the LEAF bit of their own descriptor
  a_dec_leaf :
  assert property (dec_accept |-> dec_job_leaf == leaf_reg[dec_job_id]);

  // A record whose status keeps flags carries the retry flags of its own
  // job's engine answer, and any other record carries them 0
  a_retry_kept :
  assert property (record && record_keeps_flags |->
      expect_answered_reg && record_retry == expect_retry_reg);
  a_retry_cleared :
  assert property (record && !record_keeps_flags |-> record_retry == 2'd0);

  // Only the record of a decode with ADAPT has a retry flag set
  a_retry_adapt :
  assert property (record && record_retry != 2'd0 |-> expect_adaptive_reg);

endmodule
