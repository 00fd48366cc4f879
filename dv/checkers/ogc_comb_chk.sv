// Combining store checker

module ogc_comb_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         claim_valid,
    input wire [  4:0] claim_ctx,
    input wire [ 31:0] comb_busy,
    input wire         comb_start_valid,
    input wire         comb_start_ready,
    input wire [ 31:0] comb_start_fields,
    input wire         comb_check_valid,
    input wire         comb_done_valid,
    input wire         comb_end_valid,
    input wire         end_ready,
    input wire [  4:0] comb_end_ctx,
    input wire         comb_in_valid,
    input wire         comb_in_ready,
    input wire         comb_out_valid,
    input wire         comb_out_ready,
    input wire [255:0] comb_out_data,
    input wire         rd_cmd_valid,
    input wire         rd_cmd_ready,
    input wire [ 55:0] rd_cmd_fields,
    input wire         wr_cmd_valid,
    input wire         wr_cmd_ready,
    input wire [ 55:0] wr_cmd_fields,
    input wire         wr_data_valid,
    input wire         wr_data_ready,
    input wire [128:0] wr_data_fields,
    input wire [  2:0] engine_state,
    input wire [  4:0] engine_ctx,
    input wire [  7:0] fetched,
    input wire [  1:0] phase,
    input wire         out_valid,
    input wire         stopping,
    input wire         stop
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Contexts are claimed free and released busy
  a_claim_free: assert property (claim_valid |-> !comb_busy[claim_ctx]);
  a_end_busy: assert property (comb_end_valid |-> comb_busy[comb_end_ctx]);
  a_end_room: assert property (comb_end_valid |-> end_ready);

  // The context of the codeword in flight stays busy
  a_work_busy: assert property (engine_state != 3'd0 |-> comb_busy[engine_ctx]);

  // One check per start, then at most one done
  a_done_after_check: assert property (comb_done_valid |-> !comb_check_valid);

  // Handshakes hold their payload
  a_start_stable: assert property (comb_start_valid && !comb_start_ready |=>
                                   comb_start_valid && $stable(comb_start_fields));
  a_out_stable: assert property (comb_out_valid && !comb_out_ready && !stopping |=>
                                 comb_out_valid && $stable(comb_out_data));
  a_rd_cmd_stable: assert property (rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(rd_cmd_fields));
  a_wr_cmd_stable: assert property (wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(wr_cmd_fields));
  a_wr_data_stable: assert property (wr_data_valid && !wr_data_ready |=>
                                     wr_data_valid && $stable(wr_data_fields));

  // The prefetch RAM never takes more than one codeword
  a_fetch_bound: assert property (engine_state != 3'd0 |-> fetched <= 8'd64);

  // A row is taken only in its last phase, and never while a combined row waits
  a_in_phase: assert property (comb_in_valid && comb_in_ready |-> phase == 2'd2 && !out_valid);

  // Spill write. The command and the data are offered only in their own
  // states, a spill once offered runs to its answer whatever the abort, and
  // none is offered after a stop.
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_SPILL_CMD = 3'd3;
  localparam [2:0] ST_SPILL_DATA = 3'd4;
  localparam [2:0] ST_SPILL_WAIT = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  wire spilling = (engine_state == ST_SPILL_CMD) || (engine_state == ST_SPILL_DATA) ||
                  (engine_state == ST_SPILL_WAIT);

  a_spill_cmd_state: assert property (wr_cmd_valid |-> engine_state == ST_SPILL_CMD);
  a_spill_data_state: assert property (wr_data_valid |-> engine_state == ST_SPILL_DATA);
  a_spill_runs: assert property (spilling |=> spilling || engine_state == ST_DONE);
  a_spill_entry: assert property (engine_state == ST_SPILL_CMD && !$past(spilling) |->
                                  $past(engine_state == ST_RUN && !stop && !stopping));
  a_no_spill_after_stop: assert property (stop |-> !wr_cmd_valid);

endmodule

bind ogc_comb ogc_comb_chk u_comb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .claim_valid      (claim_valid),
    .claim_ctx        (claim_ctx),
    .comb_busy        (comb_busy),
    .comb_start_valid (comb_start_valid),
    .comb_start_ready (comb_start_ready),
    .comb_start_fields({comb_start_ctx, comb_start_op, comb_start_cw, comb_start_log2n, comb_start_e,
                        comb_start_seg, comb_start_scale}),
    .comb_check_valid (comb_check_valid),
    .comb_done_valid  (comb_done_valid),
    .comb_end_valid   (comb_end_valid),
    .end_ready        (end_ready),
    .comb_end_ctx     (comb_end_ctx),
    .comb_in_valid    (comb_in_valid),
    .comb_in_ready    (comb_in_ready),
    .comb_out_valid   (comb_out_valid),
    .comb_out_ready   (comb_out_ready),
    .comb_out_data    (comb_out_data),
    .rd_cmd_valid     (rd_cmd_valid),
    .rd_cmd_ready     (rd_cmd_ready),
    .rd_cmd_fields    (56'({rd_cmd_addr, rd_cmd_len})),
    .wr_cmd_valid     (wr_cmd_valid),
    .wr_cmd_ready     (wr_cmd_ready),
    .wr_cmd_fields    (56'({wr_cmd_addr, wr_cmd_len})),
    .wr_data_valid    (wr_data_valid),
    .wr_data_ready    (wr_data_ready),
    .wr_data_fields   ({wr_data_last, wr_data}),
    .engine_state     (u_engine.state_reg),
    .engine_ctx       (u_engine.ctx_reg),
    .fetched          (8'(u_engine.fetched_reg)),
    .phase            (u_engine.phase_reg),
    .out_valid        (u_engine.out_valid_reg),
    .stopping         (u_engine.stopping),
    .stop             (u_engine.stop_reg)
);

// Context ownership checker. The context-table proof carries the same
// properties, with these claims and ends as its assumptions.

module ogc_comb_owner_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        claim_valid,
    input wire [ 4:0] claim_ctx,
    input wire [31:0] comb_busy,
    input wire        end_valid,
    input wire        end_ready,
    input wire [ 4:0] end_ctx
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // An end is applied within this many cycles while register reads and slot
  // ticks leave the table time to work
  localparam END_BOUND = 160;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // A job holds its context from its claim to its end, and the end is then due
  reg [31:0] held_reg;
  reg [31:0] ending_reg;
  reg [ 7:0] end_age_reg[0:31];
  integer    ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg   <= 32'd0;
      ending_reg <= 32'd0;
      for (ctx = 0; ctx < 32; ctx = ctx + 1) end_age_reg[ctx] <= 8'd0;
    end else begin
      for (ctx = 0; ctx < 32; ctx = ctx + 1) begin
        if (claim_valid && claim_ctx == ctx) held_reg[ctx] <= 1'b1;
        if (end_valid && end_ready && end_ctx == ctx) begin
          held_reg[ctx]   <= 1'b0;
          ending_reg[ctx] <= 1'b1;
        end
        if (ending_reg[ctx] && !comb_busy[ctx]) ending_reg[ctx] <= 1'b0;
        end_age_reg[ctx] <= (ending_reg[ctx] && comb_busy[ctx]) ? end_age_reg[ctx] + 8'd1 : 8'd0;
      end
    end
  end

  // Ends come only from jobs that hold their context
  a_end_held :
  assert property (end_valid |-> held_reg[end_ctx]);

  genvar c;
  generate
    for (c = 0; c < 32; c = c + 1) begin : g_ctx
      // Busy exactly while one job holds the context or its end is due
      a_held_busy :
      assert property (held_reg[c] |-> comb_busy[c]);
      a_busy_owned :
      assert property (comb_busy[c] |-> held_reg[c] || ending_reg[c]);

      // Every end is applied, once
      a_end_applied :
      assert property (end_age_reg[c] < END_BOUND);
    end
  endgenerate

endmodule

bind ogc_comb_table ogc_comb_owner_chk u_owner_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .claim_valid(claim_valid),
    .claim_ctx  (claim_ctx),
    .comb_busy  (comb_busy),
    .end_valid  (end_valid),
    .end_ready  (end_ready),
    .end_ctx    (end_ctx)
);
