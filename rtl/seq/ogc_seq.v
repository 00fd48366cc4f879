// Decode-job sequencer

`include "ogc_defines.vh"

module ogc_seq #(
    parameter ADDR_WIDTH  = 40,
    parameter MAX_L       = 8,
    parameter ENABLE_SRCH = 1
) (
    input wire clk,
    input wire rst_n,

    // Decode jobs from the job queues
    input  wire                   dec_job_valid,
    output wire                   dec_job_ready,
    input  wire [ `OGC_JOB_W-1:0] dec_job_id,
    input  wire [   `OGC_A_W-1:0] dec_job_a,
    input  wire [   `OGC_E_W-1:0] dec_job_e,
    input  wire                   dec_job_seg,
    input  wire [   `OGC_K_W-1:0] dec_job_k,
    input  wire [            1:0] dec_job_npc,
    input  wire [            1:0] dec_job_log2l,
    input  wire                   dec_job_ibil,
    input  wire [            2:0] dec_job_scale,
    input  wire                   dec_job_adapt,
    input  wire                   dec_job_leaf,
    input  wire [            1:0] dec_job_comb_op,
    input  wire [            4:0] dec_job_comb_ctx,
    input  wire [ ADDR_WIDTH-1:0] dec_job_in_addr,
    input  wire [ ADDR_WIDTH-1:0] dec_job_out_addr,
    input  wire                   dec_job_search,
    input  wire                   dec_job_full,
    input  wire [   `OGC_A_W-1:0] dec_job_a1,
    input  wire [            3:0] dec_job_nent,
    input  wire [            2:0] dec_job_nrnti,
    input  wire [           63:0] dec_job_rnti,
    input  wire                   dec_job_short,
    input  wire [  `OGC_QM_W-1:0] dec_job_qm,
    output wire                   srch_rd_en,
    output wire [ `OGC_JOB_W-1:0] srch_rd_id,
    output wire [            3:0] srch_rd_ent,
    input  wire [`OGC_SENT_W-1:0] srch_rd_data,
    input  wire                   dec_abort_valid,
    input  wire [ `OGC_JOB_W-1:0] dec_abort_id,

    // Completions to the job queues
    output wire                         dec_done_valid,
    input  wire                         dec_done_ready,
    output wire [       `OGC_JOB_W-1:0] dec_done_id,
    output wire [    `OGC_STATUS_W-1:0] dec_done_status,
    output wire [                  1:0] dec_done_crc,
    output wire                         dec_done_seg,
    output wire [                  1:0] dec_done_retry,
    output wire [                 31:0] dec_done_cycles,
    output wire [                  3:0] dec_done_hits,
    output wire [                  3:0] dec_done_early,
    output wire [`OGC_SHORT_CORR_W-1:0] dec_done_corr,
    output wire [`OGC_SHORT_CORR_W-1:0] dec_done_margin,

    // Code construction, requester port 0
    output wire                    cc_req_valid,
    input  wire                    cc_req_ready,
    output wire [             1:0] cc_req_target,
    output wire                    cc_req_dec,
    output wire [    `OGC_K_W-1:0] cc_req_k,
    output wire [    `OGC_E_W-1:0] cc_req_e,
    output wire [             1:0] cc_req_npc,
    input  wire                    cc_done_valid,
    input  wire [`OGC_LOG2N_W-1:0] cc_done_log2n,
    input  wire [             1:0] cc_done_rm_mode,
    input  wire [3*`OGC_POS_W-1:0] cc_done_pc_pos,

    // Mask RAM writes from code construction
    input wire                    mask_wr_en,
    input wire [             1:0] mask_wr_target,
    input wire [`OGC_MASK_AW-1:0] mask_wr_addr,
    input wire [            31:0] mask_wr_data,
    input wire [             1:0] mask_wr_flags,

    // Rate recovery
    output wire                    rr_start_valid,
    input  wire                    rr_start_ready,
    output wire                    rr_slot,
    output wire [  ADDR_WIDTH-1:0] rr_addr,
    output wire [    `OGC_E_W-1:0] rr_e,
    output wire [`OGC_LOG2N_W-1:0] rr_log2n,
    output wire [             1:0] rr_rm_mode,
    output wire                    rr_ibil,
    output wire [             2:0] rr_scale,
    output wire [             1:0] rr_comb_op,
    output wire [             4:0] rr_comb_ctx,
    output wire                    rr_cw,
    input  wire                    rr_done_valid,
    input  wire                    rr_done_err,
    output wire                    rr_abort,

    // Read port of rate recovery, carried to its DMA read client
    input  wire                      rr_rd_cmd_valid,
    output wire                      rr_rd_cmd_ready,
    input  wire [    ADDR_WIDTH-1:0] rr_rd_cmd_addr,
    input  wire [`OGC_DMA_LEN_W-1:0] rr_rd_cmd_len,
    output wire                      rr_rd_data_valid,
    input  wire                      rr_rd_data_ready,

    // DMA read client of rate recovery, shared with ogc_rmd
    output wire                       rd_cmd_valid,
    input  wire                       rd_cmd_ready,
    output wire [     ADDR_WIDTH-1:0] rd_cmd_addr,
    output wire [ `OGC_DMA_LEN_W-1:0] rd_cmd_len,
    input  wire                       rd_data_valid,
    output wire                       rd_data_ready,
    input  wire [`OGC_AXI_DATA_W-1:0] rd_data,
    input  wire                       rd_data_last,
    input  wire                       rd_data_err,

    // Combining store
    output wire                    comb_start_valid,
    input  wire                    comb_start_ready,
    output wire [             4:0] comb_start_ctx,
    output wire [             1:0] comb_start_op,
    output wire                    comb_start_cw,
    output wire [`OGC_LOG2N_W-1:0] comb_start_log2n,
    output wire [    `OGC_E_W-1:0] comb_start_e,
    output wire                    comb_start_seg,
    output wire [             2:0] comb_start_scale,
    input  wire                    comb_check_valid,
    input  wire                    comb_check_err,
    input  wire                    comb_done_valid,
    input  wire                    comb_done_rd_err,
    input  wire                    comb_done_wr_err,
    output wire                    comb_abort,
    output wire                    comb_end_valid,
    output wire [             4:0] comb_end_ctx,
    output wire [             1:0] comb_end_code,

    // Channel-buffer writes from rate recovery
    input wire                        chan_wr_en,
    input wire                        chan_wr_slot,
    input wire [`OGC_CHAN_ROW_AW-1:0] chan_wr_row,
    input wire [ `OGC_CHAN_ROW_W-1:0] chan_wr_data,

    // Decoder
    output wire                         dec_start,
    output wire [     `OGC_LOG2N_W-1:0] dec_log2n,
    output wire [                  1:0] dec_log2l,
    output wire                         dec_leaf,
    output wire [         `OGC_K_W-1:0] dec_k,
    output wire                         dec_crc11,
    output wire [                  1:0] dec_npc,
    output wire [     3*`OGC_POS_W-1:0] dec_pc_pos,
    output wire                         dec_abort,
    output wire                         dec_dl,
    output wire                         dec_full,
    output wire [     `OGC_CRC24_W-1:0] dec_syn0,
    output wire [                 63:0] dec_rnti,
    output wire [                  3:0] dec_rmask,
    input  wire [                  1:0] verdict_rnti,
    input  wire [        `OGC_PM_W-1:0] verdict_metric,
    input  wire                         verdict_early,
    input  wire                         chan_rd_en,
    input  wire [ `OGC_CHAN_ROW_AW-1:0] chan_rd_row,
    output wire [  `OGC_CHAN_ROW_W-1:0] chan_rd_data,
    input  wire                         mask_rd_en,
    input  wire [     `OGC_MASK_AW-1:0] mask_rd_addr,
    output wire [                 31:0] mask_rd_data,
    output wire [`OGC_MASK_FLAGS_W-1:0] mask_flags,
    input  wire                         dec_busy,
    input  wire                         verdict_valid,
    input  wire                         verdict_pass,
    input  wire                         tb_valid,
    input  wire [       `OGC_POS_W-1:0] tb_index,
    input  wire                         tb_bit,
    input  wire                         tb_done,

    // Result writes, DMA client port
    output wire                       wr_cmd_valid,
    input  wire                       wr_cmd_ready,
    output wire [     ADDR_WIDTH-1:0] wr_cmd_addr,
    output wire [ `OGC_DMA_LEN_W-1:0] wr_cmd_len,
    output wire                       wr_data_valid,
    input  wire                       wr_data_ready,
    output wire [`OGC_AXI_DATA_W-1:0] wr_data,
    output wire                       wr_data_last,
    input  wire                       wr_done_valid,
    input  wire                       wr_done_err,

    // Decode cycle count to the registers
    output wire        dec_cycles_valid,
    output wire [31:0] dec_cycles,
    output wire        retry_event,
    output wire        srch_ent_event,
    output wire        srch_early_event,
    output wire        srch_hit_event,
    output wire        short_event
);

  localparam SLOTS = 2;

  // Parity-check bits come only with K of 25 or less, where N is at most 256
  // (TS 38.212 section 5.3.1), so a slot keeps 8 bits of each position
  localparam PC_POS_W = 8;
  localparam PC_PAD_W = `OGC_POS_W - PC_POS_W;
  localparam [1:0] MAX_LOG2L = (MAX_L >= 8) ? 2'd3 : (MAX_L >= 4) ? 2'd2 : (MAX_L >= 2) ? 2'd1 : 2'd0;

  // Slot states
  localparam [2:0] SL_FREE = 3'd0;
  localparam [2:0] SL_FILL = 3'd1;
  localparam [2:0] SL_FULL = 3'd2;
  localparam [2:0] SL_DEC = 3'd3;
  localparam [2:0] SL_SKIP = 3'd4;

  // Slot records
  //
  // A skipped slot never decodes, so its code length field holds its end
  // status instead.
  reg [2:0] slot_state_reg[0:SLOTS-1];
  reg slot_younger_reg[0:SLOTS-1];
  reg [`OGC_JOB_W-1:0] slot_id_reg[0:SLOTS-1];
  reg [`OGC_A_W-1:0] slot_a_reg[0:SLOTS-1];
  reg [`OGC_K_W-1:0] slot_k_reg[0:SLOTS-1];
  reg [1:0] slot_npc_reg[0:SLOTS-1];
  reg [3*PC_POS_W-1:0] slot_pc_pos_reg[0:SLOTS-1];
  reg [`OGC_LOG2N_W-1:0] slot_log2n_reg[0:SLOTS-1];
  reg [1:0] slot_log2l_reg[0:SLOTS-1];
  reg slot_adapt_reg[0:SLOTS-1];
  reg slot_leaf_reg[0:SLOTS-1];
  reg [ADDR_WIDTH-1:0] slot_out_addr_reg[0:SLOTS-1];
  reg slot_seg_reg[0:SLOTS-1];
  reg slot_cw_reg[0:SLOTS-1];
  reg slot_comb_reg[0:SLOTS-1];
  reg [4:0] slot_ctx_reg[0:SLOTS-1];
  reg slot_spill_err_reg[0:SLOTS-1];

  // Search flag, entry index and last-entry flag of the slots, and the
  // fields of the search, all built only with the search
  wire job_search;
  wire [SLOTS-1:0] slot_search;
  wire read_search;
  wire read_last;
  wire [3:0] read_ent;

  // Front-end events
  wire accept;
  wire claim;
  wire fe_slot;
  wire fe_cc_done;
  wire fe_filled;
  wire fe_skip;
  wire [`OGC_STATUS_W-1:0] fe_end_status;
  wire fe_spill_err;
  wire fe_end;
  wire report_valid;
  wire report_take;
  wire [`OGC_STATUS_W-1:0] report_status;
  wire report_comb;
  wire report_touched;

  // Search entry in the front end and its s0(A) steps
  wire front_ent_load;
  wire fe_search;
  wire [`OGC_A_W-1:0] ent_a;
  wire [`OGC_K_W-1:0] ent_k;
  wire ent_last;
  wire syn_pending;
  wire syn_we;
  wire [`OGC_CRC24_W-1:0] syn_data;

  // Cut the entry strobe of the front end here too, because synthesis keeps
  // the parts apart and would not see it constant
  wire ent_load = (ENABLE_SRCH != 0) && front_ent_load;

  // Back-end events
  wire pick_slot;
  wire be_slot;
  wire read_slot;
  wire start;
  wire restart;
  wire skip_go;
  wire verdict_taken;
  wire be_release;

  // Slots ready for the back end, and free for a new job or a second codeword
  wire ready0 = (slot_state_reg[0] == SL_FULL) || (slot_state_reg[0] == SL_SKIP);
  wire ready1 = (slot_state_reg[1] == SL_FULL) || (slot_state_reg[1] == SL_SKIP);
  wire free0 = (slot_state_reg[0] == SL_FREE);
  wire free1 = (slot_state_reg[1] == SL_FREE);
  wire free_slot = free0 ? 1'b0 : 1'b1;
  wire other_slot = !free_slot;

  // Slots whose job the abort names, for the full slots here and the slots in
  // the front end and the back end
  wire [SLOTS-1:0] slot_named = {slot_id_reg[1] == dec_abort_id, slot_id_reg[0] == dec_abort_id};

  // Abort of a full slot that waits for the decoder
  wire abort_full0 = dec_abort_valid && (slot_state_reg[0] == SL_FULL) && slot_named[0];
  wire abort_full1 = dec_abort_valid && (slot_state_reg[1] == SL_FULL) && slot_named[1];

  wire [3*`OGC_POS_W-1:0] pc_pos_wide = cc_done_pc_pos;

  // A search entry that waits for the decoder still needs the search fields
  wire srch_waiting = (slot_search[0] && (slot_state_reg[0] == SL_FULL)) ||
                      (slot_search[1] && (slot_state_reg[1] == SL_FULL));

  // Record the job and its code construction
  always @(posedge clk) begin
    if (accept) begin
      slot_id_reg[free_slot]       <= dec_job_id;
      slot_a_reg[free_slot]        <= dec_job_a;
      slot_log2l_reg[free_slot]    <= dec_job_log2l;
      slot_adapt_reg[free_slot]    <= dec_job_adapt;
      slot_leaf_reg[free_slot]     <= dec_job_leaf;
      slot_out_addr_reg[free_slot] <= dec_job_out_addr;
      slot_k_reg[free_slot]        <= dec_job_k;
      slot_npc_reg[free_slot]      <= job_search ? 2'd0 : dec_job_npc;
      slot_seg_reg[free_slot]      <= dec_job_seg;
      slot_cw_reg[free_slot]       <= 1'b0;
      slot_comb_reg[free_slot]     <= (dec_job_comb_op != `OGC_COMB_NONE);
      slot_ctx_reg[free_slot]      <= dec_job_comb_ctx;
    end

    // Copy the job into the second codeword's slot. The first codeword holds
    // the other slot until the claim, so the copy reads that one and needs no
    // mux on the front-end slot.
    if (claim) begin
      slot_id_reg[free_slot]       <= slot_id_reg[other_slot];
      slot_a_reg[free_slot]        <= slot_a_reg[other_slot];
      slot_log2l_reg[free_slot]    <= slot_log2l_reg[other_slot];
      slot_adapt_reg[free_slot]    <= slot_adapt_reg[other_slot];
      slot_leaf_reg[free_slot]     <= slot_leaf_reg[other_slot];
      slot_out_addr_reg[free_slot] <= slot_out_addr_reg[other_slot];
      slot_k_reg[free_slot]        <= slot_k_reg[other_slot];
      slot_npc_reg[free_slot]      <= slot_npc_reg[other_slot];
      slot_seg_reg[free_slot]      <= !fe_search;
      slot_cw_reg[free_slot]       <= !fe_search;
      slot_comb_reg[free_slot]     <= slot_comb_reg[other_slot];
      slot_ctx_reg[free_slot]      <= slot_ctx_reg[other_slot];
    end

    // Entry size
    if (ent_load) begin
      slot_a_reg[fe_slot] <= ent_a;
      slot_k_reg[fe_slot] <= ent_k;
    end

    if (fe_cc_done) begin
      slot_log2n_reg[fe_slot] <= cc_done_log2n;
    end
    if (fe_cc_done && !fe_search) begin
      slot_pc_pos_reg[fe_slot] <= {
        pc_pos_wide[2*`OGC_POS_W+:PC_POS_W],
        pc_pos_wide[`OGC_POS_W+:PC_POS_W],
        pc_pos_wide[0+:PC_POS_W]
      };
    end

    if (fe_filled) begin
      slot_spill_err_reg[fe_slot] <= fe_spill_err;
    end

    // A search keeps s0(A) where a decode keeps its parity-check positions
    if (syn_we) begin
      slot_pc_pos_reg[fe_slot] <= syn_data;
    end

    // Keep the end status of a skipped slot, over a code length answered in
    // the same cycle
    if (fe_skip) begin
      slot_log2n_reg[fe_slot] <= fe_end_status;
    end
    if (abort_full0) begin
      slot_log2n_reg[0] <= `OGC_ST_ABORTED;
    end
    if (abort_full1) begin
      slot_log2n_reg[1] <= `OGC_ST_ABORTED;
    end
  end

  // Slot life cycle
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_state_reg[slot]   <= SL_FREE;
        slot_younger_reg[slot] <= 1'b0;
      end
    end else begin
      if (accept || claim) begin
        slot_state_reg[free_slot] <= SL_FILL;
      end

      // Mark the slot ready, younger than a slot that is already ready
      if (fe_filled || fe_skip) begin
        slot_state_reg[fe_slot]   <= fe_filled ? SL_FULL : SL_SKIP;
        slot_younger_reg[fe_slot] <= fe_slot ? ready0 : ready1;
      end

      if (report_take) begin
        slot_state_reg[fe_slot] <= SL_FREE;
      end

      if (abort_full0) begin
        slot_state_reg[0] <= SL_SKIP;
      end
      if (abort_full1) begin
        slot_state_reg[1] <= SL_SKIP;
      end

      if (start) begin
        slot_state_reg[pick_slot]    <= SL_DEC;
        slot_younger_reg[!pick_slot] <= 1'b0;
      end

      if (skip_go) begin
        slot_state_reg[pick_slot]    <= SL_FREE;
        slot_younger_reg[!pick_slot] <= 1'b0;
      end

      // Free the channel buffer at the verdict, or when an abort stopped it
      if (verdict_taken || be_release) begin
        slot_state_reg[be_slot] <= SL_FREE;
      end
    end
  end

  // Slot being started or decoded, at MAX_L in a second pass
  assign dec_start = start || restart;
  assign dec_log2n = slot_log2n_reg[read_slot];
  assign dec_log2l = restart ? MAX_LOG2L : slot_log2l_reg[read_slot];
  assign dec_leaf = slot_leaf_reg[read_slot];
  assign dec_k = slot_k_reg[read_slot];
  assign dec_crc11 = (slot_npc_reg[read_slot] == 2'd0) && !read_search;
  assign dec_npc = slot_npc_reg[read_slot];
  assign dec_pc_pos = read_search ? {(3 * `OGC_POS_W) {1'b0}} : {
    {PC_PAD_W{1'b0}},
    slot_pc_pos_reg[read_slot][2*PC_POS_W+:PC_POS_W],
    {PC_PAD_W{1'b0}},
    slot_pc_pos_reg[read_slot][PC_POS_W+:PC_POS_W],
    {PC_PAD_W{1'b0}},
    slot_pc_pos_reg[read_slot][0+:PC_POS_W]
  };

  assign dec_dl = read_search;

  // Record of the slot in the front end, for its requests and its report
  wire [`OGC_JOB_W-1:0] fe_id = slot_id_reg[fe_slot];
  wire [4:0] fe_ctx = slot_ctx_reg[fe_slot];
  wire [`OGC_LOG2N_W-1:0] fe_log2n = slot_log2n_reg[fe_slot];

  assign cc_req_k         = slot_k_reg[fe_slot];
  assign cc_req_npc       = slot_npc_reg[fe_slot];
  assign rr_log2n         = fe_log2n;
  assign rr_comb_ctx      = fe_ctx;
  assign comb_start_ctx   = fe_ctx;
  assign comb_start_log2n = fe_log2n;

  // Search fields, slot flags, entry count and s0(A)
  genvar syn_bit;
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      // CRC24C of TS 38.212 section 5.1 without its x^24 term, and the
      // register after the 24 leading ones of section 7.3.2, so that s0(A)
      // needs A steps
      localparam [`OGC_CRC24_W-1:0] CRC24C_POLY = 24'hB2B117;
      localparam [`OGC_CRC24_W-1:0] CRC24_ONES = 24'h32E241;

      reg slot_search_reg[0:SLOTS-1];
      reg [3:0] slot_ent_reg[0:SLOTS-1];
      reg slot_last_reg[0:SLOTS-1];

      // Fields of the search whose entries are in the front end or wait for
      // the decoder. One search at a time holds them, and the decoder latches
      // them at each start.
      reg [`OGC_A_W-1:0] srch_a0_reg;
      reg [`OGC_A_W-1:0] srch_a1_reg;
      reg [3:0] srch_nent_reg;
      reg [63:0] srch_rnti_reg;
      reg [3:0] srch_rmask_reg;
      reg srch_full_reg;

      // Search in the front end, its entry and the s0(A) steps still to run
      reg fe_search_reg;
      reg [3:0] fe_ent_reg;
      reg [7:0] syn_left_reg;

      assign job_search = dec_job_search;

      // Start mask with one bit per RNTI
      reg [3:0] rmask_from_count;
      always @(*) begin
        case (dec_job_nrnti)
          3'd1:    rmask_from_count = 4'b0001;
          3'd2:    rmask_from_count = 4'b0011;
          3'd3:    rmask_from_count = 4'b0111;
          default: rmask_from_count = 4'b1111;
        endcase
      end

      always @(posedge clk) begin
        if (accept && dec_job_search) begin
          srch_a0_reg    <= dec_job_a;
          srch_a1_reg    <= dec_job_a1;
          srch_nent_reg  <= dec_job_nent;
          srch_rnti_reg  <= dec_job_rnti;
          srch_rmask_reg <= rmask_from_count;
          srch_full_reg  <= dec_job_full;
        end
      end

      // Record the search flag, the entry's place in the job, and the last
      // entry. A search entry that ends in the front end is the last one of
      // its job that reaches the back end.
      always @(posedge clk) begin
        if (accept) begin
          slot_search_reg[free_slot] <= dec_job_search;
        end
        if (claim) begin
          slot_search_reg[free_slot] <= slot_search_reg[other_slot];
        end
        if (ent_load) begin
          slot_ent_reg[fe_slot]  <= fe_ent_reg;
          slot_last_reg[fe_slot] <= ent_last;
        end
        if (fe_skip) begin
          slot_last_reg[fe_slot] <= 1'b1;
        end
      end

      assign slot_search = {slot_search_reg[1], slot_search_reg[0]};
      assign read_search = slot_search_reg[read_slot];
      assign read_ent = slot_ent_reg[read_slot];
      assign read_last = slot_last_reg[read_slot];

      assign srch_rd_id = fe_id;

      // Count the entries from the accept of the search, one a claim
      always @(posedge clk) begin
        if (!rst_n) begin
          fe_search_reg <= 1'b0;
          fe_ent_reg    <= 4'd0;
        end else if (accept) begin
          fe_search_reg <= dec_job_search;
          fe_ent_reg    <= 4'd0;
        end else if (claim) begin
          fe_ent_reg <= fe_ent_reg + 4'd1;
        end
      end

      assign fe_search = fe_search_reg;
      assign srch_rd_ent = fe_ent_reg;
      assign ent_last = (fe_ent_reg == srch_nent_reg - 4'd1);
      assign ent_a = srch_rd_data[`OGC_SENT_SEL] ? srch_a1_reg : srch_a0_reg;
      assign ent_k = ent_a + 11'd24;

      // Run s0(A) in the slot's own register, one zero bit a cycle, beside
      // code construction
      wire [`OGC_CRC24_W-1:0] slot_syn = slot_pc_pos_reg[fe_slot];
      wire syn_busy = (syn_left_reg != 8'd0);
      wire syn_feedback = slot_syn[`OGC_CRC24_W-1];
      wire [`OGC_CRC24_W-1:0] syn_step = {slot_syn[`OGC_CRC24_W-2:0], 1'b0} ^
                                         (syn_feedback ? CRC24C_POLY : {`OGC_CRC24_W{1'b0}});

      assign syn_pending = syn_busy;
      assign syn_we = ent_load || syn_busy;
      assign syn_data = ent_load ? CRC24_ONES : syn_step;

      always @(posedge clk) begin
        if (!rst_n) begin
          syn_left_reg <= 8'd0;
        end else if (fe_end || accept) begin
          syn_left_reg <= 8'd0;
        end else if (ent_load) begin
          syn_left_reg <= ent_a[7:0];
        end else if (syn_busy) begin
          syn_left_reg <= syn_left_reg - 8'd1;
        end
      end

      // Search entry: s0(A) with bit j the coefficient of x^(23 - j),
      // reversed from the register
      wire [`OGC_CRC24_W-1:0] read_syn = slot_pc_pos_reg[read_slot];
      for (syn_bit = 0; syn_bit < `OGC_CRC24_W; syn_bit = syn_bit + 1) begin : g_syn0
        assign dec_syn0[syn_bit] = read_syn[`OGC_CRC24_W-1-syn_bit];
      end

      assign dec_full  = srch_full_reg;
      assign dec_rnti  = srch_rnti_reg;
      assign dec_rmask = srch_rmask_reg;
    end else begin : g_no_search
      assign job_search = 1'b0;
      assign slot_search = {SLOTS{1'b0}};
      assign read_search = 1'b0;
      assign read_ent = 4'd0;
      assign read_last = 1'b0;
      assign srch_rd_id = {`OGC_JOB_W{1'b0}};
      assign fe_search = 1'b0;
      assign srch_rd_ent = 4'd0;
      assign ent_last = 1'b0;
      assign ent_a = {`OGC_A_W{1'b0}};
      assign ent_k = {`OGC_K_W{1'b0}};
      assign syn_pending = 1'b0;
      assign syn_we = 1'b0;
      assign syn_data = {`OGC_CRC24_W{1'b0}};
      assign dec_syn0 = {`OGC_CRC24_W{1'b0}};
      assign dec_full = 1'b0;
      assign dec_rnti = 64'd0;
      assign dec_rmask = 4'd0;

      wire unused_search = &{1'b0, dec_job_search, dec_job_full, dec_job_a1, dec_job_nent, dec_job_nrnti,
                             dec_job_rnti, srch_rd_data, verdict_rnti, verdict_early, fe_end};
    end
  endgenerate

  // Channel buffer, both slots
  ogc_ram_1r1w #(
      .DEPTH(SLOTS * `OGC_CHAN_ROWS),
      .WIDTH(`OGC_CHAN_ROW_W)
  ) u_chan_buffer (
      .clk    (clk),
      .wr_en  (chan_wr_en),
      .wr_addr({chan_wr_slot, chan_wr_row}),
      .wr_data(chan_wr_data),
      .rd_en  (chan_rd_en),
      .rd_addr({read_slot, chan_rd_row}),
      .rd_data(chan_rd_data)
  );

  // Mask RAMs, both slots
  wire mask_slot_wr = mask_wr_en && (mask_wr_target != `OGC_CC_ENC);

  ogc_ram_1r1w #(
      .DEPTH(SLOTS * `OGC_MASK_WORDS),
      .WIDTH(32)
  ) u_mask_ram (
      .clk    (clk),
      .wr_en  (mask_slot_wr),
      .wr_addr({mask_wr_target[0], mask_wr_addr}),
      .wr_data(mask_wr_data),
      .rd_en  (mask_rd_en),
      .rd_addr({read_slot, mask_rd_addr}),
      .rd_data(mask_rd_data)
  );

  // Mask-word flags, both slots
  //
  // The flags have no reset and are never cleared, because a pass reads
  // only the N / 32 words that code construction wrote for its codeword.
  reg [`OGC_MASK_FLAGS_W-1:0] slot_flags_reg[0:SLOTS-1];

  always @(posedge clk) begin
    if (mask_slot_wr) begin
      slot_flags_reg[mask_wr_target[0]][2*mask_wr_addr+:2] <= mask_wr_flags;
    end
  end

  assign mask_flags = slot_flags_reg[read_slot];

  // Dispatch to the front end or ogc_rmd
  wire front_valid;
  wire front_ready;
  wire front_rd_free;

  // Back-end completions and result writes, merged with those of ogc_rmd
  wire be_done_valid;
  wire be_done_ready;
  wire [`OGC_JOB_W-1:0] be_done_id;
  wire [`OGC_STATUS_W-1:0] be_done_status;
  wire [1:0] be_done_crc;
  wire be_done_seg;
  wire [1:0] be_done_retry;
  wire [31:0] be_done_cycles;
  wire [3:0] be_done_hits;
  wire [3:0] be_done_early;
  wire be_wr_cmd_valid;
  wire be_wr_cmd_ready;
  wire [ADDR_WIDTH-1:0] be_wr_cmd_addr;
  wire [`OGC_DMA_LEN_W-1:0] be_wr_cmd_len;
  wire be_wr_data_valid;
  wire be_wr_data_ready;
  wire [`OGC_AXI_DATA_W-1:0] be_wr_data;
  wire be_wr_data_last;
  wire be_wr_done_valid;

  // Short-code decoder
  wire rmd_start_valid;
  wire rmd_start_ready;
  wire rmd_fetching;
  wire rmd_rd_cmd_valid;
  wire rmd_rd_cmd_ready;
  wire [ADDR_WIDTH-1:0] rmd_rd_cmd_addr;
  wire [`OGC_DMA_LEN_W-1:0] rmd_rd_cmd_len;
  wire rmd_rd_data_valid;
  wire rmd_rd_data_ready;
  wire rmd_wr_cmd_valid;
  wire rmd_wr_cmd_ready;
  wire [ADDR_WIDTH-1:0] rmd_wr_cmd_addr;
  wire [`OGC_DMA_LEN_W-1:0] rmd_wr_cmd_len;
  wire rmd_wr_data_valid;
  wire rmd_wr_data_ready;
  wire [`OGC_AXI_DATA_W-1:0] rmd_wr_data;
  wire rmd_wr_data_last;
  wire rmd_wr_done_valid;
  wire rmd_done_valid;
  wire rmd_done_ready;
  wire [`OGC_JOB_W-1:0] rmd_done_id;
  wire [`OGC_STATUS_W-1:0] rmd_done_status;
  wire [`OGC_SHORT_CYC_W-1:0] rmd_done_cycles;
  wire [`OGC_SHORT_CORR_W-1:0] rmd_done_corr;
  wire [`OGC_SHORT_CORR_W-1:0] rmd_done_margin;

  // A short-code job takes no slot and no code construction. A validated
  // one has A of 11 or less, so its low four bits carry it.
  ogc_rmd #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_rmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (rmd_start_valid),
      .start_ready   (rmd_start_ready),
      .start_id      (dec_job_id),
      .start_a       (dec_job_a[`OGC_SHORT_A_W-1:0]),
      .start_qm      (dec_job_qm),
      .start_e       (dec_job_e),
      .start_scale   (dec_job_scale),
      .start_in_addr (dec_job_in_addr),
      .start_out_addr(dec_job_out_addr),
      .abort_valid   (dec_abort_valid),
      .abort_id      (dec_abort_id),
      .fetching      (rmd_fetching),
      .rd_cmd_valid  (rmd_rd_cmd_valid),
      .rd_cmd_ready  (rmd_rd_cmd_ready),
      .rd_cmd_addr   (rmd_rd_cmd_addr),
      .rd_cmd_len    (rmd_rd_cmd_len),
      .rd_data_valid (rmd_rd_data_valid),
      .rd_data_ready (rmd_rd_data_ready),
      .rd_data       (rd_data),
      .rd_data_last  (rd_data_last),
      .rd_data_err   (rd_data_err),
      .wr_cmd_valid  (rmd_wr_cmd_valid),
      .wr_cmd_ready  (rmd_wr_cmd_ready),
      .wr_cmd_addr   (rmd_wr_cmd_addr),
      .wr_cmd_len    (rmd_wr_cmd_len),
      .wr_data_valid (rmd_wr_data_valid),
      .wr_data_ready (rmd_wr_data_ready),
      .wr_data       (rmd_wr_data),
      .wr_data_last  (rmd_wr_data_last),
      .wr_done_valid (rmd_wr_done_valid),
      .wr_done_err   (wr_done_err),
      .done_valid    (rmd_done_valid),
      .done_ready    (rmd_done_ready),
      .done_id       (rmd_done_id),
      .done_status   (rmd_done_status),
      .done_cycles   (rmd_done_cycles),
      .done_corr     (rmd_done_corr),
      .done_margin   (rmd_done_margin),
      .decide_event  (short_event)
  );

  // Dispatch order on the read client, the shared result writer and the
  // completion merge
  ogc_seq_short #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_short (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_job_valid    (dec_job_valid),
      .dec_job_ready    (dec_job_ready),
      .dec_job_short    (dec_job_short),
      .front_valid      (front_valid),
      .front_ready      (front_ready),
      .front_rd_free    (front_rd_free),
      .rmd_start_valid  (rmd_start_valid),
      .rmd_start_ready  (rmd_start_ready),
      .rmd_fetching     (rmd_fetching),
      .rr_rd_cmd_valid  (rr_rd_cmd_valid),
      .rr_rd_cmd_ready  (rr_rd_cmd_ready),
      .rr_rd_cmd_addr   (rr_rd_cmd_addr),
      .rr_rd_cmd_len    (rr_rd_cmd_len),
      .rr_rd_data_valid (rr_rd_data_valid),
      .rr_rd_data_ready (rr_rd_data_ready),
      .rmd_rd_cmd_valid (rmd_rd_cmd_valid),
      .rmd_rd_cmd_ready (rmd_rd_cmd_ready),
      .rmd_rd_cmd_addr  (rmd_rd_cmd_addr),
      .rmd_rd_cmd_len   (rmd_rd_cmd_len),
      .rmd_rd_data_valid(rmd_rd_data_valid),
      .rmd_rd_data_ready(rmd_rd_data_ready),
      .rd_cmd_valid     (rd_cmd_valid),
      .rd_cmd_ready     (rd_cmd_ready),
      .rd_cmd_addr      (rd_cmd_addr),
      .rd_cmd_len       (rd_cmd_len),
      .rd_data_valid    (rd_data_valid),
      .rd_data_ready    (rd_data_ready),
      .be_wr_cmd_valid  (be_wr_cmd_valid),
      .be_wr_cmd_ready  (be_wr_cmd_ready),
      .be_wr_cmd_addr   (be_wr_cmd_addr),
      .be_wr_cmd_len    (be_wr_cmd_len),
      .be_wr_data_valid (be_wr_data_valid),
      .be_wr_data_ready (be_wr_data_ready),
      .be_wr_data       (be_wr_data),
      .be_wr_data_last  (be_wr_data_last),
      .be_wr_done_valid (be_wr_done_valid),
      .rmd_wr_cmd_valid (rmd_wr_cmd_valid),
      .rmd_wr_cmd_ready (rmd_wr_cmd_ready),
      .rmd_wr_cmd_addr  (rmd_wr_cmd_addr),
      .rmd_wr_cmd_len   (rmd_wr_cmd_len),
      .rmd_wr_data_valid(rmd_wr_data_valid),
      .rmd_wr_data_ready(rmd_wr_data_ready),
      .rmd_wr_data      (rmd_wr_data),
      .rmd_wr_data_last (rmd_wr_data_last),
      .rmd_wr_done_valid(rmd_wr_done_valid),
      .wr_cmd_valid     (wr_cmd_valid),
      .wr_cmd_ready     (wr_cmd_ready),
      .wr_cmd_addr      (wr_cmd_addr),
      .wr_cmd_len       (wr_cmd_len),
      .wr_data_valid    (wr_data_valid),
      .wr_data_ready    (wr_data_ready),
      .wr_data          (wr_data),
      .wr_data_last     (wr_data_last),
      .wr_done_valid    (wr_done_valid),
      .be_done_valid    (be_done_valid),
      .be_done_ready    (be_done_ready),
      .be_done_id       (be_done_id),
      .be_done_status   (be_done_status),
      .be_done_crc      (be_done_crc),
      .be_done_seg      (be_done_seg),
      .be_done_retry    (be_done_retry),
      .be_done_cycles   (be_done_cycles),
      .be_done_hits     (be_done_hits),
      .be_done_early    (be_done_early),
      .rmd_done_valid   (rmd_done_valid),
      .rmd_done_ready   (rmd_done_ready),
      .rmd_done_id      (rmd_done_id),
      .rmd_done_status  (rmd_done_status),
      .rmd_done_cycles  (rmd_done_cycles),
      .rmd_done_corr    (rmd_done_corr),
      .rmd_done_margin  (rmd_done_margin),
      .dec_done_valid   (dec_done_valid),
      .dec_done_ready   (dec_done_ready),
      .dec_done_id      (dec_done_id),
      .dec_done_status  (dec_done_status),
      .dec_done_crc     (dec_done_crc),
      .dec_done_seg     (dec_done_seg),
      .dec_done_retry   (dec_done_retry),
      .dec_done_cycles  (dec_done_cycles),
      .dec_done_hits    (dec_done_hits),
      .dec_done_early   (dec_done_early),
      .dec_done_corr    (dec_done_corr),
      .dec_done_margin  (dec_done_margin)
  );

  // Code construction, context check, rate recovery, second-codeword claim
  ogc_seq_front #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .ENABLE_SRCH(ENABLE_SRCH)
  ) u_front (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_job_valid   (front_valid),
      .dec_job_ready   (front_ready),
      .dec_job_e       (dec_job_e),
      .dec_job_seg     (dec_job_seg),
      .dec_job_ibil    (dec_job_ibil),
      .dec_job_scale   (dec_job_scale),
      .dec_job_comb_op (dec_job_comb_op),
      .dec_job_in_addr (dec_job_in_addr),
      .dec_job_search  (job_search),
      .dec_abort_valid (dec_abort_valid),
      .rd_free         (front_rd_free),
      .srch_waiting    (srch_waiting),
      .fe_search       (fe_search),
      .ent_last        (ent_last),
      .syn_pending     (syn_pending),
      .srch_rd_en      (srch_rd_en),
      .srch_rd_data    (srch_rd_data),
      .ent_load        (front_ent_load),
      .slot_free       ({free1, free0}),
      .slot_named      (slot_named[fe_slot]),
      .accept          (accept),
      .claim           (claim),
      .fe_slot         (fe_slot),
      .fe_cc_done      (fe_cc_done),
      .fe_filled       (fe_filled),
      .fe_skip         (fe_skip),
      .fe_end          (fe_end),
      .fe_end_status   (fe_end_status),
      .fe_spill_err    (fe_spill_err),
      .report_valid    (report_valid),
      .report_take     (report_take),
      .report_status   (report_status),
      .report_comb     (report_comb),
      .report_touched  (report_touched),
      .cc_req_valid    (cc_req_valid),
      .cc_req_ready    (cc_req_ready),
      .cc_req_target   (cc_req_target),
      .cc_req_dec      (cc_req_dec),
      .cc_req_e        (cc_req_e),
      .cc_done_valid   (cc_done_valid),
      .cc_done_rm_mode (cc_done_rm_mode),
      .rr_start_valid  (rr_start_valid),
      .rr_start_ready  (rr_start_ready),
      .rr_slot         (rr_slot),
      .rr_addr         (rr_addr),
      .rr_e            (rr_e),
      .rr_rm_mode      (rr_rm_mode),
      .rr_ibil         (rr_ibil),
      .rr_scale        (rr_scale),
      .rr_comb_op      (rr_comb_op),
      .rr_cw           (rr_cw),
      .rr_done_valid   (rr_done_valid),
      .rr_done_err     (rr_done_err),
      .rr_abort        (rr_abort),
      .comb_start_valid(comb_start_valid),
      .comb_start_ready(comb_start_ready),
      .comb_start_op   (comb_start_op),
      .comb_start_cw   (comb_start_cw),
      .comb_start_e    (comb_start_e),
      .comb_start_seg  (comb_start_seg),
      .comb_start_scale(comb_start_scale),
      .comb_check_valid(comb_check_valid),
      .comb_check_err  (comb_check_err),
      .comb_done_valid (comb_done_valid),
      .comb_done_rd_err(comb_done_rd_err),
      .comb_done_wr_err(comb_done_wr_err),
      .comb_abort      (comb_abort)
  );

  // Decode, traceback, result write, completion push
  ogc_seq_back #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .MAX_L      (MAX_L),
      .ENABLE_SRCH(ENABLE_SRCH)
  ) u_back (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_abort_valid (dec_abort_valid),
      .dec_abort_id    (dec_abort_id),
      .job_taken       (dec_job_valid && dec_job_ready),
      .job_taken_id    (dec_job_id),
      .slot_ready      ({ready1, ready0}),
      .slot0_younger   (slot_younger_reg[0]),
      .pick_slot       (pick_slot),
      .pick_skipped    (slot_state_reg[pick_slot] == SL_SKIP),
      .start           (start),
      .restart         (restart),
      .skip_go         (skip_go),
      .be_slot         (be_slot),
      .read_slot       (read_slot),
      .be_a            (slot_a_reg[be_slot]),
      .be_out_addr     (slot_out_addr_reg[be_slot]),
      .be_spill_err    (slot_spill_err_reg[be_slot]),
      .read_id         (slot_id_reg[read_slot]),
      .read_named      (slot_named[read_slot]),
      .read_status     (slot_log2n_reg[read_slot]),
      .read_adapt      (slot_adapt_reg[read_slot]),
      .read_log2l      (slot_log2l_reg[read_slot]),
      .read_seg        (slot_seg_reg[read_slot]),
      .read_cw         (slot_cw_reg[read_slot]),
      .read_comb       (slot_comb_reg[read_slot]),
      .read_ctx        (slot_ctx_reg[read_slot]),
      .read_search     (read_search),
      .read_last       (read_last),
      .read_ent        (read_ent),
      .verdict_taken   (verdict_taken),
      .be_release      (be_release),
      .report_valid    (report_valid),
      .report_take     (report_take),
      .report_id       (fe_id),
      .report_status   (report_status),
      .report_comb     (report_comb),
      .report_ctx      (fe_ctx),
      .report_touched  (report_touched),
      .dec_done_valid  (be_done_valid),
      .dec_done_ready  (be_done_ready),
      .dec_done_id     (be_done_id),
      .dec_done_status (be_done_status),
      .dec_done_crc    (be_done_crc),
      .dec_done_seg    (be_done_seg),
      .dec_done_retry  (be_done_retry),
      .dec_done_cycles (be_done_cycles),
      .dec_done_hits   (be_done_hits),
      .dec_done_early  (be_done_early),
      .comb_end_valid  (comb_end_valid),
      .comb_end_ctx    (comb_end_ctx),
      .comb_end_code   (comb_end_code),
      .dec_abort       (dec_abort),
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
      .wr_cmd_valid    (be_wr_cmd_valid),
      .wr_cmd_ready    (be_wr_cmd_ready),
      .wr_cmd_addr     (be_wr_cmd_addr),
      .wr_cmd_len      (be_wr_cmd_len),
      .wr_data_valid   (be_wr_data_valid),
      .wr_data_ready   (be_wr_data_ready),
      .wr_data         (be_wr_data),
      .wr_data_last    (be_wr_data_last),
      .wr_done_valid   (be_wr_done_valid),
      .wr_done_err     (wr_done_err),
      .dec_cycles_valid(dec_cycles_valid),
      .dec_cycles      (dec_cycles),
      .srch_ent_event  (srch_ent_event),
      .srch_early_event(srch_early_event),
      .srch_hit_event  (srch_hit_event)
  );

  assign retry_event = restart;

endmodule
