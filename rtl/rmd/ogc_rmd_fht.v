// Short-code Hadamard transform

module ogc_rmd_fht #(
    parameter SLOTS = 32,
    parameter HEADS = 4,
    parameter LAMBDA_W = 6,
    parameter CORR_W = 11
) (
    // Position LLRs in label order
    input wire [SLOTS*LAMBDA_W-1:0] lambda,

    // Row and mask combination of this cycle
    input wire [2:0] row,
    input wire [4:0] mask_pass,

    // Correlations of payloads 4 row to 4 row + 3, by the next clock edge
    output wire [HEADS*CORR_W-1:0] corr
);

  // The table include holds both tables, and each module reads one
  /* verilator lint_off UNUSEDPARAM */
  `include "rmd/ogc_rmd_basis.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STEPS = SLOTS / HEADS;
  localparam SUM_W = LAMBDA_W + 3;
  localparam MID_W = SUM_W + 1;

  // Sign of every label: the row's Walsh function and the mask combination
  wire [SLOTS-1:0] flip;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_flip
      localparam [2:0] STEP = s[4:2];
      assign flip[s] = ^(row & STEP) ^ ^(mask_pass & BASIS_MASK[s*5+:5]);
    end
  endgenerate

  // Sum the eight steps of each lane, carrying one sign per partial sum
  wire [HEADS*SUM_W-1:0] across;

  genvar h;
  generate
    for (h = 0; h < HEADS; h = h + 1) begin : g_lane
      wire signed [LAMBDA_W-1:0] term [0:STEPS-1];
      wire                       sign1[      0:3];
      wire signed [  LAMBDA_W:0] pair [      0:3];
      wire                       sign2[      0:1];
      wire signed [LAMBDA_W+1:0] quad [      0:1];

      genvar t;
      for (t = 0; t < STEPS; t = t + 1) begin : g_term
        assign term[t] = lambda[(t*HEADS+h)*LAMBDA_W+:LAMBDA_W];
      end

      for (t = 0; t < 4; t = t + 1) begin : g_pair
        wire differ = flip[t*HEADS+h] ^ flip[(t+4)*HEADS+h];
        assign sign1[t] = flip[t*HEADS+h];
        assign pair[t]  = differ ? term[t] - term[t+4] : term[t] + term[t+4];
      end

      for (t = 0; t < 2; t = t + 1) begin : g_quad
        wire differ = sign1[t] ^ sign1[t+2];
        assign sign2[t] = sign1[t];
        assign quad[t]  = differ ? pair[t] - pair[t+2] : pair[t] + pair[t+2];
      end

      wire differ = sign2[0] ^ sign2[1];
      wire signed [SUM_W-1:0] total = differ ? quad[0] - quad[1] : quad[0] + quad[1];
      assign across[h*SUM_W+:SUM_W] = sign2[0] ? -total : total;
    end
  endgenerate

  // Transform across the four lanes
  wire signed [SUM_W-1:0] r0 = across[0*SUM_W+:SUM_W];
  wire signed [SUM_W-1:0] r1 = across[1*SUM_W+:SUM_W];
  wire signed [SUM_W-1:0] r2 = across[2*SUM_W+:SUM_W];
  wire signed [SUM_W-1:0] r3 = across[3*SUM_W+:SUM_W];

  wire signed [MID_W-1:0] sum_low = r0 + r1;
  wire signed [MID_W-1:0] diff_low = r0 - r1;
  wire signed [MID_W-1:0] sum_high = r2 + r3;
  wire signed [MID_W-1:0] diff_high = r2 - r3;

  assign corr[0*CORR_W+:CORR_W] = {sum_low[MID_W-1], sum_low} + {sum_high[MID_W-1], sum_high};
  assign corr[1*CORR_W+:CORR_W] = {diff_low[MID_W-1], diff_low} + {diff_high[MID_W-1], diff_high};
  assign corr[2*CORR_W+:CORR_W] = {sum_low[MID_W-1], sum_low} - {sum_high[MID_W-1], sum_high};
  assign corr[3*CORR_W+:CORR_W] = {diff_low[MID_W-1], diff_low} - {diff_high[MID_W-1], diff_high};

endmodule
