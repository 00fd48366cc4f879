// Sequencer front end

`include "ogc_defines.vh"

module ogc_seq_front #(
    parameter ADDR_WIDTH  = 40,
    parameter ENABLE_SRCH = 1
) (
    input wire clk,
    input wire rst_n,

    // Decode jobs from the job queues
    input  wire                  dec_job_valid,
    output wire                  dec_job_ready,
    input  wire [  `OGC_E_W-1:0] dec_job_e,
    input  wire                  dec_job_seg,
    input  wire                  dec_job_ibil,
    input  wire [           2:0] dec_job_scale,
    input  wire [           1:0] dec_job_comb_op,
    input  wire [ADDR_WIDTH-1:0] dec_job_in_addr,
    input  wire                  dec_job_search,
    input  wire                  dec_abort_valid,

    // No codeword reads or waits to read, so a short-code job may take the
    // read client
    output wire rd_free,

    // Search entries, read from the job queues one at a time
    input  wire                   srch_waiting,
    input  wire                   fe_search,
    input  wire                   ent_last,
    input  wire                   syn_pending,
    output wire                   srch_rd_en,
    input  wire [`OGC_SENT_W-1:0] srch_rd_data,
    output wire                   ent_load,

    // Slot table. The slot in the front end stays claimed until the codeword
    // leaves the front end, so its job ID, context and abort match are read
    // from its record.
    input  wire [              1:0] slot_free,
    input  wire                     slot_named,
    output wire                     accept,
    output wire                     claim,
    output wire                     fe_slot,
    output wire                     fe_cc_done,
    output wire                     fe_filled,
    output wire                     fe_skip,
    output reg                      fe_end,
    output reg  [`OGC_STATUS_W-1:0] fe_end_status,
    output wire                     fe_spill_err,

    // Job that ended in the front end, reported through the back end
    output wire                     report_valid,
    input  wire                     report_take,
    output wire [`OGC_STATUS_W-1:0] report_status,
    output wire                     report_comb,
    output wire                     report_touched,

    // Code construction, requester port 0
    output wire                cc_req_valid,
    input  wire                cc_req_ready,
    output wire [         1:0] cc_req_target,
    output wire                cc_req_dec,
    output wire [`OGC_E_W-1:0] cc_req_e,
    input  wire                cc_done_valid,
    input  wire [         1:0] cc_done_rm_mode,

    // Rate recovery
    output wire                  rr_start_valid,
    input  wire                  rr_start_ready,
    output wire                  rr_slot,
    output wire [ADDR_WIDTH-1:0] rr_addr,
    output wire [  `OGC_E_W-1:0] rr_e,
    output wire [           1:0] rr_rm_mode,
    output wire                  rr_ibil,
    output wire [           2:0] rr_scale,
    output wire [           1:0] rr_comb_op,
    output wire                  rr_cw,
    input  wire                  rr_done_valid,
    input  wire                  rr_done_err,
    output wire                  rr_abort,

    // Combining store
    output wire                comb_start_valid,
    input  wire                comb_start_ready,
    output wire [         1:0] comb_start_op,
    output wire                comb_start_cw,
    output wire [`OGC_E_W-1:0] comb_start_e,
    output wire                comb_start_seg,
    output wire [         2:0] comb_start_scale,
    input  wire                comb_check_valid,
    input  wire                comb_check_err,
    input  wire                comb_done_valid,
    input  wire                comb_done_rd_err,
    input  wire                comb_done_wr_err,
    output wire                comb_abort
);

  // Front-end states
  localparam [3:0] FE_IDLE = 4'd0;
  localparam [3:0] FE_CC_REQ = 4'd1;
  localparam [3:0] FE_CC_WAIT = 4'd2;
  localparam [3:0] FE_CB_REQ = 4'd3;
  localparam [3:0] FE_CB_WAIT = 4'd4;
  localparam [3:0] FE_RR_REQ = 4'd5;
  localparam [3:0] FE_RR_WAIT = 4'd6;
  localparam [3:0] FE_CLAIM = 4'd7;
  localparam [3:0] FE_REPORT = 4'd8;
  localparam [3:0] FE_ENT_RD = 4'd9;
  localparam [3:0] FE_ENT_DATA = 4'd10;

  // Codeword in the front end
  reg  [              3:0] fe_state_reg;
  reg                      fe_slot_reg;
  reg                      fe_cw_reg;
  reg                      fe_seg_reg;
  reg                      fe_abort_reg;
  reg                      fe_touched_reg;
  reg                      fe_rr_pending_reg;
  reg                      fe_cb_pending_reg;
  reg                      fe_rr_abort_sent_reg;
  reg                      fe_cb_abort_sent_reg;
  reg                      fe_spill_err_reg;
  reg  [`OGC_STATUS_W-1:0] fe_status_reg;
  reg  [     `OGC_E_W-1:0] fe_e_reg;
  reg                      fe_ibil_reg;
  reg  [              2:0] fe_scale_reg;
  reg  [              1:0] fe_comb_op_reg;
  reg  [   ADDR_WIDTH-1:0] fe_in_addr_reg;
  reg  [              1:0] fe_rm_mode_reg;

  wire                     free_slot = slot_free[0] ? 1'b0 : 1'b1;
  wire                     any_free = slot_free[0] || slot_free[1];

  // Search inputs, cut here too without the search, because synthesis
  // keeps the parts apart
  wire                     job_search = (ENABLE_SRCH != 0) && dec_job_search;
  wire                     entry_mode = (ENABLE_SRCH != 0) && fe_search;
  wire                     entry_more = entry_mode && !ent_last;
  wire                     syn_busy = (ENABLE_SRCH != 0) && syn_pending;
  wire [     `OGC_E_W-1:0] ent_e;

  // Accept a job when the front end is idle and a slot is free. A search
  // also waits while an entry of the previous search is still to start,
  // because the search fields are kept once.
  assign dec_job_ready = (fe_state_reg == FE_IDLE) && any_free && !(job_search && srch_waiting);
  assign rd_free = (fe_state_reg == FE_IDLE) || (fe_state_reg == FE_REPORT);
  assign accept = dec_job_valid && dec_job_ready;
  assign claim = (fe_state_reg == FE_CLAIM) && any_free;

  // Abort of the codeword in the front end
  //
  // A matching abort is kept until the codeword ends. Code construction and
  // the context check run to their answer first, and rate recovery and the
  // combining store are stopped together and drained before the job reports.
  wire abort_fe = dec_abort_valid && (fe_state_reg != FE_IDLE) && (fe_state_reg != FE_REPORT) &&
                   slot_named;
  wire fe_aborting = fe_abort_reg || abort_fe;
  wire fe_waiting = (fe_state_reg == FE_RR_WAIT);
  wire rr_err_now = rr_done_valid && rr_done_err;
  wire cb_err_now = comb_done_valid && comb_done_rd_err;
  wire fe_stop = fe_aborting || (fe_status_reg != `OGC_ST_OK) || rr_err_now || cb_err_now;
  wire fe_rr_left = fe_rr_pending_reg && !rr_done_valid;
  wire fe_cb_left = fe_cb_pending_reg && !comb_done_valid;

  assign rr_abort   = fe_waiting && fe_stop && fe_rr_left && !fe_rr_abort_sent_reg;
  assign comb_abort = fe_waiting && fe_stop && fe_cb_left && !fe_cb_abort_sent_reg;

  // Status and end of the codeword
  wire [`OGC_STATUS_W-1:0] fe_status_now = fe_aborting ? `OGC_ST_ABORTED :
                                        (fe_status_reg != `OGC_ST_OK) ? fe_status_reg :
                                        (rr_err_now || cb_err_now) ? `OGC_ST_READ_ERR : `OGC_ST_OK;
  wire fe_settled = fe_waiting && !fe_rr_left && !fe_cb_left && !syn_busy;

  assign fe_filled = fe_settled && (fe_status_now == `OGC_ST_OK);

  // A failed first codeword reports the job from here at once. A failed
  // second codeword marks its slot, and the back end reports it in order.
  always @(*) begin
    fe_end        = 1'b0;
    fe_end_status = `OGC_ST_ABORTED;
    case (fe_state_reg)
      FE_CC_WAIT: fe_end = cc_done_valid && fe_aborting;
      FE_CB_REQ:  fe_end = fe_aborting;
      FE_CB_WAIT: begin
        fe_end        = comb_check_valid && comb_check_err;
        fe_end_status = `OGC_ST_COMB_ERR;
      end
      FE_RR_WAIT: begin
        fe_end        = fe_settled && (fe_status_now != `OGC_ST_OK);
        fe_end_status = fe_status_now;
      end
      default:    fe_end = 1'b0;
    endcase
  end

  assign fe_skip = fe_end && fe_cw_reg;

  // Code construction, context check, rate recovery, second-codeword claim
  always @(posedge clk) begin
    if (!rst_n) begin
      fe_state_reg         <= FE_IDLE;
      fe_slot_reg          <= 1'b0;
      fe_cw_reg            <= 1'b0;
      fe_abort_reg         <= 1'b0;
      fe_touched_reg       <= 1'b0;
      fe_rr_pending_reg    <= 1'b0;
      fe_cb_pending_reg    <= 1'b0;
      fe_rr_abort_sent_reg <= 1'b0;
      fe_cb_abort_sent_reg <= 1'b0;
      fe_status_reg        <= `OGC_ST_OK;
      fe_spill_err_reg     <= 1'b0;
    end else begin
      if (abort_fe) begin
        fe_abort_reg <= 1'b1;
      end

      // Clear the pending flags here too, because the done pulse that
      // settles a stopped codeword comes in this cycle and the state case
      // below does not run. A flag left set would hold the next codeword.
      if (fe_end) begin
        fe_status_reg     <= fe_end_status;
        fe_state_reg      <= fe_cw_reg ? FE_IDLE : FE_REPORT;
        fe_rr_pending_reg <= 1'b0;
        fe_cb_pending_reg <= 1'b0;
      end else begin
        case (fe_state_reg)
          FE_IDLE: begin
            fe_abort_reg   <= 1'b0;
            fe_touched_reg <= 1'b0;
            fe_status_reg  <= `OGC_ST_OK;
            if (accept) begin
              fe_slot_reg  <= free_slot;
              fe_cw_reg    <= 1'b0;
              fe_state_reg <= job_search ? FE_ENT_RD : FE_CC_REQ;
            end
          end
          FE_CC_REQ: begin
            if (cc_req_ready) begin
              fe_state_reg <= FE_CC_WAIT;
            end
          end
          FE_CC_WAIT: begin
            if (cc_done_valid) begin
              fe_state_reg <= (fe_comb_op_reg != `OGC_COMB_NONE) ? FE_CB_REQ : FE_RR_REQ;
            end
          end
          FE_CB_REQ: begin
            if (comb_start_ready) begin
              fe_state_reg <= FE_CB_WAIT;
            end
          end
          FE_CB_WAIT: begin
            if (comb_check_valid) begin
              fe_touched_reg    <= 1'b1;
              fe_cb_pending_reg <= 1'b1;
              fe_state_reg      <= FE_RR_REQ;
            end
          end
          FE_RR_REQ: begin
            fe_rr_abort_sent_reg <= 1'b0;
            fe_cb_abort_sent_reg <= 1'b0;
            fe_spill_err_reg     <= 1'b0;
            if (fe_aborting) begin
              fe_state_reg <= FE_RR_WAIT;
            end else if (rr_start_ready) begin
              fe_rr_pending_reg <= 1'b1;
              fe_state_reg      <= FE_RR_WAIT;
            end
          end
          FE_RR_WAIT: begin
            if (rr_abort) begin
              fe_rr_abort_sent_reg <= 1'b1;
            end
            if (comb_abort) begin
              fe_cb_abort_sent_reg <= 1'b1;
            end
            if (rr_done_valid) begin
              fe_rr_pending_reg <= 1'b0;
            end
            if (comb_done_valid) begin
              fe_cb_pending_reg <= 1'b0;
              fe_spill_err_reg  <= comb_done_wr_err;
            end
            fe_status_reg <= fe_status_now;
            if (fe_filled) begin
              fe_state_reg <= ((fe_seg_reg && !fe_cw_reg) || entry_more) ? FE_CLAIM : FE_IDLE;
            end
          end
          FE_CLAIM: begin
            if (claim) begin
              fe_slot_reg  <= free_slot;
              fe_cw_reg    <= 1'b1;
              fe_state_reg <= entry_mode ? FE_ENT_RD : FE_CC_REQ;
            end
          end
          FE_ENT_RD: begin
            fe_state_reg <= FE_ENT_DATA;
          end
          FE_ENT_DATA: begin
            fe_state_reg <= FE_CC_REQ;
          end
          default: begin
            if (report_take) begin
              fe_state_reg <= FE_IDLE;
            end
          end
        endcase
      end
    end
  end

  // Descriptor fields, and the second codeword's LLRs read on from E_r
  wire [`OGC_E_W-1:0] fe_cw_e = fe_seg_reg ? {1'b0, fe_e_reg[`OGC_E_W-1:1]} : fe_e_reg;

  always @(posedge clk) begin
    if (accept) begin
      fe_seg_reg     <= dec_job_seg;
      fe_e_reg       <= dec_job_e;
      fe_ibil_reg    <= dec_job_ibil;
      fe_scale_reg   <= dec_job_scale;
      fe_comb_op_reg <= dec_job_comb_op;
      fe_in_addr_reg <= dec_job_in_addr;
    end else if (claim && !entry_mode) begin
      fe_in_addr_reg <= fe_in_addr_reg + {{(ADDR_WIDTH - `OGC_E_W) {1'b0}}, fe_cw_e};
    end

    // Entry's E
    if (ent_load) begin
      fe_e_reg <= ent_e;
    end

    if (fe_cc_done) begin
      fe_rm_mode_reg <= cc_done_rm_mode;
    end
  end

  // Search entry reads and the entry's E and LLR offset
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      reg  [13:0] fe_offset_reg;

      wire [ 6:0] ent_cce = srch_rd_data[`OGC_SENT_CCE];
      wire [ 2:0] ent_alc = srch_rd_data[`OGC_SENT_ALC];

      // The size select is read in ogc_seq
      wire        unused_select = srch_rd_data[`OGC_SENT_SEL];

      // Entry's LLR offset, 108 = 64 + 32 + 8 + 4 LLRs per CCE
      always @(posedge clk) begin
        if (accept) begin
          fe_offset_reg <= 14'd0;
        end else if (ent_load) begin
          fe_offset_reg <= {1'b0, ent_cce, 6'd0} + {2'b00, ent_cce, 5'd0} + {4'd0, ent_cce, 3'd0} +
                           {5'd0, ent_cce, 2'd0};
        end
      end

      assign ent_e      = {{(`OGC_E_W - 7) {1'b0}}, 7'd108} << ent_alc;
      assign rr_addr    = fe_in_addr_reg + {{(ADDR_WIDTH - 14) {1'b0}}, fe_offset_reg};
      assign srch_rd_en = (fe_state_reg == FE_ENT_RD);
      assign ent_load   = (fe_state_reg == FE_ENT_DATA);
    end else begin : g_no_search
      assign ent_e      = {`OGC_E_W{1'b0}};
      assign rr_addr    = fe_in_addr_reg;
      assign srch_rd_en = 1'b0;
      assign ent_load   = 1'b0;

      wire unused_search = &{1'b0, srch_waiting, srch_rd_data};
    end
  endgenerate

  // Slot table updates
  assign fe_slot          = fe_slot_reg;
  assign fe_cc_done       = (fe_state_reg == FE_CC_WAIT) && cc_done_valid;

  // A spill write error lets the codeword decode, and the job ends WRITE_ERR
  assign fe_spill_err     = fe_spill_err_reg || (comb_done_valid && comb_done_wr_err);

  // Report
  assign report_valid     = (fe_state_reg == FE_REPORT);
  assign report_status    = fe_status_reg;
  assign report_comb      = (fe_comb_op_reg != `OGC_COMB_NONE);
  assign report_touched   = fe_touched_reg;

  // Code construction
  assign cc_req_valid     = (fe_state_reg == FE_CC_REQ);
  assign cc_req_target    = fe_slot_reg ? `OGC_CC_SLOT1 : `OGC_CC_SLOT0;
  assign cc_req_dec       = !entry_mode;
  assign cc_req_e         = fe_cw_e;

  // Combining store
  assign comb_start_valid = (fe_state_reg == FE_CB_REQ) && !fe_aborting;
  assign comb_start_op    = fe_comb_op_reg;
  assign comb_start_cw    = fe_cw_reg;
  assign comb_start_e     = fe_e_reg;
  assign comb_start_seg   = fe_seg_reg;
  assign comb_start_scale = fe_scale_reg;

  // Rate recovery
  assign rr_start_valid   = (fe_state_reg == FE_RR_REQ) && !fe_aborting;
  assign rr_slot          = fe_slot_reg;
  assign rr_e             = fe_cw_e;
  assign rr_rm_mode       = fe_rm_mode_reg;
  assign rr_ibil          = fe_ibil_reg;
  assign rr_scale         = fe_scale_reg;
  assign rr_comb_op       = fe_comb_op_reg;
  assign rr_cw            = fe_cw_reg;

endmodule
