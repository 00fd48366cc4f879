// Short-code correlation search

`include "ogc_defines.vh"

module ogc_rmd_search #(
    parameter HEADS  = 4,
    parameter CORR_W = `OGC_SHORT_CORR_W
) (
    input wire clk,

    // Job and the row that the transform gives now
    input wire [`OGC_SHORT_A_W-1:0] a,
    input wire                      begin_search,
    input wire                      row_used,
    input wire [               7:0] row_index,

    // Correlations of one transform row, registered here
    input wire [HEADS*CORR_W-1:0] corr,

    // Decision
    output wire [  CORR_W-1:0] best_corr,
    output wire [  CORR_W-1:0] best_margin,
    output wire [`OGC_A_W-1:0] best_value
);

  // Rank keys, unsigned
  // A key is the correlation plus 512 for A <= 2 and its magnitude
  // otherwise, so that 0 ranks no higher than any payload and marks a lane
  // without one. The correlation of the best payload is never negative.
  localparam KEY_W = CORR_W - 1;
  localparam [KEY_W-1:0] NONE = {KEY_W{1'b0}};

  // Rank the row that the transform gives now and mark its payloads
  wire [3:0] lanes_used = (a == 4'd1) ? 4'b0011 : 4'b1111;
  wire signed_keys = (a <= 4'd2);

  reg [KEY_W-1:0] key[0:HEADS-1];
  reg [HEADS-1:0] negative_reg;
  reg [7:0] row_reg;

  integer h;
  always @(posedge clk) begin
    for (h = 0; h < HEADS; h = h + 1) begin
      negative_reg[h] <= corr[h*CORR_W+CORR_W-1];
      if (!row_used || !lanes_used[h]) begin
        key[h] <= NONE;
      end else if (signed_keys) begin
        key[h] <= {!corr[h*CORR_W+KEY_W-1], corr[h*CORR_W+:KEY_W-1]};
      end else if (corr[h*CORR_W+CORR_W-1]) begin
        key[h] <= -corr[h*CORR_W+:KEY_W];
      end else begin
        key[h] <= corr[h*CORR_W+:KEY_W];
      end
    end
    row_reg <= row_index;
  end

  // Keep the first largest and the runner-up of the row
  wire high_b0 = key[1] > key[0];
  wire [KEY_W-1:0] top0 = high_b0 ? key[1] : key[0];
  wire [KEY_W-1:0] low0 = high_b0 ? key[0] : key[1];
  wire high_b1 = key[3] > key[2];
  wire [KEY_W-1:0] top1 = high_b1 ? key[3] : key[2];
  wire [KEY_W-1:0] low1 = high_b1 ? key[2] : key[3];

  wire later = top1 > top0;
  wire [KEY_W-1:0] row_top = later ? top1 : top0;
  wire [KEY_W-1:0] rest_a = later ? top0 : low0;
  wire [KEY_W-1:0] rest_b = later ? low1 : top1;
  wire [KEY_W-1:0] row_next = (rest_b > rest_a) ? rest_b : rest_a;
  wire [1:0] row_lane = later ? {1'b1, high_b1} : {1'b0, high_b0};
  wire row_negative = negative_reg[row_lane];

  // Merge the row into the running best and runner-up
  // Rows come in increasing payload value, so a strict comparison keeps
  // the lowest value of a tie.
  reg [KEY_W-1:0] best_reg;
  reg [KEY_W-1:0] next_reg;
  reg [`OGC_A_W-1:0] value_reg;

  wire row_wins = row_top > best_reg;
  wire [KEY_W-1:0] beaten = row_wins ? best_reg : next_reg;
  wire [KEY_W-1:0] contender = row_wins ? row_next : row_top;
  wire [`OGC_A_W-1:0] row_value = signed_keys ? {{(`OGC_A_W - 2) {1'b0}}, row_lane} :
                                                {row_reg, row_lane, row_negative};

  always @(posedge clk) begin
    if (begin_search) begin
      best_reg  <= NONE;
      next_reg  <= NONE;
      value_reg <= {`OGC_A_W{1'b0}};
    end else begin
      if (row_wins) begin
        best_reg  <= row_top;
        value_reg <= row_value;
      end
      next_reg <= (contender > beaten) ? contender : beaten;
    end
  end

  // Take the offset off a correlation of A <= 2
  assign best_corr   = {1'b0, best_reg[KEY_W-1] && !signed_keys, best_reg[KEY_W-2:0]};
  assign best_margin = {1'b0, best_reg - next_reg};
  assign best_value  = value_reg;

endmodule
