// Decoder tree scheduler

`include "ogc_defines.vh"

module ogc_dec_sched #(
    parameter ENABLE_SRCH = 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start,
    input  wire                         abort,
    input  wire [     `OGC_LOG2N_W-1:0] log2n,
    input  wire [                  1:0] log2l,
    input  wire [                  1:0] npc,
    input  wire [     3*`OGC_POS_W-1:0] pc_pos,
    input  wire                         leaf_mode,
    input  wire                         dl_mode,
    input  wire [                  4:0] walk_avail,
    input  wire [`OGC_MASK_FLAGS_W-1:0] mask_flags,
    output reg                          mask_rd_en,
    output reg  [     `OGC_MASK_AW-1:0] mask_rd_addr,
    input  wire [                 31:0] mask_rd_data,
    output wire                         chan_rd_en,
    output wire [ `OGC_CHAN_ROW_AW-1:0] chan_rd_row,
    output wire                         iss_valid,
    output wire                         iss_leaf,
    output wire                         iss_g,
    output wire [     `OGC_LOG2N_W-1:0] iss_level,
    output wire [                  4:0] iss_chunk,
    output wire                         rd_valid,
    output wire [     `OGC_LOG2N_W-1:0] rd_level,
    output wire [                  4:0] rd_row,
    output wire                         cmb_valid,
    output wire [                  4:0] cmb_chunk,
    output reg                          ex_valid,
    output reg                          ex_leaf,
    output reg                          ex_g,
    output reg  [     `OGC_LOG2N_W-1:0] ex_level,
    output reg  [                  1:0] ex_leaf_kind,
    output reg  [       `OGC_POS_W-1:0] ex_leaf_index,
    output reg                          ex_node,
    output reg                          ex_node_first,
    output reg                          nd_valid,
    output reg                          nd_load,
    output reg  [                  1:0] nd_kind,
    output reg  [     `OGC_LOG2N_W-1:0] nd_level,
    output reg  [       `OGC_POS_W-1:0] nd_index,
    input  wire                         node_busy,
    input  wire                         node_active,
    input  wire                         rows_busy,
    input  wire                         rows_many,
    input  wire                         rows_pending,
    output reg                          tree_done
);

  localparam POS_W = `OGC_POS_W;
  localparam LOG2N_W = `OGC_LOG2N_W;

  localparam [1:0] NODE_RATE0 = 2'd0;
  localparam [1:0] NODE_REP = 2'd1;
  localparam [1:0] NODE_RATE1 = 2'd2;
  localparam [1:0] NODE_SPC = 2'd3;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WALK = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;

  // Cycles from the head's last issue to the next issue, less one
  localparam [3:0] WAIT_INFO = 4'd3;
  localparam [3:0] WAIT_ZERO = 4'd2;
  localparam [3:0] WAIT_REP = 4'd5;
  localparam [3:0] WAIT_MASK = 4'd2;
  localparam [3:0] WAIT_WIDE = 4'd3;

  // Cycles from the head's last issue to tree_done, less one
  localparam [3:0] DRAIN_FROZEN = 4'd1;
  localparam [3:0] DRAIN_INFO = 4'd4;
  localparam [3:0] DRAIN_ZERO = 4'd3;
  localparam [3:0] DRAIN_REP = 4'd6;
  localparam [3:0] DRAIN_WIDE = 4'd4;

  reg [1:0] state_reg;
  reg [LOG2N_W-1:0] level_reg;
  reg [4:0] chunk_reg;
  reg g_reg;
  reg [POS_W-1:0] index_reg;
  reg [3:0] wait_reg;
  reg [3:0] drain_reg;
  reg [31:0] mask_word_reg;
  reg mask_load_reg;
  reg node_exec_last_reg;
  reg [1:0] late_reg;
  reg [1:0] extra_reg;
  reg [1:0] gap_reg;

  wire [POS_W:0] leaf_count = {{POS_W{1'b0}}, 1'b1} << log2n;
  wire [POS_W:0] last_wide = leaf_count - 1'b1;
  wire [POS_W-1:0] last_index = last_wide[POS_W-1:0];
  wire at_leaf = (level_reg == {LOG2N_W{1'b0}});
  wire [4:0] last_chunk = (level_reg > 4'd4) ? ((5'd1 << (level_reg - 4'd4)) - 1'b1) : 5'd0;
  wire [LOG2N_W-1:0] src_level = level_reg + 1'b1;
  wire reads_chan = !at_leaf && (src_level == log2n);
  wire reads_ram = !at_leaf && !reads_chan && (src_level >= 4'd4);

  // Hold the read while the bank it needs is being written
  wire ex_writes_ram = ex_valid && !ex_leaf && (ex_level >= 4'd4);
  wire bank_busy = reads_ram && ex_writes_ram && (ex_level[0] == src_level[0]);
  wire walk_ready = (state_reg == ST_WALK) && (wait_reg == 4'd0) && !abort && !node_busy && (gap_reg == 2'd0);

  // Run the partial-sum combine one chunk ahead of a g at level 5 or above, so that the
  // g takes a registered chunk. The first chunk costs one cycle before the g issues.
  reg lead_reg;
  wire g_stored = !at_leaf && g_reg && (level_reg >= 4'd5);
  wire need_lead = g_stored && (chunk_reg == 5'd0) && !lead_reg;
  wire lead = walk_ready && need_lead;
  wire row_hold;
  wire issue = walk_ready && !bank_busy && !need_lead && !row_hold;

  // Classify the leaf at the head
  wire mask_bit = mask_word_reg[index_reg[4:0]];
  wire               pc_hit = (npc != 2'd0) && ((index_reg == pc_pos[0+:POS_W]) ||
                                                (index_reg == pc_pos[POS_W+:POS_W]) ||
                                                (index_reg == pc_pos[2*POS_W+:POS_W]));
  wire [1:0] leaf_kind = mask_bit ? `OGC_LEAF_INFO : pc_hit ? `OGC_LEAF_PC : `OGC_LEAF_FROZEN;

  // Reduce the mask word to nodes of 2 to 16 leaves, and the word flags to nodes of
  // 32 to 512 leaves: every leaf frozen, or every leaf frozen but the last
  reg [15:0] zero1, rep1, one1;
  reg [7:0] zero2, rep2, one2, spc2;
  reg [3:0] zero3, rep3, one3, spc3;
  reg [1:0] zero4, rep4, one4, spc4;
  reg [31:0] zero5, rep5;
  reg [15:0] zero6, rep6;
  reg [7:0] zero7, rep7;
  reg [3:0] zero8, rep8;
  reg [1:0] zero9, rep9;
  integer pair;

  always @* begin
    for (pair = 0; pair < 16; pair = pair + 1) begin
      zero1[pair] = !mask_word_reg[2*pair] && !mask_word_reg[2*pair+1];
      rep1[pair]  = !mask_word_reg[2*pair] && mask_word_reg[2*pair+1];
      one1[pair]  = mask_word_reg[2*pair] && mask_word_reg[2*pair+1];
    end
    for (pair = 0; pair < 8; pair = pair + 1) begin
      zero2[pair] = zero1[2*pair] && zero1[2*pair+1];
      rep2[pair]  = zero1[2*pair] && rep1[2*pair+1];
      one2[pair]  = one1[2*pair] && one1[2*pair+1];
      spc2[pair]  = rep1[2*pair] && one1[2*pair+1];
    end
    for (pair = 0; pair < 4; pair = pair + 1) begin
      zero3[pair] = zero2[2*pair] && zero2[2*pair+1];
      rep3[pair]  = zero2[2*pair] && rep2[2*pair+1];
      one3[pair]  = one2[2*pair] && one2[2*pair+1];
      spc3[pair]  = spc2[2*pair] && one2[2*pair+1];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin
      zero4[pair] = zero3[2*pair] && zero3[2*pair+1];
      rep4[pair]  = zero3[2*pair] && rep3[2*pair+1];
      one4[pair]  = one3[2*pair] && one3[2*pair+1];
      spc4[pair]  = spc3[2*pair] && one3[2*pair+1];
    end
    for (pair = 0; pair < 32; pair = pair + 1) begin
      zero5[pair] = mask_flags[2*pair+`OGC_MASK_FLAG_ZERO];
      rep5[pair]  = mask_flags[2*pair+`OGC_MASK_FLAG_LAST];
    end
    for (pair = 0; pair < 16; pair = pair + 1) begin
      zero6[pair] = zero5[2*pair] && zero5[2*pair+1];
      rep6[pair]  = zero5[2*pair] && rep5[2*pair+1];
    end
    for (pair = 0; pair < 8; pair = pair + 1) begin
      zero7[pair] = zero6[2*pair] && zero6[2*pair+1];
      rep7[pair]  = zero6[2*pair] && rep6[2*pair+1];
    end
    for (pair = 0; pair < 4; pair = pair + 1) begin
      zero8[pair] = zero7[2*pair] && zero7[2*pair+1];
      rep8[pair]  = zero7[2*pair] && rep7[2*pair+1];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin
      zero9[pair] = zero8[2*pair] && zero8[2*pair+1];
      rep9[pair]  = zero8[2*pair] && rep8[2*pair+1];
    end
  end

  // Pick the node at the head
  reg head_zero;
  reg head_rep;
  reg head_one;
  reg head_spc;

  always @* begin
    head_one = 1'b0;
    head_spc = 1'b0;
    case (level_reg)
      4'd1: begin
        head_zero = zero1[index_reg[4:1]];
        head_rep  = rep1[index_reg[4:1]];
        head_one  = one1[index_reg[4:1]];
      end
      4'd2: begin
        head_zero = zero2[index_reg[4:2]];
        head_rep  = rep2[index_reg[4:2]];
        head_one  = one2[index_reg[4:2]];
        head_spc  = spc2[index_reg[4:2]];
      end
      4'd3: begin
        head_zero = zero3[index_reg[4:3]];
        head_rep  = rep3[index_reg[4:3]];
        head_one  = one3[index_reg[4:3]];
        head_spc  = spc3[index_reg[4:3]];
      end
      4'd4: begin
        head_zero = zero4[index_reg[4]];
        head_rep  = rep4[index_reg[4]];
        head_one  = one4[index_reg[4]];
        head_spc  = spc4[index_reg[4]];
      end
      4'd5: begin
        head_zero = zero5[index_reg[9:5]];
        head_rep  = rep5[index_reg[9:5]];
      end
      4'd6: begin
        head_zero = zero6[index_reg[9:6]];
        head_rep  = rep6[index_reg[9:6]];
      end
      4'd7: begin
        head_zero = zero7[index_reg[9:7]];
        head_rep  = rep7[index_reg[9:7]];
      end
      4'd8: begin
        head_zero = zero8[index_reg[9:8]];
        head_rep  = rep8[index_reg[9:8]];
      end
      4'd9: begin
        head_zero = zero9[index_reg[9]];
        head_rep  = rep9[index_reg[9]];
      end
      default: begin
        head_zero = 1'b0;
        head_rep  = 1'b0;
      end
    endcase
  end

  // Walk every node that holds a parity-check position leaf by leaf
  wire [POS_W-1:0] node_high = {POS_W{1'b1}} << level_reg;
  reg pc_in_node;
  integer pc;

  always @* begin
    pc_in_node = 1'b0;
    for (pc = 0; pc < `OGC_NPC; pc = pc + 1) begin
      if (npc > pc[1:0] && ((pc_pos[pc*POS_W+:POS_W] ^ index_reg) & node_high) == {POS_W{1'b0}}) begin
        pc_in_node = 1'b1;
      end
    end
  end

  wire head_wide = head_one || head_spc;
  wire node_hit = !leaf_mode && !at_leaf && !pc_in_node && (head_zero || head_rep || head_wide);

  // The penalty sums add eight LLRs a cycle, P0 first, then P1. A rate-0 or repetition
  // chunk of up to eight LLRs holds the sums for three cycles and one of 16 for four, so
  // the next chunk waits and the node decides that much later.
  wire [1:0] head_extra = (!node_hit || head_wide) ? 2'd0 : (level_reg >= 4'd4) ? 2'd3 : 2'd2;
  wire [1:0] head_kind = head_zero ? NODE_RATE0 : head_rep ? NODE_REP :
      head_one ? NODE_RATE1 : NODE_SPC;

  // Hold a step that writes survivor rows until the rows of the last node are nearly in
  // A rate-1 or SPC node at L = 1 commits as soon as an information leaf decides.
  wire row_late = !at_leaf && (head_rep || (head_wide && log2l != 2'd0));
  wire row_step = at_leaf ? (leaf_kind == `OGC_LEAF_INFO) : (node_hit && !head_zero);
  // Hold a downlink step until the pattern walk has found a value for each of its rows
  wire [4:0] node_size = 5'd1 << level_reg[2:0];
  wire [4:0] step_rows = (at_leaf || head_rep) ? 5'd1 : head_spc ? node_size - 5'd1 : node_size;
  wire walk_hold = (ENABLE_SRCH != 0) && dl_mode && (walk_avail < step_rows);

  assign row_hold = row_step && ((row_late ? rows_many : rows_busy) || walk_hold);

  // Move the head past its last leaf after a leaf or the last chunk of a node
  wire [POS_W-1:0] head_last = index_reg | ~node_high;
  wire head_ends = (head_last == last_index);
  wire advance = issue && (at_leaf || (node_hit && chunk_reg == last_chunk));
  wire [POS_W-1:0] next_index = head_last + 1'b1;
  reg [LOG2N_W-1:0] next_level;
  integer bit_pos;

  // Find the level of the g that starts at the next index
  always @* begin
    next_level = {LOG2N_W{1'b0}};
    for (bit_pos = POS_W - 1; bit_pos >= 0; bit_pos = bit_pos - 1) begin
      if (next_index[bit_pos]) next_level = bit_pos[LOG2N_W-1:0];
    end
  end

  assign iss_valid  = issue;
  assign iss_leaf   = at_leaf;
  assign iss_g      = g_reg;
  assign iss_level  = level_reg;
  assign iss_chunk  = chunk_reg;
  assign rd_valid   = issue && reads_ram;
  assign rd_level   = src_level;
  assign rd_row     = chunk_reg;
  assign chan_rd_en = issue && reads_chan;

  // Combine the partial sums of a finished left child one chunk ahead of the g
  assign cmb_valid  = lead || (issue && g_stored && (chunk_reg != last_chunk));
  assign cmb_chunk  = lead ? 5'd0 : chunk_reg + 1'b1;

  // Mark the lead combine until the g issues
  always @(posedge clk) begin
    if (!rst_n || abort || state_reg != ST_WALK) begin
      lead_reg <= 1'b0;
    end else if (lead) begin
      lead_reg <= 1'b1;
    end else if (issue) begin
      lead_reg <= 1'b0;
    end
  end

  assign chan_rd_row = chunk_reg;

  // Pick the gap after the head's last issue and the drain before tree_done
  reg [3:0] advance_wait;
  reg [3:0] advance_drain;

  always @* begin
    if (at_leaf) begin
      advance_wait  = (leaf_kind == `OGC_LEAF_INFO) ? WAIT_INFO : 4'd0;
      advance_drain = (leaf_kind == `OGC_LEAF_INFO) ? DRAIN_INFO : DRAIN_FROZEN;
    end else begin
      advance_wait  = (head_zero ? WAIT_ZERO : head_rep ? WAIT_REP : WAIT_WIDE) + {2'd0, head_extra};
      advance_drain = (head_zero ? DRAIN_ZERO : head_rep ? DRAIN_REP : DRAIN_WIDE) + {2'd0, head_extra};
    end
  end

  // Walk the tree one operation or chunk a cycle
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= ST_IDLE;
      wait_reg  <= 4'd0;
      drain_reg <= 4'd0;
      tree_done <= 1'b0;
    end else begin
      tree_done <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_WALK;
            // Classify the first node of a 32-leaf code only once its mask word is back
            wait_reg  <= (!leaf_mode && log2n == 4'd5) ? WAIT_MASK : 4'd0;
          end
        end
        ST_WALK: begin
          if (wait_reg != 4'd0) begin
            wait_reg <= wait_reg - 1'b1;
          end else if (advance) begin
            wait_reg <= advance_wait;
            if (head_ends) begin
              state_reg <= ST_DRAIN;
              drain_reg <= advance_drain;
            end
          end
        end
        ST_DRAIN: begin
          // Let a node's splits, commit and survivor rows finish before the verdict
          if (drain_reg != 4'd1) begin
            drain_reg <= drain_reg - 1'b1;
          end else if (!node_active && !rows_pending) begin
            state_reg <= ST_IDLE;
            tree_done <= 1'b1;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Advance the operation at the head
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      level_reg <= log2n - 1'b1;
      chunk_reg <= 5'd0;
      g_reg     <= 1'b0;
      index_reg <= {POS_W{1'b0}};
    end else if (advance) begin
      index_reg <= next_index;
      level_reg <= next_level;
      g_reg     <= 1'b1;
      chunk_reg <= 5'd0;
    end else if (issue) begin
      if (chunk_reg == last_chunk) begin
        chunk_reg <= 5'd0;
        level_reg <= level_reg - 1'b1;
        g_reg     <= 1'b0;
      end else begin
        chunk_reg <= chunk_reg + 1'b1;
      end
    end
  end

  // Fetch the mask word whenever the head enters a new 32-leaf word
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_rd_en    <= 1'b0;
      mask_load_reg <= 1'b0;
    end else begin
      mask_rd_en    <= 1'b0;
      mask_load_reg <= mask_rd_en;
      if (state_reg == ST_IDLE && start) begin
        mask_rd_en   <= 1'b1;
        mask_rd_addr <= {`OGC_MASK_AW{1'b0}};
      end else if (advance && next_index[4:0] == 5'd0 && !head_ends) begin
        mask_rd_en   <= 1'b1;
        mask_rd_addr <= next_index[POS_W-1:5];
      end
    end
  end

  // Load the mask word
  always @(posedge clk) begin
    if (mask_load_reg) mask_word_reg <= mask_rd_data;
  end

  // Register the operation into the execute stage
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      ex_valid      <= 1'b0;
      ex_node       <= 1'b0;
      ex_node_first <= 1'b0;
    end else begin
      ex_valid      <= issue;
      ex_node       <= issue && node_hit;
      ex_node_first <= issue && node_hit && (chunk_reg == 5'd0);
    end
    ex_leaf       <= at_leaf;
    ex_g          <= g_reg;
    ex_level      <= level_reg;
    ex_leaf_kind  <= leaf_kind;
    ex_leaf_index <= index_reg;
  end

  // Leave the cycles after a rate-0 or repetition chunk free of issues
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      gap_reg <= 2'd0;
    end else if (issue) begin
      gap_reg <= head_extra;
    end else if (gap_reg != 2'd0) begin
      gap_reg <= gap_reg - 1'b1;
    end
  end

  // Decide the node two cycles after its last chunk leaves execute, once its sums are in
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      node_exec_last_reg <= 1'b0;
      late_reg           <= 2'd0;
      nd_load            <= 1'b0;
      nd_valid           <= 1'b0;
    end else begin
      node_exec_last_reg <= advance && !at_leaf;
      if (node_exec_last_reg) late_reg <= extra_reg;
      else if (late_reg != 2'd0) late_reg <= late_reg - 1'b1;
      nd_load <= (node_exec_last_reg && extra_reg == 2'd0) || (late_reg == 2'd1);
      nd_valid           <= nd_load;
    end
  end

  always @(posedge clk) begin
    if (advance && !at_leaf) begin
      nd_kind  <= head_kind;
      nd_level <= level_reg;
      nd_index <= head_last;
      extra_reg <= head_extra;
    end
  end

endmodule
