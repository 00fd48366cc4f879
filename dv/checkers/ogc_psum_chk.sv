// Survivor memory and traceback checker

`include "ogc_defines.vh"

module ogc_psum_chk #(
    parameter MAX_L = 8
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  init,
    input wire                  abort,
    input wire [  `OGC_K_W-1:0] k,
    input wire                  info_done,
    input wire                  nc_valid,
    input wire                  nc_spc,
    input wire [           2:0] nc_level,
    input wire                  rows_busy,
    input wire                  rows_many,
    input wire                  row_drain,
    input wire                  row_write,
    input wire                  row_second,
    input wire [           3:0] rows_left_reg,
    input wire                  tree_done,
    input wire [           1:0] state_reg,
    input wire [`OGC_POS_W-1:0] row_count_reg,
    input wire                  ram_read,
    input wire [`OGC_POS_W-1:0] read_row_reg
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen || abort);

  // One survivor row per information leaf, written in order and never during traceback
  // A node writes two rows a cycle, and never beside a leaf or node step.
  integer rows_written;
  integer next_read;

  always @(posedge clk) begin
    if (!rst_n || init) begin
      rows_written <= 0;
    end else if (row_write) begin
      rows_written <= rows_written + (row_second ? 2 : 1);
    end
  end

  a_row_order :
  assert property (row_write |-> row_count_reg == rows_written[`OGC_POS_W-1:0]);
  a_row_bound :
  assert property (row_write |-> rows_written + (row_second ? 1 : 0) < k);
  a_row_pair :
  assert property (row_second |-> !info_done);
  a_row_idle :
  assert property (row_write |-> state_reg == 2'd0);
  a_rows_all :
  assert property (tree_done |-> rows_written == k && rows_left_reg == 4'd0);

  // A node's buffered rows go out back to back, and no leaf or node row meets them
  a_row_single :
  assert property ($onehot0({info_done, nc_valid, row_drain}));
  a_row_drain :
  assert property (nc_valid ##1 (rows_left_reg != 4'd0) |-> row_drain [* 1: $] ##1 rows_left_reg == 4'd0);

  // Hold flags of the unit contract: more than 8 or 12 of the node's rows still to write,
  // counting the rows of the commit cycle itself
  wire [4:0] node_rows = (5'd1 << nc_level) - {4'd0, nc_spc};
  reg  [4:0] rows_left;

  always @(posedge clk) begin
    if (!rst_n || init || abort) begin
      rows_left <= 5'd0;
    end else if (nc_valid) begin
      rows_left <= node_rows - (row_second ? 5'd2 : 5'd1);
    end else if (row_drain) begin
      rows_left <= rows_left - (row_second ? 5'd2 : 5'd1);
    end
  end

  wire [4:0] rows_ahead = nc_valid ? node_rows : rows_left;

  a_rows_busy :
  assert property (rows_busy == (rows_ahead > 5'd8));
  a_rows_many :
  assert property (rows_many == (rows_ahead > 5'd12));

  // Traceback reads every row once, from K - 1 down
  always @(posedge clk) begin
    if (!rst_n || tree_done) begin
      next_read <= k - 1;
    end else if (ram_read) begin
      next_read <= next_read - 1;
    end
  end

  a_read_order :
  assert property (ram_read |-> read_row_reg == next_read[`OGC_POS_W-1:0] && next_read >= 0);

endmodule
