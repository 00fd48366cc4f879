// Round-robin arbiter

module ogc_arb_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         accept,
    output wire [N-1:0] grant
);

  reg  [N-1:0] mask_reg;
  wire [N-1:0] masked_req = req & mask_reg;
  wire [N-1:0] masked_grant;
  wire [N-1:0] plain_grant;

  ogc_arb_fixed #(
      .N(N)
  ) u_masked (
      .req  (masked_req),
      .grant(masked_grant)
  );

  ogc_arb_fixed #(
      .N(N)
  ) u_plain (
      .req  (req),
      .grant(plain_grant)
  );

  assign grant = (|masked_req) ? masked_grant : plain_grant;

  // Give the winner lowest priority next time
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (accept && (|grant)) begin
      mask_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
