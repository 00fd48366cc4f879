// Rate-recovery column walker

`include "ogc_defines.vh"

module ogc_rrec_walk (
    input wire clk,
    input wire rst_n,

    // Job setup
    input wire                init,
    input wire                flush,
    input wire                ibil,
    input wire [`OGC_E_W-1:0] e_len,
    input wire [         7:0] tri_size,
    input wire [         3:0] null_rows,
    input wire [         3:0] null_tail,

    // Received beats
    input  wire         s_beat_valid,
    output wire         s_beat_ready,
    input  wire [127:0] s_beat_data,

    // Column pieces
    output wire         m_piece_valid,
    input  wire         m_piece_ready,
    output wire [  4:0] m_piece_count,
    output wire         m_piece_newcol,
    output wire [  7:0] m_piece_col,
    output wire [  7:0] m_piece_stride,
    output wire [127:0] m_piece_data,
    output wire         done
);

  reg                beat_valid_reg;
  reg [       127:0] beat_data_reg;
  reg [         3:0] offset_reg;
  reg [         7:0] col_reg;
  reg [         7:0] remain_reg;
  reg [         7:0] stride_reg;
  reg [`OGC_E_W-1:0] left_reg;
  reg                newcol_reg;

  // Count the cells of column j left after the null cells at its bottom
  function [7:0] column_length;
    input [7:0] col;
    input [7:0] size;
    input [3:0] rows;
    input [3:0] tail;
    reg [8:0] length;
    begin
      length = {1'b0, size} - {1'b0, col};
      if ({4'd0, rows} > col) begin
        length = length - ({5'd0, rows} - {1'b0, col});
      end
      if (col <= {4'd0, rows} && ({1'b0, col} + {5'd0, tail}) >= ({5'd0, rows} + 9'd1)) begin
        length = length - 9'd1;
      end
      column_length = length[7:0];
    end
  endfunction

  // Size the piece
  wire [4:0] beat_room = 5'd16 - {1'b0, offset_reg};
  wire [`OGC_E_W-1:0] room_wide = {{(`OGC_E_W - 5) {1'b0}}, beat_room};
  wire [4:0] room_left = (left_reg < room_wide) ? left_reg[4:0] : beat_room;
  wire [4:0] count = (ibil && (remain_reg < {3'd0, room_left})) ? remain_reg[4:0] : room_left;
  wire col_end = ibil && ({3'd0, count} == remain_reg) && (remain_reg != 8'd0);
  wire [4:0] offset_sum = {1'b0, offset_reg} + count;
  wire beat_end = offset_sum[4] || ({{(`OGC_E_W - 5) {1'b0}}, count} == left_reg);
  wire fire = m_piece_valid && m_piece_ready;
  wire [7:0] col_next = col_reg + 8'd1;
  wire [7:0] next_length = column_length(col_next, tri_size, null_rows, null_tail);

  // Rotate so that lane 0 holds the first byte of the piece
  wire [255:0] beat_twice = {beat_data_reg, beat_data_reg};
  wire [127:0] beat_rotated = beat_twice[{1'b0, offset_reg, 3'b000}+:128];

  assign s_beat_ready   = !beat_valid_reg || (fire && beat_end);
  assign m_piece_valid  = beat_valid_reg && (left_reg != {`OGC_E_W{1'b0}});
  assign m_piece_count  = count;
  assign m_piece_newcol = newcol_reg;
  assign m_piece_col    = col_reg;
  assign m_piece_stride = stride_reg;
  assign m_piece_data   = beat_rotated;
  assign done           = (left_reg == {`OGC_E_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_reg <= 1'b0;
      offset_reg     <= 4'd0;
      col_reg        <= 8'd0;
      remain_reg     <= 8'd0;
      stride_reg     <= 8'd0;
      left_reg       <= {`OGC_E_W{1'b0}};
      newcol_reg     <= 1'b0;
    end else if (init) begin
      beat_valid_reg <= 1'b0;
      offset_reg     <= 4'd0;
      col_reg        <= 8'd0;
      remain_reg     <= column_length(8'd0, tri_size, null_rows, null_tail);
      stride_reg     <= tri_size;
      left_reg       <= e_len;
      newcol_reg     <= 1'b1;
    end else begin
      // Take a beat
      if (s_beat_valid && s_beat_ready) begin
        beat_valid_reg <= 1'b1;
      end else if (fire && beat_end) begin
        beat_valid_reg <= 1'b0;
      end

      // Step down the column or on to the next one
      if (fire) begin
        left_reg   <= left_reg - {{(`OGC_E_W - 5) {1'b0}}, count};
        offset_reg <= offset_sum[3:0];
        if (col_end) begin
          col_reg    <= col_next;
          remain_reg <= next_length;
          stride_reg <= tri_size;
          newcol_reg <= 1'b1;
        end else begin
          remain_reg <= remain_reg - {3'd0, count};
          stride_reg <= stride_reg - {3'd0, count};
          newcol_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_beat_valid && s_beat_ready) begin
      beat_data_reg <= s_beat_data;
    end
  end

endmodule
