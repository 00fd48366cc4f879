// Partial-sum store checker

`include "ogc_defines.vh"

module ogc_psum_store_chk #(
    parameter MAX_L = 8
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    init,
    input wire                    abort,
    input wire                    cmb_valid,
    input wire [`OGC_LOG2N_W-1:0] cmb_level,
    input wire [             4:0] cmb_chunk,
    input wire                    ex_valid_reg,
    input wire [`OGC_LOG2N_W-1:0] ex_level_reg,
    input wire [             3:0] use_next,
    input wire [             3:0] use_reg,
    input wire [             3:0] zero_reg,
    input wire [  16*MAX_L*4-1:0] picked,
    input wire                    node_commit,
    input wire [`OGC_LOG2N_W-1:0] node_level,
    input wire                    clone
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen || abort);

  // One access per single-port bank and cycle: the level written is never read
  a_bank_port :
  assert property (ex_valid_reg && ex_level_reg >= 5 && ex_level_reg <= 8 |->
                   !use_next[ex_level_reg-5]);

  // A combine pass covers its level in chunk order, one chunk ahead of the g
  a_combine_level :
  assert property (cmb_valid |-> cmb_level >= 5 && cmb_level <= 9);
  a_combine_chunk :
  assert property (cmb_valid |-> cmb_chunk < (6'd1 << (cmb_level - 4'd4)));
  a_combine_step :
  assert property (cmb_valid && cmb_chunk != 0 |-> ex_level_reg == cmb_level);

  // Zero flags of the stored levels below a simplified node
  // A node commit flags every stored level below the node, the next combine that writes a
  // level clears its flag, and a combine reads a flagged level as zero.
  genvar gk;
  generate
    for (gk = 5; gk <= 8; gk = gk + 1) begin : g_flag
      a_flag_set :
      assert property (node_commit && node_level > gk |=> zero_reg[gk-5]);
      a_flag_clear :
      assert property (ex_valid_reg && ex_level_reg == gk |=> !zero_reg[gk-5]);
      a_flag_hold :
      assert property (!init && !node_commit && !(ex_valid_reg && ex_level_reg == gk) |=> $stable(
          zero_reg[gk-5]
      ));
      a_flag_read :
      assert property (use_reg[gk-5] && zero_reg[gk-5] |-> picked[(gk-5)*16*MAX_L+:16*MAX_L] == '0);
    end
  endgenerate

  // A node commit never meets the execute of a combine
  a_commit_alone :
  assert property (node_commit |-> !ex_valid_reg);

  // A clone may meet the read of a combine but never its execute, which reads the table
  a_clone_alone :
  assert property (clone |-> !ex_valid_reg);

endmodule
