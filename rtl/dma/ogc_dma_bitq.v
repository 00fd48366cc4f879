// DMA flag queue

module ogc_dma_bitq #(
    parameter DEPTH = 8,
    parameter CW    = $clog2(DEPTH + 1)
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          push,
    input  wire          push_bit,
    input  wire          pop,
    output wire          head,
    output wire          full,
    output wire [CW-1:0] count
);

  // Flags sit from bit 0 up, and every bit at or above the count is 0
  reg  [DEPTH-1:0] bits_reg;
  reg  [   CW-1:0] count_reg;
  wire [DEPTH-1:0] bits_popped = pop ? (bits_reg >> 1) : bits_reg;
  wire [   CW-1:0] push_at = count_reg - {{(CW - 1) {1'b0}}, pop};
  wire [DEPTH-1:0] push_onehot = {{(DEPTH - 1) {1'b0}}, 1'b1} << push_at;

  assign head  = bits_reg[0];
  assign full  = (count_reg == DEPTH[CW-1:0]);
  assign count = count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bits_reg  <= {DEPTH{1'b0}};
      count_reg <= {CW{1'b0}};
    end else begin
      bits_reg  <= bits_popped | ((push && push_bit) ? push_onehot : {DEPTH{1'b0}});
      count_reg <= count_reg + {{(CW - 1) {1'b0}}, push} - {{(CW - 1) {1'b0}}, pop};
    end
  end

endmodule
