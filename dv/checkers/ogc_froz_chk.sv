// Code-construction checker

`include "ogc_defines.vh"

module ogc_froz_chk #(
    parameter ENABLE_ENC = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire [ 1:0] cc_req_valid,
    input wire [ 1:0] cc_req_ready,
    input wire [ 3:0] cc_req_target,
    input wire [ 1:0] cc_req_dec,
    input wire [21:0] cc_req_k,
    input wire [27:0] cc_req_e,
    input wire [ 3:0] cc_req_npc,
    input wire [ 1:0] cc_done_valid,
    input wire [ 3:0] cc_done_log2n,
    input wire [ 1:0] cc_done_rm_mode,
    input wire        mask_wr_en,
    input wire [ 1:0] mask_wr_target,
    input wire [ 4:0] mask_wr_addr,
    input wire [31:0] mask_wr_data,
    input wire [ 1:0] mask_wr_flags
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Track the request in service
  logic       busy;
  logic       port;
  logic [1:0] target;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (|(cc_req_valid & cc_req_ready)) begin
      busy   <= 1'b1;
      port   <= cc_req_ready[1];
      target <= cc_req_ready[1] ? cc_req_target[3:2] : cc_req_target[1:0];
    end else if (|cc_done_valid) begin
      busy <= 1'b0;
    end
  end

  // Requests are held until taken
  a_req0_hold: assert property (cc_req_valid[0] && !cc_req_ready[0] |=> cc_req_valid[0] &&
      $stable({cc_req_target[1:0], cc_req_dec[0], cc_req_k[10:0], cc_req_e[13:0], cc_req_npc[1:0]}));

  // Port 1 is a requester only with the encoder
  generate
    if (ENABLE_ENC != 0) begin : g_enc
      a_req1_hold: assert property (cc_req_valid[1] && !cc_req_ready[1] |=> cc_req_valid[1] &&
          $stable({cc_req_target[3:2], cc_req_dec[1], cc_req_k[21:11], cc_req_e[27:14], cc_req_npc[3:2]}));
    end
  endgenerate

  // Round robin: with both ports waiting, the port not served last goes first
  logic last_port;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_port <= 1'b1;
    end else if (|(cc_req_valid & cc_req_ready)) begin
      last_port <= cc_req_ready[1];
    end
  end

  generate
    if (ENABLE_ENC != 0) begin : g_enc_order
      a_round_robin: assert property (cc_req_valid == 2'b11 && |cc_req_ready |-> cc_req_ready[!last_port]);
    end
  endgenerate

  // One request at a time
  a_ready_onehot: assert property ($onehot0(cc_req_ready));
  a_ready_idle: assert property (busy && !(|cc_done_valid) |-> cc_req_ready == 2'b00);
  a_done_onehot: assert property ($onehot0(cc_done_valid));
  a_done_busy: assert property (|cc_done_valid |-> busy && cc_done_valid[port]);
  a_done_pulse: assert property (|cc_done_valid |=> cc_done_valid == 2'b00);

  // Mask writes belong to the request in service and stay below N / 32
  a_write_busy: assert property (mask_wr_en |-> busy && mask_wr_target == target);
  a_write_done: assert property (|cc_done_valid |-> !mask_wr_en);

  // Flags match the word written with them
  a_flag_zero: assert property (mask_wr_en |->
      mask_wr_flags[`OGC_MASK_FLAG_ZERO] == (mask_wr_data == 32'd0));
  a_flag_last: assert property (mask_wr_en |->
      mask_wr_flags[`OGC_MASK_FLAG_LAST] == (mask_wr_data == 32'h8000_0000));

  // Results are in range
  a_log2n_range: assert property (|cc_done_valid |-> cc_done_log2n >= 4'd5 && cc_done_log2n <= 4'd10);
  a_mode_range: assert property (|cc_done_valid |-> cc_done_rm_mode != 2'd3);

  // Mask words are written in order from word 0, and exactly N / 32 of them
  logic [5:0] next_word;

  always @(posedge clk) begin
    if (!rst_n || |(cc_req_valid & cc_req_ready)) begin
      next_word <= 6'd0;
    end else if (mask_wr_en) begin
      next_word <= next_word + 6'd1;
    end
  end

  a_write_order: assert property (mask_wr_en |-> {1'b0, mask_wr_addr} == next_word);
  a_write_count: assert property (|cc_done_valid |-> next_word == (6'd1 << (cc_done_log2n - 4'd5)));

  // Every accepted request completes
  //
  // The antecedent takes the sampled reset too. disable iff reads the reset
  // as it stands after the edge where reset ends, so without it an attempt
  // starts there from the busy flag of before the reset.
  a_progress: assert property (busy && rst_n |-> ##[0:2000] |cc_done_valid);

  // Without the encoder only port 0 is served
  generate
    if (ENABLE_ENC == 0) begin : g_no_enc
      a_port1_idle: assert property (!cc_req_ready[1] && !cc_done_valid[1]);
    end
  endgenerate

endmodule
