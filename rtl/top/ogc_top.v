// Ogeechee-SCL top level

`include "ogc_defines.vh"

module ogc_top #(
    parameter ADDR_WIDTH  = 40,
    parameter ENABLE_ENC  = 1,
    parameter ENABLE_COMB = 1,
    parameter MAX_L       = 8
) (
    input wire clk,
    input wire rst_n,

    // Register slave
    input  wire [`OGC_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`OGC_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`OGC_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`OGC_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // Memory master
    output wire [  `OGC_AXI_ID_W-1:0] m_axi_awid,
    output wire [     ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`OGC_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`OGC_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `OGC_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [  `OGC_AXI_ID_W-1:0] m_axi_arid,
    output wire [     ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `OGC_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`OGC_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    output wire irq
);

  // Handshake outputs before the reset gate
  wire s_axil_awready_int;
  wire s_axil_wready_int;
  wire s_axil_bvalid_int;
  wire s_axil_arready_int;
  wire s_axil_rvalid_int;
  wire m_axi_awvalid_int;
  wire m_axi_wvalid_int;
  wire m_axi_bready_int;
  wire m_axi_arvalid_int;
  wire m_axi_rready_int;

  localparam CLIENTS = `OGC_NUM_CLIENTS;
  localparam AW = ADDR_WIDTH;
  localparam LEN_W = `OGC_DMA_LEN_W;
  localparam DATA_W = `OGC_AXI_DATA_W;

  // The downlink search is built only with the encoder
  localparam ENABLE_SRCH = (ENABLE_ENC != 0) ? 1 : 0;

  // Registers to job queues
  wire [`OGC_NUM_RINGS*AW-1:0] ring_base;
  wire [                 15:0] ring_log2size;
  wire [                 31:0] ring_prod;
  wire [   `OGC_NUM_RINGS-1:0] ring_enable;
  wire [   `OGC_NUM_RINGS-1:0] ring_enable_set;
  wire [               AW-1:0] cq_base;
  wire [                  3:0] cq_log2size;
  wire [    `OGC_CQ_IDX_W-1:0] cq_cons;
  wire                         abort_req_valid;
  wire [      `OGC_RING_W-1:0] abort_req_ring;
  wire [  `OGC_RING_IDX_W-1:0] abort_req_index;
  wire                         abort_req_ready;
  wire [                 31:0] ring_cons;
  wire [   `OGC_NUM_RINGS-1:0] ring_halted;
  wire                         ring_fatal;
  wire [    `OGC_CQ_IDX_W-1:0] cq_prod;
  wire                         cpl_event;
  wire [    `OGC_STATUS_W-1:0] cpl_status;
  wire [   `OGC_NUM_RINGS-1:0] halt_event;
  wire                         fatal_event;
  wire                         fetch_err_event;
  wire [                  1:0] abort_status;
  wire                         abort_done_event;
  wire                         dec_cycles_valid;
  wire [                 31:0] dec_cycles;
  wire                         rd_err_event;
  wire                         wr_err_event;
  wire                         retry_event;
  wire                         srch_ent_event;
  wire                         srch_early_event;
  wire                         srch_hit_event;
  wire                         short_event;
  // Short-code decodes between the job queues and the sequencer
  wire                         dec_job_short;
  wire [        `OGC_QM_W-1:0] dec_job_qm;
  wire [`OGC_SHORT_CORR_W-1:0] dec_done_corr;
  wire [`OGC_SHORT_CORR_W-1:0] dec_done_margin;
  // Read port of rate recovery, through the sequencer to its DMA client
  wire                         rr_rd_cmd_valid;
  wire                         rr_rd_cmd_ready;
  wire [               AW-1:0] rr_rd_cmd_addr;
  wire [   `OGC_DMA_LEN_W-1:0] rr_rd_cmd_len;
  wire                         rr_rd_data_valid;
  wire                         rr_rd_data_ready;
  // Search jobs between the job queues, the sequencer and the decoder
  wire                         dec_job_search;
  wire                         dec_job_full;
  wire [        `OGC_A_W-1:0]  dec_job_a1;
  wire [  `OGC_SRCH_ENT_W-1:0] dec_job_nent;
  wire [                  2:0] dec_job_nrnti;
  wire [                 63:0] dec_job_rnti;
  wire                         srch_rd_en;
  wire [      `OGC_JOB_W-1:0]  srch_rd_id;
  wire [  `OGC_SRCH_ENT_W-1:0] srch_rd_ent;
  wire [     `OGC_SENT_W-1:0]  srch_rd_data;
  wire [                  3:0] dec_done_hits;
  wire [                  3:0] dec_done_early;
  wire                         dec_dl;
  wire                         dec_full;
  wire [    `OGC_CRC24_W-1:0]  dec_syn0;
  wire [                 63:0] dec_rnti;
  wire [                  3:0] dec_rmask;
  wire [                  1:0] verdict_rnti;
  wire [       `OGC_PM_W-1:0]  verdict_metric;
  wire                         verdict_early;
  wire [               AW-1:0] comb_base;
  wire [                 15:0] comb_timeout;
  wire                         slot_tick;
  wire [   `OGC_COMB_CTXS-1:0] comb_busy;
  wire                         comb_stat_rd_en;
  wire [  `OGC_COMB_CTX_W-1:0] comb_stat_rd_ctx;
  wire                         comb_stat_rd_word;
  wire [                 31:0] comb_stat_rd_data;

  // DMA client buses
  wire [          CLIENTS-1:0] rd_cmd_valid;
  wire [          CLIENTS-1:0] rd_cmd_ready;
  wire [       CLIENTS*AW-1:0] rd_cmd_addr;
  wire [    CLIENTS*LEN_W-1:0] rd_cmd_len;
  wire [          CLIENTS-1:0] rd_data_valid;
  wire [          CLIENTS-1:0] rd_data_ready;
  wire [   CLIENTS*DATA_W-1:0] rd_data;
  wire [          CLIENTS-1:0] rd_data_last;
  wire [          CLIENTS-1:0] rd_data_err;
  wire [          CLIENTS-1:0] wr_cmd_valid;
  wire [          CLIENTS-1:0] wr_cmd_ready;
  wire [       CLIENTS*AW-1:0] wr_cmd_addr;
  wire [    CLIENTS*LEN_W-1:0] wr_cmd_len;
  wire [          CLIENTS-1:0] wr_data_valid;
  wire [          CLIENTS-1:0] wr_data_ready;
  wire [   CLIENTS*DATA_W-1:0] wr_data;
  wire [          CLIENTS-1:0] wr_data_last;
  wire [          CLIENTS-1:0] wr_done_valid;
  wire [          CLIENTS-1:0] wr_done_err;

  // Decode dispatch and completion
  wire                         dec_job_valid;
  wire                         dec_job_ready;
  wire [       `OGC_JOB_W-1:0] dec_job_id;
  wire [         `OGC_A_W-1:0] dec_job_a;
  wire [         `OGC_E_W-1:0] dec_job_e;
  wire                         dec_job_seg;
  wire [         `OGC_K_W-1:0] dec_job_k;
  wire [                  1:0] dec_job_npc;
  wire [                  1:0] dec_job_log2l;
  wire                         dec_job_ibil;
  wire [                  2:0] dec_job_scale;
  wire                         dec_job_adapt;
  wire                         dec_job_leaf;
  wire [                  1:0] dec_job_comb_op;
  wire [                  4:0] dec_job_comb_ctx;
  wire [               AW-1:0] dec_job_in_addr;
  wire [               AW-1:0] dec_job_out_addr;
  wire                         dec_done_valid;
  wire                         dec_done_ready;
  wire [       `OGC_JOB_W-1:0] dec_done_id;
  wire [    `OGC_STATUS_W-1:0] dec_done_status;
  wire [                  1:0] dec_done_crc;
  wire                         dec_done_seg;
  wire [                  1:0] dec_done_retry;
  wire [                 31:0] dec_done_cycles;
  wire                         dec_abort_valid;
  wire [       `OGC_JOB_W-1:0] dec_abort_id;

  // Encode dispatch and completion
  wire                         enc_job_valid;
  wire                         enc_job_ready;
  wire [       `OGC_JOB_W-1:0] enc_job_id;
  wire                         enc_job_bch;
  wire [         `OGC_A_W-1:0] enc_job_a;
  wire [         `OGC_E_W-1:0] enc_job_e;
  wire [                 15:0] enc_job_rnti;
  wire [               AW-1:0] enc_job_in_addr;
  wire [               AW-1:0] enc_job_out_addr;
  wire                         enc_done_valid;
  wire                         enc_done_ready;
  wire [       `OGC_JOB_W-1:0] enc_done_id;
  wire [    `OGC_STATUS_W-1:0] enc_done_status;
  wire                         enc_abort_valid;
  wire [       `OGC_JOB_W-1:0] enc_abort_id;

  // Code construction, two requesters
  wire [                  1:0] cc_req_valid;
  wire [                  1:0] cc_req_ready;
  wire [                  3:0] cc_req_target;
  wire [                  1:0] cc_req_dec;
  wire [       2*`OGC_K_W-1:0] cc_req_k;
  wire [       2*`OGC_E_W-1:0] cc_req_e;
  wire [                  3:0] cc_req_npc;
  wire [                  1:0] cc_done_valid;
  wire [     `OGC_LOG2N_W-1:0] cc_done_log2n;
  wire [                  1:0] cc_done_rm_mode;
  wire [     3*`OGC_POS_W-1:0] cc_done_pc_pos;
  wire                         mask_wr_en;
  wire [                  1:0] mask_wr_target;
  wire [     `OGC_MASK_AW-1:0] mask_wr_addr;
  wire [                 31:0] mask_wr_data;
  wire [                  1:0] mask_wr_flags;

  // Rate recovery
  wire                         rr_start_valid;
  wire                         rr_start_ready;
  wire                         rr_slot;
  wire [               AW-1:0] rr_addr;
  wire [         `OGC_E_W-1:0] rr_e;
  wire [     `OGC_LOG2N_W-1:0] rr_log2n;
  wire [                  1:0] rr_rm_mode;
  wire                         rr_ibil;
  wire [                  2:0] rr_scale;
  wire [                  1:0] rr_comb_op;
  wire [                  4:0] rr_comb_ctx;
  wire                         rr_cw;
  wire                         rr_done_valid;
  wire                         rr_done_err;
  wire                         rr_abort;
  wire                         chan_wr_en;
  wire                         chan_wr_slot;
  wire [ `OGC_CHAN_ROW_AW-1:0] chan_wr_row;
  wire [  `OGC_CHAN_ROW_W-1:0] chan_wr_data;
  wire                         comb_start_valid;
  wire                         comb_start_ready;
  wire [                  4:0] comb_start_ctx;
  wire [                  1:0] comb_start_op;
  wire                         comb_start_cw;
  wire [     `OGC_LOG2N_W-1:0] comb_start_log2n;
  wire [         `OGC_E_W-1:0] comb_start_e;
  wire                         comb_start_seg;
  wire [                  2:0] comb_start_scale;
  wire                         comb_check_valid;
  wire                         comb_check_err;
  wire                         comb_done_valid;
  wire                         comb_done_rd_err;
  wire                         comb_done_wr_err;
  wire                         comb_abort;
  wire                         comb_end_valid;
  wire [                  4:0] comb_end_ctx;
  wire [                  1:0] comb_end_code;
  wire                         comb_in_valid;
  wire                         comb_in_ready;
  wire [                255:0] comb_in_data;
  wire                         comb_out_valid;
  wire                         comb_out_ready;
  wire [                255:0] comb_out_data;

  // Decoder core
  wire                         dec_start;
  wire [     `OGC_LOG2N_W-1:0] dec_log2n;
  wire [                  1:0] dec_log2l;
  wire                         dec_leaf;
  wire [         `OGC_K_W-1:0] dec_k;
  wire                         dec_crc11;
  wire [                  1:0] dec_npc;
  wire [     3*`OGC_POS_W-1:0] dec_pc_pos;
  wire                         dec_abort;
  wire                         chan_rd_en;
  wire [ `OGC_CHAN_ROW_AW-1:0] chan_rd_row;
  wire [  `OGC_CHAN_ROW_W-1:0] chan_rd_data;
  wire                         mask_rd_en;
  wire [     `OGC_MASK_AW-1:0] mask_rd_addr;
  wire [                 31:0] mask_rd_data;
  wire [`OGC_MASK_FLAGS_W-1:0] mask_flags;
  wire                         dec_busy;
  wire                         verdict_valid;
  wire                         verdict_pass;
  wire                         tb_valid;
  wire [       `OGC_POS_W-1:0] tb_index;
  wire                         tb_bit;
  wire                         tb_done;

  // Register the reset once
  // The units take the registered reset, so that the port drives one flop and
  // no register of the block starts a hold path at the port.
  reg                          rst_n_reg;
  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  // Hold every handshake output low in reset, also in the first reset cycle and
  // in the cycle after reset ends, while the units are still in reset
  wire port_live = rst_n && rst_n_reg;
  assign s_axil_awready = s_axil_awready_int && port_live;
  assign s_axil_wready  = s_axil_wready_int && port_live;
  assign s_axil_bvalid  = s_axil_bvalid_int && port_live;
  assign s_axil_arready = s_axil_arready_int && port_live;
  assign s_axil_rvalid  = s_axil_rvalid_int && port_live;
  assign m_axi_awvalid  = m_axi_awvalid_int && port_live;
  assign m_axi_wvalid   = m_axi_wvalid_int && port_live;
  assign m_axi_bready   = m_axi_bready_int && port_live;
  assign m_axi_arvalid  = m_axi_arvalid_int && port_live;
  assign m_axi_rready   = m_axi_rready_int && port_live;

  // Serve the register slave
  ogc_regs #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .ENABLE_ENC (ENABLE_ENC),
      .ENABLE_COMB(ENABLE_COMB),
      .MAX_L      (MAX_L)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n_reg),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready_int),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready_int),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid_int),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready_int),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid_int),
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
      .retry_event     (retry_event),
      .short_event     (short_event),
      .srch_ent_event  (srch_ent_event),
      .srch_early_event(srch_early_event),
      .srch_hit_event  (srch_hit_event),
      .rd_err_event    (rd_err_event),
      .wr_err_event    (wr_err_event),
      .comb_base       (comb_base),
      .comb_timeout    (comb_timeout),
      .slot_tick       (slot_tick),
      .stat_rd_en      (comb_stat_rd_en),
      .stat_rd_ctx     (comb_stat_rd_ctx),
      .stat_rd_word    (comb_stat_rd_word),
      .stat_rd_data    (comb_stat_rd_data),
      .irq             (irq)
  );

  // Fetch descriptors and write completions
  ogc_jobq #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .ENABLE_ENC (ENABLE_ENC),
      .ENABLE_COMB(ENABLE_COMB),
      .MAX_L      (MAX_L)
  ) u_jobq (
      .clk             (clk),
      .rst_n           (rst_n_reg),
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
      .rd_cmd_valid    (rd_cmd_valid[`OGC_CLIENT_JOBQ]),
      .rd_cmd_ready    (rd_cmd_ready[`OGC_CLIENT_JOBQ]),
      .rd_cmd_addr     (rd_cmd_addr[`OGC_CLIENT_JOBQ*AW+:AW]),
      .rd_cmd_len      (rd_cmd_len[`OGC_CLIENT_JOBQ*LEN_W+:LEN_W]),
      .rd_data_valid   (rd_data_valid[`OGC_CLIENT_JOBQ]),
      .rd_data_ready   (rd_data_ready[`OGC_CLIENT_JOBQ]),
      .rd_data         (rd_data[`OGC_CLIENT_JOBQ*DATA_W+:DATA_W]),
      .rd_data_last    (rd_data_last[`OGC_CLIENT_JOBQ]),
      .rd_data_err     (rd_data_err[`OGC_CLIENT_JOBQ]),
      .wr_cmd_valid    (wr_cmd_valid[`OGC_CLIENT_JOBQ]),
      .wr_cmd_ready    (wr_cmd_ready[`OGC_CLIENT_JOBQ]),
      .wr_cmd_addr     (wr_cmd_addr[`OGC_CLIENT_JOBQ*AW+:AW]),
      .wr_cmd_len      (wr_cmd_len[`OGC_CLIENT_JOBQ*LEN_W+:LEN_W]),
      .wr_data_valid   (wr_data_valid[`OGC_CLIENT_JOBQ]),
      .wr_data_ready   (wr_data_ready[`OGC_CLIENT_JOBQ]),
      .wr_data         (wr_data[`OGC_CLIENT_JOBQ*DATA_W+:DATA_W]),
      .wr_data_last    (wr_data_last[`OGC_CLIENT_JOBQ]),
      .wr_done_valid   (wr_done_valid[`OGC_CLIENT_JOBQ]),
      .wr_done_err     (wr_done_err[`OGC_CLIENT_JOBQ]),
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

  // Enable the DMA ports in use
  //
  // Rate recovery only reads and the result writer only writes. The encoder
  // and the combining store have ports only when they are built.
  localparam [CLIENTS-1:0] DMA_RD_CLIENTS = {ENABLE_ENC != 0, 1'b0, ENABLE_COMB != 0, 1'b1, 1'b1};
  localparam [CLIENTS-1:0] DMA_WR_CLIENTS = {ENABLE_ENC != 0, 1'b1, ENABLE_COMB != 0, 1'b0, 1'b1};

  // Share the memory master
  ogc_dma #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .RD_CLIENTS(DMA_RD_CLIENTS),
      .WR_CLIENTS(DMA_WR_CLIENTS)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_n_reg),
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
      .wr_done_err  (wr_done_err),
      .rd_err_event (rd_err_event),
      .wr_err_event (wr_err_event),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid_int),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid_int),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready_int),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid_int),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready_int)
  );

  // Sequence the decode jobs
  ogc_seq #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .MAX_L      (MAX_L),
      .ENABLE_SRCH(ENABLE_SRCH)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n_reg),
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
      .dec_abort_valid (dec_abort_valid),
      .dec_abort_id    (dec_abort_id),
      .dec_done_valid  (dec_done_valid),
      .dec_done_ready  (dec_done_ready),
      .dec_done_id     (dec_done_id),
      .dec_done_status (dec_done_status),
      .dec_done_crc    (dec_done_crc),
      .dec_done_seg    (dec_done_seg),
      .dec_done_retry  (dec_done_retry),
      .dec_done_cycles (dec_done_cycles),
      .dec_done_hits   (dec_done_hits),
      .dec_done_early  (dec_done_early),
      .dec_done_corr   (dec_done_corr),
      .dec_done_margin (dec_done_margin),
      .cc_req_valid    (cc_req_valid[0]),
      .cc_req_ready    (cc_req_ready[0]),
      .cc_req_target   (cc_req_target[1:0]),
      .cc_req_dec      (cc_req_dec[0]),
      .cc_req_k        (cc_req_k[0+:`OGC_K_W]),
      .cc_req_e        (cc_req_e[0+:`OGC_E_W]),
      .cc_req_npc      (cc_req_npc[1:0]),
      .cc_done_valid   (cc_done_valid[0]),
      .cc_done_log2n   (cc_done_log2n),
      .cc_done_rm_mode (cc_done_rm_mode),
      .cc_done_pc_pos  (cc_done_pc_pos),
      .mask_wr_en      (mask_wr_en),
      .mask_wr_target  (mask_wr_target),
      .mask_wr_addr    (mask_wr_addr),
      .mask_wr_data    (mask_wr_data),
      .mask_wr_flags   (mask_wr_flags),
      .rr_start_valid  (rr_start_valid),
      .rr_start_ready  (rr_start_ready),
      .rr_slot         (rr_slot),
      .rr_addr         (rr_addr),
      .rr_e            (rr_e),
      .rr_log2n        (rr_log2n),
      .rr_rm_mode      (rr_rm_mode),
      .rr_ibil         (rr_ibil),
      .rr_scale        (rr_scale),
      .rr_comb_op      (rr_comb_op),
      .rr_comb_ctx     (rr_comb_ctx),
      .rr_cw           (rr_cw),
      .comb_start_valid(comb_start_valid),
      .comb_start_ready(comb_start_ready),
      .comb_start_ctx  (comb_start_ctx),
      .comb_start_op   (comb_start_op),
      .comb_start_cw   (comb_start_cw),
      .comb_start_log2n(comb_start_log2n),
      .comb_start_e    (comb_start_e),
      .comb_start_seg  (comb_start_seg),
      .comb_start_scale(comb_start_scale),
      .comb_check_valid(comb_check_valid),
      .comb_check_err  (comb_check_err),
      .comb_done_valid (comb_done_valid),
      .comb_done_rd_err(comb_done_rd_err),
      .comb_done_wr_err(comb_done_wr_err),
      .comb_abort      (comb_abort),
      .comb_end_valid  (comb_end_valid),
      .comb_end_ctx    (comb_end_ctx),
      .comb_end_code   (comb_end_code),
      .rr_done_valid   (rr_done_valid),
      .rr_done_err     (rr_done_err),
      .rr_abort        (rr_abort),
      .rr_rd_cmd_valid (rr_rd_cmd_valid),
      .rr_rd_cmd_ready (rr_rd_cmd_ready),
      .rr_rd_cmd_addr  (rr_rd_cmd_addr),
      .rr_rd_cmd_len   (rr_rd_cmd_len),
      .rr_rd_data_valid(rr_rd_data_valid),
      .rr_rd_data_ready(rr_rd_data_ready),
      .rd_cmd_valid    (rd_cmd_valid[`OGC_CLIENT_RREC]),
      .rd_cmd_ready    (rd_cmd_ready[`OGC_CLIENT_RREC]),
      .rd_cmd_addr     (rd_cmd_addr[`OGC_CLIENT_RREC*AW+:AW]),
      .rd_cmd_len      (rd_cmd_len[`OGC_CLIENT_RREC*LEN_W+:LEN_W]),
      .rd_data_valid   (rd_data_valid[`OGC_CLIENT_RREC]),
      .rd_data_ready   (rd_data_ready[`OGC_CLIENT_RREC]),
      .rd_data         (rd_data[`OGC_CLIENT_RREC*DATA_W+:DATA_W]),
      .rd_data_last    (rd_data_last[`OGC_CLIENT_RREC]),
      .rd_data_err     (rd_data_err[`OGC_CLIENT_RREC]),
      .chan_wr_en      (chan_wr_en),
      .chan_wr_slot    (chan_wr_slot),
      .chan_wr_row     (chan_wr_row),
      .chan_wr_data    (chan_wr_data),
      .dec_start       (dec_start),
      .dec_log2n       (dec_log2n),
      .dec_log2l       (dec_log2l),
      .dec_leaf        (dec_leaf),
      .dec_k           (dec_k),
      .dec_crc11       (dec_crc11),
      .dec_npc         (dec_npc),
      .dec_pc_pos      (dec_pc_pos),
      .dec_abort       (dec_abort),
      .dec_dl          (dec_dl),
      .dec_full        (dec_full),
      .dec_syn0        (dec_syn0),
      .dec_rnti        (dec_rnti),
      .dec_rmask       (dec_rmask),
      .chan_rd_en      (chan_rd_en),
      .chan_rd_row     (chan_rd_row),
      .chan_rd_data    (chan_rd_data),
      .mask_rd_en      (mask_rd_en),
      .mask_rd_addr    (mask_rd_addr),
      .mask_rd_data    (mask_rd_data),
      .mask_flags      (mask_flags),
      .dec_busy        (dec_busy),
      .verdict_valid   (verdict_valid),
      .verdict_pass    (verdict_pass),
      .verdict_rnti    (verdict_rnti),
      .verdict_metric  (verdict_metric),
      .verdict_early   (verdict_early),
      .tb_valid        (tb_valid),
      .tb_index        (tb_index),
      .tb_bit          (tb_bit),
      .tb_done         (tb_done),
      .wr_cmd_valid    (wr_cmd_valid[`OGC_CLIENT_RES]),
      .wr_cmd_ready    (wr_cmd_ready[`OGC_CLIENT_RES]),
      .wr_cmd_addr     (wr_cmd_addr[`OGC_CLIENT_RES*AW+:AW]),
      .wr_cmd_len      (wr_cmd_len[`OGC_CLIENT_RES*LEN_W+:LEN_W]),
      .wr_data_valid   (wr_data_valid[`OGC_CLIENT_RES]),
      .wr_data_ready   (wr_data_ready[`OGC_CLIENT_RES]),
      .wr_data         (wr_data[`OGC_CLIENT_RES*DATA_W+:DATA_W]),
      .wr_data_last    (wr_data_last[`OGC_CLIENT_RES]),
      .wr_done_valid   (wr_done_valid[`OGC_CLIENT_RES]),
      .wr_done_err     (wr_done_err[`OGC_CLIENT_RES]),
      .dec_cycles_valid(dec_cycles_valid),
      .dec_cycles      (dec_cycles),
      .retry_event     (retry_event),
      .srch_ent_event  (srch_ent_event),
      .srch_early_event(srch_early_event),
      .srch_hit_event  (srch_hit_event),
      .short_event     (short_event)
  );

  // Result writer reads nothing
  assign rd_cmd_valid[`OGC_CLIENT_RES]             = 1'b0;
  assign rd_cmd_addr[`OGC_CLIENT_RES*AW+:AW]       = {AW{1'b0}};
  assign rd_cmd_len[`OGC_CLIENT_RES*LEN_W+:LEN_W]  = {LEN_W{1'b0}};
  assign rd_data_ready[`OGC_CLIENT_RES]            = 1'b1;

  // Rate recovery has no write traffic
  assign wr_cmd_valid[`OGC_CLIENT_RREC]            = 1'b0;
  assign wr_cmd_addr[`OGC_CLIENT_RREC*AW+:AW]      = {AW{1'b0}};
  assign wr_cmd_len[`OGC_CLIENT_RREC*LEN_W+:LEN_W] = {LEN_W{1'b0}};
  assign wr_data_valid[`OGC_CLIENT_RREC]           = 1'b0;
  assign wr_data[`OGC_CLIENT_RREC*DATA_W+:DATA_W]  = {DATA_W{1'b0}};
  assign wr_data_last[`OGC_CLIENT_RREC]            = 1'b0;

  // Mark the unused client inputs
  wire unused_clients = &{1'b0, rd_cmd_ready[`OGC_CLIENT_RES], rd_data_valid[`OGC_CLIENT_RES],
                          rd_data[`OGC_CLIENT_RES*DATA_W+:DATA_W], rd_data_last[`OGC_CLIENT_RES],
                          rd_data_err[`OGC_CLIENT_RES], wr_cmd_ready[`OGC_CLIENT_RREC],
                          wr_data_ready[`OGC_CLIENT_RREC], wr_done_valid[`OGC_CLIENT_RREC],
                          wr_done_err[`OGC_CLIENT_RREC]};

  // Recover the rate into the channel buffer
  ogc_rrec #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_rrec (
      .clk           (clk),
      .rst_n         (rst_n_reg),
      .rr_start_valid(rr_start_valid),
      .rr_start_ready(rr_start_ready),
      .rr_slot       (rr_slot),
      .rr_addr       (rr_addr),
      .rr_e          (rr_e),
      .rr_log2n      (rr_log2n),
      .rr_rm_mode    (rr_rm_mode),
      .rr_ibil       (rr_ibil),
      .rr_scale      (rr_scale),
      .rr_comb_op    (rr_comb_op),
      .rr_comb_ctx   (rr_comb_ctx),
      .rr_cw         (rr_cw),
      .rr_done_valid (rr_done_valid),
      .rr_done_err   (rr_done_err),
      .rr_abort      (rr_abort),
      .rd_cmd_valid  (rr_rd_cmd_valid),
      .rd_cmd_ready  (rr_rd_cmd_ready),
      .rd_cmd_addr   (rr_rd_cmd_addr),
      .rd_cmd_len    (rr_rd_cmd_len),
      .rd_data_valid (rr_rd_data_valid),
      .rd_data_ready (rr_rd_data_ready),
      .rd_data       (rd_data[`OGC_CLIENT_RREC*DATA_W+:DATA_W]),
      .rd_data_last  (rd_data_last[`OGC_CLIENT_RREC]),
      .rd_data_err   (rd_data_err[`OGC_CLIENT_RREC]),
      .chan_wr_en    (chan_wr_en),
      .chan_wr_slot  (chan_wr_slot),
      .chan_wr_row   (chan_wr_row),
      .chan_wr_data  (chan_wr_data),
      .comb_in_valid (comb_in_valid),
      .comb_in_ready (comb_in_ready),
      .comb_in_data  (comb_in_data),
      .comb_out_valid(comb_out_valid),
      .comb_out_ready(comb_out_ready),
      .comb_out_data (comb_out_data)
  );

  // Combining store, or sums straight back and an idle client in the small build
  generate
    if (ENABLE_COMB != 0) begin : g_comb
      ogc_comb #(
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_comb (
          .clk             (clk),
          .rst_n           (rst_n_reg),
          .claim_valid     (dec_job_valid && dec_job_ready && dec_job_comb_op != `OGC_COMB_NONE),
          .claim_ctx       (dec_job_comb_ctx),
          .comb_busy       (comb_busy),
          .comb_base       (comb_base),
          .comb_timeout    (comb_timeout),
          .slot_tick       (slot_tick),
          .stat_rd_en      (comb_stat_rd_en),
          .stat_rd_ctx     (comb_stat_rd_ctx),
          .stat_rd_word    (comb_stat_rd_word),
          .stat_rd_data    (comb_stat_rd_data),
          .comb_start_valid(comb_start_valid),
          .comb_start_ready(comb_start_ready),
          .comb_start_ctx  (comb_start_ctx),
          .comb_start_op   (comb_start_op),
          .comb_start_cw   (comb_start_cw),
          .comb_start_log2n(comb_start_log2n),
          .comb_start_e    (comb_start_e),
          .comb_start_seg  (comb_start_seg),
          .comb_start_scale(comb_start_scale),
          .comb_check_valid(comb_check_valid),
          .comb_check_err  (comb_check_err),
          .comb_done_valid (comb_done_valid),
          .comb_done_rd_err(comb_done_rd_err),
          .comb_done_wr_err(comb_done_wr_err),
          .comb_abort      (comb_abort),
          .comb_end_valid  (comb_end_valid),
          .comb_end_ctx    (comb_end_ctx),
          .comb_end_code   (comb_end_code),
          .comb_in_valid   (comb_in_valid),
          .comb_in_ready   (comb_in_ready),
          .comb_in_data    (comb_in_data),
          .comb_out_valid  (comb_out_valid),
          .comb_out_ready  (comb_out_ready),
          .comb_out_data   (comb_out_data),
          .rd_cmd_valid    (rd_cmd_valid[`OGC_CLIENT_COMB]),
          .rd_cmd_ready    (rd_cmd_ready[`OGC_CLIENT_COMB]),
          .rd_cmd_addr     (rd_cmd_addr[`OGC_CLIENT_COMB*AW+:AW]),
          .rd_cmd_len      (rd_cmd_len[`OGC_CLIENT_COMB*LEN_W+:LEN_W]),
          .rd_data_valid   (rd_data_valid[`OGC_CLIENT_COMB]),
          .rd_data_ready   (rd_data_ready[`OGC_CLIENT_COMB]),
          .rd_data         (rd_data[`OGC_CLIENT_COMB*DATA_W+:DATA_W]),
          .rd_data_last    (rd_data_last[`OGC_CLIENT_COMB]),
          .rd_data_err     (rd_data_err[`OGC_CLIENT_COMB]),
          .wr_cmd_valid    (wr_cmd_valid[`OGC_CLIENT_COMB]),
          .wr_cmd_ready    (wr_cmd_ready[`OGC_CLIENT_COMB]),
          .wr_cmd_addr     (wr_cmd_addr[`OGC_CLIENT_COMB*AW+:AW]),
          .wr_cmd_len      (wr_cmd_len[`OGC_CLIENT_COMB*LEN_W+:LEN_W]),
          .wr_data_valid   (wr_data_valid[`OGC_CLIENT_COMB]),
          .wr_data_ready   (wr_data_ready[`OGC_CLIENT_COMB]),
          .wr_data         (wr_data[`OGC_CLIENT_COMB*DATA_W+:DATA_W]),
          .wr_data_last    (wr_data_last[`OGC_CLIENT_COMB]),
          .wr_done_valid   (wr_done_valid[`OGC_CLIENT_COMB]),
          .wr_done_err     (wr_done_err[`OGC_CLIENT_COMB])
      );
    end else begin : g_no_comb
      assign comb_out_valid                            = comb_in_valid;
      assign comb_out_data                             = comb_in_data;
      assign comb_in_ready                             = comb_out_ready;
      assign comb_busy                                 = {`OGC_COMB_CTXS{1'b0}};
      assign comb_stat_rd_data                         = 32'd0;
      assign comb_start_ready                          = 1'b0;
      assign comb_check_valid                          = 1'b0;
      assign comb_check_err                            = 1'b0;
      assign comb_done_valid                           = 1'b0;
      assign comb_done_rd_err                          = 1'b0;
      assign comb_done_wr_err                          = 1'b0;
      assign rd_cmd_valid[`OGC_CLIENT_COMB]            = 1'b0;
      assign rd_cmd_addr[`OGC_CLIENT_COMB*AW+:AW]      = {AW{1'b0}};
      assign rd_cmd_len[`OGC_CLIENT_COMB*LEN_W+:LEN_W] = {LEN_W{1'b0}};
      assign rd_data_ready[`OGC_CLIENT_COMB]           = 1'b1;
      assign wr_cmd_valid[`OGC_CLIENT_COMB]            = 1'b0;
      assign wr_cmd_addr[`OGC_CLIENT_COMB*AW+:AW]      = {AW{1'b0}};
      assign wr_cmd_len[`OGC_CLIENT_COMB*LEN_W+:LEN_W] = {LEN_W{1'b0}};
      assign wr_data_valid[`OGC_CLIENT_COMB]           = 1'b0;
      assign wr_data[`OGC_CLIENT_COMB*DATA_W+:DATA_W]  = {DATA_W{1'b0}};
      assign wr_data_last[`OGC_CLIENT_COMB]            = 1'b0;

      wire unused_comb = &{1'b0, comb_start_valid, comb_start_ctx, comb_start_op, comb_start_cw,
                           comb_start_log2n, comb_start_e, comb_start_seg, comb_start_scale,
                           comb_abort, comb_end_valid, comb_end_ctx, comb_end_code,
                           comb_base, comb_timeout, slot_tick, comb_stat_rd_en, comb_stat_rd_ctx,
                           comb_stat_rd_word, rd_cmd_ready[`OGC_CLIENT_COMB],
                           rd_data_valid[`OGC_CLIENT_COMB], rd_data[`OGC_CLIENT_COMB*DATA_W+:DATA_W],
                           rd_data_last[`OGC_CLIENT_COMB], rd_data_err[`OGC_CLIENT_COMB],
                           wr_cmd_ready[`OGC_CLIENT_COMB], wr_data_ready[`OGC_CLIENT_COMB],
                           wr_done_valid[`OGC_CLIENT_COMB], wr_done_err[`OGC_CLIENT_COMB]};
    end
  endgenerate

  // Build the frozen masks
  ogc_froz #(
      .ENABLE_ENC(ENABLE_ENC)
  ) u_froz (
      .clk            (clk),
      .rst_n          (rst_n_reg),
      .cc_req_valid   (cc_req_valid),
      .cc_req_ready   (cc_req_ready),
      .cc_req_target  (cc_req_target),
      .cc_req_dec     (cc_req_dec),
      .cc_req_k       (cc_req_k),
      .cc_req_e       (cc_req_e),
      .cc_req_npc     (cc_req_npc),
      .cc_done_valid  (cc_done_valid),
      .cc_done_log2n  (cc_done_log2n),
      .cc_done_rm_mode(cc_done_rm_mode),
      .cc_done_pc_pos (cc_done_pc_pos),
      .mask_wr_en     (mask_wr_en),
      .mask_wr_target (mask_wr_target),
      .mask_wr_addr   (mask_wr_addr),
      .mask_wr_data   (mask_wr_data),
      .mask_wr_flags  (mask_wr_flags)
  );

  // Run the list decoder
  ogc_dec #(
      .MAX_L      (MAX_L),
      .ENABLE_SRCH(ENABLE_SRCH)
  ) u_dec (
      .clk          (clk),
      .rst_n        (rst_n_reg),
      .dec_start    (dec_start),
      .dec_log2n    (dec_log2n),
      .dec_log2l    (dec_log2l),
      .dec_leaf     (dec_leaf),
      .dec_k        (dec_k),
      .dec_crc11    (dec_crc11),
      .dec_npc      (dec_npc),
      .dec_pc_pos   (dec_pc_pos),
      .dec_abort    (dec_abort),
      .dec_dl       (dec_dl),
      .dec_full     (dec_full),
      .dec_syn0     (dec_syn0),
      .dec_rnti     (dec_rnti),
      .dec_rmask    (dec_rmask),
      .chan_rd_en   (chan_rd_en),
      .chan_rd_row  (chan_rd_row),
      .chan_rd_data (chan_rd_data),
      .mask_rd_en   (mask_rd_en),
      .mask_rd_addr (mask_rd_addr),
      .mask_rd_data (mask_rd_data),
      .mask_flags   (mask_flags),
      .dec_busy     (dec_busy),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .verdict_rnti  (verdict_rnti),
      .verdict_metric(verdict_metric),
      .verdict_early (verdict_early),
      .tb_valid     (tb_valid),
      .tb_index     (tb_index),
      .tb_bit       (tb_bit),
      .tb_done      (tb_done)
  );

  // Encoder, or an idle engine and client in the small build
  generate
    if (ENABLE_ENC != 0) begin : g_enc
      ogc_enc #(
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_enc (
          .clk             (clk),
          .rst_n           (rst_n_reg),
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
          .enc_abort_id    (enc_abort_id),
          .cc_req_valid    (cc_req_valid[1]),
          .cc_req_ready    (cc_req_ready[1]),
          .cc_req_target   (cc_req_target[3:2]),
          .cc_req_dec      (cc_req_dec[1]),
          .cc_req_k        (cc_req_k[`OGC_K_W+:`OGC_K_W]),
          .cc_req_e        (cc_req_e[`OGC_E_W+:`OGC_E_W]),
          .cc_req_npc      (cc_req_npc[3:2]),
          .cc_done_valid   (cc_done_valid[1]),
          .cc_done_log2n   (cc_done_log2n),
          .cc_done_rm_mode (cc_done_rm_mode),
          .mask_wr_en      (mask_wr_en),
          .mask_wr_target  (mask_wr_target),
          .mask_wr_addr    (mask_wr_addr),
          .mask_wr_data    (mask_wr_data),
          .rd_cmd_valid    (rd_cmd_valid[`OGC_CLIENT_ENC]),
          .rd_cmd_ready    (rd_cmd_ready[`OGC_CLIENT_ENC]),
          .rd_cmd_addr     (rd_cmd_addr[`OGC_CLIENT_ENC*AW+:AW]),
          .rd_cmd_len      (rd_cmd_len[`OGC_CLIENT_ENC*LEN_W+:LEN_W]),
          .rd_data_valid   (rd_data_valid[`OGC_CLIENT_ENC]),
          .rd_data_ready   (rd_data_ready[`OGC_CLIENT_ENC]),
          .rd_data         (rd_data[`OGC_CLIENT_ENC*DATA_W+:DATA_W]),
          .rd_data_last    (rd_data_last[`OGC_CLIENT_ENC]),
          .rd_data_err     (rd_data_err[`OGC_CLIENT_ENC]),
          .wr_cmd_valid    (wr_cmd_valid[`OGC_CLIENT_ENC]),
          .wr_cmd_ready    (wr_cmd_ready[`OGC_CLIENT_ENC]),
          .wr_cmd_addr     (wr_cmd_addr[`OGC_CLIENT_ENC*AW+:AW]),
          .wr_cmd_len      (wr_cmd_len[`OGC_CLIENT_ENC*LEN_W+:LEN_W]),
          .wr_data_valid   (wr_data_valid[`OGC_CLIENT_ENC]),
          .wr_data_ready   (wr_data_ready[`OGC_CLIENT_ENC]),
          .wr_data         (wr_data[`OGC_CLIENT_ENC*DATA_W+:DATA_W]),
          .wr_data_last    (wr_data_last[`OGC_CLIENT_ENC]),
          .wr_done_valid   (wr_done_valid[`OGC_CLIENT_ENC]),
          .wr_done_err     (wr_done_err[`OGC_CLIENT_ENC])
      );
    end else begin : g_no_enc
      assign enc_job_ready                            = 1'b0;
      assign enc_done_valid                           = 1'b0;
      assign enc_done_id                              = {`OGC_JOB_W{1'b0}};
      assign enc_done_status                          = `OGC_ST_OK;
      assign cc_req_valid[1]                          = 1'b0;
      assign cc_req_target[3:2]                       = `OGC_CC_ENC;
      assign cc_req_dec[1]                            = 1'b0;
      assign cc_req_k[`OGC_K_W+:`OGC_K_W]             = {`OGC_K_W{1'b0}};
      assign cc_req_e[`OGC_E_W+:`OGC_E_W]             = {`OGC_E_W{1'b0}};
      assign cc_req_npc[3:2]                          = 2'd0;
      assign rd_cmd_valid[`OGC_CLIENT_ENC]            = 1'b0;
      assign rd_cmd_addr[`OGC_CLIENT_ENC*AW+:AW]      = {AW{1'b0}};
      assign rd_cmd_len[`OGC_CLIENT_ENC*LEN_W+:LEN_W] = {LEN_W{1'b0}};
      assign rd_data_ready[`OGC_CLIENT_ENC]           = 1'b1;
      assign wr_cmd_valid[`OGC_CLIENT_ENC]            = 1'b0;
      assign wr_cmd_addr[`OGC_CLIENT_ENC*AW+:AW]      = {AW{1'b0}};
      assign wr_cmd_len[`OGC_CLIENT_ENC*LEN_W+:LEN_W] = {LEN_W{1'b0}};
      assign wr_data_valid[`OGC_CLIENT_ENC]           = 1'b0;
      assign wr_data[`OGC_CLIENT_ENC*DATA_W+:DATA_W]  = {DATA_W{1'b0}};
      assign wr_data_last[`OGC_CLIENT_ENC]            = 1'b0;

      wire unused_enc = &{1'b0, enc_job_valid, enc_job_id, enc_job_bch, enc_job_a, enc_job_e,
                          enc_job_rnti, enc_job_in_addr, enc_job_out_addr, enc_done_ready,
                          enc_abort_valid, enc_abort_id, cc_req_ready[1], cc_done_valid[1],
                          rd_cmd_ready[`OGC_CLIENT_ENC], rd_data_valid[`OGC_CLIENT_ENC],
                          rd_data[`OGC_CLIENT_ENC*DATA_W+:DATA_W], rd_data_last[`OGC_CLIENT_ENC],
                          rd_data_err[`OGC_CLIENT_ENC], wr_cmd_ready[`OGC_CLIENT_ENC],
                          wr_data_ready[`OGC_CLIENT_ENC], wr_done_valid[`OGC_CLIENT_ENC],
                          wr_done_err[`OGC_CLIENT_ENC]};
    end
  endgenerate

endmodule
