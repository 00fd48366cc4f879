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
  reg [                  2:0] step_reg;
  reg                         wide_reg;
  reg                         clear0_reg;
  reg                         clear1_reg;

  integer slot, lane;

  // Step through the sums of a chunk, eight LLRs a cycle from the lower half
  // A chunk of up to eight LLRs adds into P0 in step 1 and into P1 in step 3, and one of
  // 16 adds its halves into P0 in steps 1 and 2 and into P1 in steps 3 and 4. The halves
  // swap after every step but the last, and the scheduler issues no node chunk in between.
  wire [2:0] last_step = wide_reg ? 3'd4 : 3'd3;
  wire stepping = (step_reg != 3'd0);
  wire step_last = (step_reg == last_step);
  wire add_p0 = (step_reg == 3'd1) || (wide_reg && step_reg == 3'd2);
  wire add_p1 = (step_reg == 3'd3) || (wide_reg && step_reg == 3'd4);

  // Swap the halves between steps, and every cycle of a rate-1 or SPC node to keep its LLRs
  wire swap = (stepping && !step_last) || hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= 3'd0;
    end else if (ex_node) begin
      step_reg <= 3'd1;
    end else if (stepping && !step_last) begin
      step_reg <= step_reg + 1'b1;
    end else begin
      step_reg <= 3'd0;
    end
    if (ex_node) begin
      wide_reg <= (ex_level >= 4'd4);
      for (lane = 0; lane < HALF; lane = lane + 1) begin
        lane_reg[lane] <= (ex_level >= 4'd3) || (lane < (1 << ex_level));
      end
    end
  end

  // Register the outputs of the operation in execute
  always @(posedge clk) begin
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

  // Add the negative or the positive lanes of the lower half
  // A negative LLR a adds |a| as its one's complement plus a carry, so that each lane
  // needs no negation.
  reg [PEN_W*MAX_L-1:0] sum_next;
  reg [      PEN_W-1:0] sum;
  reg [      LLR_W-1:0] value;
  reg                   negative;
  reg                   taken;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (add_p0) sum = clear0_reg ? {PEN_W{1'b0}} : nd_p0[slot*PEN_W+:PEN_W];
      else sum = clear1_reg ? {PEN_W{1'b0}} : nd_p1[slot*PEN_W+:PEN_W];
      for (lane = 0; lane < HALF; lane = lane + 1) begin
        value = llr_reg[(slot*LANES+lane)*LLR_W+:LLR_W];
        negative = value[LLR_W-1];
        taken = lane_reg[lane] && (negative == add_p0);
        sum = sum + {{(PEN_W - LLR_W + 1) {1'b0}},
                     (value[LLR_W-2:0] ^ {(LLR_W - 1) {negative}}) & {(LLR_W - 1) {taken}}} +
            {{(PEN_W - 1) {1'b0}}, taken && negative};
      end
      sum_next[slot*PEN_W+:PEN_W] = sum;
    end
  end

  // Restart the sums on the first chunk of a node, hold them between nodes
  always @(posedge clk) begin
    if (ex_node) begin
      clear0_reg <= ex_node_first;
      clear1_reg <= ex_node_first;
    end else begin
      if (add_p0) clear0_reg <= 1'b0;
      if (add_p1) clear1_reg <= 1'b0;
    end
    if (add_p0) nd_p0 <= sum_next;
    if (add_p1) nd_p1 <= sum_next;
  end

endmodule
