// Behavioral models of the ASAP7 fake RAM macros

module ogc_model_sp #(
    parameter DEPTH = 32,
    parameter WIDTH = 32,
    parameter AW    = 5
) (
    input  wire             clk,
    input  wire             ce_in,
    input  wire             we_in,
    input  wire [AW-1:0]    addr_in,
    input  wire [WIDTH-1:0] wd_in,
    output reg  [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem [0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module ogc_model_1r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 32,
    parameter AW    = 5
) (
    input  wire             wclk,
    input  wire             rclk,
    input  wire             wen_in,
    input  wire             ren_in,
    input  wire [AW-1:0]    waddr_in,
    input  wire [AW-1:0]    raddr_in,
    input  wire [WIDTH-1:0] wdata_in,
    input  wire [WIDTH-1:0] wmask_in,
    output reg  [WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem [0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeram_32x46 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [4:0]  addr_in,
    input  wire [45:0] wd_in,
    output wire [45:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(32),
      .WIDTH(46),
      .AW   (5)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x21 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [5:0]  addr_in,
    input  wire [20:0] wd_in,
    output wire [20:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(64),
      .WIDTH(21),
      .AW   (6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_64x20 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [5:0]  addr_in,
    input  wire [19:0] wd_in,
    output wire [19:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(64),
      .WIDTH(20),
      .AW   (6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [5:0]  addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(64),
      .WIDTH(256),
      .AW   (6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [6:0]  addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(128),
      .WIDTH(64),
      .AW   (7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [7:0]  addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(256),
      .WIDTH(32),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x64 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [7:0]  addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(256),
      .WIDTH(64),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x128 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [7:0]  addr_in,
    input  wire [127:0] wd_in,
    output wire [127:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(256),
      .WIDTH(128),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [7:0]  addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(256),
      .WIDTH(256),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_512x8 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [8:0]  addr_in,
    input  wire [7:0] wd_in,
    output wire [7:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(512),
      .WIDTH(8),
      .AW   (9)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [10:0]  addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  ogc_model_sp #(
      .DEPTH(2048),
      .WIDTH(39),
      .AW   (11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_32x46 (
    input  wire           wclk,
    input  wire           rclk,
    input  wire           wen_in,
    input  wire           ren_in,
    input  wire [4:0]  waddr_in,
    input  wire [4:0]  raddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    output wire [45:0] rdata_out
);

  ogc_model_1r1w #(
      .DEPTH(32),
      .WIDTH(46),
      .AW   (5)
  ) u_model (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input  wire           wclk,
    input  wire           rclk,
    input  wire           wen_in,
    input  wire           ren_in,
    input  wire [5:0]  waddr_in,
    input  wire [5:0]  raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);

  ogc_model_1r1w #(
      .DEPTH(64),
      .WIDTH(64),
      .AW   (6)
  ) u_model (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_128x64 (
    input  wire           wclk,
    input  wire           rclk,
    input  wire           wen_in,
    input  wire           ren_in,
    input  wire [6:0]  waddr_in,
    input  wire [6:0]  raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);

  ogc_model_1r1w #(
      .DEPTH(128),
      .WIDTH(64),
      .AW   (7)
  ) u_model (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule
