// Rate-recovery staging writes

`include "ogc_defines.vh"

module ogc_rrec_stage #(
    parameter BANK_AW = 9
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire ibil,

    // Column pieces
    input wire        s_piece_valid,
    input wire [ 3:0] s_piece_count,
    input wire        s_piece_newcol,
    input wire [ 7:0] s_piece_col,
    input wire [ 7:0] s_piece_stride,
    input wire [63:0] s_piece_data,

    // Bank writes
    output reg  [          15:0] bank_wr_en,
    output reg  [16*BANK_AW-1:0] bank_wr_addr,
    output reg  [         127:0] bank_wr_data,
    output wire                  busy
);

  localparam LANES = 8;
  localparam KW = BANK_AW + 4;

  // Piece in the write stage, with count 0 when there is none
  reg [   3:0] count_reg;
  reg [   7:0] stride_reg;
  reg [  63:0] data_reg;
  reg [KW-1:0] base_reg;

  assign busy = (count_reg != 4'd0);

  // Step from lane 0 to lane d: d strides, each one smaller than the last
  wire [KW-1:0] stride_wide = {{(KW - 8) {1'b0}}, stride_reg};
  reg  [KW-1:0] lane_step   [0:LANES];
  reg  [KW-1:0] multiple;
  integer       step;
  reg  [KW-1:0] triangle;
  always @(*) begin
    triangle = {KW{1'b0}};
    for (step = 0; step <= LANES; step = step + 1) begin
      case (step)
        0:       multiple = {KW{1'b0}};
        1:       multiple = stride_wide;
        2:       multiple = stride_wide << 1;
        3:       multiple = (stride_wide << 1) + stride_wide;
        4:       multiple = stride_wide << 2;
        5:       multiple = (stride_wide << 2) + stride_wide;
        6:       multiple = (stride_wide << 2) + (stride_wide << 1);
        7:       multiple = (stride_wide << 3) - stride_wide;
        default: multiple = stride_wide << 3;
      endcase
      // Without IBIL the lanes are consecutive
      lane_step[step] = ibil ? (multiple - triangle) : step[KW-1:0];
      triangle = triangle + step[KW-1:0];
    end
  end

  // Start the next piece at its column head or where this one ends
  wire [KW-1:0] base_next = (s_piece_valid && s_piece_newcol) ? {{(KW - 8) {1'b0}}, s_piece_col}
                                                              : base_reg + lane_step[count_reg];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      count_reg <= 4'd0;
      base_reg  <= {KW{1'b0}};
    end else begin
      count_reg <= s_piece_valid ? s_piece_count : 4'd0;
      base_reg  <= base_next;
    end
  end

  always @(posedge clk) begin
    stride_reg <= s_piece_stride;
    data_reg   <= s_piece_data;
  end

  // Write every lane to the bank its index names. The walker keeps the
  // lanes of one piece in different banks.
  reg     [KW-1:0] lane_index;
  integer          bank;
  integer          lane;
  always @(*) begin
    bank_wr_en   = 16'd0;
    bank_wr_addr = {(16 * BANK_AW) {1'b0}};
    bank_wr_data = 128'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_index = base_reg + lane_step[lane];
      for (bank = 0; bank < 16; bank = bank + 1) begin
        if (lane[3:0] < count_reg && lane_index[3:0] == bank[3:0]) begin
          bank_wr_en[bank] = 1'b1;
          bank_wr_addr[bank*BANK_AW+:BANK_AW] = bank_wr_addr[bank*BANK_AW+:BANK_AW] |
                                                lane_index[KW-1:4];
          bank_wr_data[bank*8+:8] = bank_wr_data[bank*8+:8] | data_reg[lane*8+:8];
        end
      end
    end
  end

endmodule
