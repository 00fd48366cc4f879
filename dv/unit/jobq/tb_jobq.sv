// Job queue and register file testbench

module tb_jobq;

  parameter ENABLE_ENC = 1;
  parameter ENABLE_COMB = 1;
  parameter MAX_L = 8;

  localparam AW = 40;
  localparam longint unsigned CQ_BASE = 64'h00_4000_0000;
  localparam longint unsigned RING_BASE0 = 64'h00_1000_0000;
  localparam longint unsigned RING_STRIDE = 64'h00_0100_0000;

  // Register addresses
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_BUILD = 16'h0004;
  localparam logic [15:0] R_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] R_IRQ_MASK = 16'h0014;
  localparam logic [15:0] R_FATAL = 16'h0018;
  localparam logic [15:0] R_CQ_BASE_LO = 16'h0020;
  localparam logic [15:0] R_CQ_BASE_HI = 16'h0024;
  localparam logic [15:0] R_CQ_LOG2SIZE = 16'h0028;
  localparam logic [15:0] R_CQ_PROD = 16'h002C;
  localparam logic [15:0] R_CQ_CONS = 16'h0030;
  localparam logic [15:0] R_ABORT_REQ = 16'h0040;
  localparam logic [15:0] R_ABORT_STATUS = 16'h0044;
  localparam logic [15:0] R_COMB_BASE_LO = 16'h0050;
  localparam logic [15:0] R_COMB_BASE_HI = 16'h0054;
  localparam logic [15:0] R_COMB_TIMEOUT = 16'h0058;
  localparam logic [15:0] R_SLOT_TICK = 16'h005C;
  localparam logic [15:0] R_LAST_DEC = 16'h0060;
  localparam logic [15:0] R_CNT_STATUS = 16'h0200;
  localparam logic [15:0] R_CNT_FETCH_ERR = 16'h0220;
  localparam logic [15:0] R_CNT_RD_ERR = 16'h0224;
  localparam logic [15:0] R_CNT_WR_ERR = 16'h0228;
  localparam logic [15:0] R_CNT_RETRY = 16'h022C;
  localparam logic [15:0] R_CNT_SRCH_ENT = 16'h0230;
  localparam logic [15:0] R_CNT_SRCH_EARLY = 16'h0234;
  localparam logic [15:0] R_CNT_SRCH_HIT = 16'h0238;
  localparam logic [15:0] R_CNT_SHORT = 16'h023C;
  localparam logic [15:0] MAP_VERSION = 16'd4;

  function automatic logic [15:0] ring_reg(int ring, int offset);
    return 16'h0100 + 16'(ring * 32 + offset);
  endfunction

  localparam int RING_BASE_LO = 'h00;
  localparam int RING_BASE_HI = 'h04;
  localparam int RING_LOG2SIZE = 'h08;
  localparam int RING_PROD = 'h0C;
  localparam int RING_CONS = 'h10;
  localparam int RING_CTRL = 'h14;
  localparam int RING_STATUS = 'h18;

  // Status codes
  localparam int S_OK = 0;
  localparam int S_CRC_FAIL = 1;
  localparam int S_INVALID = 2;
  localparam int S_FETCH_ERR = 3;
  localparam int S_READ_ERR = 4;
  localparam int S_WRITE_ERR = 5;
  localparam int S_ABORTED = 6;
  localparam int S_COMB_ERR = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic alone_rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  task automatic check_eq(input string what, input longint unsigned got,
                          input longint unsigned expected);
    if (got !== expected) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
  endtask

  // System under test: registers and job queues
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;

  logic [4*AW-1:0] ring_base;
  logic [15:0] ring_log2size;
  logic [31:0] ring_prod;
  logic [3:0] ring_enable;
  logic [3:0] ring_enable_set;
  logic [AW-1:0] cq_base;
  logic [3:0] cq_log2size;
  logic [9:0] cq_cons;
  logic abort_req_valid;
  logic [1:0] abort_req_ring;
  logic [7:0] abort_req_index;
  logic abort_req_ready;
  logic [31:0] ring_cons;
  logic [3:0] ring_halted;
  logic ring_fatal;
  logic [9:0] cq_prod;
  logic cpl_event;
  logic [3:0] cpl_status;
  logic [3:0] halt_event;
  logic fatal_event;
  logic fetch_err_event;
  logic [1:0] abort_status;
  logic abort_done_event;
  logic [AW-1:0] comb_base;
  logic [15:0] comb_timeout;
  logic slot_tick;
  logic stat_rd_en;
  logic [4:0] stat_rd_ctx;
  logic stat_rd_word;
  logic [31:0] stat_rd_data = '0;
  logic [31:0] comb_busy;
  logic irq;

  logic rd_cmd_valid, rd_cmd_ready, rd_data_valid, rd_data_ready, rd_data_last, rd_data_err;
  logic [AW-1:0] rd_cmd_addr;
  logic [  15:0] rd_cmd_len;
  logic [ 127:0] rd_data;
  logic
      wr_cmd_valid,
      wr_cmd_ready,
      wr_data_valid,
      wr_data_ready,
      wr_data_last,
      wr_done_valid,
      wr_done_err;
  logic [AW-1:0] wr_cmd_addr;
  logic [  15:0] wr_cmd_len;
  logic [ 127:0] wr_data;

  logic dec_job_valid, dec_job_ready, dec_job_ibil;
  logic [ 3:0] dec_job_id;
  logic [10:0] dec_job_a;
  logic [13:0] dec_job_e;
  logic        dec_job_seg;
  logic [10:0] dec_job_k;
  logic [ 1:0] dec_job_npc;
  logic [1:0] dec_job_log2l, dec_job_comb_op;
  logic [2:0] dec_job_scale;
  logic dec_job_adapt;
  logic dec_job_leaf;
  logic [1:0] dec_done_retry;
  logic [1:0] enc_done_retry_unused;
  logic [4:0] dec_job_comb_ctx;
  logic [AW-1:0] dec_job_in_addr, dec_job_out_addr;
  logic dec_done_valid, dec_done_ready, dec_done_seg;
  logic [3:0] dec_done_id, dec_done_status;
  logic [1:0] dec_done_crc;
  logic [31:0] dec_done_cycles;
  logic dec_abort_valid;
  logic [3:0] dec_abort_id;
  logic dec_job_search, dec_job_full;
  logic [10:0] dec_job_a1;
  logic [3:0] dec_job_nent;
  logic [2:0] dec_job_nrnti;
  logic [63:0] dec_job_rnti;
  logic srch_rd_en = 1'b0;
  logic [3:0] srch_rd_id = '0;
  logic [3:0] srch_rd_ent = '0;
  logic [10:0] srch_rd_data;
  logic [3:0] dec_done_hits, dec_done_early;
  logic [3:0] enc_done_hits_unused, enc_done_early_unused;
  logic dec_job_short;
  logic [3:0] dec_job_qm;
  logic [10:0] dec_done_corr, dec_done_margin;
  logic [10:0] enc_done_corr_unused, enc_done_margin_unused;

  logic enc_job_valid, enc_job_ready, enc_job_bch;
  logic [ 3:0] enc_job_id;
  logic [10:0] enc_job_a;
  logic [13:0] enc_job_e;
  logic [15:0] enc_job_rnti;
  logic [AW-1:0] enc_job_in_addr, enc_job_out_addr;
  logic enc_done_valid, enc_done_ready;
  logic [3:0] enc_done_id, enc_done_status;
  logic [1:0] enc_done_crc_unused;
  logic enc_done_seg_unused;
  logic [31:0] enc_done_cycles_unused;
  logic enc_abort_valid;
  logic [3:0] enc_abort_id;

  logic dec_cycles_valid = 1'b0;
  logic [31:0] dec_cycles = '0;

  ogc_regs #(
      .ADDR_WIDTH (AW),
      .ENABLE_ENC (ENABLE_ENC),
      .ENABLE_COMB(ENABLE_COMB),
      .MAX_L      (MAX_L)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .ring_base       (ring_base),
      .ring_log2size   (ring_log2size),
      .ring_prod       (ring_prod),
      .ring_enable     (ring_enable),
      .ring_enable_set (ring_enable_set),
      .cq_base         (cq_base),
      .cq_log2size     (cq_log2size),
      .cq_cons         (cq_cons),
      .abort_req_valid (abort_req_valid),
      .abort_req_ring  (abort_req_ring),
      .abort_req_index (abort_req_index),
      .abort_req_ready (abort_req_ready),
      .ring_cons       (ring_cons),
      .ring_halted     (ring_halted),
      .ring_fatal      (ring_fatal),
      .cq_prod         (cq_prod),
      .cpl_event       (cpl_event),
      .cpl_status      (cpl_status),
      .halt_event      (halt_event),
      .fatal_event     (fatal_event),
      .fetch_err_event (fetch_err_event),
      .abort_status    (abort_status),
      .abort_done_event(abort_done_event),
      .dec_cycles_valid(dec_cycles_valid),
      .dec_cycles      (dec_cycles),
      .retry_event     (1'b0),
      .short_event     (1'b0),
      .srch_ent_event  (1'b0),
      .srch_early_event(1'b0),
      .srch_hit_event  (1'b0),
      .rd_err_event    (1'b0),
      .wr_err_event    (1'b0),
      .comb_base       (comb_base),
      .comb_timeout    (comb_timeout),
      .slot_tick       (slot_tick),
      .stat_rd_en      (stat_rd_en),
      .stat_rd_ctx     (stat_rd_ctx),
      .stat_rd_word    (stat_rd_word),
      .stat_rd_data    (stat_rd_data),
      .irq             (irq)
  );

  ogc_jobq #(
      .ADDR_WIDTH (AW),
      .ENABLE_ENC (ENABLE_ENC),
      .ENABLE_COMB(ENABLE_COMB),
      .MAX_L      (MAX_L)
  ) u_jobq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_base       (ring_base),
      .ring_log2size   (ring_log2size),
      .ring_prod       (ring_prod),
      .ring_enable     (ring_enable),
      .ring_enable_set (ring_enable_set),
      .cq_base         (cq_base),
      .cq_log2size     (cq_log2size),
      .cq_cons         (cq_cons),
      .abort_req_valid (abort_req_valid),
      .abort_req_ring  (abort_req_ring),
      .abort_req_index (abort_req_index),
      .abort_req_ready (abort_req_ready),
      .ring_cons       (ring_cons),
      .ring_halted     (ring_halted),
      .ring_fatal      (ring_fatal),
      .cq_prod         (cq_prod),
      .cpl_event       (cpl_event),
      .cpl_status      (cpl_status),
      .halt_event      (halt_event),
      .fatal_event     (fatal_event),
      .fetch_err_event (fetch_err_event),
      .abort_status    (abort_status),
      .abort_done_event(abort_done_event),
      .rd_cmd_valid    (rd_cmd_valid),
      .rd_cmd_ready    (rd_cmd_ready),
      .rd_cmd_addr     (rd_cmd_addr),
      .rd_cmd_len      (rd_cmd_len),
      .rd_data_valid   (rd_data_valid),
      .rd_data_ready   (rd_data_ready),
      .rd_data         (rd_data),
      .rd_data_last    (rd_data_last),
      .rd_data_err     (rd_data_err),
      .wr_cmd_valid    (wr_cmd_valid),
      .wr_cmd_ready    (wr_cmd_ready),
      .wr_cmd_addr     (wr_cmd_addr),
      .wr_cmd_len      (wr_cmd_len),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_data_last    (wr_data_last),
      .wr_done_valid   (wr_done_valid),
      .wr_done_err     (wr_done_err),
      .dec_job_valid   (dec_job_valid),
      .dec_job_ready   (dec_job_ready),
      .dec_job_id      (dec_job_id),
      .dec_job_a       (dec_job_a),
      .dec_job_e       (dec_job_e),
      .dec_job_seg     (dec_job_seg),
      .dec_job_k       (dec_job_k),
      .dec_job_npc     (dec_job_npc),
      .dec_job_log2l   (dec_job_log2l),
      .dec_job_ibil    (dec_job_ibil),
      .dec_job_scale   (dec_job_scale),
      .dec_job_adapt   (dec_job_adapt),
      .dec_job_leaf    (dec_job_leaf),
      .dec_job_comb_op (dec_job_comb_op),
      .dec_job_comb_ctx(dec_job_comb_ctx),
      .dec_job_in_addr (dec_job_in_addr),
      .dec_job_out_addr(dec_job_out_addr),
      .dec_job_search  (dec_job_search),
      .dec_job_full    (dec_job_full),
      .dec_job_a1      (dec_job_a1),
      .dec_job_nent    (dec_job_nent),
      .dec_job_nrnti   (dec_job_nrnti),
      .dec_job_rnti    (dec_job_rnti),
      .dec_job_short   (dec_job_short),
      .dec_job_qm      (dec_job_qm),
      .srch_rd_en      (srch_rd_en),
      .srch_rd_id      (srch_rd_id),
      .srch_rd_ent     (srch_rd_ent),
      .srch_rd_data    (srch_rd_data),
      .dec_done_valid  (dec_done_valid),
      .dec_done_ready  (dec_done_ready),
      .dec_done_id     (dec_done_id),
      .dec_done_status (dec_done_status),
      .dec_done_crc    (dec_done_crc),
      .dec_done_seg    (dec_done_seg),
      .dec_done_retry  (dec_done_retry),
      .dec_done_cycles (dec_done_cycles),
      .dec_done_corr   (dec_done_corr),
      .dec_done_margin (dec_done_margin),
      .dec_done_hits   (dec_done_hits),
      .dec_done_early  (dec_done_early),
      .dec_abort_valid (dec_abort_valid),
      .dec_abort_id    (dec_abort_id),
      .comb_busy       (comb_busy),
      .enc_job_valid   (enc_job_valid),
      .enc_job_ready   (enc_job_ready),
      .enc_job_id      (enc_job_id),
      .enc_job_bch     (enc_job_bch),
      .enc_job_a       (enc_job_a),
      .enc_job_e       (enc_job_e),
      .enc_job_rnti    (enc_job_rnti),
      .enc_job_in_addr (enc_job_in_addr),
      .enc_job_out_addr(enc_job_out_addr),
      .enc_done_valid  (enc_done_valid),
      .enc_done_ready  (enc_done_ready),
      .enc_done_id     (enc_done_id),
      .enc_done_status (enc_done_status),
      .enc_abort_valid (enc_abort_valid),
      .enc_abort_id    (enc_abort_id)
  );

  jobq_dma_model #(
      .AW(AW)
  ) u_mem (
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
      .wr_cmd_valid (wr_cmd_valid),
      .wr_cmd_ready (wr_cmd_ready),
      .wr_cmd_addr  (wr_cmd_addr),
      .wr_cmd_len   (wr_cmd_len),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_data_last (wr_data_last),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err)
  );

  jobq_engine_model #(
      .AW         (AW),
      .ENGINE_NAME("dec")
  ) u_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (dec_job_valid),
      .job_ready  (dec_job_ready),
      .job_id     (dec_job_id),
      .job_in_addr(dec_job_in_addr),
      .job_adapt  (dec_job_adapt),
      .job_search (dec_job_search),
      .job_short  (dec_job_short),
      .done_valid (dec_done_valid),
      .done_ready (dec_done_ready),
      .done_id    (dec_done_id),
      .done_status(dec_done_status),
      .done_crc   (dec_done_crc),
      .done_seg   (dec_done_seg),
      .done_retry (dec_done_retry),
      .done_cycles(dec_done_cycles),
      .done_hits  (dec_done_hits),
      .done_early (dec_done_early),
      .done_corr  (dec_done_corr),
      .done_margin(dec_done_margin),
      .abort_valid(dec_abort_valid),
      .abort_id   (dec_abort_id)
  );

  jobq_engine_model #(
      .AW         (AW),
      .ENGINE_NAME("enc")
  ) u_enc (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (enc_job_valid),
      .job_ready  (enc_job_ready),
      .job_id     (enc_job_id),
      .job_in_addr(enc_job_in_addr),
      .job_adapt  (1'b0),
      .job_search (1'b0),
      .job_short  (1'b0),
      .done_valid (enc_done_valid),
      .done_ready (enc_done_ready),
      .done_id    (enc_done_id),
      .done_status(enc_done_status),
      .done_crc   (enc_done_crc_unused),
      .done_seg   (enc_done_seg_unused),
      .done_retry (enc_done_retry_unused),
      .done_cycles(enc_done_cycles_unused),
      .done_hits  (enc_done_hits_unused),
      .done_early (enc_done_early_unused),
      .done_corr  (enc_done_corr_unused),
      .done_margin(enc_done_margin_unused),
      .abort_valid(enc_abort_valid),
      .abort_id   (enc_abort_id)
  );

  // Register file alone, with its status inputs driven here
  logic [15:0] a_awaddr = '0;
  logic a_awvalid = 1'b0;
  logic a_awready;
  logic [31:0] a_wdata = '0;
  logic [3:0] a_wstrb = '0;
  logic a_wvalid = 1'b0;
  logic a_wready;
  logic [1:0] a_bresp;
  logic a_bvalid;
  logic a_bready = 1'b0;
  logic [15:0] a_araddr = '0;
  logic a_arvalid = 1'b0;
  logic a_arready;
  logic [31:0] a_rdata;
  logic [1:0] a_rresp;
  logic a_rvalid;
  logic a_rready = 1'b0;
  logic [31:0] a_ring_cons = 32'h4433_2211;
  logic [3:0] a_ring_halted = 4'b0000;
  logic a_ring_fatal = 1'b0;
  logic [9:0] a_cq_prod = 10'h155;
  logic a_cpl_event = 1'b0;
  logic [3:0] a_cpl_status = '0;
  logic [3:0] a_halt_event = '0;
  logic a_fatal_event = 1'b0;
  logic a_fetch_err_event = 1'b0;
  logic [1:0] a_abort_status = 2'd0;
  logic a_abort_done_event = 1'b0;
  logic a_dec_cycles_valid = 1'b0;
  logic [31:0] a_dec_cycles = '0;
  logic a_rd_err_event = 1'b0;
  logic a_wr_err_event = 1'b0;
  logic a_retry_event = 1'b0;
  logic a_short_event = 1'b0;
  logic a_srch_ent_event = 1'b0;
  logic a_srch_early_event = 1'b0;
  logic a_srch_hit_event = 1'b0;
  logic [4*AW-1:0] a_ring_base;
  logic [15:0] a_ring_log2size;
  logic [31:0] a_ring_prod;
  logic [3:0] a_ring_enable;
  logic [3:0] a_ring_enable_set;
  logic [AW-1:0] a_cq_base;
  logic [3:0] a_cq_log2size;
  logic [9:0] a_cq_cons;
  logic a_abort_req_valid;
  logic [1:0] a_abort_req_ring;
  logic [7:0] a_abort_req_index;
  logic a_abort_req_ready = 1'b1;
  logic [AW-1:0] a_comb_base;
  logic [15:0] a_comb_timeout;
  logic a_slot_tick;
  logic a_stat_rd_en;
  logic [4:0] a_stat_rd_ctx;
  logic a_stat_rd_word;
  logic a_irq;

  ogc_regs #(
      .ADDR_WIDTH (AW),
      .ENABLE_ENC (ENABLE_ENC),
      .ENABLE_COMB(ENABLE_COMB),
      .MAX_L      (MAX_L)
  ) u_regs_alone (
      .clk             (clk),
      .rst_n           (alone_rst_n),
      .s_axil_awaddr   (a_awaddr),
      .s_axil_awvalid  (a_awvalid),
      .s_axil_awready  (a_awready),
      .s_axil_wdata    (a_wdata),
      .s_axil_wstrb    (a_wstrb),
      .s_axil_wvalid   (a_wvalid),
      .s_axil_wready   (a_wready),
      .s_axil_bresp    (a_bresp),
      .s_axil_bvalid   (a_bvalid),
      .s_axil_bready   (a_bready),
      .s_axil_araddr   (a_araddr),
      .s_axil_arvalid  (a_arvalid),
      .s_axil_arready  (a_arready),
      .s_axil_rdata    (a_rdata),
      .s_axil_rresp    (a_rresp),
      .s_axil_rvalid   (a_rvalid),
      .s_axil_rready   (a_rready),
      .ring_base       (a_ring_base),
      .ring_log2size   (a_ring_log2size),
      .ring_prod       (a_ring_prod),
      .ring_enable     (a_ring_enable),
      .ring_enable_set (a_ring_enable_set),
      .cq_base         (a_cq_base),
      .cq_log2size     (a_cq_log2size),
      .cq_cons         (a_cq_cons),
      .abort_req_valid (a_abort_req_valid),
      .abort_req_ring  (a_abort_req_ring),
      .abort_req_index (a_abort_req_index),
      .abort_req_ready (a_abort_req_ready),
      .ring_cons       (a_ring_cons),
      .ring_halted     (a_ring_halted),
      .ring_fatal      (a_ring_fatal),
      .cq_prod         (a_cq_prod),
      .cpl_event       (a_cpl_event),
      .cpl_status      (a_cpl_status),
      .halt_event      (a_halt_event),
      .fatal_event     (a_fatal_event),
      .fetch_err_event (a_fetch_err_event),
      .abort_status    (a_abort_status),
      .abort_done_event(a_abort_done_event),
      .dec_cycles_valid(a_dec_cycles_valid),
      .dec_cycles      (a_dec_cycles),
      .retry_event     (a_retry_event),
      .short_event     (a_short_event),
      .srch_ent_event  (a_srch_ent_event),
      .srch_early_event(a_srch_early_event),
      .srch_hit_event  (a_srch_hit_event),
      .rd_err_event    (a_rd_err_event),
      .wr_err_event    (a_wr_err_event),
      .comb_base       (a_comb_base),
      .comb_timeout    (a_comb_timeout),
      .slot_tick       (a_slot_tick),
      .stat_rd_en      (a_stat_rd_en),
      .stat_rd_ctx     (a_stat_rd_ctx),
      .stat_rd_word    (a_stat_rd_word),
      .stat_rd_data    (32'hDEAD_BEEF),
      .irq             (a_irq)
  );

  // Bus tasks. Stimulus changes and sampling happen at the falling edge, so
  // a handshake seen there is the one taken at the next rising edge.
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic [1:0] expect_resp = 2'b00);
    bit aw_take;
    bit w_take;
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    while (s_axil_awvalid || s_axil_wvalid) begin
      // Ready may follow valid in the same cycle
      #1;
      aw_take = s_axil_awvalid && s_axil_awready;
      w_take  = s_axil_wvalid && s_axil_wready;
      @(negedge clk);
      if (aw_take) s_axil_awvalid = 1'b0;
      if (w_take) s_axil_wvalid = 1'b0;
    end
    while (!s_axil_bvalid) @(negedge clk);
    if (s_axil_bresp !== expect_resp)
      fail($sformatf("write 0x%04h: bresp %0d, expected %0d", addr, s_axil_bresp, expect_resp));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = 2'b00);
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    if (s_axil_rresp !== expect_resp)
      fail($sformatf("read 0x%04h: rresp %0d, expected %0d", addr, s_axil_rresp, expect_resp));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected)
      fail($sformatf("register 0x%04h %s: read 0x%08h, expected 0x%08h", addr, what, value, expected
           ));
  endtask

  // Bus tasks for the register file alone
  task automatic alone_write(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF, input logic [1:0] expect_resp = 2'b00);
    bit aw_take;
    bit w_take;
    @(negedge clk);
    a_awaddr  = addr;
    a_awvalid = 1'b1;
    a_wdata   = data;
    a_wstrb   = strb;
    a_wvalid  = 1'b1;
    a_bready  = 1'b1;
    while (a_awvalid || a_wvalid) begin
      #1;
      aw_take = a_awvalid && a_awready;
      w_take  = a_wvalid && a_wready;
      @(negedge clk);
      if (aw_take) a_awvalid = 1'b0;
      if (w_take) a_wvalid = 1'b0;
    end
    while (!a_bvalid) @(negedge clk);
    if (a_bresp !== expect_resp)
      fail($sformatf("alone write 0x%04h: bresp %0d, expected %0d", addr, a_bresp, expect_resp));
    @(negedge clk);
    a_bready = 1'b0;
  endtask

  task automatic alone_read(input logic [15:0] addr, output logic [31:0] data,
                            input logic [1:0] expect_resp = 2'b00);
    @(negedge clk);
    a_araddr  = addr;
    a_arvalid = 1'b1;
    a_rready  = 1'b1;
    while (!a_arready) @(negedge clk);
    @(negedge clk);
    a_arvalid = 1'b0;
    while (!a_rvalid) @(negedge clk);
    data = a_rdata;
    if (a_rresp !== expect_resp)
      fail($sformatf("alone read 0x%04h: rresp %0d, expected %0d", addr, a_rresp, expect_resp));
    @(negedge clk);
    a_rready = 1'b0;
  endtask

  task automatic alone_expect(input logic [15:0] addr, input logic [31:0] expected,
                              input string what = "");
    logic [31:0] value;
    alone_read(addr, value);
    if (value !== expected)
      fail($sformatf("alone 0x%04h %s: read 0x%08h, expected 0x%08h", addr, what, value, expected));
  endtask

  // Write in the same cycle as a status event, with both channels idle
  task automatic alone_write_with_event(input logic [15:0] addr, input logic [31:0] data,
                                        input int which);
    // Raise the event in the cycle the write takes effect, the handshake
    // cycle, which is the one before BVALID
    @(negedge clk);
    a_awaddr  = addr;
    a_awvalid = 1'b1;
    a_wdata   = data;
    a_wstrb   = 4'hF;
    a_wvalid  = 1'b1;
    a_bready  = 1'b1;
    // Wait for the handshake, which comes a cycle after the offer at the earliest
    #1;
    while (!(a_awready && a_wready)) begin
      @(negedge clk);
      #1;
    end
    case (which)
      0: a_cpl_event = 1'b1;
      1: a_halt_event = 4'b0001;
      3: a_retry_event = 1'b1;
      4: begin
        a_retry_event = 1'b1;
        a_cpl_event   = 1'b1;
      end
      5: a_short_event = 1'b1;
      6: begin
        a_short_event = 1'b1;
        a_retry_event = 1'b1;
        a_cpl_event   = 1'b1;
      end
      default: a_fetch_err_event = 1'b1;
    endcase
    #1;
    if (!(a_awready && a_wready)) fail("alone write with event: channels were not ready");
    @(negedge clk);
    a_awvalid = 1'b0;
    a_wvalid = 1'b0;
    a_cpl_event = 1'b0;
    a_halt_event = 4'b0000;
    a_fetch_err_event = 1'b0;
    a_retry_event = 1'b0;
    a_short_event = 1'b0;
    if (!a_bvalid) fail("alone write with event: no write response after the write cycle");
    @(negedge clk);
    a_bready = 1'b0;
  endtask

  // Software view of jobs
  typedef struct {
    int              ring;
    int              index;
    logic [31:0]     tag;
    int              opcode;
    int              a;
    int              e;
    int              log2l;
    int              ibil;
    int              scale;
    bit              adapt;
    bit              leaf;
    int              retry;
    int              comb_op;
    int              comb_ctx;
    int              rnti;
    int              qm;
    longint unsigned in_addr;
    longint unsigned out_addr;
    int              expect_status;
    bit              fetch_failed;
    bit              expect_run;
    bit              dispatched;
    longint unsigned dispatch_cycle;
    bit              completed;
    // Search fields
    int              nent;
    int              nrnti;
    int              a1;
    bit              full;
    int              entry[16];
    int              rntis[4];
  } job_t;

  job_t jobs[$];
  int ring_order[4][$];
  // Records of ADAPT decodes whose engine reported retries, by status and by
  // whether the record kept them, and ABORTED records that carry cycles
  int retry_records[8][2];
  int aborted_after_verdict = 0;
  // Search records that carried their counts, after an abort or not
  int aborted_search_counts = 0;
  int search_records = 0;
  int ring_prod_sw[4];
  int ring_size[4];
  int cq_size;
  int cq_cons_sw;
  int completed_count;
  int status_count[8];
  longint unsigned dec_dispatch_order[$];
  longint unsigned enc_dispatch_order[$];

  // Combining decodes pass validation where the store is built
  function automatic bit comb_accepted();
    return ENABLE_COMB != 0;
  endfunction

  // Descriptor validation from the interface specification
  function automatic bit spec_valid(input job_t job);
    int crc_len;
    int npc;
    bit segmented;
    case (job.opcode)
      1: begin
        // Short-code decode: only E, QM for A of 1 and 2, and COMB_OP count
        if (job.a >= 1 && job.a <= 11) begin
          if (job.e < job.a || job.e > 8192) return 0;
          if (job.comb_op != 0) return 0;
          if (job.a <= 2 && !(job.qm inside {1, 2, 4, 6, 8})) return 0;
          return 1;
        end
        if (job.a < 12 || job.a > 1706 || job.e < 1 || job.e > 8192) return 0;
        if ((1 << job.log2l) > MAX_L) return 0;
        if (job.comb_op == 3) return 0;
        if (job.comb_op != 0 && !comb_accepted()) return 0;
        segmented = (job.a >= 1013) || (job.a >= 360 && job.e >= 1088);
        if (segmented) return (job.a + 1) / 2 + 11 <= job.e / 2;
        crc_len = (job.a <= 19) ? 6 : 11;
        npc = (job.a <= 19) ? 3 : 0;
        if (job.a + crc_len + npc > job.e) return 0;
        return 1;
      end
      2: begin
        if (!ENABLE_ENC) return 0;
        return job.a >= 12 && job.a <= 140 && job.e >= job.a + 24 && job.e <= 8192;
      end
      3: begin
        if (!ENABLE_ENC) return 0;
        return job.a == 32 && job.e >= 56 && job.e <= 8192;
      end
      4: begin
        // A build without the downlink side has no search
        if (!ENABLE_ENC) return 0;
        if (job.nent < 1 || job.nent > 14) return 0;
        if (job.nrnti < 1 || job.nrnti > 4) return 0;
        if ((1 << job.log2l) > MAX_L) return 0;
        for (int i = 0; i < job.nent; i++) begin
          int cce, alc, size;
          cce = job.entry[i] & 16'h7F;
          alc = (job.entry[i] >> 8) & 7;
          size = ((job.entry[i] >> 12) & 1) ? job.a1 : job.a;
          if (alc > 4) return 0;
          if (cce + (1 << alc) > 128) return 0;
          if (size < 12 || size > 140) return 0;
          if (size + 24 > 108 * (1 << alc)) return 0;
        end
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  function automatic int engine_status(longint unsigned in_addr);
    if (in_addr[11:8] == 4'd3) return S_CRC_FAIL;
    if (in_addr[11:8] == 4'd5) return S_READ_ERR;
    if (in_addr[11:8] == 4'd10) return S_WRITE_ERR;
    if (in_addr[11:8] == 4'd11) return S_COMB_ERR;
    return S_OK;
  endfunction

  // Statuses whose records keep the CRC, segment and retry flags
  function automatic bit flags_kept(int status);
    return status == S_OK || status == S_CRC_FAIL || status == S_WRITE_ERR;
  endfunction

  int ctx_override = -1;
  int qm_override = -1;
  // Valid modulation orders, taken in turn by job number
  int qm_cycle[5] = '{1, 2, 4, 6, 8};

  // Short-code decodes and what the engine model gives for them
  function automatic bit is_short(input job_t job);
    return job.opcode == 1 && job.a >= 1 && job.a <= 11;
  endfunction

  function automatic logic [31:0] short_cycles(input longint unsigned addr);
    return {22'd0, addr[9:0] ^ 10'h25A};
  endfunction

  function automatic logic [31:0] short_word3(input longint unsigned addr);
    logic [10:0] corr, margin;
    corr = 11'(addr[27:12] * 37 + 5);
    margin = 11'(addr[27:12] * 91 + 1030);
    return {5'd0, margin, 5'd0, corr};
  endfunction

  // Short-code records by status, and whether word 3 carried CORR and MARGIN
  int short_records[8][2];
  int adapt_override = -1;
  int leaf_override = -1;
  int retry_override = -1;

  // Record a job's expected outcome and queue it, and give its descriptor's address
  task automatic enqueue_job(inout job_t job, input int number, output longint unsigned desc);
    job.expect_run = spec_valid(job);
    job.expect_status = job.expect_run ? engine_status(job.in_addr) : S_INVALID;
    job.fetch_failed = 0;
    job.dispatched = 0;
    job.completed = 0;
    jobs.push_back(job);
    ring_order[job.ring].push_back(number);
    desc = RING_BASE0 + RING_STRIDE * job.ring + 64 * job.index;
  endtask

  // Write the input and output addresses of a descriptor
  task automatic write_addresses(input longint unsigned desc, input job_t job);
    u_mem.write_word(desc + 16, job.in_addr[31:0]);
    u_mem.write_word(desc + 20, job.in_addr[63:32]);
    u_mem.write_word(desc + 24, job.out_addr[31:0]);
    u_mem.write_word(desc + 28, job.out_addr[63:32]);
  endtask

  // Place one descriptor in a ring without ringing the doorbell
  task automatic post_job(input int ring, input int opcode, input int a, input int e,
                          input int log2l = 2, input int comb_op = 0, input int outcome = 0,
                          output int number);
    job_t job;
    longint unsigned desc;
    number = jobs.size();
    job.ring = ring;
    job.index = ring_prod_sw[ring];
    job.tag = 32'hA500_0000 | number;
    job.opcode = opcode;
    job.a = a;
    job.e = e;
    job.log2l = log2l;
    job.ibil = number & 1;
    job.scale = number % 8;
    job.comb_op = comb_op;
    job.comb_ctx = (ctx_override >= 0) ? ctx_override : number % 32;
    job.adapt = (adapt_override >= 0) ? adapt_override[0] : (number % 3 != 0);
    job.leaf = (leaf_override >= 0) ? leaf_override[0] : (number % 5 < 2);
    // Codewords the engine model reports decoded twice, carried in address bits 7:6
    job.retry = (retry_override >= 0) ? retry_override : (number >> 1) & 3;
    job.rnti = (number * 2654435761) & 16'hFFFF;
    job.qm = (qm_override >= 0) ? qm_override : qm_cycle[number % 5];
    job.in_addr = 64'h00_8000_0000 | (longint'(number) << 12) | (longint'(outcome) << 8) |
        (longint'(job.retry) << 6) | 64'h3;
    job.out_addr = 64'h00_C000_0000 | (longint'(number) << 12) | 64'h5;
    enqueue_job(job, number, desc);
    u_mem.write_word(desc + 0,
                     32'(opcode) | (32'(log2l) << 4) | (32'(job.ibil) << 6) | (32'(job.leaf) << 7) |
                     (32'(job.scale) << 8) | (32'(job.adapt) << 11) | (32'(comb_op) << 12) |
                     (32'(job.comb_ctx) << 16) | (32'(job.qm) << 24) | 32'hE000_0000);
    u_mem.write_word(desc + 4, job.tag);
    u_mem.write_word(desc + 8, 32'(a) | (32'(e) << 16) | 32'hC000_F800);
    u_mem.write_word(desc + 12, 32'(job.rnti) | 32'h5A5A_0000);
    write_addresses(desc, job);
    for (int w = 8; w < 16; w++) u_mem.write_word(desc + 4 * w, 32'hDEAD_0000 | w);
    ring_prod_sw[ring] = (ring_prod_sw[ring] + 1) % ring_size[ring];
  endtask

  task automatic doorbell(input int ring);
    reg_write(ring_reg(ring, RING_PROD), ring_prod_sw[ring]);
  endtask

  // Reset everything and program the rings and the completion ring
  task automatic system_reset(input int cq_log2 = 6, input int ring_log2 = 8);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid || rd_cmd_valid ||
        rd_data_ready || wr_cmd_valid || wr_data_valid || dec_job_valid || enc_job_valid || dec_done_ready ||
        enc_done_ready || dec_abort_valid || enc_abort_valid)
      fail("a ready or valid output is high in reset");
    jobs.delete();
    for (int r = 0; r < 4; r++) begin
      ring_order[r].delete();
      ring_prod_sw[r] = 0;
      ring_size[r]    = 1 << ring_log2;
    end
    for (int s = 0; s < 8; s++) status_count[s] = 0;
    dec_dispatch_order.delete();
    enc_dispatch_order.delete();
    u_mem.clear_errors();
    u_mem.rd_log_addr.delete();
    u_mem.rd_log_len.delete();
    u_mem.rd_log_err.delete();
    u_dec.hold = 0;
    u_enc.hold = 0;
    u_dec.run_min = 20;
    u_dec.run_max = 200;
    u_enc.run_min = 10;
    u_enc.run_max = 120;
    u_dec.capacity = 2;
    u_enc.capacity = 2;
    busy_hold = '0;
    ctx_override = -1;
    qm_override = -1;
    adapt_override = -1;
    leaf_override = -1;
    retry_override = -1;
    u_dec.honour_abort = 1;
    cq_size = 1 << cq_log2;
    cq_cons_sw = 0;
    completed_count = 0;
    for (int slot = 0; slot < cq_size; slot++) begin
      for (int w = 0; w < 4; w++) u_mem.write_word(CQ_BASE + 16 * slot + 4 * w, 32'hCCCC_CCCC);
    end
    @(negedge clk);
    rst_n = 1'b1;
    reg_write(R_CQ_BASE_LO, CQ_BASE[31:0]);
    reg_write(R_CQ_BASE_HI, CQ_BASE[63:32]);
    reg_write(R_CQ_LOG2SIZE, cq_log2);
    for (int r = 0; r < 4; r++) begin
      longint unsigned base;
      base = RING_BASE0 + RING_STRIDE * r;
      reg_write(ring_reg(r, RING_BASE_LO), base[31:0]);
      reg_write(ring_reg(r, RING_BASE_HI), base[63:32]);
      reg_write(ring_reg(r, RING_LOG2SIZE), ring_log2);
      reg_write(ring_reg(r, RING_CTRL), 1);
    end
  endtask

  // Check one completion record against the job it must belong to
  task automatic check_record(input int slot);
    logic [31:0] w0, w1, w2, w3;
    logic [31:0] search_w3;
    int ring, index, number, status;
    job_t job;
    longint unsigned addr;
    addr = CQ_BASE + 16 * slot;
    w0 = u_mem.read_word(addr);
    w1 = u_mem.read_word(addr + 4);
    w2 = u_mem.read_word(addr + 8);
    w3 = u_mem.read_word(addr + 12);
    ring = w1[9:8];
    index = w1[7:0];
    status = w1[19:16];
    if (ring_order[ring].size() == 0) begin
      fail($sformatf("record slot %0d: ring %0d index %0d has no outstanding job", slot, ring, index
           ));
      return;
    end
    number = ring_order[ring].pop_front();
    job = jobs[number];
    if (index != job.index)
      fail($sformatf(
           "ring %0d: record for index %0d, expected index %0d (out of order)",
           ring,
           index,
           job.index
           ));
    check_eq($sformatf("ring %0d index %0d status", ring, index), status, job.expect_status);
    check_eq($sformatf("ring %0d index %0d tag", ring, index), w0,
             (job.expect_status == S_FETCH_ERR || job.fetch_failed) ? 0 : job.tag);
    // A search that ran carries the engine's counts in word 3, with any status
    search_w3 = (job.opcode == 4) ? {20'd0, 4'(job.in_addr >> 16), 4'd0, 4'(job.in_addr >> 12)} : 0;
    if (job.expect_status == S_ABORTED) begin
      // An aborted decode may have finished its decode before the abort took effect
      if (is_short(job)) begin
        if (w2 != 0 && w2 != short_cycles(job.in_addr))
          fail($sformatf("ring %0d index %0d short code aborted with cycles 0x%0h", ring, index, w2));
        check_eq($sformatf("ring %0d index %0d short code aborted, word 3", ring, index), w3, 0);
        short_records[S_ABORTED][w3 != 0]++;
      end else if (w2 != 0 && !((job.opcode == 1 || job.opcode == 4) &&
                                w2 == (job.in_addr[31:0] ^ 32'h5A5A)))
        fail($sformatf("ring %0d index %0d aborted with cycles 0x%0h", ring, index, w2));
      // An aborted search has its counts when it ran, and 0 when it never did
      if (w3 != 0 && w3 != search_w3)
        fail($sformatf("ring %0d index %0d aborted with word 3 0x%0h, expected 0 or 0x%0h", ring, index,
                       w3, search_w3));
      if (job.opcode == 4 && w3 != 0) aborted_search_counts++;
      check_eq($sformatf("ring %0d index %0d crc0", ring, index), w1[24], 0);
      check_eq($sformatf("ring %0d index %0d seg", ring, index), w1[26], 0);
      check_eq($sformatf("ring %0d index %0d retry", ring, index), w1[28:27], 0);
      if (w2 != 0) aborted_after_verdict++;
    end else if (is_short(job) && job.expect_run) begin
      // Word 2 has the 10 cycle bits, word 3 CORR and MARGIN with a decision
      check_eq($sformatf("ring %0d index %0d short code cycles", ring, index), w2,
               short_cycles(job.in_addr));
      check_eq($sformatf("ring %0d index %0d short code flags", ring, index), w1[28:24], 0);
      check_eq($sformatf("ring %0d index %0d short code word 3", ring, index), w3,
               (job.expect_status == S_OK || job.expect_status == S_WRITE_ERR) ?
               short_word3(job.in_addr) : 0);
      short_records[job.expect_status][w3 != 0]++;
    end else if (job.opcode == 1 && job.expect_run) begin
      check_eq($sformatf("ring %0d index %0d cycles", ring, index), w2,
               job.in_addr[31:0] ^ 32'h5A5A);
      check_eq($sformatf("ring %0d index %0d crc0", ring, index), w1[24],
               job.expect_status == S_OK || job.expect_status == S_WRITE_ERR);
      check_eq($sformatf("ring %0d index %0d seg", ring, index), w1[26],
               job.in_addr[12] && flags_kept(job.expect_status));
      check_eq($sformatf("ring %0d index %0d retry", ring, index), w1[28:27],
               (job.adapt && flags_kept(job.expect_status)) ? job.retry : 0);
      if (job.adapt && job.retry != 0) retry_records[job.expect_status][w1[28:27] != 0]++;
    end else if (job.opcode == 4 && job.expect_run) begin
      check_eq($sformatf("ring %0d index %0d search cycles", ring, index), w2,
               job.in_addr[31:0] ^ 32'h5A5A);
      check_eq($sformatf("ring %0d index %0d search flags", ring, index), w1[28:24], 0);
      check_eq($sformatf("ring %0d index %0d search HITS and EARLY", ring, index), w3, search_w3);
      search_records++;
    end else begin
      check_eq($sformatf("ring %0d index %0d cycles", ring, index), w2, 0);
      check_eq($sformatf("ring %0d index %0d crc0", ring, index), w1[24], 0);
      check_eq($sformatf("ring %0d index %0d seg", ring, index), w1[26], 0);
      check_eq($sformatf("ring %0d index %0d retry", ring, index), w1[28:27], 0);
    end
    check_eq("record word 1 reserved bits", w1 & 32'hE0F0_FC00, 0);
    if (job.expect_status != S_ABORTED && !(job.opcode == 4 && job.expect_run) &&
        !(is_short(job) && job.expect_run))
      check_eq($sformatf("ring %0d index %0d record word 3", ring, index), w3, 0);
    if ((job.expect_status == S_INVALID || job.expect_status == S_FETCH_ERR) && job.dispatched)
      fail($sformatf(
           "ring %0d index %0d completed %0d but was dispatched", ring, index, job.expect_status));
    if (job.expect_run && job.expect_status != S_ABORTED && !job.dispatched)
      fail($sformatf("ring %0d index %0d completed without being dispatched", ring, index));
    jobs[number].completed = 1;
    status_count[status]++;
    completed_count++;
  endtask

  // Read new completion records and free them
  task automatic drain_cq(input bit free_records = 1);
    logic [31:0] prod;
    reg_read(R_CQ_PROD, prod);
    while (cq_cons_sw != prod) begin
      check_record(cq_cons_sw);
      cq_cons_sw = (cq_cons_sw + 1) % cq_size;
    end
    if (free_records) reg_write(R_CQ_CONS, cq_cons_sw);
  endtask

  task automatic run_until_complete(input int expected, input int max_cycles, input string what);
    longint unsigned start;
    start = cycle;
    while (completed_count < expected && cycle - start < max_cycles) begin
      drain_cq();
      repeat (20) @(posedge clk);
    end
    if (completed_count != expected)
      fail($sformatf("%s: %0d of %0d jobs completed", what, completed_count, expected));
    else $display("[tb] %s: %0d jobs completed in %0d cycles", what, expected, cycle - start);
  endtask

  task automatic check_counters(input string what);
    for (int s = 0; s < 8; s++)
      reg_expect(R_CNT_STATUS + 16'(4 * s), status_count[s], $sformatf("%s CNT_STATUS[%0d]", what, s
                 ));
  endtask

  // Dispatch monitor
  always @(posedge clk) begin
    if (rst_n && dec_job_valid && dec_job_ready) begin
      int number;
      number = (dec_job_in_addr >> 12) & 16'hFFFF;
      if (number >= jobs.size()) fail("decode dispatch of an unknown job");
      else begin
        if (jobs[number].dispatched) fail($sformatf("job %0d dispatched twice", number));
        if ((jobs[number].opcode != 1 && jobs[number].opcode != 4) || !jobs[number].expect_run)
          fail($sformatf("job %0d is not a valid decode or search", number));
        if (jobs[number].opcode == 4) check_search_dispatch(number);
        else if (dec_job_search) fail($sformatf("decode job %0d dispatched as a search", number));
        else if (dec_job_short != is_short(jobs[number]))
          fail($sformatf("decode job %0d dispatched with short %0d", number, dec_job_short));
        else if (is_short(jobs[number]) && jobs[number].a <= 2 && dec_job_qm != jobs[number].qm)
          fail($sformatf("short-code job %0d dispatched with QM %0d, descriptor %0d", number, dec_job_qm,
                         jobs[number].qm));
        else if (is_short(jobs[number]) && (dec_job_seg || dec_job_adapt || dec_job_comb_op != 0))
          fail($sformatf("short-code job %0d dispatched with SEG, ADAPT or COMB_OP set", number));
        else if (dec_job_a != jobs[number].a || dec_job_e != jobs[number].e || dec_job_log2l != jobs[number].log2l ||
            dec_job_ibil != jobs[number].ibil || dec_job_scale != jobs[number].scale ||
            dec_job_adapt != (jobs[number].adapt && !is_short(jobs[number])) || dec_job_leaf != jobs[number].leaf ||
            dec_job_comb_op != jobs[number].comb_op || dec_job_comb_ctx != jobs[number].comb_ctx ||
            dec_job_out_addr != jobs[number].out_addr[AW-1:0] || dec_job_in_addr != jobs[number].in_addr[AW-1:0])
          fail($sformatf("decode job %0d fields differ from its descriptor", number));
        jobs[number].dispatched = 1;
        jobs[number].dispatch_cycle = cycle;
        dec_dispatch_order.push_back(number);
      end
    end
    if (rst_n && enc_job_valid && enc_job_ready) begin
      int number;
      number = (enc_job_in_addr >> 12) & 16'hFFFF;
      if (number >= jobs.size()) fail("encode dispatch of an unknown job");
      else begin
        if (jobs[number].dispatched) fail($sformatf("job %0d dispatched twice", number));
        if (jobs[number].opcode < 2 || !jobs[number].expect_run)
          fail($sformatf("job %0d is not a valid encode", number));
        if (enc_job_a != jobs[number].a || enc_job_e != jobs[number].e || enc_job_bch != (jobs[number].opcode == 3) ||
            enc_job_rnti != jobs[number].rnti || enc_job_out_addr != jobs[number].out_addr[AW-1:0])
          fail($sformatf("encode job %0d fields differ from its descriptor", number));
        jobs[number].dispatched = 1;
        jobs[number].dispatch_cycle = cycle;
        enc_dispatch_order.push_back(number);
      end
    end
  end

  // Search jobs: descriptor, dispatch fields and entry reads

  // Entries that the engine may read, by job-table id, from dispatch to the
  // engine's answer
  bit srch_live[16];
  int srch_live_job[16];
  int srch_reads_checked = 0;
  bit srch_reader_on = 1'b0;

  // Pack an entry as the read port gives it
  function automatic logic [10:0] packed_entry(input int entry);
    return {1'(entry >> 12), 3'(entry >> 8), 7'(entry)};
  endfunction

  // RNTI r as the dispatch gives it: 0 at and above NRNTI
  function automatic logic [63:0] expected_rnti(input job_t job);
    logic [63:0] value = '0;
    for (int r = 0; r < 4; r++) if (r < job.nrnti) value[16*r+:16] = 16'(job.rntis[r]);
    return value;
  endfunction

  task automatic check_search_dispatch(input int number);
    job_t job = jobs[number];
    if (!dec_job_search) fail($sformatf("search job %0d dispatched without dec_job_search", number));
    if (dec_job_a != job.a || dec_job_a1 != job.a1 || dec_job_log2l != job.log2l ||
        dec_job_scale != job.scale || dec_job_leaf != job.leaf || dec_job_full != job.full ||
        dec_job_nent != job.nent || dec_job_nrnti != job.nrnti || dec_job_rnti != expected_rnti(job) ||
        dec_job_in_addr != job.in_addr[AW-1:0] || dec_job_out_addr != job.out_addr[AW-1:0])
      fail($sformatf("search job %0d fields differ from its descriptor", number));
    if (dec_job_seg || dec_job_adapt || dec_job_ibil || dec_job_comb_op != 0)
      fail($sformatf("search job %0d dispatched with seg %0d adapt %0d ibil %0d comb_op %0d", number,
                     dec_job_seg, dec_job_adapt, dec_job_ibil, dec_job_comb_op));
  endtask

  // Track the jobs whose entries are readable
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) srch_live[i] <= 1'b0;
    end else begin
      if (dec_done_valid && dec_done_ready) srch_live[dec_done_id] <= 1'b0;
      if (dec_job_valid && dec_job_ready && dec_job_search) begin
        srch_live[dec_job_id] <= 1'b1;
        srch_live_job[dec_job_id] <= (dec_job_in_addr >> 12) & 16'hFFFF;
      end
    end
  end

  // Read random entries of running searches in random cycles, back to back
  // included, and compare each with its descriptor a cycle later
  initial begin
    int pending_job;
    int pending_entry;
    bit zero_pending;
    pending_job = -1;
    zero_pending = 1'b0;
    forever begin
      @(negedge clk);
      // Without the downlink side every entry read gives 0
      if (zero_pending && srch_rd_data !== '0)
        fail($sformatf("entry read gave 0x%0h without the downlink side", srch_rd_data));
      zero_pending = 1'b0;
      if (pending_job >= 0) begin
        if (srch_rd_data !== packed_entry(jobs[pending_job].entry[pending_entry]))
          fail($sformatf("search job %0d entry %0d read 0x%0h, expected 0x%0h", pending_job, pending_entry,
                         srch_rd_data, packed_entry(jobs[pending_job].entry[pending_entry])));
        else srch_reads_checked++;
      end
      pending_job = -1;
      srch_rd_en = 1'b0;
      if (srch_reader_on && rst_n && $urandom_range(99) < 60) begin
        int id;
        id = $urandom_range(15);
        srch_rd_en = 1'b1;
        srch_rd_id = 4'(id);
        srch_rd_ent = 4'($urandom_range(15));
        zero_pending = !ENABLE_ENC;
        if (srch_live[id]) begin
          pending_job = srch_live_job[id];
          pending_entry = $urandom_range(jobs[pending_job].nent - 1);
          srch_rd_ent = 4'(pending_entry);
        end
      end
    end
  end

  // Place one search descriptor. Fields a search ignores are filled with
  // nonzero values, and entries at and above NENT with random bits.
  task automatic post_search(input int ring, input int nent, input int nrnti, input int a0,
                             input int a1, input int entries[16], input int log2l = 1,
                             input bit full = 0, input int outcome = 0, output int number);
    job_t job;
    longint unsigned desc;
    number = jobs.size();
    job.ring = ring;
    job.index = ring_prod_sw[ring];
    job.tag = 32'h5E00_0000 | number;
    job.opcode = 4;
    job.a = a0;
    job.a1 = a1;
    job.e = 0;
    job.nent = nent;
    job.nrnti = nrnti;
    job.full = full;
    job.log2l = log2l;
    job.ibil = 1;
    job.scale = number % 8;
    job.comb_op = 1 + number % 3;
    job.comb_ctx = number % 32;
    job.adapt = 1;
    job.leaf = number % 2;
    job.retry = 0;
    job.rnti = 0;
    for (int i = 0; i < 16; i++) job.entry[i] = (i < nent) ? entries[i] : $urandom_range(16'hFFFF);
    for (int r = 0; r < 4; r++) job.rntis[r] = $urandom_range(16'hFFFF);
    job.in_addr = 64'h00_8000_0000 | (longint'(number) << 12) | (longint'(outcome) << 8) | 64'h3;
    job.out_addr = 64'h00_C000_0000 | (longint'(number) << 12) | 64'h5;
    enqueue_job(job, number, desc);
    u_mem.write_word(desc + 0,
                     32'd4 | (32'(log2l) << 4) | (32'(job.ibil) << 6) | (32'(job.leaf) << 7) |
                     (32'(job.scale) << 8) | (32'(job.adapt) << 11) | (32'(job.comb_op) << 12) |
                     (32'(full) << 14) | (32'(job.comb_ctx) << 16) | (32'(nent & 15) << 24) |
                     (32'(nrnti & 7) << 28) | 32'h8020_8000);
    u_mem.write_word(desc + 4, job.tag);
    u_mem.write_word(desc + 8, 32'(a0 & 16'h7FF) | (32'(a1 & 16'h7FF) << 16) | 32'hF800_F800);
    u_mem.write_word(desc + 12, 32'(job.rntis[0]) | (32'(job.rntis[1]) << 16));
    write_addresses(desc, job);
    for (int w = 8; w < 15; w++)
      u_mem.write_word(desc + 4 * w, 32'(job.entry[2*(w-8)] & 16'hFFFF) |
                       (32'(job.entry[2*(w-8)+1] & 16'hFFFF) << 16));
    u_mem.write_word(desc + 60, 32'(job.rntis[2]) | (32'(job.rntis[3]) << 16));
    ring_prod_sw[ring] = (ring_prod_sw[ring] + 1) % ring_size[ring];
  endtask

  // Build an entry from its fields, with nonzero reserved bits
  function automatic int entry_of(input int cce, input int alc, input int sel);
    return (cce & 127) | ((alc & 7) << 8) | ((sel & 1) << 12) | 16'hA880;
  endfunction

  // A list of valid entries at AL 2 and above for both sizes
  function automatic void fill_entries(output int entries[16], input int seed);
    for (int i = 0; i < 16; i++) begin
      int alc;
      alc = 1 + (seed + i) % 4;
      entries[i] = entry_of(((seed * 7 + i * 13) % 128) & ~((1 << alc) - 1), alc, (seed + i) % 2);
    end
  endfunction

  // Combining store stand-in: context reads answer one cycle after the
  // request with the context, word and cycle packed in
  function automatic logic [31:0] stat_value(input int ctx, input bit word,
                                             input longint unsigned at);
    return {word, 2'b01, 5'(ctx), 24'(at)};
  endfunction

  longint unsigned last_ar_cycle = 0;
  int stat_reads = 0;
  logic [4:0] stat_expect_ctx;
  logic stat_expect_word;
  longint unsigned stat_expect_cycle = 0;

  always @(posedge clk) begin
    if (stat_rd_en) stat_rd_data <= stat_value(stat_rd_ctx, stat_rd_word, cycle);
    if (rst_n && s_axil_arvalid && s_axil_arready) begin
      last_ar_cycle <= cycle;
      if (s_axil_araddr >= 16'h0400 && s_axil_araddr <= 16'h04FF) begin
        stat_expect_ctx <= s_axil_araddr[7:3];
        stat_expect_word <= s_axil_araddr[2];
        stat_expect_cycle <= cycle + 1;
      end
    end
    if (rst_n && stat_rd_en) begin
      stat_reads <= stat_reads + 1;
      if (cycle != stat_expect_cycle || stat_rd_ctx != stat_expect_ctx ||
          stat_rd_word != stat_expect_word)
        fail($sformatf("stat_rd_en for context %0d word %0d, expected context %0d word %0d one cycle after the read address",
                       stat_rd_ctx, stat_rd_word, stat_expect_ctx, stat_expect_word));
    end
  end

  // Busy bits: set the cycle after a combining decode is dispatched, cleared
  // when the engine returns it. busy_hold stands for contexts held by jobs
  // that the testbench does not model.
  logic [31:0] busy_model = '0;
  logic [31:0] busy_hold = '0;
  logic [4:0] ctx_of_id[16];
  logic [15:0] id_has_ctx = '0;
  int busy_dispatches = 0;

  assign comb_busy = ENABLE_COMB ? (busy_model | busy_hold) : 32'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_model <= '0;
      id_has_ctx <= '0;
    end else begin
      if (dec_done_valid && dec_done_ready && id_has_ctx[dec_done_id]) begin
        busy_model[ctx_of_id[dec_done_id]] <= 1'b0;
        id_has_ctx[dec_done_id] <= 1'b0;
      end
      if (dec_job_valid && dec_job_ready && dec_job_comb_op != 0) begin
        if (comb_busy[dec_job_comb_ctx])
          fail($sformatf("decode dispatched on busy context %0d", dec_job_comb_ctx));
        busy_model[dec_job_comb_ctx] <= 1'b1;
        ctx_of_id[dec_job_id] <= dec_job_comb_ctx;
        id_has_ctx[dec_job_id] <= 1'b1;
        busy_dispatches <= busy_dispatches + 1;
      end
    end
  end

  // Abort-bit RAM: updates of one word close together, counted so that the
  // tests can show they reached both orders at the closest spacing
  int abort_set_after_clear = 0;
  int abort_clear_after_set = 0;
  longint unsigned reset_end_cycle = 0;
  longint unsigned first_fetch_cycle = 0;
  bit fetch_seen = 0;
  longint unsigned bits_last_cycle = 0;
  logic [4:0] bits_last_word;
  bit bits_last_set;
  bit bits_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_seen <= 0;
      bits_seen <= 0;
      reset_end_cycle <= cycle + 1;
    end else begin
      if (rd_cmd_valid && rd_cmd_ready && !fetch_seen) begin
        fetch_seen <= 1;
        first_fetch_cycle <= cycle;
      end
      if (u_jobq.u_abort.u_abort_bits.set_en || u_jobq.u_abort.u_abort_bits.clear_en) begin
        logic [4:0] word;
        bit is_set;
        is_set = u_jobq.u_abort.u_abort_bits.set_en;
        word = is_set ? {u_jobq.u_abort.u_abort_bits.set_ring, u_jobq.u_abort.u_abort_bits.set_index[7:5]} :
            {u_jobq.u_abort.u_abort_bits.clear_ring, u_jobq.u_abort.u_abort_bits.clear_index[7:5]};
        if (bits_seen && cycle - bits_last_cycle <= 2 && word == bits_last_word) begin
          if (is_set && !bits_last_set) abort_set_after_clear <= abort_set_after_clear + 1;
          if (!is_set && bits_last_set) abort_clear_after_set <= abort_clear_after_set + 1;
        end
        bits_seen <= 1;
        bits_last_cycle <= cycle;
        bits_last_word <= word;
        bits_last_set <= is_set;
      end
    end
  end

  // Completion events in consecutive cycles, and the closest two. With one
  // record write open at a time none can be consecutive, and the register
  // test drives the counters' back-to-back case alone.
  int cpl_back_to_back = 0;
  longint unsigned cpl_gap_min = 0;
  longint unsigned last_cpl_cycle = 0;
  bit cpl_seen = 0;
  logic last_cpl_event = 1'b0;
  always @(posedge clk) begin
    last_cpl_event <= rst_n && cpl_event;
    if (rst_n && cpl_event && last_cpl_event) cpl_back_to_back <= cpl_back_to_back + 1;
    if (rst_n && cpl_event) begin
      if (cpl_seen && (cpl_gap_min == 0 || cycle - last_cpl_cycle < cpl_gap_min))
        cpl_gap_min <= cycle - last_cpl_cycle;
      cpl_seen <= 1;
      last_cpl_cycle <= cycle;
    end
  end

  // Pulses of the register file alone, counted at the clock
  int alone_enable_set_pulses[4] = '{0, 0, 0, 0};
  int alone_abort_pulses = 0;
  logic [9:0] alone_abort_last = '0;
  int alone_tick_pulses = 0;
  always @(posedge clk) begin
    if (alone_rst_n) begin
      for (int r = 0; r < 4; r++)
        if (a_ring_enable_set[r]) alone_enable_set_pulses[r] <= alone_enable_set_pulses[r] + 1;
      if (a_abort_req_valid) begin
        alone_abort_pulses <= alone_abort_pulses + 1;
        alone_abort_last <= {a_abort_req_ring, a_abort_req_index};
      end
      if (a_slot_tick) alone_tick_pulses <= alone_tick_pulses + 1;
    end
  end

  // Record commands after a failed completion write
  bit fatal_seen = 0;
  int writes_after_fatal = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_seen <= 0;
    end else begin
      if (wr_done_valid && wr_done_err) fatal_seen <= 1;
      if (fatal_seen && wr_cmd_valid && wr_cmd_ready) writes_after_fatal <= writes_after_fatal + 1;
    end
  end

  // Record writes open on the write port, and what had finished when a
  // record write was answered with an error
  int records_open = 0;
  int records_open_max = 0;
  int record_commands = 0;
  int jobs_done_seen = 0;
  int jobs_done_at_error = -1;
  always @(posedge clk) begin
    if (!rst_n) begin
      records_open <= 0;
      records_open_max <= 0;
      record_commands <= 0;
      jobs_done_seen <= 0;
      jobs_done_at_error <= -1;
    end else begin
      int open_now;
      open_now = records_open + (wr_cmd_valid && wr_cmd_ready) - wr_done_valid;
      records_open <= open_now;
      if (open_now > records_open_max) records_open_max <= open_now;
      if (wr_cmd_valid && wr_cmd_ready) record_commands <= record_commands + 1;
      jobs_done_seen <= jobs_done_seen + (dec_done_valid && dec_done_ready) +
          (enc_done_valid && enc_done_ready);
      if (wr_done_valid && wr_done_err && jobs_done_at_error < 0) jobs_done_at_error <= jobs_done_seen;
    end
  end

  // Cycle watchdog
  initial begin
    #(10 * 3_000_000);
    $display("FAIL: watchdog expired");
    $finish;
  end

  // Tests
  task automatic test_regs_alone();
    logic [31:0] value;
    $display("[tb] register file: reset values, access in the first cycle after reset");
    alone_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (a_awready || a_wready || a_arready || a_bvalid || a_rvalid)
      fail("register slave handshake high in reset");
    a_araddr = R_ID;
    a_arvalid = 1'b1;
    a_rready = 1'b1;
    alone_rst_n = 1'b1;
    #1;
    if (!a_arready) fail("read not accepted in the first cycle after reset");
    @(negedge clk);
    a_arvalid = 1'b0;
    while (!a_rvalid) @(negedge clk);
    check_eq("ID in the first cycle after reset", a_rdata, 32'h4F47_4353);
    @(negedge clk);
    a_rready = 1'b0;

    alone_expect(R_BUILD, {MAP_VERSION, 8'd0, 4'(MAX_L), 2'b00, 1'(ENABLE_COMB), 1'(ENABLE_ENC)},
                 "BUILD");
    alone_expect(R_IRQ_STATUS, 0, "IRQ_STATUS");
    alone_expect(R_IRQ_MASK, 0, "IRQ_MASK");
    alone_expect(R_FATAL, 0, "FATAL");
    alone_expect(R_CQ_BASE_LO, 0, "CQ_BASE_LO");
    alone_expect(R_CQ_BASE_HI, 0, "CQ_BASE_HI");
    alone_expect(R_CQ_LOG2SIZE, 0, "CQ_LOG2SIZE");
    alone_expect(R_CQ_PROD, 10'h155, "CQ_PROD from the queue");
    alone_expect(R_CQ_CONS, 0, "CQ_CONS");
    alone_expect(R_ABORT_STATUS, 0, "ABORT_STATUS");
    alone_expect(R_COMB_BASE_LO, 0, "COMB_BASE_LO");
    alone_expect(R_COMB_TIMEOUT, 0, "COMB_TIMEOUT");
    alone_expect(R_LAST_DEC, 0, "LAST_DEC_CYCLES");
    for (int r = 0; r < 4; r++) begin
      alone_expect(ring_reg(r, RING_BASE_LO), 0, "RING_BASE_LO");
      alone_expect(ring_reg(r, RING_LOG2SIZE), 0, "RING_LOG2SIZE");
      alone_expect(ring_reg(r, RING_PROD), 0, "RING_PROD");
      alone_expect(ring_reg(r, RING_CONS), (32'h4433_2211 >> (8 * r)) & 32'hFF, "RING_CONS");
      alone_expect(ring_reg(r, RING_CTRL), 0, "RING_CTRL");
    end
    for (int c = 0; c < 12; c++) alone_expect(R_CNT_STATUS + 16'(4 * c), 0, "counter");

    $display("[tb] register file: read/write fields, reserved bits, WSTRB");
    alone_write(R_CQ_BASE_LO, 32'hFFFF_FFFF);
    alone_expect(R_CQ_BASE_LO, 32'hFFFF_FFF0, "CQ_BASE_LO low bits read 0");
    alone_write(R_COMB_BASE_LO, 32'hFFFF_FFFF);
    alone_expect(R_COMB_BASE_LO, ENABLE_COMB ? 32'hFFFF_F800 : 32'h0,
                 "COMB_BASE_LO low bits read 0, all of it without the store");
    alone_write(R_COMB_BASE_HI, 32'h89AB_CDEF);
    alone_expect(R_COMB_BASE_HI, ENABLE_COMB ? 32'h0000_00EF : 32'h0,
                 "COMB_BASE_HI keeps the bits below ADDR_WIDTH");
    alone_write(ring_reg(2, RING_BASE_LO), 32'h1234_5678);
    alone_expect(ring_reg(2, RING_BASE_LO), 32'h1234_5640, "RING_BASE_LO low bits read 0");
    alone_write(ring_reg(2, RING_BASE_HI), 32'h0000_00AB);
    check_eq("ring 2 base output", a_ring_base[2*AW+:AW], 40'hAB_1234_5640);
    alone_write(ring_reg(1, RING_PROD), 32'hFFFF_FF37);
    alone_expect(ring_reg(1, RING_PROD), 32'h37, "RING_PROD");
    alone_write(ring_reg(1, RING_PROD), 32'hFFFF_FF99, 4'b0010);
    alone_expect(ring_reg(1, RING_PROD), 32'h37, "RING_PROD after a write of byte 1 only");
    // The high half keeps address bits 39:32 only
    alone_write(R_CQ_BASE_HI, 32'h1122_3344, 4'b0101);
    alone_expect(R_CQ_BASE_HI, 32'h0000_0044, "CQ_BASE_HI under WSTRB 0101");
    alone_write(R_CQ_BASE_HI, 32'hAABB_CCDD, 4'b1110);
    alone_expect(R_CQ_BASE_HI, 32'h0000_0044, "CQ_BASE_HI under WSTRB 1110");
    alone_write(R_CQ_BASE_HI, 32'hAABB_CCDD, 4'b0001);
    alone_expect(R_CQ_BASE_HI, 32'h0000_00DD, "CQ_BASE_HI under WSTRB 0001");
    check_eq("completion ring base output", a_cq_base, 40'hDD_0000_0000 | a_cq_base[31:0]);
    alone_write(R_COMB_TIMEOUT, 32'hFFFF_FFFF);
    alone_expect(R_COMB_TIMEOUT, ENABLE_COMB ? 32'h0000_FFFF : 32'h0, "COMB_TIMEOUT");
    alone_write(R_CQ_CONS, 32'hFFFF_FFFF);
    alone_expect(R_CQ_CONS, 32'h3FF, "CQ_CONS");
    alone_write(R_CQ_LOG2SIZE, 32'hFFFF_FFF7);
    alone_expect(R_CQ_LOG2SIZE, 32'h7, "CQ_LOG2SIZE");
    alone_write(R_ID, 32'h0);
    alone_expect(R_ID, 32'h4F47_4353, "ID ignores writes");
    alone_write(ring_reg(3, RING_CONS), 32'h0);
    alone_expect(ring_reg(3, RING_CONS), 32'h44, "RING_CONS ignores writes");

    $display("[tb] register file: SLVERR for unmapped addresses");
    alone_write(16'h0008, 32'h1, 4'hF, 2'b10);
    alone_read(16'h0008, value, 2'b10);
    check_eq("SLVERR read data", value, 0);
    alone_read(16'h0180, value, 2'b10);
    alone_read(16'h011C, value, 2'b10);
    alone_read(16'h0240, value, 2'b10);
    alone_write(16'h0240, 32'h1, 4'hF, 2'b10);
    alone_read(16'h0244, value, 2'b10);
    alone_read(16'h1000, value, 2'b10);
    alone_read(16'hFFFC, value, 2'b10);
    alone_write(16'h1014, 32'h7F, 4'hF, 2'b10);
    alone_expect(R_IRQ_MASK, 0, "IRQ_MASK unchanged by a write above 0x0FFF");
    alone_read(16'h0016, value);
    check_eq("address bits 1:0 ignored", value, 0);

    $display("[tb] register file: ring enable pulses, abort request, slot tick");
    begin
      int pulses_before;
      pulses_before = alone_enable_set_pulses[2];
      alone_write(ring_reg(2, RING_CTRL), 32'h1);
      repeat (2) @(negedge clk);
      check_eq("ring_enable_set pulses", alone_enable_set_pulses[2] - pulses_before, 1);
      check_eq("ring_enable", a_ring_enable, 4'b0100);

      pulses_before = alone_abort_pulses;
      alone_write(R_ABORT_REQ, 32'h0000_0325);
      repeat (2) @(negedge clk);
      check_eq("abort_req_valid pulses", alone_abort_pulses - pulses_before, 1);
      check_eq("abort request", alone_abort_last, 10'h325);

      // An abort request waits while the job queue cannot take it
      pulses_before = alone_abort_pulses;
      a_abort_req_ready = 1'b0;
      fork
        alone_write(R_ABORT_REQ, 32'h0000_0107);
        begin
          repeat (12) begin
            @(negedge clk);
            if (a_bvalid) fail("abort write answered while the abort queue was full");
          end
          check_eq("abort requests passed while the queue was full", alone_abort_pulses - pulses_before, 0);
          a_abort_req_ready = 1'b1;
        end
      join
      repeat (2) @(negedge clk);
      check_eq("held abort request pulses", alone_abort_pulses - pulses_before, 1);
      check_eq("held abort request", alone_abort_last, 10'h107);

      pulses_before = alone_tick_pulses;
      alone_write(R_SLOT_TICK, 32'h0);
      repeat (2) @(negedge clk);
      check_eq("slot tick pulses", alone_tick_pulses - pulses_before, 1);
    end

    $display("[tb] register file: IRQ_STATUS write-1-to-clear, set wins, mask and irq");
    a_halt_event  = 4'b1010;
    a_fatal_event = 1'b1;
    @(negedge clk);
    a_halt_event  = 4'b0000;
    a_fatal_event = 1'b0;
    alone_expect(R_IRQ_STATUS, 32'h34, "IRQ_STATUS after halt and fatal events");
    repeat (3) @(negedge clk);
    if (a_irq) fail("irq high with a zero mask");
    alone_write(R_IRQ_MASK, 32'hFFFF_FF20);
    alone_expect(R_IRQ_MASK, 32'h20, "IRQ_MASK");
    repeat (2) @(negedge clk);
    if (!a_irq) fail("irq low with an unmasked source");
    alone_write(R_IRQ_STATUS, 32'h20);
    alone_expect(R_IRQ_STATUS, 32'h14, "IRQ_STATUS after clearing bit 5");
    repeat (2) @(negedge clk);
    if (a_irq) fail("irq high after its source was cleared");
    alone_write_with_event(R_IRQ_STATUS, 32'h1, 0);
    alone_expect(R_IRQ_STATUS, 32'h15, "set wins over clear in the same cycle");
    alone_write(R_IRQ_STATUS, 32'hFFFF_FFFF);
    alone_expect(R_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");

    $display("[tb] register file: counters, clear with increment, saturation, LAST_DEC_CYCLES");
    for (int s = 0; s < 8; s++) begin
      repeat (s + 1) begin
        a_cpl_event  = 1'b1;
        a_cpl_status = 4'(s);
        @(negedge clk);
      end
      a_cpl_event = 1'b0;
    end
    repeat (2) begin
      a_fetch_err_event = 1'b1;
      a_rd_err_event = 1'b1;
      @(negedge clk);
    end
    a_fetch_err_event = 1'b0;
    a_rd_err_event = 1'b0;
    a_wr_err_event = 1'b1;
    @(negedge clk);
    a_wr_err_event = 1'b0;
    // Status 0 also counts the event sent with the IRQ_STATUS write above
    for (int s = 0; s < 8; s++)
      alone_expect(R_CNT_STATUS + 16'(4 * s), s + 1 + (s == 0), "CNT_STATUS");
    alone_expect(R_CNT_FETCH_ERR, 2, "CNT_FETCH_ERR");
    alone_expect(R_CNT_RD_ERR, 2, "CNT_RD_ERR");
    alone_expect(R_CNT_WR_ERR, 1, "CNT_WR_ERR");
    alone_expect(R_IRQ_STATUS, 32'h1, "completion interrupt bit");
    alone_write(R_CNT_STATUS + 16'd12, 32'h1234);
    alone_expect(R_CNT_STATUS + 16'd12, 0, "a write clears the counter");
    alone_write_with_event(R_CNT_FETCH_ERR, 32'h0, 2);
    alone_expect(R_CNT_FETCH_ERR, 1, "clear with increment in the same cycle reads 1");
    // Preset the counter near its limit rather than run 2^32 events
    @(negedge clk);
    u_regs_alone.u_count_ram.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[5] = 46'hFFFF_FFFD;
    @(negedge clk);
    repeat (4) begin
      a_cpl_event  = 1'b1;
      a_cpl_status = 4'd5;
      @(negedge clk);
    end
    a_cpl_event = 1'b0;
    alone_expect(R_CNT_STATUS + 16'd20, 32'hFFFF_FFFF, "counter saturates");
    alone_write(R_CNT_STATUS + 16'd20, 32'h0);
    alone_expect(R_CNT_STATUS + 16'd20, 0, "saturated counter clears");
    test_regs_counter_burst();
    test_regs_retry_counter();
    a_dec_cycles = 32'hCAFE_F00D;
    a_dec_cycles_valid = 1'b1;
    @(negedge clk);
    a_dec_cycles_valid = 1'b0;
    a_dec_cycles = 32'h0;
    alone_expect(R_LAST_DEC, 32'hCAFE_F00D, "LAST_DEC_CYCLES");
    a_abort_status = 2'd3;
    a_ring_halted  = 4'b0100;
    a_ring_fatal   = 1'b1;
    alone_expect(R_ABORT_STATUS, 3, "ABORT_STATUS from the queue");
    alone_expect(ring_reg(2, RING_STATUS), 3, "RING_STATUS halted and fatal");
    alone_expect(ring_reg(1, RING_STATUS), 2, "RING_STATUS fatal only");
    alone_expect(R_FATAL, 1, "FATAL");

    $display("[tb] register file: read and write in progress together");
    fork
      alone_write(R_COMB_TIMEOUT, 32'h0000_1234);
      alone_expect(R_BUILD, {MAP_VERSION, 8'd0, 4'(MAX_L), 2'b00, 1'(ENABLE_COMB), 1'(ENABLE_ENC)},
                   "BUILD during a write");
    join
    alone_expect(R_COMB_TIMEOUT, ENABLE_COMB ? 32'h1234 : 32'h0,
                 "COMB_TIMEOUT after the overlapped write");
  endtask

  // CNT_RETRY shares the counter RAM with the completion counters, and its
  // events may fall in the cycles of completions and of the error counters' events
  task automatic test_regs_retry_counter();
    $display("[tb] register file: CNT_RETRY beside the error counters, clear, saturation");
    alone_write(R_CNT_RETRY, 32'h0);
    alone_write(R_CNT_RD_ERR, 32'h0);
    alone_write(R_CNT_WR_ERR, 32'h0);
    alone_write(R_CNT_FETCH_ERR, 32'h0);
    @(negedge clk);
    for (int n = 0; n < 12; n++) begin
      a_retry_event = 1'b1;
      a_rd_err_event = (n % 2 == 0);
      a_wr_err_event = (n % 3 == 0);
      a_fetch_err_event = (n % 4 == 0);
      @(negedge clk);
    end
    a_retry_event = 1'b0;
    a_rd_err_event = 1'b0;
    a_wr_err_event = 1'b0;
    a_fetch_err_event = 1'b0;
    a_retry_event = 1'b1;
    @(negedge clk);
    a_retry_event = 1'b0;
    alone_expect(R_CNT_RETRY, 13, "CNT_RETRY after 13 events, 12 beside error events");
    alone_expect(R_CNT_RD_ERR, 6, "CNT_RD_ERR beside retry events");
    alone_expect(R_CNT_WR_ERR, 4, "CNT_WR_ERR beside retry events");
    alone_expect(R_CNT_FETCH_ERR, 3, "CNT_FETCH_ERR beside retry events");
    alone_write(R_CNT_RETRY, 32'hFFFF_FFFF);
    alone_expect(R_CNT_RETRY, 0, "a write clears CNT_RETRY");
    alone_write_with_event(R_CNT_RETRY, 32'h0, 3);
    alone_expect(R_CNT_RETRY, 1, "CNT_RETRY clear with increment in the same cycle reads 1");
    alone_expect(R_CNT_FETCH_ERR, 3, "CNT_FETCH_ERR untouched by the CNT_RETRY clear");
    // Preset the counter near its limit rather than run 2^32 events
    @(negedge clk);
    u_regs_alone.u_count_ram.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[11] = 46'hFFFF_FFFD;
    repeat (4) begin
      a_retry_event = 1'b1;
      @(negedge clk);
    end
    a_retry_event = 1'b0;
    alone_expect(R_CNT_RETRY, 32'hFFFF_FFFF, "CNT_RETRY saturates");
    alone_write(R_CNT_RETRY, 32'h0);
    alone_expect(R_CNT_RETRY, 0, "saturated CNT_RETRY clears");
    test_regs_retry_beside_completions();
  endtask

  // A retry in the cycle of a completion, in a run of completions, and with a clear
  task automatic test_regs_retry_beside_completions();
    logic [31:0] status2;
    $display("[tb] register file: CNT_RETRY beside completions and clears");
    alone_write(R_CNT_RETRY, 32'h0);
    alone_write(R_CNT_STATUS + 16'd8, 32'h0);
    @(negedge clk);
    a_cpl_status  = 4'd2;
    a_cpl_event   = 1'b1;
    a_retry_event = 1'b1;
    @(negedge clk);
    a_cpl_event   = 1'b0;
    a_retry_event = 1'b0;
    alone_expect(R_CNT_RETRY, 1, "CNT_RETRY after a retry in the cycle of a completion");
    alone_expect(R_CNT_STATUS + 16'd8, 1, "CNT_STATUS 2 after that completion");

    // A retry held through a run of completions on every cycle, then one beside
    // completions on every other cycle
    @(negedge clk);
    for (int n = 0; n < 6; n++) begin
      a_cpl_event   = 1'b1;
      a_retry_event = (n == 1);
      @(negedge clk);
    end
    for (int n = 0; n < 6; n++) begin
      a_cpl_event   = (n % 2 == 0);
      a_retry_event = (n == 2);
      @(negedge clk);
    end
    a_cpl_event   = 1'b0;
    a_retry_event = 1'b0;
    alone_expect(R_CNT_RETRY, 3, "CNT_RETRY after retries inside runs of completions");
    alone_expect(R_CNT_STATUS + 16'd8, 10, "CNT_STATUS 2 after the runs");

    // Retry, completion and clear of CNT_RETRY in one cycle: the clear comes first
    alone_write_with_event(R_CNT_RETRY, 32'h0, 4);
    alone_expect(R_CNT_RETRY, 1, "clear with a retry and a completion in its cycle reads 1");
    alone_expect(R_CNT_STATUS + 16'd8, 11, "CNT_STATUS 2 after the completion beside the clear");

    // A clear offered in the cycle after a retry comes after it, so the counter reads 0
    @(negedge clk);
    a_cpl_event   = 1'b1;
    a_retry_event = 1'b1;
    @(negedge clk);
    a_cpl_event   = 1'b0;
    a_retry_event = 1'b0;
    a_awaddr  = R_CNT_RETRY;
    a_wdata   = 32'h0;
    a_wstrb   = 4'hF;
    a_awvalid = 1'b1;
    a_wvalid  = 1'b1;
    a_bready  = 1'b1;
    while (!(a_awready && a_wready)) @(negedge clk);
    @(negedge clk);
    a_awvalid = 1'b0;
    a_wvalid  = 1'b0;
    while (!a_bvalid) @(negedge clk);
    @(negedge clk);
    a_bready = 1'b0;
    alone_expect(R_CNT_RETRY, 0, "clear offered a cycle after a retry and a completion reads 0");
    alone_read(R_CNT_STATUS + 16'd8, status2);
    check_eq("CNT_STATUS 2 after the completion before the clear", status2, 12);

    // Retries in the clearing sweep after reset wait for it, and a clear in the
    // sweep drops a retry that came before it
    $display("[tb] register file: CNT_RETRY events in the first cycles after reset");
    alone_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    alone_rst_n   = 1'b1;
    a_retry_event = 1'b1;
    @(negedge clk);
    a_retry_event = 1'b0;
    alone_expect(R_CNT_RETRY, 1, "retry in the first cycle after reset");
    alone_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    alone_rst_n   = 1'b1;
    a_retry_event = 1'b1;
    @(negedge clk);
    a_retry_event = 1'b0;
    alone_write(R_CNT_RETRY, 32'h0);
    alone_expect(R_CNT_RETRY, 0, "retry in the first cycle after reset, then a clear");
    alone_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    alone_rst_n = 1'b1;
    alone_write_with_event(R_CNT_RETRY, 32'h0, 3);
    alone_expect(R_CNT_RETRY, 1, "clear with a retry in the first cycle after reset reads 1");
  endtask

  // Completion counters share one incrementer: events on every cycle, on one
  // counter and on alternating ones, with the error counters ticking too
  task automatic test_regs_counter_burst();
    int expected[8];
    int expected_fetch;
    logic [31:0] value;
    $display("[tb] register file: completion counters under a completion every cycle");
    for (int c = 0; c < 8; c++) begin
      alone_write(R_CNT_STATUS + 16'(4 * c), 32'h0);
      expected[c] = 0;
    end
    alone_write(R_CNT_FETCH_ERR, 32'h0);
    expected_fetch = 0;
    @(negedge clk);
    for (int n = 0; n < 60; n++) begin
      int status;
      if (n < 16) status = 6;
      else if (n < 24) status = (n % 2) ? 1 : 6;
      else if (n < 32) status = 1;
      else status = $urandom_range(7);
      a_cpl_event = 1'b1;
      a_cpl_status = 4'(status);
      a_fetch_err_event = (n % 3 == 0);
      expected[status]++;
      if (n % 3 == 0) expected_fetch++;
      @(negedge clk);
    end
    a_cpl_event = 1'b0;
    a_fetch_err_event = 1'b0;
    for (int c = 0; c < 8; c++)
      alone_expect(R_CNT_STATUS + 16'(4 * c), expected[c], $sformatf("CNT_STATUS[%0d] after the burst", c));
    alone_expect(R_CNT_FETCH_ERR, expected_fetch, "CNT_FETCH_ERR after the burst");

    // A read waits while the counters are updated and returns a count between
    // the ones before and after its own cycle
    fork
      begin
        repeat (10) begin
          a_cpl_event = 1'b1;
          a_cpl_status = 4'd2;
          @(negedge clk);
        end
        a_cpl_event = 1'b0;
      end
      alone_read(R_CNT_STATUS + 16'd8, value);
    join
    if (value < expected[2] || value > expected[2] + 10)
      fail($sformatf("CNT_STATUS[2] read during events: 0x%0h", value));
    expected[2] += 10;
    alone_expect(R_CNT_STATUS + 16'd8, expected[2], "CNT_STATUS[2] after the events");

    // Clear with an event of the same counter in the cycle the write takes effect
    a_cpl_status = 4'd6;
    alone_write_with_event(R_CNT_STATUS + 16'd24, 32'h0, 0);
    alone_expect(R_CNT_STATUS + 16'd24, 1, "completion counter clear with an increment reads 1");
  endtask

  // Random jobs on all four rings with out-of-order engines
  task automatic test_four_rings();
    int number;
    $display("[tb] four rings: mixed decodes and encodes, engines finish out of order");
    system_reset();
    reg_expect(R_CQ_PROD, 0, "CQ_PROD after reset");
    for (int r = 0; r < 4; r++) begin
      for (int n = 0; n < 14; n++) begin
        int kind;
        kind = $urandom_range(9);
        if (kind < 5)
          post_job(r, 1, $urandom_range(200, 20), $urandom_range(900, 300), $urandom_range(3), 0,
                   ($urandom_range(9) == 0) ? 3 : (($urandom_range(19) == 0) ? 5 : 0), number);
        else if (kind < 8)
          post_job(r, 2, $urandom_range(140, 12), $urandom_range(800, 200), 0, 0, 0, number);
        else if (kind < 9) post_job(r, 3, 32, $urandom_range(800, 56), 0, 0, 0, number);
        else post_job(r, 1, 100, 100, 2, 0, 0, number);
      end
      doorbell(r);
    end
    run_until_complete(56, 60000, "four rings");
    check_counters("four rings");
    for (int r = 0; r < 4; r++)
      reg_expect(ring_reg(r, RING_CONS), 14, "RING_CONS after all complete");
    reg_expect(R_IRQ_STATUS, 32'h1, "completion interrupt");
    reg_write(R_IRQ_MASK, 32'h1);
    repeat (3) @(posedge clk);
    if (!irq) fail("irq low with a pending completion");
    reg_write(R_IRQ_STATUS, 32'h1);
    repeat (3) @(posedge clk);
    if (irq) fail("irq high after the completion bit was cleared");
  endtask

  // Ring 0 is served first when several rings wait
  task automatic test_priority();
    int number;
    int first_ring0;
    int ring3_before;
    $display("[tb] priority: ring 0 decodes overtake waiting ring 3 decodes");
    system_reset();
    u_dec.hold = 1;
    for (int n = 0; n < 4; n++) post_job(3, 1, 40, 400, 1, 0, 0, number);
    doorbell(3);
    repeat (400) @(posedge clk);
    for (int n = 0; n < 4; n++) post_job(0, 1, 40, 400, 1, 0, 0, number);
    doorbell(0);
    repeat (400) @(posedge clk);
    u_dec.capacity = 1;
    u_dec.hold = 0;
    run_until_complete(8, 40000, "priority");
    // Count ring 3 jobs dispatched ahead of the last ring 0 job
    ring3_before = 0;
    foreach (dec_dispatch_order[i]) begin
      if (jobs[dec_dispatch_order[i]].ring == 0) break;
      ring3_before++;
    end
    for (int i = ring3_before; i < ring3_before + 4; i++) begin
      if (i >= dec_dispatch_order.size() || jobs[dec_dispatch_order[i]].ring != 0)
        fail("ring 0 decodes were not dispatched ahead of the waiting ring 3 decodes");
    end
    if (ring3_before > 1)
      fail($sformatf(
           "%0d ring 3 decodes dispatched before ring 0 (one may already be offered)", ring3_before
           ));
    check_counters("priority");
  endtask

  // A waiting decode on ring 3 must not hold back encodes, and a ring with
  // reserved places gets its encode in promptly
  task automatic test_reserve();
    int number;
    int ring1_job;
    longint unsigned posted;
    $display(
        "[tb] reservation: ring 0 has 23 decodes, ring 3 one decode and 20 encodes, then a ring 1 encode");
    system_reset();
    u_dec.run_min = 2500;
    u_dec.run_max = 3000;
    u_enc.run_min = 40;
    u_enc.run_max = 80;
    for (int n = 0; n < 23; n++) post_job(0, 1, 60, 500, 2, 0, 0, number);
    doorbell(0);
    post_job(3, 1, 60, 500, 2, 0, 0, number);
    for (int n = 0; n < 20; n++) post_job(3, 2, 40, 300, 0, 0, 0, number);
    doorbell(3);
    repeat (3000) @(posedge clk);
    post_job(1, 2, 50, 300, 0, 0, 0, ring1_job);
    doorbell(1);
    posted = cycle;
    // Without the encoder the job completes INVALID, which must be as prompt
    while (!jobs[ring1_job].dispatched && !jobs[ring1_job].completed && cycle - posted < 1500) begin
      if (!jobs[ring1_job].expect_run) drain_cq();
      @(posedge clk);
    end
    if (!jobs[ring1_job].dispatched && !jobs[ring1_job].completed)
      fail("ring 1 encode was not served within 1,500 cycles");
    else
      $display(
          "[tb] reservation: ring 1 encode served %0d cycles after its doorbell", cycle - posted
      );
    run_until_complete(45, 400000, "reservation");
    // The waiting ring 3 decode must not hold back the encodes behind it
    if (ENABLE_ENC) begin
      bit decode_seen = 0;
      int encodes_first = 0;
      foreach (dec_dispatch_order[i]) if (jobs[dec_dispatch_order[i]].ring == 3) decode_seen = 1;
      if (!decode_seen) fail("ring 3 decode was never dispatched");
      foreach (enc_dispatch_order[i]) begin
        if (jobs[enc_dispatch_order[i]].ring == 3 && jobs[enc_dispatch_order[i]].dispatch_cycle < jobs[23].dispatch_cycle)
          encodes_first++;
      end
      if (encodes_first < 3)
        fail($sformatf(
             "only %0d ring 3 encodes went ahead of the waiting ring 3 decode", encodes_first));
      else
        $display(
            "[tb] reservation: %0d ring 3 encodes went ahead of the waiting ring 3 decode",
            encodes_first
        );
    end
    check_counters("reservation");
  endtask

  // A 4-entry ring kept full by reposting
  task automatic test_small_ring();
    int number;
    int posted = 0;
    int done_before;
    logic [31:0] cons;
    $display("[tb] small ring: 4 entries kept full, consumer index follows completions");
    system_reset(6, 8);
    reg_write(ring_reg(2, RING_CTRL), 0);
    reg_write(ring_reg(2, RING_LOG2SIZE), 2);
    ring_size[2] = 4;
    reg_write(ring_reg(2, RING_CTRL), 1);
    while (posted < 24) begin
      int outstanding;
      done_before = completed_count;
      reg_read(ring_reg(2, RING_CONS), cons);
      drain_cq();
      if (((cons - done_before) & 3) > completed_count - done_before)
        fail($sformatf(
             "RING_CONS %0d ran ahead of the completion records (%0d seen)", cons, completed_count
             ));
      outstanding = (ring_prod_sw[2] - cons) & 3;
      while (outstanding < 3 && posted < 24) begin
        if (posted % 3 == 2) post_job(2, 2, 30, 200, 0, 0, 0, number);
        else post_job(2, 1, 30, 200, 1, 0, 0, number);
        posted++;
        outstanding++;
      end
      doorbell(2);
      repeat (30) @(posedge clk);
    end
    run_until_complete(24, 40000, "small ring");
    reg_expect(ring_reg(2, RING_CONS), 24 % 4, "RING_CONS at the end");
  endtask

  // Validation corners
  task automatic test_validation();
    int number;
    int count = 0;
    $display("[tb] validation: ranges, K + n_PC against E, build options");
    system_reset();
    post_job(0, 1, 100, 100, 2, 0, 0, number);
    post_job(0, 1, 100, 110, 2, 0, 0, number);
    post_job(0, 1, 100, 111, 2, 0, 0, number);
    post_job(0, 1, 100, 114, 2, 0, 0, number);
    post_job(0, 1, 11, 500, 2, 0, 0, number);
    post_job(0, 1, 12, 20, 2, 0, 0, number);
    post_job(0, 1, 12, 21, 2, 0, 0, number);
    post_job(0, 1, 19, 28, 2, 0, 0, number);
    post_job(0, 1, 20, 30, 2, 0, 0, number);
    post_job(0, 1, 20, 31, 2, 0, 0, number);
    post_job(0, 1, 1706, 8192, 2, 0, 0, number);
    post_job(0, 1, 1707, 8192, 2, 0, 0, number);
    post_job(0, 1, 359, 2000, 2, 0, 0, number);
    post_job(0, 1, 360, 1087, 2, 0, 0, number);
    post_job(0, 1, 360, 1088, 2, 0, 0, number);
    post_job(0, 1, 1013, 1060, 2, 0, 0, number);
    post_job(0, 1, 200, 0, 2, 0, 0, number);
    post_job(0, 1, 200, 8193, 2, 0, 0, number);
    post_job(0, 1, 200, 8192, 3, 0, 0, number);
    post_job(0, 1, 200, 800, 0, 1, 0, number);
    post_job(0, 1, 200, 800, 0, 2, 0, number);
    post_job(0, 1, 200, 800, 0, 3, 0, number);
    post_job(0, 0, 200, 800, 0, 0, 0, number);
    post_job(0, 4, 200, 800, 0, 0, 0, number);
    post_job(0, 15, 200, 800, 0, 0, 0, number);
    post_job(1, 2, 12, 36, 0, 0, 0, number);
    post_job(1, 2, 12, 35, 0, 0, 0, number);
    post_job(1, 2, 11, 200, 0, 0, 0, number);
    post_job(1, 2, 140, 8192, 0, 0, 0, number);
    post_job(1, 2, 141, 8192, 0, 0, 0, number);
    post_job(1, 2, 100, 8193, 0, 0, 0, number);
    post_job(1, 3, 32, 56, 0, 0, 0, number);
    post_job(1, 3, 32, 55, 0, 0, 0, number);
    post_job(1, 3, 31, 200, 0, 0, 0, number);
    post_job(1, 3, 32, 8193, 0, 0, 0, number);
    doorbell(0);
    doorbell(1);
    // Expected statuses written out from the specification for the default build
    if (ENABLE_ENC && ENABLE_COMB && MAX_L == 8) begin
      int expected_invalid[$] = '{
          0,
          1,
          5,
          8,
          11,
          16,
          17,
          21,
          22,
          23,
          24,
          26,
          27,
          29,
          30,
          32,
          33,
          34
      };
      for (int j = 0; j < jobs.size(); j++) begin
        bit invalid = 0;
        foreach (expected_invalid[i]) if (expected_invalid[i] == j) invalid = 1;
        if (invalid != (jobs[j].expect_status == S_INVALID))
          fail($sformatf("validation table and spec function disagree on case %0d", j));
      end
    end
    run_until_complete(jobs.size(), 40000, "validation");
    check_counters("validation");
  endtask

  // Short-code decodes: validation, dispatch, records with CORR and MARGIN
  task automatic test_short();
    int number;
    int first_job;
    int qm_values[10] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 15};
    int outcomes[3] = '{0, 5, 10};
    int invalid_short = 0;
    int valid_short = 0;
    $display("[tb] short codes: validation of A from 1 to 11, QM, word 2 and word 3 of the records");
    system_reset();
    for (int s = 0; s < 8; s++) short_records[s] = '{0, 0};

    // A = 0, E against A, and E against its limit
    post_job(0, 1, 0, 100, 2, 0, 0, number);
    post_job(0, 1, 5, 4, 2, 0, 0, number);
    post_job(0, 1, 5, 5, 2, 0, 0, number);
    post_job(0, 1, 11, 10, 2, 0, 0, number);
    post_job(0, 1, 11, 11, 2, 0, 0, number);
    post_job(0, 1, 11, 8192, 2, 0, 0, number);
    post_job(0, 1, 11, 8193, 2, 0, 0, number);
    post_job(0, 1, 3, 0, 2, 0, 0, number);
    post_job(0, 1, 12, 20, 2, 0, 0, number);
    post_job(0, 1, 1, 1, 2, 0, 0, number);

    // QM for A of 1 and 2, ignored from A = 3
    for (int a = 1; a <= 3; a++) begin
      foreach (qm_values[i]) begin
        qm_override = qm_values[i];
        post_job(1, 1, a, 48, 2, 0, 0, number);
      end
    end
    qm_override = -1;

    // L above MAX_L, LEAF, ADAPT and IBIL are ignored, COMB_OP is not, in
    // every build
    adapt_override = 1;
    leaf_override = 1;
    post_job(2, 1, 7, 64, 3, 0, 0, number);
    post_job(2, 1, 2, 64, 3, 0, 0, number);
    post_job(2, 1, 7, 64, 2, 1, 0, number);
    post_job(2, 1, 7, 64, 2, 2, 0, number);
    post_job(2, 1, 7, 64, 2, 3, 0, number);
    adapt_override = -1;
    leaf_override = -1;

    // OK, READ_ERR and WRITE_ERR between polar decodes, every A
    for (int n = 0; n < 22; n++) begin
      post_job(3, 1, 1 + n % 11, 16 + 7 * n, n % 4, 0, outcomes[n % 3], number);
      if (n % 4 == 1) post_job(3, 1, 40, 300, 1, 0, 0, number);
    end
    foreach (jobs[j]) begin
      if (is_short(jobs[j]) && jobs[j].expect_run) valid_short++;
      else if (jobs[j].opcode == 1 && jobs[j].a <= 11) invalid_short++;
    end
    for (int r = 0; r < 4; r++) doorbell(r);
    run_until_complete(jobs.size(), 60000, "short codes");
    check_counters("short codes");
    $display("[tb] short codes: %0d valid and %0d invalid short-code descriptors", valid_short, invalid_short);
    if (ENABLE_ENC && ENABLE_COMB && MAX_L == 8) begin
      check_eq("valid short-code descriptors, written out from the specification", valid_short, 48);
      check_eq("invalid short-code descriptors, written out from the specification", invalid_short, 18);
    end

    // Aborts: one found while the engine runs and answered ABORTED, one found
    // after the engine reached its decision, so the record drops CORR and
    // MARGIN, and one waiting job
    first_job = jobs.size();
    u_dec.run_min = 3000;
    u_dec.run_max = 3000;
    u_dec.honour_abort = 1;
    post_job(0, 1, 9, 64, 2, 0, 0, number);
    doorbell(0);
    while (!jobs[number].dispatched) @(posedge clk);
    repeat (20) @(posedge clk);
    abort_and_wait(0, jobs[number].index, 2);
    jobs[number].expect_status = S_ABORTED;
    u_dec.honour_abort = 0;
    post_job(0, 1, 2, 64, 2, 0, 0, number);
    doorbell(0);
    while (!jobs[number].dispatched) @(posedge clk);
    repeat (20) @(posedge clk);
    abort_and_wait(0, jobs[number].index, 2);
    jobs[number].expect_status = S_ABORTED;
    u_dec.hold = 1;
    post_job(0, 1, 1, 64, 2, 0, 10, number);
    post_job(0, 1, 4, 64, 2, 0, 0, number);
    doorbell(0);
    repeat (300) @(posedge clk);
    abort_and_wait(0, jobs[number].index, 2);
    jobs[number].expect_status = S_ABORTED;
    u_dec.hold = 0;
    run_until_complete(jobs.size(), 20000, "short-code aborts");
    if (jobs[number].dispatched) fail("aborted waiting short-code job was dispatched");
    u_dec.honour_abort = 1;
    u_dec.run_min = 20;
    u_dec.run_max = 200;
    check_counters("short-code aborts");

    for (int st = 0; st < 8; st++) begin
      if (short_records[st][0] || short_records[st][1])
        $display("[tb] short codes: status %0d, %0d records with CORR and MARGIN, %0d without", st,
                 short_records[st][1], short_records[st][0]);
    end
    if (short_records[S_OK][1] == 0 || short_records[S_WRITE_ERR][1] == 0 ||
        short_records[S_READ_ERR][0] == 0 || short_records[S_ABORTED][0] < 2)
      fail("short codes: a record kind was not reached");
  endtask

  // Completion ring full, then drained
  task automatic test_cq_full();
    int number;
    logic [31:0] prod;
    int writes_before;
    $display("[tb] completion ring full: completions wait, none dropped");
    system_reset(2, 8);
    writes_before = u_mem.wr_count;
    for (int n = 0; n < 9; n++) post_job(n % 2, (n % 3 == 0) ? 2 : 1, 50, 400, 1, 0, 0, number);
    doorbell(0);
    doorbell(1);
    repeat (4000) @(posedge clk);
    reg_read(R_CQ_PROD, prod);
    check_eq("CQ_PROD stops when the ring is full", prod, 3);
    check_eq("record writes while full", u_mem.wr_count - writes_before, 3);
    check_eq("slot 3 untouched", u_mem.read_word(CQ_BASE + 48), 32'hCCCC_CCCC);
    run_until_complete(9, 40000, "completion ring drain");
    check_eq("record writes in all", u_mem.wr_count - writes_before, 9);
    check_counters("completion ring full");
  endtask

  // Descriptor fetch error halts the ring, re-enable resumes after it
  task automatic test_fetch_error();
    int number;
    int failed = 0;
    int expect_before;
    longint unsigned ring1_base;
    $display("[tb] fetch error: the read completes FETCH_ERR, the ring halts, re-enable resumes");
    system_reset(6, 4);
    ring1_base = RING_BASE0 + RING_STRIDE;
    u_mem.rd_err_lo.push_back(ring1_base + 64 * 1 + 8);
    u_mem.rd_err_hi.push_back(ring1_base + 64 * 1 + 12);
    for (int n = 0; n < 4; n++) post_job(1, 1, 50, 400, 1, 0, 0, number);
    for (int n = 0; n < 3; n++) post_job(0, 2, 50, 400, 0, 0, 0, number);
    doorbell(1);
    doorbell(0);
    repeat (600) @(posedge clk);
    // Work out from the memory's log which descriptors the failed read covered
    foreach (u_mem.rd_log_addr[i]) begin
      if (u_mem.rd_log_err[i]) begin
        failed++;
        for (int j = 0; j < jobs.size(); j++) begin
          longint unsigned desc;
          desc = RING_BASE0 + RING_STRIDE * jobs[j].ring + 64 * jobs[j].index;
          if (desc >= u_mem.rd_log_addr[i] && desc < u_mem.rd_log_addr[i] + u_mem.rd_log_len[i]) begin
            jobs[j].expect_status = S_FETCH_ERR;
            jobs[j].fetch_failed = 1;
            jobs[j].expect_run = 0;
          end
        end
      end
    end
    check_eq("failed descriptor reads", failed, 1);
    if (!jobs[1].fetch_failed) fail("descriptor 1 was not in the failed read");
    // Ring 1 descriptors that no read covered wait for the re-enable
    expect_before = 3;
    for (int j = 0; j < 4; j++) begin
      longint unsigned desc;
      bit covered = 0;
      desc = ring1_base + 64 * j;
      foreach (u_mem.rd_log_addr[i]) begin
        if (desc >= u_mem.rd_log_addr[i] && desc < u_mem.rd_log_addr[i] + u_mem.rd_log_len[i])
          covered = 1;
      end
      if (covered) expect_before++;
    end
    run_until_complete(expect_before, 20000, "fetch error, before re-enable");
    reg_expect(ring_reg(1, RING_STATUS), 1, "ring 1 halted");
    reg_expect(ring_reg(0, RING_STATUS), 0, "ring 0 not halted");
    reg_expect(R_IRQ_STATUS, 32'h5, "halt interrupt of ring 1");
    reg_expect(R_CNT_FETCH_ERR, 1, "CNT_FETCH_ERR");
    post_job(1, 1, 60, 300, 1, 0, 0, number);
    doorbell(1);
    repeat (1500) @(posedge clk);
    drain_cq();
    if (jobs[number].completed) fail("a halted ring fetched a new descriptor");
    u_mem.clear_errors();
    reg_write(R_IRQ_STATUS, 32'h4);
    reg_write(ring_reg(1, RING_CTRL), 1);
    run_until_complete(jobs.size(), 20000, "fetch error, after re-enable");
    reg_expect(ring_reg(1, RING_STATUS), 0, "ring 1 running again");
    check_counters("fetch error");
  endtask

  // A descriptor whose abort was found before its read fails completes
  // ABORTED, and the others of that read FETCH_ERR with tag 0
  task automatic test_fetch_error_abort();
    int number;
    int failed = 0;
    longint unsigned ring2_base;
    $display("[tb] fetch error after an abort: the aborted descriptor completes ABORTED, the ring halts");
    system_reset(6, 4);
    ring2_base = RING_BASE0 + 2 * RING_STRIDE;
    u_mem.rd_err_lo.push_back(ring2_base + 64 * 1 + 8);
    u_mem.rd_err_hi.push_back(ring2_base + 64 * 1 + 12);
    for (int n = 0; n < 4; n++) post_job(2, 1, 50, 400, 1, 0, 0, number);

    // Hold the ring while the abort is found, then let the read fail
    reg_write(ring_reg(2, RING_CTRL), 0);
    doorbell(2);
    abort_and_wait(2, 1, 2);
    reg_write(R_IRQ_STATUS, 32'h40);
    reg_write(ring_reg(2, RING_CTRL), 1);
    repeat (600) @(posedge clk);
    foreach (u_mem.rd_log_addr[i]) begin
      if (u_mem.rd_log_err[i]) begin
        failed++;
        foreach (jobs[j]) begin
          longint unsigned desc;
          desc = RING_BASE0 + RING_STRIDE * jobs[j].ring + 64 * jobs[j].index;
          if (jobs[j].ring == 2 && desc >= u_mem.rd_log_addr[i] &&
              desc < u_mem.rd_log_addr[i] + u_mem.rd_log_len[i]) begin
            jobs[j].expect_status = (jobs[j].index == 1) ? S_ABORTED : S_FETCH_ERR;
            jobs[j].fetch_failed = 1;
            jobs[j].expect_run = 0;
          end
        end
      end
    end
    check_eq("failed descriptor reads", failed, 1);
    if (jobs[1].expect_status != S_ABORTED) fail("the aborted descriptor was not in the failed read");
    run_until_complete(4, 20000, "fetch error after an abort");
    reg_expect(ring_reg(2, RING_STATUS), 1, "ring 2 halted");
    reg_expect(R_CNT_FETCH_ERR, 1, "CNT_FETCH_ERR");
    check_counters("fetch error after an abort");
  endtask

  // Completion write error is fatal
  task automatic test_fatal();
    int number;
    logic [31:0] value;
    int writes;
    int reads;
    $display("[tb] completion write error: fatal, every ring halts, no further record");
    system_reset();
    u_mem.wr_err_lo.push_back(CQ_BASE + 32);
    u_mem.wr_err_hi.push_back(CQ_BASE + 48);
    u_dec.run_min = 100;
    u_dec.run_max = 100;
    u_enc.run_min = 5;
    u_enc.run_max = 8;
    // Encodes finish fast, so several records are in flight when one fails
    for (int n = 0; n < 8; n++) post_job(0, (n % 4 == 0) ? 1 : 2, 50, 400, 1, 0, 0, number);
    doorbell(0);
    repeat (3000) @(posedge clk);
    reg_expect(R_FATAL, 1, "FATAL");
    reg_expect(R_CQ_PROD, 2, "CQ_PROD stops before the failed record");
    for (int r = 0; r < 4; r++) reg_expect(ring_reg(r, RING_STATUS), 2, "fatal halt on every ring");
    reg_read(R_IRQ_STATUS, value);
    if (!value[5]) fail("fatal interrupt bit not set");
    writes = u_mem.wr_count;
    reads  = u_mem.rd_log_addr.size();
    for (int n = 0; n < 3; n++) post_job(2, 1, 50, 400, 1, 0, 0, number);
    doorbell(2);
    repeat (1500) @(posedge clk);
    check_eq("record writes after the fatal error", u_mem.wr_count, writes);
    check_eq("descriptor reads after the fatal error", u_mem.rd_log_addr.size(), reads);
    drain_cq();
    check_eq("records before the failure", completed_count, 2);
    check_eq("record commands after the failed write response", writes_after_fatal, 0);
  endtask

  // A record write answered with an error while later records are ready: no
  // further record command, no later record in memory, CQ_PROD at the failed
  // record, fatal and every ring halted
  task automatic test_fatal_one_open();
    int number;
    logic [31:0] value;
    localparam int FAILED_SLOT = 2;
    $display("[tb] completion write error with later records ready: one record write open at a time");
    system_reset();
    u_mem.latency_min = 150;
    u_mem.latency_max = 150;
    u_mem.wr_err_lo.push_back(CQ_BASE + 16 * FAILED_SLOT);
    u_mem.wr_err_hi.push_back(CQ_BASE + 16 * FAILED_SLOT + 16);
    u_dec.run_min = 5;
    u_dec.run_max = 10;
    for (int n = 0; n < 10; n++) post_job(n % 2, 1, 40 + n, 400, 1, 0, 0, number);
    doorbell(0);
    doorbell(1);
    repeat (6000) @(posedge clk);
    $display("[tb] fatal, one open: %0d jobs finished when the failed response came, %0d record commands, at most %0d open",
             jobs_done_at_error, record_commands, records_open_max);
    if (jobs_done_at_error < FAILED_SLOT + 3)
      fail($sformatf("only %0d jobs had finished when the record write failed", jobs_done_at_error));
    check_eq("record writes open at once", records_open_max, 1);
    check_eq("record commands, the failed one last", record_commands, FAILED_SLOT + 1);
    check_eq("record commands after the failed write response", writes_after_fatal, 0);
    for (int slot = FAILED_SLOT + 1; slot < 10; slot++)
      check_eq($sformatf("completion slot %0d after the failure", slot), u_mem.read_word(CQ_BASE + 16 * slot + 4),
               32'hCCCC_CCCC);
    reg_expect(R_CQ_PROD, FAILED_SLOT, "CQ_PROD stays at the failed record");
    reg_expect(R_FATAL, 1, "FATAL");
    for (int r = 0; r < 4; r++) reg_expect(ring_reg(r, RING_STATUS), 2, "fatal halt on every ring");
    reg_read(R_IRQ_STATUS, value);
    if (!value[5]) fail("fatal interrupt bit not set");
    drain_cq();
    check_eq("records before the failure", completed_count, FAILED_SLOT);
    u_mem.latency_min = 4;
    u_mem.latency_max = 30;
  endtask

  task automatic abort_and_wait(input int ring, input int index, input int expected);
    logic [31:0] value;
    int polls = 0;
    reg_write(R_ABORT_REQ, (ring << 8) | index);
    do begin
      reg_read(R_ABORT_STATUS, value);
      polls++;
    end while (value == 1 && polls < 100);
    check_eq($sformatf("abort ring %0d index %0d status", ring, index), value, expected);
  endtask

  // Abort in the ring, in the table, and while running
  task automatic test_abort();
    int number;
    int running_job;
    logic [31:0] value;
    $display("[tb] abort: jobs in the ring, waiting in the table, offered, running, and not found");
    system_reset();

    // Aborts of jobs still in a disabled ring, several outstanding
    reg_write(ring_reg(3, RING_CTRL), 0);
    for (int n = 0; n < 4; n++) post_job(3, 1, 40, 300, 1, 0, 0, number);
    doorbell(3);
    reg_write(R_ABORT_REQ, (3 << 8) | 1);
    reg_write(R_ABORT_REQ, (3 << 8) | 2);
    abort_and_wait(3, 3, 2);
    jobs[1].expect_status = S_ABORTED;
    jobs[2].expect_status = S_ABORTED;
    jobs[3].expect_status = S_ABORTED;
    reg_write(ring_reg(3, RING_CTRL), 1);
    run_until_complete(4, 20000, "abort in ring");
    for (int j = 1; j < 4; j++)
      if (jobs[j].dispatched) fail($sformatf("aborted ring job %0d was dispatched", j));

    // Aborts of a waiting job and of a job already offered to the engine
    u_dec.hold = 1;
    for (int n = 0; n < 3; n++) post_job(0, 1, 40, 300, 1, 0, 0, number);
    doorbell(0);
    repeat (300) @(posedge clk);
    abort_and_wait(0, 2, 2);
    abort_and_wait(0, 0, 2);
    jobs[6].expect_status = S_ABORTED;
    jobs[4].expect_status = S_ABORTED;
    u_dec.hold = 0;
    run_until_complete(7, 20000, "abort in table");
    if (jobs[6].dispatched) fail("aborted waiting job was dispatched");
    if (jobs[4].dispatched) fail("aborted offered job was dispatched");
    if (u_dec.abort_log.size() == 0) fail("offered job did not get an engine abort");

    // Abort of a running job
    u_dec.run_min = 4000;
    u_dec.run_max = 4000;
    post_job(0, 1, 40, 300, 1, 0, 0, running_job);
    doorbell(0);
    while (!jobs[running_job].dispatched) @(posedge clk);
    repeat (20) @(posedge clk);
    abort_and_wait(0, jobs[running_job].index, 2);
    jobs[running_job].expect_status = S_ABORTED;
    run_until_complete(8, 20000, "abort running");
    // Queued jobs get an engine abort too, which the engine ignores
    if (u_dec.abort_log.size() < 2)
      fail($sformatf("%0d engine aborts, expected one for the offered and one for the running job",
                     u_dec.abort_log.size()));

    // Not found
    abort_and_wait(2, 77, 3);
    abort_and_wait(0, 1, 3);
    reg_read(R_IRQ_STATUS, value);
    if (!value[6]) fail("abort interrupt bit not set");

    // Aborts of an offered short-code decode and an offered encode, each
    // held by its engine until the abort is found
    abort_offered(2, 8, 1311, 2, 0, "short-code decode");
    if (ENABLE_ENC) abort_offered(1, 140, 8192, 0, 1, "encode");
    check_counters("abort");
  endtask

  // Abort a job while its engine holds it offered, and check that it never runs
  task automatic abort_offered(input int ring, input int a, input int e, input int log2l, input bit encode,
                               input string what);
    int offered_job;
    if (encode) u_enc.hold = 1;
    else u_dec.hold = 1;
    post_job(ring, encode ? 2 : 1, a, e, log2l, 0, 0, offered_job);
    doorbell(ring);
    wait_offered(offered_job, encode);
    abort_and_wait(ring, jobs[offered_job].index, 2);
    jobs[offered_job].expect_status = S_ABORTED;
    repeat (50) @(posedge clk);
    if (encode) u_enc.hold = 0;
    else u_dec.hold = 0;
    run_until_complete(jobs.size(), 20000, {"abort of an offered ", what});
    if (jobs[offered_job].dispatched) fail({"aborted offered ", what, " was dispatched"});
  endtask

  // Wait until a job is offered to its engine
  task automatic wait_offered(input int number, input bit encode);
    longint unsigned start;
    start = cycle;
    while (!(encode ? (enc_job_valid && ((enc_job_in_addr >> 12) & 16'hFFFF) == number) :
                      (dec_job_valid && ((dec_job_in_addr >> 12) & 16'hFFFF) == number)) &&
           cycle - start < 5000)
      @(posedge clk);
    if (cycle - start >= 5000) fail($sformatf("job %0d was not offered", number));
  endtask

  // Aborts at random times of random jobs, one at a time
  task automatic test_abort_random();
    int number;
    int found = 0;
    int not_found = 0;
    longint unsigned start;
    logic [31:0] value;
    $display("[tb] random aborts: FOUND must complete ABORTED, NOT FOUND must complete normally");
    system_reset();
    for (int r = 0; r < 4; r++) begin
      for (int n = 0; n < 12; n++) begin
        if ($urandom_range(2) == 0) post_job(r, 2, 40, 300, 0, 0, 0, number);
        else post_job(r, 1, $urandom_range(100, 20), 400, 1, 0, 0, number);
      end
    end
    for (int r = 0; r < 4; r++) doorbell(r);
    start = cycle;
    while (completed_count < jobs.size() && cycle - start < 100000) begin
      int pick;
      int polls = 0;
      pick = $urandom_range(jobs.size() - 1);
      reg_write(R_ABORT_REQ, (jobs[pick].ring << 8) | jobs[pick].index);
      do begin
        reg_read(R_ABORT_STATUS, value);
        polls++;
      end while (value == 1 && polls < 100);
      if (value == 2) begin
        found++;
        if (jobs[pick].completed)
          fail($sformatf("abort of completed job %0d reported found", pick));
        jobs[pick].expect_status = S_ABORTED;
      end else if (value == 3) begin
        not_found++;
      end else begin
        fail($sformatf("ABORT_STATUS %0d after an abort request", value));
      end
      drain_cq();
      repeat ($urandom_range(60, 5)) @(posedge clk);
    end
    run_until_complete(jobs.size(), 20000, "random aborts");
    $display("[tb] random aborts: %0d found, %0d not found", found, not_found);
    if (found == 0 || not_found == 0) fail("random aborts did not reach both outcomes");
    check_counters("random aborts");
  endtask

  // Context registers read through the combining store port
  task automatic test_comb_registers();
    logic [31:0] value;
    int reads_before;
    int expected_reads = 0;
    $display("[tb] combining registers: COMB_CTX_STATE and COMB_CTX_TICK through the store port");
    system_reset();
    reads_before = stat_reads;
    for (int c = 0; c < 32; c += 5) begin
      for (int w = 0; w < 2; w++) begin
        reg_read(16'h0400 + 16'(8 * c + 4 * w), value);
        check_eq($sformatf("context %0d word %0d", c, w), value,
                 ENABLE_COMB ? stat_value(c, w, last_ar_cycle + 1) : 32'd0);
        expected_reads++;
      end
    end
    reg_read(16'h04FC, value);
    check_eq("context 31 tick", value, ENABLE_COMB ? stat_value(31, 1, last_ar_cycle + 1) : 32'd0);
    expected_reads++;
    check_eq("store reads", stat_reads - reads_before, ENABLE_COMB ? expected_reads : 0);

    // Other registers keep their one-cycle read between context reads
    fork
      reg_write(R_COMB_TIMEOUT, 32'h0000_0777);
      reg_read(16'h0408, value);
    join
    reg_expect(R_COMB_TIMEOUT, ENABLE_COMB ? 32'h777 : 32'h0, "COMB_TIMEOUT");
    reg_write(16'h0410, 32'hFFFF_FFFF);
    reg_read(16'h0410, value);
    check_eq("context 2 after a write", value, ENABLE_COMB ? stat_value(2, 0, last_ar_cycle + 1) : 32'd0);
  endtask

  // Decodes on busy contexts wait, other rings go ahead, one ring keeps
  // index order, and one context never takes two jobs back to back
  task automatic test_comb_busy();
    int number;
    int held[$];
    int free_jobs[$];
    int comb_jobs = 0;
    int dispatches_before;
    longint unsigned last_index_cycle[4];
    if (!ENABLE_COMB) begin
      $display("[tb] combining busy bits: no store in this build, comb_busy is 0 and combining decodes are INVALID (validation test)");
      return;
    end
    $display("[tb] combining busy bits: a held context stops its ring only");
    system_reset();
    busy_hold[5] = 1'b1;
    ctx_override = 5;
    post_job(0, 1, 40, 300, 1, 2, 0, number);
    held.push_back(number);
    ctx_override = 6;
    post_job(0, 1, 40, 300, 1, 1, 0, number);
    held.push_back(number);
    ctx_override = -1;
    post_job(0, 1, 40, 300, 1, 0, 0, number);
    held.push_back(number);
    ctx_override = 7;
    post_job(1, 1, 40, 300, 1, 2, 0, number);
    free_jobs.push_back(number);
    ctx_override = -1;
    post_job(1, 1, 40, 300, 1, 0, 0, number);
    free_jobs.push_back(number);
    post_job(2, 1, 40, 300, 1, 0, 0, number);
    free_jobs.push_back(number);
    doorbell(0);
    doorbell(1);
    doorbell(2);
    run_until_complete(3, 4000, "combining, other rings while context 5 is held");
    foreach (held[i]) if (jobs[held[i]].dispatched) fail($sformatf("job %0d behind busy context 5 was dispatched", held[i]));
    foreach (free_jobs[i]) if (!jobs[free_jobs[i]].completed) fail($sformatf("job %0d of a free ring did not complete", free_jobs[i]));
    // Change the held contexts away from the clock edge, where the design reads them
    @(negedge clk);
    busy_hold[5] = 1'b0;
    run_until_complete(6, 4000, "combining, ring 0 after context 5 is freed");
    if (!(jobs[held[0]].dispatch_cycle < jobs[held[1]].dispatch_cycle &&
          jobs[held[1]].dispatch_cycle < jobs[held[2]].dispatch_cycle))
      fail("ring 0 decodes did not start in index order");
    check_counters("combining, held context");

    $display("[tb] combining busy bits: jobs on two contexts from four rings, back to back");
    system_reset();
    u_dec.run_min = 3;
    u_dec.run_max = 30;
    dispatches_before = busy_dispatches;
    for (int n = 0; n < 8; n++) begin
      for (int r = 0; r < 4; r++) begin
        if ((n + r) % 4 == 3) begin
          ctx_override = -1;
          post_job(r, 1, 40, 300, 1, 0, 0, number);
        end else begin
          ctx_override = 9 + (n % 2);
          post_job(r, 1, 40, 300, 1, 1 + (n % 2), 0, number);
          comb_jobs++;
        end
      end
    end
    ctx_override = -1;
    for (int r = 0; r < 4; r++) doorbell(r);
    run_until_complete(32, 20000, "combining, shared contexts");
    check_eq("combining dispatches", busy_dispatches - dispatches_before, comb_jobs);
    for (int r = 0; r < 4; r++) begin
      last_index_cycle[r] = 0;
      foreach (jobs[j]) begin
        if (jobs[j].ring == r && jobs[j].dispatched) begin
          if (jobs[j].dispatch_cycle < last_index_cycle[r])
            fail($sformatf("ring %0d decodes started out of index order", r));
          last_index_cycle[r] = jobs[j].dispatch_cycle;
        end
      end
    end
    check_counters("combining, shared contexts");
  endtask

  // Abort bits in RAM: aborts of ring jobs while descriptors of the same
  // RAM word are committed, in both orders and in consecutive cycles
  task automatic test_abort_shared_word();
    int number;
    int rounds = 0;
    int set_after_clear_before;
    int clear_after_set_before;
    $display("[tb] abort bits: back-to-back aborts and fetches on indices of one RAM word");
    set_after_clear_before = abort_set_after_clear;
    clear_after_set_before = abort_clear_after_set;
    for (int round = 0; round < 12; round++) begin
      int ring;
      int parity;
      ring = round % 4;
      parity = (round / 4) % 2;
      system_reset();
      u_mem.stall_pct = 10 + 10 * (round % 4);
      u_dec.hold = 1;
      u_enc.hold = 1;
      // Without the encoder an encode completes INVALID as soon as it is
      // checked, and its abort may then find it finished, so post decodes only
      for (int n = 0; n < 40; n++) post_job(ring, (n % 3 == 2 && ENABLE_ENC) ? 2 : 1, 40, 300, 1, 0, 0, number);
      doorbell(ring);
      // Every job is still queued or held, so every abort is found
      for (int n = parity; n < 40; n += 2) begin
        reg_write(R_ABORT_REQ, (ring << 8) | n);
        jobs[n].expect_status = S_ABORTED;
        repeat ($urandom_range(3)) @(negedge clk);
      end
      repeat (200) @(posedge clk);
      u_dec.hold = 0;
      u_enc.hold = 0;
      run_until_complete(40, 20000, $sformatf("shared word, ring %0d, round %0d", ring, round));
      check_counters("shared word");
      rounds++;
    end
    u_mem.stall_pct = 20;
    $display("[tb] abort bits: %0d sets two cycles after a clear of the same word, %0d clears two cycles after a set",
             abort_set_after_clear - set_after_clear_before,
             abort_clear_after_set - clear_after_set_before);
    if (abort_set_after_clear == set_after_clear_before || abort_clear_after_set == clear_after_set_before)
      fail("shared-word test did not reach updates of one word two cycles apart in both orders");
  endtask

  // Abort bits in RAM start from garbage: fill them with ones, then post,
  // fetch and abort in the first cycles after reset
  task automatic test_abort_sweep();
    int number;
    logic [31:0] value;
    $display("[tb] abort bits: RAM full of ones before reset, posts, fetches and an abort right after it");
    system_reset();
    for (int n = 0; n < 6; n++) begin
      post_job(3, 1, 40, 300, 1, 0, 0, number);
    end
    for (int n = 0; n < 4; n++) post_job(1, 1, 40, 300, 1, 0, 0, number);
    jobs[number - 1].expect_status = S_ABORTED;
    for (int w = 0; w < 32; w++)
      u_jobq.u_abort.u_abort_bits.u_ram.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[w] = '1;

    // Reset, then program with the fetch enabled within the sweep
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Ring 3 sits in the last words of the RAM, which the sweep clears last
    reg_write(ring_reg(3, RING_BASE_LO), RING_BASE0[31:0] + 3 * RING_STRIDE[31:0]);
    reg_write(ring_reg(3, RING_LOG2SIZE), 8);
    reg_write(ring_reg(3, RING_PROD), ring_prod_sw[3]);
    reg_write(ring_reg(3, RING_CTRL), 1);
    $display("[tb] abort bits: ring 3 enabled %0d cycles after reset", cycle - reset_end_cycle);
    reg_write(ring_reg(1, RING_LOG2SIZE), 8);
    reg_write(ring_reg(1, RING_PROD), ring_prod_sw[1]);
    reg_write(R_ABORT_REQ, (1 << 8) | 2);
    reg_write(ring_reg(1, RING_BASE_LO), RING_BASE0[31:0] + RING_STRIDE[31:0]);
    reg_write(R_CQ_BASE_LO, CQ_BASE[31:0]);
    reg_write(R_CQ_LOG2SIZE, 6);
    reg_write(ring_reg(1, RING_CTRL), 1);
    reg_expect(R_ABORT_STATUS, 2, "abort of ring 1 index 2 issued during the sweep");
    run_until_complete(10, 20000, "sweep");
    if (first_fetch_cycle - reset_end_cycle < 32)
      fail($sformatf("first descriptor read %0d cycles after reset, before the sweep ends",
                     first_fetch_cycle - reset_end_cycle));
    else
      $display("[tb] abort bits: first descriptor read %0d cycles after reset",
               first_fetch_cycle - reset_end_cycle);
    check_counters("sweep");
  endtask

  // Counters after a burst of aborted completions and of CRC failures, against
  // the statuses the testbench expects of its jobs
  task automatic test_counter_burst();
    int number;
    int expected[8];
    int aborted = 0;
    int back_to_back_before;
    $display("[tb] counters: back-to-back aborts of table jobs, then a burst of CRC failures");
    system_reset();
    u_dec.run_min = 20000;
    u_dec.run_max = 20000;
    u_enc.run_min = 20000;
    u_enc.run_max = 20000;
    u_dec.honour_abort = 1;
    for (int r = 0; r < 2; r++) begin
      for (int n = 0; n < 8; n++) post_job(r, 1, 40 + n, 300, 1, 0, 0, number);
      doorbell(r);
    end
    repeat (600) @(posedge clk);
    // Abort every job, running, waiting in the table or still in its ring
    foreach (jobs[j]) begin
      reg_write(R_ABORT_REQ, (jobs[j].ring << 8) | jobs[j].index);
      jobs[j].expect_status = S_ABORTED;
      aborted++;
    end
    back_to_back_before = cpl_back_to_back;
    run_until_complete(16, 40000, "aborted burst");
    u_dec.run_min = 1;
    u_dec.run_max = 3;
    u_dec.capacity = 2;
    for (int n = 0; n < 24; n++) post_job(n % 4, 1, 40, 300, 1, 0, (n % 5 == 4) ? 0 : 3, number);
    for (int r = 0; r < 4; r++) doorbell(r);
    run_until_complete(40, 40000, "CRC failure burst");
    $display("[tb] counters: %0d completions in the cycle after another, closest two %0d cycles apart",
             cpl_back_to_back - back_to_back_before, cpl_gap_min);
    if (cpl_back_to_back != back_to_back_before)
      fail("completions in consecutive cycles while one record write may be open");
    for (int c = 0; c < 8; c++) expected[c] = 0;
    foreach (jobs[j]) expected[jobs[j].expect_status]++;
    check_eq("aborted jobs expected", expected[S_ABORTED], aborted);
    for (int c = 0; c < 8; c++)
      reg_expect(R_CNT_STATUS + 16'(4 * c), expected[c], $sformatf("CNT_STATUS[%0d] after the bursts", c));
  endtask

  // ADAPT reaches the decoder with the other fields, and the retry bits of
  // engine results reach the records under the CRC flags' masking
  task automatic test_adapt();
    int number;
    int outcomes[5] = '{0, 3, 5, 10, 11};
    int adapt_offered[2] = '{0, 0};
    $display("[tb] adaptive list size: ADAPT on decodes and encodes, RETRY bits in the records");
    system_reset();
    foreach (retry_records[s]) retry_records[s] = '{0, 0};
    for (int n = 0; n < 40; n++) begin
      adapt_override = (n / 5) % 2;
      retry_override = 1 + (n / 10) % 3;
      post_job(n % 3, 1, 30 + n, 500, n % 3, 0, outcomes[n % 5], number);
    end
    // ADAPT on an encode is ignored
    adapt_override = 1;
    retry_override = 3;
    for (int n = 0; n < 6; n++) post_job(3, 2 + n % 2, 32, 300, 0, 0, 0, number);
    adapt_override = -1;
    retry_override = -1;
    for (int r = 0; r < 4; r++) doorbell(r);
    run_until_complete(46, 60000, "adaptive list size");
    foreach (jobs[j]) if (jobs[j].opcode == 1 && jobs[j].dispatched) adapt_offered[jobs[j].adapt]++;
    $display("[tb] adaptive list size: %0d decodes offered with ADAPT, %0d without",
             adapt_offered[1], adapt_offered[0]);
    if (adapt_offered[0] == 0 || adapt_offered[1] == 0)
      fail("decodes were not offered both with and without ADAPT");
    foreach (outcomes[i]) begin
      int status;
      status = engine_status(64'(outcomes[i]) << 8);
      $display("[tb] adaptive list size: status %0d, %0d records kept the retry bits, %0d cleared them",
               status, retry_records[status][1], retry_records[status][0]);
      if (retry_records[status][0] + retry_records[status][1] == 0)
        fail($sformatf("no ADAPT decode with retries completed with status %0d", status));
    end
    check_counters("adaptive list size");

    $display("[tb] adaptive list size: abort found while the decode runs, the engine still reports retries");
    system_reset();
    aborted_after_verdict = 0;
    u_dec.honour_abort = 0;
    u_dec.run_min = 3000;
    u_dec.run_max = 3000;
    adapt_override = 1;
    retry_override = 3;
    for (int n = 0; n < 2; n++) post_job(1, 1, 40, 300, 1, 0, 0, number);
    adapt_override = -1;
    retry_override = -1;
    doorbell(1);
    while (!jobs[0].dispatched || !jobs[1].dispatched) @(posedge clk);
    repeat (20) @(posedge clk);
    abort_and_wait(1, 0, 2);
    abort_and_wait(1, 1, 2);
    jobs[0].expect_status = S_ABORTED;
    jobs[1].expect_status = S_ABORTED;
    run_until_complete(2, 20000, "adaptive list size, aborts");
    check_eq("ABORTED records that had an engine result", aborted_after_verdict, 2);
    check_counters("adaptive list size, aborts");
  endtask

  // LEAF reaches the decoder with the other fields, and an encode runs with
  // LEAF set as without it
  task automatic test_leaf();
    int number;
    int leaf_offered[2] = '{0, 0};
    int enc_leaf_done = 0;
    int enc_posted = 0;
    $display("[tb] LEAF: decodes with and without it, encodes with it");
    system_reset();
    for (int n = 0; n < 24; n++) begin
      leaf_override = (n / 3) % 2;
      post_job(n % 4, 1, 24 + 3 * n, 400, n % 3, 0, 0, number);
    end
    leaf_override = 1;
    for (int n = 0; n < 8; n++) begin
      post_job(n % 4, 2 + n % 2, 32, 300, 0, 0, 0, number);
      enc_posted++;
    end
    leaf_override = -1;
    for (int r = 0; r < 4; r++) doorbell(r);
    run_until_complete(32, 40000, "LEAF");
    foreach (jobs[j]) begin
      if (jobs[j].opcode == 1 && jobs[j].dispatched) leaf_offered[jobs[j].leaf]++;
      if (jobs[j].opcode >= 2 && jobs[j].leaf && jobs[j].completed && jobs[j].expect_status == S_OK)
        enc_leaf_done++;
    end
    $display("[tb] LEAF: %0d decodes offered with LEAF, %0d without, %0d of %0d encodes with LEAF completed OK",
             leaf_offered[1], leaf_offered[0], enc_leaf_done, enc_posted);
    if (leaf_offered[0] != 12 || leaf_offered[1] != 12)
      fail("decodes were not all offered, 12 with LEAF and 12 without");
    if (ENABLE_ENC != 0 && enc_leaf_done != enc_posted) fail("an encode with LEAF set did not complete OK");
    check_counters("LEAF");
  endtask

  // Reset in the middle of traffic
  task automatic test_reset_mid_traffic();
    int number;
    logic [31:0] value;
    $display("[tb] reset in mid-traffic, then a clean run");
    system_reset();
    for (int r = 0; r < 4; r++) begin
      for (int n = 0; n < 8; n++) post_job(r, 1, 40 + n, 300, 1, 0, 0, number);
      doorbell(r);
    end
    repeat (700) @(posedge clk);
    // Reset, with a register read offered in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    s_axil_araddr = R_CQ_PROD;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    rst_n = 1'b1;
    #1;
    if (!s_axil_arready) fail("system read not accepted in the first cycle after reset");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    check_eq("CQ_PROD after reset", s_axil_rdata, 0);
    @(negedge clk);
    s_axil_rready = 1'b0;
    for (int r = 0; r < 4; r++) begin
      reg_expect(ring_reg(r, RING_CONS), 0, "RING_CONS after reset");
      reg_expect(ring_reg(r, RING_CTRL), 0, "RING_CTRL after reset");
    end
    reg_expect(R_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    test_four_rings();
  endtask

  // Search descriptors against every INVALID rule of opcode 4, at their
  // boundary values
  task automatic test_search_validation();
    int number;
    int base[16];
    int entries[16];
    int start;
    $display("[tb] search validation: NENT, NRNTI, L, ALC, CCE + AL, the selected sizes, entries at and beyond NENT");
    system_reset();
    srch_reader_on = 1'b1;
    fill_entries(base, 3);
    start = jobs.size();
    // 0 to 7: NENT and NRNTI
    post_search(0, 1, 1, 40, 100, base, 1, 0, 0, number);
    post_search(0, 0, 1, 40, 100, base, 1, 0, 0, number);
    post_search(0, 14, 2, 40, 100, base, 1, 1, 0, number);
    post_search(0, 15, 2, 40, 100, base, 1, 0, 0, number);
    post_search(0, 3, 0, 40, 100, base, 1, 0, 0, number);
    post_search(0, 3, 4, 40, 100, base, 1, 0, 0, number);
    post_search(0, 3, 5, 40, 100, base, 1, 0, 0, number);
    post_search(0, 3, 7, 40, 100, base, 1, 0, 0, number);
    // 8: L = 8
    post_search(0, 3, 3, 40, 100, base, 3, 0, 0, number);
    // 9 to 11: ALC 4, 5 and 7
    entries = base;
    entries[1] = entry_of(16, 4, 0);
    post_search(0, 3, 1, 40, 100, entries, 1, 0, 0, number);
    entries[1] = entry_of(16, 5, 0);
    post_search(0, 3, 1, 40, 100, entries, 1, 0, 0, number);
    entries[1] = entry_of(0, 7, 1);
    post_search(0, 3, 1, 40, 100, entries, 1, 0, 0, number);
    // 12 to 16: CCE 127 at AL 1 and 2, 126 at AL 2, 112 and 113 at AL 16
    entries = base;
    entries[2] = entry_of(127, 0, 0);
    post_search(0, 3, 1, 40, 100, entries, 1, 0, 0, number);
    entries[2] = entry_of(127, 1, 0);
    post_search(0, 3, 1, 40, 100, entries, 1, 0, 0, number);
    entries[2] = entry_of(126, 1, 0);
    post_search(0, 3, 1, 40, 100, entries, 1, 0, 0, number);
    entries[2] = entry_of(112, 4, 1);
    post_search(0, 3, 1, 40, 100, entries, 1, 0, 0, number);
    entries[2] = entry_of(113, 4, 1);
    post_search(0, 3, 1, 40, 100, entries, 1, 0, 0, number);
    doorbell(0);
    // 17 to 19: A 84 and 85 at AL 1, 85 at AL 2
    entries = base;
    entries[0] = entry_of(5, 0, 0);
    post_search(1, 2, 1, 84, 100, entries, 1, 0, 0, number);
    post_search(1, 2, 1, 85, 100, entries, 1, 0, 0, number);
    entries[0] = entry_of(6, 1, 0);
    post_search(1, 2, 1, 85, 100, entries, 1, 0, 0, number);
    // 20 to 23: A 12 and 11 at AL 1, 140 and 141 at AL 2, through A1
    entries[0] = entry_of(9, 0, 1);
    post_search(1, 2, 1, 40, 12, entries, 1, 0, 0, number);
    post_search(1, 2, 1, 40, 11, entries, 1, 0, 0, number);
    entries[0] = entry_of(10, 1, 1);
    post_search(1, 2, 1, 40, 140, entries, 1, 0, 0, number);
    post_search(1, 2, 1, 40, 141, entries, 1, 0, 0, number);
    // 24 to 26: sizes that no entry selects are not checked
    for (int i = 0; i < 16; i++) entries[i] = entry_of(4 * i, 2, 0);
    post_search(1, 14, 2, 60, 2047, entries, 1, 0, 0, number);
    for (int i = 0; i < 16; i++) entries[i] = entry_of(4 * i, 2, 1);
    post_search(1, 14, 2, 5, 120, entries, 1, 0, 0, number);
    post_search(1, 14, 2, 120, 5, entries, 1, 0, 0, number);
    doorbell(1);
    // 27 to 32: a bad entry at NENT - 1 and at NENT, in both beats
    entries = base;
    entries[4] = entry_of(127, 2, 0);
    post_search(2, 5, 1, 40, 100, entries, 1, 0, 0, number);
    post_search(2, 4, 1, 40, 100, entries, 1, 0, 0, number);
    entries = base;
    entries[13] = entry_of(0, 6, 0);
    post_search(2, 13, 4, 40, 100, entries, 1, 0, 0, number);
    post_search(2, 14, 4, 40, 100, entries, 1, 0, 0, number);
    entries = base;
    entries[8] = entry_of(3, 0, 1);
    post_search(2, 9, 1, 40, 100, entries, 1, 0, 0, number);
    post_search(2, 8, 1, 40, 100, entries, 1, 0, 0, number);
    // 33 to 35: valid searches completing with each engine status
    post_search(2, 6, 3, 70, 130, base, 0, 1, 5, number);
    post_search(2, 7, 2, 70, 130, base, 2, 0, 10, number);
    post_search(2, 14, 4, 12, 140, base, 2, 1, 0, number);
    doorbell(2);
    // Expected statuses written out from the specification
    begin
      int expected_invalid[$] = '{1, 3, 4, 6, 7, 10, 11, 13, 16, 18, 21, 23, 26, 27, 30, 31};
      if (MAX_L < 8) expected_invalid.push_back(8);
      for (int j = start; j < jobs.size(); j++) begin
        bit invalid = !ENABLE_ENC;
        foreach (expected_invalid[i]) if (expected_invalid[i] == j - start) invalid = 1;
        if (invalid != (jobs[j].expect_status == S_INVALID))
          fail($sformatf("search validation table and spec function disagree on case %0d", j - start));
      end
    end
    run_until_complete(jobs.size(), 40000, "search validation");
    check_counters("search validation");
    for (int j = start; j < jobs.size(); j++)
      if (jobs[j].expect_run != jobs[j].dispatched)
        fail($sformatf("search case %0d: dispatched %0d, expected %0d", j - start, jobs[j].dispatched,
                       jobs[j].expect_run));
    srch_reader_on = 1'b0;
  endtask

  // Searches mixed with decodes and encodes on four rings, every combining
  // context busy, entries read in random cycles, aborts of waiting and
  // running searches
  task automatic test_search_run();
    int number;
    int entries[16];
    int searches = 0;
    int running_job;
    int reads_before;
    $display("[tb] search run: searches beside decodes and encodes, entry reads, busy contexts, aborts");
    system_reset();
    srch_reader_on = 1'b1;
    reads_before = srch_reads_checked;
    busy_hold = '1;
    for (int r = 0; r < 4; r++) begin
      for (int n = 0; n < 12; n++) begin
        int kind;
        kind = $urandom_range(9);
        if (kind < 6) begin
          int outcome;
          outcome = $urandom_range(9);
          fill_entries(entries, $urandom_range(1000));
          post_search(r, $urandom_range(14, 1), $urandom_range(4, 1), $urandom_range(140, 12),
                      $urandom_range(140, 12), entries, $urandom_range((MAX_L == 8) ? 3 : 2),
                      $urandom_range(1), (outcome == 0) ? 5 : (outcome == 1) ? 10 : 0, number);
          searches++;
        end else if (kind < 8)
          post_job(r, 1, $urandom_range(200, 20), $urandom_range(900, 300), $urandom_range(2), 0, 0,
                   number);
        else post_job(r, 2, $urandom_range(140, 12), $urandom_range(800, 200), 0, 0, 0, number);
      end
      doorbell(r);
    end
    run_until_complete(48, 80000, "search run");
    @(negedge clk);
    busy_hold = '0;
    check_counters("search run");
    if (!ENABLE_ENC) begin
      srch_reader_on = 1'b0;
      $display("[tb] search run: %0d searches completed INVALID without the downlink side", searches);
      return;
    end

    // Abort a waiting search and a running one
    u_dec.hold = 1;
    fill_entries(entries, 77);
    post_search(0, 9, 2, 50, 60, entries, 1, 0, 0, number);
    post_search(0, 9, 2, 50, 60, entries, 1, 0, 0, number);
    doorbell(0);
    repeat (300) @(posedge clk);
    abort_and_wait(0, jobs[number].index, 2);
    jobs[number].expect_status = S_ABORTED;
    u_dec.hold = 0;
    run_until_complete(50, 20000, "search abort waiting");
    if (jobs[number].dispatched) fail("aborted waiting search was dispatched");
    u_dec.run_min = 3000;
    u_dec.run_max = 3000;
    post_search(0, 11, 3, 50, 60, entries, 1, 0, 0, running_job);
    doorbell(0);
    while (!jobs[running_job].dispatched) @(posedge clk);
    repeat (20) @(posedge clk);
    abort_and_wait(0, jobs[running_job].index, 2);
    jobs[running_job].expect_status = S_ABORTED;
    run_until_complete(51, 20000, "search abort running");
    check_counters("search aborts");
    srch_reader_on = 1'b0;
    $display("[tb] search run: %0d searches, %0d entry reads checked, %0d search records with counts, %0d aborted with counts",
             searches, srch_reads_checked - reads_before, search_records, aborted_search_counts);
    if (srch_reads_checked == reads_before) fail("no entry read was checked");
    if (aborted_search_counts == 0) fail("the aborted running search gave no counts");
  endtask

  // Without the downlink side every opcode 4 descriptor, valid or not by the
  // search rules, completes INVALID. Its only memory accesses are its own
  // fetch and its record, and it moves no counter but CNT_STATUS.
  task automatic test_search_missing();
    int number;
    int entries[16];
    int searches[$];
    int records;
    int writes_before;
    logic [31:0] value;
    if (ENABLE_ENC) begin
      $display("[tb] search without the downlink side: not run, this build has the search");
      return;
    end
    $display("[tb] search without the downlink side: opcode 4 between decodes completes INVALID");
    system_reset();
    writes_before = u_mem.wr_count;
    srch_reader_on = 1'b1;
    for (int r = 0; r < 2; r++) begin
      // Searches that pass every search rule, with and without FULL, at L 2 and 4
      fill_entries(entries, 11 + r);
      post_job(r, 1, 100, 400, 2, 0, 0, number);
      post_search(r, 14, 4, 12, 140, entries, 2, 1, 0, number);
      searches.push_back(number);
      post_search(r, 1, 1, 70, 70, entries, 1, 0, 0, number);
      searches.push_back(number);
      post_job(r, 1, 40, 300, 1, 0, 0, number);
      // Searches that break a rule: NENT 0, NRNTI 5, L 8, an entry past CCE 127
      post_search(r, 0, 1, 40, 100, entries, 1, 0, 0, number);
      searches.push_back(number);
      post_search(r, 3, 5, 40, 100, entries, 1, 0, 0, number);
      searches.push_back(number);
      post_search(r, 3, 2, 40, 100, entries, 3, 0, 0, number);
      searches.push_back(number);
      entries[0] = entry_of(127, 2, 0);
      post_search(r, 3, 2, 40, 100, entries, 1, 0, 5, number);
      searches.push_back(number);
      post_job(r, 1, 200, 800, 2, 0, 0, number);
      doorbell(r);
    end
    foreach (searches[i])
      if (jobs[searches[i]].expect_status != S_INVALID)
        fail($sformatf("search job %0d: the specification rule gives status %0d, not INVALID", searches[i],
                       jobs[searches[i]].expect_status));
    run_until_complete(jobs.size(), 40000, "search without the downlink side");
    check_counters("search without the downlink side");
    foreach (searches[i])
      if (jobs[searches[i]].dispatched || !jobs[searches[i]].completed)
        fail($sformatf("search job %0d: dispatched %0d, completed %0d", searches[i],
                       jobs[searches[i]].dispatched, jobs[searches[i]].completed));
    // Reads only of descriptor slots, and one write per record
    foreach (u_mem.rd_log_addr[i]) begin
      longint unsigned offset;
      int ring;
      ring = (u_mem.rd_log_addr[i] - RING_BASE0) / RING_STRIDE;
      offset = u_mem.rd_log_addr[i] - RING_BASE0 - RING_STRIDE * ring;
      if (u_mem.rd_log_addr[i] < RING_BASE0 || ring > 1 ||
          offset + u_mem.rd_log_len[i] > 64 * ring_size[ring])
        fail($sformatf("read of 0x%0h, %0d bytes, outside the descriptor rings", u_mem.rd_log_addr[i],
                       u_mem.rd_log_len[i]));
    end
    records = 0;
    foreach (status_count[s]) records += status_count[s];
    check_eq("record writes", u_mem.wr_count - writes_before, records);
    reg_read(R_CNT_SRCH_ENT, value);
    check_eq("CNT_SRCH_ENT", value, 0);
    reg_read(R_CNT_SRCH_HIT, value);
    check_eq("CNT_SRCH_HIT", value, 0);
    srch_reader_on = 1'b0;
    $display("[tb] search without the downlink side: %0d searches INVALID, %0d reads and %0d writes checked",
             searches.size(), u_mem.rd_log_addr.size(), u_mem.wr_count - writes_before);
  endtask

  // Search counters in the counter RAM: verdicts alone, beside completions and
  // retries, clears in the cycle of an event, saturation, and the sweep
  task automatic srch_verdict(input bit early, input bit hit, input bit with_cpl = 0,
                              input bit with_retry = 0);
    @(negedge clk);
    a_srch_ent_event = 1'b1;
    a_srch_early_event = early;
    a_srch_hit_event = hit;
    a_cpl_event = with_cpl;
    a_cpl_status = 4'd0;
    a_retry_event = with_retry;
    @(negedge clk);
    a_srch_ent_event = 1'b0;
    a_srch_early_event = 1'b0;
    a_srch_hit_event = 1'b0;
    a_cpl_event = 1'b0;
    a_retry_event = 1'b0;
    repeat (6) @(negedge clk);
  endtask

  task automatic srch_counter_clear_with(input logic [15:0] addr, input bit early, input bit hit);
    @(negedge clk);
    a_awaddr  = addr;
    a_awvalid = 1'b1;
    a_wdata   = 32'hFFFF_FFFF;
    a_wstrb   = 4'hF;
    a_wvalid  = 1'b1;
    a_bready  = 1'b1;
    // Wait for the handshake, which comes a cycle after the offer at the earliest
    #1;
    while (!(a_awready && a_wready)) begin
      @(negedge clk);
      #1;
    end
    a_srch_ent_event = 1'b1;
    a_srch_early_event = early;
    a_srch_hit_event = hit;
    #1;
    if (!(a_awready && a_wready)) fail("search counter clear: channels were not ready");
    @(negedge clk);
    a_awvalid = 1'b0;
    a_wvalid = 1'b0;
    a_srch_ent_event = 1'b0;
    a_srch_early_event = 1'b0;
    a_srch_hit_event = 1'b0;
    @(negedge clk);
    a_bready = 1'b0;
    repeat (6) @(negedge clk);
  endtask

  // Without the downlink side the search counters read 0 and ignore writes,
  // while retries and completions beside the search pulses still count
  task automatic test_regs_search_counters_missing();
    logic [31:0] before_retry, before_cpl;
    $display("[tb] register file: search counters without the downlink side read 0 and ignore writes");
    alone_read(R_CNT_RETRY, before_retry);
    alone_read(R_CNT_STATUS, before_cpl);
    for (int n = 0; n < 6; n++) srch_verdict(n % 3 == 1, n % 3 == 2, n % 2 == 1, n % 3 == 0);
    alone_write(R_CNT_SRCH_ENT, 32'h1234_5678);
    alone_write(R_CNT_SRCH_EARLY, 32'hFFFF_FFFF);
    alone_write(R_CNT_SRCH_HIT, 32'h0000_0001);
    srch_counter_clear_with(R_CNT_SRCH_HIT, 1'b0, 1'b1);
    alone_expect(R_CNT_SRCH_ENT, 0, "CNT_SRCH_ENT without the search");
    alone_expect(R_CNT_SRCH_EARLY, 0, "CNT_SRCH_EARLY without the search");
    alone_expect(R_CNT_SRCH_HIT, 0, "CNT_SRCH_HIT without the search");
    alone_expect(R_CNT_RETRY, before_retry + 2, "CNT_RETRY beside search pulses");
    alone_expect(R_CNT_STATUS, before_cpl + 3, "CNT_STATUS 0 beside search pulses");
  endtask

  task automatic test_regs_search_counters();
    int ent = 0, early = 0, hit = 0, retry = 0, cpl = 0;
    logic [31:0] before_retry, before_cpl;
    $display("[tb] register file: CNT_SRCH_ENT, CNT_SRCH_EARLY and CNT_SRCH_HIT");
    alone_expect(R_BUILD, {MAP_VERSION, 8'd0, 4'(MAX_L), 2'b00, 1'(ENABLE_COMB), 1'(ENABLE_ENC)},
                 "BUILD register map version 4");
    if (!ENABLE_ENC) begin
      test_regs_search_counters_missing();
      return;
    end
    alone_write(R_CNT_SRCH_ENT, 32'h0);
    alone_write(R_CNT_SRCH_EARLY, 32'h0);
    alone_write(R_CNT_SRCH_HIT, 32'h0);
    alone_read(R_CNT_RETRY, before_retry);
    alone_read(R_CNT_STATUS, before_cpl);
    // Verdicts of each kind, alone and beside a completion and a retry
    for (int n = 0; n < 12; n++) begin
      bit e, h;
      e = (n % 3 == 1);
      h = (n % 3 == 2);
      srch_verdict(e, h, n % 4 == 1, n % 5 == 2);
      ent++;
      early += e;
      hit += h;
      cpl += (n % 4 == 1);
      retry += (n % 5 == 2);
    end
    alone_expect(R_CNT_SRCH_ENT, ent, "CNT_SRCH_ENT after 12 verdicts");
    alone_expect(R_CNT_SRCH_EARLY, early, "CNT_SRCH_EARLY after 12 verdicts");
    alone_expect(R_CNT_SRCH_HIT, hit, "CNT_SRCH_HIT after 12 verdicts");
    alone_expect(R_CNT_RETRY, before_retry + retry, "CNT_RETRY beside search verdicts");
    alone_expect(R_CNT_STATUS, before_cpl + cpl, "CNT_STATUS 0 beside search verdicts");
    // A verdict held behind completions on three cycles in a row
    @(negedge clk);
    a_cpl_event = 1'b1;
    a_srch_ent_event = 1'b1;
    a_srch_hit_event = 1'b1;
    @(negedge clk);
    a_srch_ent_event = 1'b0;
    a_srch_hit_event = 1'b0;
    repeat (2) @(negedge clk);
    a_cpl_event = 1'b0;
    repeat (8) @(negedge clk);
    alone_expect(R_CNT_SRCH_ENT, ent + 1, "CNT_SRCH_ENT after a verdict held behind completions");
    alone_expect(R_CNT_SRCH_HIT, hit + 1, "CNT_SRCH_HIT after a verdict held behind completions");
    alone_expect(R_CNT_STATUS, before_cpl + cpl + 3, "CNT_STATUS 0 after three completions");
    // A write clears, and an event in the cycle of the clear leaves 1
    srch_counter_clear_with(R_CNT_SRCH_ENT, 1'b0, 1'b1);
    alone_expect(R_CNT_SRCH_ENT, 1, "CNT_SRCH_ENT clear with a verdict in its cycle reads 1");
    alone_expect(R_CNT_SRCH_HIT, hit + 2, "CNT_SRCH_HIT untouched by the CNT_SRCH_ENT clear");
    srch_counter_clear_with(R_CNT_SRCH_EARLY, 1'b1, 1'b0);
    alone_expect(R_CNT_SRCH_EARLY, 1, "CNT_SRCH_EARLY clear with an early stop in its cycle reads 1");
    srch_counter_clear_with(R_CNT_SRCH_HIT, 1'b0, 1'b1);
    alone_expect(R_CNT_SRCH_HIT, 1, "CNT_SRCH_HIT clear with a hit in its cycle reads 1");
    alone_expect(R_CNT_SRCH_ENT, 3, "CNT_SRCH_ENT after the clears");
    alone_write(R_CNT_SRCH_HIT, 32'h0);
    alone_expect(R_CNT_SRCH_HIT, 0, "a write clears CNT_SRCH_HIT");
    // Preset the counters near their limit rather than run 2^32 verdicts
    @(negedge clk);
    u_regs_alone.u_count_ram.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[12] = 46'hFFFF_FFFE;
    u_regs_alone.u_count_ram.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[13] = 46'hFFFF_FFFE;
    u_regs_alone.u_count_ram.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[14] = 46'hFFFF_FFFE;
    srch_verdict(1'b1, 1'b0);
    srch_verdict(1'b0, 1'b1);
    srch_verdict(1'b1, 1'b0);
    srch_verdict(1'b0, 1'b1);
    alone_expect(R_CNT_SRCH_ENT, 32'hFFFF_FFFF, "CNT_SRCH_ENT saturates");
    alone_expect(R_CNT_SRCH_EARLY, 32'hFFFF_FFFF, "CNT_SRCH_EARLY saturates");
    alone_expect(R_CNT_SRCH_HIT, 32'hFFFF_FFFF, "CNT_SRCH_HIT saturates");
    // A verdict in the first cycle after reset waits for the sweep
    alone_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    alone_rst_n = 1'b1;
    a_srch_ent_event = 1'b1;
    a_srch_early_event = 1'b1;
    @(negedge clk);
    a_srch_ent_event = 1'b0;
    a_srch_early_event = 1'b0;
    alone_expect(R_CNT_SRCH_ENT, 1, "verdict in the first cycle after reset, CNT_SRCH_ENT");
    alone_expect(R_CNT_SRCH_EARLY, 1, "verdict in the first cycle after reset, CNT_SRCH_EARLY");
    alone_expect(R_CNT_SRCH_HIT, 0, "CNT_SRCH_HIT after reset");
    // A clear in the sweep drops a hit that came before it
    alone_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    alone_rst_n = 1'b1;
    a_srch_ent_event = 1'b1;
    a_srch_hit_event = 1'b1;
    @(negedge clk);
    a_srch_ent_event = 1'b0;
    a_srch_hit_event = 1'b0;
    alone_write(R_CNT_SRCH_HIT, 32'h0);
    alone_expect(R_CNT_SRCH_HIT, 0, "hit in the first cycle after reset, then a clear");
    alone_expect(R_CNT_SRCH_ENT, 1, "CNT_SRCH_ENT of that verdict");
  endtask

  // CNT_SHORT in word 15 of the counter RAM, held after the retry and search
  // flags, in every build
  task automatic short_decision(input bit with_cpl, input bit with_retry, input bit with_verdict);
    @(negedge clk);
    a_short_event = 1'b1;
    a_cpl_event = with_cpl;
    a_cpl_status = 4'd0;
    a_retry_event = with_retry;
    a_srch_ent_event = with_verdict;
    a_srch_hit_event = with_verdict;
    @(negedge clk);
    a_short_event = 1'b0;
    a_cpl_event = 1'b0;
    a_retry_event = 1'b0;
    a_srch_ent_event = 1'b0;
    a_srch_hit_event = 1'b0;
    repeat (6) @(negedge clk);
  endtask

  task automatic test_regs_short_counter();
    int count = 0, cpl = 0, retry = 0;
    logic [31:0] before_retry, before_cpl, before_hit;
    $display("[tb] register file: CNT_SHORT beside completions, retries and search verdicts, clear, sweep");
    alone_write(R_CNT_SHORT, 32'h0);
    alone_expect(R_CNT_SHORT, 0, "a write clears CNT_SHORT");
    alone_read(R_CNT_RETRY, before_retry);
    alone_read(R_CNT_STATUS, before_cpl);
    alone_read(R_CNT_SRCH_HIT, before_hit);
    for (int n = 0; n < 12; n++) begin
      short_decision(n % 3 == 1, n % 4 == 2, n % 5 == 3);
      count++;
      cpl += (n % 3 == 1);
      retry += (n % 4 == 2);
    end
    alone_expect(R_CNT_SHORT, count, "CNT_SHORT after 12 decisions");
    alone_expect(R_CNT_RETRY, before_retry + retry, "CNT_RETRY beside short-code decisions");
    alone_expect(R_CNT_STATUS, before_cpl + cpl, "CNT_STATUS 0 beside short-code decisions");
    alone_expect(R_CNT_SRCH_HIT, ENABLE_ENC ? before_hit + 2 : 0, "CNT_SRCH_HIT beside short-code decisions");

    // A decision held behind completions on three cycles in a row and a retry
    @(negedge clk);
    a_cpl_event = 1'b1;
    a_short_event = 1'b1;
    a_retry_event = 1'b1;
    @(negedge clk);
    a_short_event = 1'b0;
    a_retry_event = 1'b0;
    repeat (2) @(negedge clk);
    a_cpl_event = 1'b0;
    repeat (8) @(negedge clk);
    alone_expect(R_CNT_SHORT, count + 1, "CNT_SHORT after a decision held behind completions");
    alone_expect(R_CNT_RETRY, before_retry + retry + 1, "CNT_RETRY held with it");

    // A clear in the cycle of a decision leaves 1, with and without other events
    alone_write_with_event(R_CNT_SHORT, 32'h0, 5);
    alone_expect(R_CNT_SHORT, 1, "CNT_SHORT clear with a decision in its cycle reads 1");
    alone_write_with_event(R_CNT_SHORT, 32'h0, 6);
    alone_expect(R_CNT_SHORT, 1, "CNT_SHORT clear with a decision, a retry and a completion reads 1");
    alone_write_with_event(R_CNT_RETRY, 32'h0, 6);
    alone_expect(R_CNT_SHORT, 2, "CNT_SHORT untouched by a CNT_RETRY clear");
    alone_expect(R_CNT_RETRY, 1, "CNT_RETRY clear with a retry beside a decision");

    // Preset the counter near its limit rather than run 2^32 decisions
    @(negedge clk);
    u_regs_alone.u_count_ram.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[15] = 46'hFFFF_FFFE;
    short_decision(1'b0, 1'b0, 1'b0);
    short_decision(1'b1, 1'b0, 1'b0);
    short_decision(1'b0, 1'b1, 1'b1);
    alone_expect(R_CNT_SHORT, 32'hFFFF_FFFF, "CNT_SHORT saturates");

    // The sweep after reset clears word 15 in every build, and a decision in
    // the first cycle after reset waits for it
    @(negedge clk);
    u_regs_alone.u_count_ram.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[15] = 46'h1234_5678;
    alone_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    alone_rst_n = 1'b1;
    alone_expect(R_CNT_SHORT, 0, "CNT_SHORT after reset");
    alone_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    alone_rst_n = 1'b1;
    a_short_event = 1'b1;
    @(negedge clk);
    a_short_event = 1'b0;
    alone_expect(R_CNT_SHORT, 1, "decision in the first cycle after reset");
    alone_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    alone_rst_n = 1'b1;
    alone_write_with_event(R_CNT_SHORT, 32'h0, 5);
    alone_expect(R_CNT_SHORT, 1, "clear with a decision in the sweep reads 1");
    alone_write(R_CNT_SHORT, 32'h0);
    alone_expect(R_CNT_SHORT, 0, "CNT_SHORT cleared at the end");
  endtask

  initial begin
    string which;
    $display("[tb] jobq testbench: ENABLE_ENC=%0d ENABLE_COMB=%0d MAX_L=%0d", ENABLE_ENC,
             ENABLE_COMB, MAX_L);
    test_regs_alone();
    test_four_rings();
    test_priority();
    test_reserve();
    test_small_ring();
    test_validation();
    test_short();
    test_cq_full();
    test_fetch_error();
    test_fatal();
    test_fatal_one_open();
    test_abort();
    test_abort_random();
    test_abort_shared_word();
    test_abort_sweep();
    test_counter_burst();
    test_reset_mid_traffic();
    test_comb_registers();
    test_comb_busy();
    test_fetch_error_abort();
    test_adapt();
    test_leaf();
    test_search_validation();
    test_search_run();
    test_search_missing();
    test_regs_search_counters();
    test_regs_short_counter();
    if (errors == 0) $display("PASS: tb_jobq, every check passed");
    else $display("FAIL: tb_jobq, %0d errors", errors);
    $finish;
  end

endmodule
