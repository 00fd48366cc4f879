// DMA client driver and scoreboard

module tb_dma_client #(
    parameter int CLIENT  = 0,
    parameter bit READ_EN = 1'b1
) (
    input  logic         clk,
    output logic         rd_cmd_valid,
    input  logic         rd_cmd_ready,
    output logic [ 39:0] rd_cmd_addr,
    output logic [ 15:0] rd_cmd_len,
    input  logic         rd_data_valid,
    output logic         rd_data_ready,
    input  logic [127:0] rd_data,
    input  logic         rd_data_last,
    input  logic         rd_data_err,
    output logic         wr_cmd_valid,
    input  logic         wr_cmd_ready,
    output logic [ 39:0] wr_cmd_addr,
    output logic [ 15:0] wr_cmd_len,
    output logic         wr_data_valid,
    input  logic         wr_data_ready,
    output logic [127:0] wr_data,
    output logic         wr_data_last,
    input  logic         wr_done_valid,
    input  logic         wr_done_err
);

  localparam longint BASE = 64'h5A_0000_0000 + longint'(CLIENT) * 64'h1_0000_0000;
  localparam longint RD_AREA = BASE;
  localparam int RD_SIZE = 65536;
  localparam longint WR_AREA = BASE + 64'h10_0000;
  localparam int CHUNK = 8192;
  localparam int CHUNKS = 8;
  localparam int GUARD = 32;
  localparam int WR_WINDOW = 4;

  typedef struct {
    longint addr;
    int     len;
    bit     err;
    int     chunk;
  } cmd_t;

  // Knobs set by the test
  int  max_len = 4096;
  int  short_percent = 30;
  int  rd_ready_percent = 80;
  int  wr_valid_percent = 80;
  bit  hold_ready = 1'b0;
  bit  unaligned_only = 1'b0;
  bit  rows_only = 1'b0;
  bit  abort = 1'b0;
  bit  rd_err_on = 1'b0;
  bit  wr_err_on = 1'b0;
  longint rd_err_lo, rd_err_hi, wr_err_lo, wr_err_hi;
  int  err_aim_percent = 0;

  // Results
  int  errors = 0;
  int  reads_done = 0;
  int  writes_done = 0;
  int  rd_errs_seen = 0;
  int  wr_errs_seen = 0;
  longint rd_beats = 0;
  longint first_rd_cycle = -1;
  longint last_rd_cycle = 0;
  longint cycle = 0;

  int unsigned rng;
  byte shadow[CHUNKS][CHUNK];
  cmd_t rd_q[$];
  cmd_t wr_q[$];
  cmd_t done_q[$];
  int wr_inflight;

  always @(posedge clk) cycle++;

  initial begin
    rd_cmd_valid  = 1'b0;
    rd_cmd_addr   = '0;
    rd_cmd_len    = '0;
    rd_data_ready = 1'b0;
    wr_cmd_valid  = 1'b0;
    wr_cmd_addr   = '0;
    wr_cmd_len    = '0;
    wr_data_valid = 1'b0;
    wr_data       = '0;
    wr_data_last  = 1'b0;
    rng           = 32'h1234_5678 + CLIENT * 32'h0101_0101;
  end

  // Random source
  function automatic int unsigned rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  task automatic seed(int value);
    rng = value * 32'h9e37_79b9 + CLIENT * 32'h0101_0101 + 1;
  endtask

  task automatic fail(string message);
    errors++;
    $display("ERROR client %0d: %s", CLIENT, message);
  endtask

  // Fill the read area with random bytes and the write area with a pattern
  task automatic init_memory();
    for (int i = 0; i < RD_SIZE; i++) tb_dma.u_mem.write_byte(RD_AREA + i, byte'(rnd()));
    for (int k = 0; k < CHUNKS; k++) begin
      for (int i = 0; i < CHUNK; i++) begin
        shadow[k][i] = byte'(rnd());
        tb_dma.u_mem.write_byte(WR_AREA + k * CHUNK + i, shadow[k][i]);
      end
    end
  endtask

  function automatic bit overlaps(longint addr, int len, longint lo, longint hi);
    longint first = addr & ~64'hf;
    longint last = ((addr + len - 1) | 64'hf);
    return (first <= hi) && (last >= lo);
  endfunction

  function automatic int pick_len();
    if (rows_only) return 32 * range(1, 32);
    if (range(0, 99) < short_percent) return range(1, 48);
    return range(1, max_len);
  endfunction

  // Drives change at the falling edge and samples are taken at the rising edge
  // Issue read commands
  task automatic issue_reads(int count);
    cmd_t cmd;
    int gap;
    @(negedge clk);
    for (int n = 0; n < count && !abort; n++) begin
      cmd.len = pick_len();
      if (rd_err_on && range(0, 99) < err_aim_percent) begin
        cmd.addr = rd_err_lo - cmd.len / 2 + range(-64, 64);
      end else if (range(0, 3) == 0) begin
        // Straddle a 4 KiB boundary
        cmd.addr = RD_AREA + 4096 * range(1, 14) - range(1, cmd.len);
      end else begin
        cmd.addr = RD_AREA + range(0, RD_SIZE - cmd.len);
      end
      if (cmd.addr < RD_AREA) cmd.addr = RD_AREA;
      if (cmd.addr + cmd.len > RD_AREA + RD_SIZE) cmd.addr = RD_AREA + RD_SIZE - cmd.len;
      if (rows_only) cmd.addr = cmd.addr & ~64'h1f;
      if (unaligned_only && cmd.addr[3:0] == 4'd0) begin
        if (cmd.addr + 5 + cmd.len <= RD_AREA + RD_SIZE) cmd.addr += 5;
        else cmd.addr -= 11;
      end
      cmd.err      = rd_err_on && overlaps(cmd.addr, cmd.len, rd_err_lo, rd_err_hi);
      rd_cmd_valid = 1'b1;
      rd_cmd_addr  = cmd.addr[39:0];
      rd_cmd_len   = cmd.len[15:0];
      do @(posedge clk); while (!rd_cmd_ready && !abort);
      if (!abort) rd_q.push_back(cmd);
      @(negedge clk);
      gap = range(0, 3);
      if (gap > 0) begin
        rd_cmd_valid = 1'b0;
        repeat (gap) @(negedge clk);
      end
    end
    rd_cmd_valid = 1'b0;
  endtask

  // Take read data and compare it with memory
  task automatic collect_reads(int count);
    cmd_t cmd;
    int beats;
    int beat;
    byte expect_byte;
    beat = 0;
    while (reads_done < count && !abort) begin
      @(negedge clk);
      rd_data_ready = !hold_ready && (range(0, 99) < rd_ready_percent);
      @(posedge clk);
      if (rd_data_valid && rd_data_ready) begin
        if (first_rd_cycle < 0) first_rd_cycle = cycle;
        last_rd_cycle = cycle;
        rd_beats++;
        if (rd_q.size() == 0) begin
          fail("read data with no command");
          continue;
        end
        cmd   = rd_q[0];
        beats = (cmd.len + 15) / 16;
        for (int lane = 0; lane < 16; lane++) begin
          int index = beat * 16 + lane;
          expect_byte = (index < cmd.len) ? tb_dma.u_mem.read_byte(cmd.addr + index) : 8'h00;
          if (!cmd.err && rd_data[lane*8+:8] !== expect_byte) begin
            fail($sformatf("read 0x%0h len %0d beat %0d lane %0d: got %02x expected %02x",
                           cmd.addr, cmd.len, beat, lane, rd_data[lane*8+:8], expect_byte));
            break;
          end
        end
        if (rd_data_last !== (beat == beats - 1)) begin
          fail($sformatf("read 0x%0h len %0d: last %0b on beat %0d of %0d", cmd.addr, cmd.len,
                         rd_data_last, beat, beats));
        end
        if (rd_data_last && rd_data_err !== cmd.err) begin
          fail($sformatf("read 0x%0h len %0d: error flag %0b, expected %0b", cmd.addr, cmd.len,
                         rd_data_err, cmd.err));
        end
        if (rd_data_last && rd_data_err) rd_errs_seen++;
        beat++;
        if (rd_data_last || beat == beats) begin
          void'(rd_q.pop_front());
          beat = 0;
          reads_done++;
        end
      end
    end
    @(negedge clk);
    rd_data_ready = 1'b0;
  endtask

  // Issue write commands, at most WR_WINDOW ahead of their done
  task automatic issue_writes(int count);
    cmd_t cmd;
    int offset;
    int gap;
    @(negedge clk);
    for (int n = 0; n < count && !abort; n++) begin
      while (wr_inflight >= WR_WINDOW && !abort) begin
        wr_cmd_valid = 1'b0;
        @(negedge clk);
      end
      if (abort) break;
      cmd.chunk = n % CHUNKS;
      cmd.len   = pick_len();
      if (cmd.len > CHUNK - 2 * GUARD) cmd.len = CHUNK - 2 * GUARD;
      if (range(0, 2) == 0) begin
        // Straddle the 4 KiB boundary in the middle of the chunk
        offset = 4096 - range(1, cmd.len);
        if (offset < GUARD) offset = GUARD;
      end else begin
        offset = range(GUARD, CHUNK - GUARD - cmd.len);
      end
      if (offset + cmd.len > CHUNK - GUARD) offset = CHUNK - GUARD - cmd.len;
      if (rows_only) offset = (offset + 31) & ~31;
      if (rows_only && offset + cmd.len > CHUNK - GUARD) offset -= 32;
      if (unaligned_only && offset % 16 == 0) begin
        if (offset + 5 + cmd.len <= CHUNK - GUARD) offset += 5;
        else if (offset - 11 >= GUARD) offset -= 11;
        else begin
          offset += 5;
          cmd.len -= 5;
        end
      end
      cmd.addr = WR_AREA + cmd.chunk * CHUNK + offset;
      if (wr_err_on && range(0, 99) < err_aim_percent && wr_err_lo >= WR_AREA + cmd.chunk * CHUNK &&
          wr_err_hi < WR_AREA + (cmd.chunk + 1) * CHUNK) begin
        offset = int'(wr_err_lo - WR_AREA) - cmd.chunk * CHUNK - cmd.len / 2;
        if (offset < GUARD) offset = GUARD;
        if (offset + cmd.len > CHUNK - GUARD) offset = CHUNK - GUARD - cmd.len;
        cmd.addr = WR_AREA + cmd.chunk * CHUNK + offset;
      end
      cmd.err = wr_err_on && overlaps(cmd.addr, cmd.len, wr_err_lo, wr_err_hi);
      wr_inflight++;
      wr_cmd_valid = 1'b1;
      wr_cmd_addr  = cmd.addr[39:0];
      wr_cmd_len   = cmd.len[15:0];
      do @(posedge clk); while (!wr_cmd_ready && !abort);
      if (!abort) begin
        wr_q.push_back(cmd);
        done_q.push_back(cmd);
      end
      @(negedge clk);
      gap = range(0, 3);
      if (gap > 0) begin
        wr_cmd_valid = 1'b0;
        repeat (gap) @(negedge clk);
      end
    end
    wr_cmd_valid = 1'b0;
  endtask

  // Drive write data; bytes past the end of the buffer are junk
  task automatic drive_writes(int count);
    cmd_t cmd;
    int beats;
    int beat;
    bit loaded;
    byte data_byte;
    int sent;
    sent   = 0;
    loaded = 1'b0;
    @(negedge clk);
    while (sent < count && !abort) begin
      if (!loaded) begin
        if (wr_q.size() == 0) begin
          wr_data_valid = 1'b0;
          @(negedge clk);
          continue;
        end
        cmd    = wr_q.pop_front();
        beats  = (cmd.len + 15) / 16;
        beat   = 0;
        loaded = 1'b1;
      end
      if (range(0, 99) >= wr_valid_percent) begin
        wr_data_valid = 1'b0;
        @(negedge clk);
        continue;
      end
      for (int lane = 0; lane < 16; lane++) begin
        int index = beat * 16 + lane;
        data_byte = byte'(rnd());
        wr_data[lane*8+:8] = data_byte;
        if (index < cmd.len && !cmd.err) begin
          shadow[cmd.chunk][int'(cmd.addr - WR_AREA) - cmd.chunk * CHUNK + index] = data_byte;
        end
      end
      wr_data_last  = (beat == beats - 1);
      wr_data_valid = 1'b1;
      do @(posedge clk); while (!wr_data_ready && !abort);
      beat++;
      if (beat == beats) begin
        loaded = 1'b0;
        sent++;
      end
      @(negedge clk);
    end
    wr_data_valid = 1'b0;
  endtask

  // Check each write when its done arrives
  task automatic check_writes(int count);
    cmd_t cmd;
    int lo;
    int hi;
    int base;
    byte got;
    while (writes_done < count && !abort) begin
      @(posedge clk);
      if (!wr_done_valid) continue;
      if (done_q.size() == 0) begin
        fail("write done with no command");
        continue;
      end
      cmd = done_q.pop_front();
      if (wr_done_err !== cmd.err) begin
        fail($sformatf("write 0x%0h len %0d: error flag %0b, expected %0b", cmd.addr, cmd.len,
                       wr_done_err, cmd.err));
      end
      if (wr_done_err) wr_errs_seen++;
      base = int'(cmd.addr - WR_AREA) - cmd.chunk * CHUNK;
      // An errored burst may leave part of the buffer unwritten
      if (cmd.err) begin
        for (int i = 0; i < cmd.len; i++) begin
          shadow[cmd.chunk][base+i] = tb_dma.u_mem.read_byte(cmd.addr + i);
        end
      end
      lo = base - GUARD;
      hi = base + cmd.len + GUARD;
      for (int i = lo; i < hi; i++) begin
        got = tb_dma.u_mem.read_byte(WR_AREA + cmd.chunk * CHUNK + i);
        if (got !== shadow[cmd.chunk][i]) begin
          fail($sformatf("write 0x%0h len %0d: byte %0d got %02x expected %02x", cmd.addr,
                         cmd.len, i - base, got, shadow[cmd.chunk][i]));
          break;
        end
      end
      writes_done++;
      wr_inflight--;
    end
  endtask

  // Run a mix of reads and writes to completion
  task automatic run(int n_reads, int n_writes);
    reads_done  = 0;
    writes_done = 0;
    wr_inflight = 0;
    rd_q.delete();
    wr_q.delete();
    done_q.delete();
    if (!READ_EN) n_reads = 0;
    fork
      if (n_reads > 0) issue_reads(n_reads);
      if (n_reads > 0) collect_reads(n_reads);
      if (n_writes > 0) issue_writes(n_writes);
      if (n_writes > 0) drive_writes(n_writes);
      if (n_writes > 0) check_writes(n_writes);
    join
    @(negedge clk);
    rd_cmd_valid  = 1'b0;
    rd_data_ready = 1'b0;
    wr_cmd_valid  = 1'b0;
    wr_data_valid = 1'b0;
  endtask

  // Directed read of one buffer
  task automatic read_one(longint addr, int len, bit err);
    cmd_t cmd;
    cmd.addr  = addr;
    cmd.len   = len;
    cmd.err   = err;
    cmd.chunk = 0;
    reads_done = 0;
    rd_q.delete();
    @(negedge clk);
    rd_cmd_valid = 1'b1;
    rd_cmd_addr  = addr[39:0];
    rd_cmd_len   = len[15:0];
    do @(posedge clk); while (!rd_cmd_ready && !abort);
    rd_q.push_back(cmd);
    @(negedge clk);
    rd_cmd_valid = 1'b0;
    collect_reads(1);
  endtask

endmodule
