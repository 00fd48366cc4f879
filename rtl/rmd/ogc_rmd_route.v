// Short-code lane routing

`include "ogc_defines.vh"

module ogc_rmd_route #(
    parameter SLOTS = 32,
    parameter ADD_W = 12
) (
    input wire clk,
    input wire rst_n,

    // Job and beat
    input wire                       job_start,
    input wire [ `OGC_SHORT_A_W-1:0] a,
    input wire [      `OGC_QM_W-1:0] qm,
    input wire [                3:0] e_tail,
    input wire                       beat_valid,
    input wire                       ready_beat,
    input wire                       beat_last,
    input wire [`OGC_AXI_DATA_W-1:0] beat_data,

    // Addend of each accumulator slot
    output wire [SLOTS*ADD_W-1:0] slot_add
);

  // The table include holds both tables, and each module reads one
  /* verilator lint_off UNUSEDPARAM */
  `include "rmd/ogc_rmd_basis.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 16;
  localparam LLR_W = `OGC_LLR_W;

  // Slots of the repetition and simplex codes, by group g and bit t
  localparam [4:0] SLOT_G0T0 = 5'd1;
  localparam [4:0] SLOT_G0T1 = 5'd2;
  localparam [4:0] SLOT_G1T0 = 5'd3;
  localparam [4:0] SLOT_G1T1 = 5'd5;
  localparam [4:0] SLOT_G2T0 = 5'd6;
  localparam [4:0] SLOT_G2T1 = 5'd7;

  // Decode the job kind
  wire       block = (a >= 4'd3);
  wire       rep = (a == 4'd1);
  wire       simplex = (a == 4'd2);
  wire       qm1 = (qm == 4'd1);
  wire       qm2 = (qm == 4'd2);
  wire       qm4 = (qm == 4'd4);
  wire       qm6 = (qm == 4'd6);
  wire       qm8 = (qm == 4'd8);

  // Count beats modulo 2, 3 and 9
  reg        parity_reg;
  reg  [1:0] third_reg;
  reg  [1:0] ninth_reg;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      parity_reg <= 1'b0;
      third_reg  <= 2'd0;
      ninth_reg  <= 2'd0;
    end else if (beat_valid && ready_beat) begin
      parity_reg <= !parity_reg;
      third_reg  <= (third_reg == 2'd2) ? 2'd0 : third_reg + 2'd1;
      if (third_reg == 2'd2) begin
        ninth_reg <= (ninth_reg == 2'd2) ? 2'd0 : ninth_reg + 2'd1;
      end
    end
  end

  // Gate the lanes by the beat and drop those at and above E
  // The block code sends beats of odd parity to positions 16 to 31, which
  // take their own copy of the lanes. The slots that A = 1 and A = 2 do not
  // use gather lanes too, and the saturation pass zeroes them.
  wire [LLR_W-1:0] lane[0:LANES-1];
  wire [LLR_W-1:0] lane_odd[0:LANES-1];
  wire [LLR_W:0] lane_1[0:LANES-1];
  wire [ADD_W-1:0] lane_x[0:LANES-1];
  wire odd = block && parity_reg;
  wire [LANES-1:0] tail_lanes = (e_tail == 4'd0) ? {LANES{1'b1}} : ({{(LANES - 1) {1'b0}}, 1'b1} << e_tail) - 1'b1;

  // Find the lanes to take from registers alone, so that the beat's valid
  // comes last on the way into the folds
  wire [LANES-1:0] kept_lanes = beat_last ? tail_lanes : {LANES{1'b1}};
  wire [LANES-1:0] even_lanes = (ready_beat && !odd) ? kept_lanes : {LANES{1'b0}};
  wire [LANES-1:0] odd_lanes = (ready_beat && odd) ? kept_lanes : {LANES{1'b0}};

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      wire [LLR_W-1:0] data = beat_data[j*LLR_W+:LLR_W];

      assign lane[j]     = (beat_valid && even_lanes[j]) ? data : {LLR_W{1'b0}};
      assign lane_odd[j] = (beat_valid && odd_lanes[j]) ? data : {LLR_W{1'b0}};
      assign lane_1[j]   = {lane[j][LLR_W-1], lane[j]};
      assign lane_x[j]   = {{(ADD_W - LLR_W) {lane[j][LLR_W-1]}}, lane[j]};
    end
  endgenerate

  // Fold lanes of one position modulo 12, 6 and 3
  wire [ 8:0] fold12[0:3];
  wire [ 9:0] fold6 [0:5];
  wire [10:0] fold3 [0:2];

  genvar r;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_fold12
      assign fold12[r] = lane_1[r] + lane_1[r+12];
    end
    for (r = 0; r < 4; r = r + 1) begin : g_fold6_low
      assign fold6[r] = {fold12[r][8], fold12[r]} + {{2{lane[r+6][LLR_W-1]}}, lane[r+6]};
    end
    for (r = 4; r < 6; r = r + 1) begin : g_fold6_high
      wire [8:0] pair = lane_1[r] + lane_1[r+6];
      assign fold6[r] = {pair[8], pair};
    end
    for (r = 0; r < 3; r = r + 1) begin : g_fold3
      assign fold3[r] = {fold6[r][9], fold6[r]} + {fold6[r+3][9], fold6[r+3]};
    end
  endgenerate

  // Fold the repetition code's two positions for QM of 1, 2, 4 and 8
  // A balanced tree keeps the 16-lane sum of QM = 1 to four adder levels.
  wire [ 8:0] rep_qm8[0:7];
  wire [ 9:0] rep_qm4[0:3];
  wire [10:0] rep_qm2[0:1];

  generate
    for (r = 0; r < 8; r = r + 1) begin : g_rep_qm8
      assign rep_qm8[r] = lane_1[r] + lane_1[r+8];
    end
    for (r = 0; r < 4; r = r + 1) begin : g_rep_qm4
      assign rep_qm4[r] = {rep_qm8[r][8], rep_qm8[r]} + {rep_qm8[r+4][8], rep_qm8[r+4]};
    end
    for (r = 0; r < 2; r = r + 1) begin : g_rep_qm2
      assign rep_qm2[r] = {rep_qm4[r][9], rep_qm4[r]} + {rep_qm4[r+2][9], rep_qm4[r+2]};
    end
  endgenerate

  wire [11:0] rep_all = {rep_qm2[0][10], rep_qm2[0]} + {rep_qm2[1][10], rep_qm2[1]};

  // Widen the folds to the addend width
  wire [ADD_W-1:0] fold12_x[0:1];
  wire [ADD_W-1:0] fold6_x[0:5];
  wire [ADD_W-1:0] fold3_x[0:2];

  generate
    for (r = 0; r < 2; r = r + 1) begin : g_fold12_x
      assign fold12_x[r] = {{(ADD_W - 9) {fold12[r][8]}}, fold12[r]};
    end
    for (r = 0; r < 6; r = r + 1) begin : g_fold6_x
      assign fold6_x[r] = {{(ADD_W - 10) {fold6[r][9]}}, fold6[r]};
    end
    for (r = 0; r < 3; r = r + 1) begin : g_fold3_x
      assign fold3_x[r] = {{(ADD_W - 11) {fold3[r][10]}}, fold3[r]};
    end
  endgenerate

  reg [ADD_W-1:0] rep_t0;
  reg [ADD_W-1:0] rep_t1;

  always @(*) begin
    case (1'b1)
      qm2: begin
        rep_t0 = {{(ADD_W - 11) {rep_qm2[0][10]}}, rep_qm2[0]};
        rep_t1 = {{(ADD_W - 11) {rep_qm2[1][10]}}, rep_qm2[1]};
      end
      qm4: begin
        rep_t0 = {{(ADD_W - 10) {rep_qm4[0][9]}}, rep_qm4[0]};
        rep_t1 = {{(ADD_W - 10) {rep_qm4[1][9]}}, rep_qm4[1]};
      end
      qm8: begin
        rep_t0 = {{(ADD_W - 9) {rep_qm8[0][8]}}, rep_qm8[0]};
        rep_t1 = {{(ADD_W - 9) {rep_qm8[1][8]}}, rep_qm8[1]};
      end
      default: begin
        rep_t0 = rep_all;
        rep_t1 = {ADD_W{1'b0}};
      end
    endcase
  end

  // Pick the lane pair of each group for QM = 6 of the simplex code
  // P = 18, so group g of beat b takes lane pair 3 g' + (b mod 3) with
  // g' = (g + b div 3) mod 3.
  reg [ADD_W-1:0] pick[0:5];

  integer t;
  always @(*) begin
    for (t = 0; t < 2; t = t + 1) begin
      case (third_reg)
        2'd1: begin
          pick[t]   = lane_x[2+t];
          pick[2+t] = lane_x[8+t];
          pick[4+t] = lane_x[14+t];
        end
        2'd2: begin
          pick[t]   = lane_x[4+t];
          pick[2+t] = lane_x[10+t];
          pick[4+t] = {ADD_W{1'b0}};
        end
        default: begin
          pick[t]   = lane_x[t];
          pick[2+t] = lane_x[6+t];
          pick[4+t] = lane_x[12+t];
        end
      endcase
    end
  end

  // Sums of each rotation index before the rotation, index 2 f + t
  reg [ADD_W-1:0] unrotated[0:5];

  always @(*) begin
    for (t = 0; t < 6; t = t + 1) begin
      unrotated[t] = {ADD_W{1'b0}};
    end
    if (simplex && qm1) begin
      unrotated[0] = fold3_x[0];
      unrotated[2] = fold3_x[2];
      unrotated[4] = fold3_x[1];
    end else if (simplex && qm4) begin
      unrotated[0] = fold12_x[0];
      unrotated[1] = fold12_x[1];
      unrotated[2] = lane_x[4];
      unrotated[3] = lane_x[5];
      unrotated[4] = lane_x[8];
      unrotated[5] = lane_x[9];
    end else if (simplex && qm8) begin
      unrotated[0] = lane_x[0];
      unrotated[1] = lane_x[1];
      unrotated[2] = lane_x[8];
      unrotated[3] = lane_x[9];
    end else if (simplex && qm6) begin
      for (t = 0; t < 6; t = t + 1) begin
        unrotated[t] = pick[t];
      end
    end else if (rep) begin
      // Bit t = 1 is rotated one group ahead so that it lands in slot (1, 1)
      unrotated[0] = fold6_x[0];
      unrotated[1] = fold6_x[5];
      unrotated[2] = fold6_x[2];
      unrotated[3] = fold6_x[1];
      unrotated[4] = fold6_x[4];
      unrotated[5] = fold6_x[3];
    end else begin
      for (t = 0; t < 6; t = t + 1) begin
        unrotated[t] = fold6_x[t];
      end
    end
  end

  // Rotate the groups by the beat count
  reg [1:0] turn;

  always @(*) begin
    if (qm4) begin
      turn = (third_reg == 2'd0) ? 2'd0 : 2'd3 - third_reg;
    end else if (simplex && qm6) begin
      turn = ninth_reg;
    end else begin
      turn = third_reg;
    end
  end

  reg [ADD_W-1:0] rotated[0:5];

  integer g;
  always @(*) begin
    for (g = 0; g < 3; g = g + 1) begin
      for (t = 0; t < 2; t = t + 1) begin
        case ((g + {30'd0, turn}) % 3)
          1: rotated[2*g+t] = unrotated[2+t];
          2: rotated[2*g+t] = unrotated[4+t];
          default: rotated[2*g+t] = unrotated[t];
        endcase
      end
    end
  end

  // Register the addends of the six slots of A = 1 and A = 2
  // The folds take most of a cycle after the beat arrives, so these slots
  // add each beat a cycle later than the block-code slots.
  wire rep_direct = rep && !qm6;
  reg [ADD_W-1:0] short_add[0:5];

  always @(posedge clk) begin
    short_add[0] <= rep_direct ? rep_t0 : rotated[0];
    short_add[1] <= rep ? {ADD_W{1'b0}} : rotated[1];
    short_add[2] <= rep ? {ADD_W{1'b0}} : rotated[2];
    short_add[3] <= rep_direct ? rep_t1 : rotated[3];
    short_add[4] <= rep ? {ADD_W{1'b0}} : rotated[4];
    short_add[5] <= rep ? {ADD_W{1'b0}} : rotated[5];
  end

  // Route each slot: the block code takes lane p mod 16 of beats with parity p div 16
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      localparam [4:0] POSITION = BASIS_POSITION[s*5+:5];
      localparam LANE = POSITION % 16;
      localparam HALF = POSITION / 16;

      wire [LLR_W-1:0] take_lane = (HALF != 0) ? lane_odd[LANE] : lane[LANE];
      wire [ADD_W-1:0] block_add = {{(ADD_W - LLR_W) {take_lane[LLR_W-1]}}, take_lane};

      if (s == SLOT_G0T0) begin : g_g0t0
        assign slot_add[s*ADD_W+:ADD_W] = block ? block_add : short_add[0];
      end else if (s == SLOT_G0T1) begin : g_g0t1
        assign slot_add[s*ADD_W+:ADD_W] = block ? block_add : short_add[1];
      end else if (s == SLOT_G1T0) begin : g_g1t0
        assign slot_add[s*ADD_W+:ADD_W] = block ? block_add : short_add[2];
      end else if (s == SLOT_G1T1) begin : g_g1t1
        assign slot_add[s*ADD_W+:ADD_W] = block ? block_add : short_add[3];
      end else if (s == SLOT_G2T0) begin : g_g2t0
        assign slot_add[s*ADD_W+:ADD_W] = block ? block_add : short_add[4];
      end else if (s == SLOT_G2T1) begin : g_g2t1
        assign slot_add[s*ADD_W+:ADD_W] = block ? block_add : short_add[5];
      end else begin : g_block
        assign slot_add[s*ADD_W+:ADD_W] = block_add;
      end
    end
  endgenerate

endmodule
