// One-read one-write RAM wrapper

module ogc_ram_1r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 32,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  // List the macros with their depth, width and LEF area in units of 0.01 um2
  localparam NUM_MACROS = 3;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0:       macro_depth = 32;
        1:       macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0:       macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0:       macro_area = 10214;
        1:       macro_area = 23408;
        default: macro_area = 28090;
      endcase
    end
  endfunction

  `include "common/ogc_ram_tiling.vh"

  localparam M_DEPTH = macro_depth(MACRO);
  localparam M_WIDTH = macro_width(MACRO);
  localparam M_AW = $clog2(M_DEPTH);
  localparam ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      assign rd_data = rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end
    end else begin : g_macro
      // Write the columns past the array width from the write enable. These
      // columns are never read, and layout would give each constant macro
      // pin a tie cell of its own. Address bits above the depth stay 0,
      // because testbenches and proofs reach macro words by their address.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS*M_WIDTH+WIDTH-1:0] wr_data_wide = {{(COLS * M_WIDTH) {wr_en}}, wr_data};
      wire [COLS*M_WIDTH-1:0] wr_data_pad = wr_data_wide[COLS*M_WIDTH-1:0];
      wire [M_AW+AW-1:0] wr_addr_wide = {{M_AW{1'b0}}, wr_addr};
      wire [M_AW+AW-1:0] rd_addr_wide = {{M_AW{1'b0}}, rd_addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [COLS*M_WIDTH-1:0] row_rdata[0:(1<<ROW_W)-1];
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;
      reg [ROW_W-1:0] rd_row_reg;

      if (ROWS > 1) begin : g_rows
        assign wr_row = wr_addr[AW-1:M_AW];
        assign rd_row = rd_addr[AW-1:M_AW];
      end else begin : g_one_row
        assign wr_row = {ROW_W{1'b0}};
        assign rd_row = {ROW_W{1'b0}};
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      assign rd_data = row_rdata[rd_row_reg][WIDTH-1:0];

      genvar row;
      genvar col;

      // Tie off row selects past the last row
      for (row = ROWS; row < (1 << ROW_W); row = row + 1) begin : g_pad
        assign row_rdata[row] = {(COLS * M_WIDTH) {1'b0}};
      end

      // Drive the write mask of every tile from its write enable and not from
      // a constant, which would cost a tie cell per mask pin in layout
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wen = wr_en && (wr_row == row);
        wire row_ren = rd_en && (rd_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [M_WIDTH-1:0] tile_wdata = wr_data_pad[col*M_WIDTH+:M_WIDTH];
          wire [M_WIDTH-1:0] tile_rdata;

          assign row_rdata[row][col*M_WIDTH+:M_WIDTH] = tile_rdata;

          if (MACRO == 0) begin : g_m
            fakeregfile_32x46 u_ram (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_wen),
                .ren_in   (row_ren),
                .waddr_in (wr_addr_wide[M_AW-1:0]),
                .raddr_in (rd_addr_wide[M_AW-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({M_WIDTH{row_wen}}),
                .rdata_out(tile_rdata)
            );
          end else if (MACRO == 1) begin : g_m
            fakeregfile_64x64 u_ram (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_wen),
                .ren_in   (row_ren),
                .waddr_in (wr_addr_wide[M_AW-1:0]),
                .raddr_in (rd_addr_wide[M_AW-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({M_WIDTH{row_wen}}),
                .rdata_out(tile_rdata)
            );
          end else begin : g_m
            fakeregfile_128x64 u_ram (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_wen),
                .ren_in   (row_ren),
                .waddr_in (wr_addr_wide[M_AW-1:0]),
                .raddr_in (rd_addr_wide[M_AW-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({M_WIDTH{row_wen}}),
                .rdata_out(tile_rdata)
            );
          end
        end
      end
    end
  endgenerate

endmodule
