// Decoder core checker

`include "ogc_defines.vh"

module ogc_dec_chk #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  dec_start,
    input wire                  dec_abort,
    input wire                  dec_busy,
    input wire                  go_reg,
    input wire [           1:0] log2l_reg,
    input wire                  verdict_valid,
    input wire                  tb_valid,
    input wire [`OGC_POS_W-1:0] tb_index,
    input wire                  tb_done,
    input wire                  info_done,
    input wire [     MAX_L-1:0] info_live,
    input wire [     MAX_L-1:0] live
);

  // Hold the disable one cycle past an abort, whose effect shows a cycle later
  reg abort_reg;

  always @(posedge clk) begin
    abort_reg <= rst_n && dec_abort;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dec_abort || abort_reg);

  // Live paths after each information leaf
  integer info_count;
  integer live_expect;
  integer list_size;

  always @(posedge clk) begin
    if (!rst_n || go_reg) begin
      info_count  <= 0;
      live_expect <= 1;
    end else if (info_done) begin
      info_count  <= info_count + 1;
      live_expect <= (info_count + 1 >= log2l_reg) ? (1 << log2l_reg) : (1 << (info_count + 1));
    end
  end

  a_live_count :
  assert property (info_done |=> $countones(live) == live_expect);
  a_live_below_l :
  assert property (info_done |-> (info_live >> (1 << log2l_reg)) == 0);

  // Start, verdict and traceback order
  a_start_idle :
  assert property (dec_start |-> !dec_busy);
  a_verdict_pulse :
  assert property (verdict_valid |=> !verdict_valid);
  a_verdict_busy :
  assert property (verdict_valid |-> dec_busy);
  a_tb_busy :
  assert property (tb_valid |-> dec_busy);
  a_tb_step :
  assert property (tb_valid && tb_index != 0 |=> tb_valid && tb_index == $past(tb_index) - 1);
  a_tb_last :
  assert property (tb_valid && tb_index == 0 |=> tb_done && !tb_valid);
  a_done_idle :
  assert property (tb_done |=> !dec_busy);
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dec_abort |=> !dec_busy);

endmodule
