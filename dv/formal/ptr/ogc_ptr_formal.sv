// Formal harness of the path pointer table

module ogc_ptr_formal #(
    parameter MAX_L  = 4,
    parameter LEVELS = 9,
    parameter DATA_W = 2
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       init,
    input wire                       clone,
    input wire [     3*MAX_L-1:0]    clone_parent,
    input wire [       MAX_L-1:0]    clone_live,
    input wire [      LEVELS-1:0]    write,
    input wire [DATA_W*MAX_L-1:0]    write_data
);

  localparam SLOT_W = 3;
  localparam SLOTS = 1 << SLOT_W;

  wire [SLOT_W*MAX_L*LEVELS-1:0] ptr_next;
  wire [SLOT_W*MAX_L*LEVELS-1:0] ptr_reg;

  ogc_dec_ptr #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W),
      .LEVELS(LEVELS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .clone       (clone),
      .clone_parent(clone_parent),
      .clone_live  (clone_live),
      .write       (write),
      .ptr_next    (ptr_next),
      .ptr_reg     (ptr_reg)
  );

  // Physical slots as the memory holds them, and each path's own private copy
  reg [SLOTS*LEVELS*DATA_W-1:0] mem_reg;
  reg [MAX_L*LEVELS*DATA_W-1:0] own_reg;
  reg [        MAX_L*LEVELS-1:0] known_reg;
  reg [               MAX_L-1:0] live_reg;
  reg                            started_reg = 1'b0;

  integer p, t;
  reg [SLOT_W-1:0] parent;

  // Start in reset, then drive the table as the decoder does
  always @* begin
    assume (started_reg || !rst_n);
    assume (!(clone && write != 0));
    assume ((write & (write - 1'b1)) == 0);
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
    started_reg <= 1'b1;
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

  // A live path reads through its pointer what its own copy holds
  reg fresh;
  reg [SLOT_W-1:0] slot;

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

  always @(posedge clk) begin
    if (started_reg) assert (fresh);
  end

endmodule
