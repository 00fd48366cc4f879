// Context end against the record

`include "ogc_defines.vh"

module ogc_comb_end_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     end_valid,
    input wire [              1:0] end_code,
    input wire [   `OGC_JOB_W-1:0] done_id,
    input wire [`OGC_STATUS_W-1:0] done_status,
    input wire [    `OGC_JOBS-1:0] entry_abort
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // The end goes out with the hand-over, when the abort flag of the entry is
  // final, so a job recorded ABORTED never keeps its context and a CRC fail
  // keeps it otherwise
  a_end_aborted_free: assert property (end_valid && entry_abort[done_id] |-> end_code != `OGC_COMB_END_KEEP);
  a_end_fail_keep: assert property (end_valid && !entry_abort[done_id] && done_status == `OGC_ST_CRC_FAIL |->
                                    end_code == `OGC_COMB_END_KEEP);

endmodule

bind ogc_top ogc_comb_end_chk u_comb_end_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .end_valid  (u_seq.comb_end_valid),
    .end_code   (u_seq.comb_end_code),
    .done_id    (u_seq.dec_done_id),
    .done_status(u_seq.dec_done_status),
    .entry_abort(u_jobq.entry_abort_reg)
);
