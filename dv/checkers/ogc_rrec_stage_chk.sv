// Staging-write checker

module ogc_rrec_stage_chk #(
    parameter BANK_AW = 9
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      flush,
    input wire                      advance,
    input wire                      write_valid_reg,
    input wire [              15:0] write_mask_reg,
    input wire [              15:0] write_second_reg,
    input wire [16*(BANK_AW+4)-1:0] write_index_reg,
    input wire [              15:0] hold_valid_reg,
    input wire [              15:0] first_en,
    input wire [              15:0] second_en,
    input wire [              15:0] bank_wr_en,
    input wire                      s_piece_valid,
    input wire                      s_piece_ready,
    input wire [               4:0] s_piece_count
);

  localparam KW = BANK_AW + 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Count the lanes of the piece that each bank takes
  reg     first_clash;
  reg     third_lane;
  integer bank;
  integer lane;
  integer firsts;
  integer lanes;
  always @(*) begin
    first_clash = 1'b0;
    third_lane  = 1'b0;
    for (bank = 0; bank < 16; bank = bank + 1) begin
      firsts = 0;
      lanes  = 0;
      for (lane = 0; lane < 16; lane = lane + 1) begin
        if (write_index_reg[lane*KW+:4] == bank[3:0]) begin
          if (write_mask_reg[lane] && !write_second_reg[lane]) firsts = firsts + 1;
          if (write_mask_reg[lane]) lanes = lanes + 1;
        end
      end
      if (firsts > 1) first_clash = 1'b1;
      if (lanes > 2) third_lane = 1'b1;
    end
  end

  // A piece takes each bank at most twice, once as a first lane
  a_first_once :
  assert property (write_valid_reg |-> !first_clash);
  a_piece_two_lanes :
  assert property (write_valid_reg |-> !third_lane);
  a_second_in_piece :
  assert property ((write_second_reg & ~write_mask_reg) == 16'd0);

  // A bank never holds two writes
  a_hold_free :
  assert property ((hold_valid_reg & second_en) == 16'd0);
  a_hold_writes :
  assert property (bank_wr_en == (hold_valid_reg | first_en));
  a_take_only_on_advance :
  assert property (!advance |-> first_en == 16'd0 && second_en == 16'd0);

  // Cover a held write, a piece that waits for the holds, and a full piece
  c_hold :
  cover property (hold_valid_reg != 16'd0);
  c_wait :
  cover property (write_valid_reg && !advance);
  c_full_piece :
  cover property (s_piece_valid && s_piece_ready && s_piece_count == 5'd16);

  // Pieces are 1 to 16 lanes and hold while stalled
  a_piece_count :
  assert property (s_piece_valid |-> s_piece_count != 5'd0 && s_piece_count <= 5'd16);
  a_piece_stable :
  assert property (s_piece_valid && !s_piece_ready && !flush |=> s_piece_valid && $stable(
      s_piece_count
  ));

endmodule
