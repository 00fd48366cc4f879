// Top-level port cover points

`include "ogc_defines.vh"

module ogc_cover_top #(
    parameter ADDR_WIDTH  = 40,
    parameter ENABLE_COMB = 1
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [15:0]           s_axil_awaddr,
    input wire                  s_axil_awvalid,
    input wire                  s_axil_awready,
    input wire [1:0]            s_axil_bresp,
    input wire                  s_axil_bvalid,
    input wire                  s_axil_bready,
    input wire [15:0]           s_axil_araddr,
    input wire                  s_axil_arvalid,
    input wire                  s_axil_arready,
    input wire [1:0]            s_axil_rresp,
    input wire                  s_axil_rvalid,
    input wire                  s_axil_rready,
    input wire [3:0]            m_axi_awid,
    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [3:0]            m_axi_bid,
    input wire [1:0]            m_axi_bresp,
    input wire                  m_axi_bvalid,
    input wire                  m_axi_bready,
    input wire [3:0]            m_axi_arid,
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [3:0]            m_axi_rid,
    input wire [1:0]            m_axi_rresp,
    input wire                  m_axi_rlast,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,
    input wire                  seq_abort_decode,
    input wire                  dispatch_blocked,
    input wire [3:0]            seq_fe_state,
    input wire                  seq_fe_seg,
    input wire                  dec_job_fire,
    input wire [`OGC_JOB_W-1:0] dec_job_id,
    input wire [1:0]            dec_job_comb_op,
    input wire [4:0]            dec_job_comb_ctx,
    input wire [2:0]            seq_be_state,
    input wire [`OGC_JOB_W-1:0] seq_be_job,
    input wire                  seq_retry_armed,
    input wire                  seq_second_pass,
    input wire [31:0]           comb_busy,
    input wire                  dec_job_search,
    input wire [3:0]            dec_job_nent,
    input wire [2:0]            dec_job_nrnti,
    input wire                  dec_start,
    input wire                  dec_dl,
    input wire                  verdict_valid,
    input wire                  verdict_pass,
    input wire                  verdict_early,
    input wire [1:0]            verdict_rnti
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam [3:0] FE_IDLE = 4'd0;
  localparam [3:0] FE_REPORT = 4'd8;
  localparam [2:0] BE_DEC = 3'd1;
  localparam [2:0] BE_STOP = 3'd4;

  // Register codes, 0 for an unmapped address
  localparam [6:0] R_NONE = 7'd0;
  localparam [6:0] R_ID = 7'd1;
  localparam [6:0] R_BUILD = 7'd2;
  localparam [6:0] R_IRQ_STATUS = 7'd3;
  localparam [6:0] R_IRQ_MASK = 7'd4;
  localparam [6:0] R_FATAL = 7'd5;
  localparam [6:0] R_CQ_BASE_LO = 7'd6;
  localparam [6:0] R_CQ_BASE_HI = 7'd7;
  localparam [6:0] R_CQ_LOG2SIZE = 7'd8;
  localparam [6:0] R_CQ_PROD = 7'd9;
  localparam [6:0] R_CQ_CONS = 7'd10;
  localparam [6:0] R_ABORT_REQ = 7'd11;
  localparam [6:0] R_ABORT_STATUS = 7'd12;
  localparam [6:0] R_COMB_BASE_LO = 7'd13;
  localparam [6:0] R_COMB_BASE_HI = 7'd14;
  localparam [6:0] R_COMB_TIMEOUT = 7'd15;
  localparam [6:0] R_SLOT_TICK = 7'd16;
  localparam [6:0] R_LAST_DEC = 7'd17;
  localparam [6:0] R_CTX_STATE = 7'd18;
  localparam [6:0] R_CTX_TICK = 7'd19;
  localparam [6:0] R_CNT_FETCH = 7'd20;
  localparam [6:0] R_CNT_RD = 7'd21;
  localparam [6:0] R_CNT_WR = 7'd22;
  // Counters of status s at 24 + s, ring registers at 32 + 8 ring + register
  localparam [6:0] R_CNT_STATUS = 7'd24;
  localparam [6:0] R_RING = 7'd32;

  function automatic [6:0] reg_code(input [15:0] addr);
    reg_code = R_NONE;
    if (addr[15:12] == 4'd0 && addr[1:0] == 2'd0) begin
      case (addr[11:0])
        12'h000: reg_code = R_ID;
        12'h004: reg_code = R_BUILD;
        12'h010: reg_code = R_IRQ_STATUS;
        12'h014: reg_code = R_IRQ_MASK;
        12'h018: reg_code = R_FATAL;
        12'h020: reg_code = R_CQ_BASE_LO;
        12'h024: reg_code = R_CQ_BASE_HI;
        12'h028: reg_code = R_CQ_LOG2SIZE;
        12'h02C: reg_code = R_CQ_PROD;
        12'h030: reg_code = R_CQ_CONS;
        12'h040: reg_code = R_ABORT_REQ;
        12'h044: reg_code = R_ABORT_STATUS;
        12'h050: reg_code = R_COMB_BASE_LO;
        12'h054: reg_code = R_COMB_BASE_HI;
        12'h058: reg_code = R_COMB_TIMEOUT;
        12'h05C: reg_code = R_SLOT_TICK;
        12'h060: reg_code = R_LAST_DEC;
        12'h220: reg_code = R_CNT_FETCH;
        12'h224: reg_code = R_CNT_RD;
        12'h228: reg_code = R_CNT_WR;
        default: begin
          if (addr[11:8] == 4'h4) reg_code = addr[2] ? R_CTX_TICK : R_CTX_STATE;
          else if (addr[11:5] == 7'h10) reg_code = R_CNT_STATUS + {4'd0, addr[4:2]};
          else if (addr[11:7] == 5'h02 && addr[4:2] != 3'd7)
            reg_code = R_RING + {2'd0, addr[6:5], addr[4:2]};
        end
      endcase
    end
  endfunction

  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire [6:0] read_code = reg_code(s_axil_araddr);
  wire [6:0] write_code = reg_code(s_axil_awaddr);

  // Every register read and every writable register written
  covergroup cg_regs_read @(posedge clk iff (rst_n && ar_fire));
    cp_regs_read: coverpoint read_code {
      bins id = {R_ID};
      bins build = {R_BUILD};
      bins irq_status = {R_IRQ_STATUS};
      bins irq_mask = {R_IRQ_MASK};
      bins fatal = {R_FATAL};
      bins cq_base_lo = {R_CQ_BASE_LO};
      bins cq_base_hi = {R_CQ_BASE_HI};
      bins cq_log2size = {R_CQ_LOG2SIZE};
      bins cq_prod = {R_CQ_PROD};
      bins cq_cons = {R_CQ_CONS};
      bins abort_req = {R_ABORT_REQ};
      bins abort_status = {R_ABORT_STATUS};
      bins comb_base_lo = {R_COMB_BASE_LO};
      bins comb_base_hi = {R_COMB_BASE_HI};
      bins comb_timeout = {R_COMB_TIMEOUT};
      bins slot_tick = {R_SLOT_TICK};
      bins last_dec_cycles = {R_LAST_DEC};
      bins comb_ctx_state = {R_CTX_STATE};
      bins comb_ctx_tick = {R_CTX_TICK};
      bins cnt_fetch_err = {R_CNT_FETCH};
      bins cnt_rd_err = {R_CNT_RD};
      bins cnt_wr_err = {R_CNT_WR};
      bins cnt_status[] = {[R_CNT_STATUS:R_CNT_STATUS+7]};
      bins ring_base_lo[] = {R_RING + 0, R_RING + 8, R_RING + 16, R_RING + 24};
      bins ring_base_hi[] = {R_RING + 1, R_RING + 9, R_RING + 17, R_RING + 25};
      bins ring_log2size[] = {R_RING + 2, R_RING + 10, R_RING + 18, R_RING + 26};
      bins ring_prod[] = {R_RING + 3, R_RING + 11, R_RING + 19, R_RING + 27};
      bins ring_cons[] = {R_RING + 4, R_RING + 12, R_RING + 20, R_RING + 28};
      bins ring_ctrl[] = {R_RING + 5, R_RING + 13, R_RING + 21, R_RING + 29};
      bins ring_status[] = {R_RING + 6, R_RING + 14, R_RING + 22, R_RING + 30};
    }
  endgroup

  covergroup cg_regs_write @(posedge clk iff (rst_n && aw_fire));
    cp_regs_write: coverpoint write_code {
      bins irq_status = {R_IRQ_STATUS};
      bins irq_mask = {R_IRQ_MASK};
      bins cq_base_lo = {R_CQ_BASE_LO};
      bins cq_base_hi = {R_CQ_BASE_HI};
      bins cq_log2size = {R_CQ_LOG2SIZE};
      bins cq_cons = {R_CQ_CONS};
      bins abort_req = {R_ABORT_REQ};
      bins comb_base_lo = {R_COMB_BASE_LO};
      bins comb_base_hi = {R_COMB_BASE_HI};
      bins comb_timeout = {R_COMB_TIMEOUT};
      bins slot_tick = {R_SLOT_TICK};
      bins cnt_fetch_err = {R_CNT_FETCH};
      bins cnt_rd_err = {R_CNT_RD};
      bins cnt_wr_err = {R_CNT_WR};
      bins cnt_status[] = {[R_CNT_STATUS:R_CNT_STATUS+7]};
      bins ring_base_lo[] = {R_RING + 0, R_RING + 8, R_RING + 16, R_RING + 24};
      bins ring_base_hi[] = {R_RING + 1, R_RING + 9, R_RING + 17, R_RING + 25};
      bins ring_log2size[] = {R_RING + 2, R_RING + 10, R_RING + 18, R_RING + 26};
      bins ring_prod[] = {R_RING + 3, R_RING + 11, R_RING + 19, R_RING + 27};
      bins ring_ctrl[] = {R_RING + 5, R_RING + 13, R_RING + 21, R_RING + 29};
    }
  endgroup

  cg_regs_read cg_regs_read_inst = new;
  cg_regs_write cg_regs_write_inst = new;

  // Register port answers
  wire read_only = (write_code == R_ID) || (write_code == R_BUILD) || (write_code == R_FATAL) ||
                   (write_code == R_CQ_PROD) || (write_code == R_ABORT_STATUS) ||
                   (write_code == R_LAST_DEC) || (write_code == R_CTX_STATE) ||
                   (write_code == R_CTX_TICK) ||
                   (write_code >= R_RING && (write_code[2:0] == 3'd4 || write_code[2:0] == 3'd6));

  cp_regs_write_ro: cover property (aw_fire && read_only);
  cp_regs_read_slverr: cover property (s_axil_rvalid && s_axil_rready && s_axil_rresp == `OGC_RESP_SLVERR);
  cp_regs_write_slverr: cover property (s_axil_bvalid && s_axil_bready && s_axil_bresp == `OGC_RESP_SLVERR);
  cp_regs_read_alias: cover property (ar_fire && s_axil_araddr[15:12] != 4'd0);
  cp_regs_read_beside_write: cover property (ar_fire && aw_fire);

  // Count open bursts per ID on the master port
  wire ar_fire_m = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_fire_m = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  reg [5:0] reads_open_reg [0:15];
  reg [5:0] writes_open_reg[0:15];
  integer id;

  always @(posedge clk) begin
    for (id = 0; id < 16; id = id + 1) begin
      if (!rst_n) begin
        reads_open_reg[id]  <= 6'd0;
        writes_open_reg[id] <= 6'd0;
      end else begin
        reads_open_reg[id] <= reads_open_reg[id] + ((ar_fire_m && m_axi_arid == id) ? 6'd1 : 6'd0) -
            ((r_end && m_axi_rid == id) ? 6'd1 : 6'd0);
        writes_open_reg[id] <= writes_open_reg[id] + ((aw_fire_m && m_axi_awid == id) ? 6'd1 : 6'd0) -
            ((b_fire && m_axi_bid == id) ? 6'd1 : 6'd0);
      end
    end
  end

  reg any_read_open;
  reg any_write_open;
  always @(*) begin
    any_read_open  = 1'b0;
    any_write_open = 1'b0;
    for (id = 0; id < 16; id = id + 1) begin
      any_read_open  = any_read_open || (reads_open_reg[id] != 6'd0);
      any_write_open = any_write_open || (writes_open_reg[id] != 6'd0);
    end
  end

  // Resets with bursts open, sampled in the first cycle of the reset. The
  // previous reset level starts low so that the random start state cannot
  // look like a reset in mid-traffic.
  bit rst_prev = 1'b0;
  always @(posedge clk) rst_prev <= rst_n;
  wire reset_begins = !rst_n && rst_prev;
  cp_reset_reads_open: cover property (disable iff (1'b0) reset_begins && any_read_open);
  cp_reset_writes_open: cover property (disable iff (1'b0) reset_begins && any_write_open);
  cp_comb_reset_spill: cover property (disable iff (1'b0)
      reset_begins && writes_open_reg[`OGC_CLIENT_COMB] != 6'd0);

  // Error responses
  wire r_fire = m_axi_rvalid && m_axi_rready;
  cp_err_read_slverr: cover property (r_fire && m_axi_rresp == `OGC_RESP_SLVERR);
  cp_err_read_decerr: cover property (r_fire && m_axi_rresp == `OGC_RESP_DECERR);
  cp_err_write_slverr: cover property (b_fire && m_axi_bresp == `OGC_RESP_SLVERR);
  cp_err_write_decerr: cover property (b_fire && m_axi_bresp == `OGC_RESP_DECERR);

  // Read beats back to back in one burst, and two IDs interleaved
  cp_dma_read_back_to_back: cover property (r_fire && $past(r_fire) && !$past(m_axi_rlast) &&
                                            m_axi_rid == $past(m_axi_rid));
  cp_dma_read_interleave: cover property (r_fire && $past(r_fire) && !$past(m_axi_rlast) &&
                                          m_axi_rid != $past(m_axi_rid));

  // Prefetch of stored sums open beside a burst of every other reader
  wire sums_open = reads_open_reg[`OGC_CLIENT_COMB] != 6'd0;
  cp_comb_prefetch_beside_desc: cover property (sums_open && reads_open_reg[`OGC_CLIENT_JOBQ] != 6'd0);
  cp_comb_prefetch_beside_llr: cover property (sums_open && reads_open_reg[`OGC_CLIENT_RREC] != 6'd0);
  cp_comb_prefetch_beside_enc: cover property (sums_open && reads_open_reg[`OGC_CLIENT_ENC] != 6'd0);

  // Abort of a running decode while stored sums are written
  cp_comb_abort_decode_spill: cover property (seq_abort_decode &&
                                              writes_open_reg[`OGC_CLIENT_COMB] != 6'd0);

  // Combining job held on a busy context beside a segmented job
  cp_comb_wait_seg: cover property (dispatch_blocked && seq_fe_seg && seq_fe_state != FE_IDLE &&
                                    seq_fe_state != FE_REPORT);

  // Context of each dispatched decode, by job entry
  localparam JOBS = 1 << `OGC_JOB_W;
  reg [4:0] job_ctx_reg [0:JOBS-1];
  reg       job_comb_reg[0:JOBS-1];
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < JOBS; entry = entry + 1) job_comb_reg[entry] <= 1'b0;
    end else if (dec_job_fire) begin
      job_ctx_reg[dec_job_id]  <= dec_job_comb_ctx;
      job_comb_reg[dec_job_id] <= dec_job_comb_op != `OGC_COMB_NONE;
    end
  end

  // Context state read while the decoder runs a pass of a retried combining codeword on it
  wire [4:0] read_ctx = s_axil_araddr[7:3];
  wire comb_in_decode = seq_be_state == BE_DEC && job_comb_reg[seq_be_job] && job_ctx_reg[seq_be_job] == read_ctx;
  wire ctx_state_read = ar_fire && read_code == R_CTX_STATE;
  reg read_first_reg;
  reg read_second_reg;
  reg [4:0] read_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_first_reg  <= 1'b0;
      read_second_reg <= 1'b0;
    end else begin
      read_first_reg  <= ctx_state_read && comb_in_decode && seq_retry_armed;
      read_second_reg <= ctx_state_read && comb_in_decode && seq_second_pass;
    end
    read_ctx_reg <= read_ctx;
  end

  // The register returns the context one cycle after its address is taken
  wire retry_read_busy_first = read_first_reg && comb_busy[read_ctx_reg];
  wire retry_read_busy_second = read_second_reg && comb_busy[read_ctx_reg];
  cp_comb_retry_read_busy: cover property (retry_read_busy_second);

  // Combining codeword between its failing first verdict and its second pass
  wire [4:0] be_ctx = job_ctx_reg[seq_be_job];
  wire retry_stop_comb = seq_be_state == BE_STOP && job_comb_reg[seq_be_job];
  wire retry_stop_busy = retry_stop_comb && comb_busy[be_ctx];

  // Search jobs dispatched with each RNTI count, and with fourteen entries
  wire search_fire = dec_job_fire && dec_job_search;
  cp_search_nrnti1: cover property (search_fire && dec_job_nrnti == 3'd1);
  cp_search_nrnti2: cover property (search_fire && dec_job_nrnti == 3'd2);
  cp_search_nrnti3: cover property (search_fire && dec_job_nrnti == 3'd3);
  cp_search_nrnti4: cover property (search_fire && dec_job_nrnti == 3'd4);
  cp_search_nent14: cover property (search_fire && dec_job_nent == 4'd14);

  // Keep the mode of the decode in flight, because the verdict comes long after dec_start
  reg downlink_reg;

  always @(posedge clk) begin
    if (!rst_n) downlink_reg <= 1'b0;
    else if (dec_start) downlink_reg <= dec_dl;
  end

  // Search hits on each RNTI index, and an entry that stopped early
  wire search_hit = verdict_valid && verdict_pass && downlink_reg;
  cp_search_hit_rnti0: cover property (search_hit && verdict_rnti == 2'd0);
  cp_search_hit_rnti1: cover property (search_hit && verdict_rnti == 2'd1);
  cp_search_hit_rnti2: cover property (search_hit && verdict_rnti == 2'd2);
  cp_search_hit_rnti3: cover property (search_hit && verdict_rnti == 2'd3);
  cp_search_early: cover property (verdict_valid && verdict_early && downlink_reg);

  // Context registers read in each build
  wire ctx_read = ar_fire && (read_code == R_CTX_STATE || read_code == R_CTX_TICK);
  generate
    if (ENABLE_COMB != 0) begin : g_comb
      cp_build_default_ctx_read: cover property (ctx_read);
    end else begin : g_no_comb
      cp_build_small_ctx_read: cover property (ctx_read);
    end
  endgenerate

endmodule

bind ogc_top ogc_cover_top #(
    .ADDR_WIDTH (ADDR_WIDTH),
    .ENABLE_COMB(ENABLE_COMB)
) u_cover_top (
    .seq_abort_decode(u_seq.u_back.abort_be),
    .dispatch_blocked(u_jobq.u_dispatch.dec_blocked),
    .seq_fe_state    (u_seq.u_front.fe_state_reg),
    .seq_fe_seg      (u_seq.u_front.fe_seg_reg),
    .dec_job_fire    (u_seq.dec_job_valid && u_seq.dec_job_ready),
    .dec_job_id      (u_seq.dec_job_id),
    .dec_job_comb_op (u_seq.dec_job_comb_op),
    .dec_job_comb_ctx(u_seq.dec_job_comb_ctx),
    .seq_be_state    (u_seq.u_back.be_state_reg),
    .seq_be_job      (u_seq.slot_id_reg[u_seq.u_back.be_slot_reg]),
    .seq_retry_armed (u_seq.u_back.retry_armed_reg),
    .seq_second_pass (u_seq.u_back.second_pass_reg),
    .comb_busy       (u_jobq.comb_busy),
    .*
);
