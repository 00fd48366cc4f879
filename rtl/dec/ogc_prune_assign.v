// Survivor to slot assignment

module ogc_prune_assign #(
    parameter MAX_L   = 8,
    parameter SLOT_W  = 3,
    parameter INDEX_W = $clog2(2 * MAX_L)
) (
    input  wire [        MAX_L-1:0] below_l,
    input  wire [        MAX_L-1:0] surv_valid,
    input  wire [MAX_L*INDEX_W-1:0] surv_index,
    output reg  [        MAX_L-1:0] slot_live,
    output reg  [ MAX_L*SLOT_W-1:0] slot_parent,
    output reg  [        MAX_L-1:0] slot_split,
    output reg  [  MAX_L*MAX_L-1:0] slot_source
);

  reg [MAX_L-1:0] keep;
  reg [MAX_L-1:0] split;
  reg [MAX_L-1:0] free;
  reg [MAX_L-1:0] free_rank[0:MAX_L-1];
  reg [MAX_L-1:0] split_rank[0:MAX_L-1];
  reg [MAX_L-1:0] take;
  reg [SLOT_W-1:0] child_parent;
  reg [INDEX_W-1:0] out_index;

  integer slot, out, parent;

  always @* begin
    // Decode survivors per parent
    keep  = {MAX_L{1'b0}};
    split = {MAX_L{1'b0}};
    for (out = 0; out < MAX_L; out = out + 1) begin
      out_index = surv_index[out*INDEX_W+:INDEX_W];
      for (parent = 0; parent < MAX_L; parent = parent + 1) begin
        if (surv_valid[out] && out_index[INDEX_W-1:1] == parent[INDEX_W-2:0]) begin
          if (out_index[0]) split[parent] = 1'b1;
          else keep[parent] = 1'b1;
        end
      end
    end
    free = below_l & ~keep;

    // Rank free slots and second children in ascending order
    // Keep the ranks one-hot, so that matching them on the copy-select path
    // is an AND-OR rather than an adder chain and a compare.
    free_rank[0] = {{(MAX_L - 1) {1'b0}}, 1'b1};
    split_rank[0] = {{(MAX_L - 1) {1'b0}}, 1'b1};
    for (slot = 1; slot < MAX_L; slot = slot + 1) begin
      free_rank[slot]  = free[slot-1] ? free_rank[slot-1] << 1 : free_rank[slot-1];
      split_rank[slot] = split[slot-1] ? split_rank[slot-1] << 1 : split_rank[slot-1];
    end

    // Give the n-th second child the n-th free slot
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      take = {MAX_L{1'b0}};
      child_parent = {SLOT_W{1'b0}};
      for (parent = 0; parent < MAX_L; parent = parent + 1) begin
        take[parent] = free[slot] && split[parent] && |(free_rank[slot] & split_rank[parent]);
        if (take[parent]) child_parent = child_parent | parent[SLOT_W-1:0];
      end
      slot_live[slot] = keep[slot] || (|take);
      slot_split[slot] = !keep[slot] && (|take);
      slot_parent[slot*SLOT_W+:SLOT_W] = slot_split[slot] ? child_parent : slot[SLOT_W-1:0];

      // Name the source slot one-hot, the slot itself unless it takes a child
      slot_source[slot*MAX_L+:MAX_L] = take;
      if (!slot_split[slot]) slot_source[slot*MAX_L+slot] = 1'b1;
    end
  end

endmodule
