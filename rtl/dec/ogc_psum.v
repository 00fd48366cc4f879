// Partial sums, CRC and parity-check registers

`include "ogc_defines.vh"

module ogc_psum #(
    parameter MAX_L       = 8,
    parameter SLOT_W      = 3,
    parameter ENABLE_SRCH = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       init,
    input  wire                       abort,
    input  wire                       crc11,
    input  wire [       `OGC_K_W-1:0] k,
    input  wire                       dl,
    input  wire                       dl_full,
    input  wire                       dl_load,
    input  wire [  `OGC_CRC24_W-1:0] dl_syn0,
    input  wire [               63:0] dl_rnti,
    input  wire [                3:0] dl_rmask,
    output wire [                4:0] walk_avail,
    output wire                       dl_stop,
    input  wire                       ex_valid,
    input  wire                       ex_leaf,
    input  wire [   `OGC_LOG2N_W-1:0] ex_level,
    input  wire [                1:0] ex_leaf_kind,
    input  wire [     `OGC_POS_W-1:0] ex_leaf_index,
    input  wire                       node_valid,
    input  wire                       node_rep,
    input  wire [   `OGC_LOG2N_W-1:0] node_level,
    input  wire [     `OGC_POS_W-1:0] node_index,
    input  wire                       split_valid,
    input  wire                       nc_valid,
    input  wire                       nc_spc,
    input  wire [       16*MAX_L-1:0] nc_code,
    input  wire [   SLOT_W*MAX_L-1:0] nc_entry,
    output wire                       rows_busy,
    output wire                       rows_many,
    output wire                       rows_pending,
    input  wire                       cmb_valid,
    input  wire [   `OGC_LOG2N_W-1:0] cmb_level,
    input  wire [                4:0] cmb_chunk,
    output reg  [       16*MAX_L-1:0] psum_g,
    output wire [          MAX_L-1:0] leaf_psum,
    output wire [          MAX_L-1:0] leaf_pcbit,
    input  wire                       info_done,
    input  wire [   SLOT_W*MAX_L-1:0] info_parent,
    input  wire [          MAX_L-1:0] info_bit,
    input  wire [          MAX_L-1:0] info_live,
    input  wire                       tree_done,
    input  wire [`OGC_PM_W*MAX_L-1:0] pm,
    input  wire [          MAX_L-1:0] live,
    output wire                       verdict_valid,
    output wire                       verdict_pass,
    output wire [                1:0] verdict_rnti,
    output wire [      `OGC_PM_W-1:0] verdict_metric,
    output wire                       verdict_early,
    output wire                       tb_valid,
    output wire [     `OGC_POS_W-1:0] tb_index,
    output wire                       tb_bit,
    output wire                       tb_done
);

  localparam POS_W = `OGC_POS_W;
  localparam LOG2N_W = `OGC_LOG2N_W;
  localparam FLOP_LEVELS = 5;
  localparam CRC_W = 11;
  localparam [CRC_W-1:0] POLY11 = 11'h621;
  localparam [CRC_W-1:0] POLY6 = 11'h021;
  localparam MASK_W = 16;
  localparam SYN_W = `OGC_CRC24_W;
  localparam STATE_W = SYN_W + 4;

  localparam HIGH_W = STATE_W - CRC_W;

  reg [POS_W-1:0] info_index_reg;
  reg info_node_reg;
  reg [LOG2N_W-1:0] info_level_reg;
  reg [5*MAX_L-1:0] pc_reg;
  wire [STATE_W*MAX_L-1:0] crc_reg;

  reg [MAX_L*MAX_L-1:0] copy_sel;
  reg [5*MAX_L-1:0] pc_parent;
  reg [STATE_W*MAX_L-1:0] crc_parent;
  reg [MAX_L-1:0] parity_parent;
  reg [MAX_L-1:0] update_bits;
  reg [MASK_W-1:0] mask;
  reg [MAX_L-1:0] crc_ok;
  reg [MAX_L-1:0] last_bit_reg;
  reg last_wide_reg;
  reg [2:0] last_level_reg;
  reg split_node_reg;
  reg [16*MAX_L-1:0] update_codes;
  reg [16*MAX_L-1:0] wide_code;
  reg [16*MAX_L-1:0] last_code;
  reg [16*MAX_L-1:0] node_bits;
  reg [16*MAX_L-1:0] info_bits;
  reg [5*MAX_L-1:0] pc_commit;
  reg [CRC_W*MAX_L-1:0] crc_commit;
  reg [16*MAX_L-1:0] right_code;
  wire [1*MAX_L-1:0] sum0;
  wire [2*MAX_L-1:0] sum1;
  wire [4*MAX_L-1:0] sum2;
  wire [8*MAX_L-1:0] sum3;
  wire [16*MAX_L-1:0] sum4;
  wire [16*MAX_L-1:0] store_chunk;

  wire dl_on = (ENABLE_SRCH != 0) && dl;
  wire load_on = (ENABLE_SRCH != 0) && dl_load;
  wire fast_leaf = ex_valid && ex_leaf && (ex_leaf_kind != `OGC_LEAF_INFO);
  wire info_leaf = ex_valid && ex_leaf && (ex_leaf_kind == `OGC_LEAF_INFO);
  wire node_zero = node_valid && !node_rep;
  wire node_split = node_valid && node_rep;
  wire update = fast_leaf || node_zero || info_done || nc_valid;
  wire [POS_W-1:0] update_index = info_done ? info_index_reg :
      (node_zero || nc_valid) ? node_index : ex_leaf_index;

  // A split of a rate-1 or SPC node only copies its parents' state
  wire split_done = info_done && split_node_reg;

  // A node commits as the last of its leaves, with the levels below its own cleared
  wire node_commit = node_zero || (info_done && info_node_reg) || nc_valid;
  wire [LOG2N_W-1:0] commit_level = info_done ? info_level_reg : node_level;
  wire [LOG2N_W-1:0] update_level = node_commit ? commit_level : {LOG2N_W{1'b0}};
  wire [FLOP_LEVELS-2:0] update_first = update_index[FLOP_LEVELS-2:0] &
      ({(FLOP_LEVELS - 1) {1'b1}} << update_level);

  integer slot, src, col, bit_pos, idx;

  // Hold the leaf index, or the node's last leaf and level, until slot assignment
  always @(posedge clk) begin
    if (!rst_n || init) begin
      info_node_reg  <= 1'b0;
      split_node_reg <= 1'b0;
    end else if (node_split) begin
      info_node_reg  <= 1'b1;
      split_node_reg <= 1'b0;
    end else if (split_valid) begin
      info_node_reg  <= 1'b0;
      split_node_reg <= 1'b1;
    end else if (info_leaf) begin
      info_node_reg  <= 1'b0;
      split_node_reg <= 1'b0;
    end
    if (node_split) begin
      info_index_reg <= node_index;
      info_level_reg <= node_level;
    end else if (info_leaf) begin
      info_index_reg <= ex_leaf_index;
    end
  end

  // Steer each slot to itself, or to its parent after an information leaf
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      for (src = 0; src < MAX_L; src = src + 1) begin
        copy_sel[slot*MAX_L+src] = info_done ? (info_parent[slot*SLOT_W+:SLOT_W] == src[SLOT_W-1:0]) :
                                               (slot == src);
      end
      if (info_done) update_bits[slot] = info_bit[slot];
      else update_bits[slot] = !node_zero && (ex_leaf_kind == `OGC_LEAF_PC) && pc_reg[slot*5+1];
      update_codes[slot*16+:16] = nc_valid ? wide_code[slot*16+:16] : {16{update_bits[slot]}};
    end
  end

  // Repeat a rate-1 or SPC codeword of 2^t bits over 16 bits
  function [15:0] repeat_code;
    input [15:0] code;
    input [2:0] level;
    begin
      case (level)
        3'd1: repeat_code = {8{code[1:0]}};
        3'd2: repeat_code = {4{code[3:0]}};
        3'd3: repeat_code = {2{code[7:0]}};
        default: repeat_code = code;
      endcase
    end
  endfunction

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      wide_code[slot*16+:16] = repeat_code(nc_code[slot*16+:16], node_level[2:0]);
      last_code[slot*16+:16] = last_wide_reg ?
          repeat_code(nc_code[slot*16+:16], last_level_reg) : {16{last_bit_reg[slot]}};
    end
  end

  // Recover the bits of a rate-1 or SPC node, u = beta G, and line up its information leaves
  // The code is zero above its 2^t bits, so the full 16-bit transform gives u of the node.
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      node_bits[slot*16+:16] = nc_code[slot*16+:16];
      for (bit_pos = 0; bit_pos < 4; bit_pos = bit_pos + 1) begin
        for (idx = 0; idx < 16; idx = idx + 1) begin
          if ((idx & (1 << bit_pos)) == 0) begin
            node_bits[slot*16+idx] = node_bits[slot*16+idx] ^ node_bits[slot*16+(idx|(1<<bit_pos))];
          end
        end
      end
      info_bits[slot*16+:16] = nc_spc ? {1'b0, node_bits[slot*16+1+:15]} : node_bits[slot*16+:16];
    end
  end

  // Step the parity-check register once per leaf of the node, with the node's bits
  // After n = 2^t steps stage i holds stage (i + n) mod 5 of the register, XOR every bit
  // u_j with (j + 1 - n) mod 5 = i, so each level is one rotation and five XOR groups.
  function [4:0] pc_node;
    input [4:0] value;
    input [15:0] bits;
    input integer size;
    integer stage, j;
    begin
      for (stage = 0; stage < 5; stage = stage + 1) begin
        pc_node[stage] = value[(stage+size)%5];
        for (j = 0; j < size; j = j + 1) begin
          if ((j + 1 + 5 * 4 - size) % 5 == stage) pc_node[stage] = pc_node[stage] ^ bits[j];
        end
      end
    end
  endfunction

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      case (node_level[2:0])
        3'd1: pc_commit[slot*5+:5] = pc_node(pc_reg[slot*5+:5], node_bits[slot*16+:16], 2);
        3'd2: pc_commit[slot*5+:5] = pc_node(pc_reg[slot*5+:5], node_bits[slot*16+:16], 4);
        3'd3: pc_commit[slot*5+:5] = pc_node(pc_reg[slot*5+:5], node_bits[slot*16+:16], 8);
        default: pc_commit[slot*5+:5] = pc_node(pc_reg[slot*5+:5], node_bits[slot*16+:16], 16);
      endcase
    end
  end

  // Shift two of the node's information bits into the CRC with its first two survivor
  // rows, and two more with every two buffered rows after it
  wire               drain_valid;
  wire               drain_two;
  wire [2*MAX_L-1:0] drain_bits;

  reg [1:0] crc_in;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      crc_in = nc_valid ? info_bits[slot*16+:2] : drain_bits[2*slot+:2];
      crc_commit[slot*CRC_W+:CRC_W] = crc_step(crc_reg[slot*STATE_W+:CRC_W], crc_in[0], crc11);
      if (nc_valid || drain_two) begin
        crc_commit[slot*CRC_W+:CRC_W] = crc_step(crc_commit[slot*CRC_W+:CRC_W], crc_in[1], crc11);
      end
    end
  end

  // Walk the pattern ahead of the decisions, one value for every survivor row
  // A step may start when every row before it is written and the values it takes are
  // found, or when the walk has ended.
  wire [       4:0] walk_left;
  wire              walk_done;
  wire              rows_after;
  wire [       1:0] walk_pop;

  assign walk_avail = walk_done ? 5'd31 : rows_after ? 5'd0 : walk_left;

  wire [       7:0] walk_head0;
  wire [       7:0] walk_head1;
  wire [      24:0] walk_entry0;
  wire [      24:0] walk_entry1;

  generate
    if (ENABLE_SRCH != 0) begin : g_walk
      ogc_dl_walk u_walk (
          .clk        (clk),
          .rst_n      (rst_n),
          .start      (init && dl),
          .k          (k[7:0]),
          .pop        (walk_pop),
          .head0      (walk_head0),
          .head1      (walk_head1),
          .head0_entry(walk_entry0),
          .head1_entry(walk_entry1),
          .avail      (walk_left),
          .done       (walk_done)
      );
    end else begin : g_no_walk
      assign walk_head0  = 8'd0;
      assign walk_head1  = 8'd0;
      assign walk_entry0 = 25'd0;
      assign walk_entry1 = 25'd0;
      assign walk_left   = 5'd0;
      assign walk_done   = 1'b1;
    end
  endgenerate

  // Step the syndrome and RNTI mask of every path with one or two decided bits
  reg  [        MAX_L-1:0] syn_bit0;
  reg  [        MAX_L-1:0] syn_bit1;
  wire [        MAX_L-1:0] syn_parity0;
  wire [STATE_W*MAX_L-1:0] syn_next;
  wire                     syn_two = !info_done && (nc_valid || drain_two);

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      syn_bit0[slot] = info_done ? info_bit[slot] : nc_valid ? info_bits[slot*16] : drain_bits[2*slot];
      syn_bit1[slot] = nc_valid ? info_bits[slot*16+1] : drain_bits[2*slot+1];
    end
  end

  generate
    if (ENABLE_SRCH != 0) begin : g_syn
      ogc_dl_syn #(
          .MAX_L  (MAX_L),
          .STATE_W(STATE_W)
      ) u_syn (
          .state         (crc_reg),
          .parity0       (syn_parity0),
          .leaf          (info_done),
          .parent_state  (crc_parent),
          .parent_parity0(parity_parent),
          .bit0          (syn_bit0),
          .bit1          (syn_bit1),
          .two           (syn_two),
          .entry0        (walk_entry0),
          .entry1        (walk_entry1),
          .rnti          (dl_rnti),
          .next          (syn_next)
      );
    end else begin : g_no_syn
      assign syn_parity0 = {MAX_L{1'b0}};
      assign syn_next    = {(STATE_W * MAX_L) {1'b0}};

      wire unused_search = &{1'b0, dl_rnti, dl_syn0, dl_rmask, load_on, syn_bit0, syn_bit1, syn_two,
                             syn_next, walk_entry0[23:0], walk_entry1[23:0]};
    end
  endgenerate

  // Mark the sums that take the bit
  // Column c takes the bit when every set bit of c is also set in the leaf index, as in
  // the kernel power.
  always @* begin
    for (col = 0; col < MASK_W; col = col + 1) begin
      mask[col] = 1'b1;
      for (bit_pos = 0; bit_pos < FLOP_LEVELS - 1; bit_pos = bit_pos + 1) begin
        if (((col >> bit_pos) & 1) == 1 && !update_index[bit_pos]) mask[col] = 1'b0;
      end
    end
  end

  // Keep the sums of flop levels 1 to 5
  genvar gl;
  generate
    for (gl = 1; gl <= FLOP_LEVELS; gl = gl + 1) begin : g_level
      localparam WIDTH = 1 << (gl - 1);
      wire level_en = !update_index[gl-1] && !split_done;
      wire level_below = (update_level >= gl);
      wire level_clear;
      wire [WIDTH*MAX_L-1:0] sums;
      reg [WIDTH*MAX_L-1:0] level_codes;
      integer code_slot;

      always @* begin
        for (code_slot = 0; code_slot < MAX_L; code_slot = code_slot + 1) begin
          level_codes[code_slot*WIDTH+:WIDTH] = update_codes[code_slot*16+:WIDTH];
        end
      end

      if (gl == 1) begin : g_first
        assign level_clear = level_en || level_below;
        assign sum0 = sums;
      end else begin : g_upper
        assign level_clear = level_below ||
            (level_en && (update_first[gl-2:0] == {(gl - 1) {1'b0}}));
        if (gl == 2) begin : g_sum1
          assign sum1 = sums;
        end else if (gl == 3) begin : g_sum2
          assign sum2 = sums;
        end else if (gl == 4) begin : g_sum3
          assign sum3 = sums;
        end else begin : g_sum4
          assign sum4 = sums;
        end
      end

      ogc_psum_level #(
          .MAX_L(MAX_L),
          .WIDTH(WIDTH)
      ) u_level (
          .clk        (clk),
          .update     (update),
          .copy_sel   (copy_sel),
          .level_en   (level_en),
          .level_clear(level_clear),
          .mask       (mask[WIDTH-1:0]),
          .codes      (level_codes),
          .sums       (sums)
      );
    end
  endgenerate

  // Keep the bit of the last leaf, or mark the last rate-1 or SPC node, for the combine
  always @(posedge clk) begin
    if (!rst_n || init) begin
      last_wide_reg <= 1'b0;
    end else if (update && !split_done) begin
      last_wide_reg <= nc_valid;
    end
    if (update && !split_done) last_bit_reg <= update_bits;
    if (nc_valid) last_level_reg <= node_level[2:0];
  end

  // Rebuild the right child of level 4
  // Bit b of the child is the last leaf bit XOR the sum of every flop level k whose
  // bit k of b is clear.
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      for (idx = 0; idx < 16; idx = idx + 1) begin
        right_code[slot*16+idx] = last_code[slot*16+idx] ^
            (((idx & 1) == 0) ? sum0[slot] : 1'b0) ^
            (((idx & 2) == 0) ? sum1[slot*2+(idx%2)] : 1'b0) ^
            (((idx & 4) == 0) ? sum2[slot*4+(idx%4)] : 1'b0) ^
            (((idx & 8) == 0) ? sum3[slot*8+(idx%8)] : 1'b0);
      end
    end
  end

  ogc_psum_store #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .abort       (abort),
      .cmb_valid   (cmb_valid),
      .cmb_level   (cmb_level),
      .cmb_chunk   (cmb_chunk),
      .right_code  (right_code),
      .left_code   (sum4),
      .clone       (info_done),
      .clone_parent(info_parent),
      .clone_live  (info_live),
      .node_commit (node_commit),
      .node_level  (commit_level),
      .chunk_reg   (store_chunk)
  );

  // Give the g units the left sums of the level they write
  always @* begin
    psum_g = store_chunk;
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      case (ex_level)
        4'd0: psum_g[slot*16+:16] = {15'd0, sum0[slot]};
        4'd1: psum_g[slot*16+:16] = {14'd0, sum1[slot*2+:2]};
        4'd2: psum_g[slot*16+:16] = {12'd0, sum2[slot*4+:4]};
        4'd3: psum_g[slot*16+:16] = {8'd0, sum3[slot*8+:8]};
        4'd4: psum_g[slot*16+:16] = sum4[slot*16+:16];
        default: ;
      endcase
    end
  end

  // Fetch the parent's registers through the copy select
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      pc_parent[slot*5+:5] = 5'd0;
      crc_parent[slot*STATE_W+:STATE_W] = {STATE_W{1'b0}};
      parity_parent[slot] = 1'b0;
      for (src = 0; src < MAX_L; src = src + 1) begin
        pc_parent[slot*5+:5] = pc_parent[slot*5+:5] | ({5{copy_sel[slot*MAX_L+src]}} & pc_reg[src*5+:5]);
        crc_parent[slot*STATE_W+:STATE_W] = crc_parent[slot*STATE_W+:STATE_W] |
            ({STATE_W{copy_sel[slot*MAX_L+src]}} & crc_reg[src*STATE_W+:STATE_W]);
        parity_parent[slot] = parity_parent[slot] | (copy_sel[slot*MAX_L+src] && syn_parity0[src]);
      end
    end
  end

  // Rotate the parity-check registers at every leaf and node
  always @(posedge clk) begin
    if (!rst_n || init) begin
      pc_reg <= {(5 * MAX_L) {1'b0}};
    end else if (split_done) begin
      pc_reg <= pc_parent;
    end else if (nc_valid) begin
      pc_reg <= pc_commit;
    end else if (info_done) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        pc_reg[slot*5+:5] <= pc_step(
            pc_turn(pc_parent[slot*5+:5], update_level[1:0]), info_bit[slot]
        );
      end
    end else if (fast_leaf) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        pc_reg[slot*5+:5] <= pc_step(pc_reg[slot*5+:5], 1'b0);
      end
    end else if (node_zero) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        pc_reg[slot*5+:5] <= pc_step(pc_turn(pc_reg[slot*5+:5], update_level[1:0]), 1'b0);
      end
    end
  end

  // Step the CRC of every slot at an information leaf
  reg     [CRC_W*MAX_L-1:0] crc_leaf;
  integer                   leaf_slot;

  always @(*) begin
    for (leaf_slot = 0; leaf_slot < MAX_L; leaf_slot = leaf_slot + 1) begin
      crc_leaf[leaf_slot*CRC_W+:CRC_W] = crc_step(
          crc_parent[leaf_slot*STATE_W+:CRC_W], info_bit[leaf_slot], crc11
      );
    end
  end

  // Shift the CRC at every information leaf and node bit
  // In downlink mode the path state widens to the syndrome and the RNTI mask, whose bits
  // above the CRC exist only with the search built.
  genvar gc;
  generate
    if (ENABLE_SRCH != 0) begin : g_state
      reg [STATE_W*MAX_L-1:0] state_reg;
      integer                 state_slot;

      always @(posedge clk) begin
        if (!rst_n || (init && !dl_on)) begin
          state_reg <= {(STATE_W * MAX_L) {1'b0}};
        end else if (load_on) begin
          state_reg <= {MAX_L{dl_rmask, dl_syn0}};
        end else if (split_done) begin
          state_reg <= crc_parent;
        end else if (dl_on && (nc_valid || drain_valid || info_done)) begin
          state_reg <= syn_next;
        end else if (nc_valid || drain_valid) begin
          for (state_slot = 0; state_slot < MAX_L; state_slot = state_slot + 1) begin
            state_reg[state_slot*STATE_W+:CRC_W] <= crc_commit[state_slot*CRC_W+:CRC_W];
          end
        end else if (info_done) begin
          for (state_slot = 0; state_slot < MAX_L; state_slot = state_slot + 1) begin
            state_reg[state_slot*STATE_W+:CRC_W] <= crc_leaf[state_slot*CRC_W+:CRC_W];
          end
        end
      end

      assign crc_reg = state_reg;
    end else begin : g_crc
      reg     [CRC_W*MAX_L-1:0] crc_only_reg;
      integer                   crc_slot;

      always @(posedge clk) begin
        if (!rst_n || init) begin
          crc_only_reg <= {(CRC_W * MAX_L) {1'b0}};
        end else if (split_done) begin
          for (crc_slot = 0; crc_slot < MAX_L; crc_slot = crc_slot + 1) begin
            crc_only_reg[crc_slot*CRC_W+:CRC_W] <= crc_parent[crc_slot*STATE_W+:CRC_W];
          end
        end else if (nc_valid || drain_valid) begin
          crc_only_reg <= crc_commit;
        end else if (info_done) begin
          crc_only_reg <= crc_leaf;
        end
      end

      for (gc = 0; gc < MAX_L; gc = gc + 1) begin : g_slot
        assign crc_reg[gc*STATE_W+:STATE_W] = {{HIGH_W{1'b0}}, crc_only_reg[gc*CRC_W+:CRC_W]};
      end
    end
  endgenerate

  // Rotate a parity-check register by every leaf of a node but one
  // The register has five stages, so the 2^t - 1 rotations of level t reduce to
  // (2^t - 1) mod 5, which depends on t mod 4 only.
  function [4:0] pc_turn;
    input [4:0] value;
    input [1:0] level;
    begin
      case (level)
        2'd0: pc_turn = value;
        2'd1: pc_turn = {value[0], value[4:1]};
        2'd2: pc_turn = {value[2:0], value[4:3]};
        default: pc_turn = {value[1:0], value[4:2]};
      endcase
    end
  endfunction

  // Rotate a parity-check register by one leaf
  function [4:0] pc_step;
    input [4:0] value;
    input bit_in;
    begin
      pc_step = {value[0], value[4:2], value[1] ^ bit_in};
    end
  endfunction

  // Shift one bit into the CRC
  function [CRC_W-1:0] crc_step;
    input [CRC_W-1:0] value;
    input bit_in;
    input long;
    reg feedback;
    begin
      feedback = bit_in ^ (long ? value[10] : value[5]);
      crc_step = {value[CRC_W-2:0], 1'b0} ^ (feedback ? (long ? POLY11 : POLY6) : {CRC_W{1'b0}});
      if (!long) crc_step[CRC_W-1:6] = 5'd0;
    end
  endfunction

  // Check the CRC remainder of every path, or keep a path with an RNTI left
  reg [4*MAX_L-1:0] rmask;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      rmask[slot*4+:4] = crc_reg[slot*STATE_W+SYN_W+:4];
      if (dl_on) crc_ok[slot] = (rmask[slot*4+:4] != 4'd0);
      else if (crc11) crc_ok[slot] = (crc_reg[slot*STATE_W+:CRC_W] == {CRC_W{1'b0}});
      else crc_ok[slot] = (crc_reg[slot*STATE_W+:6] == 6'd0);
    end
  end

  // Count a step as a check step when it takes a CRC bit off the walk
  wire walk_check = (walk_pop != 2'd0 && walk_entry0[24]) || (walk_pop == 2'd2 && walk_entry1[24]);

  genvar gs;
  generate
    for (gs = 0; gs < MAX_L; gs = gs + 1) begin : g_pcbit
      assign leaf_pcbit[gs] = pc_reg[gs*5+1];
      assign leaf_psum[gs]  = sum0[gs];
    end
  endgenerate

  ogc_psum_trace #(
      .MAX_L      (MAX_L),
      .SLOT_W     (SLOT_W),
      .ENABLE_SRCH(ENABLE_SRCH)
  ) u_trace (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (init),
      .abort        (abort),
      .k            (k),
      .dl           (dl_on),
      .dl_full      (dl_full),
      .walk_head0   (walk_head0),
      .walk_head1   (walk_head1),
      .walk_check   (walk_check),
      .walk_pop     (walk_pop),
      .rmask        (rmask),
      .dl_stop      (dl_stop),
      .info_done    (info_done && !split_node_reg),
      .info_parent  (info_parent),
      .info_bit     (info_bit),
      .nc_valid     (nc_valid),
      .nc_spc       (nc_spc),
      .nc_level     (node_level[2:0]),
      .nc_entry     (nc_entry),
      .nc_bits      (info_bits),
      .rows_busy    (rows_busy),
      .rows_many    (rows_many),
      .rows_pending (rows_pending),
      .rows_after   (rows_after),
      .drain_valid  (drain_valid),
      .drain_two    (drain_two),
      .drain_bits   (drain_bits),
      .tree_done    (tree_done),
      .pm           (pm),
      .live         (live),
      .crc_ok       (crc_ok),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .verdict_rnti (verdict_rnti),
      .verdict_metric(verdict_metric),
      .verdict_early(verdict_early),
      .tb_valid     (tb_valid),
      .tb_index     (tb_index),
      .tb_bit       (tb_bit),
      .tb_done      (tb_done)
  );

endmodule
