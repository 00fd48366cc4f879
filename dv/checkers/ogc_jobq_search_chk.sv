// Job queue checker for search jobs

`include "ogc_defines.vh"

module ogc_jobq_search_chk #(
    parameter ENABLE_ENC = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        dec_job_valid,
    input wire        dec_job_ready,
    input wire [ 3:0] dec_job_id,
    input wire        dec_job_seg,
    input wire        dec_job_adapt,
    input wire        dec_job_ibil,
    input wire [ 1:0] dec_job_comb_op,
    input wire        dec_job_search,
    input wire        dec_job_full,
    input wire [10:0] dec_job_a1,
    input wire [ 3:0] dec_job_nent,
    input wire [ 2:0] dec_job_nrnti,
    input wire [63:0] dec_job_rnti,
    input wire        srch_rd_en,
    input wire [ 3:0] srch_rd_id,
    input wire [ 3:0] srch_rd_ent,
    input wire [10:0] srch_rd_data,
    input wire        dec_done_valid,
    input wire        dec_done_ready,
    input wire [ 3:0] dec_done_id,
    input wire [ 1:0] dec_done_crc,
    input wire        dec_done_seg,
    input wire [ 1:0] dec_done_retry,
    input wire [ 3:0] dec_done_hits,
    input wire [ 3:0] dec_done_early,
    input wire        wr_data_valid,
    input wire [127:0] wr_data
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Searches an engine holds, with their entry counts
  reg [15:0] search_reg;
  reg [ 3:0] nent_reg[0:15];
  reg        read_held_reg;
  reg [ 3:0] read_ent_reg;
  reg [ 3:0] read_nent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      search_reg    <= 16'd0;
      read_held_reg <= 1'b0;
    end else begin
      if (dec_done_valid && dec_done_ready) search_reg[dec_done_id] <= 1'b0;
      if (dec_job_valid && dec_job_ready) begin
        search_reg[dec_job_id] <= dec_job_search;
        nent_reg[dec_job_id]   <= dec_job_nent;
      end
      read_held_reg <= srch_rd_en && search_reg[srch_rd_id] && srch_rd_ent < nent_reg[srch_rd_id];
      read_ent_reg  <= srch_rd_ent;
      read_nent_reg <= nent_reg[srch_rd_id];
    end
  end

  generate
    if (ENABLE_ENC != 0) begin : g_search
      // Search fields hold with the offer
      a_srch_job_stable :
      assert property (dec_job_valid && !dec_job_ready |=> $stable(dec_job_search) &&
                       $stable(dec_job_full) && $stable(dec_job_a1) && $stable(dec_job_nent) &&
                       $stable(dec_job_nrnti) && $stable(dec_job_rnti));

      // A search is offered with validated counts, RNTIs at and above NRNTI 0,
      // and none of the decode-only fields
      wire [3:0] rnti_nonzero = {
        dec_job_rnti[63:48] != 16'd0, dec_job_rnti[47:32] != 16'd0, dec_job_rnti[31:16] != 16'd0, 1'b0
      };
      wire [3:0] rnti_allowed = (4'd1 << dec_job_nrnti) - 4'd1;

      a_srch_job_counts :
      assert property (dec_job_valid && dec_job_search |->
                       dec_job_nent >= 4'd1 && dec_job_nent <= `OGC_SRCH_ENT_MAX &&
                       dec_job_nrnti >= 3'd1 && dec_job_nrnti <= `OGC_SRCH_RNTI_MAX &&
                       (rnti_nonzero & ~rnti_allowed) == 4'd0);
      a_srch_job_plain :
      assert property (dec_job_valid && dec_job_search |->
                       !dec_job_seg && !dec_job_adapt && !dec_job_ibil && dec_job_comb_op == 2'd0);
      a_dec_job_not_search :
      assert property (dec_job_valid && !dec_job_search |->
                       !dec_job_full && dec_job_nent == 4'd0 && dec_job_nrnti == 3'd0 && dec_job_rnti == 64'd0);

      // An entry below NENT of a held search reads back known and valid
      wire [2:0] read_alc = srch_rd_data[`OGC_SENT_ALC];
      wire [7:0] read_cce_end = {1'b0, srch_rd_data[`OGC_SENT_CCE]} + (8'd1 << read_alc);

      a_srch_read_entry :
      assert property (read_held_reg |-> !$isunknown(srch_rd_data) &&
                       read_alc <= `OGC_SRCH_ALC_MAX && read_cce_end <= `OGC_SRCH_CCES);
      a_srch_read_known :
      assert property (srch_rd_en |-> !$isunknown({srch_rd_id, srch_rd_ent}));

      // The engine gives a search its counts and no decode flags, and a decode
      // no counts
      a_srch_done_flags :
      assert property (dec_done_valid && search_reg[dec_done_id] |->
                       dec_done_crc == 2'd0 && !dec_done_seg && dec_done_retry == 2'd0);
      a_dec_done_counts :
      assert property (dec_done_valid && !search_reg[dec_done_id] |->
                       dec_done_hits == 4'd0 && dec_done_early == 4'd0);

      // Record word 3 holds HITS and EARLY, or CORR and MARGIN of a
      // short-code decode, which ogc_jobq_chk checks by job
      a_record_word3 :
      assert property (wr_data_valid && wr_data[127:96] != 32'd0 |->
                       (wr_data[127:96] & ~32'h0000_0F0F) == 32'd0 ||
                       (wr_data[127:96] & ~32'h07FF_07FF) == 32'd0);
    end else begin : g_no_search
      // Without the downlink side every search output stays 0, the engine
      // reports no counts and no record carries any, so word 3 holds only
      // CORR and MARGIN of a short-code decode
      a_srch_off_job :
      assert property (dec_job_valid |-> !dec_job_search && !dec_job_full && dec_job_a1 == 11'd0 &&
                       dec_job_nent == 4'd0 && dec_job_nrnti == 3'd0 && dec_job_rnti == 64'd0);
      a_srch_off_entry :
      assert property (srch_rd_data == 11'd0);
      a_srch_off_counts :
      assert property (dec_done_valid |-> dec_done_hits == 4'd0 && dec_done_early == 4'd0);
      a_srch_off_record :
      assert property (wr_data_valid |-> (wr_data[127:96] & ~32'h07FF_07FF) == 32'd0);
    end
  endgenerate

endmodule
