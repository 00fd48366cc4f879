// Short-code correlation search

`include "ogc_defines.vh"

module ogc_rmd_search #(
    parameter HEADS  = 4,
    parameter CORR_W = `OGC_SHORT_CORR_W
) (
    input wire clk,

    // Job and decision progress
    input wire [`OGC_SHORT_A_W-1:0] a,
    input wire                      begin_search,
    input wire [               8:0] count,

    // Correlations of one transform row, registered here
    input wire [HEADS*CORR_W-1:0] corr,

    // Decision
    output wire [  CORR_W-1:0] best_corr,
    output wire [  CORR_W-1:0] best_margin,
    output wire [`OGC_A_W-1:0] best_value
);

  localparam [CORR_W-1:0] NONE = {1'b1, {(CORR_W - 1) {1'b0}}};
  localparam [8:0] ROW_DELAY = 9'd10;

  // Rank the row that the transform gives now, by the correlation itself
  // for A <= 2 and by its magnitude otherwise, and mark its payloads
  wire [8:0] row_now = count - ROW_DELAY + 9'd1;
  wire started = (count >= ROW_DELAY - 9'd1);
  wire [5:0] passes = (a >= 4'd6) ? (6'd1 << (a - 4'd6)) : 6'd1;
  wire live = started && (row_now[8:3] < passes);
  wire [3:0] rows_used = (a >= 4'd6) ? 4'd8 : (a <= 4'd3) ? 4'd1 : (4'd1 << (a - 4'd3));
  wire [3:0] lanes_used = (a == 4'd1) ? 4'b0011 : 4'b1111;
  wire row_used = live && ({1'b0, row_now[2:0]} < rows_used);
  wire signed_keys = (a <= 4'd2);

  reg [CORR_W-1:0] key[0:HEADS-1];
  reg [HEADS-1:0] negative_reg;
  reg [7:0] row_reg;

  integer h;
  always @(posedge clk) begin
    for (h = 0; h < HEADS; h = h + 1) begin
      negative_reg[h] <= corr[h*CORR_W+CORR_W-1];
      if (!row_used || !lanes_used[h]) begin
        key[h] <= NONE;
      end else if (!signed_keys && corr[h*CORR_W+CORR_W-1]) begin
        key[h] <= -corr[h*CORR_W+:CORR_W];
      end else begin
        key[h] <= corr[h*CORR_W+:CORR_W];
      end
    end
    row_reg <= row_now[7:0];
  end

  // Keep the first largest and the runner-up of the row
  wire high_b0 = $signed(key[1]) > $signed(key[0]);
  wire [CORR_W-1:0] top0 = high_b0 ? key[1] : key[0];
  wire [CORR_W-1:0] low0 = high_b0 ? key[0] : key[1];
  wire high_b1 = $signed(key[3]) > $signed(key[2]);
  wire [CORR_W-1:0] top1 = high_b1 ? key[3] : key[2];
  wire [CORR_W-1:0] low1 = high_b1 ? key[2] : key[3];

  wire later = $signed(top1) > $signed(top0);
  wire [CORR_W-1:0] row_top = later ? top1 : top0;
  wire [CORR_W-1:0] rest_a = later ? top0 : low0;
  wire [CORR_W-1:0] rest_b = later ? low1 : top1;
  wire [CORR_W-1:0] row_next = ($signed(rest_b) > $signed(rest_a)) ? rest_b : rest_a;
  wire [1:0] row_lane = later ? {1'b1, high_b1} : {1'b0, high_b0};
  wire row_negative = negative_reg[row_lane];

  // Merge the row into the running best and runner-up
  // Rows come in increasing payload value, so a strict comparison keeps
  // the lowest value of a tie.
  reg [CORR_W-1:0] best_reg;
  reg [CORR_W-1:0] next_reg;
  reg [`OGC_A_W-1:0] value_reg;

  wire row_wins = $signed(row_top) > $signed(best_reg);
  wire [CORR_W-1:0] beaten = row_wins ? best_reg : next_reg;
  wire [CORR_W-1:0] contender = row_wins ? row_next : row_top;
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
      next_reg <= ($signed(contender) > $signed(beaten)) ? contender : beaten;
    end
  end

  assign best_corr   = best_reg;
  assign best_margin = best_reg - next_reg;
  assign best_value  = value_reg;

endmodule
