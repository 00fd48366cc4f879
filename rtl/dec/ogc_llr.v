// LLR memory, pointer table and f/g array

`include "ogc_defines.vh"

module ogc_llr #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           init,
    input  wire [       `OGC_LOG2N_W-1:0] log2n,
    input  wire                           iss_valid,
    input  wire                           iss_leaf,
    input  wire                           iss_g,
    input  wire [       `OGC_LOG2N_W-1:0] iss_level,
    input  wire [                    4:0] iss_chunk,
    input  wire                           rd_valid,
    input  wire [       `OGC_LOG2N_W-1:0] rd_level,
    input  wire [                    4:0] rd_row,
    input  wire                           ex_valid,
    input  wire                           ex_leaf,
    input  wire                           ex_g,
    input  wire [       `OGC_LOG2N_W-1:0] ex_level,
    input  wire [    `OGC_CHAN_ROW_W-1:0] chan_rd_data,
    input  wire [           16*MAX_L-1:0] psum_g,
    input  wire [              MAX_L-1:0] leaf_psum,
    input  wire                           clone,
    input  wire [       SLOT_W*MAX_L-1:0] clone_parent,
    input  wire [              MAX_L-1:0] clone_live,
    output wire [   `OGC_LLR_W*MAX_L-1:0] leaf_llr,
    output wire [16*`OGC_LLR_W*MAX_L-1:0] ex_fg
);

  localparam LLR_W = `OGC_LLR_W;
  localparam CH_W = `OGC_LLR_CH_W;
  localparam LOG2N_W = `OGC_LOG2N_W;
  localparam ROW_W = 16 * LLR_W;
  localparam BANK_W = ROW_W * MAX_L;
  localparam ODD_DEPTH = 21;
  localparam EVEN_DEPTH = 11;
  localparam LEVELS = 9;

  // Source of the execute stage, one-hot
  localparam SRC_CHAN = 0;
  localparam SRC_ODD = 1;
  localparam SRC_EVEN = 2;
  localparam SRC_L4 = 3;
  localparam SRC_L3 = 4;
  localparam SRC_L2 = 5;
  localparam SRC_EVEN_HI = 6;
  localparam SRCS = 7;

  // Hold levels 1 to 3 in flops, slot s of level t at [s*2^t*LLR_W +: 2^t*LLR_W]
  reg  [      MAX_L*2*LLR_W-1:0] level1_reg;
  reg  [      MAX_L*4*LLR_W-1:0] level2_reg;
  reg  [      MAX_L*8*LLR_W-1:0] level3_reg;

  // Pointer table, path p level t at [(p*9+t-1)*SLOT_W +: SLOT_W]
  // The table itself is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W*MAX_L*LEVELS-1:0] ptr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W*MAX_L*LEVELS-1:0] ptr_next;
  reg  [        MAX_L*MAX_L-1:0] ptr_read_next;
  reg  [        MAX_L*MAX_L-1:0] ptr_read_reg;
  reg  [        MAX_L*MAX_L-1:0] ptr_leaf_next;
  reg  [        MAX_L*MAX_L-1:0] ptr_leaf_reg;

  reg  [               SRCS-1:0] src_reg;
  reg                            wr_ram;
  reg                            wr_odd;
  reg                            wr_hi;
  reg  [                    4:0] wr_addr;

  wire [             BANK_W-1:0] odd_lo_rdata;
  wire [             BANK_W-1:0] odd_hi_rdata;
  wire [             BANK_W-1:0] even_lo_rdata;
  wire [             BANK_W-1:0] even_hi_rdata;

  reg  [             BANK_W-1:0] src_lo;
  reg  [             BANK_W-1:0] src_hi;
  reg  [             BANK_W-1:0] xbar_lo;
  reg  [             BANK_W-1:0] xbar_hi;
  wire [             BANK_W-1:0] fg_out;

  integer slot, idx, lvl;

  // Map a level and row to a bank address
  function [4:0] bank_addr;
    input [LOG2N_W-1:0] level;
    input [4:0] row;
    begin
      case (level)
        4'd9:    bank_addr = row;
        4'd7:    bank_addr = 5'd16 + row;
        4'd5:    bank_addr = 5'd20;
        4'd8:    bank_addr = row;
        4'd6:    bank_addr = 5'd8 + row;
        default: bank_addr = 5'd10;
      endcase
    end
  endfunction

  // Decode the source and the bank write of the operation entering execute
  wire [LOG2N_W-1:0] iss_src_level = iss_level + 1'b1;
  wire               iss_src_chan = (iss_src_level == log2n);
  wire               iss_src_ram = !iss_src_chan && (iss_src_level >= 4'd4);
  wire               iss_wr_ram = iss_valid && !iss_leaf && (iss_level >= 4'd4);
  wire [        4:0] iss_half_rows = 5'd1 << (iss_level - 4'd5);

  // Level 4 keeps both halves in one row of the lower even bank
  wire               iss_wr_hi = (iss_level != 4'd4) && (iss_chunk >= iss_half_rows);
  wire [        4:0] iss_wr_row = iss_wr_hi ? (iss_chunk - iss_half_rows) : iss_chunk;

  // Register the source and the bank write
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ram <= 1'b0;
    end else begin
      wr_ram <= iss_wr_ram;
    end
    wr_odd <= iss_level[0];
    wr_hi <= iss_wr_hi;
    wr_addr <= bank_addr(iss_level, iss_wr_row);
    src_reg[SRC_CHAN] <= iss_src_chan;
    src_reg[SRC_ODD] <= iss_src_ram && iss_src_level[0];
    src_reg[SRC_EVEN] <= iss_src_ram && !iss_src_level[0];
    src_reg[SRC_L4] <= !iss_src_chan && (iss_src_level == 4'd4);
    src_reg[SRC_EVEN_HI] <= iss_src_ram && !iss_src_level[0] && (iss_src_level != 4'd4);
    src_reg[SRC_L3] <= !iss_src_chan && (iss_src_level == 4'd3);
    src_reg[SRC_L2] <= !iss_src_chan && (iss_src_level == 4'd2);
  end

  // Share one port per bank between the read at issue and the write at execute
  wire       rd_odd = rd_level[0];
  wire [4:0] rd_addr = bank_addr(rd_level, rd_row);
  wire       odd_lo_en = (rd_valid && rd_odd) || (wr_ram && wr_odd && !wr_hi);
  wire       odd_hi_en = (rd_valid && rd_odd) || (wr_ram && wr_odd && wr_hi);
  wire       even_lo_en = (rd_valid && !rd_odd) || (wr_ram && !wr_odd && !wr_hi);
  wire       even_hi_en = (rd_valid && !rd_odd && rd_level != 4'd4) || (wr_ram && !wr_odd && wr_hi);
  wire       odd_we = wr_ram && wr_odd;
  wire       even_we = wr_ram && !wr_odd;
  wire [4:0] odd_addr = odd_we ? wr_addr : rd_addr;
  wire [3:0] even_addr = even_we ? wr_addr[3:0] : rd_addr[3:0];

  ogc_ram_sp #(
      .DEPTH(ODD_DEPTH),
      .WIDTH(BANK_W)
  ) u_odd_lo (
      .clk  (clk),
      .en   (odd_lo_en),
      .we   (odd_we),
      .addr (odd_addr),
      .wdata(fg_out),
      .rdata(odd_lo_rdata)
  );

  ogc_ram_sp #(
      .DEPTH(ODD_DEPTH),
      .WIDTH(BANK_W)
  ) u_odd_hi (
      .clk  (clk),
      .en   (odd_hi_en),
      .we   (odd_we),
      .addr (odd_addr),
      .wdata(fg_out),
      .rdata(odd_hi_rdata)
  );

  ogc_ram_sp #(
      .DEPTH(EVEN_DEPTH),
      .WIDTH(BANK_W)
  ) u_even_lo (
      .clk  (clk),
      .en   (even_lo_en),
      .we   (even_we),
      .addr (even_addr),
      .wdata(fg_out),
      .rdata(even_lo_rdata)
  );

  ogc_ram_sp #(
      .DEPTH(EVEN_DEPTH),
      .WIDTH(BANK_W)
  ) u_even_hi (
      .clk  (clk),
      .en   (even_hi_en),
      .we   (even_we),
      .addr (even_addr),
      .wdata(fg_out),
      .rdata(even_hi_rdata)
  );

  // Gather the source rows of every slot
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      for (idx = 0; idx < 16; idx = idx + 1) begin
        src_lo[(slot*16+idx)*LLR_W+:LLR_W] =
            ({LLR_W{src_reg[SRC_CHAN]}} & {{(LLR_W - CH_W) {chan_rd_data[idx*CH_W+CH_W-1]}},
                                           chan_rd_data[idx*CH_W+:CH_W]}) |
            ({LLR_W{src_reg[SRC_ODD]}} & odd_lo_rdata[(slot*16+idx)*LLR_W+:LLR_W]) |
            ({LLR_W{src_reg[SRC_EVEN]}} & even_lo_rdata[(slot*16+idx)*LLR_W+:LLR_W]);
        src_hi[(slot*16+idx)*LLR_W+:LLR_W] =
            ({LLR_W{src_reg[SRC_CHAN]}} & {{(LLR_W - CH_W) {chan_rd_data[(16+idx)*CH_W+CH_W-1]}},
                                           chan_rd_data[(16+idx)*CH_W+:CH_W]}) |
            ({LLR_W{src_reg[SRC_ODD]}} & odd_hi_rdata[(slot*16+idx)*LLR_W+:LLR_W]) |
            ({LLR_W{src_reg[SRC_EVEN_HI]}} & even_hi_rdata[(slot*16+idx)*LLR_W+:LLR_W]);
      end
      src_hi[slot*ROW_W+:8*LLR_W] = src_hi[slot*ROW_W+:8*LLR_W] |
          ({(8 * LLR_W) {src_reg[SRC_L4]}} & even_lo_rdata[slot*ROW_W+8*LLR_W+:8*LLR_W]);
      src_lo[slot*ROW_W+:4*LLR_W] = src_lo[slot*ROW_W+:4*LLR_W] |
          ({(4 * LLR_W) {src_reg[SRC_L3]}} & level3_reg[slot*8*LLR_W+:4*LLR_W]);
      src_hi[slot*ROW_W+:4*LLR_W] = src_hi[slot*ROW_W+:4*LLR_W] |
          ({(4 * LLR_W) {src_reg[SRC_L3]}} & level3_reg[slot*8*LLR_W+4*LLR_W+:4*LLR_W]);
      src_lo[slot*ROW_W+:2*LLR_W] = src_lo[slot*ROW_W+:2*LLR_W] |
          ({(2 * LLR_W) {src_reg[SRC_L2]}} & level2_reg[slot*4*LLR_W+:2*LLR_W]);
      src_hi[slot*ROW_W+:2*LLR_W] = src_hi[slot*ROW_W+:2*LLR_W] |
          ({(2 * LLR_W) {src_reg[SRC_L2]}} & level2_reg[slot*4*LLR_W+2*LLR_W+:2*LLR_W]);
    end
  end

  // Route each path to the slot its pointer names
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      xbar_lo[slot*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      xbar_hi[slot*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      for (idx = 0; idx < MAX_L; idx = idx + 1) begin
        xbar_lo[slot*ROW_W+:ROW_W] = xbar_lo[slot*ROW_W+:ROW_W] |
            ({ROW_W{ptr_read_reg[slot*MAX_L+idx]}} & src_lo[idx*ROW_W+:ROW_W]);
        xbar_hi[slot*ROW_W+:ROW_W] = xbar_hi[slot*ROW_W+:ROW_W] |
            ({ROW_W{ptr_read_reg[slot*MAX_L+idx]}} & src_hi[idx*ROW_W+:ROW_W]);
      end
    end
  end

  // Run 16 f/g units per path
  genvar gs, gu;
  generate
    for (gs = 0; gs < MAX_L; gs = gs + 1) begin : g_slot
      for (gu = 0; gu < 16; gu = gu + 1) begin : g_unit
        ogc_llr_fg u_fg (
            .a   (xbar_lo[(gs*16+gu)*LLR_W+:LLR_W]),
            .b   (xbar_hi[(gs*16+gu)*LLR_W+:LLR_W]),
            .u   (psum_g[gs*16+gu]),
            .is_g(ex_g),
            .y   (fg_out[(gs*16+gu)*LLR_W+:LLR_W])
        );
      end
    end
  endgenerate

  assign ex_fg = fg_out;

  // Compute the leaf LLR straight from level 1, so the metric update never
  // sees a path from the channel buffer or the banks
  reg [2*LLR_W*MAX_L-1:0] leaf_src;
  reg                     leaf_g_reg;

  always @(posedge clk) begin
    leaf_g_reg <= iss_g;
  end

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      leaf_src[slot*2*LLR_W+:2*LLR_W] = {(2 * LLR_W) {1'b0}};
      for (idx = 0; idx < MAX_L; idx = idx + 1) begin
        leaf_src[slot*2*LLR_W+:2*LLR_W] = leaf_src[slot*2*LLR_W+:2*LLR_W] |
            ({(2 * LLR_W) {ptr_leaf_reg[slot*MAX_L+idx]}} & level1_reg[idx*2*LLR_W+:2*LLR_W]);
      end
    end
  end

  generate
    for (gs = 0; gs < MAX_L; gs = gs + 1) begin : g_leaf
      ogc_llr_fg u_leaf (
          .a   (leaf_src[gs*2*LLR_W+:LLR_W]),
          .b   (leaf_src[gs*2*LLR_W+LLR_W+:LLR_W]),
          .u   (leaf_psum[gs]),
          .is_g(leaf_g_reg),
          .y   (leaf_llr[gs*LLR_W+:LLR_W])
      );
    end
  endgenerate

  // Write the flop levels
  always @(posedge clk) begin
    if (ex_valid && !ex_leaf) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        case (ex_level)
          4'd3: level3_reg[slot*8*LLR_W+:8*LLR_W] <= fg_out[slot*ROW_W+:8*LLR_W];
          4'd2: level2_reg[slot*4*LLR_W+:4*LLR_W] <= fg_out[slot*ROW_W+:4*LLR_W];
          4'd1: level1_reg[slot*2*LLR_W+:2*LLR_W] <= fg_out[slot*ROW_W+:2*LLR_W];
          default: ;
        endcase
      end
    end
  end

  // Own the written level, or copy the parent row on a clone
  reg [LEVELS-1:0] ptr_write;

  always @* begin
    for (lvl = 1; lvl <= LEVELS; lvl = lvl + 1) begin
      ptr_write[lvl-1] = ex_valid && !ex_leaf && ({28'd0, ex_level} == lvl);
    end
  end

  ogc_dec_ptr #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W),
      .LEVELS(LEVELS)
  ) u_ptr (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .clone       (clone),
      .clone_parent(clone_parent),
      .clone_live  (clone_live),
      .write       (ptr_write),
      .ptr_next    (ptr_next),
      .ptr_reg     (ptr_reg)
  );

  // Decode the pointers of the level read next, from the table as it will be.
  // The leaf gets its own copy so that the crossbar load stays off the metric path.
  reg [SLOT_W-1:0] ptr_pick;

  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      ptr_pick = slot[SLOT_W-1:0];
      for (lvl = 1; lvl <= LEVELS; lvl = lvl + 1) begin
        if ({28'd0, iss_src_level} == lvl && !iss_src_chan) begin
          ptr_pick = ptr_next[(slot*LEVELS+lvl-1)*SLOT_W+:SLOT_W];
        end
      end
      for (idx = 0; idx < MAX_L; idx = idx + 1) begin
        ptr_read_next[slot*MAX_L+idx] = (ptr_pick == idx[SLOT_W-1:0]);
        ptr_leaf_next[slot*MAX_L+idx] = (ptr_next[(slot*LEVELS)*SLOT_W+:SLOT_W] == idx[SLOT_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    ptr_read_reg <= ptr_read_next;
    ptr_leaf_reg <= ptr_leaf_next;
  end

endmodule
