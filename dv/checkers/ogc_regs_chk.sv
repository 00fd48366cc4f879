// Register file checker

module ogc_regs_chk #(
    parameter HELD_EVENTS = 5
) (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [ 1:0] s_axil_rresp,
    input wire [31:0] s_axil_rdata,
    input wire        write_held_reg,
    input wire [15:0] write_addr_reg,
    input wire [31:0] write_data_reg,
    input wire [ 3:0] write_strb_reg,
    input wire [ 6:0] irq_status_reg,
    input wire [ 6:0] irq_mask_reg,
    input wire [ 6:0] irq_set,
    input wire        irq,
    // Counter RAM
    input wire        cpl_event,
    input wire [ 3:0] cpl_status,
    input wire        count_sweep_reg,
    input wire        count_write_reg,
    input wire        count_clear,
    input wire [HELD_EVENTS-1:0] held_event,
    input wire [HELD_EVENTS-1:0] held_pending_reg,
    input wire [HELD_EVENTS-1:0] held_clear,
    input wire [HELD_EVENTS-1:0] held_issue,
    input wire [ 3:0] count_issue_addr,
    input wire [ 3:0] count_write_addr_reg,
    input wire        short_event,
    input wire        srch_ent_event,
    input wire        srch_early_event,
    input wire        srch_hit_event
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Nothing offered or accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // Responses hold until taken
  a_b_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  // Take a write only from the held copy of what the port still offers
  a_write_held :
  assert property (s_axil_awready |-> write_held_reg && s_axil_awvalid && s_axil_wvalid &&
      s_axil_wready && s_axil_awaddr == write_addr_reg && s_axil_wdata == write_data_reg &&
      s_axil_wstrb == write_strb_reg);

  // One read and one write at a time
  a_one_write :
  assert property (s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);
  a_one_read :
  assert property (s_axil_rvalid |-> !s_axil_arready);
  a_slverr_zero :
  assert property (s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == 32'd0);

  reg [6:0] last_set_reg;
  reg       last_pending_reg;
  reg       last_rst_n_reg;

  always @(posedge clk) begin
    last_set_reg     <= irq_set;
    last_pending_reg <= |(irq_status_reg & irq_mask_reg);
    last_rst_n_reg   <= rst_n;
  end

  // A set wins over a clear in the same cycle
  a_set_wins :
  assert property (last_rst_n_reg |-> (irq_status_reg & last_set_reg) == last_set_reg);

  // The counter RAM is cleared before the first completion, and a clear
  // never meets an increment on its write port
  a_count_after_sweep :
  assert property (cpl_event |-> !count_sweep_reg);
  a_count_one_write :
  assert property (!(count_clear && count_write_reg));

  // A completion status stays below the retry word of the counter RAM
  a_count_status_word :
  assert property (cpl_event |-> cpl_status < 4'd8);

  // A held flag (retry, and with the search entry, early stop, hit) takes one count, so a
  // new event must not arrive before the held one is applied, unless a clear
  // drops the held one in that cycle
  genvar held;
  generate
    for (held = 0; held < HELD_EVENTS; held = held + 1) begin : g_held
      a_held_once :
      assert property (held_pending_reg[held] && !held_clear[held] |-> !held_event[held]);
    end
  endgenerate

  // The sweep clears all 16 words of the counter RAM in every build
  a_sweep_all_words :
  assert property ($fell(count_sweep_reg) |-> $past(count_write_addr_reg) == 4'd15);

  // The short-code flag is the last held flag and counts in word 15, once
  // no completion, retry or search flag wants the RAM
  localparam SHORT_FLAG = HELD_EVENTS - 1;

  a_short_flag_event :
  assert property (held_event[SHORT_FLAG] == short_event);
  a_short_flag_word :
  assert property (held_issue[SHORT_FLAG] |-> count_issue_addr == 4'd15 && !cpl_event &&
                   held_issue == (1 << SHORT_FLAG));
  a_short_flag_after_others :
  assert property (held_issue[SHORT_FLAG] |->
                   !(|(held_pending_reg[SHORT_FLAG-1:0] & ~held_clear[SHORT_FLAG-1:0])) &&
                   !(|held_event[SHORT_FLAG-1:0]));

  // No read is taken while a held count waits for the RAM
  a_held_read_waits :
  assert property ((|held_event) || (|held_pending_reg) |-> !s_axil_arready);

  // An early stop or a hit comes with its entry's verdict, never both
  a_srch_early_with_entry :
  assert property (srch_early_event |-> srch_ent_event);
  a_srch_hit_with_entry :
  assert property (srch_hit_event |-> srch_ent_event);
  a_srch_early_or_hit :
  assert property (!(srch_early_event && srch_hit_event));

  // The interrupt is the registered masked status
  a_irq_level :
  assert property (last_rst_n_reg |-> irq == last_pending_reg);

endmodule
