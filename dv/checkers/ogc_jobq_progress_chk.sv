// Job completion checker

module ogc_jobq_progress_chk #(
    parameter ADDR_WIDTH = 40
) (
    input wire                  clk,
    input wire                  rst_n,
    // Descriptor beats
    input wire [         127:0] rd_data,
    input wire                  desc_first,
    input wire                  desc_addr,
    input wire [           3:0] free_pick,
    input wire [           3:0] desc_id_reg,
    // Engines
    input wire                  dec_job_valid,
    input wire                  dec_job_ready,
    input wire [           3:0] dec_job_id,
    input wire [ADDR_WIDTH-1:0] dec_job_in_addr,
    input wire                  dec_done_valid,
    input wire                  dec_done_ready,
    input wire [           3:0] dec_done_id,
    input wire                  enc_job_valid,
    input wire                  enc_job_ready,
    input wire [           3:0] enc_job_id,
    input wire [ADDR_WIDTH-1:0] enc_job_in_addr,
    input wire                  enc_done_valid,
    input wire                  enc_done_ready,
    input wire [           3:0] enc_done_id,
    // Job table
    input wire [           1:0] entry_ring_reg [0:15],
    input wire [           3:0] entry_index_reg[0:15],
    input wire                  take_valid,
    input wire [           3:0] take_id,
    // Completion records
    input wire                  wr_cmd_valid,
    input wire                  wr_cmd_ready,
    input wire                  wr_data_valid,
    input wire                  wr_data_ready,
    input wire [         127:0] wr_data,
    input wire                  wr_done_valid,
    input wire [          15:0] ring_log2size,
    input wire                  ring_fatal,
    input wire                  cq_room
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // A record leaves within RECORD_CYCLES cycles per ring in which the writer
  // waits neither for memory nor for room in the completion ring
  localparam RINGS = 4;
  localparam RECORD_CYCLES = 4;
  localparam PROGRESS_CYCLES = RINGS * RECORD_CYCLES;

  localparam [3:0] ST_FETCH_ERR = 4'd3;
  localparam [3:0] ST_ABORTED = 4'd6;

  integer ring_index;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Records as they leave, each naming its job by ring and low index bits
  wire        record = wr_data_valid && wr_data_ready;
  wire [31:0] record_tag = wr_data[31:0];
  wire [ 7:0] record_index = wr_data[39:32];
  wire [ 1:0] record_ring = wr_data[41:40];
  wire [ 3:0] record_status = wr_data[51:48];
  wire [ 5:0] record_slot = {record_ring, record_index[3:0]};

  function automatic [7:0] index_mask(input [3:0] log2size);
    index_mask = (log2size >= 4'd8) ? 8'hFF : ~(8'hFF << log2size);
  endfunction

  // Slots of the jobs handed to an engine and of those it answered
  wire dec_accept = dec_job_valid && dec_job_ready;
  wire enc_accept = enc_job_valid && enc_job_ready;
  wire dec_done = dec_done_valid && dec_done_ready;
  wire enc_done = enc_done_valid && enc_done_ready;
  wire [5:0] dec_job_slot = {entry_ring_reg[dec_job_id], entry_index_reg[dec_job_id]};
  wire [5:0] enc_job_slot = {entry_ring_reg[enc_job_id], entry_index_reg[enc_job_id]};
  wire [5:0] dec_done_slot = {entry_ring_reg[dec_done_id], entry_index_reg[dec_done_id]};
  wire [5:0] enc_done_slot = {entry_ring_reg[enc_done_id], entry_index_reg[enc_done_id]};

  reg [63:0] dispatched_reg;
  reg [63:0] answered_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatched_reg <= 64'd0;
      answered_reg   <= 64'd0;
    end else begin
      if (dec_accept) dispatched_reg[dec_job_slot] <= 1'b1;
      if (enc_accept) dispatched_reg[enc_job_slot] <= 1'b1;
      if (dec_done) answered_reg[dec_done_slot] <= 1'b1;
      if (enc_done) answered_reg[enc_done_slot] <= 1'b1;
      if (record) begin
        dispatched_reg[record_slot] <= 1'b0;
        answered_reg[record_slot]   <= 1'b0;
      end
    end
  end

  // Engines get each job at most once
  a_dispatch_once :
  assert property (dec_accept |-> !dispatched_reg[dec_job_slot]);
  a_dispatch_once_enc :
  assert property (enc_accept |-> !dispatched_reg[enc_job_slot]);
  a_dispatch_one_slot :
  assert property (dec_accept && enc_accept |-> dec_job_slot != enc_job_slot);

  // A job an engine took is recorded only after the engine answered
  a_record_answered :
  assert property (record && dispatched_reg[record_slot] |-> answered_reg[record_slot]);

  // Descriptor words as fetched, per table entry
  reg [31:0] tag_reg[0:15];
  reg [ADDR_WIDTH-1:0] in_addr_reg[0:15];
  reg [31:0] record_expect_tag_reg;

  always @(posedge clk) begin
    if (desc_first) tag_reg[free_pick] <= rd_data[63:32];
    if (desc_addr) in_addr_reg[desc_id_reg] <= rd_data[ADDR_WIDTH-1:0];
    if (take_valid) record_expect_tag_reg <= tag_reg[take_id];
  end

  // Engines get the input address of their own descriptor
  a_dec_own_descriptor :
  assert property (dec_accept |-> dec_job_in_addr == in_addr_reg[dec_job_id]);
  a_enc_own_descriptor :
  assert property (enc_accept |-> enc_job_in_addr == in_addr_reg[enc_job_id]);

  // A record carries its job's tag, or 0 after a failed descriptor read
  a_record_tag :
  assert property (record |->
      (record_status == ST_FETCH_ERR) ? record_tag == 32'd0 :
      (record_status == ST_ABORTED) ? (record_tag == 32'd0 || record_tag == record_expect_tag_reg) :
      record_tag == record_expect_tag_reg);

  // Record writes still owing a response
  reg [2:0] write_pending_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      write_pending_reg <= 3'd0;
    end else begin
      write_pending_reg <= write_pending_reg + record - wr_done_valid;
    end
  end

  wire writer_waits = ring_fatal || !cq_room || (wr_cmd_valid && !wr_cmd_ready) ||
      (wr_data_valid && !wr_data_ready) || (write_pending_reg != 3'd0);

  // Next record index per ring, and the cycles its answered job waits
  reg [7:0] expect_reg[0:RINGS-1];
  reg [5:0] progress_reg[0:RINGS-1];
  wire [RINGS-1:0] head_answered;

  genvar ring;
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_head
      assign head_answered[ring] = answered_reg[{ring[1:0], expect_reg[ring][3:0]}];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring_index = 0; ring_index < RINGS; ring_index = ring_index + 1) begin
        expect_reg[ring_index]   <= 8'd0;
        progress_reg[ring_index] <= 6'd0;
      end
    end else begin
      for (ring_index = 0; ring_index < RINGS; ring_index = ring_index + 1) begin
        if (record && record_ring == ring_index[1:0]) begin
          expect_reg[ring_index] <= (expect_reg[ring_index] + 8'd1) & index_mask(
              ring_log2size[4*ring_index+:4]
          );
          progress_reg[ring_index] <= 6'd0;
        end else if (head_answered[ring_index] && !writer_waits &&
                     progress_reg[ring_index] != 6'd63) begin
          progress_reg[ring_index] <= progress_reg[ring_index] + 6'd1;
        end
      end
    end
  end

  // An answered job's record leaves within a bound once the ring's earlier
  // records have left
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      a_progress :
      assert property (progress_reg[ring] <= PROGRESS_CYCLES);
    end
  endgenerate

endmodule

bind ogc_jobq ogc_jobq_progress_chk #(
    .ADDR_WIDTH(ADDR_WIDTH)
) u_jobq_progress_chk (
    .cq_room(u_cpl.cq_room),
    .*
);
