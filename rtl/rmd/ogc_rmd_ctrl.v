// Short-code job control

`include "ogc_defines.vh"

module ogc_rmd_ctrl #(
    parameter ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Job
    input  wire                      start_valid,
    output wire                      start_ready,
    input  wire [               3:0] start_id,
    input  wire [`OGC_SHORT_A_W-1:0] start_a,
    input  wire [     `OGC_QM_W-1:0] start_qm,
    input  wire [      `OGC_E_W-1:0] start_e,
    input  wire [               2:0] start_scale,
    input  wire [    ADDR_WIDTH-1:0] start_in_addr,
    input  wire [    ADDR_WIDTH-1:0] start_out_addr,
    input  wire                      abort_valid,
    input  wire [               3:0] abort_id,
    output wire                      fetching,

    // DMA read client
    output wire                      rd_cmd_valid,
    input  wire                      rd_cmd_ready,
    output wire [    ADDR_WIDTH-1:0] rd_cmd_addr,
    output wire [`OGC_DMA_LEN_W-1:0] rd_cmd_len,
    input  wire                      rd_data_valid,
    output wire                      rd_data_ready,
    input  wire                      rd_data_last,
    input  wire                      rd_data_err,

    // DMA write client
    output wire                       wr_cmd_valid,
    input  wire                       wr_cmd_ready,
    output wire [     ADDR_WIDTH-1:0] wr_cmd_addr,
    output wire [ `OGC_DMA_LEN_W-1:0] wr_cmd_len,
    output wire                       wr_data_valid,
    input  wire                       wr_data_ready,
    output wire [`OGC_AXI_DATA_W-1:0] wr_data,
    output wire                       wr_data_last,
    input  wire                       wr_done_valid,
    input  wire                       wr_done_err,

    // Completion
    output wire                         done_valid,
    input  wire                         done_ready,
    output wire [                  3:0] done_id,
    output wire [    `OGC_STATUS_W-1:0] done_status,
    output wire [ `OGC_SHORT_CYC_W-1:0] done_cycles,
    output wire [`OGC_SHORT_CORR_W-1:0] done_corr,
    output wire [`OGC_SHORT_CORR_W-1:0] done_margin,
    output wire                         decide_event,

    // Datapath
    output wire                         job_start,
    output wire [   `OGC_SHORT_A_W-1:0] job_a,
    output wire [        `OGC_QM_W-1:0] job_qm,
    output wire [                  3:0] e_tail,
    output wire                         beat_last,
    output wire                         shift,
    output wire                         tail_zero,
    output wire [                  2:0] scale,
    output wire [                  4:0] mask_pass,
    output wire [                  2:0] row,
    output wire [                  2:0] sat_step,
    output wire                         begin_search,
    output wire [                  8:0] count,
    input  wire [`OGC_SHORT_CORR_W-1:0] best_corr,
    input  wire [`OGC_SHORT_CORR_W-1:0] best_margin,
    input  wire [         `OGC_A_W-1:0] best_value
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CMD = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_DECIDE = 3'd3;
  localparam [2:0] ST_WCMD = 3'd4;
  localparam [2:0] ST_WDATA = 3'd5;
  localparam [2:0] ST_WDONE = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;

  // Decision timeline, in cycles from the one after the last beat
  // Cycle 0 adds the last beat to the slots of A = 1 and A = 2, cycles 1 to
  // 8 saturate the sums, and each mask combination then takes 8 rows. The
  // transform registers a row, the search merges it a cycle later, and
  // decide_event follows the merge of the last row.
  localparam [8:0] SAT_FIRST = 9'd1;
  localparam [8:0] ROW_FIRST = 9'd9;
  localparam [8:0] DECIDE_DELAY = 9'd10;
  localparam [9:0] EVENT_DELAY = 10'd12;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // Job fields
  reg [3:0] id_reg;
  reg [`OGC_SHORT_A_W-1:0] a_reg;
  reg [`OGC_QM_W-1:0] qm_reg;
  reg [`OGC_E_W-1:0] e_reg;
  reg [2:0] scale_reg;
  reg [ADDR_WIDTH-1:0] in_addr_reg;
  reg [ADDR_WIDTH-1:0] out_addr_reg;

  // Progress
  reg fetching_reg;
  reg aborted_reg;
  reg decided_reg;
  reg decide_reg;
  reg [9:0] beats_left_reg;
  reg [8:0] count_reg;
  reg flushing_reg;
  reg [2:0] flush_reg;
  reg [`OGC_STATUS_W-1:0] status_reg;

  wire start_fire = start_valid && start_ready;
  wire beat_fire = rd_data_valid && rd_data_ready;
  wire last_fire = beat_fire && rd_data_last;
  wire abort_hit = abort_valid && (abort_id == id_reg) &&
                   (state_reg == ST_CMD || state_reg == ST_READ || state_reg == ST_DECIDE);

  // Passes of 8 rows, one per mask combination of sequences 6 to 10
  wire [5:0] passes = (a_reg >= 4'd6) ? (6'd1 << (a_reg - 4'd6)) : 6'd1;
  wire [8:0] rows = {passes, 3'd0};
  wire [7:0] row_count = count_reg[7:0] - ROW_FIRST[7:0];
  wire deciding = (state_reg == ST_DECIDE);
  wire saturating = deciding && (count_reg >= SAT_FIRST) && (count_reg < ROW_FIRST);
  wire rows_end = deciding && (count_reg == rows + ROW_FIRST - 9'd1);
  wire decide_now = deciding && (count_reg == rows + DECIDE_DELAY) && !abort_hit;
  wire read_end = (state_reg == ST_READ) && last_fire;
  wire read_fail = read_end && (aborted_reg || abort_hit || rd_data_err);
  wire flush_start = rows_end || read_fail || (deciding && abort_hit);

  assign start_ready = (state_reg == ST_IDLE) && !flushing_reg;
  assign fetching = fetching_reg;

  assign rd_cmd_valid = (state_reg == ST_CMD);
  assign rd_cmd_addr = in_addr_reg;
  assign rd_cmd_len = {{(`OGC_DMA_LEN_W - `OGC_E_W) {1'b0}}, e_reg};
  assign rd_data_ready = (state_reg == ST_READ);

  assign wr_cmd_valid = (state_reg == ST_WCMD);
  assign wr_cmd_addr = out_addr_reg;
  assign wr_cmd_len = (a_reg > 4'd8) ? 16'd2 : 16'd1;
  assign wr_data_valid = (state_reg == ST_WDATA);
  assign wr_data = {{(`OGC_AXI_DATA_W - `OGC_A_W) {1'b0}}, best_value};
  assign wr_data_last = 1'b1;

  // Report the decision only for a job that reached it
  assign done_valid = (state_reg == ST_DONE) && !flushing_reg;
  assign done_id = id_reg;
  assign done_status = status_reg;
  assign done_cycles = decided_reg ? {1'b0, rows} + EVENT_DELAY : {`OGC_SHORT_CYC_W{1'b0}};
  assign done_corr = decided_reg ? best_corr : {`OGC_SHORT_CORR_W{1'b0}};
  assign done_margin = decided_reg ? best_margin : {`OGC_SHORT_CORR_W{1'b0}};
  assign decide_event = decide_reg;

  assign job_start = start_fire;
  assign job_a = a_reg;
  assign job_qm = qm_reg;
  assign e_tail = e_reg[3:0];
  assign beat_last = (beats_left_reg == 10'd1);
  assign shift = saturating || flushing_reg;
  assign tail_zero = flushing_reg;
  assign scale = scale_reg;
  assign mask_pass = row_count[7:3];
  assign row = row_count[2:0];
  assign sat_step = count_reg[2:0] - SAT_FIRST[2:0];
  assign begin_search = (state_reg == ST_READ);
  assign count = count_reg;

  // Sequence the job
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start_fire) begin
          state_next = ST_CMD;
        end
      end
      ST_CMD: begin
        // A command taken in the cycle of the abort is read to its end
        if (rd_cmd_ready) begin
          state_next = ST_READ;
        end else if (abort_hit) begin
          state_next = ST_DONE;
        end
      end
      ST_READ: begin
        if (read_fail) begin
          state_next = ST_DONE;
        end else if (read_end) begin
          state_next = ST_DECIDE;
        end
      end
      ST_DECIDE: begin
        if (abort_hit) begin
          state_next = ST_DONE;
        end else if (decide_now) begin
          state_next = ST_WCMD;
        end
      end
      ST_WCMD: begin
        if (wr_cmd_ready) begin
          state_next = ST_WDATA;
        end
      end
      ST_WDATA: begin
        if (wr_data_ready) begin
          state_next = ST_WDONE;
        end
      end
      ST_WDONE: begin
        if (wr_done_valid) begin
          state_next = ST_DONE;
        end
      end
      default: begin
        if (done_valid && done_ready) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  // Register the state and the progress
  // Reset starts a flush of the sums, which have no reset of their own.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      fetching_reg   <= 1'b0;
      aborted_reg    <= 1'b0;
      decided_reg    <= 1'b0;
      decide_reg     <= 1'b0;
      beats_left_reg <= 10'd0;
      count_reg      <= 9'd0;
      flushing_reg   <= 1'b1;
      flush_reg      <= 3'd0;
      status_reg     <= `OGC_ST_OK;
    end else begin
      state_reg  <= state_next;
      decide_reg <= decide_now;
      count_reg  <= deciding ? count_reg + 9'd1 : 9'd0;

      if (start_fire) begin
        fetching_reg <= 1'b1;
      end else if (last_fire || (state_reg == ST_CMD && abort_hit && !rd_cmd_ready)) begin
        fetching_reg <= 1'b0;
      end

      if (start_fire) begin
        beats_left_reg <= start_e[`OGC_E_W-1:4] + {9'd0, |start_e[3:0]};
      end else if (beat_fire) begin
        beats_left_reg <= beats_left_reg - 10'd1;
      end

      if (start_fire) begin
        aborted_reg <= 1'b0;
      end else if (abort_hit) begin
        aborted_reg <= 1'b1;
      end

      if (start_fire) begin
        decided_reg <= 1'b0;
      end else if (decide_now) begin
        decided_reg <= 1'b1;
      end

      // Clear the sums with eight shifts of zeros
      if (flush_start) begin
        flushing_reg <= 1'b1;
        flush_reg    <= 3'd0;
      end else if (flushing_reg) begin
        flushing_reg <= (flush_reg != 3'd7);
        flush_reg    <= flush_reg + 3'd1;
      end

      // Record the outcome
      if (start_fire) begin
        status_reg <= `OGC_ST_OK;
      end else if (abort_hit) begin
        status_reg <= `OGC_ST_ABORTED;
      end else if (read_fail && !aborted_reg) begin
        status_reg <= `OGC_ST_READ_ERR;
      end else if (state_reg == ST_WDONE && wr_done_valid && wr_done_err) begin
        status_reg <= `OGC_ST_WRITE_ERR;
      end
    end
  end

  // Latch the job
  always @(posedge clk) begin
    if (start_fire) begin
      id_reg       <= start_id;
      a_reg        <= start_a;
      qm_reg       <= start_qm;
      e_reg        <= start_e;
      scale_reg    <= start_scale;
      in_addr_reg  <= start_in_addr;
      out_addr_reg <= start_out_addr;
    end
  end

endmodule
