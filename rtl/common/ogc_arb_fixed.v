// Fixed-priority arbiter, lowest index first

module ogc_arb_fixed #(
    parameter N = 4
) (
    input  wire [N-1:0] req,
    output wire [N-1:0] grant
);

  assign grant = req & ~(req - 1'b1);

endmodule
