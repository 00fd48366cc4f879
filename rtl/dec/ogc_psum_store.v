// Partial-sum stores of levels 5 to 8 and their pointer table

`include "ogc_defines.vh"

module ogc_psum_store #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    init,
    input  wire                    abort,
    input  wire                    cmb_valid,
    input  wire [`OGC_LOG2N_W-1:0] cmb_level,
    input  wire [             4:0] cmb_chunk,
    input  wire [    16*MAX_L-1:0] right_code,
    input  wire [    16*MAX_L-1:0] left_code,
    input  wire                    clone,
    input  wire [SLOT_W*MAX_L-1:0] clone_parent,
    input  wire [       MAX_L-1:0] clone_live,
    input  wire                    node_commit,
    input  wire [`OGC_LOG2N_W-1:0] node_level,
    output reg  [    16*MAX_L-1:0] chunk_reg
);

  localparam LOG2N_W = `OGC_LOG2N_W;
  localparam FIRST = 5;
  localparam LAST = 8;
  localparam LEVELS = LAST - FIRST + 1;
  localparam ROW_W = 16 * MAX_L;
  localparam FLOP_BITS = 512;

  // Pointer table, path p level k at [(p*LEVELS+k-FIRST)*SLOT_W +: SLOT_W]
  wire [SLOT_W*MAX_L*LEVELS-1:0] q_reg;

  // The combine reads the registered table only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W*MAX_L*LEVELS-1:0] q_next;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                            ex_valid_reg;
  reg  [            LOG2N_W-1:0] ex_level_reg;
  reg  [               LAST-5:0] ex_chunk_reg;
  reg  [             LEVELS-1:0] use_reg;
  reg                            even_reg;
  reg  [           16*MAX_L-1:0] chunk;
  wire [             LEVELS-1:0] use_next;
  wire [       ROW_W*LEVELS-1:0] rdata;
  reg  [       ROW_W*LEVELS-1:0] picked;
  reg  [             LEVELS-1:0] zero_reg;

  integer slot, src, lvl;

  // Follow the combine into execute
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      ex_valid_reg <= 1'b0;
    end else begin
      ex_valid_reg <= cmb_valid;
    end
    ex_level_reg <= cmb_level;
    ex_chunk_reg <= cmb_chunk[LAST-5:0];
    use_reg      <= use_next;
    even_reg     <= !cmb_chunk[0];
  end

  // Hold the chunk for the g that issues with the next combine
  always @(posedge clk) begin
    if (ex_valid_reg) chunk_reg <= chunk;
  end

  // Keep one store per level
  // The chunk reads the levels below and writes its own level at execute. Level 9 has
  // no store, because only the g at level 9 reads it and takes each chunk as the combine
  // produces it. A level of 512 bits or less is kept in flops and read at execute, and a
  // larger one is a RAM read at issue.
  genvar gk;
  generate
    for (gk = FIRST; gk <= LAST; gk = gk + 1) begin : g_store
      localparam AW = gk - 4;
      wire          wr_en = ex_valid_reg && (ex_level_reg == gk);
      wire [AW-1:0] wr_addr = ex_chunk_reg[AW-1:0];

      // A level takes part in chunk c when bit k of 16c is clear
      assign use_next[gk-FIRST] = cmb_valid && (cmb_level > gk) && !cmb_chunk[gk-4];

      if ((ROW_W << AW) <= FLOP_BITS) begin : g_flops
        localparam ROWS = 1 << AW;

        reg     [ROW_W-1:0] row_reg     [0:ROWS-1];
        reg     [ ROWS-1:0] row_sel_reg;
        reg     [ROW_W-1:0] row_out;
        integer             row;

        always @(posedge clk) begin
          if (wr_en) row_reg[wr_addr] <= chunk;
        end

        // Decode the row at issue, unused levels as zero
        always @(posedge clk) begin
          for (row = 0; row < ROWS; row = row + 1) begin
            row_sel_reg[row] <= use_next[gk-FIRST] && (cmb_chunk[AW-1:0] == row[AW-1:0]);
          end
        end

        always @* begin
          row_out = {ROW_W{1'b0}};
          for (row = 0; row < ROWS; row = row + 1) begin
            row_out = row_out | ({ROW_W{row_sel_reg[row]}} & row_reg[row]);
          end
        end

        assign rdata[(gk-FIRST)*ROW_W+:ROW_W] = row_out;
      end else begin : g_ram
        wire [AW-1:0] rd_addr = cmb_chunk[AW-1:0];

        ogc_ram_sp #(
            .DEPTH(1 << AW),
            .WIDTH(ROW_W),
            .AW   (AW)
        ) u_bank (
            .clk  (clk),
            .en   (use_next[gk-FIRST] || wr_en),
            .we   (wr_en),
            .addr (wr_en ? wr_addr : rd_addr),
            .wdata(chunk),
            .rdata(rdata[(gk-FIRST)*ROW_W+:ROW_W])
        );
      end
    end
  endgenerate

  // Flag the stored levels below a simplified node as zero until their next write
  // Every live path takes the same node, so one flag per level serves all paths and a
  // clone needs no copy.
  always @(posedge clk) begin
    if (!rst_n || init) begin
      zero_reg <= {LEVELS{1'b0}};
    end else begin
      for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
        if (node_commit && {28'd0, node_level} > lvl + FIRST) zero_reg[lvl] <= 1'b1;
        else if (ex_valid_reg && {28'd0, ex_level_reg} == lvl + FIRST) zero_reg[lvl] <= 1'b0;
      end
    end
  end

  // Pick the row of every path through its pointer, unused and flagged levels as zero
  always @* begin
    picked = {(ROW_W * LEVELS) {1'b0}};
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        for (src = 0; src < MAX_L; src = src + 1) begin
          if (use_reg[lvl] && !zero_reg[lvl] && q_reg[(slot*LEVELS+lvl)*SLOT_W+:SLOT_W] == src[SLOT_W-1:0]) begin
            picked[lvl*ROW_W+slot*16+:16] = picked[lvl*ROW_W+slot*16+:16] |
                rdata[lvl*ROW_W+src*16+:16];
          end
        end
      end
    end
  end

  // Combine the chunk
  // XOR the right child of level 4, its left sibling on even chunks and the stored rows.
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      chunk[slot*16+:16] = right_code[slot*16+:16] ^ ({16{even_reg}} & left_code[slot*16+:16]);
      for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
        chunk[slot*16+:16] = chunk[slot*16+:16] ^ picked[lvl*ROW_W+slot*16+:16];
      end
    end
  end

  // Copy the parent row on a clone, or own the level written
  reg [LEVELS-1:0] q_write;

  always @* begin
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      q_write[lvl] = ex_valid_reg && ({28'd0, ex_level_reg} == lvl + FIRST);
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
      .write       (q_write),
      .ptr_next    (q_next),
      .ptr_reg     (q_reg)
  );

endmodule
