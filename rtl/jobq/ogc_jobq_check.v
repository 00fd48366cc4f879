// Descriptor validation

`include "ogc_defines.vh"

module ogc_jobq_check #(
    parameter ENABLE_ENC  = 1,
    parameter ENABLE_COMB = 1,
    parameter MAX_L       = 8
) (
    input  wire [      `OGC_OP_W-1:0] opcode,
    input  wire [                1:0] log2l,
    input  wire [                1:0] comb_op,
    input  wire [       `OGC_A_W-1:0] a,
    input  wire [       `OGC_E_W-1:0] e,
    input  wire [      `OGC_QM_W-1:0] qm,
    // Search counts, unread without the downlink side
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`OGC_SRCH_ENT_W-1:0] nent,
    input  wire [                2:0] nrnti,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       desc_valid,
    output wire                       desc_enc,
    output wire                       desc_search,
    output wire                       desc_short,
    // Search sizes A0 and A1: outside 12 to 140, and too long for AL 1
    output wire [                1:0] size_bad,
    output wire [                1:0] size_long
);

  wire is_decode = (opcode == `OGC_OP_DECODE);
  wire is_dci = (opcode == `OGC_OP_ENC_DCI);
  wire is_bch = (opcode == `OGC_OP_ENC_BCH);
  wire is_search = (opcode == `OGC_OP_SEARCH);

  // Check ranges common to every opcode
  wire e_over = (e > `OGC_E_MAX);
  wire e_zero = (e == {`OGC_E_W{1'b0}});
  wire l_over = (MAX_L < 8) && (log2l == 2'd3);

  // Decode checks, per codeword
  wire segmented;
  wire [`OGC_K_W-1:0] code_k;
  wire [1:0] code_npc;

  ogc_uci_code u_code (
      .a  (a),
      .e  (e),
      .seg(segmented),
      .k  (code_k),
      .npc(code_npc)
  );

  wire [`OGC_E_W:0] k_npc = {4'd0, code_k} + {13'd0, code_npc};
  wire [`OGC_E_W:0] e_code = segmented ? {2'd0, e[`OGC_E_W-1:1]} : {1'b0, e};
  wire k_over_e = (k_npc > e_code);
  wire comb_bad = (comb_op == 2'd3) || (comb_op != `OGC_COMB_NONE && ENABLE_COMB == 0);
  wire polar_ok = (a >= `OGC_DEC_A_MIN) && (a <= `OGC_DEC_A_MAX) && !e_zero && !e_over &&
      !l_over && !comb_bad && !k_over_e;

  // Short-code checks. L, IBIL, LEAF, ADAPT and the context are ignored, and
  // Qm matters only for A of 1 or 2.
  wire is_short = (a != {`OGC_A_W{1'b0}}) && (a < `OGC_DEC_A_MIN);
  wire qm_ok = (qm == 4'd1) || (qm == 4'd2) || (qm == 4'd4) || (qm == 4'd6) || (qm == 4'd8);
  wire qm_bad = (a <= 11'd2) && !qm_ok;
  wire short_ok = ({3'd0, a} <= e) && !e_over && (comb_op == `OGC_COMB_NONE) && !qm_bad;
  wire decode_ok = is_short ? short_ok : polar_ok;

  // Encode checks
  wire [`OGC_E_W:0] dci_e_min = {4'd0, a} + 15'd24;
  wire dci_ok = (a >= `OGC_DCI_A_MIN) && (a <= `OGC_DCI_A_MAX) && ({1'b0, e} >= dci_e_min) && !e_over;
  wire bch_ok = (a == `OGC_BCH_A) && (e >= 56) && !e_over;
  wire enc_ok = (ENABLE_ENC != 0) && ((is_dci && dci_ok) || (is_bch && bch_ok));

  // Search checks, built only with the downlink side. A search fetched
  // without it is invalid whatever it holds.
  wire search_ok;

  generate
    if (ENABLE_ENC != 0) begin : g_search
      // Check word 0. The entries follow two beats later.
      wire nent_ok = (nent != {`OGC_SRCH_ENT_W{1'b0}}) && (nent <= `OGC_SRCH_ENT_MAX);
      wire nrnti_ok = (nrnti != 3'd0) && (nrnti <= `OGC_SRCH_RNTI_MAX);

      assign search_ok = nent_ok && nrnti_ok && !l_over;

      // Rate the two DCI sizes for the entry checks. A size within 12 to 140
      // fits E = 108 AL from AL 2 on, so only AL 1 has a length limit.
      wire [`OGC_A_W-1:0] size_a1 = e[`OGC_A_W-1:0];
      localparam [`OGC_A_W-1:0] AL1_A_MAX = `OGC_SRCH_CCE_LLRS - `OGC_CRC24_W;

      assign size_bad[0]  = (a < `OGC_DCI_A_MIN) || (a > `OGC_DCI_A_MAX);
      assign size_bad[1]  = (size_a1 < `OGC_DCI_A_MIN) || (size_a1 > `OGC_DCI_A_MAX);
      assign size_long[0] = (a > AL1_A_MAX);
      assign size_long[1] = (size_a1 > AL1_A_MAX);
    end else begin : g_no_search
      assign search_ok = 1'b0;
      assign size_bad  = 2'd0;
      assign size_long = 2'd0;
    end
  endgenerate

  assign desc_valid = (is_decode && decode_ok) || enc_ok || (is_search && search_ok);
  assign desc_enc = is_dci || is_bch;
  assign desc_search = (ENABLE_ENC != 0) && is_search;
  assign desc_short = is_decode && is_short;

endmodule
