// Single-port RAM wrapper

module ogc_ram_sp #(
    parameter DEPTH = 32,
    parameter WIDTH = 32,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  // List the macros with their depth, width and LEF area in units of 0.01 um2
  localparam NUM_MACROS = 11;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0:       macro_depth = 32;
        1:       macro_depth = 64;
        2:       macro_depth = 64;
        3:       macro_depth = 64;
        4:       macro_depth = 128;
        5:       macro_depth = 256;
        6:       macro_depth = 256;
        7:       macro_depth = 256;
        8:       macro_depth = 256;
        9:       macro_depth = 512;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0:       macro_width = 46;
        1:       macro_width = 21;
        2:       macro_width = 20;
        3:       macro_width = 256;
        4:       macro_width = 64;
        5:       macro_width = 32;
        6:       macro_width = 64;
        7:       macro_width = 128;
        8:       macro_width = 256;
        9:       macro_width = 8;
        default: macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0:       macro_area = 6810;
        1:       macro_area = 6171;
        2:       macro_area = 5958;
        3:       macro_area = 155610;
        4:       macro_area = 36115;
        5:       macro_area = 35112;
        6:       macro_area = 70224;
        7:       macro_area = 140448;
        8:       macro_area = 279300;
        9:       macro_area = 17556;
        default: macro_area = 338698;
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
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem_reg[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end
    end else begin : g_macro
      // Write the columns past the array width from the write enable. These
      // columns are never read, and layout would give each constant macro
      // pin a tie cell of its own. Address bits above the depth stay 0,
      // because testbenches and proofs reach macro words by their address.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS*M_WIDTH+WIDTH-1:0] wdata_wide = {{(COLS * M_WIDTH) {we}}, wdata};
      wire [COLS*M_WIDTH-1:0] wdata_pad = wdata_wide[COLS*M_WIDTH-1:0];
      wire [M_AW+AW-1:0] addr_wide = {{M_AW{1'b0}}, addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [COLS*M_WIDTH-1:0] row_rdata[0:(1<<ROW_W)-1];
      wire [ROW_W-1:0] row_sel;
      wire [M_AW-1:0] macro_addr;
      reg [ROW_W-1:0] row_sel_reg;

      if (ROWS > 1) begin : g_rows
        assign row_sel    = addr[AW-1:M_AW];
        assign macro_addr = addr[M_AW-1:0];
      end else begin : g_one_row
        assign row_sel    = {ROW_W{1'b0}};
        assign macro_addr = addr_wide[M_AW-1:0];
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (en && !we) begin
          row_sel_reg <= row_sel;
        end
      end

      assign rdata = row_rdata[row_sel_reg][WIDTH-1:0];

      genvar row;
      genvar col;

      // Tie off row selects past the last row
      for (row = ROWS; row < (1 << ROW_W); row = row + 1) begin : g_pad
        assign row_rdata[row] = {(COLS * M_WIDTH) {1'b0}};
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && (row_sel == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [M_WIDTH-1:0] tile_wdata = wdata_pad[col*M_WIDTH+:M_WIDTH];
          wire [M_WIDTH-1:0] tile_rdata;

          assign row_rdata[row][col*M_WIDTH+:M_WIDTH] = tile_rdata;

          if (MACRO == 0) begin : g_m
            fakeram_32x46 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 1) begin : g_m
            fakeram7_64x21 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 2) begin : g_m
            fakeram_64x20 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 3) begin : g_m
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 4) begin : g_m
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 5) begin : g_m
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 6) begin : g_m
            fakeram_256x64 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 7) begin : g_m
            fakeram_256x128 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 8) begin : g_m
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 9) begin : g_m
            fakeram_512x8 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_m
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        end
      end
    end
  endgenerate

endmodule
