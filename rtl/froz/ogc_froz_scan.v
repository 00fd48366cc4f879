// Row scan for code construction

`include "ogc_defines.vh"

module ogc_froz_scan #(
    parameter LANES  = 16,
    parameter RANK_W = `OGC_POS_W,
    parameter LANE_W = $clog2(LANES),
    parameter ROW_W  = RANK_W - LANE_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [       ROW_W-1:0] last_row,
    input  wire [      RANK_W-1:0] cand,
    input  wire [      RANK_W-1:0] high_mask,
    input  wire [    RANK_W/2-1:0] digit_sel,
    input  wire                    use_weight,
    input  wire [             3:0] weight,
    input  wire                    mask_pass,
    input  wire                    pc_valid,
    input  wire [    3*RANK_W-1:0] pc_pos,
    output wire [       ROW_W-1:0] row,
    input  wire [LANES*RANK_W-1:0] rank_data,
    input  wire [       LANES-1:0] elig,
    output wire                    pass_done,
    output wire [    3*RANK_W+2:0] count,
    output wire [             3:0] weight_min,
    output wire                    equal_valid,
    output wire [      RANK_W-1:0] equal_pos,
    output reg                     word_valid,
    output reg  [             4:0] word_addr,
    output reg  [            31:0] word_data,
    output reg  [             1:0] word_flags
);

  localparam WORD_ROWS_W = 5 - LANE_W;
  localparam WEIGHT_N = RANK_W + 1;

  // Count the ones of a row or lane number
  function [3:0] ones;
    input [RANK_W-1:0] value;
    integer bit_index;
    begin
      ones = 4'd0;
      for (bit_index = 0; bit_index < RANK_W; bit_index = bit_index + 1) begin
        ones = ones + {3'd0, value[bit_index]};
      end
    end
  endfunction

  // Issue the rows
  reg             issue_reg;
  reg [ROW_W-1:0] row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg <= 1'b0;
      row_reg   <= {ROW_W{1'b0}};
    end else if (start) begin
      issue_reg <= 1'b1;
      row_reg   <= {ROW_W{1'b0}};
    end else if (issue_reg) begin
      row_reg <= row_reg + 1'b1;
      if (row_reg == last_row) begin
        issue_reg <= 1'b0;
      end
    end
  end

  assign row = row_reg;

  // Match the Hamming weight of each lane against the light pick's weight
  localparam ONES_N = LANE_W + 1;

  wire    [ 3:0] row_ones = ones({{LANE_W{1'b0}}, row_reg});
  wire    [ 3:0] weight_gap = weight - row_ones;
  reg     [15:0] gap_match;
  integer        lane_ones;

  always @(*) begin
    for (lane_ones = 0; lane_ones < 16; lane_ones = lane_ones + 1) begin
      gap_match[lane_ones] = (weight_gap == lane_ones[3:0]);
    end
  end

  // Compare each lane's rank with the candidate and its next base-4 digit
  reg     [        3:0] lane_weight;
  reg     [  LANES-1:0] lane_qualified;
  reg     [  LANES-1:0] lane_equal;
  reg     [3*LANES-1:0] lane_hit;
  reg     [ RANK_W-1:0] rank;
  reg                   above;
  reg                   matched;
  reg     [        1:0] digit;
  integer               lane;
  integer               digit_index;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_weight = ones(lane[RANK_W-1:0]);
      lane_qualified[lane] = elig[lane] && (!use_weight || gap_match[lane_weight]);
      rank = rank_data[lane*RANK_W+:RANK_W];
      above = ((rank & high_mask) > cand);
      matched = ((rank & high_mask) == cand);

      // Take the digit under search, or 3 outside a search so that every hit is rank >= cand
      digit = (digit_sel == {(RANK_W / 2) {1'b0}}) ? 2'b11 : 2'b00;
      for (digit_index = 0; digit_index < RANK_W / 2; digit_index = digit_index + 1) begin
        digit = digit | (rank[2*digit_index+:2] & {2{digit_sel[digit_index]}});
      end

      lane_equal[lane] = lane_qualified[lane] && matched;
      lane_hit[lane] = lane_qualified[lane] && (above || (matched && (digit != 2'b00)));
      lane_hit[LANES+lane] = lane_qualified[lane] && (above || (matched && digit[1]));
      lane_hit[2*LANES+lane] = lane_qualified[lane] && (above || (matched && (&digit)));
    end
  end

  // Count the hits of digits 2 and 3 ahead of stage 1
  reg     [LANE_W:0] lane_count  [1:2];
  integer            level_index;

  always @(*) begin
    for (level_index = 1; level_index < 3; level_index = level_index + 1) begin
      lane_count[level_index] = {(LANE_W + 1) {1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_count[level_index] = lane_count[level_index] +
            {{LANE_W{1'b0}}, lane_hit[level_index*LANES+lane]};
      end
    end
  end

  // Register the lane results in stage 1
  reg             s1_valid_reg;
  reg             s1_last_reg;
  reg [ROW_W-1:0] s1_row_reg;
  reg [LANES-1:0] s1_hit_reg;
  reg [LANES-1:0] s1_equal_reg;
  reg [ LANE_W:0] s1_count_reg [1:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_last_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= issue_reg;
      s1_last_reg  <= issue_reg && (row_reg == last_row);
    end
  end

  always @(posedge clk) begin
    s1_row_reg      <= row_reg;
    s1_hit_reg      <= lane_hit[LANES-1:0];
    s1_equal_reg    <= lane_equal;
    s1_count_reg[1] <= lane_count[1];
    s1_count_reg[2] <= lane_count[2];
  end

  assign pass_done = s1_valid_reg && s1_last_reg;

  // Count hits of the pass for digits 1, 2 and 3
  reg [RANK_W:0] count_reg[0:2];
  reg [LANE_W:0] row_count[0:2];

  always @(*) begin
    row_count[0] = {(LANE_W + 1) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      row_count[0] = row_count[0] + {{LANE_W{1'b0}}, s1_hit_reg[lane]};
    end
    row_count[1] = s1_count_reg[1];
    row_count[2] = s1_count_reg[2];
  end

  genvar level_count;
  generate
    for (level_count = 0; level_count < 3; level_count = level_count + 1) begin : g_count
      assign count[level_count*(RANK_W+1)+:RANK_W+1] = count_reg[level_count] +
          {{(RANK_W - LANE_W) {1'b0}}, row_count[level_count]};

      always @(posedge clk) begin
        if (start) begin
          count_reg[level_count] <= {(RANK_W + 1) {1'b0}};
        end else if (s1_valid_reg) begin
          count_reg[level_count] <= count[level_count*(RANK_W+1)+:RANK_W+1];
        end
      end
    end
  endgenerate

  // Report the index of the lane equal to the candidate
  reg [LANE_W-1:0] equal_lane;

  always @(*) begin
    equal_lane = {LANE_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      equal_lane = equal_lane | (lane[LANE_W-1:0] & {LANE_W{s1_equal_reg[lane]}});
    end
  end

  assign equal_valid = s1_valid_reg && (|s1_equal_reg);
  assign equal_pos   = {s1_row_reg, equal_lane};

  // Collect the Hamming weights of the hits
  wire [         3:0] s1_row_ones = ones({{LANE_W{1'b0}}, s1_row_reg});
  reg  [WEIGHT_N-1:0] weight_seen_reg;
  reg  [WEIGHT_N-1:0] weight_seen;

  reg  [  ONES_N-1:0] ones_seen;

  always @(*) begin
    ones_seen = {ONES_N{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ones_seen = ones_seen |
          ({{(ONES_N - 1) {1'b0}}, s1_valid_reg && s1_hit_reg[lane]} << ones(lane[RANK_W-1:0]));
    end
    weight_seen = weight_seen_reg;
    for (lane_ones = 0; lane_ones < ONES_N; lane_ones = lane_ones + 1) begin
      if (ones_seen[lane_ones]) begin
        weight_seen = weight_seen | (({{(WEIGHT_N - 1) {1'b0}}, 1'b1} << s1_row_ones) << lane_ones);
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      weight_seen_reg <= {WEIGHT_N{1'b0}};
    end else begin
      weight_seen_reg <= weight_seen;
    end
  end

  // Find the lightest weight seen, including the row in stage 1
  reg [3:0] lightest;
  integer weight_index;

  always @(*) begin
    lightest = 4'd0;
    for (weight_index = WEIGHT_N - 1; weight_index >= 0; weight_index = weight_index - 1) begin
      if (weight_seen[weight_index]) begin
        lightest = weight_index[3:0];
      end
    end
  end

  assign weight_min = lightest;

  // Find the parity-check lanes of the row
  reg     [LANES-1:0] pc_lane;
  integer             pick;

  always @(*) begin
    pc_lane = {LANES{1'b0}};
    for (pick = 0; pick < 3; pick = pick + 1) begin
      if (pc_valid && (pc_pos[pick*RANK_W+LANE_W+:ROW_W] == s1_row_reg)) begin
        pc_lane = pc_lane | ({{(LANES - 1) {1'b0}}, 1'b1} << pc_pos[pick*RANK_W+:LANE_W]);
      end
    end
  end

  // Assemble mask words from consecutive rows
  // The mask bits are the hits that are not parity-check leaves.
  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= mask_pass && s1_valid_reg && (&s1_row_reg[WORD_ROWS_W-1:0]);
    end
  end

  // Shift every cycle, because the rows of one word always leave stage 1 back to back
  wire [LANES-1:0] row_bits = s1_hit_reg & ~pc_lane;
  wire             rest_zero = ~|word_data[31:LANES];

  always @(posedge clk) begin
    word_data <= {row_bits, word_data[31:LANES]};
    word_addr <= s1_row_reg[ROW_W-1:WORD_ROWS_W];
  end

  // Flag the word with its last row
  always @(posedge clk) begin
    word_flags[`OGC_MASK_FLAG_ZERO] <= rest_zero && ~|row_bits;
    word_flags[`OGC_MASK_FLAG_LAST] <= rest_zero && (row_bits == {1'b1, {(LANES - 1) {1'b0}}});
  end

endmodule
