// Staging-write checker

module ogc_rrec_stage_chk #(
    parameter BANK_AW = 9
) (
    input wire               clk,
    input wire               rst_n,
    input wire               ibil,
    input wire [       15:0] bank_wr_en,
    input wire               s_piece_valid,
    input wire [        3:0] s_piece_count,
    input wire [        7:0] s_piece_stride,
    input wire [BANK_AW+3:0] base
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam KW = BANK_AW + 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Step the lane index one lane at a time and collect the banks
  reg     [  15:0] banks_taken;
  reg              bank_clash;
  reg     [KW-1:0] index;
  integer          lane;
  always @(*) begin
    banks_taken = 16'd0;
    bank_clash  = 1'b0;
    index       = base;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (s_piece_valid && lane < s_piece_count) begin
        if (banks_taken[index[3:0]]) bank_clash = 1'b1;
        banks_taken[index[3:0]] = 1'b1;
      end
      index = ibil ? index + s_piece_stride - lane[KW-1:0] : index + 1'b1;
    end
  end

  // The lanes of a piece take different banks, and every lane is written
  a_bank_once :
  assert property (!bank_clash);
  a_lanes_written :
  assert property (bank_wr_en == banks_taken);

  // Pieces are 1 to 8 lanes, and with IBIL at most the stride mod 16 plus 1
  a_piece_count :
  assert property (s_piece_valid |-> s_piece_count != 4'd0 && s_piece_count <= 4'd8);
  a_piece_banks :
  assert property (s_piece_valid && ibil |-> s_piece_count <= {1'b0, s_piece_stride[3:0]} + 5'd1);

  // Cover a full piece and a piece cut short by the bank rule
  c_full_piece :
  cover property (s_piece_valid && s_piece_count == 4'd8);
  c_bank_cut :
  cover property (s_piece_valid && ibil && s_piece_stride[3:0] < 4'd7 &&
                  s_piece_count == s_piece_stride[3:0] + 4'd1);

endmodule
