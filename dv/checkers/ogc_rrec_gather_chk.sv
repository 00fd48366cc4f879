// Rate-recovery gather checker

module ogc_rrec_gather_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       flush,
    input wire       combine,
    input wire       half_done,
    input wire       row_done,
    input wire       sum_valid_reg,
    input wire       sum_take,
    input wire       comb_in_valid,
    input wire       comb_out_valid,
    input wire       comb_out_ready,
    input wire [2:0] flag_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // A finished half never overwrites a row that is still waiting
  a_half_free :
  assert property (half_done |-> !sum_valid_reg || sum_take);
  a_row_free :
  assert property (row_done |-> !sum_valid_reg || sum_take);

  // Without combining a row leaves the cycle after it is done
  a_bypass_take :
  assert property (!combine && sum_valid_reg |-> sum_take);

  // The combining store returns only rows it was given
  a_comb_order :
  assert property (comb_out_valid && comb_out_ready |-> flag_count != 3'd0);
  a_comb_off :
  assert property (!combine |-> !comb_in_valid);

endmodule
