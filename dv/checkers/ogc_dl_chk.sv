// Downlink syndrome, mask and stop checker

`include "ogc_defines.vh"

module ogc_dl_chk #(
    parameter MAX_L       = 8,
    parameter SLOT_W      = 3,
    parameter ENABLE_SRCH = 1
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       init,
    input wire                       abort,
    input wire                       dl,
    input wire                       dl_full,
    input wire                       info_done,
    input wire                       split_done,
    input wire [   SLOT_W*MAX_L-1:0] info_parent,
    input wire [          MAX_L-1:0] info_bit,
    input wire [          MAX_L-1:0] info_live,
    input wire [       28*MAX_L-1:0] crc_reg,
    input wire [               24:0] walk_entry0,
    input wire                       nc_valid,
    input wire                       drain_valid,
    input wire [          MAX_L-1:0] live,
    input wire [          MAX_L-1:0] crc_ok,
    input wire                       verdict_valid,
    input wire                       verdict_early
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam STATE_W = 28;
  localparam SYN_W = 24;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen || abort);

  // No slot assignment while a node's bits still drain into the uplink CRC
  a_clone_drain :
  assert property (info_done |-> !nc_valid && !drain_valid);

  // Check the syndromes, masks and stops only where the search is built
  generate
    if (ENABLE_SRCH != 0) begin : g_search

      // Keep every slot's parent state at a slot assignment
      reg                     check_reg;
      reg                     split_reg;
      reg [STATE_W*MAX_L-1:0] parent_reg;
      reg [        MAX_L-1:0] live_reg;
      reg [        MAX_L-1:0] bit_reg;
      reg [             24:0] entry_reg;
      integer slot;

      always @(posedge clk) begin
        check_reg <= rst_n && !abort && !init && dl && info_done;
        split_reg <= split_done;
        live_reg  <= info_live;
        bit_reg   <= info_bit;
        entry_reg <= walk_entry0;
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          parent_reg[slot*STATE_W+:STATE_W] <= crc_reg[info_parent[slot*SLOT_W+:SLOT_W]*STATE_W+:STATE_W];
        end
      end

      // A split copies the parent's syndrome and mask, a leaf steps them by its one bit
      // The mask never gains a bit, and a CRC bit never changes the syndrome.
      reg copy_ok;
      reg [SYN_W-1:0] syn_parent;
      reg [3:0] mask_parent;

      always @(*) begin
        copy_ok = 1'b1;
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          syn_parent  = parent_reg[slot*STATE_W+:SYN_W];
          mask_parent = parent_reg[slot*STATE_W+SYN_W+:4];
          if (live_reg[slot]) begin
            if (split_reg) begin
              if (crc_reg[slot*STATE_W+:STATE_W] != parent_reg[slot*STATE_W+:STATE_W]) copy_ok = 1'b0;
            end else begin
              if ((crc_reg[slot*STATE_W+SYN_W+:4] & ~mask_parent) != 4'd0) copy_ok = 1'b0;
              if (entry_reg[24] && crc_reg[slot*STATE_W+:SYN_W] != syn_parent) copy_ok = 1'b0;
              if (!entry_reg[24] &&
                  crc_reg[slot*STATE_W+:SYN_W] != (syn_parent ^ (bit_reg[slot] ? entry_reg[SYN_W-1:0] : 24'd0))) begin
                copy_ok = 1'b0;
              end
            end
          end
        end
      end

      a_dl_clone_copy :
      assert property (check_reg |-> copy_ok);

      // No slot assignment while a node's bits still drain into the syndromes
      a_dl_drain_hold :
      assert property (dl && info_done |-> !nc_valid && !drain_valid);

      // Stop only without FULL, and only when no live path keeps an RNTI
      a_dl_stop_rule :
      assert property (verdict_valid && verdict_early |-> dl && !dl_full && $past((live & crc_ok) == {MAX_L{1'b0}}));
      a_dl_early_mode :
      assert property (verdict_early |-> verdict_valid && dl);

    end else begin : g_no_search

      // Hold the path state to its CRC and never stop early
      localparam [STATE_W-1:0] STATE_HIGH = {{(STATE_W - 11) {1'b1}}, 11'd0};

      a_no_search_state :
      assert property ((crc_reg & {MAX_L{STATE_HIGH}}) == {(STATE_W * MAX_L) {1'b0}});
      a_no_search_stop :
      assert property (!verdict_early);

    end
  endgenerate

endmodule
