// Formal harness of the path pointer table

module ogc_ptr_formal #(
    parameter MAX_L  = 4,
    parameter LEVELS = 9,
    parameter DATA_W = 2,
    parameter SLOT_W = $clog2(MAX_L)
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       init,
    input wire                       clone,
    input wire [SLOT_W*MAX_L-1:0]    clone_parent,
    input wire [       MAX_L-1:0]    clone_live,
    input wire [      LEVELS-1:0]    write,
    input wire [DATA_W*MAX_L-1:0]    write_data
);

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
  wire [SLOTS*LEVELS*DATA_W-1:0] mem_reg;
  wire [MAX_L*LEVELS*DATA_W-1:0] own_reg;
  wire [        MAX_L*LEVELS-1:0] known_reg;
  wire [               MAX_L-1:0] live_reg;
  wire                            fresh;
  reg                             started_reg = 1'b0;

  ogc_ptr_shadow #(
      .MAX_L (MAX_L),
      .LEVELS(LEVELS),
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .clone       (clone),
      .clone_parent(clone_parent),
      .clone_live  (clone_live),
      .write       (write),
      .write_data  (write_data),
      .ptr_reg     (ptr_reg),
      .mem_reg     (mem_reg),
      .own_reg     (own_reg),
      .known_reg   (known_reg),
      .live_reg    (live_reg),
      .fresh       (fresh)
  );

  // Start in reset, then drive the table as the decoder does
  always @* begin
    assume (started_reg || !rst_n);
    assume (!(clone && write != 0));
    assume ((write & (write - 1'b1)) == 0);
  end

  // A live path reads through its pointer what its own copy holds
  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (started_reg) assert (fresh);
  end

endmodule
