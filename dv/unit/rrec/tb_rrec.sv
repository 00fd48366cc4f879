// Rate-recovery unit testbench

`include "ogc_defines.vh"

module tb_rrec;

  localparam AW = 40;
  localparam CASE_WORDS = 16;
  localparam MAX_WORDS = 8192;
  localparam MAX_LLRS = 262144;
  localparam MAX_ROWS = 8192;
  localparam MAX_COMB = 1024;
  localparam WATCHDOG = 40000;
  localparam THROUGHPUT_BOUND = 2048;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = !clk;

  // Test data from the reference model
  reg  [              31:0] case_mem                             [ 0:MAX_WORDS-1];
  reg  [               7:0] llr_mem                              [  0:MAX_LLRS-1];
  reg  [             191:0] row_mem                              [  0:MAX_ROWS-1];
  reg  [             255:0] comb_mem                             [0:2*MAX_COMB-1];

  // Sequencer side
  reg                       rr_start_valid = 1'b0;
  wire                      rr_start_ready;
  reg                       rr_slot = 1'b0;
  reg  [            AW-1:0] rr_addr = {AW{1'b0}};
  reg  [      `OGC_E_W-1:0] rr_e = {`OGC_E_W{1'b0}};
  reg  [  `OGC_LOG2N_W-1:0] rr_log2n = 4'd5;
  reg  [               1:0] rr_rm_mode = 2'd0;
  reg                       rr_ibil = 1'b0;
  reg  [               2:0] rr_scale = 3'd0;
  reg  [               1:0] rr_comb_op = 2'd0;
  reg  [               4:0] rr_comb_ctx = 5'd0;
  reg                       rr_cw = 1'b0;
  wire                      rr_done_valid;
  wire                      rr_done_err;
  reg                       abort_cycle = 1'b0;
  reg                       abort_race = 1'b0;
  wire                      rr_abort = abort_cycle || abort_race;

  // DMA read port
  wire                      rd_cmd_valid;
  reg                       rd_cmd_ready = 1'b0;
  wire [            AW-1:0] rd_cmd_addr;
  wire [`OGC_DMA_LEN_W-1:0] rd_cmd_len;
  reg                       rd_data_valid = 1'b0;
  wire                      rd_data_ready;
  reg  [             127:0] rd_data = 128'd0;
  reg                       rd_data_last = 1'b0;
  reg                       rd_data_err = 1'b0;

  // Combining store
  wire                      comb_in_valid;
  reg                       comb_in_ready = 1'b0;
  wire [             255:0] comb_in_data;
  reg                       comb_out_valid = 1'b0;
  wire                      comb_out_ready;
  reg  [             255:0] comb_out_data = 256'd0;

  // Channel buffer
  wire                      chan_wr_en;
  wire                      chan_wr_slot;
  wire [               4:0] chan_wr_row;
  wire [             191:0] chan_wr_data;

  ogc_rrec #(
      .ADDR_WIDTH(AW)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rr_start_valid(rr_start_valid),
      .rr_start_ready(rr_start_ready),
      .rr_slot       (rr_slot),
      .rr_addr       (rr_addr),
      .rr_e          (rr_e),
      .rr_log2n      (rr_log2n),
      .rr_rm_mode    (rr_rm_mode),
      .rr_ibil       (rr_ibil),
      .rr_scale      (rr_scale),
      .rr_comb_op    (rr_comb_op),
      .rr_comb_ctx   (rr_comb_ctx),
      .rr_cw         (rr_cw),
      .rr_done_valid (rr_done_valid),
      .rr_done_err   (rr_done_err),
      .rr_abort      (rr_abort),
      .rd_cmd_valid  (rd_cmd_valid),
      .rd_cmd_ready  (rd_cmd_ready),
      .rd_cmd_addr   (rd_cmd_addr),
      .rd_cmd_len    (rd_cmd_len),
      .rd_data_valid (rd_data_valid),
      .rd_data_ready (rd_data_ready),
      .rd_data       (rd_data),
      .rd_data_last  (rd_data_last),
      .rd_data_err   (rd_data_err),
      .comb_in_valid (comb_in_valid),
      .comb_in_ready (comb_in_ready),
      .comb_in_data  (comb_in_data),
      .comb_out_valid(comb_out_valid),
      .comb_out_ready(comb_out_ready),
      .comb_out_data (comb_out_data),
      .chan_wr_en    (chan_wr_en),
      .chan_wr_slot  (chan_wr_slot),
      .chan_wr_row   (chan_wr_row),
      .chan_wr_data  (chan_wr_data)
  );

  // Current job
  integer case_index;
  integer job_e;
  integer job_log2n;
  integer job_rows;
  integer job_err;
  integer job_llr_base;
  integer job_row_base;
  integer job_comb;
  integer job_comb_base;
  integer job_abort_at;
  integer job_slot;
  integer errors = 0;
  integer checks = 0;
  integer stall_percent = 30;
  reg [31:0] rows_written;

  // Serve the read command with random stalls on the data
  integer dma_beats_left = 0;
  integer dma_byte = 0;
  integer dma_cmd_count = 0;
  integer jobs_started = 0;
  integer byte_index;
  reg [127:0] beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_data_last  <= 1'b0;
      rd_data_err   <= 1'b0;
      dma_beats_left = 0;
    end else begin
      rd_cmd_ready <= ($urandom % 100) >= 50;
      if (rd_cmd_valid && rd_cmd_ready) begin
        dma_cmd_count = dma_cmd_count + 1;
        checks = checks + 1;
        if (rd_cmd_len != job_e[15:0] || dma_beats_left != 0) begin
          $display("ERROR: case %0d read command length %0d, E %0d, %0d beats still due",
                   case_index, rd_cmd_len, job_e, dma_beats_left);
          errors = errors + 1;
        end
        dma_beats_left = (job_e + 15) / 16;
        dma_byte = job_llr_base;
        rd_cmd_ready <= 1'b0;
      end

      // Present the next beat, or hold the current one
      if (rd_data_valid && rd_data_ready) begin
        rd_data_valid <= 1'b0;
      end
      if ((!rd_data_valid || rd_data_ready) && dma_beats_left > 0 &&
          ($urandom % 100) >= stall_percent) begin
        for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin
          if (dma_byte + byte_index < job_llr_base + job_e) begin
            beat[byte_index*8+:8] = llr_mem[dma_byte+byte_index];
          end else begin
            beat[byte_index*8+:8] = 8'd0;
          end
        end
        rd_data       <= beat;
        rd_data_valid <= 1'b1;
        rd_data_last  <= (dma_beats_left == 1);
        rd_data_err   <= (dma_beats_left == 1) && (job_err != 0);
        dma_byte       = dma_byte + 16;
        dma_beats_left = dma_beats_left - 1;
      end
    end
  end

  // Combining store: check the 8-bit sums and return the model's combined sums
  integer comb_rows_in = 0;
  integer comb_rows_out = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      comb_in_ready  <= 1'b0;
      comb_out_valid <= 1'b0;
    end else begin
      comb_in_ready <= ($urandom % 100) >= 40;
      if (comb_in_valid && comb_in_ready) begin
        checks = checks + 1;
        if (comb_in_data !== comb_mem[2*(job_comb_base+comb_rows_in)]) begin
          $display("ERROR: case %0d combining row %0d sums %h, model %h", case_index, comb_rows_in,
                   comb_in_data, comb_mem[2*(job_comb_base+comb_rows_in)]);
          errors = errors + 1;
        end
        comb_rows_in = comb_rows_in + 1;
      end
      // The store is aborted together with the job
      if (rr_abort) begin
        comb_out_valid <= 1'b0;
        comb_rows_out = comb_rows_in;
      end else if (comb_out_valid && comb_out_ready) begin
        comb_out_valid <= 1'b0;
        comb_rows_out = comb_rows_out + 1;
      end else if (!comb_out_valid && comb_rows_out < comb_rows_in && ($urandom % 100) >= 50) begin
        comb_out_valid <= 1'b1;
        comb_out_data  <= comb_mem[2*(job_comb_base+comb_rows_out)+1];
      end
    end
  end

  // Abort in the very cycle that the fetch ends and the gather would start
  localparam ABORT_AT_FETCH_END = 65535;
  integer race_aborts = 0;
  always @(negedge clk) begin
    abort_race <= rst_n && job_abort_at == ABORT_AT_FETCH_END && dut.fetch_end;
    if (rst_n && job_abort_at == ABORT_AT_FETCH_END && dut.fetch_end) begin
      race_aborts = race_aborts + 1;
    end
  end

  // Check every channel-buffer row against the model
  always @(posedge clk) begin
    if (rst_n && chan_wr_en) begin
      checks = checks + 1;
      if (chan_wr_slot !== job_slot[0] || chan_wr_row >= job_rows || rows_written[chan_wr_row]) begin
        $display("ERROR: case %0d write to slot %0d row %0d (rows %0d, written %h)", case_index,
                 chan_wr_slot, chan_wr_row, job_rows, rows_written);
        errors = errors + 1;
      end else if (job_abort_at == 0 && chan_wr_data !== row_mem[job_row_base+chan_wr_row]) begin
        $display("ERROR: case %0d row %0d\n  got   %h\n  model %h", case_index, chan_wr_row,
                 chan_wr_data, row_mem[job_row_base+chan_wr_row]);
        errors = errors + 1;
      end
      rows_written[chan_wr_row] = 1'b1;
    end
  end

  // Run one job and wait for its done
  integer cycles;
  integer reset_checks = 0;
  integer gather_cycles;
  integer after_reset = 0;
  integer done_seen;
  integer done_err;
  task automatic run_case(input integer index, input integer reset_at);
    integer base;
    begin
      base          = 1 + index * CASE_WORDS;
      case_index    = index;
      job_e         = case_mem[base+0];
      job_log2n     = case_mem[base+1];
      job_rows      = 1 << (job_log2n - 5);
      job_err       = case_mem[base+5];
      job_llr_base  = case_mem[base+6];
      job_row_base  = case_mem[base+7];
      job_comb      = case_mem[base+8];
      job_comb_base = case_mem[base+9];
      job_abort_at  = case_mem[base+10];
      job_slot      = case_mem[base+11];
      rows_written  = 32'd0;
      comb_rows_in  = 0;
      comb_rows_out = 0;

      if (!after_reset) begin
        repeat ($urandom % 4) @(posedge clk);
      end
      after_reset = 0;
      rr_start_valid <= 1'b1;
      rr_slot        <= job_slot[0];
      rr_addr        <= 40'h10_0000 + job_llr_base;
      rr_e           <= job_e[`OGC_E_W-1:0];
      rr_log2n       <= job_log2n[3:0];
      rr_rm_mode     <= case_mem[base+2][1:0];
      rr_ibil        <= case_mem[base+3][0];
      rr_scale       <= case_mem[base+4][2:0];
      rr_comb_op     <= job_comb[1:0];
      @(posedge clk);
      while (!rr_start_ready) @(posedge clk);
      rr_start_valid <= 1'b0;
      jobs_started = jobs_started + 1;

      cycles    = 0;
      gather_cycles = 0;
      done_seen = 0;
      done_err  = 0;
      while (!done_seen && cycles < WATCHDOG) begin
        @(posedge clk);
        cycles = cycles + 1;
        if (dut.state_reg == 3'd5) begin
          gather_cycles = gather_cycles + 1;
        end
        abort_cycle <= (job_abort_at != 0) && (cycles == job_abort_at);

        // Check that the abort lands in the phase the case aims at
        if (job_abort_at != 0 && cycles == job_abort_at + 1 && dut.state_reg != case_mem[base+12]) begin
          $display("ERROR: case %0d abort landed in state %0d, not %0d", index, dut.state_reg,
                   case_mem[base+12]);
          errors = errors + 1;
        end

        // Reset in mid-traffic and return at once
        if (reset_at != 0 && cycles == reset_at) begin
          $display("case %0d: reset at cycle %0d in state %0d", index, cycles, dut.state_reg);
          checks = checks + 1;
          if (dut.state_reg != case_mem[base+14]) begin
            $display("ERROR: case %0d reset landed in state %0d, not %0d", index, dut.state_reg,
                     case_mem[base+14]);
            errors = errors + 1;
          end
          reset_checks = reset_checks + 1;
          after_reset  = 1;
          rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          rst_n <= 1'b1;
          return;
        end
        if (rr_done_valid) begin
          done_seen = 1;
          done_err  = rr_done_err;
        end
      end
      abort_cycle <= 1'b0;

      checks = checks + 1;
      if (!done_seen) begin
        $display("ERROR: case %0d no done within %0d cycles", index, WATCHDOG);
        errors = errors + 1;
      end else if (done_err != job_err) begin
        $display("ERROR: case %0d done error %0d, expected %0d", index, done_err, job_err);
        errors = errors + 1;
      end else if (job_err == 0 && job_abort_at == 0 && rows_written != ((64'd1 << job_rows) - 1)) begin
        $display("ERROR: case %0d rows written %h of %0d", index, rows_written, job_rows);
        errors = errors + 1;
      end else if (job_err != 0 && rows_written != 0) begin
        $display("ERROR: case %0d wrote rows after a read error", index);
        errors = errors + 1;
      end
      $display("case %0d: E %0d N %0d ibil %0d scale %0d%s%s%s: %0d cycles, %0d gathering", index,
               job_e, 1 << job_log2n, case_mem[base+3], case_mem[base+4],
               job_err ? " read error" : "", job_abort_at ? " abort" : "",
               job_comb ? " combining" : "", cycles, gather_cycles);
    end
  endtask

  integer case_count;
  integer index;
  integer throughput_checks = 0;
  initial begin
    $readmemh("build/rrec/cases.hex", case_mem);
    $readmemh("build/rrec/llrs.hex", llr_mem);
    $readmemh("build/rrec/rows.hex", row_mem);
    $readmemh("build/rrec/comb.hex", comb_mem);
    case_count = case_mem[0];
    if (case_count == 0 || case_count > (MAX_WORDS - 1) / CASE_WORDS) begin
      $display("FAIL: no test cases in build/rrec/cases.hex");
      $error("no test cases");
      $finish;
    end
    job_e = 0;
    job_slot = 0;
    job_rows = 1;
    job_abort_at = 0;
    job_comb_base = 0;
    job_llr_base = 0;
    job_row_base = 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Run every case with stalls, then the largest ones without
    for (index = 0; index < case_count; index = index + 1) begin
      run_case(index, case_mem[1+index*CASE_WORDS+13]);
    end
    stall_percent = 0;
    for (index = 0; index < case_count; index = index + 1) begin
      if (case_mem[1+index*CASE_WORDS] >= 8128) begin
        run_case(index, 0);

        // Hold E = 8,192 at N = 1,024 to at least 4 LLRs a cycle
        if (job_e == 8192 && job_log2n == 10 && job_comb != 0) begin
          $display("throughput: E %0d N %0d combining in %0d cycles, store stalls at random",
                   job_e, 1 << job_log2n, cycles);
        end
        if (job_e == 8192 && job_log2n == 10 && job_comb == 0) begin
          throughput_checks = throughput_checks + 1;
          checks = checks + 1;
          $display("throughput: E %0d N %0d in %0d cycles, bound %0d", job_e, 1 << job_log2n,
                   cycles, THROUGHPUT_BOUND);
          if (cycles > THROUGHPUT_BOUND) begin
            $display("ERROR: case %0d took %0d cycles, more than %0d", index, cycles,
                     THROUGHPUT_BOUND);
            errors = errors + 1;
          end
        end
      end
    end
    if (throughput_checks != 1) begin
      $display("ERROR: %0d throughput runs at E 8192 N 1024, expected 1", throughput_checks);
      errors = errors + 1;
    end

    if (dma_cmd_count != jobs_started) begin
      $display("ERROR: %0d read commands for %0d jobs", dma_cmd_count, jobs_started);
      errors = errors + 1;
    end
    if (race_aborts != 1) begin
      $display("ERROR: %0d aborts at the end of a fetch, expected 1", race_aborts);
      errors = errors + 1;
    end
    if (reset_checks != 2) begin
      $display("ERROR: %0d resets reached the gather or the fetch", reset_checks);
      errors = errors + 1;
    end

    if (errors == 0 && checks > case_count) begin
      $display("PASS: %0d jobs, %0d checks", case_count, checks);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
      $error("rate-recovery checks failed");
    end
    $finish;
  end

endmodule
