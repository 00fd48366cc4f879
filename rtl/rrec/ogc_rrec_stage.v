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
    input  wire         s_piece_valid,
    output wire         s_piece_ready,
    input  wire [  4:0] s_piece_count,
    input  wire         s_piece_newcol,
    input  wire [  7:0] s_piece_col,
    input  wire [  7:0] s_piece_stride,
    input  wire [127:0] s_piece_data,

    // Bank writes
    output reg  [          15:0] bank_wr_en,
    output reg  [16*BANK_AW-1:0] bank_wr_addr,
    output reg  [         127:0] bank_wr_data,
    output wire                  busy
);

  localparam KW = BANK_AW + 4;

  // Lane stage registers
  reg lane_valid_reg;
  reg [4:0] lane_count_reg;
  reg [7:0] lane_stride_reg;
  reg [127:0] lane_data_reg;
  reg [KW-1:0] base_reg;

  // Write stage registers
  reg write_valid_reg;
  reg [16*KW-1:0] write_index_reg;
  reg [127:0] write_data_reg;
  reg [15:0] write_mask_reg;
  reg [15:0] write_second_reg;
  reg [15:0] write_second_banks_reg;

  // One held write per bank for the second lane of a bank in a piece
  reg [15:0] hold_valid_reg;
  reg [16*BANK_AW-1:0] hold_addr_reg;
  reg [127:0] hold_data_reg;

  // Hold the pipeline while a bank has a held write and two new lanes
  wire advance = !(write_valid_reg && ((hold_valid_reg & write_second_banks_reg) != 16'd0));

  assign s_piece_ready = advance;
  assign busy = lane_valid_reg || write_valid_reg || (hold_valid_reg != 16'd0);

  // Step the base index over the previous piece
  wire [KW-1:0] count_wide = {{(KW - 5) {1'b0}}, lane_count_reg};
  wire [KW-1:0] stride_wide = {{(KW - 8) {1'b0}}, lane_stride_reg};
  wire [KW-1:0] step_product = count_wide * stride_wide;
  wire [KW-1:0] step_triangle = (count_wide * (count_wide - 1'b1)) >> 1;
  wire [KW-1:0] base_next_col = {{(KW - 8) {1'b0}}, s_piece_col};
  wire [KW-1:0] base_step_ibil = base_reg + step_product - step_triangle;
  wire [KW-1:0] base_step_flat = base_reg + {{(KW - 5) {1'b0}}, lane_count_reg};
  wire [KW-1:0] base_next = s_piece_newcol ? base_next_col
                          : (ibil ? base_step_ibil : base_step_flat);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_valid_reg  <= 1'b0;
      write_valid_reg <= 1'b0;
    end else if (advance) begin
      lane_valid_reg  <= s_piece_valid;
      write_valid_reg <= lane_valid_reg;
    end
  end

  // Load the next piece
  always @(posedge clk) begin
    if (advance && s_piece_valid) begin
      lane_count_reg  <= s_piece_count;
      lane_stride_reg <= s_piece_stride;
      lane_data_reg   <= s_piece_data;
      base_reg        <= base_next;
    end
  end

  // Compute the deinterleaved index of every lane
  reg     [16*KW-1:0] lane_index;
  reg     [     15:0] lane_mask;
  reg     [   KW-1:0] lane_number;
  reg     [   KW-1:0] lane_triangle;
  integer             lane;
  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      lane_number   = lane[KW-1:0];
      lane_triangle = (lane_number * (lane_number - 1'b1)) >> 1;
      if (ibil) begin
        lane_index[lane*KW+:KW] = base_reg + lane_number * stride_wide - lane_triangle;
      end else begin
        lane_index[lane*KW+:KW] = base_reg + lane_number;
      end
      lane_mask[lane] = (lane_number < count_wide);
    end
  end

  // Mark every lane whose bank an earlier lane of the piece already takes
  reg [15:0] second;
  reg [15:0] second_banks;
  integer    first;
  integer    later;
  always @(*) begin
    second       = 16'd0;
    second_banks = 16'd0;
    for (later = 1; later < 16; later = later + 1) begin
      for (first = 0; first < later; first = first + 1) begin
        if (lane_mask[first] && lane_mask[later] &&
            lane_index[first*KW+:4] == lane_index[later*KW+:4]) begin
          second[later] = 1'b1;
          second_banks[lane_index[later*KW+:4]] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      write_index_reg        <= lane_index;
      write_data_reg         <= lane_data_reg;
      write_mask_reg         <= lane_valid_reg ? lane_mask : 16'd0;
      write_second_reg       <= lane_valid_reg ? second : 16'd0;
      write_second_banks_reg <= lane_valid_reg ? second_banks : 16'd0;
    end
  end

  // Steer the first and the second lane of every bank
  wire    [          15:0] take_mask = (write_valid_reg && advance) ? write_mask_reg : 16'd0;
  wire    [          15:0] first_mask = take_mask & ~write_second_reg;
  wire    [          15:0] second_mask = take_mask & write_second_reg;
  reg     [          15:0] first_en;
  reg     [16*BANK_AW-1:0] first_addr;
  reg     [         127:0] first_data;
  reg     [          15:0] second_en;
  reg     [16*BANK_AW-1:0] second_addr;
  reg     [         127:0] second_data;
  integer                  bank;
  integer                  source;
  always @(*) begin
    first_en    = 16'd0;
    first_addr  = {(16 * BANK_AW) {1'b0}};
    first_data  = 128'd0;
    second_en   = 16'd0;
    second_addr = {(16 * BANK_AW) {1'b0}};
    second_data = 128'd0;
    for (bank = 0; bank < 16; bank = bank + 1) begin
      for (source = 0; source < 16; source = source + 1) begin
        if (write_index_reg[source*KW+:4] == bank[3:0]) begin
          if (first_mask[source]) begin
            first_en[bank] = 1'b1;
            first_addr[bank*BANK_AW+:BANK_AW] = first_addr[bank*BANK_AW+:BANK_AW] |
                                                write_index_reg[source*KW+4+:BANK_AW];
            first_data[bank*8+:8] = first_data[bank*8+:8] | write_data_reg[source*8+:8];
          end
          if (second_mask[source]) begin
            second_en[bank] = 1'b1;
            second_addr[bank*BANK_AW+:BANK_AW] = second_addr[bank*BANK_AW+:BANK_AW] |
                                                 write_index_reg[source*KW+4+:BANK_AW];
            second_data[bank*8+:8] = second_data[bank*8+:8] | write_data_reg[source*8+:8];
          end
        end
      end
    end
  end

  // Write the held lane first, and hold whichever new lane is left over
  always @(*) begin
    for (bank = 0; bank < 16; bank = bank + 1) begin
      bank_wr_en[bank] = hold_valid_reg[bank] || first_en[bank];
      if (hold_valid_reg[bank]) begin
        bank_wr_addr[bank*BANK_AW+:BANK_AW] = hold_addr_reg[bank*BANK_AW+:BANK_AW];
        bank_wr_data[bank*8+:8]             = hold_data_reg[bank*8+:8];
      end else begin
        bank_wr_addr[bank*BANK_AW+:BANK_AW] = first_addr[bank*BANK_AW+:BANK_AW];
        bank_wr_data[bank*8+:8]             = first_data[bank*8+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_valid_reg <= 16'd0;
    end else begin
      hold_valid_reg <= (hold_valid_reg & first_en) | (~hold_valid_reg & second_en);
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < 16; bank = bank + 1) begin
      if (hold_valid_reg[bank]) begin
        hold_addr_reg[bank*BANK_AW+:BANK_AW] <= first_addr[bank*BANK_AW+:BANK_AW];
        hold_data_reg[bank*8+:8]             <= first_data[bank*8+:8];
      end else begin
        hold_addr_reg[bank*BANK_AW+:BANK_AW] <= second_addr[bank*BANK_AW+:BANK_AW];
        hold_data_reg[bank*8+:8]             <= second_data[bank*8+:8];
      end
    end
  end

endmodule
