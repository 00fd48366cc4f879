// AXI4 master shared by the DMA clients

`include "ogc_defines.vh"

module ogc_dma #(
    parameter ADDR_WIDTH  = 40,
    parameter NUM_CLIENTS = `OGC_NUM_CLIENTS,
    parameter RD_BUF_DEPTHS = 40'h10_00_20_40_10,
    parameter RD_OUT_DEPTHS = 10'b01_00_01_10_01,
    parameter WR_SLOTS    = 8,
    parameter RD_CLIENTS  = {NUM_CLIENTS{1'b1}},
    parameter WR_CLIENTS  = {NUM_CLIENTS{1'b1}}
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [                NUM_CLIENTS-1:0] rd_cmd_valid,
    output wire [                NUM_CLIENTS-1:0] rd_cmd_ready,
    input  wire [     NUM_CLIENTS*ADDR_WIDTH-1:0] rd_cmd_addr,
    input  wire [ NUM_CLIENTS*`OGC_DMA_LEN_W-1:0] rd_cmd_len,
    output wire [                NUM_CLIENTS-1:0] rd_data_valid,
    input  wire [                NUM_CLIENTS-1:0] rd_data_ready,
    output wire [NUM_CLIENTS*`OGC_AXI_DATA_W-1:0] rd_data,
    output wire [                NUM_CLIENTS-1:0] rd_data_last,
    output wire [                NUM_CLIENTS-1:0] rd_data_err,
    input  wire [                NUM_CLIENTS-1:0] wr_cmd_valid,
    output wire [                NUM_CLIENTS-1:0] wr_cmd_ready,
    input  wire [     NUM_CLIENTS*ADDR_WIDTH-1:0] wr_cmd_addr,
    input  wire [ NUM_CLIENTS*`OGC_DMA_LEN_W-1:0] wr_cmd_len,
    input  wire [                NUM_CLIENTS-1:0] wr_data_valid,
    output wire [                NUM_CLIENTS-1:0] wr_data_ready,
    input  wire [NUM_CLIENTS*`OGC_AXI_DATA_W-1:0] wr_data,
    input  wire [                NUM_CLIENTS-1:0] wr_data_last,
    output wire [                NUM_CLIENTS-1:0] wr_done_valid,
    output wire [                NUM_CLIENTS-1:0] wr_done_err,
    output wire                                   rd_err_event,
    output wire                                   wr_err_event,
    output wire [              `OGC_AXI_ID_W-1:0] m_axi_awid,
    output wire [                 ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                            7:0] m_axi_awlen,
    output wire [                            2:0] m_axi_awsize,
    output wire [                            1:0] m_axi_awburst,
    output wire                                   m_axi_awvalid,
    input  wire                                   m_axi_awready,
    output wire [            `OGC_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [            `OGC_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                                   m_axi_wlast,
    output wire                                   m_axi_wvalid,
    input  wire                                   m_axi_wready,
    input  wire [              `OGC_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                            1:0] m_axi_bresp,
    input  wire                                   m_axi_bvalid,
    output wire                                   m_axi_bready,
    output wire [              `OGC_AXI_ID_W-1:0] m_axi_arid,
    output wire [                 ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                            7:0] m_axi_arlen,
    output wire [                            2:0] m_axi_arsize,
    output wire [                            1:0] m_axi_arburst,
    output wire                                   m_axi_arvalid,
    input  wire                                   m_axi_arready,
    input  wire [              `OGC_AXI_ID_W-1:0] m_axi_rid,
    input  wire [            `OGC_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                            1:0] m_axi_rresp,
    input  wire                                   m_axi_rlast,
    input  wire                                   m_axi_rvalid,
    output wire                                   m_axi_rready
);

  // Give a client without a read port no share of the receive buffer
  function [8*NUM_CLIENTS-1:0] present_depths;
    input integer unused;
    integer client;
    begin
      present_depths = RD_BUF_DEPTHS;
      for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
        if (!RD_CLIENTS[client]) begin
          present_depths[8*client+:8] = 8'd0;
        end
      end
    end
  endfunction

  localparam [8*NUM_CLIENTS-1:0] RD_DEPTHS = present_depths(0);

  ogc_dma_rd #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .NUM_CLIENTS(NUM_CLIENTS),
      .BUF_DEPTHS (RD_DEPTHS),
      .OUT_DEPTHS (RD_OUT_DEPTHS)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd_addr  (rd_cmd_addr),
      .rd_cmd_len   (rd_cmd_len),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data      (rd_data),
      .rd_data_last (rd_data_last),
      .rd_data_err  (rd_data_err),
      .rd_err_event (rd_err_event),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  ogc_dma_wr #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .NUM_CLIENTS(NUM_CLIENTS),
      .NUM_SLOTS  (WR_SLOTS),
      .CLIENTS    (WR_CLIENTS)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_cmd_valid (wr_cmd_valid),
      .wr_cmd_ready (wr_cmd_ready),
      .wr_cmd_addr  (wr_cmd_addr),
      .wr_cmd_len   (wr_cmd_len),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_data_last (wr_data_last),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err),
      .wr_err_event (wr_err_event),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

endmodule
