// Downlink syndrome and RNTI mask step

`include "ogc_defines.vh"

module ogc_dl_syn #(
    parameter MAX_L   = 8,
    parameter STATE_W = 28
) (
    input  wire [STATE_W*MAX_L-1:0] state,
    output reg  [        MAX_L-1:0] parity0,
    input  wire                     leaf,
    input  wire [STATE_W*MAX_L-1:0] parent_state,
    input  wire [        MAX_L-1:0] parent_parity0,
    input  wire [        MAX_L-1:0] bit0,
    input  wire [        MAX_L-1:0] bit1,
    input  wire                     two,
    input  wire [             24:0] entry0,
    input  wire [             24:0] entry1,
    input  wire [             63:0] rnti,
    output reg  [STATE_W*MAX_L-1:0] next
);

  localparam SYN_W = `OGC_CRC24_W;
  localparam integer RNTI_BITS = 16;
  localparam [4:0] FIRST_RNTI_BIT = 5'd8;

  // Pick the RNTI bits that a CRC bit j >= 8 is checked against, MSB first
  // Bit 23 - j of the 16-bit RNTI is bit 7 - j modulo 16.
  function [3:0] rnti_bits;
    input [63:0] values;
    input [3:0] index;
    integer r;
    reg [3:0] offset;
    begin
      offset = 4'd7 - index;
      for (r = 0; r < 4; r = r + 1) rnti_bits[r] = values[r*RNTI_BITS+{28'd0, offset}];
    end
  endfunction

  wire [3:0] x0 = rnti_bits(rnti, entry0[3:0]);
  wire [3:0] x1 = rnti_bits(rnti, entry1[3:0]);

  // Keep the RNTIs that a decided CRC bit agrees with, given the syndrome bit it meets
  function [3:0] mask_step;
    input [3:0] mask;
    input b;
    input parity;
    input crc;
    input [4:0] index;
    input [3:0] x;
    begin
      if (!crc) mask_step = mask;
      else if (index < FIRST_RNTI_BIT) mask_step = (b != parity) ? 4'd0 : mask;
      else mask_step = mask & ~({4{b ^ parity}} ^ x);
    end
  endfunction

  // Fold a decided payload bit into the syndrome
  function [SYN_W-1:0] syn_step;
    input [SYN_W-1:0] syn;
    input b;
    input [24:0] entry;
    begin
      syn_step = (b && !entry[24]) ? syn ^ entry[SYN_W-1:0] : syn;
    end
  endfunction

  // Read syndrome bit j of a CRC bit, 0 for an index past the syndrome
  // Only a CRC entry's index is read, and it is below 24, so the zeros never decide.
  function syn_bit;
    input [SYN_W-1:0] value;
    input [4:0] index;
    reg [31:0] padded;
    begin
      padded  = {{(32 - SYN_W) {1'b0}}, value};
      syn_bit = padded[index];
    end
  endfunction

  integer slot;
  reg [SYN_W-1:0] syn;
  reg [3:0] mask;
  reg parity1;

  // Read the syndrome bit of the first CRC bit ahead of the parent select, so that a leaf
  // only steers it with the rest of the path state
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      parity0[slot] = syn_bit(state[slot*STATE_W+:SYN_W], entry0[4:0]);
    end
  end

  // Step a leaf from its parent's state, a commit from its own by one or two bits
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      syn = leaf ? parent_state[slot*STATE_W+:SYN_W] : state[slot*STATE_W+:SYN_W];
      mask = leaf ? parent_state[slot*STATE_W+SYN_W+:4] : state[slot*STATE_W+SYN_W+:4];
      parity1 = syn_bit(state[slot*STATE_W+:SYN_W], entry1[4:0]) ^
          (bit0[slot] && !entry0[24] && syn_bit(entry0[SYN_W-1:0], entry1[4:0]));
      mask = mask_step(mask, bit0[slot], leaf ? parent_parity0[slot] : parity0[slot], entry0[24], entry0[4:0], x0);
      syn = syn_step(syn, bit0[slot], entry0);
      if (two) begin
        mask = mask_step(mask, bit1[slot], parity1, entry1[24], entry1[4:0], x1);
        syn  = syn_step(syn, bit1[slot], entry1);
      end
      next[slot*STATE_W+:STATE_W] = {mask, syn};
    end
  end

endmodule
