// Job queue cover points

`include "ogc_defines.vh"

module ogc_cover_jobq #(
    parameter ADDR_WIDTH  = 40,
    parameter ENABLE_ENC  = 1,
    parameter ENABLE_COMB = 1,
    parameter MAX_L       = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [             15:0] ring_log2size,
    input wire [             31:0] ring_prod,
    input wire [              3:0] ring_enable,
    input wire                     abort_req_valid,
    input wire [             31:0] ring_cons,
    input wire                     fetch_err_event,
    input wire                     rd_data_valid,
    input wire                     rd_data_ready,
    input wire [            127:0] rd_data,
    input wire                     dec_job_valid,
    input wire                     dec_job_ready,
    input wire [              3:0] dec_job_id,
    input wire [ `OGC_E_W-1:0]     dec_job_e,
    input wire [ADDR_WIDTH-1:0]    dec_job_in_addr,
    input wire [ADDR_WIDTH-1:0]    dec_job_out_addr,
    input wire                     dec_done_valid,
    input wire                     dec_done_ready,
    input wire [              3:0] dec_done_id,
    input wire [              3:0] dec_done_status,
    input wire                     enc_job_valid,
    input wire                     enc_job_ready,
    input wire                     enc_job_bch,
    input wire [             15:0] enc_job_rnti,
    input wire [ADDR_WIDTH-1:0]    enc_job_in_addr,
    input wire [ADDR_WIDTH-1:0]    enc_job_out_addr,
    input wire                     enc_done_valid,
    input wire                     enc_done_ready,
    input wire [              3:0] enc_done_id,
    input wire [              3:0] enc_done_status,
    input wire [              1:0] desc_beat,
    input wire                     k_over_e,
    input wire [             31:0] entry_state,
    input wire [             31:0] entry_ring,
    input wire [             15:0] entry_enc,
    input wire                     dec_blocked,
    input wire                     bits_ready,
    input wire                     bits_set_en,
    input wire [              9:0] bits_set_addr,
    input wire                     bits_clear_en,
    input wire [              9:0] bits_clear_addr,
    // Search checks: word 0 with the first beat, entries with beats 2 and 3
    input wire                     check_search,
    input wire                     commit,
    input wire                     desc_last,
    input wire                     search_bad,
    input wire [             15:0] entry_invalid_reg,
    input wire [              3:0] desc_id_reg
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_ACTIVE = 2'd1;

  // Descriptor fields of the first beat
  wire desc_first = rd_data_valid && rd_data_ready && desc_beat == 2'd0;
  wire [3:0] opcode = rd_data[`OGC_D0_OPCODE];
  wire [1:0] log2l = rd_data[`OGC_D0_LOG2L];
  wire [1:0] comb_op = rd_data[`OGC_D0_COMB_OP];
  wire [`OGC_A_W-1:0] a = rd_data[64+:`OGC_A_W];
  wire [`OGC_E_W-1:0] e = rd_data[64+16+:`OGC_E_W];
  wire is_decode = opcode == `OGC_OP_DECODE;
  wire is_dci = opcode == `OGC_OP_ENC_DCI;
  wire is_bch = opcode == `OGC_OP_ENC_BCH;
  wire is_enc = is_dci || is_bch;

  // Each validation rule broken
  cp_val_opcode: cover property (desc_first && !is_decode && !is_enc);
  cp_val_e_zero: cover property (desc_first && (is_decode || is_enc) && e == 0);
  cp_val_e_over: cover property (desc_first && (is_decode || is_enc) && e > `OGC_E_MAX);
  cp_val_dec_a_low: cover property (desc_first && is_decode && a < `OGC_DEC_A_MIN);
  cp_val_dec_a_high: cover property (desc_first && is_decode && a > `OGC_DEC_A_MAX);
  cp_val_dec_list: cover property (desc_first && is_decode && MAX_L < 8 && log2l == 2'd3);
  cp_val_comb_op: cover property (desc_first && is_decode && comb_op == 2'd3);
  cp_val_comb_missing: cover property (desc_first && is_decode && ENABLE_COMB == 0 &&
                                       (comb_op == `OGC_COMB_FIRST || comb_op == `OGC_COMB_ACC));
  cp_val_k_over_e: cover property (desc_first && is_decode && a >= `OGC_DEC_A_MIN &&
                                   a <= `OGC_DEC_A_MAX && e != 0 && k_over_e);
  cp_val_dci_a: cover property (desc_first && is_dci && (a < `OGC_DCI_A_MIN || a > `OGC_DCI_A_MAX));
  cp_val_dci_e: cover property (desc_first && is_dci && a >= `OGC_DCI_A_MIN && a <= `OGC_DCI_A_MAX &&
                                {1'b0, e} < {4'd0, a} + 15'd24);
  cp_val_bch_a: cover property (desc_first && is_bch && a != `OGC_BCH_A);
  cp_val_bch_e: cover property (desc_first && is_bch && a == `OGC_BCH_A && e < 56);
  cp_val_enc_missing: cover property (desc_first && is_enc && ENABLE_ENC == 0);

  // Errors by job kind
  wire dec_done_fire = dec_done_valid && dec_done_ready;
  wire enc_done_fire = enc_done_valid && enc_done_ready;
  cp_err_fetch: cover property (fetch_err_event);
  cp_err_dec_read: cover property (dec_done_fire && dec_done_status == `OGC_ST_READ_ERR);
  cp_err_dec_write: cover property (dec_done_fire && dec_done_status == `OGC_ST_WRITE_ERR);
  cp_err_enc_read: cover property (enc_done_fire && enc_done_status == `OGC_ST_READ_ERR);
  cp_err_enc_write: cover property (enc_done_fire && enc_done_status == `OGC_ST_WRITE_ERR);

  // Encodes
  wire enc_take = enc_job_valid && enc_job_ready;
  wire dec_take = dec_job_valid && dec_job_ready;
  cp_enc_dci_rnti: cover property (enc_take && !enc_job_bch && enc_job_rnti != 16'd0);
  cp_enc_bch: cover property (enc_take && enc_job_bch);

  // Buffer offsets and the longest input
  covergroup cg_dma_offsets with function sample (bit [3:0] in_offset, bit [3:0] out_offset);
    cp_dma_in_offset: coverpoint in_offset {bins offset[] = {[0 : 15]};}
    cp_dma_out_offset: coverpoint out_offset {bins offset[] = {[0 : 15]};}
  endgroup

  cg_dma_offsets cg_dma_offsets_inst = new;

  always @(posedge clk) begin
    if (rst_n && dec_take) cg_dma_offsets_inst.sample(dec_job_in_addr[3:0], dec_job_out_addr[3:0]);
    if (rst_n && enc_take) cg_dma_offsets_inst.sample(enc_job_in_addr[3:0], enc_job_out_addr[3:0]);
  end

  cp_dma_e8192: cover property (dec_take && dec_job_e == `OGC_E_MAX);

  // Order of fetch of every table entry
  reg [1:0] state_prev_reg[0:15];
  reg [7:0] order_reg[0:15];
  reg [7:0] order_next_reg;
  integer job, other;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_next_reg <= 8'd0;
      for (job = 0; job < 16; job = job + 1) state_prev_reg[job] <= ST_FREE;
    end else begin
      for (job = 0; job < 16; job = job + 1) begin
        state_prev_reg[job] <= entry_state[2*job+:2];
        if (entry_state[2*job+:2] == ST_ACTIVE && state_prev_reg[job] == ST_FREE) begin
          order_reg[job] <= order_next_reg;
          order_next_reg <= order_next_reg + 8'd1;
        end
      end
    end
  end

  function automatic bit older(input [3:0] first, input [3:0] second);
    reg [7:0] distance;
    distance = order_reg[second] - order_reg[first];
    older = distance != 8'd0 && !distance[7];
  endfunction

  // A job finishing while an older job of its ring still runs, a decode
  // taken beside encodes of another ring and behind an encode of its own
  reg done_early;
  reg dec_beside_enc;
  reg dec_behind_enc;
  reg [3:0] done_id;
  always @(*) begin
    done_early     = 1'b0;
    dec_beside_enc = 1'b0;
    dec_behind_enc = 1'b0;
    done_id        = dec_done_fire ? dec_done_id : enc_done_id;
    for (other = 0; other < 16; other = other + 1) begin
      if (entry_state[2*other+:2] == ST_ACTIVE && other != done_id &&
          entry_ring[2*other+:2] == entry_ring[2*done_id+:2] && older(other[3:0], done_id))
        done_early = 1'b1;
      if (entry_state[2*other+:2] == ST_ACTIVE && entry_enc[other]) begin
        if (entry_ring[2*other+:2] != entry_ring[2*dec_job_id+:2]) dec_beside_enc = 1'b1;
        else if (older(other[3:0], dec_job_id)) dec_behind_enc = 1'b1;
      end
    end
  end

  cp_jobq_done_out_of_order: cover property ((dec_done_fire || enc_done_fire) && done_early);
  cp_load_dec_beside_enc: cover property (dec_take && dec_beside_enc);
  cp_load_dec_behind_enc: cover property (dec_take && dec_behind_enc);

  // A ring disabled while its jobs are in the table
  reg [3:0] ring_busy;
  always @(*) begin
    ring_busy = 4'd0;
    for (job = 0; job < 16; job = job + 1)
      if (entry_state[2*job+:2] != ST_FREE) ring_busy[entry_ring[2*job+:2]] = 1'b1;
  end

  cp_ring_disable_busy: cover property (|($past(ring_enable) & ~ring_enable & ring_busy));

  // Combining job held on a busy context
  cp_comb_wait_busy: cover property (dec_blocked);

  // Abort requests and doorbells during the clear sweep after reset
  cp_queue_abort_in_sweep: cover property (abort_req_valid && !bits_ready);
  cp_queue_doorbell_in_sweep: cover property (!bits_ready && ring_prod != $past(ring_prod));

  // Abort bits set when a reset begins. The shadow starts at the first
  // reset, so the random start state cannot hit it.
  bit [1023:0] bits_shadow = '0;
  bit rst_prev = 1'b0;
  always @(posedge clk) begin
    rst_prev <= rst_n;
    if (!rst_n) bits_shadow <= '0;
    else begin
      if (bits_clear_en) bits_shadow[bits_clear_addr] <= 1'b0;
      if (bits_set_en) bits_shadow[bits_set_addr] <= 1'b1;
    end
  end

  cp_queue_bits_across_reset: cover property (disable iff (1'b0) !rst_n && rst_prev && |bits_shadow);

  // Abort of one index beside the fetch of its neighbour in one word
  reg [9:0] last_addr_reg;
  reg       last_set_reg;
  reg [1:0] last_age_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      last_age_reg <= 2'd3;
    end else if (bits_set_en || bits_clear_en) begin
      last_addr_reg <= bits_set_en ? bits_set_addr : bits_clear_addr;
      last_set_reg  <= bits_set_en;
      last_age_reg  <= 2'd0;
    end else if (last_age_reg != 2'd3) begin
      last_age_reg <= last_age_reg + 2'd1;
    end
  end

  wire       bits_op = bits_set_en || bits_clear_en;
  wire [9:0] op_addr = bits_set_en ? bits_set_addr : bits_clear_addr;
  wire [9:0] addr_gap = op_addr - last_addr_reg;
  wire beside = rst_n && bits_op && last_age_reg != 2'd3 && bits_set_en != last_set_reg &&
                op_addr[9:5] == last_addr_reg[9:5] && (addr_gap == 10'd1 || addr_gap == 10'h3FF);

  covergroup cg_queue_beside @(posedge clk iff beside);
    cp_queue_abort_beside_fetch: coverpoint ring_log2size[4*op_addr[9:8]+:4] {
      bins ring64 = {6}; bins ring256 = {8};
    }
  endgroup

  cg_queue_beside cg_queue_beside_inst = new;

  // Indices reused after the ring wraps
  reg [31:0] cons_prev_reg;
  reg [ 3:0] cons_wrap;
  integer ring;
  always @(posedge clk) cons_prev_reg <= ring_cons;
  always @(*) begin
    for (ring = 0; ring < 4; ring = ring + 1)
      cons_wrap[ring] = ring_cons[8*ring+:8] == 8'd0 && cons_prev_reg[8*ring+:8] != 8'd0;
  end

  cp_queue_ring_wrap: cover property (|cons_wrap);

  // Each INVALID rule of a search descriptor, and entries beyond NENT and
  // sizes that no entry selects, which pass. The entry rules are worked out
  // here from the descriptor beats. Without the downlink side an opcode 4
  // descriptor is invalid whatever it holds, and only that is covered.
  wire [`OGC_SRCH_ENT_W-1:0] first_nent = rd_data[`OGC_D0_NENT];
  wire [2:0] first_nrnti = rd_data[`OGC_D0_NRNTI];

  generate
    if (ENABLE_ENC != 0) begin : g_search
      localparam [`OGC_A_W-1:0] AL1_A_MAX = `OGC_SRCH_CCE_LLRS - `OGC_CRC24_W;

      // Hold the word 0 fields and rate both sizes
      reg srch_reg;
      reg [`OGC_SRCH_ENT_W-1:0] nent_reg;
      reg [1:0] size_bad_reg;
      reg [1:0] size_long_reg;
      wire [`OGC_A_W-1:0] size_a0 = rd_data[64+:`OGC_A_W];
      wire [`OGC_A_W-1:0] size_a1 = rd_data[64+16+:`OGC_A_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          srch_reg <= 1'b0;
        end else if (desc_first) begin
          srch_reg <= check_search;
          nent_reg <= first_nent;
          size_bad_reg <= {size_a1 < `OGC_DCI_A_MIN || size_a1 > `OGC_DCI_A_MAX,
                           size_a0 < `OGC_DCI_A_MIN || size_a0 > `OGC_DCI_A_MAX};
          size_long_reg <= {size_a1 > AL1_A_MAX, size_a0 > AL1_A_MAX};
        end
      end

      // Rate the eight entries of beats 2 and 3
      wire srch_first = desc_first && check_search;
      wire srch_entries = srch_reg && (commit || desc_last);
      wire srch_last = srch_reg && desc_last;
      wire srch_job_invalid = entry_invalid_reg[desc_id_reg] || search_bad;
      reg [7:0] srch_used;
      reg [7:0] srch_alc_over;
      reg [7:0] srch_cce_over;
      reg [7:0] srch_size_bad;
      reg [7:0] srch_size_long;
      integer lane;

      always @(*) begin
        for (lane = 0; lane < 8; lane = lane + 1) begin
          srch_used[lane] = {desc_last, lane[2:0]} < nent_reg;
          srch_alc_over[lane] = rd_data[16*lane+8+:3] > `OGC_SRCH_ALC_MAX;
          srch_cce_over[lane] = {1'b0, rd_data[16*lane+:7]} + (8'd1 << rd_data[16*lane+8+:3]) >
              `OGC_SRCH_CCES;
          srch_size_bad[lane] = size_bad_reg[rd_data[16*lane+12]];
          srch_size_long[lane] = rd_data[16*lane+8+:3] == 3'd0 && size_long_reg[rd_data[16*lane+12]];
        end
      end

      wire [7:0] srch_fails = srch_alc_over | srch_cce_over | srch_size_bad | srch_size_long;

      cp_val_srch_nent_zero: cover property (srch_first && first_nent == 4'd0);
      cp_val_srch_nent_over: cover property (srch_first && first_nent > `OGC_SRCH_ENT_MAX);
      cp_val_srch_nrnti_zero: cover property (srch_first && first_nrnti == 3'd0);
      cp_val_srch_nrnti_over: cover property (srch_first && first_nrnti > `OGC_SRCH_RNTI_MAX);
      cp_val_srch_alc: cover property (srch_entries && |(srch_used & srch_alc_over));
      cp_val_srch_cce: cover property (srch_entries && |(srch_used & srch_cce_over & ~srch_alc_over));
      cp_val_srch_size: cover property (srch_entries && |(srch_used & srch_size_bad));
      cp_val_srch_al1: cover property (srch_entries && |(srch_used & srch_size_long & ~srch_size_bad));
      cp_val_srch_beyond_nent: cover property (srch_entries && |(~srch_used & srch_fails) &&
                                               !(|(srch_used & srch_fails)));
      cp_val_srch_size_unselected: cover property (srch_last && |size_bad_reg && !srch_job_invalid);

      // L above MAX_L exists only in a build with MAX_L below 8
      if (MAX_L < 8) begin : g_srch_list
        cp_val_srch_list: cover property (srch_first && rd_data[`OGC_D0_LOG2L] == 2'd3);
      end
    end else begin : g_no_search
      cp_val_srch_missing: cover property (desc_first && opcode == `OGC_OP_SEARCH);
    end
  endgenerate

endmodule

bind ogc_jobq ogc_cover_jobq #(
    .ADDR_WIDTH (ADDR_WIDTH),
    .ENABLE_ENC (ENABLE_ENC),
    .ENABLE_COMB(ENABLE_COMB),
    .MAX_L      (MAX_L)
) u_cover_jobq (
    .desc_beat      (beat_reg),
    .k_over_e       (u_check.k_over_e),
    .entry_state    (entry_state_flat),
    .entry_ring     (entry_ring_flat),
    .entry_enc      (entry_enc_reg),
    .dec_blocked    (u_dispatch.dec_blocked),
    .bits_ready     (u_abort.u_abort_bits.ready),
    .bits_set_en    (u_abort.u_abort_bits.set_en),
    .bits_set_addr  ({u_abort.u_abort_bits.set_ring, u_abort.u_abort_bits.set_index}),
    .bits_clear_en  (u_abort.u_abort_bits.clear_en),
    .bits_clear_addr({u_abort.u_abort_bits.clear_ring, u_abort.u_abort_bits.clear_index}),
    .*
);
