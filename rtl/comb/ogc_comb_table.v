// Combining context table

`include "ogc_defines.vh"

module ogc_comb_table (
    input wire clk,
    input wire rst_n,

    // Claims at dispatch
    input  wire                      claim_valid,
    input  wire [`OGC_COMB_CTX_W-1:0] claim_ctx,
    output wire [ `OGC_COMB_CTXS-1:0] comb_busy,

    // Slot tick and lifetime
    input wire                        slot_tick,
    input wire [`OGC_COMB_TICK_W-1:0] comb_timeout,

    // Register reads
    input  wire                      stat_rd_en,
    input  wire [`OGC_COMB_CTX_W-1:0] stat_rd_ctx,
    input  wire                      stat_rd_word,
    output wire [              31:0] stat_rd_data,

    // Context check of a first codeword
    input  wire                       check_valid,
    input  wire [`OGC_COMB_CTX_W-1:0] check_ctx,
    input  wire [                1:0] check_op,
    input  wire [   `OGC_LOG2N_W-1:0] check_log2n,
    input  wire [       `OGC_E_W-1:0] check_e,
    input  wire                       check_seg,
    input  wire [                2:0] check_scale,
    output reg                        check_done,
    output reg                        check_err,

    // Job ends from the sequencer
    input  wire                       end_valid,
    output wire                       end_ready,
    input  wire [`OGC_COMB_CTX_W-1:0] end_ctx,
    input  wire [                1:0] end_code
);

  localparam CTXS = `OGC_COMB_CTXS;
  localparam CTX_W = `OGC_COMB_CTX_W;
  localparam TICK_W = `OGC_COMB_TICK_W;
  localparam COUNT_W = `OGC_COMB_COUNT_W;
  localparam WORDS = CTXS / 2;
  localparam WORD_ADDR_W = CTX_W - 1;

  // Stored fields of one context, two contexts a RAM word
  localparam F_LOG2N = 0;
  localparam F_E = F_LOG2N + `OGC_LOG2N_W;
  localparam F_SEG = F_E + `OGC_E_W;
  localparam F_SCALE = F_SEG + 1;
  localparam F_COUNT = F_SCALE + 3;
  localparam F_TICK = F_COUNT + COUNT_W;
  localparam FIELDS_W = F_TICK + TICK_W;

  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_CHECK_RD = 3'd1;
  localparam [2:0] T_CHECK_CAP = 3'd2;
  localparam [2:0] T_CHECK_WR = 3'd3;
  localparam [2:0] T_KEEP_RD = 3'd4;
  localparam [2:0] T_KEEP_CAP = 3'd5;
  localparam [2:0] T_KEEP_WR = 3'd6;
  localparam [2:0] T_SWEEP = 3'd7;

  reg  [            2:0] state_reg;
  reg  [       CTXS-1:0] valid_reg;
  reg  [       CTXS-1:0] busy_reg;
  reg  [     TICK_W-1:0] tick_reg;
  reg                    sweep_start_reg;
  reg  [WORD_ADDR_W-1:0] sweep_word_reg;
  reg                    sweep_eval_reg;
  reg  [WORD_ADDR_W-1:0] sweep_eval_word_reg;
  reg  [ 2*FIELDS_W-1:0] hold_reg;
  reg                    stat_word_reg;
  reg  [      CTX_W-1:0] stat_ctx_reg;

  // Job ends wait in a queue, one table step each
  wire                   end_out_valid;
  wire [      CTX_W+1:0] end_out_data;
  wire                   end_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            3:0] end_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ogc_fifo #(
      .WIDTH(CTX_W + 2),
      .DEPTH(8)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_valid),
      .in_ready (end_ready),
      .in_data  ({end_code, end_ctx}),
      .out_valid(end_out_valid),
      .out_ready(end_pop),
      .out_data (end_out_data),
      .count    (end_count)
  );

  wire [CTX_W-1:0] head_ctx = end_out_data[CTX_W-1:0];
  wire [1:0] head_code = end_out_data[CTX_W+1:CTX_W];
  wire head_keep = end_out_valid && (head_code == `OGC_COMB_END_KEEP);

  // Register reads own the RAM port in their cycle, so a read answers next cycle
  wire port_free = !stat_rd_en;

  wire ram_en;
  wire ram_we;
  wire [WORD_ADDR_W-1:0] ram_addr;
  wire [2*FIELDS_W-1:0] ram_wdata;
  wire [2*FIELDS_W-1:0] ram_rdata;

  wire          idle_go = (state_reg == T_IDLE);
  wire          sweep_rd = (state_reg == T_SWEEP) && port_free;
  wire          check_rd = (state_reg == T_CHECK_RD) && port_free;
  wire          keep_rd = (state_reg == T_KEEP_RD) && port_free;
  wire          check_wr = (state_reg == T_CHECK_WR) && port_free;
  wire          keep_wr = (state_reg == T_KEEP_WR) && port_free;

  // Context of the step in progress
  wire [CTX_W-1:0] op_ctx = (state_reg == T_KEEP_RD || state_reg == T_KEEP_CAP || state_reg == T_KEEP_WR) ?
                         head_ctx : check_ctx;

  assign ram_we    = check_wr || keep_wr;
  assign ram_en    = stat_rd_en || sweep_rd || check_rd || keep_rd || ram_we;
  assign ram_addr  = stat_rd_en ? stat_rd_ctx[CTX_W-1:1] : sweep_rd ? sweep_word_reg : op_ctx[CTX_W-1:1];

  ogc_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(2 * FIELDS_W)
  ) u_fields (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Held word and the context half of it
  wire [FIELDS_W-1:0] held = op_ctx[0] ? hold_reg[FIELDS_W+:FIELDS_W] : hold_reg[0+:FIELDS_W];
  wire [FIELDS_W-1:0] read_half = op_ctx[0] ? ram_rdata[FIELDS_W+:FIELDS_W] : ram_rdata[0+:FIELDS_W];

  // Check an accumulate against the context, then record the job
  wire          mismatch = !valid_reg[check_ctx] ||
                           (read_half[F_LOG2N+:`OGC_LOG2N_W] != check_log2n) ||
                           (read_half[F_E+:`OGC_E_W] != check_e) ||
                           (read_half[F_SEG] != check_seg) ||
                           (read_half[F_SCALE+:3] != check_scale);
  wire [COUNT_W-1:0] old_count = held[F_COUNT+:COUNT_W];
  wire [COUNT_W-1:0] new_count = (check_op == `OGC_COMB_FIRST) ? {{(COUNT_W - 1) {1'b0}}, 1'b1} :
                            (&old_count) ? old_count : old_count + 1'b1;
  wire [FIELDS_W-1:0] checked_half = {
    held[F_TICK+:TICK_W], new_count, check_scale, check_seg, check_e, check_log2n
  };
  wire [FIELDS_W-1:0] kept = {tick_reg, held[F_TICK-1:0]};
  wire [FIELDS_W-1:0] new_half = (state_reg == T_KEEP_WR) ? kept : checked_half;

  assign ram_wdata = op_ctx[0] ? {new_half, hold_reg[0+:FIELDS_W]} : {hold_reg[FIELDS_W+:FIELDS_W], new_half};

  // Step through checks, kept contexts and the timeout sweep
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= T_IDLE;
      check_done <= 1'b0;
      check_err  <= 1'b0;
    end else begin
      check_done <= 1'b0;
      check_err  <= 1'b0;
      case (state_reg)
        T_IDLE: begin
          if (sweep_start_reg) begin
            state_reg <= T_SWEEP;
          end else if (head_keep) begin
            state_reg <= T_KEEP_RD;
          end else if (check_valid && !check_done) begin
            state_reg <= T_CHECK_RD;
          end
        end
        T_CHECK_RD: begin
          if (port_free) begin
            state_reg <= T_CHECK_CAP;
          end
        end
        T_CHECK_CAP: begin
          if (check_op == `OGC_COMB_ACC && mismatch) begin
            check_done <= 1'b1;
            check_err  <= 1'b1;
            state_reg  <= T_IDLE;
          end else begin
            state_reg <= T_CHECK_WR;
          end
        end
        T_CHECK_WR: begin
          if (port_free) begin
            check_done <= 1'b1;
            state_reg  <= T_IDLE;
          end
        end
        T_KEEP_RD: begin
          if (port_free) begin
            state_reg <= T_KEEP_CAP;
          end
        end
        T_KEEP_CAP: begin
          state_reg <= T_KEEP_WR;
        end
        T_KEEP_WR: begin
          if (port_free) begin
            state_reg <= T_IDLE;
          end
        end
        default: begin
          if (sweep_rd && (&sweep_word_reg) && !slot_tick) begin
            state_reg <= T_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == T_CHECK_CAP || state_reg == T_KEEP_CAP) begin
      hold_reg <= ram_rdata;
    end
  end

  // Count slot ticks and restart the sweep on each one
  always @(posedge clk) begin
    if (!rst_n) begin
      tick_reg        <= {TICK_W{1'b0}};
      sweep_start_reg <= 1'b0;
      sweep_word_reg  <= {WORD_ADDR_W{1'b0}};
      sweep_eval_reg  <= 1'b0;
    end else begin
      sweep_eval_reg <= sweep_rd;
      if (slot_tick) begin
        tick_reg        <= tick_reg + 1'b1;
        sweep_start_reg <= 1'b1;
        sweep_word_reg  <= {WORD_ADDR_W{1'b0}};
      end else begin
        if (state_reg == T_SWEEP) begin
          sweep_start_reg <= 1'b0;
        end
        if (sweep_rd) begin
          sweep_word_reg <= sweep_word_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (sweep_rd) begin
      sweep_eval_word_reg <= sweep_word_reg;
    end
  end

  // Expired contexts of the word read by the sweep
  wire [TICK_W-1:0] age0 = tick_reg - ram_rdata[F_TICK+:TICK_W];
  wire [TICK_W-1:0] age1 = tick_reg - ram_rdata[FIELDS_W+F_TICK+:TICK_W];
  wire          old0 = sweep_eval_reg && (age0 > comb_timeout);
  wire          old1 = sweep_eval_reg && (age1 > comb_timeout);

  // Valid and busy flags
  wire end_go = idle_go && end_out_valid && !head_keep && !sweep_start_reg;
  assign end_pop = end_go || keep_wr;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      localparam [CTX_W-1:0] ID = ctx;

      wire claimed = claim_valid && (claim_ctx == ID);
      wire expired = ((ID[0] == 1'b0) ? old0 : old1) && (sweep_eval_word_reg == ID[CTX_W-1:1]);
      wire ended = end_pop && (head_ctx == ID);
      wire checked = check_wr && (check_ctx == ID);

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[ctx] <= 1'b0;
          busy_reg[ctx]  <= 1'b0;
        end else begin
          // Free an expired context that is neither busy nor being claimed
          if (expired && !busy_reg[ctx] && !claimed) begin
            valid_reg[ctx] <= 1'b0;
          end

          if (claimed) begin
            busy_reg[ctx] <= 1'b1;
          end

          // Show the checked fields while the job runs
          if (checked) begin
            valid_reg[ctx] <= 1'b1;
          end

          if (ended) begin
            busy_reg[ctx] <= 1'b0;
            if (head_code == `OGC_COMB_END_KEEP) begin
              valid_reg[ctx] <= 1'b1;
            end else if (head_code == `OGC_COMB_END_FREE) begin
              valid_reg[ctx] <= 1'b0;
            end
          end
        end
      end
    end
  endgenerate

  assign comb_busy = busy_reg;

  // Answer register reads, fields of an invalid context reading 0
  always @(posedge clk) begin
    if (stat_rd_en) begin
      stat_word_reg <= stat_rd_word;
      stat_ctx_reg  <= stat_rd_ctx;
    end
  end

  wire [FIELDS_W-1:0] stat_half = stat_ctx_reg[0] ? ram_rdata[FIELDS_W+:FIELDS_W] : ram_rdata[0+:FIELDS_W];
  wire          stat_valid = valid_reg[stat_ctx_reg];
  wire [FIELDS_W-1:0] stat_fields = stat_valid ? stat_half : {FIELDS_W{1'b0}};
  reg  [  31:0] stat_state;

  always @(*) begin
    stat_state                     = 32'd0;
    stat_state[`OGC_CTX_VALID]     = stat_valid;
    stat_state[`OGC_CTX_BUSY]      = busy_reg[stat_ctx_reg];
    stat_state[`OGC_CTX_SEG]       = stat_fields[F_SEG];
    stat_state[`OGC_CTX_SCALE]     = stat_fields[F_SCALE+:3];
    stat_state[`OGC_CTX_LOG2N]     = stat_fields[F_LOG2N+:`OGC_LOG2N_W];
    stat_state[`OGC_CTX_COUNT]     = stat_fields[F_COUNT+:COUNT_W];
    stat_state[`OGC_CTX_E]         = stat_fields[F_E+:`OGC_E_W];
  end

  assign stat_rd_data = stat_word_reg ? {{(32 - TICK_W) {1'b0}}, stat_fields[F_TICK+:TICK_W]} : stat_state;

endmodule
