// Short-code decoder

`include "ogc_defines.vh"

module ogc_rmd #(
    parameter ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Job from the sequencer
    input  wire                  start_valid,
    output wire                  start_ready,
    input  wire [           3:0] start_id,
    input  wire [           3:0] start_a,
    input  wire [           3:0] start_qm,
    input  wire [          13:0] start_e,
    input  wire [           2:0] start_scale,
    input  wire [ADDR_WIDTH-1:0] start_in_addr,
    input  wire [ADDR_WIDTH-1:0] start_out_addr,
    input  wire                  abort_valid,
    input  wire [           3:0] abort_id,
    output wire                  fetching,

    // DMA read client
    output wire                  rd_cmd_valid,
    input  wire                  rd_cmd_ready,
    output wire [ADDR_WIDTH-1:0] rd_cmd_addr,
    output wire [          15:0] rd_cmd_len,
    input  wire                  rd_data_valid,
    output wire                  rd_data_ready,
    input  wire [         127:0] rd_data,
    input  wire                  rd_data_last,
    input  wire                  rd_data_err,

    // DMA write client
    output wire                  wr_cmd_valid,
    input  wire                  wr_cmd_ready,
    output wire [ADDR_WIDTH-1:0] wr_cmd_addr,
    output wire [          15:0] wr_cmd_len,
    output wire                  wr_data_valid,
    input  wire                  wr_data_ready,
    output wire [         127:0] wr_data,
    output wire                  wr_data_last,
    input  wire                  wr_done_valid,
    input  wire                  wr_done_err,

    // Completion
    output wire        done_valid,
    input  wire        done_ready,
    output wire [ 3:0] done_id,
    output wire [ 3:0] done_status,
    output wire [ 9:0] done_cycles,
    output wire [10:0] done_corr,
    output wire [10:0] done_margin,
    output wire        decide_event
);

  localparam SLOTS = `OGC_SHORT_POS;
  localparam ADD_W = 12;
  localparam HEADS = 4;
  localparam LAMBDA_W = 6;
  localparam CORR_W = `OGC_SHORT_CORR_W;

  wire                      job_start;
  wire [`OGC_SHORT_A_W-1:0] job_a;
  wire [     `OGC_QM_W-1:0] job_qm;
  wire [               3:0] e_tail;
  wire                      beat_last;
  wire                      shift;
  wire                      tail_zero;
  wire [               2:0] scale;
  wire [               4:0] mask_pass;
  wire [               2:0] row;
  wire [               2:0] sat_step;
  wire                      begin_search;
  wire [               8:0] count;
  wire [        CORR_W-1:0] best_corr;
  wire [        CORR_W-1:0] best_margin;
  wire [      `OGC_A_W-1:0] best_value;
  wire [   SLOTS*ADD_W-1:0] slot_add;
  wire [SLOTS*LAMBDA_W-1:0] lambda;
  wire [  HEADS*CORR_W-1:0] corr;

  // Job control, DMA ports and completion
  ogc_rmd_ctrl #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_ready   (start_ready),
      .start_id      (start_id),
      .start_a       (start_a),
      .start_qm      (start_qm),
      .start_e       (start_e),
      .start_scale   (start_scale),
      .start_in_addr (start_in_addr),
      .start_out_addr(start_out_addr),
      .abort_valid   (abort_valid),
      .abort_id      (abort_id),
      .fetching      (fetching),
      .rd_cmd_valid  (rd_cmd_valid),
      .rd_cmd_ready  (rd_cmd_ready),
      .rd_cmd_addr   (rd_cmd_addr),
      .rd_cmd_len    (rd_cmd_len),
      .rd_data_valid (rd_data_valid),
      .rd_data_ready (rd_data_ready),
      .rd_data_last  (rd_data_last),
      .rd_data_err   (rd_data_err),
      .wr_cmd_valid  (wr_cmd_valid),
      .wr_cmd_ready  (wr_cmd_ready),
      .wr_cmd_addr   (wr_cmd_addr),
      .wr_cmd_len    (wr_cmd_len),
      .wr_data_valid (wr_data_valid),
      .wr_data_ready (wr_data_ready),
      .wr_data       (wr_data),
      .wr_data_last  (wr_data_last),
      .wr_done_valid (wr_done_valid),
      .wr_done_err   (wr_done_err),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_id       (done_id),
      .done_status   (done_status),
      .done_cycles   (done_cycles),
      .done_corr     (done_corr),
      .done_margin   (done_margin),
      .decide_event  (decide_event),
      .job_start     (job_start),
      .job_a         (job_a),
      .job_qm        (job_qm),
      .e_tail        (e_tail),
      .beat_last     (beat_last),
      .shift         (shift),
      .tail_zero     (tail_zero),
      .scale         (scale),
      .mask_pass     (mask_pass),
      .row           (row),
      .sat_step      (sat_step),
      .begin_search  (begin_search),
      .count         (count),
      .best_corr     (best_corr),
      .best_margin   (best_margin),
      .best_value    (best_value)
  );

  // Route each beat to the position slots
  ogc_rmd_route #(
      .SLOTS(SLOTS),
      .ADD_W(ADD_W)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_start (job_start),
      .a         (job_a),
      .qm        (job_qm),
      .e_tail    (e_tail),
      .beat_valid(rd_data_valid),
      .ready_beat(rd_data_ready),
      .beat_last (beat_last),
      .beat_data (rd_data),
      .slot_add  (slot_add)
  );

  // Sum the positions, then saturate them in place
  ogc_rmd_ring #(
      .SLOTS   (SLOTS),
      .ADD_W   (ADD_W),
      .HEADS   (HEADS),
      .LAMBDA_W(LAMBDA_W)
  ) u_ring (
      .clk      (clk),
      .slot_add (slot_add),
      .shift    (shift),
      .tail_zero(tail_zero),
      .scale    (scale),
      .block    (job_a >= 4'd3),
      .step     (sat_step),
      .lambda   (lambda)
  );

  // Correlate one row of payloads of one mask combination a cycle
  ogc_rmd_fht #(
      .SLOTS   (SLOTS),
      .HEADS   (HEADS),
      .LAMBDA_W(LAMBDA_W),
      .CORR_W  (CORR_W)
  ) u_fht (
      .lambda   (lambda),
      .row      (row),
      .mask_pass(mask_pass),
      .corr     (corr)
  );

  // Keep the best payload and the runner-up
  ogc_rmd_search #(
      .HEADS (HEADS),
      .CORR_W(CORR_W)
  ) u_search (
      .clk         (clk),
      .a           (job_a),
      .begin_search(begin_search),
      .count       (count),
      .corr        (corr),
      .best_corr   (best_corr),
      .best_margin (best_margin),
      .best_value  (best_value)
  );

endmodule
