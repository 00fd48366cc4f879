// Simplified-node penalty sums

`include "ogc_defines.vh"

module ogc_dec_node #(
    parameter MAX_L = 8
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             ex_node,
    input  wire                             ex_node_first,
    input  wire [         `OGC_LOG2N_W-1:0] ex_level,
    input  wire [  16*`OGC_LLR_W*MAX_L-1:0] ex_fg,
    input  wire                             hold,
    output wire [  16*`OGC_LLR_W*MAX_L-1:0] node_llr,
    output reg  [`OGC_NODE_PEN_W*MAX_L-1:0] nd_p0,
    output reg  [`OGC_NODE_PEN_W*MAX_L-1:0] nd_p1
);

  localparam LLR_W = `OGC_LLR_W;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam LANES = 16;
  localparam HALF = LANES / 2;
  localparam HALF_W = HALF * LLR_W;

  reg [LANES*LLR_W*MAX_L-1:0] llr_reg;
  reg [             HALF-1:0] lane_reg;
  reg [             HALF-1:0] lane_next;
  reg                         sum_reg;
  reg                         first_reg;
  reg                         half_reg;

  integer slot, lane;

  // Keep the lanes of the node in the lower half, 2^t of them below level 3
  always @* begin
    for (lane = 0; lane < HALF; lane = lane + 1) begin
      lane_next[lane] = (ex_node && ((ex_level >= 4'd3) || (lane < (1 << ex_level)))) || half_reg;
    end
  end

  // Register the outputs of the operation in execute
  // A chunk of 16 LLRs is added over two cycles, its upper half swapped into the lower
  // one in the second. The scheduler leaves that cycle free of node chunks. A rate-1 or
  // SPC node keeps its LLRs by swapping the halves every cycle until it commits.
  wire swap = half_reg || hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_reg   <= 1'b0;
      first_reg <= 1'b0;
      half_reg  <= 1'b0;
      lane_reg  <= {HALF{1'b0}};
    end else begin
      sum_reg   <= ex_node || half_reg;
      first_reg <= ex_node_first;
      half_reg  <= ex_node && (ex_level >= 4'd4);
      lane_reg  <= lane_next;
    end
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (swap) begin
        llr_reg[slot*LANES*LLR_W+:HALF_W]        <= llr_reg[slot*LANES*LLR_W+HALF_W+:HALF_W];
        llr_reg[slot*LANES*LLR_W+HALF_W+:HALF_W] <= llr_reg[slot*LANES*LLR_W+:HALF_W];
      end else begin
        llr_reg[slot*LANES*LLR_W+:LANES*LLR_W] <= ex_fg[slot*LANES*LLR_W+:LANES*LLR_W];
      end
    end
  end

  assign node_llr = llr_reg;

  // Add the negative and the positive lanes of the lower half into the sums
  // A negative LLR a adds |a| as its one's complement plus a carry, so that each lane
  // needs no negation.
  reg [PEN_W*MAX_L-1:0] p0_next;
  reg [PEN_W*MAX_L-1:0] p1_next;
  reg [      PEN_W-1:0] p0_sum;
  reg [      PEN_W-1:0] p1_sum;
  reg [      LLR_W-1:0] value;
  reg                   negative;
  reg                   positive;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      p0_sum = first_reg ? {PEN_W{1'b0}} : nd_p0[slot*PEN_W+:PEN_W];
      p1_sum = first_reg ? {PEN_W{1'b0}} : nd_p1[slot*PEN_W+:PEN_W];
      for (lane = 0; lane < HALF; lane = lane + 1) begin
        value = llr_reg[(slot*LANES+lane)*LLR_W+:LLR_W];
        negative = lane_reg[lane] && value[LLR_W-1];
        positive = lane_reg[lane] && !value[LLR_W-1];
        p0_sum = p0_sum + {{(PEN_W - LLR_W + 1) {1'b0}}, ~value[LLR_W-2:0] & {(LLR_W - 1) {negative}}} +
            {{(PEN_W - 1) {1'b0}}, negative};
        p1_sum = p1_sum + {{(PEN_W - LLR_W + 1) {1'b0}}, value[LLR_W-2:0] & {(LLR_W - 1) {positive}}};
      end
      p0_next[slot*PEN_W+:PEN_W] = p0_sum;
      p1_next[slot*PEN_W+:PEN_W] = p1_sum;
    end
  end

  // Restart the sums on the first chunk of a node, hold them between nodes
  always @(posedge clk) begin
    if (sum_reg) begin
      nd_p0 <= p0_next;
      nd_p1 <= p1_next;
    end
  end

endmodule
