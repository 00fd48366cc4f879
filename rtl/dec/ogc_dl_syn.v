// Downlink syndrome and RNTI mask step

`include "ogc_defines.vh"

module ogc_dl_syn #(
    parameter MAX_L   = 8,
    parameter STATE_W = 28
) (
    input  wire [STATE_W*MAX_L-1:0] base,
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

  // Apply one decided bit: fold a payload column in, or check a CRC bit
  function [STATE_W-1:0] step;
    input [STATE_W-1:0] state;
    input b;
    input [24:0] entry;
    input [3:0] x;
    reg [SYN_W-1:0] syn;
    reg [3:0] mask;
    reg parity;
    begin
      syn = state[SYN_W-1:0];
      mask = state[SYN_W+:4];
      parity = syn[entry[4:0]];
      if (!entry[24]) begin
        if (b) syn = syn ^ entry[SYN_W-1:0];
      end else if (entry[4:0] < FIRST_RNTI_BIT) begin
        if (b != parity) mask = 4'd0;
      end else begin
        mask = mask & ~({4{b ^ parity}} ^ x);
      end
      step = {mask, syn};
    end
  endfunction

  integer slot;
  reg [STATE_W-1:0] first;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      first = step(base[slot*STATE_W+:STATE_W], bit0[slot], entry0, x0);
      next[slot*STATE_W+:STATE_W] = two ? step(first, bit1[slot], entry1, x1) : first;
    end
  end

endmodule
