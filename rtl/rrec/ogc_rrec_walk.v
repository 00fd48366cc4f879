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

    // Column pieces, taken every cycle
    output wire        m_piece_valid,
    output wire [ 3:0] m_piece_count,
    output wire        m_piece_newcol,
    output wire [ 7:0] m_piece_col,
    output wire [ 7:0] m_piece_stride,
    output wire [63:0] m_piece_data,
    output wire        done
);

  localparam LANES = 8;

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

  // Size the piece. Lanes whose strides sum to a multiple of 16 share a
  // bank, and the first such lane is lane (stride mod 16) + 1, so a piece
  // with IBIL stops before it.
  wire [4:0] beat_room = 5'd16 - {1'b0, offset_reg};
  wire [4:0] lanes_seen = s_beat_valid ? 5'd16 : beat_room;
  wire [4:0] bank_room = ibil ? ({1'b0, stride_reg[3:0]} + 5'd1) : 5'd16;
  reg  [4:0] count_wide;
  always @(*) begin
    count_wide = LANES[4:0];
    if (lanes_seen < count_wide) begin
      count_wide = lanes_seen;
    end
    if (bank_room < count_wide) begin
      count_wide = bank_room;
    end
    if (ibil && remain_reg < {3'd0, count_wide}) begin
      count_wide = remain_reg[4:0];
    end
    if (left_reg < {{(`OGC_E_W - 5) {1'b0}}, count_wide}) begin
      count_wide = left_reg[4:0];
    end
  end

  wire [3:0] count = count_wide[3:0];
  wire col_end = ibil && ({3'd0, count_wide} == remain_reg);
  wire [4:0] offset_sum = {1'b0, offset_reg} + count_wide;
  wire fire = m_piece_valid;
  wire [7:0] col_next = col_reg + 8'd1;
  wire [7:0] next_length = column_length(col_next, tri_size, null_rows, null_tail);

  // Take lanes from the held beat and, past its end, from the next one
  wire [255:0] beat_pair = {s_beat_data, beat_data_reg};

  // Take the next beat when the piece would reach the end of the held one
  // if that beat were there. This keeps the ready off the beat valid and
  // off the count, because the DMA uses it deep in its own logic.
  wire reach_end = (beat_room <= LANES[4:0]) && (beat_room <= bank_room) &&
                   (!ibil || {3'd0, beat_room} <= remain_reg) &&
                   ({{(`OGC_E_W - 5) {1'b0}}, beat_room} <= left_reg);

  assign s_beat_ready   = !beat_valid_reg || reach_end;
  assign m_piece_valid  = beat_valid_reg && (left_reg != {`OGC_E_W{1'b0}});
  assign m_piece_count  = count;
  assign m_piece_newcol = newcol_reg;
  assign m_piece_col    = col_reg;
  assign m_piece_stride = stride_reg;
  assign m_piece_data   = beat_pair[{1'b0, offset_reg, 3'b000}+:64];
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
      // Hold a beat, and move on to the next one at its end
      if (s_beat_valid && s_beat_ready) begin
        beat_valid_reg <= 1'b1;
      end else if (fire && offset_sum[4]) begin
        beat_valid_reg <= 1'b0;
      end

      // Step down the column or on to the next one
      if (fire) begin
        left_reg   <= left_reg - {{(`OGC_E_W - 4) {1'b0}}, count};
        offset_reg <= offset_sum[3:0];
        if (col_end) begin
          col_reg    <= col_next;
          remain_reg <= next_length;
          stride_reg <= tri_size;
          newcol_reg <= 1'b1;
        end else begin
          remain_reg <= remain_reg - {4'd0, count};
          stride_reg <= stride_reg - {4'd0, count};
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
