// Rate-1 and SPC node registers and ranking

`include "ogc_defines.vh"

module ogc_dec_split #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             init,
    input  wire [                      1:0] log2l,
    input  wire                             nd_load,
    input  wire                             nd_valid,
    input  wire [                      1:0] nd_kind,
    input  wire [                      2:0] nd_level,
    input  wire [  16*`OGC_LLR_W*MAX_L-1:0] node_llr,
    input  wire                             info_done,
    input  wire [         SLOT_W*MAX_L-1:0] info_parent,
    input  wire [                MAX_L-1:0] info_bit,
    input  wire [                MAX_L-1:0] info_live,
    output wire                             llr_hold,
    output wire                             busy,
    output wire                             active,
    output reg                              sp_valid,
    output reg                              sp_zero,
    output reg  [ (`OGC_LLR_W-1)*MAX_L-1:0] sp_keep,
    output reg  [     `OGC_LLR_W*MAX_L-1:0] sp_flip,
    output wire                             nc_valid,
    output wire                             nc_spc,
    output wire [             16*MAX_L-1:0] nc_code,
    output wire [         SLOT_W*MAX_L-1:0] nc_entry
);

  localparam LLR_W = `OGC_LLR_W;
  localparam MAG_W = LLR_W - 1;
  localparam SPLIT_W = LLR_W;
  localparam LANES = 16;
  localparam HALF = LANES / 2;
  localparam [1:0] NODE_SPC = 2'd3;

  wire                    wide_load = nd_load && nd_kind[1];
  wire                    entry = nd_valid && nd_kind[1];
  wire                    kind_spc = (nd_kind == NODE_SPC);

  reg                     active_reg;
  reg                     spc_reg;
  reg  [             3:0] split_reg;
  reg  [             3:0] splits_reg;
  reg                     commit_reg;
  reg                     delay1_reg;
  reg                     delay2_reg;
  reg                     split1_reg;
  reg                     split2_reg;
  reg                     phase_b_reg;
  reg                     first_search_reg;

  // Node registers per slot
  reg  [    16*MAX_L-1:0] beta_reg;
  reg  [SLOT_W*MAX_L-1:0] entry_reg;
  reg  [       MAX_L-1:0] tau_reg;

  // Ranking per entry slot: positions taken, the first position, the next one, and the
  // winner of the last half searched
  reg  [    16*MAX_L-1:0] used_reg;
  reg  [     4*MAX_L-1:0] first_pos_reg;
  reg  [ MAG_W*MAX_L-1:0] first_mag_reg;
  reg  [     4*MAX_L-1:0] next_pos_reg;
  reg  [ MAG_W*MAX_L-1:0] next_mag_reg;
  reg  [       MAX_L-1:0] part_valid_reg;
  reg  [     3*MAX_L-1:0] part_pos_reg;
  reg  [ MAG_W*MAX_L-1:0] part_mag_reg;

  integer slot, lane, src, node;

  // Count the splits of the node: min(L - 1, Nv) for rate-1, min(L, Nv) - 1 for SPC
  wire [4:0] node_size = 5'd1 << nd_level;
  wire [4:0] list_size = 5'd1 << log2l;
  wire [4:0] smaller = (list_size < node_size) ? list_size : node_size;
  wire [4:0] one_count = (list_size - 1'b1 < node_size) ? list_size - 1'b1 : node_size;
  wire [4:0] split_count = kind_spc ? smaller - 1'b1 : one_count;
  wire last_split = (split_reg + 1'b1 == splits_reg);

  // Mark the lanes of the node, from its level one cycle ahead of the load
  reg [LANES-1:0] lane_reg;

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) lane_reg[lane] <= (lane < node_size);
  end

  // Search one half of every entry slot a cycle, the lower lanes first
  // The node unit swaps the halves of its LLR register every cycle of the node, so the
  // lower half holds lanes 0 to 7 in the first cycle of a search and lanes 8 to 15 in
  // the second. A search starts at the load, one cycle after the entry of an SPC node and
  // two cycles after every split, so that its result replaces the split's position in
  // the cycle of the split's info_done, after the flip has read it.
  wire search_a = wide_load || (delay1_reg && spc_reg) || split2_reg;
  wire fresh = nd_load || first_search_reg;

  reg [MAG_W:0] tree_mag[0:14];
  reg [2:0] tree_pos[0:14];
  reg [MAX_L-1:0] half_valid;
  reg [3*MAX_L-1:0] half_pos;
  reg [MAG_W*MAX_L-1:0] half_mag;
  reg [15:0] lane_open;
  reg [LLR_W-1:0] value;
  reg [MAG_W-1:0] magnitude;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_open[lane] = lane_reg[lane] && (fresh || !used_reg[slot*16+lane]);
      end
      for (lane = 0; lane < HALF; lane = lane + 1) begin
        value = node_llr[(slot*LANES+lane)*LLR_W+:LLR_W];
        magnitude = value[LLR_W-1] ? ~value[MAG_W-1:0] + 1'b1 : value[MAG_W-1:0];
        tree_mag[7+lane] = {!(phase_b_reg ? lane_open[HALF+lane] : lane_open[lane]), magnitude};
        tree_pos[7+lane] = lane[2:0];
      end
      for (node = 6; node >= 0; node = node - 1) begin
        if (tree_mag[2*node+1] <= tree_mag[2*node+2]) begin
          tree_mag[node] = tree_mag[2*node+1];
          tree_pos[node] = tree_pos[2*node+1];
        end else begin
          tree_mag[node] = tree_mag[2*node+2];
          tree_pos[node] = tree_pos[2*node+2];
        end
      end
      half_valid[slot] = !tree_mag[0][MAG_W];
      half_pos[slot*3+:3] = tree_pos[0];
      half_mag[slot*MAG_W+:MAG_W] = tree_mag[0][MAG_W-1:0];
    end
  end

  // Take the lower half's winner unless the upper half holds a smaller magnitude
  reg [4*MAX_L-1:0] found_pos;
  reg [MAG_W*MAX_L-1:0] found_mag;
  reg lower;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      lower = part_valid_reg[slot] &&
          (!half_valid[slot] || part_mag_reg[slot*MAG_W+:MAG_W] <= half_mag[slot*MAG_W+:MAG_W]);
      found_pos[slot*4+:4] = lower ? {1'b0, part_pos_reg[slot*3+:3]} : {1'b1, half_pos[slot*3+:3]};
      found_mag[slot*MAG_W+:MAG_W] = lower ? part_mag_reg[slot*MAG_W+:MAG_W] :
          half_mag[slot*MAG_W+:MAG_W];
    end
  end

  // Keep the first position and the next, and mark every found position taken
  always @(posedge clk) begin
    if (phase_b_reg) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          used_reg[slot*16+lane] <= (!first_search_reg && used_reg[slot*16+lane]) ||
              (found_pos[slot*4+:4] == lane[3:0]);
        end
      end
    end
    part_valid_reg <= half_valid;
    part_pos_reg   <= half_pos;
    part_mag_reg   <= half_mag;
    if (phase_b_reg && first_search_reg) begin
      first_pos_reg <= found_pos;
      first_mag_reg <= found_mag;
    end
    if (phase_b_reg && !(first_search_reg && spc_reg)) begin
      next_pos_reg <= found_pos;
      next_mag_reg <= found_mag;
    end
  end

  // Read the ranking of every slot's entry slot
  reg [   MAG_W*MAX_L-1:0] own_next_mag;
  reg [   MAG_W*MAX_L-1:0] own_first_mag;
  reg [       4*MAX_L-1:0] own_next_pos;
  reg [       4*MAX_L-1:0] own_first_pos;
  reg [         MAG_W-1:0] next_mag;
  reg [         MAG_W-1:0] first_mag;
  reg [           MAG_W:0] plus;
  reg [           MAG_W:0] minus;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      own_next_mag[slot*MAG_W+:MAG_W]  = {MAG_W{1'b0}};
      own_first_mag[slot*MAG_W+:MAG_W] = {MAG_W{1'b0}};
      own_next_pos[slot*4+:4]          = 4'd0;
      own_first_pos[slot*4+:4]         = 4'd0;
      for (src = 0; src < MAX_L; src = src + 1) begin
        if (entry_reg[slot*SLOT_W+:SLOT_W] == src[SLOT_W-1:0]) begin
          own_next_mag[slot*MAG_W+:MAG_W]  = next_mag_reg[src*MAG_W+:MAG_W];
          own_first_mag[slot*MAG_W+:MAG_W] = first_mag_reg[src*MAG_W+:MAG_W];
          own_next_pos[slot*4+:4]          = next_pos_reg[src*4+:4];
          own_first_pos[slot*4+:4]         = first_pos_reg[src*4+:4];
        end
      end
    end
  end

  // Price the split: keep and flip, with the parity fix folded into split 0
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      next_mag = own_next_mag[slot*MAG_W+:MAG_W];
      first_mag = own_first_mag[slot*MAG_W+:MAG_W];
      plus = {1'b0, next_mag} + {1'b0, first_mag};
      minus = {1'b0, next_mag} - {1'b0, first_mag};
      sp_keep[slot*MAG_W+:MAG_W] = {MAG_W{1'b0}};
      if (sp_zero) begin
        sp_keep[slot*MAG_W+:MAG_W] = first_mag & {MAG_W{tau_reg[slot]}};
        sp_flip[slot*SPLIT_W+:SPLIT_W] = {1'b0, sp_keep[slot*MAG_W+:MAG_W]};
      end else if (!spc_reg) begin
        sp_flip[slot*SPLIT_W+:SPLIT_W] = {1'b0, next_mag};
      end else if (split_reg == 4'd0 && tau_reg[slot]) begin
        sp_keep[slot*MAG_W+:MAG_W] = first_mag;
        sp_flip[slot*SPLIT_W+:SPLIT_W] = {1'b0, next_mag};
      end else begin
        sp_flip[slot*SPLIT_W+:SPLIT_W] = tau_reg[slot] ? minus : plus;
      end
    end
  end

  // Step through the node: load, entry, splits four cycles apart, then the commit
  // The first split of an SPC node waits two cycles more for the second position.
  always @(posedge clk) begin
    if (!rst_n || init) begin
      active_reg       <= 1'b0;
      sp_valid         <= 1'b0;
      sp_zero          <= 1'b0;
      commit_reg       <= 1'b0;
      delay1_reg       <= 1'b0;
      delay2_reg       <= 1'b0;
      split1_reg       <= 1'b0;
      split2_reg       <= 1'b0;
      phase_b_reg      <= 1'b0;
      first_search_reg <= 1'b0;
    end else begin
      sp_valid <= (entry && !kind_spc && split_count != 5'd0) ||
          (delay2_reg && spc_reg && splits_reg != 4'd0) || (active_reg && info_done && !last_split);
      commit_reg <= (entry && split_count == 5'd0) || (active_reg && info_done && last_split);
      sp_zero <= entry && split_count == 5'd0;
      delay1_reg <= entry;
      delay2_reg <= delay1_reg;
      split1_reg <= sp_valid;
      split2_reg <= split1_reg;
      phase_b_reg <= search_a;
      first_search_reg <= wide_load;
      if (entry) active_reg <= 1'b1;
      else if (commit_reg) active_reg <= 1'b0;
    end
    if (wide_load) begin
      spc_reg    <= kind_spc;
      splits_reg <= split_count[3:0];
      split_reg  <= 4'd0;
    end else if (active_reg && info_done) begin
      split_reg <= split_reg + 1'b1;
    end
  end

  // Take the hard decisions at the load, flip the first position of an odd SPC word at
  // the entry, then copy the node registers of the parent and apply the flip
  reg [    16*MAX_L-1:0] beta_next;
  reg [SLOT_W*MAX_L-1:0] entry_next;
  reg [       MAX_L-1:0] tau_next;
  reg [            15:0] signs;
  reg [            15:0] flip_mask;
  reg [            15:0] fix_mask;
  reg [             3:0] parent_cur;
  reg [             3:0] parent_first;

  always @* begin
    beta_next  = beta_reg;
    entry_next = entry_reg;
    tau_next   = tau_reg;
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        signs[lane] = node_llr[(slot*LANES+lane)*LLR_W+LLR_W-1];
        fix_mask[lane] = (found_pos[slot*4+:4] == lane[3:0]);
      end
      parent_cur   = 4'd0;
      parent_first = 4'd0;
      flip_mask    = 16'd0;
      if (wide_load) begin
        beta_next[slot*16+:16] = signs & lane_reg;
        entry_next[slot*SLOT_W+:SLOT_W] = slot[SLOT_W-1:0];
        tau_next[slot] = kind_spc && ^(signs & lane_reg);
      end else if (entry) begin
        beta_next[slot*16+:16] = beta_reg[slot*16+:16] ^ (fix_mask & {16{tau_reg[slot]}});
      end else if (active_reg && info_done && info_live[slot]) begin
        for (src = 0; src < MAX_L; src = src + 1) begin
          if (info_parent[slot*SLOT_W+:SLOT_W] == src[SLOT_W-1:0]) begin
            beta_next[slot*16+:16] = beta_reg[src*16+:16];
            entry_next[slot*SLOT_W+:SLOT_W] = entry_reg[src*SLOT_W+:SLOT_W];
            tau_next[slot] = tau_reg[src] ^ (spc_reg && info_bit[slot]);
            parent_cur = own_next_pos[src*4+:4];
            parent_first = own_first_pos[src*4+:4];
          end
        end

        // Flip the split position, and the least reliable one too in an SPC node
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          flip_mask[lane] = info_bit[slot] &&
              ((parent_cur == lane[3:0]) || (spc_reg && parent_first == lane[3:0]));
        end
        beta_next[slot*16+:16] = beta_next[slot*16+:16] ^ flip_mask;
      end
    end
  end

  always @(posedge clk) begin
    beta_reg  <= beta_next;
    entry_reg <= entry_next;
    tau_reg   <= tau_next;
  end

  // Keep the node LLRs from the load to the commit
  assign llr_hold = wide_load || entry || active_reg;
  assign busy     = active_reg && !commit_reg;
  assign active   = active_reg;
  assign nc_valid = commit_reg;
  assign nc_spc   = spc_reg;
  assign nc_code  = beta_reg;
  assign nc_entry = entry_reg;

endmodule
