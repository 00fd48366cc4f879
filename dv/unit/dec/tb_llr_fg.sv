// Exhaustive f and g unit check

`timescale 1ns / 1ps
`include "ogc_defines.vh"

module tb_llr_fg;

  reg  [7:0] a;
  reg  [7:0] b;
  reg        u;
  reg        is_g;
  wire [7:0] y;

  integer ia, ib, iu, ig;
  integer expected, sa, sb, mag;
  integer errors = 0;
  integer checks = 0;

  ogc_llr_fg dut (
      .a   (a),
      .b   (b),
      .u   (u),
      .is_g(is_g),
      .y   (y)
  );

  initial begin
    for (ig = 0; ig < 2; ig = ig + 1) begin
      for (iu = 0; iu < 2; iu = iu + 1) begin
        for (ia = -127; ia <= 127; ia = ia + 1) begin
          for (ib = -127; ib <= 127; ib = ib + 1) begin
            a = ia[7:0];
            b = ib[7:0];
            u = iu[0];
            is_g = ig[0];
            #1;
            // Reference formulas of the specification
            if (ig == 0) begin
              sa = (ia < 0) ? -ia : ia;
              sb = (ib < 0) ? -ib : ib;
              mag = (sa < sb) ? sa : sb;
              expected = ((ia < 0) != (ib < 0)) ? -mag : mag;
            end else begin
              expected = (iu == 0) ? ib + ia : ib - ia;
              if (expected > 127) expected = 127;
              if (expected < -127) expected = -127;
            end
            checks = checks + 1;
            if ($signed(y) !== expected) begin
              if (errors < 10)
                $display(
                    "ERROR: g %0d u %0d a %0d b %0d gives %0d, expected %0d",
                    ig,
                    iu,
                    ia,
                    ib,
                    $signed(
                        y
                    ),
                    expected
                );
              errors = errors + 1;
            end
          end
        end
      end
      $display("%s done: %0d checks so far, %0d errors", ig ? "g" : "f", checks, errors);
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
