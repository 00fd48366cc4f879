// Rate-recovery gather checker

module ogc_rrec_gather_chk (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire combine,
    input wire convert_reg,
    input wire read_valid_reg,
    input wire hold_reg,
    input wire store_reg,
    input wire busy_reg,
    input wire comb_in_valid,
    input wire comb_in_ready,
    input wire comb_out_valid,
    input wire comb_out_ready,
    input wire chan_wr_en
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen || flush);

  // A held row keeps its accumulators: no read lands and no half finishes
  a_hold_frozen :
  assert property (hold_reg |-> !read_valid_reg && !convert_reg);
  a_hold_busy :
  assert property (hold_reg |-> busy_reg);

  // Without combining a row leaves in the cycle that it is done
  a_bypass :
  assert property (!combine |-> !hold_reg && !store_reg && !busy_reg);
  a_comb_off :
  assert property (!combine |-> !comb_in_valid);

  // The combining store holds at most one row, and returns only that row
  a_comb_order :
  assert property (comb_out_valid && comb_out_ready |->
                   store_reg || (comb_in_valid && comb_in_ready));
  a_store_one :
  assert property (comb_in_valid |-> !store_reg);
  a_write_from_store :
  assert property (combine && chan_wr_en |-> comb_out_valid && comb_out_ready);

  // Cover a row that waits in the store and one that passes straight back
  c_store_wait :
  cover property (store_reg && !comb_out_valid);
  c_store_through :
  cover property (comb_in_valid && comb_in_ready && comb_out_valid && comb_out_ready);

endmodule
