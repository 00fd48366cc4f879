// CRC verdict cover points

module ogc_cover_verdict #(
    parameter MAX_L       = 8,
    parameter ENABLE_SRCH = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             scan_last,
    input wire [      1:0] state,
    input wire [MAX_L-1:0] live,
    input wire [MAX_L-1:0] crc_ok,
    input wire             init,
    input wire             dl,
    input wire             dl_full,
    input wire             judge_reg,
    input wire             info_done,
    input wire             nc_valid,
    input wire             row_drain,
    input wire             row_write,
    input wire             verdict_valid,
    input wire             verdict_pass,
    input wire             verdict_early,
    input wire [      1:0] verdict_rnti
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam [1:0] ST_SCAN = 2'd1;

  // Paths passing the CRC when the verdict is given
  wire verdict = state == ST_SCAN && scan_last;
  cp_psum_multi_pass: cover property (verdict && $countones(live & crc_ok) >= 2);
  cp_psum_no_pass: cover property (verdict && (live & crc_ok) == {MAX_L{1'b0}});

  // Mark whether the last rows came from a leaf or repetition node, or from a node commit
  reg last_leaf_reg;

  always @(posedge clk) begin
    if (!rst_n || init) last_leaf_reg <= 1'b0;
    else if (row_write) last_leaf_reg <= info_done;
  end

  // Downlink stops and hits, only where the search is built
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      wire no_rnti = (live & crc_ok) == {MAX_L{1'b0}};
      cp_dl_early_leaf: cover property (verdict_valid && verdict_early && last_leaf_reg);
      cp_dl_early_commit: cover property (verdict_valid && verdict_early && !last_leaf_reg);
      cp_dl_full_no_stop: cover property (dl && dl_full && judge_reg && no_rnti);

      covergroup cg_dl_hit @(posedge clk iff (rst_n && dl && verdict_valid && verdict_pass));
        cp_dl_hit_rnti: coverpoint verdict_rnti {bins r0 = {0}; bins r1 = {1}; bins r2 = {2}; bins r3 = {3};}
      endgroup

      cg_dl_hit cg_dl_hit_inst = new;
    end
  endgenerate

endmodule

bind ogc_psum_trace ogc_cover_verdict #(
    .MAX_L      (MAX_L),
    .ENABLE_SRCH(ENABLE_SRCH)
) u_cover_verdict (
    .state(state_reg),
    .scan_last(scan_last),
    .*
);
