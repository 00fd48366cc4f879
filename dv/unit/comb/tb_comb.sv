// Combining store unit testbench

`include "ogc_defines.vh"

module tb_comb;

  localparam AW = 40;
  localparam CTXS = 32;
  localparam AREA = CTXS * 2048;
  localparam GUARD = 4096;
  localparam longint BASE = 40'h01_2345_6800;
  localparam WATCHDOG = 400000;
  localparam SWEEP_LIMIT = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Store ports
  logic          claim_valid;
  logic [4:0]    claim_ctx;
  logic [31:0]   comb_busy;
  logic [AW-1:0] comb_base;
  logic [15:0]   comb_timeout;
  logic          slot_tick;
  logic          stat_rd_en;
  logic [4:0]    stat_rd_ctx;
  logic          stat_rd_word;
  logic [31:0]   stat_rd_data;
  logic          start_valid;
  logic          start_ready;
  logic [4:0]    start_ctx;
  logic [1:0]    start_op;
  logic          start_cw;
  logic [3:0]    start_log2n;
  logic [13:0]   start_e;
  logic          start_seg;
  logic [2:0]    start_scale;
  logic          check_valid;
  logic          check_err;
  logic          done_valid;
  logic          done_rd_err;
  logic          done_wr_err;
  logic          abort;
  logic          end_valid;
  logic [4:0]    end_ctx;
  logic [1:0]    end_code;
  logic          comb_in_valid;
  logic          comb_in_ready;
  logic [255:0]  comb_in_data;
  logic          comb_out_valid;
  logic          comb_out_ready;
  logic [255:0]  comb_out_data;
  logic          rd_cmd_valid;
  logic          rd_cmd_ready;
  logic [AW-1:0] rd_cmd_addr;
  logic [15:0]   rd_cmd_len;
  logic          rd_data_valid;
  logic          rd_data_ready;
  logic [127:0]  rd_data;
  logic          rd_data_last;
  logic          rd_data_err;
  logic          wr_cmd_valid;
  logic          wr_cmd_ready;
  logic [AW-1:0] wr_cmd_addr;
  logic [15:0]   wr_cmd_len;
  logic          wr_data_valid;
  logic          wr_data_ready;
  logic [127:0]  wr_data;
  logic          wr_data_last;
  logic          wr_done_valid;
  logic          wr_done_err;

  ogc_comb #(
      .ADDR_WIDTH(AW)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .claim_valid     (claim_valid),
      .claim_ctx       (claim_ctx),
      .comb_busy       (comb_busy),
      .comb_base       (comb_base),
      .comb_timeout    (comb_timeout),
      .slot_tick       (slot_tick),
      .stat_rd_en      (stat_rd_en),
      .stat_rd_ctx     (stat_rd_ctx),
      .stat_rd_word    (stat_rd_word),
      .stat_rd_data    (stat_rd_data),
      .comb_start_valid(start_valid),
      .comb_start_ready(start_ready),
      .comb_start_ctx  (start_ctx),
      .comb_start_op   (start_op),
      .comb_start_cw   (start_cw),
      .comb_start_log2n(start_log2n),
      .comb_start_e    (start_e),
      .comb_start_seg  (start_seg),
      .comb_start_scale(start_scale),
      .comb_check_valid(check_valid),
      .comb_check_err  (check_err),
      .comb_done_valid (done_valid),
      .comb_done_rd_err(done_rd_err),
      .comb_done_wr_err(done_wr_err),
      .comb_abort      (abort),
      .comb_end_valid  (end_valid),
      .comb_end_ctx    (end_ctx),
      .comb_end_code   (end_code),
      .comb_in_valid   (comb_in_valid),
      .comb_in_ready   (comb_in_ready),
      .comb_in_data    (comb_in_data),
      .comb_out_valid  (comb_out_valid),
      .comb_out_ready  (comb_out_ready),
      .comb_out_data   (comb_out_data),
      .rd_cmd_valid    (rd_cmd_valid),
      .rd_cmd_ready    (rd_cmd_ready),
      .rd_cmd_addr     (rd_cmd_addr),
      .rd_cmd_len      (rd_cmd_len),
      .rd_data_valid   (rd_data_valid),
      .rd_data_ready   (rd_data_ready),
      .rd_data         (rd_data),
      .rd_data_last    (rd_data_last),
      .rd_data_err     (rd_data_err),
      .wr_cmd_valid    (wr_cmd_valid),
      .wr_cmd_ready    (wr_cmd_ready),
      .wr_cmd_addr     (wr_cmd_addr),
      .wr_cmd_len      (wr_cmd_len),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_data_last    (wr_data_last),
      .wr_done_valid   (wr_done_valid),
      .wr_done_err     (wr_done_err)
  );

  comb_dma_model #(
      .ADDR_WIDTH(AW)
  ) mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd_addr  (rd_cmd_addr),
      .rd_cmd_len   (rd_cmd_len),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data      (rd_data),
      .rd_data_last (rd_data_last),
      .rd_data_err  (rd_data_err),
      .wr_cmd_valid (wr_cmd_valid),
      .wr_cmd_ready (wr_cmd_ready),
      .wr_cmd_addr  (wr_cmd_addr),
      .wr_cmd_len   (wr_cmd_len),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_data_last (wr_data_last),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err)
  );

  // Expected memory of the combining area and its guard, and the expected table
  byte unsigned expect_mem[AREA+GUARD];
  bit           ctx_valid[CTXS];
  bit           ctx_busy[CTXS];
  int           ctx_log2n[CTXS];
  int           ctx_e[CTXS];
  bit           ctx_seg[CTXS];
  int           ctx_scale[CTXS];
  int           ctx_count[CTXS];
  int           ctx_tick[CTXS];
  int           tick = 0;
  int           errors = 0;
  int           checks = 0;
  longint       cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_comb: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("ERROR @%0d: %s", cycle, what);
  endfunction

  function automatic int sat8(int value);
    if (value > 127) return 127;
    if (value < -127) return -127;
    return value;
  endfunction

  function automatic int signed_byte(byte unsigned value);
    return (value > 127) ? int'(value) - 256 : int'(value);
  endfunction

  // Rate-recovery side: rows go in, combined rows come back in order
  logic [255:0] sent_rows[$];
  logic [255:0] back_rows[$];
  bit           rows_stop = 0;
  int           in_gap_percent = 30;
  int           out_stall_percent = 30;

  always @(posedge clk) begin
    if (!rst_n) begin
      comb_out_ready <= 1'b0;
    end else begin
      comb_out_ready <= ($urandom_range(0, 99) >= out_stall_percent);
      if (comb_out_valid && comb_out_ready) begin
        back_rows.push_back(comb_out_data);
      end
    end
  end

  // Drive the rows of one codeword, as rate recovery would, until done or stopped
  task automatic send_rows(int rows);
    for (int row = 0; row < rows && !rows_stop; row++) begin
      logic [255:0] data;
      for (int lane = 0; lane < 8; lane++) data[32*lane+:32] = $urandom();
      for (int pos = 0; pos < 32; pos++) begin
        if (data[8*pos+:8] == 8'h80) data[8*pos+:8] = 8'h81;
      end
      while ($urandom_range(0, 99) < in_gap_percent && !rows_stop) @(posedge clk);
      comb_in_valid <= 1'b1;
      comb_in_data  <= data;
      @(posedge clk);
      while (!comb_in_ready && !rows_stop) @(posedge clk);
      if (comb_in_ready) sent_rows.push_back(data);
      comb_in_valid <= 1'b0;
    end
    comb_in_valid <= 1'b0;
  endtask

  // Register read, answered one cycle later
  task automatic stat_read(int ctx, int word, output logic [31:0] value);
    stat_rd_en   <= 1'b1;
    stat_rd_ctx  <= ctx[4:0];
    stat_rd_word <= word[0];
    @(posedge clk);
    stat_rd_en <= 1'b0;
    #1 value = stat_rd_data;
    @(posedge clk);
  endtask

  function automatic logic [31:0] expect_state(int ctx);
    logic [31:0] value;
    value    = 32'd0;
    value[0] = ctx_valid[ctx];
    value[1] = ctx_busy[ctx];
    if (ctx_valid[ctx]) begin
      value[2]     = ctx_seg[ctx];
      value[6:4]   = ctx_scale[ctx][2:0];
      value[11:8]  = ctx_log2n[ctx][3:0];
      value[15:12] = ctx_count[ctx][3:0];
      value[29:16] = ctx_e[ctx][13:0];
    end
    return value;
  endfunction

  task automatic check_context(int ctx);
    logic [31:0] value;
    stat_read(ctx, 0, value);
    checks++;
    if (value !== expect_state(ctx)) begin
      fail($sformatf("context %0d state 0x%08x, expected 0x%08x", ctx, value, expect_state(ctx)));
    end
    stat_read(ctx, 1, value);
    checks++;
    if (value !== (ctx_valid[ctx] ? ctx_tick[ctx] & 16'hffff : 0)) begin
      fail($sformatf("context %0d tick 0x%08x, expected %0d", ctx, value, ctx_valid[ctx] ? ctx_tick[ctx] : 0));
    end
    checks++;
    if (comb_busy[ctx] !== ctx_busy[ctx]) fail($sformatf("context %0d busy %0b", ctx, comb_busy[ctx]));
  endtask

  task automatic check_all_contexts();
    for (int ctx = 0; ctx < CTXS; ctx++) check_context(ctx);
  endtask

  // Memory of the whole area and beyond it must hold what is expected
  task automatic check_memory(string when);
    int wrong = 0;
    for (int offset = 0; offset < AREA + GUARD; offset++) begin
      if (mem.peek(BASE + offset) !== expect_mem[offset]) begin
        if (wrong == 0) begin
          fail($sformatf("%s: byte 0x%0x (context %0d) is 0x%02x, expected 0x%02x", when, offset,
                         offset / 2048, mem.peek(BASE + offset), expect_mem[offset]));
        end
        wrong++;
      end
    end
    checks++;
  endtask

  task automatic claim(int ctx);
    claim_valid <= 1'b1;
    claim_ctx   <= ctx[4:0];
    @(posedge clk);
    claim_valid   <= 1'b0;
    ctx_busy[ctx] = 1'b1;
  endtask

  task automatic end_job(int ctx, int code);
    end_valid <= 1'b1;
    end_ctx   <= ctx[4:0];
    end_code  <= code[1:0];
    @(posedge clk);
    end_valid <= 1'b0;
    ctx_busy[ctx] = 1'b0;
    if (code == `OGC_COMB_END_KEEP) begin
      ctx_valid[ctx] = 1'b1;
      ctx_tick[ctx]  = tick;
    end else if (code == `OGC_COMB_END_FREE) begin
      ctx_valid[ctx] = 1'b0;
    end
    repeat (8) @(posedge clk);
  endtask

  // Abort modes: none, right after the check (prefetch in flight), or once the spill is issued
  localparam ABORT_NONE = 0;
  localparam ABORT_PREFETCH = 1;
  localparam ABORT_SPILL = 2;

  // Run one codeword as the sequencer would; returns 0 ok, 1 check error, 2 read error, 3 write error, 4 aborted
  task automatic run_codeword(int ctx, int op, int cw, int log2n, int e, bit seg, int scale, int abort_mode,
                              output int outcome);
    int rows;
    int base;
    bit got_check_err;
    bit got_rd_err;
    bit got_wr_err;
    bit spill_seen;
    int writes_before;
    logic [255:0] expect_rows[$];

    rows = 1 << (log2n - 5);
    base = ctx * 2048 + cw * 1024;
    writes_before = mem.write_commands;
    sent_rows.delete();
    back_rows.delete();
    rows_stop = 0;

    start_valid <= 1'b1;
    start_ctx   <= ctx[4:0];
    start_op    <= op[1:0];
    start_cw    <= cw[0];
    start_log2n <= log2n[3:0];
    start_e     <= e[13:0];
    start_seg   <= seg;
    start_scale <= scale[2:0];
    @(posedge clk);
    while (!start_ready) @(posedge clk);
    start_valid <= 1'b0;
    while (!check_valid) @(posedge clk);
    got_check_err = check_err;
    if (got_check_err) begin
      outcome = 1;
      return;
    end

    // Record the first codeword of the job in the expected table
    if (cw == 0) begin
      ctx_log2n[ctx] = log2n;
      ctx_e[ctx]     = e;
      ctx_seg[ctx]   = seg;
      ctx_scale[ctx] = scale;
      ctx_count[ctx] = (op == `OGC_COMB_FIRST) ? 1 : ((ctx_count[ctx] == 15) ? 15 : ctx_count[ctx] + 1);
    end

    spill_seen = 0;
    fork
      begin
        if (abort_mode == ABORT_PREFETCH) begin
          repeat (2) @(posedge clk);
          abort <= 1'b1;
          @(posedge clk);
          abort     <= 1'b0;
          rows_stop = 1;
        end
        send_rows(rows);
      end
      begin
        if (abort_mode == ABORT_SPILL) begin
          while (!(wr_cmd_valid || done_valid)) @(posedge clk);
          spill_seen = wr_cmd_valid;
          abort <= 1'b1;
          @(posedge clk);
          abort <= 1'b0;
        end
      end
      begin
        while (!done_valid) @(posedge clk);
        got_rd_err = done_rd_err;
        got_wr_err = done_wr_err;
        rows_stop  = 1;
      end
    join
    repeat (2) @(posedge clk);

    // Combined rows must be the saturated sums, in order
    if (abort_mode == ABORT_NONE && !got_rd_err) begin
      checks++;
      if (back_rows.size() != rows || sent_rows.size() != rows) begin
        fail($sformatf("context %0d codeword %0d: %0d rows in, %0d out, expected %0d", ctx, cw,
                       sent_rows.size(), back_rows.size(), rows));
      end
    end
    for (int row = 0; row < back_rows.size() && row < sent_rows.size(); row++) begin
      logic [255:0] want;
      for (int pos = 0; pos < 32; pos++) begin
        int sum;
        sum = signed_byte(sent_rows[row][8*pos+:8]);
        if (op == `OGC_COMB_ACC) sum += signed_byte(expect_mem[base+32*row+pos]);
        want[8*pos+:8] = sat8(sum);
      end
      expect_rows.push_back(want);
      checks++;
      if (back_rows[row] !== want) begin
        fail($sformatf("context %0d codeword %0d row %0d: combined sums differ", ctx, cw, row));
      end
    end

    // A spill that ran, even after an abort, lands in memory unless it was refused
    if (abort_mode == ABORT_PREFETCH) begin
      checks++;
      if (mem.write_commands != writes_before) fail("spill issued after an abort during prefetch");
    end
    if (!got_rd_err && !got_wr_err && expect_rows.size() == rows &&
        (abort_mode == ABORT_NONE || spill_seen)) begin
      for (int row = 0; row < rows; row++) begin
        for (int pos = 0; pos < 32; pos++) expect_mem[base+32*row+pos] = expect_rows[row][8*pos+:8];
      end
    end
    check_memory($sformatf("context %0d codeword %0d", ctx, cw));

    outcome = got_rd_err ? 2 : got_wr_err ? 3 : (abort_mode != ABORT_NONE) ? 4 : 0;
  endtask

  // Whole job: claim, one or two codewords, end with the sequencer's code
  task automatic run_job(int ctx, int op, int log2n, int e, bit seg, int scale, bit crc_pass, int abort_mode,
                         output int outcome);
    int code;
    claim(ctx);
    run_codeword(ctx, op, 0, log2n, e, seg, scale, abort_mode, outcome);
    if (outcome == 0 && seg) run_codeword(ctx, op, 1, log2n, e, seg, scale, ABORT_NONE, outcome);
    code = (outcome == 1) ? `OGC_COMB_END_RELEASE :
           (outcome == 0 && !crc_pass) ? `OGC_COMB_END_KEEP : `OGC_COMB_END_FREE;
    end_job(ctx, code);
    check_context(ctx);
  endtask

  task automatic expect_outcome(string what, int outcome, int want);
    checks++;
    if (outcome != want) fail($sformatf("%s: outcome %0d, expected %0d", what, outcome, want));
    $display("[tb_comb] %s: outcome %0d", what, outcome);
  endtask

  // Advance the slot tick and check that expired idle contexts are freed in time
  task automatic slot_tick_and_check(bit hammer_reads);
    logic [31:0] value;
    slot_tick <= 1'b1;
    @(posedge clk);
    slot_tick <= 1'b0;
    tick++;
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      if (ctx_valid[ctx] && !ctx_busy[ctx] && (((tick - ctx_tick[ctx]) & 16'hffff) > comb_timeout)) begin
        ctx_valid[ctx] = 1'b0;
      end
    end
    // Tick reads every other cycle steal the table port during the sweep
    for (int step = 0; step < SWEEP_LIMIT / 2 - 1; step++) begin
      if (hammer_reads) stat_read(step % CTXS, 1, value);
      else repeat (2) @(posedge clk);
    end
    check_all_contexts();
  endtask

  task automatic fill_area();
    for (int offset = 0; offset < AREA + GUARD; offset++) begin
      expect_mem[offset] = $urandom_range(0, 255);
      if (expect_mem[offset] == 8'h80) expect_mem[offset] = 8'h7f;
      mem.mem[BASE+offset] = expect_mem[offset];
    end
  endtask

  task automatic reset_block();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      ctx_valid[ctx] = 1'b0;
      ctx_busy[ctx]  = 1'b0;
    end
    tick = 0;
  endtask

  int outcome;
  int seed = 1;
  int jobs = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    claim_valid   = 1'b0;
    claim_ctx     = 5'd0;
    comb_base     = BASE[AW-1:0];
    comb_timeout  = 16'd1000;
    slot_tick     = 1'b0;
    stat_rd_en    = 1'b0;
    stat_rd_ctx   = 5'd0;
    stat_rd_word  = 1'b0;
    start_valid   = 1'b0;
    start_ctx     = 5'd0;
    start_op      = 2'd0;
    start_cw      = 1'b0;
    start_log2n   = 4'd5;
    start_e       = 14'd0;
    start_seg     = 1'b0;
    start_scale   = 3'd0;
    abort         = 1'b0;
    end_valid     = 1'b0;
    end_ctx       = 5'd0;
    end_code      = 2'd0;
    comb_in_valid = 1'b0;
    comb_in_data  = 256'd0;
    fill_area();
    reset_block();
    repeat (4) @(posedge clk);

    $display("[tb_comb] reset state of every context");
    check_all_contexts();

    $display("[tb_comb] first, accumulate, mismatch and invalid context");
    run_job(3, `OGC_COMB_FIRST, 9, 600, 0, 1, 0, ABORT_NONE, outcome);
    expect_outcome("first on context 3", outcome, 0);
    run_job(3, `OGC_COMB_ACC, 9, 600, 0, 1, 0, ABORT_NONE, outcome);
    expect_outcome("accumulate on context 3", outcome, 0);
    run_job(3, `OGC_COMB_ACC, 9, 700, 0, 1, 0, ABORT_NONE, outcome);
    expect_outcome("accumulate with another E", outcome, 1);
    run_job(3, `OGC_COMB_ACC, 9, 600, 0, 2, 0, ABORT_NONE, outcome);
    expect_outcome("accumulate with another scale", outcome, 1);
    run_job(3, `OGC_COMB_ACC, 8, 600, 0, 1, 0, ABORT_NONE, outcome);
    expect_outcome("accumulate with another N", outcome, 1);
    run_job(7, `OGC_COMB_ACC, 9, 600, 0, 1, 0, ABORT_NONE, outcome);
    expect_outcome("accumulate on an invalid context", outcome, 1);
    run_job(3, `OGC_COMB_ACC, 9, 600, 0, 1, 1, ABORT_NONE, outcome);
    expect_outcome("accumulate that passes its CRC", outcome, 0);
    run_job(3, `OGC_COMB_ACC, 9, 600, 0, 1, 0, ABORT_NONE, outcome);
    expect_outcome("accumulate on the freed context", outcome, 1);

    $display("[tb_comb] segmented contexts 30 and 31 at N = 1024");
    run_job(30, `OGC_COMB_FIRST, 10, 2000, 1, 0, 0, ABORT_NONE, outcome);
    expect_outcome("segmented first on context 30", outcome, 0);
    run_job(31, `OGC_COMB_FIRST, 10, 2000, 1, 0, 0, ABORT_NONE, outcome);
    expect_outcome("segmented first on context 31", outcome, 0);
    run_job(31, `OGC_COMB_ACC, 10, 2000, 1, 0, 0, ABORT_NONE, outcome);
    expect_outcome("segmented accumulate on context 31", outcome, 0);
    run_job(30, `OGC_COMB_ACC, 10, 2000, 0, 0, 0, ABORT_NONE, outcome);
    expect_outcome("unsegmented accumulate on a segmented context", outcome, 1);
    run_job(30, `OGC_COMB_ACC, 10, 2000, 1, 0, 0, ABORT_NONE, outcome);
    expect_outcome("segmented accumulate on context 30", outcome, 0);

    $display("[tb_comb] prefetch read error and spill write error");
    run_job(12, `OGC_COMB_FIRST, 10, 1500, 0, 0, 0, ABORT_NONE, outcome);
    mem.rd_err_lo = BASE + 12 * 2048 + 512;
    mem.rd_err_hi = BASE + 12 * 2048 + 513;
    run_job(12, `OGC_COMB_ACC, 10, 1500, 0, 0, 0, ABORT_NONE, outcome);
    expect_outcome("accumulate with a prefetch read error", outcome, 2);
    mem.rd_err_lo = -1;
    mem.rd_err_hi = -1;
    run_job(13, `OGC_COMB_FIRST, 7, 100, 0, 0, 0, ABORT_NONE, outcome);
    mem.wr_err_lo = BASE + 13 * 2048;
    mem.wr_err_hi = BASE + 13 * 2048 + 1;
    run_job(13, `OGC_COMB_ACC, 7, 100, 0, 0, 0, ABORT_NONE, outcome);
    expect_outcome("accumulate with a spill write error", outcome, 3);
    mem.wr_err_lo = -1;
    mem.wr_err_hi = -1;

    $display("[tb_comb] abort during prefetch and during spill");
    mem.latency_min = 150;
    mem.latency_max = 250;
    run_job(14, `OGC_COMB_FIRST, 10, 1100, 0, 0, 0, ABORT_NONE, outcome);
    run_job(14, `OGC_COMB_ACC, 10, 1100, 0, 0, 0, ABORT_PREFETCH, outcome);
    expect_outcome("abort during prefetch", outcome, 4);
    run_job(15, `OGC_COMB_FIRST, 8, 300, 0, 0, 0, ABORT_NONE, outcome);
    run_job(15, `OGC_COMB_ACC, 8, 300, 0, 0, 0, ABORT_SPILL, outcome);
    expect_outcome("abort during spill", outcome, 4);
    mem.latency_min = 10;
    mem.latency_max = 60;

    $display("[tb_comb] timeout with and without busy");
    run_job(20, `OGC_COMB_FIRST, 6, 64, 0, 0, 0, ABORT_NONE, outcome);
    run_job(21, `OGC_COMB_FIRST, 6, 64, 0, 0, 0, ABORT_NONE, outcome);
    comb_timeout = 16'd1;
    claim(21);
    slot_tick_and_check(1);
    slot_tick_and_check(1);
    checks++;
    if (!ctx_valid[21] || ctx_valid[20]) fail("timeout freed the wrong contexts");
    end_job(21, `OGC_COMB_END_KEEP);
    slot_tick_and_check(0);
    slot_tick_and_check(1);
    slot_tick_and_check(0);
    checks++;
    if (ctx_valid[21]) fail("context 21 outlived its timeout");
    comb_timeout = 16'd1000;

    $display("[tb_comb] random jobs with stalls");
    mem.stall_percent = 40;
    for (int job = 0; job < 60; job++) begin
      int ctx;
      int op;
      int log2n;
      int e;
      bit seg;
      int scale;
      ctx   = $urandom_range(0, 5) + 26;
      op    = $urandom_range(1, 2);
      log2n = ctx_valid[ctx] && $urandom_range(0, 3) != 0 ? ctx_log2n[ctx] : $urandom_range(5, 10);
      e     = ctx_valid[ctx] && $urandom_range(0, 3) != 0 ? ctx_e[ctx] : $urandom_range(40, 8000);
      seg   = ctx_valid[ctx] && $urandom_range(0, 3) != 0 ? ctx_seg[ctx] : $urandom_range(0, 1);
      scale = ctx_valid[ctx] && $urandom_range(0, 3) != 0 ? ctx_scale[ctx] : $urandom_range(0, 7);
      in_gap_percent    = $urandom_range(0, 60);
      out_stall_percent = $urandom_range(0, 60);
      run_job(ctx, op, log2n, e, seg, scale, $urandom_range(0, 2) == 0, ABORT_NONE, outcome);
      jobs++;
    end
    check_all_contexts();

    $display("[tb_comb] reset in mid-spill, then a read and a claim in the first cycle");
    fork
      run_job(9, `OGC_COMB_FIRST, 10, 5000, 0, 0, 0, ABORT_NONE, outcome);
      begin
        while (!wr_data_valid) @(posedge clk);
        repeat (3) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    start_valid   <= 1'b0;
    comb_in_valid <= 1'b0;
    abort         <= 1'b0;
    end_valid     <= 1'b0;
    claim_valid   <= 1'b0;
    repeat (3) @(posedge clk);
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      ctx_valid[ctx] = 1'b0;
      ctx_busy[ctx]  = 1'b0;
    end
    tick = 0;
    rst_n <= 1'b1;
    stat_rd_en   <= 1'b1;
    stat_rd_ctx  <= 5'd30;
    stat_rd_word <= 1'b0;
    claim_valid  <= 1'b1;
    claim_ctx    <= 5'd9;
    @(posedge clk);
    stat_rd_en  <= 1'b0;
    claim_valid <= 1'b0;
    #1;
    checks++;
    if (stat_rd_data !== 32'd0) fail($sformatf("context 30 reads 0x%08x after reset", stat_rd_data));
    @(posedge clk);
    ctx_busy[9] = 1'b1;
    check_context(9);
    end_job(9, `OGC_COMB_END_RELEASE);
    fill_area();
    run_job(9, `OGC_COMB_FIRST, 10, 5000, 0, 0, 0, ABORT_NONE, outcome);
    expect_outcome("first job after reset", outcome, 0);
    check_all_contexts();

    checks++;
    if (mem.protocol_errors != 0) fail($sformatf("%0d DMA protocol errors", mem.protocol_errors));
    if (errors == 0) begin
      $display("PASS tb_comb: %0d checks, %0d random jobs, %0d cycles", checks, jobs, cycle);
    end else begin
      $display("FAIL tb_comb: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
