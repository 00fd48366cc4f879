// Register file cover points

`include "ogc_defines.vh"

module ogc_cover_regs #(
    parameter HELD_EVENTS = 5
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [              15:0] ring_log2size,
    input wire [              31:0] ring_prod,
    input wire [               3:0] ring_enable,
    input wire [               3:0] ring_enable_set,
    input wire                      abort_req_valid,
    input wire [               1:0] abort_req_ring,
    input wire                      abort_req_ready,
    input wire [              31:0] ring_cons,
    input wire [               3:0] ring_halted,
    input wire                      cpl_event,
    input wire [               3:0] halt_event,
    input wire                      fatal_event,
    input wire                      fetch_err_event,
    input wire [               1:0] abort_status,
    input wire                      rd_err_event,
    input wire                      wr_err_event,
    input wire                      retry_event,
    input wire                      srch_ent_event,
    input wire                      srch_early_event,
    input wire                      srch_hit_event,
    input wire [   HELD_EVENTS-1:0] held_pending_reg,
    input wire [   HELD_EVENTS-1:0] held_clear,
    input wire [`OGC_IRQ_W-1:0]     irq_status,
    input wire [`OGC_IRQ_W-1:0]     irq_set,
    input wire [`OGC_IRQ_W-1:0]     irq_clear
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam [1:0] ABORT_FOUND = 2'd2;
  localparam [1:0] ABORT_NOT_FOUND = 2'd3;

  // Clear each set interrupt bit by a write of 1
  wire [`OGC_IRQ_W-1:0] cleared = irq_clear & irq_status & ~irq_set;
  cp_irq_w1c_cpl: cover property (cleared[`OGC_IRQ_CPL]);
  cp_irq_w1c_halt0: cover property (cleared[`OGC_IRQ_HALT_LO]);
  cp_irq_w1c_halt1: cover property (cleared[`OGC_IRQ_HALT_LO+1]);
  cp_irq_w1c_halt2: cover property (cleared[`OGC_IRQ_HALT_LO+2]);
  cp_irq_w1c_halt3: cover property (cleared[`OGC_IRQ_HALT_HI]);
  cp_irq_w1c_fatal: cover property (cleared[`OGC_IRQ_FATAL]);
  cp_irq_w1c_abort: cover property (cleared[`OGC_IRQ_ABORT]);
  cp_irq_set_wins: cover property (irq_clear[`OGC_IRQ_CPL] && irq_set[`OGC_IRQ_CPL]);

  // Halt after a fetch error, resume by enable, fatal halt
  cp_ring_halt: cover property (|halt_event);
  cp_ring_resume: cover property (|(ring_enable_set & ring_halted));
  cp_fatal: cover property (fatal_event);

  // Abort answers
  cp_abort_found: cover property (abort_status == ABORT_FOUND && $past(abort_status) != ABORT_FOUND);
  cp_abort_not_found: cover property (abort_status == ABORT_NOT_FOUND &&
                                      $past(abort_status) != ABORT_NOT_FOUND);

  // A ring holding size - 1 jobs, and an abort on such a ring
  reg [3:0] ring_full;
  integer ring;
  always @(*) begin
    for (ring = 0; ring < 4; ring = ring + 1) begin
      ring_full[ring] = ring_log2size[4*ring+:4] != 4'd0 &&
          (((ring_prod[8*ring+:8] - ring_cons[8*ring+:8]) & ((8'd1 << ring_log2size[4*ring+:4]) - 8'd1)) ==
           ((8'd1 << ring_log2size[4*ring+:4]) - 8'd1));
    end
  end

  cp_ring_full: cover property (|ring_full);
  cp_abort_ring_full: cover property (abort_req_valid && abort_req_ready && ring_full[abort_req_ring]);

  // A descriptor fetch error counted as a read error too, within 16 cycles
  // of each other in either order
  reg [4:0] since_rd_err_reg;
  reg [4:0] since_fetch_err_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      since_rd_err_reg    <= 5'd31;
      since_fetch_err_reg <= 5'd31;
    end else begin
      if (rd_err_event) since_rd_err_reg <= 5'd0;
      else if (since_rd_err_reg != 5'd31) since_rd_err_reg <= since_rd_err_reg + 5'd1;
      if (fetch_err_event) since_fetch_err_reg <= 5'd0;
      else if (since_fetch_err_reg != 5'd31) since_fetch_err_reg <= since_fetch_err_reg + 5'd1;
    end
  end

  cp_cnt_fetch_err_two: cover property ((fetch_err_event && (rd_err_event || since_rd_err_reg < 5'd16)) ||
                                        (rd_err_event && since_fetch_err_reg < 5'd16));

  // Completion beside an error response
  cp_cnt_cpl_beside_err: cover property (cpl_event && (rd_err_event || wr_err_event));

  // Retry held behind a completion, cleared in its own cycle, dropped by a clear
  cp_cnt_retry_beside_cpl: cover property (retry_event && cpl_event);
  cp_cnt_retry_clear_same: cover property (retry_event && held_clear[0]);
  cp_cnt_retry_held_clear: cover property (held_pending_reg[0] && held_clear[0]);

  // Search verdicts held behind a completion, each counter cleared in the
  // cycle of its event, and a held hit dropped by a clear, where the search
  // counters are built
  generate
    if (HELD_EVENTS > 2) begin : g_search
      cp_cnt_srch_beside_cpl: cover property (srch_ent_event && srch_hit_event && cpl_event);
      cp_cnt_srch_ent_clear_same: cover property (srch_ent_event && held_clear[1]);
      cp_cnt_srch_early_clear_same: cover property (srch_early_event && held_clear[2]);
      cp_cnt_srch_hit_clear_same: cover property (srch_hit_event && held_clear[3]);
      cp_cnt_srch_hit_held_clear: cover property (held_pending_reg[3] && held_clear[3]);
    end
  endgenerate

endmodule

bind ogc_regs ogc_cover_regs #(
    .HELD_EVENTS(HELD_EVENTS)
) u_cover_regs (
    .irq_status(irq_status_reg),
    .irq_set   (irq_set),
    .irq_clear (irq_clear),
    .*
);
