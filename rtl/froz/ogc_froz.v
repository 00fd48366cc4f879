// Code construction

`include "ogc_defines.vh"

module ogc_froz #(
    parameter ENABLE_ENC = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [             1:0] cc_req_valid,
    output wire [             1:0] cc_req_ready,
    input  wire [             3:0] cc_req_target,
    input  wire [             1:0] cc_req_dec,
    input  wire [  2*`OGC_K_W-1:0] cc_req_k,
    input  wire [  2*`OGC_E_W-1:0] cc_req_e,
    input  wire [             3:0] cc_req_npc,
    output wire [             1:0] cc_done_valid,
    output wire [`OGC_LOG2N_W-1:0] cc_done_log2n,
    output wire [             1:0] cc_done_rm_mode,
    output wire [3*`OGC_POS_W-1:0] cc_done_pc_pos,
    output wire                    mask_wr_en,
    output wire [             1:0] mask_wr_target,
    output wire [`OGC_MASK_AW-1:0] mask_wr_addr,
    output wire [            31:0] mask_wr_data,
    output wire [             1:0] mask_wr_flags
);

  localparam K_W = `OGC_K_W;
  localparam E_W = `OGC_E_W;
  localparam POS_W = `OGC_POS_W;
  localparam LOG2N_W = `OGC_LOG2N_W;

  localparam ST_IDLE = 2'd0;
  localparam ST_SETUP = 2'd1;
  localparam ST_PASS = 2'd2;
  localparam ST_DONE = 2'd3;

  localparam SETUP_STEPS = 3'd4;

  reg  [    1:0] state_reg;

  wire           idle = (state_reg == ST_IDLE);
  wire [    1:0] grant;
  wire           accept;
  wire           done_port;
  wire           dec_mode;

  // Request of the granted port
  wire [    1:0] req_target;
  wire [K_W-1:0] req_k;
  wire [E_W-1:0] req_e;
  wire [    1:0] req_npc;

  // Arbitrate the two ports, or serve port 0 alone without the encoder. Its
  // requests then always build a decode.
  generate
    if (ENABLE_ENC != 0) begin : g_enc
      wire port = grant[1];
      reg  port_reg;
      reg  dec_reg;

      ogc_arb_rr #(
          .N(2)
      ) u_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (cc_req_valid),
          .accept(accept),
          .grant (grant)
      );

      always @(posedge clk) begin
        if (accept) begin
          port_reg <= port;
          dec_reg  <= cc_req_dec[port];
        end
      end

      assign accept     = idle && (|cc_req_valid);
      assign req_target = cc_req_target[2*port+:2];
      assign req_k      = cc_req_k[K_W*port+:K_W];
      assign req_e      = cc_req_e[E_W*port+:E_W];
      assign req_npc    = cc_req_npc[2*port+:2];
      assign done_port  = port_reg;
      assign dec_mode   = dec_reg;
    end else begin : g_no_enc
      assign grant      = {1'b0, cc_req_valid[0]};
      assign accept     = idle && cc_req_valid[0];
      assign req_target = cc_req_target[1:0];
      assign req_k      = cc_req_k[K_W-1:0];
      assign req_e      = cc_req_e[E_W-1:0];
      assign req_npc    = cc_req_npc[1:0];
      assign done_port  = 1'b0;
      assign dec_mode   = 1'b1;

      wire unused_port = &{1'b0, cc_req_valid[1], cc_req_target[3:2], cc_req_dec, cc_req_k[2*K_W-1:K_W],
                           cc_req_e[2*E_W-1:E_W], cc_req_npc[3:2]};
    end
  endgenerate

  // Handshakes stay low during reset, including its first cycle
  assign cc_req_ready = grant & {2{idle && rst_n}};

  // Latch the request
  reg [    1:0] target_reg;
  reg [K_W-1:0] k_reg;
  reg [E_W-1:0] e_reg;
  reg [    1:0] npc_reg;

  always @(posedge clk) begin
    if (accept) begin
      target_reg <= req_target;
      k_reg      <= req_k;
      e_reg      <= req_e;
      npc_reg    <= req_npc;
    end
  end

  // Count the bits of a value, ceil(log2(x + 1))
  function [3:0] bit_length;
    input [13:0] value;
    integer index;
    begin
      bit_length = 4'd0;
      for (index = 0; index < 14; index = index + 1) begin
        if (value[index]) begin
          bit_length = index[3:0] + 4'd1;
        end
      end
    end
  endfunction

  // Take the logarithms and compare the rates
  reg  [    3:0] log2e_reg;
  reg  [    3:0] log2k_reg;
  reg            low_rate_reg;
  reg            puncture_rate_reg;
  reg            weight_pick_reg;
  reg  [K_W-1:0] set_size_reg;
  reg  [    2:0] setup_step_reg;

  wire [   17:0] k_x16 = {3'd0, k_reg, 4'd0};
  wire [   17:0] e_x9 = {1'b0, e_reg, 3'd0} + {4'd0, e_reg};
  wire [   17:0] e_x7 = {1'b0, e_reg, 3'd0} - {4'd0, e_reg};

  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_step_reg == 3'd0) begin
      log2e_reg         <= bit_length(e_reg - 1'b1);
      log2k_reg         <= bit_length({3'd0, k_reg} - 1'b1);
      low_rate_reg      <= (k_x16 < e_x9);
      puncture_rate_reg <= (k_x16 <= e_x7);
      weight_pick_reg   <= ({1'b0, e_reg} + 15'd3 > {4'd0, k_reg} + 15'd192);
      set_size_reg      <= k_reg + {{(K_W - 2) {1'b0}}, npc_reg};
    end
  end

  // Choose log2 N
  wire [       17:0] e_x16 = {e_reg, 4'd0};
  wire [       17:0] nine_shifted = 18'd9 << log2e_reg;
  wire               near_power = (log2e_reg != 4'd0) && (e_x16 <= nine_shifted) && low_rate_reg;
  wire [        3:0] n1 = near_power ? log2e_reg - 1'b1 : log2e_reg;
  wire [        4:0] n2 = {1'b0, log2k_reg} + 5'd3;
  wire [        3:0] n_max = dec_mode ? `OGC_DEC_NMAX_LOG2 : `OGC_ENC_NMAX_LOG2;

  reg  [LOG2N_W-1:0] log2n_reg;
  reg  [        3:0] n_pick;
  always @(*) begin
    n_pick = n1;
    if (n2 < {1'b0, n_pick}) begin
      n_pick = n2[3:0];
    end
    if (n_max < n_pick) begin
      n_pick = n_max;
    end
    if (n_pick < 4'd5) begin
      n_pick = 4'd5;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_step_reg == 3'd1) begin
      log2n_reg <= n_pick;
    end
  end

  // Compute N
  reg [10:0] n_len;

  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_step_reg == 3'd2) begin
      n_len <= 11'd1 << log2n_reg;
    end
  end

  // Choose the rate-matching mode, bound and puncturing prefix
  wire [LOG2N_W-1:0] shift = log2n_reg - 4'd5;
  wire               repeat_mode = ({1'b0, e_reg} >= {4'd0, n_len});
  wire [       10:0] bound = puncture_rate_reg ? n_len - e_reg[10:0] : e_reg[10:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       10:0] bound_shifted = bound >> shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        4:0] offset_mask = ~(5'h1f << shift);
  wire [       14:0] e_x4 = {e_reg[12:0], 2'd0};
  wire [       14:0] n_x3 = {3'd0, n_len, 1'b0} + {4'd0, n_len};
  wire [       14:0] n_x9 = {1'b0, n_len, 3'd0} + {4'd0, n_len};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       14:0] high_prefix = (n_x3 - {e_reg[13:0], 1'b0} + 15'd3) >> 2;
  wire [       14:0] low_prefix = (n_x9 - e_x4 + 15'd15) >> 4;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [        1:0] rm_mode_reg;
  reg  [        4:0] bound_block_reg;
  reg  [        4:0] bound_offset_reg;
  reg  [    K_W-1:0] prefix_reg;

  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_step_reg == 3'd3) begin
      bound_block_reg  <= bound_shifted[4:0];
      bound_offset_reg <= bound[4:0] & offset_mask;
      if (repeat_mode) begin
        rm_mode_reg <= `OGC_RM_REPEAT;
        prefix_reg  <= {K_W{1'b0}};
      end else if (puncture_rate_reg) begin
        rm_mode_reg <= `OGC_RM_PUNCTURE;
        prefix_reg  <= (e_x4 >= n_x3) ? high_prefix[K_W-1:0] : low_prefix[K_W-1:0];
      end else begin
        rm_mode_reg <= `OGC_RM_SHORTEN;
        prefix_reg  <= {K_W{1'b0}};
      end
    end
  end

  // Name the steps of the pass program
  localparam STEP_SET = 4'd0;
  localparam STEP_CAPTURE0 = 4'd1;
  localparam STEP_SECOND = 4'd2;
  localparam STEP_CAPTURE1 = 4'd3;
  localparam STEP_THIRD = 4'd4;
  localparam STEP_WEIGHT = 4'd5;
  localparam STEP_LIGHT = 4'd6;
  localparam STEP_CAPTURE2 = 4'd7;
  localparam STEP_MASK = 4'd8;

  reg [3:0] step_reg;
  reg [POS_W/2-1:0] digit_reg;
  reg [POS_W-1:0] cand_reg;
  reg [POS_W-1:0] set_thr_reg;
  reg [3:0] weight_reg;
  reg pc_valid_reg;
  reg [POS_W-1:0] pc_pos_reg[0:2];

  wire has_pc = (npc_reg != 2'd0);
  wire search_step = (step_reg == STEP_SET) || (step_reg == STEP_SECOND) ||
                     (step_reg == STEP_THIRD) || (step_reg == STEP_LIGHT);

  // Look up the ranks and eligibility of the row
  localparam LANES = 16;
  localparam LANE_W = 4;
  localparam ROW_W = POS_W - LANE_W;

  wire [   ROW_W-1:0] scan_row;
  wire [LANES*POS_W-1:0] rank_data;
  wire [   LANES-1:0] lane_elig;

  ogc_froz_rel_rom u_rom (
      .rank_row (scan_row),
      .rank_data(rank_data)
  );

  ogc_froz_elig #(
      .LANES(LANES)
  ) u_elig (
      .row         (scan_row),
      .log2n       (log2n_reg),
      .rm_mode     (rm_mode_reg),
      .bound_block (bound_block_reg),
      .bound_offset(bound_offset_reg),
      .prefix      (prefix_reg),
      .eligible    (lane_elig)
  );

  // Compare only the digits above the one under search
  reg     [POS_W-1:0] high_mask;
  integer             bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < POS_W; bit_index = bit_index + 1) begin
      high_mask[bit_index] = !search_step ||
          (|(digit_reg & (({{(POS_W / 2 - 1) {1'b0}}, 1'b1} << (bit_index / 2)) - 1'b1)));
    end
  end

  // Scan the rows
  wire               scan_start;
  wire               pass_done;
  wire [3*POS_W+2:0] pass_count;
  wire [        3:0] weight_min;
  wire               equal_valid;
  wire [  POS_W-1:0] equal_pos;
  wire               word_valid;
  wire [        4:0] word_addr;
  wire [       31:0] word_data;
  wire [        1:0] word_flags;
  wire [  ROW_W-1:0] last_row = ({{(ROW_W - 1) {1'b0}}, 1'b1} << (shift + 5 - LANE_W)) - 1'b1;

  ogc_froz_scan #(
      .LANES (LANES),
      .RANK_W(POS_W)
  ) u_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (scan_start),
      .last_row   (last_row),
      .cand       (cand_reg),
      .high_mask  (high_mask),
      .digit_sel  (search_step ? digit_reg : {(POS_W / 2) {1'b0}}),
      .use_weight (step_reg == STEP_LIGHT),
      .weight     (weight_reg),
      .mask_pass  (step_reg == STEP_MASK),
      .pc_valid   (pc_valid_reg),
      .pc_pos     ({pc_pos_reg[2], pc_pos_reg[1], pc_pos_reg[0]}),
      .row        (scan_row),
      .rank_data  (rank_data),
      .elig       (lane_elig),
      .pass_done  (pass_done),
      .count      (pass_count),
      .weight_min (weight_min),
      .equal_valid(equal_valid),
      .equal_pos  (equal_pos),
      .word_valid (word_valid),
      .word_addr  (word_addr),
      .word_data  (word_data),
      .word_flags (word_flags)
  );

  // Set the count that the pass must reach
  reg [K_W-1:0] goal;

  always @(*) begin
    case (step_reg)
      STEP_SECOND: goal = set_size_reg - 1'b1;
      STEP_THIRD:  goal = set_size_reg - (weight_pick_reg ? 11'd3 : 11'd2);
      STEP_LIGHT:  goal = {{(K_W - 1) {1'b0}}, 1'b1};
      default:     goal = set_size_reg;
    endcase
  end

  // Take the largest digit whose count still reaches the goal
  wire program_start = (state_reg == ST_SETUP) && (setup_step_reg == SETUP_STEPS);
  wire reached = (pass_count[POS_W:0] >= goal);
  wire search_more = search_step && !digit_reg[0];
  wire [1:0] digit = (pass_count[3*POS_W+2-:POS_W+1] >= goal) ? 2'd3 :
                     (pass_count[2*POS_W+1-:POS_W+1] >= goal) ? 2'd2 : (reached ? 2'd1 : 2'd0);
  reg [POS_W-1:0] found_next;
  integer digit_index;

  always @(*) begin
    found_next = cand_reg;
    for (digit_index = 0; digit_index < POS_W / 2; digit_index = digit_index + 1) begin
      if (digit_reg[digit_index]) begin
        found_next[2*digit_index+:2] = digit;
      end
    end
  end

  // Choose the next step
  reg [3:0] next_step;

  always @(*) begin
    next_step = step_reg + 1'b1;
    if (step_reg == STEP_SET && !has_pc) begin
      next_step = STEP_MASK;
    end else if (step_reg == STEP_THIRD && !weight_pick_reg) begin
      next_step = STEP_CAPTURE2;
    end
  end

  assign scan_start = program_start || (state_reg == ST_PASS && pass_done && step_reg != STEP_MASK);

  // Choose the candidate of the next pass, zero to start a search
  reg [POS_W-1:0] next_cand;

  always @(*) begin
    if (next_step == STEP_SECOND || next_step == STEP_THIRD || next_step == STEP_LIGHT) begin
      next_cand = {POS_W{1'b0}};
    end else if (search_step) begin
      next_cand = found_next;
    end else begin
      next_cand = set_thr_reg;
    end
  end

  // Advance the program
  always @(posedge clk) begin
    if (!rst_n || program_start) begin
      step_reg     <= STEP_SET;
      digit_reg    <= {1'b1, {(POS_W / 2 - 1) {1'b0}}};
      pc_valid_reg <= 1'b0;
    end else if (state_reg == ST_PASS && pass_done) begin
      if (!search_more) begin
        step_reg <= next_step;
      end
      if (search_more) begin
        digit_reg <= digit_reg >> 1;
      end else begin
        digit_reg <= {1'b1, {(POS_W / 2 - 1) {1'b0}}};
      end
      if (step_reg == STEP_CAPTURE0) begin
        pc_valid_reg <= has_pc && reached;
      end
    end
  end

  // Update the candidate and thresholds
  always @(posedge clk) begin
    if (program_start) begin
      cand_reg <= {POS_W{1'b0}};
    end else if (state_reg == ST_PASS && pass_done) begin
      if (search_more) begin
        cand_reg <= found_next;
      end else begin
        cand_reg <= next_cand;
      end
      if (step_reg == STEP_SET) begin
        set_thr_reg <= found_next;
      end
      if (step_reg == STEP_WEIGHT) begin
        weight_reg <= weight_min;
      end
    end
  end

  // Record the index of the lane equal to the candidate in a capture pass
  always @(posedge clk) begin
    if (state_reg == ST_PASS && equal_valid) begin
      case (step_reg)
        STEP_CAPTURE0: pc_pos_reg[0] <= equal_pos;
        STEP_CAPTURE1: pc_pos_reg[1] <= equal_pos;
        STEP_CAPTURE2: pc_pos_reg[2] <= equal_pos;
        default:       ;
      endcase
    end
  end

  // Sort the parity-check positions
  wire [POS_W-1:0] pick_a = pc_pos_reg[0];
  wire [POS_W-1:0] pick_b = pc_pos_reg[1];
  wire [POS_W-1:0] pick_c = pc_pos_reg[2];
  wire a_le_b = (pick_a <= pick_b);
  wire a_le_c = (pick_a <= pick_c);
  wire b_le_c = (pick_b <= pick_c);
  wire [POS_W-1:0] low_ab = a_le_b ? pick_a : pick_b;
  wire [POS_W-1:0] high_ab = a_le_b ? pick_b : pick_a;
  wire [POS_W-1:0] sorted_0 = (low_ab <= pick_c) ? low_ab : pick_c;
  wire [POS_W-1:0] sorted_2 = (high_ab >= pick_c) ? high_ab : pick_c;
  wire [POS_W-1:0] sorted_1 = (a_le_b == b_le_c) ? pick_b : ((a_le_b != a_le_c) ? pick_a : pick_c);

  // Drive the mask writes
  assign mask_wr_en     = word_valid && rst_n;
  assign mask_wr_target = target_reg;
  assign mask_wr_addr   = word_addr;
  assign mask_wr_data   = word_data;
  assign mask_wr_flags  = word_flags;

  // Sequence setup and passes
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      setup_step_reg <= 3'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg      <= ST_SETUP;
            setup_step_reg <= 3'd0;
          end
        end
        ST_SETUP: begin
          setup_step_reg <= setup_step_reg + 1'b1;
          if (setup_step_reg == SETUP_STEPS) begin
            state_reg <= ST_PASS;
          end
        end
        ST_PASS: begin
          if (pass_done && step_reg == STEP_MASK) begin
            state_reg <= ST_DONE;
          end
        end
        ST_DONE: begin
          state_reg <= ST_IDLE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Complete one cycle after the last mask write. Without the encoder port 1
  // never completes, so its flop has no load and is dropped.
  localparam [1:0] PORTS = (ENABLE_ENC != 0) ? 2'b11 : 2'b01;

  reg [1:0]    done_reg;
  reg [LOG2N_W-1:0] done_log2n_reg;
  reg [1:0]    done_mode_reg;
  reg [3*POS_W-1:0] done_pc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg       <= 2'b00;
      done_log2n_reg <= 4'd5;
      done_mode_reg  <= `OGC_RM_REPEAT;
      done_pc_reg    <= {(3 * POS_W) {1'b1}};
    end else begin
      done_reg <= 2'b00;
      if (state_reg == ST_DONE) begin
        done_reg[done_port] <= 1'b1;
        done_log2n_reg <= log2n_reg;
        done_mode_reg <= rm_mode_reg;
        done_pc_reg <= pc_valid_reg ? {sorted_2, sorted_1, sorted_0} : {(3 * POS_W) {1'b1}};
      end
    end
  end

  assign cc_done_valid   = done_reg & PORTS & {2{rst_n}};
  assign cc_done_log2n   = done_log2n_reg;
  assign cc_done_rm_mode = done_mode_reg;
  assign cc_done_pc_pos  = done_pc_reg;

endmodule
