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
    output wire [`OGC_NODE_PEN_W*MAX_L-1:0] sp_keep,
    output wire [`OGC_NODE_PEN_W*MAX_L-1:0] sp_flip,
    output wire                             nc_valid,
    output wire                             nc_spc,
    output wire [             16*MAX_L-1:0] nc_code,
    output wire [         SLOT_W*MAX_L-1:0] nc_entry
);

  localparam LLR_W = `OGC_LLR_W;
  localparam MAG_W = LLR_W - 1;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam LANES = 16;
  localparam [1:0] NODE_SPC = 2'd3;

  wire                    wide_load = nd_load && nd_kind[1];
  wire                    entry = nd_valid && nd_kind[1];

  reg                     active_reg;
  reg                     spc_reg;
  reg  [             3:0] split_reg;
  reg  [             3:0] splits_reg;
  reg                     commit_reg;
  reg  [       LANES-1:0] lane_reg;

  // Node registers per slot
  reg  [    16*MAX_L-1:0] beta_reg;
  reg  [SLOT_W*MAX_L-1:0] entry_reg;
  reg  [       MAX_L-1:0] tau_reg;

  // Ranking per entry slot: positions in use, the next position and the first
  reg  [    16*MAX_L-1:0] used_reg;
  reg  [     4*MAX_L-1:0] next_pos_reg;
  reg  [ MAG_W*MAX_L-1:0] next_mag_reg;
  reg  [     4*MAX_L-1:0] first_pos_reg;
  reg  [ MAG_W*MAX_L-1:0] first_mag_reg;

  integer slot, lane, src;

  // Count the splits of the node: min(L - 1, Nv) for rate-1, min(L, Nv) - 1 for SPC
  wire [4:0] node_size = 5'd1 << nd_level;
  wire [4:0] list_size = 5'd1 << log2l;
  wire [4:0] smaller = (list_size < node_size) ? list_size : node_size;
  wire [4:0] one_count = (list_size - 1'b1 < node_size) ? list_size - 1'b1 : node_size;
  wire [4:0] split_count = (nd_kind == NODE_SPC) ? smaller - 1'b1 : one_count;
  wire last_split = (split_reg + 1'b1 == splits_reg);

  // Find the least reliable unused position of every entry slot, the lower one on a tie
  reg [MAG_W:0] tree_mag[0:30];
  reg [3:0] tree_pos[0:30];
  reg [4*MAX_L-1:0] found_pos;
  reg [MAG_W*MAX_L-1:0] found_mag;
  integer node;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        tree_mag[15+lane] = {
          wide_load ? (lane >= node_size) : (!lane_reg[lane] || used_reg[slot*16+lane]),
          node_llr[(slot*LANES+lane)*LLR_W+:MAG_W]
        };
        tree_pos[15+lane] = lane[3:0];
      end
      for (node = 14; node >= 0; node = node - 1) begin
        if (tree_mag[2*node+1] <= tree_mag[2*node+2]) begin
          tree_mag[node] = tree_mag[2*node+1];
          tree_pos[node] = tree_pos[2*node+1];
        end else begin
          tree_mag[node] = tree_mag[2*node+2];
          tree_pos[node] = tree_pos[2*node+2];
        end
      end
      found_pos[slot*4+:4] = tree_pos[0];
      found_mag[slot*MAG_W+:MAG_W] = tree_mag[0][MAG_W-1:0];
    end
  end

  // Search once at the load, once more at the entry of an SPC node and after every split
  wire search = wide_load || (entry && nd_kind == NODE_SPC) || (active_reg && info_done);

  always @(posedge clk) begin
    if (search) begin
      next_pos_reg <= found_pos;
      next_mag_reg <= found_mag;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (wide_load) used_reg[slot*16+lane] <= (found_pos[slot*4+:4] == lane[3:0]);
          else if (found_pos[slot*4+:4] == lane[3:0]) used_reg[slot*16+lane] <= 1'b1;
        end
      end
    end
    if (wide_load) begin
      first_pos_reg <= found_pos;
      first_mag_reg <= found_mag;
      for (lane = 0; lane < LANES; lane = lane + 1) lane_reg[lane] <= lane < node_size;
    end
  end

  // Read the ranking of every slot's entry slot
  reg [      MAG_W-1:0] own_next_mag;
  reg [      MAG_W-1:0] own_first_mag;
  reg [            3:0] own_next_pos;
  reg [            3:0] own_first_pos;
  reg [   16*MAX_L-1:0] flip_mask;
  reg [        MAG_W:0] plus;
  reg [        MAG_W:0] minus;
  reg [PEN_W*MAX_L-1:0] keep_next;
  reg [PEN_W*MAX_L-1:0] flip_next;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      own_next_mag  = {MAG_W{1'b0}};
      own_first_mag = {MAG_W{1'b0}};
      own_next_pos  = 4'd0;
      own_first_pos = 4'd0;
      for (src = 0; src < MAX_L; src = src + 1) begin
        if (entry_reg[slot*SLOT_W+:SLOT_W] == src[SLOT_W-1:0]) begin
          own_next_mag  = next_mag_reg[src*MAG_W+:MAG_W];
          own_first_mag = first_mag_reg[src*MAG_W+:MAG_W];
          own_next_pos  = next_pos_reg[src*4+:4];
          own_first_pos = first_pos_reg[src*4+:4];
        end
      end

      // Flip the split position, and the least reliable one too in an SPC node
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        flip_mask[slot*16+lane] = (own_next_pos == lane[3:0]) || (spc_reg && own_first_pos == lane[3:0]);
      end

      // Price the split: keep and flip, with the parity fix folded into split 0
      plus = {1'b0, own_next_mag} + {1'b0, own_first_mag};
      minus = {1'b0, own_next_mag} - {1'b0, own_first_mag};
      keep_next[slot*PEN_W+:PEN_W] = {PEN_W{1'b0}};
      if (!spc_reg) begin
        flip_next[slot*PEN_W+:PEN_W] = {{(PEN_W - MAG_W) {1'b0}}, own_next_mag};
      end else if (split_reg == 4'd0 && tau_reg[slot]) begin
        keep_next[slot*PEN_W+:PEN_W] = {{(PEN_W - MAG_W) {1'b0}}, own_first_mag};
        flip_next[slot*PEN_W+:PEN_W] = {{(PEN_W - MAG_W) {1'b0}}, own_next_mag};
      end else begin
        flip_next[slot*PEN_W+:PEN_W] = {{(PEN_W - MAG_W - 1) {1'b0}}, tau_reg[slot] ? minus : plus};
      end
    end
  end

  // Step through the node: entry, splits four cycles apart, then the commit
  always @(posedge clk) begin
    if (!rst_n || init) begin
      active_reg <= 1'b0;
      sp_valid   <= 1'b0;
      sp_zero    <= 1'b0;
      commit_reg <= 1'b0;
    end else begin
      sp_valid   <= (entry && split_count != 5'd0) || (active_reg && info_done && !last_split);
      commit_reg <= (entry && split_count == 5'd0) || (active_reg && info_done && last_split);
      sp_zero    <= entry && split_count == 5'd0;
      if (entry) active_reg <= 1'b1;
      else if (commit_reg) active_reg <= 1'b0;
    end
    if (entry) begin
      spc_reg    <= nd_kind == NODE_SPC;
      splits_reg <= split_count[3:0];
      split_reg  <= 4'd0;
    end else if (active_reg && info_done) begin
      split_reg <= split_reg + 1'b1;
    end
  end

  // Price the split from the registers as they are after the last one
  assign sp_keep = keep_next;
  assign sp_flip = flip_next;

  // Enter the node, then copy the node registers of the parent and apply the flip
  reg [    16*MAX_L-1:0] beta_next;
  reg [SLOT_W*MAX_L-1:0] entry_next;
  reg [       MAX_L-1:0] tau_next;
  reg [            15:0] signs;
  reg                    parity;

  always @* begin
    beta_next  = beta_reg;
    entry_next = entry_reg;
    tau_next   = tau_reg;
    signs      = 16'd0;
    parity     = 1'b0;
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (entry) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          signs[lane] = node_llr[(slot*LANES+lane)*LLR_W+LLR_W-1];
        end
        parity = ^(signs & lane_reg);
        entry_next[slot*SLOT_W+:SLOT_W] = slot[SLOT_W-1:0];
        tau_next[slot] = (nd_kind == NODE_SPC) && parity;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          beta_next[slot*16+lane] = signs[lane] ^
              ((nd_kind == NODE_SPC) && parity && first_pos_reg[slot*4+:4] == lane[3:0]);
        end
      end else if (active_reg && info_done && info_live[slot]) begin
        for (src = 0; src < MAX_L; src = src + 1) begin
          if (info_parent[slot*SLOT_W+:SLOT_W] == src[SLOT_W-1:0]) begin
            beta_next[slot*16+:16] = beta_reg[src*16+:16] ^ ({16{info_bit[slot]}} & flip_mask[src*16+:16]);
            entry_next[slot*SLOT_W+:SLOT_W] = entry_reg[src*SLOT_W+:SLOT_W];
            tau_next[slot] = tau_reg[src] ^ (spc_reg && info_bit[slot]);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    beta_reg  <= beta_next;
    entry_reg <= entry_next;
    tau_reg   <= tau_next;
  end

  // Hold the node LLRs from the load to the commit
  assign llr_hold = wide_load || entry || active_reg;
  assign busy     = active_reg && !commit_reg;
  assign active   = active_reg;
  assign nc_valid = commit_reg;
  assign nc_spc   = spc_reg;
  assign nc_code  = beta_reg;
  assign nc_entry = entry_reg;

endmodule
