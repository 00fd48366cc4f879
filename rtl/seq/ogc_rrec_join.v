// Decoded payload buffer and result write

`include "ogc_defines.vh"

module ogc_rrec_join #(
    parameter ADDR_WIDTH  = 40,
    parameter ENABLE_SRCH = 1
) (
    input wire clk,
    input wire rst_n,

    // Codeword load at the verdict
    input  wire                  load_valid,
    input  wire [  `OGC_A_W-1:0] load_a,
    input  wire                  load_seg,
    input  wire                  load_cw,
    input  wire [ADDR_WIDTH-1:0] load_addr,
    input  wire                  load_search,
    input  wire [           3:0] load_entry,
    input  wire [           1:0] load_rnti,
    input  wire [ `OGC_PM_W-1:0] load_metric,
    input  wire                  cancel,
    input  wire                  drop,
    input  wire                  cmd_allow,
    output wire                  search,
    output wire                  record_start,
    output wire                  ready,
    output wire                  held,
    output wire                  assembling,
    output wire                  dropped,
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

  localparam WORDS = 16;
  localparam WORD_ADDR_W = 4;
  localparam WORD_W = `OGC_AXI_DATA_W;
  localparam BIT_INDEX_W = 7;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_FILL = 4'd1;
  localparam [3:0] ST_HOLD = 4'd2;
  localparam [3:0] ST_PAD = 4'd3;
  localparam [3:0] ST_MERGE_RD = 4'd4;
  localparam [3:0] ST_MERGE_WR = 4'd5;
  localparam [3:0] ST_CMD = 4'd6;
  localparam [3:0] ST_DATA = 4'd7;
  localparam [3:0] ST_RECORD = 4'd8;

  reg [3:0] state_reg;
  reg [`OGC_A_W-1:0] a_reg;
  reg [`OGC_A_W-1:0] dest_reg;
  reg cw_reg;
  reg load_seg_reg;
  reg [ADDR_WIDTH-1:0] addr_reg;
  reg [WORD_ADDR_W-1:0] beat_reg;
  reg [WORD_W-1:0] word_reg;
  reg drop_reg;

  // Hit record of a search entry
  wire record_mode;
  wire record_bit;
  wire record_low;
  wire [WORD_W-1:0] record_beat;
  wire [`OGC_DMA_LEN_W-1:0] record_len;

  // Bits of the codeword, and the filler bit of an odd first half
  wire [`OGC_A_W-1:0] half_a = {1'b0, a_reg[`OGC_A_W-1:1]} + {{(`OGC_A_W - 1) {1'b0}}, a_reg[0]};
  wire [`OGC_A_W-1:0] bits = load_seg_reg ? half_a : a_reg;
  wire skip = load_seg_reg && !cw_reg && a_reg[0];

  // Shift in payload bits, highest first
  wire [`OGC_A_W-1:0] index_wide = {{(`OGC_A_W - `OGC_POS_W) {1'b0}}, tb_index};
  wire                      payload_bit = (state_reg == ST_FILL) && tb_valid && (index_wide < bits) &&
                                          !(skip && tb_index == {`OGC_POS_W{1'b0}}) && !record_mode;

  wire pad_bit = (state_reg == ST_PAD);
  wire shift = payload_bit || pad_bit;
  wire word_end = payload_bit && (dest_reg[BIT_INDEX_W-1:0] == {BIT_INDEX_W{1'b0}});
  wire [WORD_W-1:0] word_next = {word_reg[WORD_W-2:0], payload_bit && tb_bit};
  wire aligned = (dest_reg[BIT_INDEX_W-1:0] == {BIT_INDEX_W{1'b1}});

  // Size the joined payload, with ceil(ceil(A / 8) / 16) - 1 taken as (A - 1) / 128
  wire [`OGC_A_W+2:0] bytes_wide = {3'b000, a_reg} + 14'd7;
  wire [`OGC_A_W-1:0] payload_bytes = bytes_wide[`OGC_A_W+2:3];
  wire a_whole = (a_reg[BIT_INDEX_W-1:0] == {BIT_INDEX_W{1'b0}});
  wire [   WORD_ADDR_W-1:0] last_beat = a_reg[`OGC_A_W-1:BIT_INDEX_W] - {{(WORD_ADDR_W - 1) {1'b0}}, a_whole};
  wire beat_done = wr_data_valid && wr_data_ready;
  wire cmd_done = wr_cmd_valid && wr_cmd_ready;
  wire [WORD_ADDR_W-1:0] merge_word = {1'b0, a_reg[`OGC_A_W-1:BIT_INDEX_W+1]};

  // Payload RAM port
  wire ram_en;
  wire ram_we;
  wire [WORD_ADDR_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_wdata;
  wire [WORD_W-1:0] ram_rdata;

  assign ram_we = word_end || (state_reg == ST_MERGE_WR);
  assign ram_en = ram_we || (state_reg == ST_MERGE_RD) || cmd_done || (beat_done && !wr_data_last);
  assign ram_addr = word_end ? dest_reg[BIT_INDEX_W+WORD_ADDR_W-1:BIT_INDEX_W] :
                    (state_reg == ST_MERGE_RD || state_reg == ST_MERGE_WR) ? merge_word :
                    cmd_done ? {WORD_ADDR_W{1'b0}} : beat_reg + 1'b1;
  assign ram_wdata = word_end ? word_next : (word_reg | ram_rdata);

  ogc_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_payload (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign ready = (state_reg == ST_IDLE) || (state_reg == ST_HOLD);
  assign held = (state_reg == ST_HOLD);
  assign assembling    = (state_reg == ST_FILL) || (state_reg == ST_PAD) ||
                         (state_reg == ST_MERGE_RD) || (state_reg == ST_MERGE_WR) || (state_reg == ST_RECORD);
  assign sent = beat_done && wr_data_last;
  assign search = record_mode;
  assign record_start = cmd_done && record_mode;
  assign wr_cmd_valid = (state_reg == ST_CMD);
  assign wr_cmd_addr = addr_reg;
  assign wr_cmd_len    = record_mode ? record_len : {{(`OGC_DMA_LEN_W - `OGC_A_W) {1'b0}}, payload_bytes};
  assign wr_data_valid = (state_reg == ST_DATA);
  assign wr_data = record_mode ? record_beat : ram_rdata;
  assign wr_data_last = record_mode ? beat_reg[0] : (beat_reg == last_beat);

  // Abort before the write command
  //
  // An aborted payload is still filled to its end, because traceback runs
  // on, and is then dropped instead of written. Once the command is raised
  // the write belongs to the DMA and runs to its last beat. A first codeword
  // is held as usual, and the abort of its second codeword cancels it.
  wire load_take = load_valid && ((state_reg == ST_IDLE) || (state_reg == ST_HOLD));
  wire dropping = drop_reg || drop;
  wire [3:0] write_or_drop = dropping ? ST_IDLE : ST_CMD;
  wire to_write = ((state_reg == ST_FILL) && tb_done && (!load_seg_reg || (cw_reg && aligned)) && !record_mode) ||
                  (state_reg == ST_MERGE_WR) || ((state_reg == ST_RECORD) && (cmd_allow || dropping));

  assign dropped = to_write && dropping;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg <= 1'b0;
    end else if (load_take || (state_reg == ST_HOLD)) begin
      drop_reg <= 1'b0;
    end else if (drop && assembling) begin
      drop_reg <= 1'b1;
    end
  end

  // Step through fill, join and write
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      beat_reg  <= {WORD_ADDR_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (load_valid) begin
            state_reg <= ST_FILL;
          end
        end
        ST_HOLD: begin
          if (load_valid) begin
            state_reg <= ST_FILL;
          end else if (cancel) begin
            state_reg <= ST_IDLE;
          end
        end
        ST_FILL: begin
          if (tb_done) begin
            state_reg <= record_mode ? ST_RECORD :
                         (!load_seg_reg || (cw_reg && aligned)) ? write_or_drop :
                         (cw_reg ? ST_PAD : ST_HOLD);
          end
        end

        // Hold a record until the write before it is answered
        ST_RECORD: begin
          if (dropping || cmd_allow) begin
            state_reg <= write_or_drop;
          end
        end
        ST_PAD: begin
          if (dest_reg[BIT_INDEX_W-1:0] == {BIT_INDEX_W{1'b0}}) begin
            state_reg <= ST_MERGE_RD;
          end
        end
        ST_MERGE_RD: begin
          state_reg <= ST_MERGE_WR;
        end
        ST_MERGE_WR: begin
          state_reg <= write_or_drop;
        end
        ST_CMD: begin
          beat_reg <= {WORD_ADDR_W{1'b0}};
          if (wr_cmd_ready) begin
            state_reg <= ST_DATA;
          end
        end
        default: begin
          if (beat_done) begin
            beat_reg <= beat_reg + 1'b1;
            if (wr_data_last) begin
              state_reg <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Capture the codeword and top bit place
  wire [`OGC_A_W-1:0] half_low = {1'b0, load_a[`OGC_A_W-1:1]};

  always @(posedge clk) begin
    if (load_take) begin
      a_reg        <= load_a;
      load_seg_reg <= load_seg;
      cw_reg       <= load_cw;
      addr_reg     <= load_addr;
    end
  end

  // Count down from the top bit place, with one decrement for load and shift
  wire [`OGC_A_W-1:0] dest_from = load_take ? ((load_seg && !load_cw) ? half_low : load_a) : dest_reg;

  always @(posedge clk) begin
    if (load_take || shift) begin
      dest_reg <= dest_from - 1'b1;
    end
  end

  // Collect bits a word at a time
  always @(posedge clk) begin
    if (load_take) begin
      word_reg <= {WORD_W{1'b0}};
    end else if (shift) begin
      word_reg <= word_next;
    end else if (record_bit && record_low) begin
      word_reg[tb_index[BIT_INDEX_W-1:0]] <= tb_bit;
    end
  end

  // Hit records
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      // Hit record: 32 bytes in two beats, the payload from bit 64 on
      localparam RECORD_BITS = 140;
      localparam EXTRA_W = RECORD_BITS - WORD_W;
      localparam HALF_W = WORD_W / 2;
      localparam [`OGC_DMA_LEN_W-1:0] RECORD_LEN = `OGC_SRCH_REC_BYTES;

      reg search_reg;
      reg [3:0] entry_reg;
      reg [1:0] rnti_reg;
      reg [`OGC_PM_W-1:0] metric_reg;
      reg [EXTRA_W-1:0] extra_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          search_reg <= 1'b0;
        end else if (load_take) begin
          search_reg <= load_search;
        end
      end

      always @(posedge clk) begin
        if (load_take) begin
          entry_reg  <= load_entry;
          rnti_reg   <= load_rnti;
          metric_reg <= load_metric;
        end
      end

      // Place a record bit at its own index, because a search traceback is
      // not in index order
      assign record_mode = search_reg;
      assign record_bit = (state_reg == ST_FILL) && tb_valid && (index_wide < a_reg) && record_mode;
      assign record_low = !tb_index[BIT_INDEX_W];

      always @(posedge clk) begin
        if (load_take) begin
          extra_reg <= {EXTRA_W{1'b0}};
        end else if (record_bit && !record_low) begin
          extra_reg[tb_index[3:0]] <= tb_bit;
        end
      end

      // Record beats: header and payload bits 0 to 63, then bits 64 to 139
      wire [HALF_W-1:0] header = {
        {(HALF_W - 32 - `OGC_PM_W) {1'b0}},
        metric_reg,
        8'd0,
        a_reg[7:0],
        6'd0,
        rnti_reg,
        4'd0,
        entry_reg
      };
      wire [WORD_W-1:0] record_beat0 = {word_reg[HALF_W-1:0], header};
      wire [WORD_W-1:0] record_beat1 = {
        {(WORD_W - HALF_W - EXTRA_W) {1'b0}}, extra_reg, word_reg[WORD_W-1:HALF_W]
      };
      assign record_beat = beat_reg[0] ? record_beat1 : record_beat0;
      assign record_len  = RECORD_LEN;
    end else begin : g_no_search
      assign record_mode = 1'b0;
      assign record_bit  = 1'b0;
      assign record_low  = 1'b0;
      assign record_beat = {WORD_W{1'b0}};
      assign record_len  = {`OGC_DMA_LEN_W{1'b0}};

      wire unused_search = &{1'b0, load_search, load_entry, load_rnti, load_metric, cmd_allow};
    end
  endgenerate

endmodule
