// Short-code decoder checker

`include "ogc_defines.vh"

module ogc_rmd_chk #(
    parameter ADDR_WIDTH = 40
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  start_valid,
    input wire                  start_ready,
    input wire [           3:0] start_id,
    input wire [           3:0] start_a,
    input wire [           3:0] start_qm,
    input wire [          13:0] start_e,
    input wire [           2:0] start_scale,
    input wire [ADDR_WIDTH-1:0] start_in_addr,
    input wire [ADDR_WIDTH-1:0] start_out_addr,
    input wire                  abort_valid,
    input wire [           3:0] abort_id,
    input wire                  fetching,
    input wire                  rd_cmd_valid,
    input wire                  rd_cmd_ready,
    input wire [ADDR_WIDTH-1:0] rd_cmd_addr,
    input wire [          15:0] rd_cmd_len,
    input wire                  rd_data_valid,
    input wire                  rd_data_ready,
    input wire [         127:0] rd_data,
    input wire                  rd_data_last,
    input wire                  rd_data_err,
    input wire                  wr_cmd_valid,
    input wire                  wr_cmd_ready,
    input wire [ADDR_WIDTH-1:0] wr_cmd_addr,
    input wire [          15:0] wr_cmd_len,
    input wire                  wr_data_valid,
    input wire                  wr_data_ready,
    input wire [         127:0] wr_data,
    input wire                  wr_data_last,
    input wire                  wr_done_valid,
    input wire                  wr_done_err,
    input wire                  done_valid,
    input wire                  done_ready,
    input wire [           3:0] done_id,
    input wire [           3:0] done_status,
    input wire [           9:0] done_cycles,
    input wire [          10:0] done_corr,
    input wire [          10:0] done_margin,
    input wire                  decide_event
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam DECIDE_LIMIT = 300;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  wire start_fire = start_valid && start_ready;
  wire rd_cmd_fire = rd_cmd_valid && rd_cmd_ready;
  wire beat_fire = rd_data_valid && rd_data_ready;
  wire last_fire = beat_fire && rd_data_last;
  wire wr_cmd_fire = wr_cmd_valid && wr_cmd_ready;
  wire wr_data_fire = wr_data_valid && wr_data_ready;
  wire done_fire = done_valid && done_ready;

  // Track the job held, from its start to its completion
  reg job_open;
  reg [3:0] job_id;
  reg [3:0] job_a;
  reg [3:0] job_qm;
  reg [13:0] job_e;
  reg [ADDR_WIDTH-1:0] job_in;
  reg [ADDR_WIDTH-1:0] job_out;
  reg fetch_model;
  reg cmd_taken;
  reg [2:0] cmds;
  reg read_done;
  reg read_err;
  reg aborted;
  reg abort_before_write;
  reg decided;
  reg [1:0] decisions;
  reg [2:0] wr_cmds;
  reg [2:0] wr_beats;
  reg wr_answered;
  reg wr_failed;
  reg [15:0] beats;
  reg [15:0] since_last;
  reg [9:0] decide_cycles;
  reg [9:0] cycles_of_a[1:11];
  reg [11:0] cycles_known;

  wire abort_hit = abort_valid && job_open && abort_id == job_id;
  wire write_raised = wr_cmd_valid || wr_cmds != 3'd0;
  wire [15:0] write_len = (job_a > 4'd8) ? 16'd2 : 16'd1;
  wire [ 5:0] coded_length = (job_a >= 4'd3) ? 6'd32 : (job_a == 4'd1) ? {2'd0, job_qm} : 6'd3 * {2'd0, job_qm};
  wire [15:0] lanes_now = ({2'd0, job_e} - {beats[11:0], 4'd0} >= 16'd16) ? 16'd16 : {2'd0, job_e} - {beats[11:0], 4'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      job_open           <= 1'b0;
      fetch_model        <= 1'b0;
      cmd_taken          <= 1'b0;
      cmds               <= 3'd0;
      read_done          <= 1'b0;
      read_err           <= 1'b0;
      aborted            <= 1'b0;
      abort_before_write <= 1'b0;
      decided            <= 1'b0;
      decisions          <= 2'd0;
      wr_cmds            <= 3'd0;
      wr_beats           <= 3'd0;
      wr_answered        <= 1'b0;
      wr_failed          <= 1'b0;
      beats              <= 16'd0;
      since_last         <= 16'd0;
      cycles_known       <= 12'd0;
    end else begin
      if (start_fire) begin
        job_open           <= 1'b1;
        job_id             <= start_id;
        job_a              <= start_a;
        job_qm             <= start_qm;
        job_e              <= start_e;
        job_in             <= start_in_addr;
        job_out            <= start_out_addr;
        fetch_model        <= 1'b1;
        cmd_taken          <= 1'b0;
        cmds               <= 3'd0;
        read_done          <= 1'b0;
        read_err           <= 1'b0;
        aborted            <= 1'b0;
        abort_before_write <= 1'b0;
        decided            <= 1'b0;
        decisions          <= 2'd0;
        wr_cmds            <= 3'd0;
        wr_beats           <= 3'd0;
        wr_answered        <= 1'b0;
        wr_failed          <= 1'b0;
        beats              <= 16'd0;
      end else begin
        if (done_fire) job_open <= 1'b0;
        if (rd_cmd_fire) begin
          cmd_taken <= 1'b1;
          cmds      <= cmds + 3'd1;
        end
        if (beat_fire) beats <= beats + 16'd1;
        if (last_fire || (abort_hit && !cmd_taken && !rd_cmd_fire)) fetch_model <= 1'b0;
        if (last_fire) begin
          read_done <= 1'b1;
          read_err  <= rd_data_err;
        end
        if (abort_hit && !decided) aborted <= 1'b1;
        if (abort_hit && !write_raised) abort_before_write <= 1'b1;
        if (decide_event) begin
          decided       <= 1'b1;
          decisions     <= decisions + 2'd1;
          decide_cycles <= since_last[9:0];
        end
        if (wr_cmd_fire) wr_cmds <= wr_cmds + 3'd1;
        if (wr_data_fire) wr_beats <= wr_beats + 3'd1;
        if (wr_done_valid) begin
          wr_answered <= 1'b1;
          wr_failed   <= wr_done_err;
        end
      end

      // Count cycles from the last beat
      since_last <= last_fire ? 16'd1 : (since_last == 16'hffff ? since_last : since_last + 16'd1);

      // Learn the decision cycles of each A
      if (decide_event && !cycles_known[job_a]) begin
        cycles_known[job_a] <= 1'b1;
        cycles_of_a[job_a]  <= since_last[9:0];
      end
    end
  end

  // Handshakes hold valid and payload until ready. A job offer may also be
  // withdrawn in the cycle that the abort names its job.
  a_start_hold :
  assert property (start_valid && !start_ready |=> (start_valid && $stable(
      {start_id, start_a, start_qm, start_e, start_scale, start_in_addr, start_out_addr}
  )) || (!start_valid && abort_valid && abort_id == $past(
      start_id
  )));
  a_rd_cmd_hold :
  assert property (rd_cmd_valid && !rd_cmd_ready && !abort_hit |=> rd_cmd_valid && $stable(
      {rd_cmd_addr, rd_cmd_len}
  ));
  a_rd_data_hold :
  assert property (rd_data_valid && !rd_data_ready |=> rd_data_valid && $stable(
      {rd_data, rd_data_last, rd_data_err}
  ));
  a_wr_cmd_hold :
  assert property (wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(
      {wr_cmd_addr, wr_cmd_len}
  ));
  a_wr_data_hold :
  assert property (wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      {wr_data, wr_data_last}
  ));
  a_done_hold :
  assert property (done_valid && !done_ready |=> done_valid && $stable(
      {done_id, done_status, done_cycles, done_corr, done_margin}
  ));

  // One job at a time, and one completion per start
  a_start_idle :
  assert property (start_ready |-> !job_open);
  a_done_open :
  assert property (done_valid |-> job_open && done_id == job_id);
  a_quiet_idle :
  assert property (!job_open |->
      !rd_cmd_valid && !rd_data_ready && !wr_cmd_valid && !wr_data_valid && !decide_event);

  // One read command of E bytes at the input address
  a_rd_cmd_job :
  assert property (rd_cmd_valid |-> job_open && !cmd_taken && fetching &&
      rd_cmd_len == {2'd0, job_e} && rd_cmd_addr == job_in);
  a_rd_cmd_once :
  assert property (cmds <= 3'd1);
  a_rd_cmd_dropped :
  assert property (rd_cmd_valid && abort_hit && !rd_cmd_ready |=> !rd_cmd_valid && !fetching);

  // Take a beat in every cycle of the fetch after the command
  a_rd_ready :
  assert property (fetching && cmd_taken |-> rd_data_ready);
  a_rd_ready_fetch :
  assert property (rd_data_ready |-> fetching && cmd_taken);
  a_beats :
  assert property (last_fire |-> beats + 16'd1 == ({2'd0, job_e} + 16'd15) >> 4);

  // Own the read client from the start handshake to the last beat
  a_fetching :
  assert property (fetching == fetch_model);

  // At most one write command of ceil(A / 8) bytes and one beat
  a_wr_cmd_job :
  assert property (wr_cmd_valid |-> job_open && wr_cmds == 3'd0 &&
      wr_cmd_len == write_len && wr_cmd_addr == job_out && (decided || decide_event));
  a_wr_data_owed :
  assert property (wr_data_valid |-> wr_cmds == 3'd1 && wr_beats == 3'd0 && wr_data_last);
  a_wr_payload :
  assert property (wr_data_valid |-> (wr_data >> job_a) == 128'd0);
  a_wr_abort :
  assert property (wr_cmd_valid |-> !abort_before_write);
  a_wr_read_err :
  assert property (wr_cmd_valid |-> !read_err);

  // Complete only after the write response
  a_done_after_write :
  assert property (done_valid && wr_cmds != 3'd0 |-> wr_beats == 3'd1 && wr_answered);
  a_done_status :
  assert property (done_valid |->
      (aborted && !write_raised) ? done_status == `OGC_ST_ABORTED :
      (read_err) ? done_status == `OGC_ST_READ_ERR :
      (wr_failed) ? done_status == `OGC_ST_WRITE_ERR : done_status == `OGC_ST_OK);
  a_done_idle_fields :
  assert property (done_valid && !decided |->
      done_cycles == 10'd0 && done_corr == 11'd0 && done_margin == 11'd0);
  a_done_decided :
  assert property (done_valid && done_status == `OGC_ST_OK |-> decided);

  // Decide within 300 cycles of the last beat, in cycles set by A alone
  a_decide_once :
  assert property (decide_event |-> read_done && !read_err && decisions == 2'd0 && !aborted);
  a_decide_limit :
  assert property (decide_event |-> since_last <= DECIDE_LIMIT && since_last != 16'd0);
  a_decide_by_a :
  assert property (decide_event && cycles_known[job_a] |-> since_last[9:0] == cycles_of_a[job_a]);
  a_decide_late :
  assert property (read_done && !read_err && !aborted && !decided |-> since_last <= DECIDE_LIMIT);
  a_cycles :
  assert property (done_valid && decided |-> done_cycles == decide_cycles);
  a_corr :
  assert property (done_valid && decided |-> done_margin <= 11'd1984 && done_corr <= 11'd992);

  // Cover every A and every QM of A = 1 and A = 2
  covergroup cg_rmd_start @(posedge clk iff (rst_n && start_fire));
    cp_rmd_a: coverpoint start_a {
      bins a1 = {1};
      bins a2 = {2};
      bins a3 = {3};
      bins a4 = {4};
      bins a5 = {5};
      bins a6 = {6};
      bins a7 = {7};
      bins a8 = {8};
      bins a9 = {9};
      bins a10 = {10};
      bins a11 = {11};
    }
  endgroup

  covergroup cg_rmd_rep @(posedge clk iff (rst_n && start_fire && start_a == 4'd1));
    cp_rmd_rep_qm: coverpoint start_qm {
      bins qm1 = {1}; bins qm2 = {2}; bins qm4 = {4}; bins qm6 = {6}; bins qm8 = {8};
    }
  endgroup

  covergroup cg_rmd_simplex @(posedge clk iff (rst_n && start_fire && start_a == 4'd2));
    cp_rmd_simplex_qm: coverpoint start_qm {
      bins qm1 = {1}; bins qm2 = {2}; bins qm4 = {4}; bins qm6 = {6}; bins qm8 = {8};
    }
  endgroup

  // Cover a beat carrying several copies of one position, for each P below 16
  covergroup cg_rmd_fold @(posedge clk iff (rst_n && beat_fire && !aborted && lanes_now > {10'd0, coded_length}));
    cp_rmd_fold: coverpoint coded_length {
      bins p1 = {1};
      bins p2 = {2};
      bins p3 = {3};
      bins p4 = {4};
      bins p6 = {6};
      bins p8 = {8};
      bins p12 = {12};
    }
  endgroup

  cg_rmd_start cg_rmd_start_inst = new;
  cg_rmd_rep cg_rmd_rep_inst = new;
  cg_rmd_simplex cg_rmd_simplex_inst = new;
  cg_rmd_fold cg_rmd_fold_inst = new;

  // Cover short E, a tie and the errors
  cp_rmd_e_short :
  cover property (start_fire && start_e < 14'd32);
  cp_rmd_tie :
  cover property (decide_event ##1 done_margin == 11'd0 && decided);
  cp_rmd_read_err :
  cover property (last_fire && rd_data_err);
  cp_rmd_write_err :
  cover property (wr_done_valid && wr_done_err);

  // Cover an abort in each phase
  cp_rmd_abort_cmd :
  cover property (abort_hit && !cmd_taken && !rd_cmd_fire);
  cp_rmd_abort_read :
  cover property (abort_hit && cmd_taken && !read_done);
  cp_rmd_abort_decide :
  cover property (abort_hit && read_done && !read_err && !write_raised);
  cp_rmd_abort_write :
  cover property (abort_hit && write_raised && !done_valid);

endmodule

module ogc_rmd_sat_chk #(
    parameter SLOTS = 32,
    parameter HEADS = 4
) (
    input wire                clk,
    input wire                rst_n,
    input wire                shift,
    input wire                tail_zero,
    input wire [         2:0] scale,
    input wire                block,
    input wire                rep,
    input wire [         2:0] step,
    input wire [SLOTS*21-1:0] sum_wide
);

  // Wait for the first reset
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Find a head whose sum, shifted by SCALE, is beyond +-31 in a saturation pass
  logic saturating;
  always_comb begin
    saturating = 1'b0;
    for (int h = 0; h < HEADS; h++) begin
      if (block || (step < 3'd2 && (rep ? h == 1 : h != 0))) begin
        if (($signed(
                sum_wide[h*21+:21]
            ) >>> scale) > 31 || ($signed(
                sum_wide[h*21+:21]
            ) >>> scale) < -31) begin
          saturating = 1'b1;
        end
      end
    end
  end

  cp_rmd_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      shift && !tail_zero && saturating);

endmodule
