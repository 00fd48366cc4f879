// Path pointer table

module ogc_dec_ptr #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3,
    parameter LEVELS = 9
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           init,
    input  wire                           clone,
    input  wire [       SLOT_W*MAX_L-1:0] clone_parent,
    input  wire [              MAX_L-1:0] clone_live,
    input  wire [             LEVELS-1:0] write,
    output reg  [SLOT_W*MAX_L*LEVELS-1:0] ptr_next,
    output reg  [SLOT_W*MAX_L*LEVELS-1:0] ptr_reg
);

  integer slot, src, lvl;

  // Copy the parent row on a clone, or own the level written
  always @* begin
    ptr_next = ptr_reg;
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
        if (clone && clone_live[slot]) begin
          for (src = 0; src < MAX_L; src = src + 1) begin
            if (clone_parent[slot*SLOT_W+:SLOT_W] == src[SLOT_W-1:0]) begin
              ptr_next[(slot*LEVELS+lvl)*SLOT_W+:SLOT_W] = ptr_reg[(src*LEVELS+lvl)*SLOT_W+:SLOT_W];
            end
          end
        end else if (write[lvl]) begin
          ptr_next[(slot*LEVELS+lvl)*SLOT_W+:SLOT_W] = slot[SLOT_W-1:0];
        end
      end
    end
  end

  // Point every path at its own slots at reset and at the start of a codeword
  always @(posedge clk) begin
    if (!rst_n || init) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
          ptr_reg[(slot*LEVELS+lvl)*SLOT_W+:SLOT_W] <= slot[SLOT_W-1:0];
        end
      end
    end else begin
      ptr_reg <= ptr_next;
    end
  end

endmodule
