// Abort bits of jobs still in the rings

`include "ogc_defines.vh"

module ogc_jobq_abort_bits (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       set_en,
    input  wire [    `OGC_RING_W-1:0] set_ring,
    input  wire [`OGC_RING_IDX_W-1:0] set_index,
    input  wire                       clear_en,
    input  wire [    `OGC_RING_W-1:0] clear_ring,
    input  wire [`OGC_RING_IDX_W-1:0] clear_index,
    input  wire [    `OGC_RING_W-1:0] read_ring,
    input  wire [`OGC_RING_IDX_W-1:0] read_index,
    output wire                       read_bit
);

  localparam BITS = `OGC_NUM_RINGS << `OGC_RING_IDX_W;

  reg [BITS-1:0] bits_reg;

  wire [`OGC_RING_W+`OGC_RING_IDX_W-1:0] set_addr = {set_ring, set_index};
  wire [`OGC_RING_W+`OGC_RING_IDX_W-1:0] clear_addr = {clear_ring, clear_index};

  assign read_bit = bits_reg[{read_ring, read_index}];

  // Clear wins, because a clear consumes the bit in the same cycle
  integer bit_index;
  localparam ADDR_W = `OGC_RING_W + `OGC_RING_IDX_W;
  always @(posedge clk) begin
    if (!rst_n) begin
      bits_reg <= {BITS{1'b0}};
    end else begin
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
        if (clear_en && clear_addr == bit_index[ADDR_W-1:0]) begin
          bits_reg[bit_index] <= 1'b0;
        end else if (set_en && set_addr == bit_index[ADDR_W-1:0]) begin
          bits_reg[bit_index] <= 1'b1;
        end
      end
    end
  end

endmodule
