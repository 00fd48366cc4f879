// Rate-recovery checker

module ogc_rrec_chk #(
    parameter ADDR_WIDTH = 40
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  rr_start_valid,
    input wire                  rr_start_ready,
    input wire                  rr_done_valid,
    input wire                  rr_done_err,
    input wire                  rr_abort,
    input wire                  rd_cmd_valid,
    input wire                  rd_cmd_ready,
    input wire [ADDR_WIDTH-1:0] rd_cmd_addr,
    input wire [          15:0] rd_cmd_len,
    input wire                  rd_data_valid,
    input wire                  rd_data_ready,
    input wire                  rd_data_last,
    input wire                  comb_in_valid,
    input wire                  comb_in_ready,
    input wire [         255:0] comb_in_data,
    input wire                  comb_out_valid,
    input wire                  comb_out_ready,
    input wire                  chan_wr_en,
    input wire                  chan_wr_slot,
    input wire [           4:0] chan_wr_row,
    input wire [          15:0] bank_wr_en,
    input wire [          15:0] bank_rd_en,
    input wire [           3:0] log2n_reg,
    input wire                  slot_reg
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Track the open job and the rows it has written
  reg         job_open;
  reg         job_aborted;
  reg         job_read_err;
  reg  [31:0] rows_written;
  reg  [ 2:0] cmds_open;

  wire        start_fire = rr_start_valid && rr_start_ready;
  wire [ 5:0] row_count = 6'd1 << (log2n_reg - 4'd5);
  wire [31:0] all_rows = (row_count == 6'd32) ? 32'hffff_ffff : ((32'd1 << row_count) - 32'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      job_open     <= 1'b0;
      job_aborted  <= 1'b0;
      job_read_err <= 1'b0;
      rows_written <= 32'd0;
      cmds_open    <= 3'd0;
    end else begin
      if (start_fire) begin
        job_open     <= 1'b1;
        job_aborted  <= 1'b0;
        job_read_err <= 1'b0;
        rows_written <= 32'd0;
      end else begin
        if (rr_done_valid) begin
          job_open <= 1'b0;
        end
        if (rr_abort && job_open) begin
          job_aborted <= 1'b1;
        end
        if (chan_wr_en) begin
          rows_written[chan_wr_row] <= 1'b1;
        end
      end
      if (rd_cmd_valid && rd_cmd_ready && !(rd_data_valid && rd_data_ready && rd_data_last)) begin
        cmds_open <= cmds_open + 3'd1;
      end else if (!(rd_cmd_valid && rd_cmd_ready) && rd_data_valid && rd_data_ready && rd_data_last) begin
        cmds_open <= cmds_open - 3'd1;
      end
    end
  end

  // Handshakes hold their payload until taken
  a_cmd_stable :
  assert property (rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      rd_cmd_addr
  ) && $stable(
      rd_cmd_len
  ));
  a_comb_in_stable :
  assert property (comb_in_valid && !comb_in_ready && !rr_abort |=> comb_in_valid && $stable(
      comb_in_data
  ));
  a_start_only_idle :
  assert property (rr_start_ready |-> !job_open || rr_done_valid);

  // One command a job, and no data beyond it
  a_one_cmd :
  assert property (rd_cmd_valid |-> job_open);
  a_no_stray_data :
  assert property (rd_data_valid && rd_data_ready |-> cmds_open != 3'd0 || (rd_cmd_valid && rd_cmd_ready));

  // Done is one pulse per job, after every read has drained
  a_done_pulse :
  assert property (rr_done_valid |=> !rr_done_valid);
  a_done_open :
  assert property (rr_done_valid |-> job_open);
  a_done_drained :
  assert property (rr_done_valid |-> cmds_open == 3'd0 && !rd_cmd_valid);

  // Every row of the slot is written exactly once per job
  a_row_once :
  assert property (chan_wr_en |-> job_open && !rows_written[chan_wr_row]);
  a_row_in_code :
  assert property (chan_wr_en |-> {1'b0, chan_wr_row} < row_count);
  a_row_slot :
  assert property (chan_wr_en |-> chan_wr_slot == slot_reg);
  a_rows_complete :
  assert property (rr_done_valid && !rr_done_err && !job_aborted && !rr_abort |-> rows_written == all_rows);
  a_no_rows_on_err :
  assert property (rr_done_valid && rr_done_err |-> rows_written == 32'd0);
  a_no_write_idle :
  assert property (!job_open |-> !chan_wr_en);

  // A staging bank is never written and read in one cycle
  a_bank_port :
  assert property ((bank_wr_en & bank_rd_en) == 16'd0);

  // Cover an abort, a read error and a stalled combining hand-off
  c_abort :
  cover property (rr_abort && job_open);
  c_read_err :
  cover property (rr_done_valid && rr_done_err);
  c_comb_stall :
  cover property (comb_in_valid && !comb_in_ready);

  // Combining rows come back only for rows sent
  a_comb_out_expected :
  assert property (comb_out_valid && comb_out_ready |-> job_open);

endmodule
