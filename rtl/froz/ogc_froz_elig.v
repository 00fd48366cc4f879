// Code-construction eligibility of one polar index

`include "ogc_defines.vh"

module ogc_froz_elig (
    input  wire [  `OGC_POS_W-1:0] pos,
    input  wire [`OGC_LOG2N_W-1:0] log2n,
    input  wire [             1:0] rm_mode,
    input  wire [             4:0] bound_block,
    input  wire [             4:0] bound_offset,
    input  wire [    `OGC_K_W-1:0] prefix,
    output wire                    eligible
);

  `include "froz/ogc_sbi_table.vh"

  wire [`OGC_LOG2N_W-1:0] shift = log2n - 4'd5;
  wire [`OGC_POS_W:0] pos_wide = {1'b0, pos};
  wire in_range = ((pos_wide >> log2n) == {(`OGC_POS_W + 1) {1'b0}});

  // Split the index into sub-block and offset
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`OGC_POS_W-1:0] block_wide = pos >> shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] block = block_wide[4:0];
  wire [4:0] offset_mask = ~(5'h1f << shift);
  wire [4:0] offset = pos[4:0] & offset_mask;

  // Compare the coded-bit order with the rate-matching bound
  wire [4:0] sub_index = ogc_sbi_inverse(block);
  wire below = (sub_index < bound_block) || ((sub_index == bound_block) && (offset < bound_offset));
  wire in_prefix = ({1'b0, pos} < prefix);

  reg frozen;
  always @(*) begin
    case (rm_mode)
      `OGC_RM_PUNCTURE: frozen = below || in_prefix;
      `OGC_RM_SHORTEN:  frozen = !below;
      default:          frozen = 1'b0;
    endcase
  end

  assign eligible = in_range && !frozen;

endmodule
