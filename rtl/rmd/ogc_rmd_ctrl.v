// Short-code job control

`include "ogc_defines.vh"

module ogc_rmd_ctrl #(
    parameter ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Job
    input  wire                        start_valid,
    output wire                        start_ready,
    input  wire [                 3:0] start_id,
    input  wire [`OGC_SHORT_A_W-1:0]   start_a,
    input  wire [     `OGC_QM_W-1:0]   start_qm,
    input  wire [      `OGC_E_W-1:0]   start_e,
    input  wire [                 2:0] start_scale,
    input  wire [      ADDR_WIDTH-1:0] start_in_addr,
    input  wire [      ADDR_WIDTH-1:0] start_out_addr,
    input  wire                        abort_valid,
    input  wire [                 3:0] abort_id,
    output wire                        fetching,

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
    output wire [`OGC_SHORT_CYC_W-1:0]  done_cycles,
    output wire [`OGC_SHORT_CORR_W-1:0] done_corr,
    output wire [`OGC_SHORT_CORR_W-1:0] done_margin,
    output wire                         decide_event,

    // Datapath
    output wire                          job_start,
    output wire [  `OGC_SHORT_A_W-1:0]   job_a,
    output wire [       `OGC_QM_W-1:0]   job_qm,
    output wire [                   3:0] e_tail,
    output wire                          beat,
    output wire                          shift,
    output wire                          tail_zero,
    output wire [                   2:0] scale_now,
    output wire [                   4:0] mask_pass,
    output wire [                   2:0] step,
    output wire                          begin_search,
    output wire [                   8:0] count,
    input  wire [`OGC_SHORT_CORR_W-1:0]  best_corr,
    input  wire [`OGC_SHORT_CORR_W-1:0]  best_margin,
    input  wire [        `OGC_A_W-1:0]   best_value
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CMD = 4'd1;
  localparam [3:0] ST_READ = 4'd2;
  localparam [3:0] ST_DECIDE = 4'd3;
  localparam [3:0] ST_FLUSH = 4'd4;
  localparam [3:0] ST_WCMD = 4'd5;
  localparam [3:0] ST_WDATA = 4'd6;
  localparam [3:0] ST_WDONE = 4'd7;
  localparam [3:0] ST_DONE = 4'd8;

  // The search holds its decision 10 cycles after the last feed step
  localparam [8:0] DECIDE_DELAY = 9'd10;

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // Job fields
  reg [3:0] id_reg;
  reg [`OGC_SHORT_A_W-1:0] a_reg;
  reg [`OGC_QM_W-1:0] qm_reg;
  reg [`OGC_E_W-1:0] e_reg;
  reg [2:0] scale_reg;
  reg [ADDR_WIDTH-1:0] in_addr_reg;
  reg [ADDR_WIDTH-1:0] out_addr_reg;

  // Progress
  reg job_reg;
  reg fetching_reg;
  reg aborted_reg;
  reg [8:0] count_reg;
  reg [2:0] flush_reg;
  reg decide_reg;
  reg [`OGC_STATUS_W-1:0] status_reg;
  reg [`OGC_SHORT_CYC_W-1:0] cycles_reg;
  reg [`OGC_SHORT_CORR_W-1:0] corr_reg;
  reg [`OGC_SHORT_CORR_W-1:0] margin_reg;
  reg [`OGC_A_W-1:0] value_reg;

  wire start_fire = start_valid && start_ready;
  wire beat_fire = rd_data_valid && rd_data_ready;
  wire last_fire = beat_fire && rd_data_last;
  wire abort_hit = abort_valid && (abort_id == id_reg) &&
                   (state_reg == ST_CMD || state_reg == ST_READ || state_reg == ST_DECIDE);

  // Passes of 8 steps, one per mask combination of sequences 6 to 10
  wire [5:0] passes = (a_reg >= 4'd6) ? (6'd1 << (a_reg - 4'd6)) : 6'd1;
  wire [5:0] pass_now = count_reg[8:3];
  wire feeding = (state_reg == ST_DECIDE) && (pass_now < passes);
  wire last_pass = (pass_now == passes - 6'd1);
  wire [8:0] decide_count = {passes, 3'd0} + DECIDE_DELAY;
  wire decide_now = (state_reg == ST_DECIDE) && (count_reg == decide_count) && !abort_hit;

  assign start_ready = (state_reg == ST_IDLE);
  assign fetching = fetching_reg;

  assign rd_cmd_valid = (state_reg == ST_CMD);
  assign rd_cmd_addr = in_addr_reg;
  assign rd_cmd_len = {{(`OGC_DMA_LEN_W - `OGC_E_W) {1'b0}}, e_reg};
  assign rd_data_ready = (state_reg == ST_READ);

  assign wr_cmd_valid = (state_reg == ST_WCMD);
  assign wr_cmd_addr = out_addr_reg;
  assign wr_cmd_len = (a_reg > 4'd8) ? 16'd2 : 16'd1;
  assign wr_data_valid = (state_reg == ST_WDATA);
  assign wr_data = {{(`OGC_AXI_DATA_W - `OGC_A_W) {1'b0}}, value_reg};
  assign wr_data_last = 1'b1;

  assign done_valid = (state_reg == ST_DONE);
  assign done_id = id_reg;
  assign done_status = status_reg;
  assign done_cycles = cycles_reg;
  assign done_corr = corr_reg;
  assign done_margin = margin_reg;
  assign decide_event = decide_reg;

  assign job_start = start_fire;
  assign job_a = a_reg;
  assign job_qm = qm_reg;
  assign e_tail = e_reg[3:0];
  assign beat = beat_fire;
  assign shift = feeding || (state_reg == ST_FLUSH);
  assign tail_zero = (feeding && last_pass) || (state_reg == ST_FLUSH);
  assign scale_now = (pass_now == 6'd0) ? scale_reg : 3'd0;
  assign mask_pass = count_reg[7:3];
  assign step = count_reg[2:0];
  assign begin_search = (state_reg != ST_DECIDE);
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
        if (abort_hit) begin
          state_next = ST_DONE;
        end else if (rd_cmd_ready) begin
          state_next = ST_READ;
        end
      end
      ST_READ: begin
        if (last_fire) begin
          state_next = (aborted_reg || abort_hit || rd_data_err) ? ST_FLUSH : ST_DECIDE;
        end
      end
      ST_DECIDE: begin
        if (abort_hit) begin
          state_next = ST_FLUSH;
        end else if (decide_now) begin
          state_next = ST_WCMD;
        end
      end
      ST_FLUSH: begin
        if (flush_reg == 3'd7) begin
          state_next = job_reg ? ST_DONE : ST_IDLE;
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
      ST_DONE: begin
        if (done_ready) begin
          state_next = ST_IDLE;
        end
      end
      default: begin
        state_next = ST_FLUSH;
      end
    endcase
  end

  // Register the state and the progress
  // Reset flushes the accumulators, which have no reset of their own.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_FLUSH;
      job_reg      <= 1'b0;
      fetching_reg <= 1'b0;
      aborted_reg  <= 1'b0;
      count_reg    <= 9'd0;
      flush_reg    <= 3'd0;
      decide_reg   <= 1'b0;
      status_reg   <= `OGC_ST_OK;
      cycles_reg   <= {`OGC_SHORT_CYC_W{1'b0}};
      corr_reg     <= {`OGC_SHORT_CORR_W{1'b0}};
      margin_reg   <= {`OGC_SHORT_CORR_W{1'b0}};
      value_reg    <= {`OGC_A_W{1'b0}};
    end else begin
      state_reg  <= state_next;
      decide_reg <= decide_now;

      if (start_fire) begin
        job_reg <= 1'b1;
      end else if (state_reg == ST_DONE && done_ready) begin
        job_reg <= 1'b0;
      end

      if (start_fire) begin
        fetching_reg <= 1'b1;
      end else if (last_fire || (state_reg == ST_CMD && abort_hit)) begin
        fetching_reg <= 1'b0;
      end

      if (start_fire) begin
        aborted_reg <= 1'b0;
      end else if (abort_hit) begin
        aborted_reg <= 1'b1;
      end

      count_reg <= (state_reg == ST_DECIDE) ? count_reg + 9'd1 : 9'd0;
      flush_reg <= (state_reg == ST_FLUSH) ? flush_reg + 3'd1 : 3'd0;

      // Record the outcome
      if (start_fire) begin
        status_reg <= `OGC_ST_OK;
        cycles_reg <= {`OGC_SHORT_CYC_W{1'b0}};
        corr_reg   <= {`OGC_SHORT_CORR_W{1'b0}};
        margin_reg <= {`OGC_SHORT_CORR_W{1'b0}};
      end else if (abort_hit) begin
        status_reg <= `OGC_ST_ABORTED;
      end else if (last_fire && rd_data_err && !aborted_reg) begin
        status_reg <= `OGC_ST_READ_ERR;
      end else if (decide_now) begin
        cycles_reg <= {1'b0, count_reg} + 10'd2;
        corr_reg   <= best_corr;
        margin_reg <= best_margin;
        value_reg  <= best_value;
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
