// Decoded payload buffer and result write

`include "ogc_defines.vh"

module ogc_rrec_join #(
    parameter ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Job load at the verdict
    input  wire                  load_valid,
    input  wire [  `OGC_A_W-1:0] load_a,
    input  wire [ADDR_WIDTH-1:0] load_addr,
    output wire                  busy,
    output wire                  sent,

    // Traceback stream
    input wire                  tb_valid,
    input wire [`OGC_POS_W-1:0] tb_index,
    input wire                  tb_bit,
    input wire                  tb_done,

    // DMA write port
    output wire                       wr_cmd_valid,
    input  wire                       wr_cmd_ready,
    output wire [     ADDR_WIDTH-1:0] wr_cmd_addr,
    output wire [ `OGC_DMA_LEN_W-1:0] wr_cmd_len,
    output wire                       wr_data_valid,
    input  wire                       wr_data_ready,
    output wire [`OGC_AXI_DATA_W-1:0] wr_data,
    output wire                       wr_data_last
);

  localparam WORDS = 8;
  localparam WORD_W = `OGC_AXI_DATA_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_FILL = 2'd1;
  localparam [1:0] ST_CMD = 2'd2;
  localparam [1:0] ST_DATA = 2'd3;

  reg  [           1:0] state_reg;
  reg  [  `OGC_A_W-1:0] a_reg;
  reg  [ADDR_WIDTH-1:0] addr_reg;
  reg  [           2:0] beat_reg;
  reg  [    WORD_W-1:0] buffer_reg                                           [0:WORDS-1];

  wire [  `OGC_A_W+2:0] bytes_wide = {3'b000, a_reg} + 14'd7;
  wire [  `OGC_A_W-1:0] payload_bytes = bytes_wide[`OGC_A_W+2:3];
  wire [  `OGC_A_W-1:0] beats_wide = payload_bytes + 11'd15;
  wire [           3:0] beats = beats_wide[7:4];
  wire [           3:0] last_beat_wide = beats - 4'd1;
  wire [           2:0] last_beat = last_beat_wide[2:0];
  wire                  beat_done = wr_data_valid && wr_data_ready;
  wire                  payload_bit = tb_valid && ({1'b0, tb_index} < a_reg);

  assign busy          = (state_reg != ST_IDLE);
  assign sent          = beat_done && wr_data_last;
  assign wr_cmd_valid  = (state_reg == ST_CMD);
  assign wr_cmd_addr   = addr_reg;
  assign wr_cmd_len    = {{(`OGC_DMA_LEN_W - `OGC_A_W) {1'b0}}, payload_bytes};
  assign wr_data_valid = (state_reg == ST_DATA);
  assign wr_data       = buffer_reg[beat_reg];
  assign wr_data_last  = (beat_reg == last_beat);

  // Sequence fill, command and data
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      beat_reg  <= 3'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (load_valid) begin
            state_reg <= ST_FILL;
          end
        end
        ST_FILL: begin
          if (tb_done) begin
            state_reg <= ST_CMD;
          end
        end
        ST_CMD: begin
          beat_reg <= 3'd0;
          if (wr_cmd_ready) begin
            state_reg <= ST_DATA;
          end
        end
        default: begin
          if (beat_done) begin
            beat_reg <= beat_reg + 3'd1;
            if (wr_data_last) begin
              state_reg <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Capture the job
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && load_valid) begin
      a_reg    <= load_a;
      addr_reg <= load_addr;
    end
  end

  // Clear on load, then set payload bits
  integer word;
  always @(posedge clk) begin
    for (word = 0; word < WORDS; word = word + 1) begin
      if (state_reg == ST_IDLE && load_valid) begin
        buffer_reg[word] <= {WORD_W{1'b0}};
      end else if (state_reg == ST_FILL && payload_bit && tb_index[9:7] == word[2:0]) begin
        buffer_reg[word][tb_index[6:0]] <= tb_bit;
      end
    end
  end

endmodule
