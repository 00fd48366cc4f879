// Eager copy of every path's levels beside a lazy pointer table

module ogc_ptr_shadow #(
    parameter MAX_L  = 4,
    parameter LEVELS = 9,
    parameter DATA_W = 2,
    parameter SLOT_W = $clog2(MAX_L)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          init,
    input  wire                          clone,
    input  wire [       SLOT_W*MAX_L-1:0] clone_parent,
    input  wire [              MAX_L-1:0] clone_live,
    input  wire [             LEVELS-1:0] write,
    input  wire [       DATA_W*MAX_L-1:0] write_data,
    input  wire [SLOT_W*MAX_L*LEVELS-1:0] ptr_reg,
    output reg  [(1<<SLOT_W)*LEVELS*DATA_W-1:0] mem_reg,
    output reg  [ MAX_L*LEVELS*DATA_W-1:0] own_reg,
    output reg  [        MAX_L*LEVELS-1:0] known_reg,
    output reg  [               MAX_L-1:0] live_reg,
    output reg                             fresh
);

  integer p, t;
  reg [SLOT_W-1:0] parent;
  reg [SLOT_W-1:0] slot;

  // Clone only live parents among the paths
  always @* begin
    if (clone) begin
      for (p = 0; p < MAX_L; p = p + 1) begin
        if (clone_live[p]) begin
          assume (clone_parent[p*SLOT_W+:SLOT_W] < MAX_L);
          assume (live_reg[clone_parent[p*SLOT_W+:SLOT_W]]);
        end
      end
    end
  end

  // Keep an eager copy per path beside the lazy table
  always @(posedge clk) begin
    if (!rst_n || init) begin
      live_reg  <= {{(MAX_L - 1) {1'b0}}, 1'b1};
      known_reg <= {(MAX_L * LEVELS) {1'b0}};
    end else if (clone) begin
      live_reg <= clone_live;
      for (p = 0; p < MAX_L; p = p + 1) begin
        parent = clone_parent[p*SLOT_W+:SLOT_W];
        for (t = 0; t < LEVELS; t = t + 1) begin
          known_reg[p*LEVELS+t] <= clone_live[p] && known_reg[parent*LEVELS+t];
          own_reg[(p*LEVELS+t)*DATA_W+:DATA_W] <= own_reg[(parent*LEVELS+t)*DATA_W+:DATA_W];
        end
      end
    end else begin
      for (t = 0; t < LEVELS; t = t + 1) begin
        if (write[t]) begin
          for (p = 0; p < MAX_L; p = p + 1) begin
            known_reg[p*LEVELS+t] <= 1'b1;
            mem_reg[(p*LEVELS+t)*DATA_W+:DATA_W] <= write_data[p*DATA_W+:DATA_W];
            own_reg[(p*LEVELS+t)*DATA_W+:DATA_W] <= write_data[p*DATA_W+:DATA_W];
          end
        end
      end
    end
  end

  // Every level a live path has written reads its own copy through the table
  always @* begin
    fresh = 1'b1;
    for (p = 0; p < MAX_L; p = p + 1) begin
      for (t = 0; t < LEVELS; t = t + 1) begin
        slot = ptr_reg[(p*LEVELS+t)*SLOT_W+:SLOT_W];
        if (live_reg[p] && known_reg[p*LEVELS+t] &&
            mem_reg[(slot*LEVELS+t)*DATA_W+:DATA_W] != own_reg[(p*LEVELS+t)*DATA_W+:DATA_W]) begin
          fresh = 1'b0;
        end
      end
    end
  end

endmodule
