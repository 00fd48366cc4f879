// Short-code Hadamard transform

module ogc_rmd_fht #(
    parameter HEADS = 4,
    parameter LAMBDA_W = 6,
    parameter CORR_W = 11
) (
    input wire clk,

    // Labels 4 c to 4 c + 3 of step c
    input wire [HEADS*LAMBDA_W-1:0] feed,
    input wire [               2:0] step,

    // Outputs 4 w to 4 w + 3 of row w
    output wire [HEADS*CORR_W-1:0] corr
);

  localparam LANE_W = LAMBDA_W + 2;

  wire signed [LAMBDA_W-1:0] x0 = feed[0*LAMBDA_W+:LAMBDA_W];
  wire signed [LAMBDA_W-1:0] x1 = feed[1*LAMBDA_W+:LAMBDA_W];
  wire signed [LAMBDA_W-1:0] x2 = feed[2*LAMBDA_W+:LAMBDA_W];
  wire signed [LAMBDA_W-1:0] x3 = feed[3*LAMBDA_W+:LAMBDA_W];

  // Transform across the four labels of a step
  wire signed [LANE_W-2:0] pair_sum_low = x0 + x1;
  wire signed [LANE_W-2:0] pair_diff_low = x0 - x1;
  wire signed [LANE_W-2:0] pair_sum_high = x2 + x3;
  wire signed [LANE_W-2:0] pair_diff_high = x2 - x3;

  wire [HEADS*LANE_W-1:0] across;
  assign across[0*LANE_W+:LANE_W] = pair_sum_low + pair_sum_high;
  assign across[1*LANE_W+:LANE_W] = pair_diff_low + pair_diff_high;
  assign across[2*LANE_W+:LANE_W] = pair_sum_low - pair_sum_high;
  assign across[3*LANE_W+:LANE_W] = pair_diff_low - pair_diff_high;

  // Time the three stages across steps
  // The feed register holds step n in cycle n + 1, and stage k adds a delay
  // of 4, 2 and 1, so each stage sees step index n at a fixed offset.
  wire [2:0] index1 = step - 3'd1;
  wire [2:0] index2 = step - 3'd5;
  wire [2:0] index3 = step - 3'd7;

  reg  [CORR_W-1:0] corr_reg[0:HEADS-1];

  genvar h;
  generate
    for (h = 0; h < HEADS; h = h + 1) begin : g_lane
      wire [LANE_W:0] stage1;
      wire [LANE_W+1:0] stage2;
      wire [LANE_W+2:0] stage3;

      ogc_rmd_sdf #(
          .DEPTH(4),
          .WIDTH(LANE_W)
      ) u_stage1 (
          .clk   (clk),
          .second(index1[2]),
          .in    (across[h*LANE_W+:LANE_W]),
          .out   (stage1)
      );

      ogc_rmd_sdf #(
          .DEPTH(2),
          .WIDTH(LANE_W + 1)
      ) u_stage2 (
          .clk   (clk),
          .second(index2[1]),
          .in    (stage1),
          .out   (stage2)
      );

      ogc_rmd_sdf #(
          .DEPTH(1),
          .WIDTH(LANE_W + 2)
      ) u_stage3 (
          .clk   (clk),
          .second(index3[0]),
          .in    (stage2),
          .out   (stage3)
      );

      always @(posedge clk) begin
        corr_reg[h] <= stage3;
      end

      assign corr[h*CORR_W+:CORR_W] = corr_reg[h];
    end
  endgenerate

endmodule
