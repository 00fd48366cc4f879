// Short-code position sums

`include "ogc_defines.vh"

module ogc_rmd_ring #(
    parameter SLOTS = 32,
    parameter ADD_W = 12,
    parameter HEADS = 4,
    parameter LAMBDA_W = 6
) (
    input wire clk,

    // Sums
    input wire [SLOTS*ADD_W-1:0] slot_add,

    // Saturation pass and flush
    input wire       shift,
    input wire       tail_zero,
    input wire [2:0] scale,
    input wire       block,
    input wire [2:0] step,

    // Position LLRs in label order, held after the saturation pass
    output wire [SLOTS*LAMBDA_W-1:0] lambda
);

  localparam ACC_W = `OGC_SHORT_ACC_W;
  localparam [LAMBDA_W-1:0] LAMBDA_MAX = 6'd31;
  localparam [LAMBDA_W-1:0] LAMBDA_MIN = 6'd33;

  // Width of each slot
  // A block-code slot takes at most 256 LLRs, so 16 bits hold it. Slots
  // 1, 2, 3, 5, 6 and 7 also hold the repetition and simplex positions,
  // which take up to 8,192 LLRs at P = 1 and 2,731 at P = 3. A shift moves
  // slot s + 4 into slot s, so no slot is narrower than the one behind it.
  function integer slot_width;
    input integer slot;
    begin
      case (slot)
        1: slot_width = ACC_W;
        2, 3, 5, 6: slot_width = ACC_W - 1;
        7: slot_width = ACC_W - 2;
        default: slot_width = ACC_W - 5;
      endcase
    end
  endfunction

  wire [SLOTS*ACC_W-1:0] sum_wide;
  wire [HEADS*LAMBDA_W-1:0] fresh_lambda;

  // Add each beat, or shift four slots toward the heads
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      localparam W = slot_width(s);

      reg  [    W-1:0] value_reg;
      wire [ADD_W-1:0] add = slot_add[s*ADD_W+:ADD_W];
      wire [    W-1:0] from;

      if (s < SLOTS - HEADS) begin : g_inner
        assign from = sum_wide[(s+HEADS)*ACC_W+:W];
      end else begin : g_tail
        wire [LAMBDA_W-1:0] fresh = tail_zero ? {LAMBDA_W{1'b0}} : fresh_lambda[(s-SLOTS+HEADS)*LAMBDA_W+:LAMBDA_W];
        assign from = {{(W - LAMBDA_W) {fresh[LAMBDA_W-1]}}, fresh};
      end

      always @(posedge clk) begin
        if (shift) begin
          value_reg <= from;
        end else begin
          value_reg <= value_reg + {{(W - ADD_W) {add[ADD_W-1]}}, add};
        end
      end

      assign sum_wide[s*ACC_W+:ACC_W] = {{(ACC_W - W) {value_reg[W-1]}}, value_reg};
      assign lambda[s*LAMBDA_W+:LAMBDA_W] = value_reg[LAMBDA_W-1:0];
    end
  endgenerate

  // Shift and saturate the heads into the tail
  genvar h;
  generate
    for (h = 0; h < HEADS; h = h + 1) begin : g_head
      wire [ACC_W-1:0] sum = sum_wide[h*ACC_W+:ACC_W];

      // Find whether sum >> scale fits in 6 bits from the run of sign bits
      wire [ACC_W-1:0] same;
      assign same[ACC_W-1] = 1'b1;

      genvar k;
      for (k = ACC_W - 2; k >= 0; k = k - 1) begin : g_same
        assign same[k] = same[k+1] && (sum[k] == sum[ACC_W-1]);
      end

      wire                fits = same[{2'd0, scale}+LAMBDA_W-1];
      wire [LAMBDA_W-1:0] low = sum[{2'd0, scale}+:LAMBDA_W];
      wire                negative = sum[ACC_W-1];

      reg  [LAMBDA_W-1:0] clipped;
      always @(*) begin
        if (!fits) begin
          clipped = negative ? LAMBDA_MIN : LAMBDA_MAX;
        end else if (low == {1'b1, {(LAMBDA_W - 1) {1'b0}}}) begin
          clipped = LAMBDA_MIN;
        end else begin
          clipped = low;
        end
      end
      // Keep only labels 1, 2, 3, 5, 6 and 7 for A = 1 and A = 2
      wire used = block || (h != 0 && step < 3'd2);
      assign fresh_lambda[h*LAMBDA_W+:LAMBDA_W] = used ? clipped : {LAMBDA_W{1'b0}};
    end
  endgenerate

endmodule
