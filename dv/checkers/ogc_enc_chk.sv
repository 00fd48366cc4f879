// Encoder checker

module ogc_enc_chk #(
    parameter ADDR_WIDTH = 40
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  enc_job_valid,
    input wire                  enc_job_ready,
    input wire [           3:0] enc_job_id,
    input wire                  enc_job_bch,
    input wire [          10:0] enc_job_a,
    input wire [          13:0] enc_job_e,
    input wire [ADDR_WIDTH-1:0] enc_job_out_addr,
    input wire                  enc_abort_valid,
    input wire [           3:0] enc_abort_id,
    input wire                  enc_done_valid,
    input wire                  enc_done_ready,
    input wire [           3:0] enc_done_id,
    input wire [           3:0] enc_done_status,
    input wire                  rd_cmd_valid,
    input wire                  rd_cmd_ready,
    input wire [ADDR_WIDTH-1:0] rd_cmd_addr,
    input wire [          15:0] rd_cmd_len,
    input wire                  rd_data_valid,
    input wire                  rd_data_ready,
    input wire [         127:0] rd_data,
    input wire                  rd_data_err,
    input wire                  rd_data_last,
    input wire                  wr_cmd_valid,
    input wire                  wr_cmd_ready,
    input wire [ADDR_WIDTH-1:0] wr_cmd_addr,
    input wire [          15:0] wr_cmd_len,
    input wire                  wr_data_valid,
    input wire                  wr_data_ready,
    input wire [         127:0] wr_data,
    input wire                  wr_data_last,
    input wire                  wr_done_valid,
    input wire                  cc_req_valid,
    input wire                  cc_req_ready,
    input wire [          10:0] cc_req_k,
    input wire [          13:0] cc_req_e,
    input wire                  cc_done_valid
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Jobs held, commands outstanding and beats owed
  int jobs_held;
  int reads_open;
  int writes_open;
  int writes_unanswered;
  int cc_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_held         <= 0;
      reads_open        <= 0;
      writes_open       <= 0;
      writes_unanswered <= 0;
      cc_open           <= 0;
    end else begin
      jobs_held <= jobs_held + (enc_job_valid && enc_job_ready) - (enc_done_valid && enc_done_ready);
      reads_open <= reads_open + (rd_cmd_valid && rd_cmd_ready) -
                    (rd_data_valid && rd_data_ready && rd_data_last);
      writes_open <= writes_open + (wr_cmd_valid && wr_cmd_ready) -
                     (wr_data_valid && wr_data_ready && wr_data_last);
      writes_unanswered <= writes_unanswered + (wr_cmd_valid && wr_cmd_ready) - wr_done_valid;
      cc_open <= cc_open + (cc_req_valid && cc_req_ready) - cc_done_valid;
    end
  end

  // Every handshake holds its payload until it is taken. A job offer may
  // also be withdrawn in the cycle that the abort names its job.
  a_job_hold: assert property (enc_job_valid && !enc_job_ready |=> (enc_job_valid &&
      $stable({enc_job_id, enc_job_bch, enc_job_a, enc_job_e, enc_job_out_addr})) ||
      (!enc_job_valid && enc_abort_valid && enc_abort_id == $past(enc_job_id)));
  a_done_hold: assert property (enc_done_valid && !enc_done_ready |=> enc_done_valid &&
      $stable({enc_done_id, enc_done_status}));
  a_rd_cmd_hold: assert property (rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid &&
      $stable({rd_cmd_addr, rd_cmd_len}));
  a_wr_cmd_hold: assert property (wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid &&
      $stable({wr_cmd_addr, wr_cmd_len}));
  a_wr_data_hold: assert property (wr_data_valid && !wr_data_ready |=> wr_data_valid &&
      $stable({wr_data, wr_data_last}));
  a_cc_hold: assert property (cc_req_valid && !cc_req_ready |=> cc_req_valid &&
      $stable({cc_req_k, cc_req_e}));

  // The payload beat stays put until taken, because the CRC reads it a bit a cycle
  a_rd_data_hold: assert property (rd_data_valid && !rd_data_ready |=> rd_data_valid &&
      $stable({rd_data, rd_data_last, rd_data_err}));

  // Lengths follow the payload and codeword sizes
  a_rd_len: assert property (rd_cmd_valid |-> rd_cmd_len >= 16'd2 && rd_cmd_len <= 16'd18);
  a_wr_len: assert property (wr_cmd_valid |-> wr_cmd_len >= 16'd5 && wr_cmd_len <= 16'd1024);

  // At most three jobs are held and each completes once
  a_jobs_held: assert property (jobs_held >= 0 && jobs_held <= 3);
  a_done_held: assert property (enc_done_valid |-> jobs_held > 0);
  a_job_ready: assert property (enc_job_ready |-> jobs_held < 3);

  // One payload read, one codeword write and one construction at a time
  a_reads_open: assert property (reads_open >= 0 && reads_open <= 1);
  a_writes_open: assert property (writes_open >= 0 && writes_open <= 1);
  a_write_data_owed: assert property (wr_data_valid |-> writes_open == 1);
  a_write_answers: assert property (writes_unanswered >= 0 && writes_unanswered <= 1);
  a_cc_open: assert property (cc_open >= 0 && cc_open <= 1);

  // The write command is raised only in rate matching, and an abort that ends
  // the job drops it before the DMA can take it
  a_cmd_in_rm: assert property (u_core.wr_cmd_pending_reg |-> u_core.state_reg == 3'd5);
  a_abort_drops_cmd: assert property (u_core.early_abort |-> !wr_cmd_valid ##1
                                      !u_core.wr_cmd_pending_reg);

  // Once its write command is offered, a job leaves rate matching only with
  // every beat sent, to wait for the answer
  a_rm_exit: assert property (u_core.state_reg == 3'd5 && (wr_cmd_valid || u_core.wr_cmd_sent_reg) |=>
                              u_core.state_reg == 3'd5 || (u_core.cpl_valid_reg && u_core.cpl_wait_reg));

endmodule

// Encoder packer checker

module ogc_enc_pack_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       beat_push,
    input wire       out_free,
    input wire       in_valid,
    input wire [4:0] in_count,
    input wire [4:0] half_fill_reg,
    input wire       out_valid,
    input wire       out_ready,
    input wire       out_last
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // A new beat never overwrites one that is still offered
  a_push_free: assert property (beat_push |-> out_free);

  // Inputs carry 1 to 16 bits and the halfword stage never overflows
  a_count: assert property (in_valid |-> in_count >= 5'd1 && in_count <= 5'd16);
  a_half_fill: assert property (half_fill_reg <= 5'd15);

  // The last beat is offered once
  a_last_once: assert property (out_valid && out_ready && out_last |=> !out_valid);

endmodule
