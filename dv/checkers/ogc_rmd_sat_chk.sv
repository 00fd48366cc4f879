// Short-code saturation cover point

module ogc_rmd_sat_chk #(
    parameter SLOTS = 32,
    parameter HEADS = 4
) (
    input wire                clk,
    input wire                rst_n,
    input wire                shift,
    input wire                tail_zero,
    input wire [         2:0] scale,
    input wire                block,
    input wire [         2:0] step,
    input wire [SLOTS*21-1:0] sum_wide
);

  // Wait for the first reset
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Find a head whose sum, shifted by SCALE, is beyond +-31 in a saturation pass
  logic saturating;
  always_comb begin
    saturating = 1'b0;
    for (int h = 0; h < HEADS; h++) begin
      if (block || (h != 0 && step < 3'd2)) begin
        if (($signed(
                sum_wide[h*21+:21]
            ) >>> scale) > 31 || ($signed(
                sum_wide[h*21+:21]
            ) >>> scale) < -31) begin
          saturating = 1'b1;
        end
      end
    end
  end

  cp_rmd_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      shift && !tail_zero && saturating);

endmodule
