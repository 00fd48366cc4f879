// Top-level port checker

module ogc_top_chk #(
    parameter ADDR_WIDTH = 40
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [15:0]           s_axil_awaddr,
    input wire                  s_axil_awvalid,
    input wire                  s_axil_awready,
    input wire [31:0]           s_axil_wdata,
    input wire [3:0]            s_axil_wstrb,
    input wire                  s_axil_wvalid,
    input wire                  s_axil_wready,
    input wire [1:0]            s_axil_bresp,
    input wire                  s_axil_bvalid,
    input wire                  s_axil_bready,
    input wire [15:0]           s_axil_araddr,
    input wire                  s_axil_arvalid,
    input wire                  s_axil_arready,
    input wire [31:0]           s_axil_rdata,
    input wire [1:0]            s_axil_rresp,
    input wire                  s_axil_rvalid,
    input wire                  s_axil_rready,
    input wire [3:0]            m_axi_awid,
    input wire [ADDR_WIDTH-1:0] m_axi_awaddr,
    input wire [7:0]            m_axi_awlen,
    input wire [2:0]            m_axi_awsize,
    input wire [1:0]            m_axi_awburst,
    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [127:0]          m_axi_wdata,
    input wire [15:0]           m_axi_wstrb,
    input wire                  m_axi_wlast,
    input wire                  m_axi_wvalid,
    input wire                  m_axi_wready,
    input wire [3:0]            m_axi_bid,
    input wire [1:0]            m_axi_bresp,
    input wire                  m_axi_bvalid,
    input wire                  m_axi_bready,
    input wire [3:0]            m_axi_arid,
    input wire [ADDR_WIDTH-1:0] m_axi_araddr,
    input wire [7:0]            m_axi_arlen,
    input wire [2:0]            m_axi_arsize,
    input wire [1:0]            m_axi_arburst,
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [3:0]            m_axi_rid,
    input wire [127:0]          m_axi_rdata,
    input wire [1:0]            m_axi_rresp,
    input wire                  m_axi_rlast,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,
    input wire                  irq
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam [13:0] REG_IRQ_STATUS = 14'h0004;
  localparam [13:0] REG_IRQ_MASK = 14'h0005;
  localparam [13:0] REG_CQ_BASE_LO = 14'h0008;
  localparam [13:0] REG_CQ_BASE_HI = 14'h0009;
  localparam [13:0] REG_CQ_LOG2SIZE = 14'h000A;

  default clocking cb @(posedge clk);
  endclocking

  // Failures, read by the testbench
  integer fail_count = 0;
  integer records_count = 0;
  integer irq_reads_count = 0;

  function automatic void report(input string msg);
    fail_count++;
    $error("%s", msg);
  endfunction

  // Delay rst_n by one cycle
  // The units take rst_n through one flop, so they are still in reset in the first cycle after
  // rst_n rises. The copy is kept here to watch the ports of a netlist too.
  reg rst_n_last_reg;
  always @(posedge clk) begin
    rst_n_last_reg <= rst_n;
  end

  // No port offers or accepts a transfer in reset, nor in the cycle after it
  a_reset_quiet: assert property (
      !(rst_n && rst_n_last_reg) |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
                   s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_bready ||
                   m_axi_arvalid || m_axi_rready))
  else
    report($sformatf({"ogc_top_chk: valid or ready output high in reset (axil aw %0d w %0d b %0d ar %0d r %0d,",
                      " axi aw %0d w %0d b %0d ar %0d r %0d)"}, $sampled(s_axil_awready), $sampled(s_axil_wready),
                     $sampled(s_axil_bvalid), $sampled(s_axil_arready), $sampled(s_axil_rvalid),
                     $sampled(m_axi_awvalid), $sampled(m_axi_wvalid), $sampled(m_axi_bready),
                     $sampled(m_axi_arvalid), $sampled(m_axi_rready)));

  // R and B are never stalled
  a_rready_high: assert property (rst_n && rst_n_last_reg |-> m_axi_rready && m_axi_bready)
  else report("ogc_top_chk: m_axi_rready or m_axi_bready low outside reset");

  // Count outstanding read bursts
  integer reads_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= 0;
    end else begin
      reads_open <= reads_open + (m_axi_arvalid && m_axi_arready ? 1 : 0)
                  - (m_axi_rvalid && m_axi_rready && m_axi_rlast ? 1 : 0);
    end
  end

  a_reads_open: assert property (disable iff (!rst_n || !reset_seen) reads_open <= 8)
  else report("ogc_top_chk: more than eight read bursts outstanding");

  // Keep every stored-sum burst inside one 2 KiB context
  wire [ADDR_WIDTH-1:0] comb_ar_last = m_axi_araddr + {{(ADDR_WIDTH - 12) {1'b0}}, m_axi_arlen, 4'hF};
  wire [ADDR_WIDTH-1:0] comb_aw_last = m_axi_awaddr + {{(ADDR_WIDTH - 12) {1'b0}}, m_axi_awlen, 4'hF};

  a_comb_read_in_context: assert property (
      disable iff (!rst_n || !reset_seen) m_axi_arvalid && m_axi_arid == 4'd2 |->
      comb_ar_last[ADDR_WIDTH-1:11] == m_axi_araddr[ADDR_WIDTH-1:11])
  else report($sformatf("ogc_top_chk: stored-sum read at 0x%0h of %0d beats crosses a context boundary",
                        $sampled(m_axi_araddr), $sampled(m_axi_arlen) + 1));

  a_comb_write_in_context: assert property (
      disable iff (!rst_n || !reset_seen) m_axi_awvalid && m_axi_awid == 4'd2 |->
      comb_aw_last[ADDR_WIDTH-1:11] == m_axi_awaddr[ADDR_WIDTH-1:11])
  else report($sformatf("ogc_top_chk: stored-sum write at 0x%0h of %0d beats crosses a context boundary",
                        $sampled(m_axi_awaddr), $sampled(m_axi_awlen) + 1));

  // Shadow the register writes
  reg [15:0] wr_addr_reg;
  reg        wr_addr_seen;
  reg [31:0] wr_data_reg;
  reg [3:0]  wr_strb_reg;
  reg        wr_data_seen;
  reg [31:0] irq_mask_shadow;
  reg [31:0] cq_base_lo_shadow;
  reg [31:0] cq_base_hi_shadow;
  reg [3:0]  cq_log2size_shadow;
  reg [3:0]  ring_log2size_shadow[4];
  reg [7:0]  ring_prod_shadow[4];
  reg [255:0] pending[4];
  reg        mask_quiet_reg;
  reg [3:0]            aw_id_q[$];
  reg [ADDR_WIDTH-1:0] aw_addr_q[$];
  integer              beat_count;
  reg [127:0]          w_data_q[$];
  reg [15:0]           w_strb_q[$];
  reg                  w_last_q[$];

  wire [15:0] wr_addr_now = s_axil_awvalid && s_axil_awready ? s_axil_awaddr : wr_addr_reg;
  wire        irq_write_open = (wr_addr_seen || (s_axil_awvalid && s_axil_awready)) &&
                               (wr_addr_now[15:2] == REG_IRQ_STATUS || wr_addr_now[15:2] == REG_IRQ_MASK);
  wire        mask_write_open = (wr_addr_seen || (s_axil_awvalid && s_axil_awready)) &&
                                (wr_addr_now[15:2] == REG_IRQ_MASK);

  function automatic [31:0] merge(input [31:0] old, input [31:0] data, input [3:0] strb);
    integer b;
    begin
      merge = old;
      for (b = 0; b < 4; b = b + 1) if (strb[b]) merge[8*b+:8] = data[8*b+:8];
    end
  endfunction

  integer r;
  integer i;
  integer size;
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_addr_seen <= 1'b0;
      wr_data_seen <= 1'b0;
      mask_quiet_reg <= 1'b0;
      aw_id_q = {};
      aw_addr_q = {};
      w_data_q = {};
      w_strb_q = {};
      w_last_q = {};
      beat_count = 0;
      irq_mask_shadow <= 32'd0;
      cq_base_lo_shadow <= 32'd0;
      cq_base_hi_shadow <= 32'd0;
      cq_log2size_shadow <= 4'd0;
      for (r = 0; r < 4; r = r + 1) begin
        ring_log2size_shadow[r] <= 4'd0;
        ring_prod_shadow[r] <= 8'd0;
        pending[r] = 256'd0;
      end
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        wr_addr_reg <= s_axil_awaddr;
        wr_addr_seen <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        wr_data_reg <= s_axil_wdata;
        wr_strb_reg <= s_axil_wstrb;
        wr_data_seen <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        wr_addr_seen <= 1'b0;
        wr_data_seen <= 1'b0;
        if (s_axil_bresp == 2'b00) begin
          case (wr_addr_reg[15:2])
            REG_IRQ_MASK: irq_mask_shadow <= merge(irq_mask_shadow, wr_data_reg, wr_strb_reg);
            REG_CQ_BASE_LO: cq_base_lo_shadow <= merge(cq_base_lo_shadow, wr_data_reg, wr_strb_reg);
            REG_CQ_BASE_HI: cq_base_hi_shadow <= merge(cq_base_hi_shadow, wr_data_reg, wr_strb_reg);
            REG_CQ_LOG2SIZE: if (wr_strb_reg[0]) cq_log2size_shadow <= wr_data_reg[3:0];
            default: ;
          endcase
          for (r = 0; r < 4; r = r + 1) begin
            if (wr_addr_reg[15:2] == ((16'h0108 + 16'h20 * r) >> 2) && wr_strb_reg[0])
              ring_log2size_shadow[r] <= wr_data_reg[3:0];
            if (wr_addr_reg[15:2] == ((16'h010C + 16'h20 * r) >> 2) && wr_strb_reg[0]) begin
              // Mark the newly posted indices, over all 256 before the size is set
              size = ring_log2size_shadow[r] == 0 ? 256 : 1 << ring_log2size_shadow[r];
              i = ring_prod_shadow[r];
              while ((i % size) != (wr_data_reg[7:0] % size)) begin
                if (pending[r][i%size])
                  report($sformatf("ogc_top_chk: ring %0d index %0d reposted while its job is outstanding",
                         r, i % size));
                pending[r][i%size] = 1'b1;
                i = i + 1;
              end
              ring_prod_shadow[r] <= wr_data_reg[7:0] % size;
            end
          end
        end
      end
      mask_quiet_reg <= (irq_mask_shadow[6:0] == 7'd0) && !mask_write_open;

      // Take completion records out of the write stream
      if (m_axi_awvalid && m_axi_awready) begin
        aw_id_q.push_back(m_axi_awid);
        aw_addr_q.push_back(m_axi_awaddr);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_data_q.push_back(m_axi_wdata);
        w_strb_q.push_back(m_axi_wstrb);
        w_last_q.push_back(m_axi_wlast);
      end
      while (aw_id_q.size() != 0 && w_data_q.size() != 0) begin
        if (aw_id_q[0] == 4'd0 && in_cq(aw_addr_q[0] + 16 * beat_count) && w_strb_q[0][7:4] == 4'hF)
          record_seen(w_data_q[0][41:40], w_data_q[0][39:32]);
        if (w_last_q[0]) begin
          void'(aw_id_q.pop_front());
          void'(aw_addr_q.pop_front());
          beat_count = 0;
        end else begin
          beat_count = beat_count + 1;
        end
        void'(w_data_q.pop_front());
        void'(w_strb_q.pop_front());
        void'(w_last_q.pop_front());
      end
    end
  end

  function automatic bit in_cq(input [ADDR_WIDTH-1:0] addr);
    reg [63:0] base;
    reg [63:0] top;
    begin
      base = {cq_base_hi_shadow, cq_base_lo_shadow[31:4], 4'd0};
      base = base & ((64'd1 << ADDR_WIDTH) - 1);
      top = base + (64'd16 << cq_log2size_shadow);
      in_cq = (64'(addr) >= base) && (64'(addr) < top);
    end
  endfunction

  task automatic record_seen(input [1:0] ring, input [7:0] index);
    if (!pending[ring][index])
      report($sformatf("ogc_top_chk: completion record for ring %0d index %0d, which has no outstanding job",
             ring, index));
    pending[ring][index] = 1'b0;
    records_count++;
  endtask

  // Interrupt against status and mask
  reg [15:0] rd_addr_reg;
  reg        rd_irq_at_accept;
  reg        rd_clean;
  reg        check_irq_next;
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_clean <= 1'b0;
      check_irq_next <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        rd_addr_reg <= s_axil_araddr;
        rd_irq_at_accept <= irq;
        rd_clean <= !irq_write_open;
      end else if (irq_write_open) begin
        rd_clean <= 1'b0;
      end
      check_irq_next <= 1'b0;
      if (s_axil_rvalid && s_axil_rready && rd_addr_reg[15:2] == REG_IRQ_STATUS &&
          s_axil_rresp == 2'b00 && rd_clean && !irq_write_open) begin
        if (rd_irq_at_accept && (s_axil_rdata[6:0] & irq_mask_shadow[6:0]) == 7'd0)
          report($sformatf("ogc_top_chk: irq was high but IRQ_STATUS 0x%0h AND IRQ_MASK 0x%0h is zero",
                 s_axil_rdata, irq_mask_shadow));
        check_irq_next <= (s_axil_rdata[6:0] & irq_mask_shadow[6:0]) != 7'd0;
        irq_reads_count++;
      end
      if (check_irq_next && !irq && !irq_write_open)
        report("ogc_top_chk: IRQ_STATUS AND IRQ_MASK is nonzero but irq is low");
    end
  end

  a_irq_masked: assert property (disable iff (!rst_n || !reset_seen) mask_quiet_reg && $past(mask_quiet_reg) |-> !irq)
  else report("ogc_top_chk: irq high with IRQ_MASK zero");

endmodule
