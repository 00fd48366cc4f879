// Formal harness of the partial-sum stores with zero flags

`include "ogc_defines.vh"

module ogc_psum_store_formal #(
    parameter MAX_L  = 4,
    parameter SLOT_W = $clog2(MAX_L)
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    init,
    input wire                    abort,
    input wire                    cmb_valid,
    input wire [`OGC_LOG2N_W-1:0] cmb_level,
    input wire [             4:0] cmb_chunk,
    input wire [    16*MAX_L-1:0] right_code,
    input wire [    16*MAX_L-1:0] left_code,
    input wire                    clone,
    input wire [SLOT_W*MAX_L-1:0] clone_parent,
    input wire [       MAX_L-1:0] clone_live,
    input wire                    node_commit,
    input wire [`OGC_LOG2N_W-1:0] node_level
);

  localparam FIRST = 5;
  localparam LAST = 8;
  localparam LEVELS = LAST - FIRST + 1;

  // Rows of levels 5 to 8 side by side: 2, 4, 8 and 16
  localparam ROWS = 30;

  wire [16*MAX_L-1:0] chunk_reg;

  ogc_psum_store #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .abort       (abort),
      .cmb_valid   (cmb_valid),
      .cmb_level   (cmb_level),
      .cmb_chunk   (cmb_chunk),
      .right_code  (right_code),
      .left_code   (left_code),
      .clone       (clone),
      .clone_parent(clone_parent),
      .clone_live  (clone_live),
      .node_commit (node_commit),
      .node_level  (node_level),
      .chunk_reg   (chunk_reg)
  );

  function integer first_row;
    input integer level;
    begin
      first_row = (1 << (level - 4)) - 2;
    end
  endfunction

  // Each path's own copy of every stored row, and the zero flag of every level
  reg                      started_reg = 1'b0;
  reg                      open_reg;
  reg  [MAX_L*ROWS*16-1:0] own_reg;
  reg  [   MAX_L*ROWS-1:0] known_reg;
  reg  [   MAX_L*ROWS-1:0] copied_reg;
  reg  [        MAX_L-1:0] live_reg;
  reg  [       LEVELS-1:0] zero_reg;

  // The combine in execute, and the chunk it must give
  reg                      ex_valid_reg;
  reg  [ `OGC_LOG2N_W-1:0] ex_level_reg;
  reg  [              4:0] ex_chunk_reg;
  reg                      check_valid_reg;
  reg  [     16*MAX_L-1:0] expected_reg;
  reg  [        MAX_L-1:0] checked_reg;

  wire                     writing = ex_valid_reg && ex_level_reg <= LAST;

  // A combine pass covers every chunk of its level in order, with stalls between chunks
  reg                      pass_open_reg;
  reg  [ `OGC_LOG2N_W-1:0] pass_level_reg;
  reg  [              4:0] pass_chunk_reg;

  // Drive the store within the contract of the partial-sum unit
  always @* begin : drive
    integer p;
    assume (started_reg || !rst_n);
    if (cmb_valid) begin
      assume (rst_n && !init && !abort && open_reg);
      assume (cmb_level >= FIRST && cmb_level <= 9);
      assume (cmb_chunk < (6'd1 << (cmb_level - 4'd4)));
      if (pass_open_reg) begin
        assume (cmb_level == pass_level_reg && cmb_chunk == pass_chunk_reg);
      end else begin
        assume (cmb_chunk == 0 && !ex_valid_reg);
      end
    end
    if (clone || node_commit) begin
      assume (rst_n && !init && !abort && open_reg && !ex_valid_reg && !pass_open_reg);
    end
    if (node_commit) assume (node_level >= 1 && node_level <= 9);
    if (clone) begin
      for (p = 0; p < MAX_L; p = p + 1) begin
        if (clone_live[p]) begin
          assume (clone_parent[p*SLOT_W+:SLOT_W] < MAX_L);
          assume (live_reg[clone_parent[p*SLOT_W+:SLOT_W]]);
        end
      end
    end
  end

  // Form the chunk from the codes and the rows the combine reads
  reg [16*MAX_L-1:0] expected;
  reg [   MAX_L-1:0] checkable;
  reg [   MAX_L-1:0] reads_copied;
  reg [  LEVELS-1:0] reads_stored;
  reg [  LEVELS-1:0] reads_zero;

  always @* begin : combine
    integer p, k, row;
    reads_stored = {LEVELS{1'b0}};
    reads_zero   = {LEVELS{1'b0}};
    for (p = 0; p < MAX_L; p = p + 1) begin
      expected[p*16+:16] = right_code[p*16+:16] ^ (ex_chunk_reg[0] ? 16'd0 : left_code[p*16+:16]);
      checkable[p] = 1'b1;
      reads_copied[p] = 1'b0;
      for (k = FIRST; k <= LAST; k = k + 1) begin
        if (ex_level_reg > k && !ex_chunk_reg[k-4]) begin
          if (zero_reg[k-FIRST]) begin
            reads_zero[k-FIRST] = 1'b1;
          end else begin
            row = p * ROWS + first_row(k) + (ex_chunk_reg & ((1 << (k - 4)) - 1));
            expected[p*16+:16] = expected[p*16+:16] ^ own_reg[row*16+:16];
            if (!known_reg[row]) checkable[p] = 1'b0;
            if (copied_reg[row]) reads_copied[p] = 1'b1;
            reads_stored[k-FIRST] = 1'b1;
          end
        end
      end
    end
  end

  // Step the eager copies
  always @(posedge clk) begin : step
    integer p, k, row;
    started_reg <= 1'b1;
    check_valid_reg <= 1'b0;
    if (!rst_n || init) begin
      open_reg      <= rst_n;
      ex_valid_reg  <= 1'b0;
      pass_open_reg <= 1'b0;
      known_reg     <= {(MAX_L * ROWS) {1'b0}};
      copied_reg    <= {(MAX_L * ROWS) {1'b0}};
      live_reg      <= {{(MAX_L - 1) {1'b0}}, 1'b1};
      zero_reg      <= {LEVELS{1'b0}};
    end else if (abort) begin
      open_reg      <= 1'b0;
      ex_valid_reg  <= 1'b0;
      pass_open_reg <= 1'b0;
    end else begin
      ex_valid_reg <= cmb_valid;
      ex_level_reg <= cmb_level;
      ex_chunk_reg <= cmb_chunk;
      if (cmb_valid) begin
        pass_open_reg  <= cmb_chunk != (1 << (cmb_level - 4)) - 1;
        pass_level_reg <= cmb_level;
        pass_chunk_reg <= cmb_chunk + 1'b1;
      end

      // Check the chunk that leaves execute
      if (ex_valid_reg) begin
        check_valid_reg <= 1'b1;
        expected_reg    <= expected;
        checked_reg     <= checkable;
      end

      // Write the row of the combine's own level for every path
      // The first chunk of a pass makes every path own the level, so the rows that the
      // pass has not yet rewritten are no longer any path's copy.
      if (writing) begin
        zero_reg[ex_level_reg-FIRST] <= 1'b0;
        for (p = 0; p < MAX_L; p = p + 1) begin
          if (ex_chunk_reg == 0) begin
            for (row = 1; row < 16; row = row + 1) begin
              if (row < (1 << (ex_level_reg - 4)))
                known_reg[p*ROWS+first_row(ex_level_reg)+row] <= 1'b0;
            end
          end
          row = p * ROWS + first_row(ex_level_reg) +
              (ex_chunk_reg & ((1 << (ex_level_reg - 4)) - 1));
          own_reg[row*16+:16] <= expected[p*16+:16];
          known_reg[row] <= checkable[p];
          copied_reg[row] <= 1'b0;
        end
      end

      // Flag the stored levels below a committed node
      if (node_commit) begin
        for (k = FIRST; k <= LAST; k = k + 1) begin
          if (node_level > k) zero_reg[k-FIRST] <= 1'b1;
        end
      end

      // Copy the parent's rows into every new path
      if (clone) begin
        live_reg <= clone_live;
        for (p = 0; p < MAX_L; p = p + 1) begin
          if (clone_live[p]) begin
            own_reg[p*ROWS*16+:ROWS*16] <= own_reg[clone_parent[p*SLOT_W+:SLOT_W]*ROWS*16+:ROWS*16];
            known_reg[p*ROWS+:ROWS] <= known_reg[clone_parent[p*SLOT_W+:SLOT_W]*ROWS+:ROWS];
            copied_reg[p*ROWS+:ROWS] <= (clone_parent[p*SLOT_W+:SLOT_W] == p) ?
                copied_reg[p*ROWS+:ROWS] : {ROWS{1'b1}};
          end
        end
      end
    end
  end

  // Every path's chunk reads its own rows, or zero below a node
  always @* begin : compare
    integer p;
    if (started_reg && open_reg && check_valid_reg) begin
      for (p = 0; p < MAX_L; p = p + 1) begin
        if (checked_reg[p]) assert (chunk_reg[p*16+:16] == expected_reg[p*16+:16]);
      end
    end
  end

  // Hold the invariants that the induction step needs
  // The stored rows and the table Q are internal, so every row that a path's copy knows
  // is compared with the row of the slot that Q names. Level 8 at MAX_L = 4 is a RAM of
  // two macro columns, 46 bits wide, in the simulation model of the macro.
  reg [16*MAX_L-1:0] stored;
  reg [         5:0] written;

  // Count the chunks of the open pass that have left execute
  always @* begin
    written = 6'd0;
    if (pass_open_reg) written = ex_valid_reg ? pass_chunk_reg - 1'b1 : pass_chunk_reg;
    else if (ex_valid_reg && ex_chunk_reg != 0) written = ex_chunk_reg;
  end

  always @* begin : invariants
    integer p, k, r, row;
    reg [SLOT_W-1:0] slot;
    if (started_reg && open_reg) begin
      assert (u_dut.zero_reg == zero_reg);
      assert (u_dut.ex_valid_reg == ex_valid_reg);
      if (pass_open_reg)
        assert (pass_level_reg >= FIRST && pass_level_reg <= 9 &&
          pass_chunk_reg != 0 && pass_chunk_reg < (1 << (pass_level_reg - 4)));
      if (ex_valid_reg)
        assert (ex_level_reg >= FIRST && ex_level_reg <= 9 &&
          ex_chunk_reg < (1 << (ex_level_reg - 4)));
      if (ex_valid_reg)
        assert (ex_level_reg == pass_level_reg && ex_chunk_reg + 5'd1 == pass_chunk_reg);
      if (ex_valid_reg && !pass_open_reg) assert (ex_chunk_reg == (1 << (ex_level_reg - 4)) - 1);
      for (p = 0; p < MAX_L; p = p + 1) begin
        for (k = FIRST; k <= LAST; k = k + 1) begin
          slot = u_dut.q_reg[(p*LEVELS+k-FIRST)*SLOT_W+:SLOT_W];
          assert (slot < MAX_L);

          // A pass that has written its first chunk owns its level and knows only its new rows
          if (pass_level_reg == k && written != 0) assert (slot == p);
          for (r = 0; r < (1 << (k - 4)); r = r + 1) begin
            case (k)
              5: stored = u_dut.g_store[5].g_flops.row_reg[r];
              6: stored = u_dut.g_store[6].g_flops.row_reg[r];
              7: stored = u_dut.g_store[7].g_flops.row_reg[r];
              default:
              stored = {
                u_dut.g_store[8].g_ram.u_bank.g_macro.g_row[0].g_col[1].g_m.u_ram.u_model.mem[r],
                u_dut.g_store[8].g_ram.u_bank.g_macro.g_row[0].g_col[0].g_m.u_ram.u_model.mem[r]
              };
            endcase
            row = p * ROWS + first_row(k) + r;
            if (known_reg[row]) assert (stored[slot*16+:16] == own_reg[row*16+:16]);
            if (pass_level_reg == k && written != 0 && r >= written) assert (!known_reg[row]);
          end
        end
      end
    end
  end

  // Reach reads of every level, stored, copied and flagged
  wire combining = started_reg && open_reg && ex_valid_reg && checkable == {MAX_L{1'b1}};

  always @* begin
    if (combining) begin
      c_read_5 : cover (reads_stored[0]);
      c_read_6 : cover (reads_stored[1]);
      c_read_7 : cover (reads_stored[2]);
      c_read_8 : cover (reads_stored[3]);
      c_zero_5 : cover (reads_zero[0]);
      c_zero_8 : cover (reads_zero[3]);
      c_copied : cover (reads_copied != {MAX_L{1'b0}});
      c_zero_and_stored : cover (reads_zero != 0 && reads_stored != 0 && reads_copied != 0);
    end
  end

endmodule
