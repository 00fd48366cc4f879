// AXI4 master port checker

module ogc_axi_chk #(
    parameter ADDR_WIDTH         = 40,
    parameter ID_WIDTH           = 4,
    parameter MAX_BEATS          = 16,
    parameter MAX_RD_OUTSTANDING = 8
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [  ID_WIDTH-1:0] m_axi_awid,
    input wire [ADDR_WIDTH-1:0] m_axi_awaddr,
    input wire [           7:0] m_axi_awlen,
    input wire [           2:0] m_axi_awsize,
    input wire [           1:0] m_axi_awburst,
    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [         127:0] m_axi_wdata,
    input wire [          15:0] m_axi_wstrb,
    input wire                  m_axi_wlast,
    input wire                  m_axi_wvalid,
    input wire                  m_axi_wready,
    input wire [  ID_WIDTH-1:0] m_axi_bid,
    input wire [           1:0] m_axi_bresp,
    input wire                  m_axi_bvalid,
    input wire                  m_axi_bready,
    input wire [  ID_WIDTH-1:0] m_axi_arid,
    input wire [ADDR_WIDTH-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire [           2:0] m_axi_arsize,
    input wire [           1:0] m_axi_arburst,
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [  ID_WIDTH-1:0] m_axi_rid,
    input wire [         127:0] m_axi_rdata,
    input wire [           1:0] m_axi_rresp,
    input wire                  m_axi_rlast,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam NUM_IDS = 1 << ID_WIDTH;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire b_hs = m_axi_bvalid && m_axi_bready;
  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire r_hs = m_axi_rvalid && m_axi_rready;

  // Payload holds until the handshake
  //
  // Each antecedent takes the sampled reset too. disable iff reads the reset
  // as it stands after the edge where a reset of one cycle ends, which would
  // start an attempt there from a beat that the reset took away.
  a_aw_stable: assert property (rst_n && m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}));
  a_w_stable: assert property (rst_n && m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}));
  a_ar_stable: assert property (rst_n && m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}));
  a_r_stable: assert property (rst_n && m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}));
  a_b_stable: assert property (rst_n && m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid &&
      $stable({m_axi_bid, m_axi_bresp}));

  // Burst shape
  a_aw_size: assert property (m_axi_awvalid |-> m_axi_awsize == 3'd4);
  a_ar_size: assert property (m_axi_arvalid |-> m_axi_arsize == 3'd4);
  a_aw_incr: assert property (m_axi_awvalid |-> m_axi_awburst == 2'b01);
  a_ar_incr: assert property (m_axi_arvalid |-> m_axi_arburst == 2'b01);
  a_aw_len: assert property (m_axi_awvalid |-> m_axi_awlen < MAX_BEATS);
  a_ar_len: assert property (m_axi_arvalid |-> m_axi_arlen < MAX_BEATS);
  a_aw_aligned: assert property (m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'd0);
  a_ar_aligned: assert property (m_axi_arvalid |-> m_axi_araddr[3:0] == 4'd0);
  a_aw_4k: assert property (m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen} < 9'd256);
  a_ar_4k: assert property (m_axi_arvalid |-> {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256);

  // Ready on R and B outside reset, from the second cycle after it
  // The top holds both low in the first cycle after rst_n rises, while its units are still in
  // reset.
  reg rst_n_last_reg;
  always @(posedge clk) begin
    rst_n_last_reg <= rst_n;
  end

  a_rready: assert property (rst_n && rst_n_last_reg |-> m_axi_rready);
  a_bready: assert property (rst_n && rst_n_last_reg |-> m_axi_bready);

  // Nothing offered once a reset edge has been seen
  bit reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_edge_seen <= 1'b1;
  end

  a_reset_quiet: assert property (@(posedge clk) disable iff (1'b0)
      !rst_n && $past(!rst_n) && reset_edge_seen |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);

  // Count read bursts from AR to their last beat
  int rd_outstanding;
  int rd_outstanding_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_outstanding <= 0;
    end else begin
      rd_outstanding <= rd_outstanding + (ar_hs ? 1 : 0) - ((r_hs && m_axi_rlast) ? 1 : 0);
    end
  end

  initial rd_outstanding_max = 0;
  always @(posedge clk) begin
    if (rst_n && rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
  end

  a_rd_outstanding: assert property (rd_outstanding <= MAX_RD_OUTSTANDING);
  a_rd_outstanding_min: assert property (rd_outstanding >= 0);

  // WLAST on the beat AWLEN names, with W in AW order
  int  aw_lens[$];
  int  w_lens[$];
  int  w_count;
  bit  wlast_bad;
  int  b_expected;

  always @(posedge clk) begin
    wlast_bad = 1'b0;
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_count    = 0;
      b_expected = 0;
    end else begin
      if (aw_hs) aw_lens.push_back(int'(m_axi_awlen) + 1);
      if (w_hs) begin
        w_count++;
        if (aw_lens.size() > w_lens.size() && (m_axi_wlast != (w_count == aw_lens[w_lens.size()]))) begin
          wlast_bad = 1'b1;
        end
        if (m_axi_wlast) begin
          w_lens.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens[0] != w_lens[0]) wlast_bad = 1'b1;
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
        b_expected++;
      end
      if (b_hs) b_expected--;
    end
  end

  a_wlast: assert property (!wlast_bad);
  a_b_after_w: assert property (b_expected >= 0);

  // R beats per burst, in order within an ID
  int r_lens[NUM_IDS][$];
  int r_count[NUM_IDS];
  bit rlast_bad;

  always @(posedge clk) begin
    rlast_bad = 1'b0;
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        r_lens[id].delete();
        r_count[id] = 0;
      end
    end else begin
      if (ar_hs) r_lens[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
      if (r_hs) begin
        if (r_lens[m_axi_rid].size() == 0) begin
          rlast_bad = 1'b1;
        end else begin
          r_count[m_axi_rid]++;
          if (m_axi_rlast != (r_count[m_axi_rid] == r_lens[m_axi_rid][0])) rlast_bad = 1'b1;
          if (m_axi_rlast) begin
            void'(r_lens[m_axi_rid].pop_front());
            r_count[m_axi_rid] = 0;
          end
        end
      end
    end
  end

  a_rlast: assert property (!rlast_bad);

  // Coverage points
  c_eight_reads: cover property (rd_outstanding == MAX_RD_OUTSTANDING);
  c_read_16: cover property (ar_hs && m_axi_arlen == 8'd15);
  c_write_partial: cover property (w_hs && m_axi_wstrb != 16'hffff);

endmodule
