// Partial sums of one tree level

module ogc_psum_level #(
    parameter MAX_L = 8,
    parameter WIDTH = 16
) (
    input  wire                   clk,
    input  wire                   update,
    input  wire [MAX_L*MAX_L-1:0] copy_sel,
    input  wire                   level_en,
    input  wire                   level_clear,
    input  wire [      WIDTH-1:0] mask,
    input  wire [      MAX_L-1:0] bits,
    input  wire                   rotate,
    output wire [   16*MAX_L-1:0] low_bits
);

  localparam ROTATES = (WIDTH > 16);

  reg  [WIDTH*MAX_L-1:0] sum_reg;
  wire [      WIDTH-1:0] flip_mask = mask & {WIDTH{update && level_en}};

  genvar gs;
  generate
    for (gs = 0; gs < MAX_L; gs = gs + 1) begin : g_slot
      reg     [MAX_L-1:0] select;
      reg     [WIDTH-1:0] sum_next;
      wire                select_rot = ROTATES && rotate && !update;
      wire    [WIDTH-1:0] rotated;
      integer             src;

      // Bring the next 16 bits to the bottom for the g units
      if (ROTATES) begin : g_rot
        assign rotated = {sum_reg[gs*WIDTH+:16], sum_reg[gs*WIDTH+16+:WIDTH-16]};
      end else begin : g_hold
        assign rotated = {WIDTH{1'b0}};
      end

      // Hold, copy a slot (cleared at a new node), or rotate, through one AND-OR
      always @* begin
        for (src = 0; src < MAX_L; src = src + 1) begin
          if (update) select[src] = copy_sel[gs*MAX_L+src] && !level_clear;
          else select[src] = !select_rot && (src == gs);
        end
        sum_next = {WIDTH{select_rot}} & rotated;
        for (src = 0; src < MAX_L; src = src + 1) begin
          sum_next = sum_next | ({WIDTH{select[src]}} & sum_reg[src*WIDTH+:WIDTH]);
        end
        sum_next = sum_next ^ ({WIDTH{bits[gs]}} & flip_mask);
      end

      always @(posedge clk) begin
        sum_reg[gs*WIDTH+:WIDTH] <= sum_next;
      end

      if (WIDTH < 16) begin : g_pad
        assign low_bits[gs*16+:16] = {{(16 - WIDTH) {1'b0}}, sum_reg[gs*WIDTH+:WIDTH]};
      end else begin : g_full
        assign low_bits[gs*16+:16] = sum_reg[gs*WIDTH+:16];
      end
    end
  endgenerate

endmodule
