// Downlink pattern walk

`include "ogc_defines.vh"

module ogc_dl_walk #(
    parameter DEPTH = 16
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                start,
    input  wire [         7:0] k,
    input  wire [         1:0] pop,
    output wire [         7:0] head0,
    output wire [         7:0] head1,
    output wire [        24:0] head0_entry,
    output wire [        24:0] head1_entry,
    output wire [         4:0] avail,
    output wire                done
);

  localparam AW = $clog2(DEPTH);
  localparam HALF = DEPTH / 2;
  localparam [7:0] PATTERN_LEN = 8'd164;
  localparam [6:0] LAST_PAIR = 7'd81;
  localparam [AW:0] FULL = DEPTH;
  localparam [AW:0] ONE_LEFT = DEPTH - 1;

  `include "froz/ogc_ilv_table.vh"
  `include "dec/ogc_dl_crc_table.vh"

  reg  [     7:0] even_reg   [0:HALF-1];
  reg  [     7:0] odd_reg    [0:HALF-1];
  reg  [  AW-1:0] wr_ptr_reg;
  reg  [  AW-1:0] rd_ptr_reg;
  reg  [    AW:0] count_reg;
  reg  [     6:0] pair_reg;
  reg  [     7:0] low_reg;
  reg             walking_reg;
  reg             half_reg;

  // Read one pair of pattern entries a cycle while a place is free
  // With one place left and two values to keep, take the first and read the pair again
  // for the second, so that the FIFO can fill up to its depth.
  wire [     7:0] value0 = ogc_ilv_pattern({pair_reg, 1'b0});
  wire [     7:0] value1 = ogc_ilv_pattern({pair_reg, 1'b1});
  wire            read = walking_reg && (count_reg != FULL);
  wire            valid0 = !half_reg && (value0 >= low_reg);
  wire            valid1 = (value1 >= low_reg);
  wire            split = read && valid0 && valid1 && (count_reg == ONE_LEFT);
  wire            keep0 = read && valid0;
  wire            keep1 = read && valid1 && !split;
  wire [     1:0] push = {1'b0, keep0} + {1'b0, keep1};

  // Keep the values at or above 164 - K, in pattern order
  // Even places sit in one bank and odd places in the other, so each bank takes at most
  // one value a cycle and gives one of the two at the head.
  wire [     7:0] first = keep0 ? value0 : value1;
  wire            wr_odd = wr_ptr_reg[0];
  wire [  AW-2:0] wr_addr = wr_ptr_reg[AW-1:1];
  wire [  AW-2:0] wr_addr_next = wr_addr + 1'b1;

  always @(posedge clk) begin
    if (!wr_odd && push != 2'd0) even_reg[wr_addr] <= first;
    if (wr_odd && push == 2'd2) even_reg[wr_addr_next] <= value1;
    if (wr_odd && push != 2'd0) odd_reg[wr_addr] <= first;
    if (!wr_odd && push == 2'd2) odd_reg[wr_addr] <= value1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walking_reg <= 1'b0;
      count_reg   <= {(AW + 1) {1'b0}};
      wr_ptr_reg  <= {AW{1'b0}};
      rd_ptr_reg  <= {AW{1'b0}};
      pair_reg    <= 7'd0;
      half_reg    <= 1'b0;
      low_reg     <= 8'd0;
    end else if (start) begin
      walking_reg <= 1'b1;
      count_reg   <= {(AW + 1) {1'b0}};
      wr_ptr_reg  <= {AW{1'b0}};
      rd_ptr_reg  <= {AW{1'b0}};
      pair_reg    <= 7'd0;
      half_reg    <= 1'b0;
      low_reg     <= PATTERN_LEN - k;
    end else begin
      count_reg  <= count_reg + {{(AW - 1) {1'b0}}, push} - {{(AW - 1) {1'b0}}, pop};
      wr_ptr_reg <= wr_ptr_reg + {{(AW - 2) {1'b0}}, push};
      rd_ptr_reg <= rd_ptr_reg + {{(AW - 2) {1'b0}}, pop};
      if (split) begin
        half_reg <= 1'b1;
      end else if (read) begin
        half_reg <= 1'b0;
        pair_reg <= pair_reg + 7'd1;
        if (pair_reg == LAST_PAIR) walking_reg <= 1'b0;
      end
    end
  end

  // Look up the two values at the head
  wire          rd_odd = rd_ptr_reg[0];
  wire [AW-2:0] rd_addr = rd_ptr_reg[AW-1:1];
  wire [AW-2:0] rd_addr_next = rd_addr + 1'b1;
  wire [   7:0] even_head = even_reg[rd_odd ? rd_addr_next : rd_addr];
  wire [   7:0] odd_head = odd_reg[rd_addr];

  assign head0       = rd_odd ? odd_head : even_head;
  assign head1       = rd_odd ? even_head : odd_head;
  assign head0_entry = ogc_dl_crc_entry(head0);
  assign head1_entry = ogc_dl_crc_entry(head1);

  // Count the values left after this cycle's rows, for the hold of the next step
  wire [AW:0] left = count_reg - {{(AW - 1) {1'b0}}, pop};

  assign avail       = {{(4 - AW) {1'b0}}, left};
  assign done        = !walking_reg;

endmodule
