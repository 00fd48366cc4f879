// Code construction

`include "ogc_defines.vh"

module ogc_froz (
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
    output wire [            31:0] mask_wr_data
);

  localparam KW = `OGC_K_W;
  localparam EW = `OGC_E_W;
  localparam PW = `OGC_POS_W;
  localparam NW = `OGC_LOG2N_W;

  localparam ST_IDLE = 3'd0;
  localparam ST_SETUP = 3'd1;
  localparam ST_WALK = 3'd2;
  localparam ST_PICK = 3'd3;
  localparam ST_MASK = 3'd4;
  localparam ST_DONE = 3'd5;

  localparam SETUP_STEPS = 3'd4;

  reg  [2:0] state_reg;

  // Round-robin request arbitration
  wire       idle = (state_reg == ST_IDLE);
  wire [1:0] grant;
  wire       accept = idle && (|cc_req_valid);
  wire       port = grant[1];

  ogc_arb_rr #(
      .N(2)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (cc_req_valid),
      .accept(accept),
      .grant (grant)
  );

  // Handshakes stay low during reset, including its first cycle
  assign cc_req_ready = grant & {2{idle && rst_n}};

  // Request fields
  reg          port_reg;
  reg [   1:0] target_reg;
  reg          dec_reg;
  reg [KW-1:0] k_reg;
  reg [EW-1:0] e_reg;
  reg [   1:0] npc_reg;

  always @(posedge clk) begin
    if (accept) begin
      port_reg   <= port;
      target_reg <= cc_req_target[2*port+:2];
      dec_reg    <= cc_req_dec[port];
      k_reg      <= cc_req_k[KW*port+:KW];
      e_reg      <= cc_req_e[EW*port+:EW];
      npc_reg    <= cc_req_npc[2*port+:2];
    end
  end

  // Bit length of a value, which is ceil(log2(x + 1))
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

  // Setup step 1: logarithms and rate comparisons
  reg  [   3:0] log2e_reg;
  reg  [   3:0] log2k_reg;
  reg           low_rate_reg;
  reg           puncture_rate_reg;
  reg           weight_pick_reg;
  reg  [KW-1:0] set_size_reg;
  reg  [   2:0] setup_step_reg;

  wire [  17:0] k_x16 = {3'd0, k_reg, 4'd0};
  wire [  17:0] e_x9 = {1'b0, e_reg, 3'd0} + {4'd0, e_reg};
  wire [  17:0] e_x7 = {1'b0, e_reg, 3'd0} - {4'd0, e_reg};

  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_step_reg == 3'd0) begin
      log2e_reg         <= bit_length(e_reg - 1'b1);
      log2k_reg         <= bit_length({3'd0, k_reg} - 1'b1);
      low_rate_reg      <= (k_x16 < e_x9);
      puncture_rate_reg <= (k_x16 <= e_x7);
      weight_pick_reg   <= ({1'b0, e_reg} + 15'd3 > {4'd0, k_reg} + 15'd192);
      set_size_reg      <= k_reg + {{(KW - 2) {1'b0}}, npc_reg};
    end
  end

  // Setup step 2: log2 N
  wire [  17:0] e_x16 = {e_reg, 4'd0};
  wire [  17:0] nine_shifted = 18'd9 << log2e_reg;
  wire          near_power = (log2e_reg != 4'd0) && (e_x16 <= nine_shifted) && low_rate_reg;
  wire [   3:0] n1 = near_power ? log2e_reg - 1'b1 : log2e_reg;
  wire [   4:0] n2 = {1'b0, log2k_reg} + 5'd3;
  wire [   3:0] n_max = dec_reg ? `OGC_DEC_NMAX_LOG2 : `OGC_ENC_NMAX_LOG2;

  reg  [NW-1:0] log2n_reg;
  reg  [   3:0] n_pick;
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

  // Setup step 3: N
  reg [10:0] n_len;

  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_step_reg == 3'd2) begin
      n_len <= 11'd1 << log2n_reg;
    end
  end

  // Setup step 4: rate-matching mode, bound and puncturing prefix
  wire [NW-1:0] shift = log2n_reg - 4'd5;
  wire          repeat_mode = ({1'b0, e_reg} >= {4'd0, n_len});
  wire [  10:0] bound = puncture_rate_reg ? n_len - e_reg[10:0] : e_reg[10:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  10:0] bound_shifted = bound >> shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   4:0] offset_mask = ~(5'h1f << shift);
  wire [  14:0] e_x4 = {e_reg[12:0], 2'd0};
  wire [  14:0] n_x3 = {3'd0, n_len, 1'b0} + {4'd0, n_len};
  wire [  14:0] n_x9 = {1'b0, n_len, 3'd0} + {4'd0, n_len};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  14:0] high_prefix = (n_x3 - {e_reg[13:0], 1'b0} + 15'd3) >> 2;
  wire [  14:0] low_prefix = (n_x9 - e_x4 + 15'd15) >> 4;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [   1:0] rm_mode_reg;
  reg  [   4:0] bound_block_reg;
  reg  [   4:0] bound_offset_reg;
  reg  [KW-1:0] prefix_reg;

  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_step_reg == 3'd3) begin
      bound_block_reg  <= bound_shifted[4:0];
      bound_offset_reg <= bound[4:0] & offset_mask;
      if (repeat_mode) begin
        rm_mode_reg <= `OGC_RM_REPEAT;
        prefix_reg  <= {KW{1'b0}};
      end else if (puncture_rate_reg) begin
        rm_mode_reg <= `OGC_RM_PUNCTURE;
        prefix_reg  <= (e_x4 >= n_x3) ? high_prefix[KW-1:0] : low_prefix[KW-1:0];
      end else begin
        rm_mode_reg <= `OGC_RM_SHORTEN;
        prefix_reg  <= {KW{1'b0}};
      end
    end
  end

  // Reliability ROM, shared by the walk and the mask pass
  wire [  5:0] seq_row;
  wire [159:0] seq_data;
  reg  [  5:0] half_reg;
  wire [159:0] rank_data;

  ogc_froz_rel_rom u_rom (
      .seq_row  (seq_row),
      .seq_data (seq_data),
      .rank_row (half_reg),
      .rank_data(rank_data)
  );

  // Walk of the reliability sequence
  wire          walk_start = (state_reg == ST_SETUP) && (setup_step_reg == SETUP_STEPS);
  wire          walk_done;
  wire          thr_found;
  wire [PW-1:0] thr_rank;
  wire [PW-1:0] last_pos;
  wire          last_found;
  wire [PW-1:0] second_pos;
  wire          second_found;
  wire [PW-1:0] third_pos;
  wire          third_found;
  wire [PW-1:0] light_pos;
  wire          light_found;

  // Eligibility of 16 indices a cycle, for the walk or the mask pass
  wire          mask_issue = (state_reg == ST_MASK);
  wire [  15:0] lane_elig;

  genvar lane;
  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_lane
      wire [PW-1:0] lane_pos = mask_issue ? {half_reg, lane[3:0]} : seq_data[lane*PW+:PW];

      ogc_froz_elig u_elig (
          .pos         (lane_pos),
          .log2n       (log2n_reg),
          .rm_mode     (rm_mode_reg),
          .bound_block (bound_block_reg),
          .bound_offset(bound_offset_reg),
          .prefix      (prefix_reg),
          .eligible    (lane_elig[lane])
      );
    end
  endgenerate

  ogc_froz_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (walk_start),
      .set_size    (set_size_reg),
      .data_size   (k_reg),
      .seq_row     (seq_row),
      .seq_data    (seq_data),
      .seq_elig    (lane_elig),
      .done        (walk_done),
      .thr_found   (thr_found),
      .thr_rank    (thr_rank),
      .last_pos    (last_pos),
      .last_found  (last_found),
      .second_pos  (second_pos),
      .second_found(second_found),
      .third_pos   (third_pos),
      .third_found (third_found),
      .light_pos   (light_pos),
      .light_found (light_found)
  );

  // Parity-check picks, sorted ascending
  reg [PW-1:0] pc_pos_reg[0:2];
  reg [2:0] pc_valid_reg;
  reg [PW-1:0] rank_thr_reg;

  wire pick_light = weight_pick_reg;
  wire [PW-1:0] pick_a = last_pos;
  wire [PW-1:0] pick_b = second_pos;
  wire [PW-1:0] pick_c = pick_light ? light_pos : third_pos;
  wire pick_c_found = pick_light ? light_found : third_found;
  wire has_pc = (npc_reg != 2'd0);
  wire a_le_b = (pick_a <= pick_b);
  wire a_le_c = (pick_a <= pick_c);
  wire b_le_c = (pick_b <= pick_c);
  wire [PW-1:0] low_ab = a_le_b ? pick_a : pick_b;
  wire [PW-1:0] high_ab = a_le_b ? pick_b : pick_a;
  wire [PW-1:0] sorted_0 = (low_ab <= pick_c) ? low_ab : pick_c;
  wire [PW-1:0] sorted_2 = (high_ab >= pick_c) ? high_ab : pick_c;
  wire [PW-1:0] sorted_1 = (a_le_b == b_le_c) ? pick_b : ((a_le_b != a_le_c) ? pick_a : pick_c);

  always @(posedge clk) begin
    if (!rst_n) begin
      pc_valid_reg <= 3'b000;
    end else if (state_reg == ST_PICK) begin
      pc_valid_reg <= {3{has_pc && last_found && second_found && pick_c_found}};
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_PICK) begin
      pc_pos_reg[0] <= sorted_0;
      pc_pos_reg[1] <= sorted_1;
      pc_pos_reg[2] <= sorted_2;
      rank_thr_reg  <= thr_found ? thr_rank : {PW{1'b0}};
    end
  end

  // Mask pass, half a word of 16 leaves a cycle
  wire [5:0] last_half = (log2n_reg == 4'd5) ? 6'd1 : ((6'd2 << shift) - 1'b1);

  // Information leaves: eligible, reliable enough and not a parity check
  reg [15:0] info_bits;
  reg [15:0] pc_bits;
  integer    bit_index;
  integer    pick_index;
  always @(*) begin
    pc_bits = 16'd0;
    for (pick_index = 0; pick_index < 3; pick_index = pick_index + 1) begin
      if (pc_valid_reg[pick_index] && (pc_pos_reg[pick_index][PW-1:4] == half_reg)) begin
        pc_bits = pc_bits | (16'd1 << pc_pos_reg[pick_index][3:0]);
      end
    end
    for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
      info_bits[bit_index] = lane_elig[bit_index] && !pc_bits[bit_index] &&
                             (rank_data[bit_index*PW+:PW] >= rank_thr_reg);
    end
  end

  reg [15:0] low_half_reg;

  always @(posedge clk) begin
    if (mask_issue && !half_reg[0]) begin
      low_half_reg <= info_bits;
    end
  end

  reg                    wr_en_reg;
  reg [             1:0] wr_target_reg;
  reg [`OGC_MASK_AW-1:0] wr_addr_reg;
  reg [            31:0] wr_data_reg;
  reg                    wr_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg   <= 1'b0;
      wr_last_reg <= 1'b0;
    end else begin
      wr_en_reg   <= mask_issue && half_reg[0];
      wr_last_reg <= mask_issue && (half_reg == last_half);
    end
  end

  always @(posedge clk) begin
    wr_target_reg <= target_reg;
    wr_addr_reg   <= half_reg[5:1];
    wr_data_reg   <= {info_bits, low_half_reg};
  end

  assign mask_wr_en     = wr_en_reg && rst_n;
  assign mask_wr_target = wr_target_reg;
  assign mask_wr_addr   = wr_addr_reg;
  assign mask_wr_data   = wr_data_reg;

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      setup_step_reg <= 3'd0;
      half_reg       <= 6'd0;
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
            state_reg <= ST_WALK;
          end
        end
        ST_WALK: begin
          if (walk_done) begin
            state_reg <= ST_PICK;
          end
        end
        ST_PICK: begin
          state_reg <= ST_MASK;
          half_reg  <= 6'd0;
        end
        ST_MASK: begin
          half_reg <= half_reg + 1'b1;
          if (half_reg == last_half) begin
            state_reg <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (wr_last_reg) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Completion, one cycle after the last mask write
  reg [1:0]    done_reg;
  reg [NW-1:0] done_log2n_reg;
  reg [1:0]    done_mode_reg;
  reg [3*PW-1:0] done_pc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg       <= 2'b00;
      done_log2n_reg <= 4'd5;
      done_mode_reg  <= `OGC_RM_REPEAT;
      done_pc_reg    <= {(3 * PW) {1'b1}};
    end else begin
      done_reg <= 2'b00;
      if (state_reg == ST_DONE && wr_last_reg) begin
        done_reg[port_reg] <= 1'b1;
        done_log2n_reg <= log2n_reg;
        done_mode_reg <= rm_mode_reg;
        done_pc_reg <= {
          pc_valid_reg[2] ? pc_pos_reg[2] : {PW{1'b1}},
          pc_valid_reg[1] ? pc_pos_reg[1] : {PW{1'b1}},
          pc_valid_reg[0] ? pc_pos_reg[0] : {PW{1'b1}}
        };
      end
    end
  end

  assign cc_done_valid   = done_reg & {2{rst_n}};
  assign cc_done_log2n   = done_log2n_reg;
  assign cc_done_rm_mode = done_mode_reg;
  assign cc_done_pc_pos  = done_pc_reg;

endmodule
