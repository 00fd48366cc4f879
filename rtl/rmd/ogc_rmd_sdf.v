// Transform stage with a delay line

module ogc_rmd_sdf #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             second,
    input  wire [WIDTH-1:0] in,
    output wire [  WIDTH:0] out
);

  reg  [WIDTH:0] line_reg[0:DEPTH-1];

  wire [WIDTH:0] wide_in = {in[WIDTH-1], in};
  wire [WIDTH:0] head = line_reg[0];

  // Store the first half of a block, then pass the sums and store the differences
  assign out = second ? head + wide_in : head;

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < DEPTH - 1; k = k + 1) begin
      line_reg[k] <= line_reg[k+1];
    end
    line_reg[DEPTH-1] <= second ? head - wide_in : wide_in;
  end

endmodule
