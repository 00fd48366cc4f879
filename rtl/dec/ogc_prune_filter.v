// Top-L candidate filter

`include "ogc_defines.vh"

module ogc_prune_filter #(
    parameter MAX_L   = 8,
    parameter INDEX_W = $clog2(2 * MAX_L),
    parameter RANK_W  = 1 + `OGC_PM_W,
    parameter KEY_W   = RANK_W + INDEX_W
) (
    input  wire                      clk,
    input  wire [2*MAX_L*RANK_W-1:0] cand_rank,
    input  wire [         MAX_L-1:0] below_l,
    output wire [   MAX_L*KEY_W-1:0] surv_key
);

  localparam POSITIONS = 2 * MAX_L;
  localparam LOG_POS = $clog2(POSITIONS);
  localparam LAYERS = (LOG_POS - 1) * LOG_POS / 2;
  localparam FIRST_STAGE = (LAYERS + 1) / 2;

  // Find the block size of layer n
  // The loop has no entry for the final layer, so that layer keeps a block wider than
  // the network and orders every pair the same way.
  function integer layer_block;
    input integer n;
    integer block_log, distance_log, count;
    begin
      layer_block = 2 * POSITIONS;
      count = 0;
      for (block_log = 2; block_log < LOG_POS; block_log = block_log + 1) begin
        for (distance_log = block_log - 1; distance_log >= 0; distance_log = distance_log - 1) begin
          if (count == n) layer_block = 1 << block_log;
          count = count + 1;
        end
      end
    end
  endfunction

  // Find the compare distance of layer n
  function integer layer_distance;
    input integer n;
    integer block_log, distance_log, count;
    begin
      layer_distance = MAX_L;
      count = 0;
      for (block_log = 2; block_log < LOG_POS; block_log = block_log + 1) begin
        for (distance_log = block_log - 1; distance_log >= 0; distance_log = distance_log - 1) begin
          if (count == n) layer_distance = 1 << distance_log;
          count = count + 1;
        end
      end
    end
  endfunction

  wire [POSITIONS*KEY_W-1:0] wired_key;
  wire [POSITIONS*KEY_W-1:0] layer_in      [0:LAYERS-1];
  wire [POSITIONS*KEY_W-1:0] layer_out     [0:LAYERS-1];
  // The final layer's upper half is the discarded maxima
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POSITIONS*KEY_W-1:0] last_key;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [POSITIONS*KEY_W-1:0] mid_key_reg;
  reg  [    MAX_L*KEY_W-1:0] surv_key_reg;
  reg  [    MAX_L*KEY_W-1:0] surv_key_next;

  genvar p, n;
  generate
    // Wire the first layer, pairs of odd paths descending
    for (p = 0; p < MAX_L; p = p + 1) begin : g_wire
      localparam [INDEX_W-1:0] AGREE = 2 * p;
      localparam [INDEX_W-1:0] DISAGREE = 2 * p + 1;
      localparam LOW = (p % 2 == 0) ? 2 * p : 2 * p + 1;
      localparam HIGH = (p % 2 == 0) ? 2 * p + 1 : 2 * p;
      assign wired_key[LOW*KEY_W+:KEY_W]  = {cand_rank[2*p*RANK_W+:RANK_W], AGREE};
      assign wired_key[HIGH*KEY_W+:KEY_W] = {cand_rank[(2*p+1)*RANK_W+:RANK_W], DISAGREE};
    end

    // Chain the compare layers, one register in the middle
    for (n = 0; n < LAYERS; n = n + 1) begin : g_layer
      if (n == 0) begin : g_first
        assign layer_in[n] = wired_key;
      end else if (n == FIRST_STAGE) begin : g_staged
        assign layer_in[n] = mid_key_reg;
      end else begin : g_chained
        assign layer_in[n] = layer_out[n-1];
      end

      ogc_prune_layer #(
          .POSITIONS(POSITIONS),
          .INDEX_W  (INDEX_W),
          .KEY_W    (KEY_W),
          .BLOCK    (layer_block(n)),
          .DISTANCE (layer_distance(n))
      ) u_layer (
          .in_key (layer_in[n]),
          .out_key(layer_out[n])
      );
    end
  endgenerate

  assign last_key = layer_out[LAYERS-1];

  // Drop the outputs at and past the run-time L
  // The mask is applied here rather than in the slot assignment, because the
  // L mask fans out to every survivor compare there and was the worst path.
  integer out;
  always @* begin
    surv_key_next = last_key[MAX_L*KEY_W-1:0];
    for (out = 0; out < MAX_L; out = out + 1) begin
      if (!below_l[out]) surv_key_next[out*KEY_W+KEY_W-1] = 1'b1;
    end
  end

  always @(posedge clk) begin
    mid_key_reg  <= layer_out[FIRST_STAGE-1];
    surv_key_reg <= surv_key_next;
  end

  assign surv_key = surv_key_reg;

endmodule
