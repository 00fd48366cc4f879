// Reliability walk for code construction

`include "ogc_defines.vh"

module ogc_froz_walk (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [  `OGC_K_W-1:0] set_size,
    input  wire [  `OGC_K_W-1:0] data_size,
    output wire [           5:0] seq_row,
    input  wire [         159:0] seq_data,
    input  wire [          15:0] seq_elig,
    output reg                   done,
    output reg                   thr_found,
    output reg  [`OGC_POS_W-1:0] thr_rank,
    output reg  [`OGC_POS_W-1:0] last_pos,
    output reg                   last_found,
    output reg  [`OGC_POS_W-1:0] second_pos,
    output reg                   second_found,
    output reg  [`OGC_POS_W-1:0] third_pos,
    output reg                   third_found,
    output reg  [`OGC_POS_W-1:0] light_pos,
    output reg                   light_found
);

  localparam [5:0] LAST_ROW = 6'd63;
  localparam LANES = 16;
  localparam PW = `OGC_POS_W;
  localparam CW = 12;

  // Row issue, most reliable row first
  reg       issue_reg;
  reg [5:0] row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg <= 1'b0;
      row_reg   <= 6'd0;
    end else if (start) begin
      issue_reg <= 1'b1;
      row_reg   <= LAST_ROW;
    end else if (issue_reg) begin
      row_reg <= row_reg - 1'b1;
      if (row_reg == 6'd0) begin
        issue_reg <= 1'b0;
      end
    end
  end

  assign seq_row = row_reg;

  // Stage 2: ROM row and the eligibility of its entries
  reg                    s2_valid_reg;
  reg                    s2_last_reg;
  reg     [         5:0] s2_row_reg;
  reg     [LANES*PW-1:0] s2_pos_reg;
  integer                lane_index;
  reg     [   LANES-1:0] s2_elig_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_last_reg  <= 1'b0;
    end else begin
      s2_valid_reg <= issue_reg;
      s2_last_reg  <= issue_reg && (row_reg == 6'd0);
    end
  end

  always @(posedge clk) begin
    s2_row_reg  <= row_reg;
    s2_pos_reg  <= seq_data;
    s2_elig_reg <= seq_elig;
  end

  // Running count within the row, most reliable lane first
  reg [LANES*5-1:0] s2_prefix;
  reg [        4:0] prefix_acc;
  always @(*) begin
    prefix_acc = 5'd0;
    for (lane_index = LANES - 1; lane_index >= 0; lane_index = lane_index - 1) begin
      prefix_acc = prefix_acc + {4'd0, s2_elig_reg[lane_index]};
      s2_prefix[lane_index*5+:5] = prefix_acc;
    end
  end

  // Stage 3: compare with the pick counts
  reg                s3_valid_reg;
  reg                s3_last_reg;
  reg [         5:0] s3_row_reg;
  reg [LANES*PW-1:0] s3_pos_reg;
  reg [   LANES-1:0] s3_elig_reg;
  reg [ LANES*5-1:0] s3_prefix_reg;
  reg [      CW-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_last_reg  <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
      s3_last_reg  <= s2_last_reg;
    end
  end

  always @(posedge clk) begin
    s3_row_reg    <= s2_row_reg;
    s3_pos_reg    <= s2_pos_reg;
    s3_elig_reg   <= s2_elig_reg;
    s3_prefix_reg <= s2_prefix;
  end

  // Count of eligible entries in the rows before the one in stage 3
  always @(posedge clk) begin
    if (!rst_n || start) begin
      count_reg <= {CW{1'b0}};
    end else if (s3_valid_reg) begin
      count_reg <= count_reg + {{(CW - 5) {1'b0}}, s3_prefix_reg[4:0]};
    end
  end

  // Find the entries whose cumulative count hits the last three picks
  wire signed [   CW-1:0] remain_set = $signed({1'b0, set_size}) - $signed(count_reg);
  wire signed [   CW-1:0] remain_data = $signed({1'b0, data_size}) - $signed(count_reg);

  reg         [LANES-1:0] hit_last;
  reg         [LANES-1:0] hit_second;
  reg         [LANES-1:0] hit_third;
  reg         [LANES-1:0] candidate;
  reg         [   PW-1:0] last_pos_row;
  reg         [   PW-1:0] second_pos_row;
  reg         [   PW-1:0] third_pos_row;
  reg         [      3:0] last_lane_row;

  always @(*) begin
    last_pos_row   = {PW{1'b0}};
    second_pos_row = {PW{1'b0}};
    third_pos_row  = {PW{1'b0}};
    last_lane_row  = 4'd0;
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      hit_last[lane_index] = s3_elig_reg[lane_index] &&
          ($signed({7'd0, s3_prefix_reg[lane_index*5+:5]}) == remain_set);
      hit_second[lane_index] = s3_elig_reg[lane_index] &&
          ($signed({7'd0, s3_prefix_reg[lane_index*5+:5]}) == remain_set - 1);
      hit_third[lane_index] = s3_elig_reg[lane_index] &&
          ($signed({7'd0, s3_prefix_reg[lane_index*5+:5]}) == remain_set - 2);
      candidate[lane_index] = s3_elig_reg[lane_index] &&
          ($signed({7'd0, s3_prefix_reg[lane_index*5+:5]}) <= remain_data);
      last_pos_row = last_pos_row | (s3_pos_reg[lane_index*PW+:PW] & {PW{hit_last[lane_index]}});
      second_pos_row = second_pos_row |
          (s3_pos_reg[lane_index*PW+:PW] & {PW{hit_second[lane_index]}});
      third_pos_row = third_pos_row | (s3_pos_reg[lane_index*PW+:PW] & {PW{hit_third[lane_index]}});
      last_lane_row = last_lane_row | (lane_index[3:0] & {4{hit_last[lane_index]}});
    end
  end

  // Row weight 2^popcount, compared by its exponent
  reg [LANES*4-1:0] s3_weight;
  integer bit_index;
  always @(*) begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      s3_weight[lane_index*4+:4] = 4'd0;
      for (bit_index = 0; bit_index < PW; bit_index = bit_index + 1) begin
        s3_weight[lane_index*4+:4] = s3_weight[lane_index*4+:4] +
                                     {3'd0, s3_pos_reg[lane_index*PW+bit_index]};
      end
    end
  end

  // Minimum row weight among the candidates, most reliable on a tie
  wire          node_valid [0:2*LANES-2];
  wire [   3:0] node_weight[0:2*LANES-2];
  wire [PW-1:0] node_pos   [0:2*LANES-2];

  genvar node;
  generate
    for (node = 0; node < LANES; node = node + 1) begin : g_leaf
      assign node_valid[LANES-1+node]  = candidate[node];
      assign node_weight[LANES-1+node] = s3_weight[node*4+:4];
      assign node_pos[LANES-1+node]    = s3_pos_reg[node*PW+:PW];
    end
    for (node = 0; node < LANES - 1; node = node + 1) begin : g_node
      wire take_high = node_valid[2*node+2] &&
                       (!node_valid[2*node+1] || (node_weight[2*node+2] <= node_weight[2*node+1]));
      assign node_valid[node]  = node_valid[2*node+1] || node_valid[2*node+2];
      assign node_weight[node] = take_high ? node_weight[2*node+2] : node_weight[2*node+1];
      assign node_pos[node]    = take_high ? node_pos[2*node+2] : node_pos[2*node+1];
    end
  endgenerate

  // Stage 4: row results
  reg          s4_valid_reg;
  reg          s4_last_reg;
  reg          s4_hit_last_reg;
  reg          s4_hit_second_reg;
  reg          s4_hit_third_reg;
  reg [PW-1:0] s4_last_pos_reg;
  reg [PW-1:0] s4_second_pos_reg;
  reg [PW-1:0] s4_third_pos_reg;
  reg [PW-1:0] s4_rank_reg;
  reg          s4_light_valid_reg;
  reg [   3:0] s4_light_weight_reg;
  reg [PW-1:0] s4_light_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
      s4_last_reg  <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
      s4_last_reg  <= s3_last_reg;
    end
  end

  always @(posedge clk) begin
    s4_hit_last_reg     <= s3_valid_reg && (|hit_last);
    s4_hit_second_reg   <= s3_valid_reg && (|hit_second);
    s4_hit_third_reg    <= s3_valid_reg && (|hit_third);
    s4_last_pos_reg     <= last_pos_row;
    s4_second_pos_reg   <= second_pos_row;
    s4_third_pos_reg    <= third_pos_row;
    s4_rank_reg         <= {s3_row_reg, last_lane_row};
    s4_light_valid_reg  <= s3_valid_reg && node_valid[0];
    s4_light_weight_reg <= node_weight[0];
    s4_light_pos_reg    <= node_pos[0];
  end

  // Stage 5: merge into the request's results
  reg [3:0] light_weight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done         <= 1'b0;
      thr_found    <= 1'b0;
      last_found   <= 1'b0;
      second_found <= 1'b0;
      third_found  <= 1'b0;
      light_found  <= 1'b0;
    end else if (start) begin
      done         <= 1'b0;
      thr_found    <= 1'b0;
      last_found   <= 1'b0;
      second_found <= 1'b0;
      third_found  <= 1'b0;
      light_found  <= 1'b0;
    end else begin
      done <= s4_valid_reg && s4_last_reg;
      if (s4_hit_last_reg) begin
        thr_found  <= 1'b1;
        last_found <= 1'b1;
      end
      if (s4_hit_second_reg) begin
        second_found <= 1'b1;
      end
      if (s4_hit_third_reg) begin
        third_found <= 1'b1;
      end
      if (s4_light_valid_reg) begin
        light_found <= 1'b1;
      end
    end
  end

  // Earlier rows are more reliable, so a later row wins only on a lighter weight
  always @(posedge clk) begin
    if (start) begin
      thr_rank         <= {PW{1'b0}};
      last_pos         <= {PW{1'b1}};
      second_pos       <= {PW{1'b1}};
      third_pos        <= {PW{1'b1}};
      light_pos        <= {PW{1'b1}};
      light_weight_reg <= 4'hf;
    end else begin
      if (s4_hit_last_reg) begin
        thr_rank <= s4_rank_reg;
        last_pos <= s4_last_pos_reg;
      end
      if (s4_hit_second_reg) begin
        second_pos <= s4_second_pos_reg;
      end
      if (s4_hit_third_reg) begin
        third_pos <= s4_third_pos_reg;
      end
      if (s4_light_valid_reg && (!light_found || (s4_light_weight_reg < light_weight_reg))) begin
        light_pos        <= s4_light_pos_reg;
        light_weight_reg <= s4_light_weight_reg;
      end
    end
  end

endmodule
