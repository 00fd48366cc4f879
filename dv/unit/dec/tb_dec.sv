// Decoder core testbench

`timescale 1ns / 1ps
`include "ogc_defines.vh"

module tb_dec;

  parameter MAX_L = 8;

  localparam POS_W = `OGC_POS_W;
  localparam PM_W = `OGC_PM_W;
  localparam WATCHDOG = 40000;

  reg                         clk = 1'b0;
  reg                         rst_n = 1'b0;

  reg                         dec_start = 1'b0;
  reg  [    `OGC_LOG2N_W-1:0] dec_log2n = 4'd5;
  reg  [                 1:0] dec_log2l = 2'd0;
  reg  [        `OGC_K_W-1:0] dec_k = 11'd1;
  reg                         dec_crc11 = 1'b0;
  reg  [                 1:0] dec_npc = 2'd0;
  reg  [         3*POS_W-1:0] dec_pc_pos = {3{10'd1023}};
  reg                         dec_abort = 1'b0;
  wire                        chan_rd_en;
  wire [`OGC_CHAN_ROW_AW-1:0] chan_rd_row;
  reg  [ `OGC_CHAN_ROW_W-1:0] chan_rd_data;
  wire                        mask_rd_en;
  wire [    `OGC_MASK_AW-1:0] mask_rd_addr;
  reg  [                31:0] mask_rd_data;
  wire                        dec_busy;
  wire                        verdict_valid;
  wire                        verdict_pass;
  wire                        tb_valid;
  wire [           POS_W-1:0] tb_index;
  wire                        tb_bit;
  wire                        tb_done;

  ogc_dec #(
      .MAX_L(MAX_L)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_start    (dec_start),
      .dec_log2n    (dec_log2n),
      .dec_log2l    (dec_log2l),
      .dec_k        (dec_k),
      .dec_crc11    (dec_crc11),
      .dec_npc      (dec_npc),
      .dec_pc_pos   (dec_pc_pos),
      .dec_abort    (dec_abort),
      .chan_rd_en   (chan_rd_en),
      .chan_rd_row  (chan_rd_row),
      .chan_rd_data (chan_rd_data),
      .mask_rd_en   (mask_rd_en),
      .mask_rd_addr (mask_rd_addr),
      .mask_rd_data (mask_rd_data),
      .dec_busy     (dec_busy),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .tb_valid     (tb_valid),
      .tb_index     (tb_index),
      .tb_bit       (tb_bit),
      .tb_done      (tb_done)
  );

  always #1.5625 clk = !clk;

  // Channel buffer and mask RAM of the slot
  reg [`OGC_CHAN_ROW_W-1:0] chan_mem[0:31];
  reg [               31:0] mask_mem[0:31];

  always @(posedge clk) begin
    if (chan_rd_en) chan_rd_data <= chan_mem[chan_rd_row];
    if (mask_rd_en) mask_rd_data <= mask_mem[mask_rd_addr];
  end

  // Expected values of one case
  reg     [      31:0] cfg_mem             [  0:15];
  reg     [       0:0] bits_mem            [0:1023];
  reg     [8*PM_W-1:0] pm_mem              [0:1023];
  reg     [       7:0] live_mem            [0:1023];
  reg     [      31:0] count_mem           [   0:0];

  string               dir;
  integer              errors = 0;
  integer              checks = 0;
  integer              case_errors;
  integer              leaf_no;
  integer              leaf_dump;
  reg                  leaf_pending = 1'b0;
  integer              k_value;
  integer              expect_index;
  integer              got_bits;
  integer              cycles;
  integer              verdict_seen;
  integer              idx;
  integer              slot;
  integer              max_cycles;
  integer              abort_at;
  integer              worst_cycles = 0;
  reg                  aborting = 1'b0;

  // Compare metrics and live slots after every leaf
  always @(negedge clk) begin
    if (leaf_pending && leaf_dump != 0) begin
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot] !== live_mem[leaf_no][slot] ||
            (live_mem[leaf_no][slot] && dut.pm[slot*PM_W+:PM_W] !== pm_mem[leaf_no][slot*PM_W+:PM_W])) begin
          if (case_errors < 8) begin
            $display("ERROR: leaf %0d slot %0d: live %b pm %0d, expected live %b pm %0d", leaf_no,
                     slot, dut.live[slot], dut.pm[slot*PM_W+:PM_W], live_mem[leaf_no][slot],
                     pm_mem[leaf_no][slot*PM_W+:PM_W]);
          end
          case_errors = case_errors + 1;
        end
      end
      checks = checks + 1;
    end
    if (leaf_pending) leaf_no = leaf_no + 1;
    leaf_pending = (dut.leaf_valid && dut.ex_leaf_kind != `OGC_LEAF_INFO) || dut.info_done;
  end

  // Count reads through a pointer that names another slot, per level, and
  // information leaves at which every live path splits into a full list
  integer shared_llr[1:9];
  integer shared_psum[5:8];
  integer full_splits = 0;
  integer saturated_cycles = 0;
  integer equal_leaves = 0;
  integer live_count;
  reg     all_equal;
  integer read_level;
  integer level;
  integer parents;
  integer survivors;
  reg     [MAX_L-1:0] parent_seen;
  reg                 shared;

  initial begin
    for (level = 1; level <= 9; level = level + 1) shared_llr[level] = 0;
    for (level = 5; level <= 8; level = level + 1) shared_psum[level] = 0;
  end

  always @(negedge clk) begin
    if (rst_n && !aborting && dut.ex_valid) begin
      read_level = dut.ex_leaf ? 1 : dut.ex_level + 1;
      if (read_level < dut.log2n_reg) begin
        shared = 1'b0;
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          if (dut.live[slot] && dut.u_llr.ptr_reg[(slot*9+read_level-1)*3+:3] != slot) shared = 1'b1;
        end
        if (shared) shared_llr[read_level] = shared_llr[read_level] + 1;
      end
    end
    if (rst_n && !aborting && dut.u_psum.u_store.ex_valid_reg) begin
      for (level = 5; level <= 8; level = level + 1) begin
        shared = 1'b0;
        for (slot = 0; slot < MAX_L; slot = slot + 1) begin
          if (dut.live[slot] && dut.u_psum.u_store.use_reg[level-5] &&
              dut.u_psum.u_store.q_reg[(slot*4+level-5)*3+:3] != slot) begin
            shared = 1'b1;
          end
        end
        if (shared) shared_psum[level] = shared_psum[level] + 1;
      end
    end
    if (rst_n && !aborting && dut.dec_busy) begin
      shared = 1'b0;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot] && dut.pm[slot*PM_W+:PM_W] == `OGC_PM_MAX) shared = 1'b1;
      end
      if (shared) saturated_cycles = saturated_cycles + 1;
    end
    if (rst_n && !aborting && dut.leaf_valid && dut.ex_leaf_kind == `OGC_LEAF_INFO) begin
      all_equal  = 1'b1;
      live_count = 0;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.live[slot]) begin
          live_count = live_count + 1;
          if (dut.leaf_llr[slot*`OGC_LLR_W+:`OGC_LLR_W] != 0 ||
              dut.pm[slot*PM_W+:PM_W] != dut.pm[0+:PM_W]) begin
            all_equal = 1'b0;
          end
        end
      end
      if (all_equal && live_count == (1 << dut.log2l_reg) && live_count > 1) begin
        equal_leaves = equal_leaves + 1;
      end
    end
    if (rst_n && !aborting && dut.info_done && dut.log2l_reg != 0) begin
      parent_seen = {MAX_L{1'b0}};
      survivors = 0;
      for (slot = 0; slot < MAX_L; slot = slot + 1) begin
        if (dut.info_live[slot]) begin
          parent_seen[dut.info_parent[slot*3+:3]] = 1'b1;
          survivors = survivors + 1;
        end
      end
      parents = $countones(parent_seen);
      if (survivors == (1 << dut.log2l_reg) && dut.live == parent_seen &&
          2 * parents == survivors) begin
        full_splits = full_splits + 1;
      end
    end
  end

  // Check the decoded bits as they stream out
  always @(negedge clk) begin
    if (tb_valid && !aborting) begin
      if (tb_index !== expect_index[POS_W-1:0]) begin
        $display("ERROR: traceback index %0d, expected %0d", tb_index, expect_index);
        case_errors = case_errors + 1;
      end else if (tb_bit !== bits_mem[expect_index][0]) begin
        if (case_errors < 8)
          $display(
              "ERROR: bit %0d is %b, expected %b", tb_index, tb_bit, bits_mem[expect_index][0]
          );
        case_errors = case_errors + 1;
      end
      expect_index = expect_index - 1;
      got_bits = got_bits + 1;
      checks = checks + 1;
    end
  end

  task automatic run_case(input integer number);
    string  name;
    integer wait_cycles;
    begin
      name = $sformatf("%s/case_%0d", dir, number);
      $readmemh({name, ".cfg"}, cfg_mem);
      $readmemh({name, ".chan"}, chan_mem);
      $readmemh({name, ".mask"}, mask_mem);
      $readmemh({name, ".bits"}, bits_mem);
      leaf_dump = cfg_mem[9];
      if (leaf_dump != 0) begin
        $readmemh({name, ".pm"}, pm_mem);
        $readmemh({name, ".live"}, live_mem);
      end
      k_value    = cfg_mem[2];
      max_cycles = cfg_mem[10];
      abort_at   = cfg_mem[11];

      // Abort a first run part way when asked, and expect silence after it
      if (abort_at != 0) begin
        leaf_dump = 0;
        aborting  = 1'b1;
        start_decode();
        repeat (abort_at) @(posedge clk);
        dec_abort <= 1'b1;
        @(posedge clk);
        dec_abort <= 1'b0;
        repeat (8) begin
          @(posedge clk);
          #0.1;
          if (dec_busy !== 1'b0 || tb_valid !== 1'b0 || verdict_valid !== 1'b0 || tb_done !== 1'b0) begin
            $display("ERROR: case %0d: output after abort", number);
            errors = errors + 1;
          end
        end
        aborting  = 1'b0;
        leaf_dump = cfg_mem[9];
      end

      case_errors  = 0;
      leaf_no      = 0;
      expect_index = k_value - 1;
      got_bits     = 0;
      verdict_seen = 0;
      start_decode();
      cycles = 0;
      while (!verdict_valid && cycles < WATCHDOG) begin
        @(posedge clk);
        #0.1;
        cycles = cycles + 1;
      end
      if (!verdict_valid) begin
        $display("ERROR: case %0d: no verdict within %0d cycles", number, WATCHDOG);
        case_errors = case_errors + 1;
      end else begin
        if (verdict_pass !== cfg_mem[8][0]) begin
          $display("ERROR: case %0d: verdict %b, expected %b", number, verdict_pass, cfg_mem[8][0]);
          case_errors = case_errors + 1;
        end
        checks = checks + 1;
      end
      if (max_cycles != 0 && cycles > max_cycles) begin
        $display("ERROR: case %0d: %0d cycles to the verdict, limit %0d", number, cycles,
                 max_cycles);
        case_errors = case_errors + 1;
      end
      if (cycles > worst_cycles) worst_cycles = cycles;
      wait_cycles = 0;
      while (!tb_done && wait_cycles < 2000) begin
        @(posedge clk);
        #0.1;
        wait_cycles = wait_cycles + 1;
      end
      if (!tb_done) begin
        $display("ERROR: case %0d: traceback did not finish", number);
        case_errors = case_errors + 1;
      end
      @(posedge clk);
      #0.1;
      if (dec_busy !== 1'b0 || got_bits != k_value || leaf_no != (1 << cfg_mem[0])) begin
        $display("ERROR: case %0d: busy %b, %0d bits, %0d leaves", number, dec_busy, got_bits,
                 leaf_no);
        case_errors = case_errors + 1;
      end
      $display("case %0d: N %0d L %0d K %0d pass %b: %0d cycles to verdict, %0d errors", number,
               1 << cfg_mem[0], 1 << cfg_mem[1], k_value, cfg_mem[8][0], cycles, case_errors);
      errors = errors + case_errors;
      repeat (3) @(posedge clk);
    end
  endtask

  task automatic start_decode;
    begin
      @(posedge clk);
      dec_start  <= 1'b1;
      dec_log2n  <= cfg_mem[0][3:0];
      dec_log2l  <= cfg_mem[1][1:0];
      dec_k      <= cfg_mem[2][10:0];
      dec_crc11  <= cfg_mem[3][0];
      dec_npc    <= cfg_mem[4][1:0];
      dec_pc_pos <= {cfg_mem[7][9:0], cfg_mem[6][9:0], cfg_mem[5][9:0]};
      @(posedge clk);
      dec_start <= 1'b0;
    end
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) begin
      $display("FAIL: no +dir= given");
      $finish;
    end
    $readmemh({dir, "/count.hex"}, count_mem);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (idx = 0; idx < count_mem[0]; idx = idx + 1) begin
      run_case(idx);
    end
    $display("%0d cases, %0d checks, %0d errors, longest verdict %0d cycles", count_mem[0], checks,
             errors, worst_cycles);

    // Require every clone pattern of the suite to have happened
    for (level = 1; level <= 9; level = level + 1) begin
      $display("LLR level %0d: %0d reads through a shared pointer", level, shared_llr[level]);
      if (shared_llr[level] == 0) begin
        $display("ERROR: no shared read of LLR level %0d", level);
        errors = errors + 1;
      end
    end
    for (level = 5; level <= 8; level = level + 1) begin
      $display("partial-sum level %0d: %0d reads through a shared pointer", level,
               shared_psum[level]);
      if (shared_psum[level] == 0) begin
        $display("ERROR: no shared read of partial-sum level %0d", level);
        errors = errors + 1;
      end
    end
    $display("%0d cycles with a live metric at 4095, %0d information leaves with all 2L candidates equal",
             saturated_cycles, equal_leaves);
    if (saturated_cycles == 0 || equal_leaves == 0) begin
      $display("ERROR: no saturated metric or no information leaf with equal candidates");
      errors = errors + 1;
    end
    $display("%0d information leaves at which every live path splits into a full list", full_splits);
    if (full_splits == 0) begin
      $display("ERROR: no information leaf at which every live path splits into a full list");
      errors = errors + 1;
    end
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
