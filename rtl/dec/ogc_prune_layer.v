// Compare-exchange layer of the filter

module ogc_prune_layer #(
    parameter POSITIONS = 16,
    parameter INDEX_W   = 4,
    parameter KEY_W     = 17,
    parameter BLOCK     = 4,
    parameter DISTANCE  = 2
) (
    input  wire [POSITIONS*KEY_W-1:0] in_key,
    output wire [POSITIONS*KEY_W-1:0] out_key
);

  localparam RANK_W = KEY_W - INDEX_W;

  genvar i;
  generate
    for (i = 0; i < POSITIONS; i = i + 1) begin : g_pos
      if ((i & DISTANCE) == 0) begin : g_pair
        wire [KEY_W-1:0] low_key = in_key[i*KEY_W+:KEY_W];
        wire [KEY_W-1:0] high_key = in_key[(i+DISTANCE)*KEY_W+:KEY_W];

        wire [RANK_W-1:0] low_rank = low_key[KEY_W-1:INDEX_W];
        wire [RANK_W-1:0] high_rank = high_key[KEY_W-1:INDEX_W];

        // Compare metric and index in parallel
        wire rank_less = low_rank < high_rank;
        wire rank_equal = low_rank == high_rank;
        wire index_less = low_key[INDEX_W-1:0] < high_key[INDEX_W-1:0];
        wire low_first = rank_less | (rank_equal & index_less);

        // Order the pair by the block direction
        wire swap = ((i & BLOCK) == 0) ? !low_first : low_first;

        assign out_key[i*KEY_W+:KEY_W] = swap ? high_key : low_key;
        assign out_key[(i+DISTANCE)*KEY_W+:KEY_W] = swap ? low_key : high_key;
      end
    end
  endgenerate

endmodule
