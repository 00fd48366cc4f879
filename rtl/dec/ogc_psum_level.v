// Partial sums of one flop level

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
    input  wire [WIDTH*MAX_L-1:0] codes,
    output wire [WIDTH*MAX_L-1:0] sums
);

  reg  [WIDTH*MAX_L-1:0] sum_reg;
  wire [      WIDTH-1:0] flip_mask = mask & {WIDTH{update && level_en}};

  genvar gs;
  generate
    for (gs = 0; gs < MAX_L; gs = gs + 1) begin : g_slot
      reg     [MAX_L-1:0] select;
      reg     [WIDTH-1:0] sum_next;
      integer             src;

      // Hold, or copy a slot (cleared at a new node), through one AND-OR
      always @* begin
        for (src = 0; src < MAX_L; src = src + 1) begin
          if (update) select[src] = copy_sel[gs*MAX_L+src] && !level_clear;
          else select[src] = (src == gs);
        end
        sum_next = {WIDTH{1'b0}};
        for (src = 0; src < MAX_L; src = src + 1) begin
          sum_next = sum_next | ({WIDTH{select[src]}} & sum_reg[src*WIDTH+:WIDTH]);
        end
        sum_next = sum_next ^ (codes[gs*WIDTH+:WIDTH] & flip_mask);
      end

      always @(posedge clk) begin
        sum_reg[gs*WIDTH+:WIDTH] <= sum_next;
      end
    end
  endgenerate

  assign sums = sum_reg;

endmodule
