// LLR memory checker

`include "ogc_defines.vh"

module ogc_llr_chk #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [  `OGC_LOG2N_W-1:0] log2n,
    input wire                      rd_valid,
    input wire [  `OGC_LOG2N_W-1:0] rd_level,
    input wire [               4:0] rd_row,
    input wire                      ex_valid,
    input wire                      ex_leaf,
    input wire                      ex_g,
    input wire [  `OGC_LOG2N_W-1:0] ex_level,
    input wire                      iss_valid,
    input wire                      iss_leaf,
    input wire [  `OGC_LOG2N_W-1:0] iss_level,
    input wire [               4:0] iss_chunk,
    input wire                      wr_ram,
    input wire                      wr_odd,
    input wire                      clone,
    input wire [  SLOT_W*MAX_L-1:0] clone_parent,
    input wire [         MAX_L-1:0] clone_live,
    input wire [SLOT_W*MAX_L*9-1:0] ptr_reg
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam LEVELS = 9;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // One access per single-port bank and cycle
  a_bank_port :
  assert property (rd_valid && wr_ram |-> rd_level[0] != ex_level[0]);

  // Reads and writes stay inside the levels held in the banks
  a_read_level :
  assert property (rd_valid |-> rd_level >= 4 && rd_level <= 9 && rd_level < log2n);
  a_read_row :
  assert property (rd_valid |-> (rd_level == 4) ? rd_row == 0 : rd_row < (5'd1 << (rd_level - 4'd5)));
  a_write_level :
  assert property (ex_valid && !ex_leaf |-> ex_level < log2n);
  a_issue_chunk :
  assert property (iss_valid && !iss_leaf && iss_level <= 4 |-> iss_chunk == 0);
  a_issue_row :
  assert property (iss_valid && !iss_leaf && iss_level >= 5 |-> iss_chunk < (6'd2 << (iss_level - 4'd5)));
  a_write_port :
  assert property (wr_ram |-> ex_valid && !ex_leaf && ex_level >= 4 && wr_odd == ex_level[0]);

  // A clone never meets an operation
  a_clone_alone :
  assert property (clone |-> !ex_valid);

  // Shadow of the pointer table: every live path must read the physical slot
  // and write version that it had when it last wrote or was cloned
  reg first_chunk_reg;
  always @(posedge clk) first_chunk_reg <= iss_valid && !iss_leaf && iss_chunk == 0;
  wire codeword_start = ex_valid && !ex_leaf && !ex_g && (ex_level == log2n - 1'b1) && first_chunk_reg;
  wire [`OGC_LOG2N_W-1:0] read_level = ex_leaf ? 4'd1 : ex_level + 1'b1;
  wire shadow_read = ex_valid && (read_level < log2n) && (read_level <= LEVELS);

  integer version[1:LEVELS];
  integer want_slot[0:MAX_L-1][1:LEVELS];
  integer want_version[0:MAX_L-1][1:LEVELS];
  reg [MAX_L-1:0] live_shadow;
  reg read_ok;
  integer slot, level, parent;

  always @* begin
    read_ok = 1'b1;
    if (shadow_read) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (live_shadow[slot] &&
            (ptr_reg[(slot*LEVELS+read_level-1)*SLOT_W+:SLOT_W] != want_slot[slot][read_level] ||
             version[read_level] != want_version[slot][read_level])) begin
          read_ok = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || codeword_start) begin
      live_shadow <= {{(MAX_L - 1) {1'b0}}, 1'b1};
      for (level = 1; level <= LEVELS; level = level + 1) begin
        version[level] <= 0;
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          want_slot[slot][level]    <= -1;
          want_version[slot][level] <= -1;
        end
      end
    end
    if (rst_n && clone) begin
      live_shadow <= clone_live;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        parent = clone_parent[slot*SLOT_W+:SLOT_W];
        if (clone_live[slot]) begin
          for (level = 1; level <= LEVELS; level = level + 1) begin
            want_slot[slot][level]    <= want_slot[parent][level];
            want_version[slot][level] <= want_version[parent][level];
          end
        end
      end
    end else if (rst_n && ex_valid && !ex_leaf && ex_level >= 1 && ex_level <= LEVELS) begin
      version[ex_level] <= version[ex_level] + 1;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        want_slot[slot][ex_level]    <= slot;
        want_version[slot][ex_level] <= version[ex_level] + 1;
      end
    end
  end

  a_no_stale_read :
  assert property (shadow_read |-> read_ok);

endmodule
