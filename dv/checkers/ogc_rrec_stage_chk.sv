// Staging-write checker

module ogc_rrec_stage_chk #(
    parameter BANK_AW = 9
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  flush,
    input wire                  ibil,
    input wire [           3:0] count_reg,
    input wire [           7:0] stride_reg,
    input wire [          15:0] bank_wr_en,
    input wire                  s_piece_valid,
    input wire [           3:0] s_piece_count,
    input wire [           7:0] s_piece_stride,
    input wire [BANK_AW+3:0]    base_reg
);

  localparam KW = BANK_AW + 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Find the banks of the lanes from their index, one lane at a time
  reg     [15:0] banks_taken;
  reg            bank_clash;
  reg     [KW-1:0] index;
  integer        lane;
  integer        lanes_on;
  always @(*) begin
    banks_taken = 16'd0;
    bank_clash  = 1'b0;
    index       = base_reg;
    lanes_on    = 0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (lane < count_reg) begin
        if (banks_taken[index[3:0]]) bank_clash = 1'b1;
        banks_taken[index[3:0]] = 1'b1;
        lanes_on = lanes_on + 1;
      end
      index = ibil ? index + stride_reg - lane[KW-1:0] : index + 1'b1;
    end
  end

  // The lanes of a piece take different banks, and every lane is written
  a_bank_once :
  assert property (!bank_clash);
  a_lanes_written :
  assert property (bank_wr_en == banks_taken);
  a_count_written :
  assert property ($countones(bank_wr_en) == lanes_on);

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
