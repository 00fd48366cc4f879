// Short-code decoder unit testbench

`include "ogc_defines.vh"

module tb_rmd;

  localparam AW = 40;
  localparam CASE_WORDS = 16;
  localparam MAX_WORDS = 16384;
  localparam MAX_LLRS = 1 << 20;
  localparam WATCHDOG = 40000;
  localparam CYCLES_BOUND = 300;
  localparam WRITE_GAP_BOUND = 64;

  // Flags of a case
  localparam F_READ_ERR = 1;
  localparam F_WRITE_ERR = 2;
  localparam F_OTHER_ID = 4;
  localparam F_NO_GAPS = 8;

  // Points of a job, as the case writer numbers them
  localparam P_NONE = 0;
  localparam P_BEFORE_CMD = 1;
  localparam P_IN_BEATS = 2;
  localparam P_DECIDING = 3;
  localparam P_DECIDED = 4;
  localparam P_WRITE_CMD = 5;
  localparam P_WRITE_SENT = 6;
  localparam P_DONE_WAIT = 7;
  localparam P_IDLE = 8;
  localparam P_BEFORE_DECISION = 9;
  localparam NUM_POINTS = 10;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = !clk;

  // Test data from the reference model
  reg  [              31:0] case_mem                    [0:MAX_WORDS-1];
  reg  [               7:0] llr_mem                     [ 0:MAX_LLRS-1];

  // Start and abort
  reg                       start_valid = 1'b0;
  wire                      start_ready;
  reg  [               3:0] start_id = 4'd0;
  reg  [               3:0] start_a = 4'd0;
  reg  [               3:0] start_qm = 4'd0;
  reg  [              13:0] start_e = 14'd0;
  reg  [               2:0] start_scale = 3'd0;
  reg  [            AW-1:0] start_in_addr = {AW{1'b0}};
  reg  [            AW-1:0] start_out_addr = {AW{1'b0}};
  reg                       abort_valid = 1'b0;
  reg  [               3:0] abort_id = 4'd0;
  wire                      fetching;

  // DMA read client
  wire                      rd_cmd_valid;
  reg                       rd_cmd_ready = 1'b0;
  wire [            AW-1:0] rd_cmd_addr;
  wire [`OGC_DMA_LEN_W-1:0] rd_cmd_len;
  reg                       rd_data_valid = 1'b0;
  wire                      rd_data_ready;
  reg  [             127:0] rd_data = 128'd0;
  reg                       rd_data_last = 1'b0;
  reg                       rd_data_err = 1'b0;

  // DMA write client
  wire                      wr_cmd_valid;
  reg                       wr_cmd_ready = 1'b0;
  wire [            AW-1:0] wr_cmd_addr;
  wire [`OGC_DMA_LEN_W-1:0] wr_cmd_len;
  wire                      wr_data_valid;
  reg                       wr_data_ready = 1'b0;
  wire [             127:0] wr_data;
  wire                      wr_data_last;
  reg                       wr_done_valid = 1'b0;
  reg                       wr_done_err = 1'b0;

  // Completion
  wire                      done_valid;
  reg                       done_ready = 1'b0;
  wire [               3:0] done_id;
  wire [               3:0] done_status;
  wire [               9:0] done_cycles;
  wire [              10:0] done_corr;
  wire [              10:0] done_margin;
  wire                      decide_event;

  ogc_rmd #(
      .ADDR_WIDTH(AW)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_ready   (start_ready),
      .start_id      (start_id),
      .start_a       (start_a),
      .start_qm      (start_qm),
      .start_e       (start_e),
      .start_scale   (start_scale),
      .start_in_addr (start_in_addr),
      .start_out_addr(start_out_addr),
      .abort_valid   (abort_valid),
      .abort_id      (abort_id),
      .fetching      (fetching),
      .rd_cmd_valid  (rd_cmd_valid),
      .rd_cmd_ready  (rd_cmd_ready),
      .rd_cmd_addr   (rd_cmd_addr),
      .rd_cmd_len    (rd_cmd_len),
      .rd_data_valid (rd_data_valid),
      .rd_data_ready (rd_data_ready),
      .rd_data       (rd_data),
      .rd_data_last  (rd_data_last),
      .rd_data_err   (rd_data_err),
      .wr_cmd_valid  (wr_cmd_valid),
      .wr_cmd_ready  (wr_cmd_ready),
      .wr_cmd_addr   (wr_cmd_addr),
      .wr_cmd_len    (wr_cmd_len),
      .wr_data_valid (wr_data_valid),
      .wr_data_ready (wr_data_ready),
      .wr_data       (wr_data),
      .wr_data_last  (wr_data_last),
      .wr_done_valid (wr_done_valid),
      .wr_done_err   (wr_done_err),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_id       (done_id),
      .done_status   (done_status),
      .done_cycles   (done_cycles),
      .done_corr     (done_corr),
      .done_margin   (done_margin),
      .decide_event  (decide_event)
  );

  // Current case
  integer case_index = 0;
  integer job_a = 1;
  integer job_qm = 1;
  integer job_e = 1;
  integer job_scale = 0;
  integer job_id = 0;
  integer job_llr_base = 0;
  reg [AW-1:0] job_in_addr = {AW{1'b0}};
  reg [AW-1:0] job_out_addr = {AW{1'b0}};
  integer job_flags = 0;
  integer job_abort_point = 0;
  integer job_abort_param = 0;
  integer job_reset_point = 0;
  integer job_reset_param = 0;
  integer job_value = 0;
  integer job_corr = 0;
  integer job_margin = 0;
  integer job_beats = 1;
  integer job_bytes = 1;
  integer stall_percent = 30;
  integer done_delay = 0;

  integer errors = 0;
  integer checks = 0;
  integer cycle = 0;

  // Job progress as seen on the ports, updated at each rising edge
  reg holding = 1'b0;
  reg fetch_expected = 1'b0;
  reg started = 1'b0;
  integer start_cycle = 0;
  reg cmd_taken = 1'b0;
  integer cmd_count = 0;
  integer beats_due = 0;
  integer beats_sent = 0;
  integer beats_taken = 0;
  reg last_taken = 1'b0;
  integer last_cycle = 0;
  integer decide_count = 0;
  integer decide_cycle = 0;
  reg wr_cmd_seen = 1'b0;
  reg wr_cmd_taken = 1'b0;
  integer wr_cmd_count = 0;
  integer wr_cmd_cycle = 0;
  integer wr_beats_taken = 0;
  integer wr_data_cycle = 0;
  integer wr_idle_run = 0;
  reg wr_done_sent = 1'b0;
  reg done_seen = 1'b0;
  reg write_with_decision = 1'b0;
  reg [3:0] seen_id = 4'd0;
  reg [3:0] seen_status = 4'd0;
  integer seen_cycles = 0;
  integer seen_corr = 0;
  integer seen_margin = 0;

  // Aborts as they landed, and the holds that let them land where the case asks
  reg abort_fired = 1'b0;
  integer abort_landed = 0;
  integer other_landed = 0;
  integer abort_cycle = 0;
  integer landed_count[0:NUM_POINTS-1];
  integer other_count[0:NUM_POINTS-1];
  integer reset_count = 0;
  integer decided_asked = 0;
  integer decided_on_write = 0;
  wire hold_cmd = !abort_fired && job_abort_point == P_BEFORE_CMD;
  wire hold_wr_cmd = !abort_fired && job_abort_point == P_WRITE_CMD && job_abort_param == 0;
  wire hold_wr_data = !abort_fired && job_abort_point == P_WRITE_CMD && job_abort_param != 0;
  wire               hold_wr_done = (!abort_fired && job_abort_point == P_WRITE_SENT) ||
                                     job_reset_point == P_WRITE_SENT;
  wire hold_done = !abort_fired && job_abort_point == P_DONE_WAIT;

  // Handshakes of the cycle before, for the stability checks
  reg rd_cmd_held = 1'b0;
  reg [AW-1:0] rd_cmd_addr_prev;
  reg [15:0] rd_cmd_len_prev;
  reg wr_cmd_held = 1'b0;
  reg [AW-1:0] wr_cmd_addr_prev;
  reg [15:0] wr_cmd_len_prev;
  reg wr_data_held = 1'b0;
  reg [127:0] wr_data_prev;
  reg done_held = 1'b0;
  reg [40:0] done_prev;

  // Decision cycles of the first decided job of each A
  integer cycles_of_a[1:11];

  function automatic integer point_now(input reg decided_now, input reg wr_cmd_now);
    if (!holding) return P_IDLE;
    if (!cmd_taken) return P_BEFORE_CMD;
    if (!last_taken) return P_IN_BEATS;
    if (!wr_cmd_seen && !wr_cmd_now)
      return (decide_count > 0 || decided_now) ? P_DECIDED : P_DECIDING;
    if (wr_beats_taken == 0) return P_WRITE_CMD;
    if (!wr_done_sent) return P_WRITE_SENT;
    return P_DONE_WAIT;
  endfunction

  task automatic fail(input string text);
    $display("ERROR: case %0d cycle %0d: %s", case_index, cycle, text);
    errors = errors + 1;
  endtask

  // Serve both DMA ports, take completions and check the ports
  integer byte_index;
  reg [127:0] beat;
  reg [127:0] expected_beat;
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_data_last  <= 1'b0;
      rd_data_err   <= 1'b0;
      wr_cmd_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      done_ready    <= 1'b0;
      beats_due      = 0;
      holding        = 1'b0;
      fetch_expected = 1'b0;
      rd_cmd_held    = 1'b0;
      wr_cmd_held    = 1'b0;
      wr_data_held   = 1'b0;
      done_held      = 1'b0;
      wr_idle_run    = 0;
    end else begin
      // Check the unit's state against the job
      checks = checks + 1;
      if (start_ready !== !holding)
        fail($sformatf(
             "start_ready %b while %0s a job", start_ready, holding ? "holding" : "not holding"));
      if (!(start_valid && start_ready) && fetching !== fetch_expected) begin
        fail($sformatf(
             "fetching %b, expected %b (%0d of %0d beats taken)",
             fetching,
             fetch_expected,
             beats_taken,
             job_beats
             ));
      end
      if (fetch_expected && cmd_taken && rd_data_ready !== 1'b1) begin
        fail("rd_data_ready low while fetching after the command");
      end
      if (!holding && (rd_cmd_valid || wr_cmd_valid || wr_data_valid || done_valid || decide_event)) begin
        fail("port activity without a job");
      end

      // Order of the decision and the completion
      if (decide_event) begin
        if (!last_taken) fail("decide_event before the last beat was taken");
        if ((job_flags & F_READ_ERR) != 0) fail("decide_event after a read error");
        if (abort_landed >= P_BEFORE_CMD && abort_landed <= P_DECIDING && abort_cycle < cycle) begin
          fail("decide_event after an abort before the decision");
        end
      end
      if (done_valid) begin
        if (cmd_taken && !last_taken) fail("completion before the last beat was taken");
        if (wr_cmd_taken && !wr_done_sent) fail("completion before the write response");
      end

      // Stability of held handshakes
      if (rd_cmd_held && !(abort_landed == P_BEFORE_CMD) &&
          (!rd_cmd_valid || rd_cmd_addr !== rd_cmd_addr_prev || rd_cmd_len !== rd_cmd_len_prev)) begin
        fail("read command changed before its handshake");
      end
      if (wr_cmd_held && (!wr_cmd_valid || wr_cmd_addr !== wr_cmd_addr_prev || wr_cmd_len !== wr_cmd_len_prev)) begin
        fail("write command changed before its handshake");
      end
      if (wr_data_held && (!wr_data_valid || wr_data !== wr_data_prev)) begin
        fail("write beat changed before its handshake");
      end
      if (done_held && (!done_valid || {done_id, done_status, done_cycles, done_corr, done_margin} !== done_prev)) begin
        fail("completion changed before its handshake");
      end

      // Abort, and where it landed
      if (abort_valid) begin
        if (abort_id == job_id[3:0]) begin
          abort_landed = point_now(decide_event, wr_cmd_valid);
          abort_cycle = cycle;
          landed_count[abort_landed] = landed_count[abort_landed] + 1;
        end else begin
          other_landed = point_now(decide_event, wr_cmd_valid);
          other_count[other_landed] = other_count[other_landed] + 1;
        end
      end

      // Start
      if (start_valid && start_ready) begin
        holding        = 1'b1;
        fetch_expected = 1'b1;
        started        = 1'b1;
        start_cycle    = cycle;
      end

      // Read command
      if (abort_landed == P_BEFORE_CMD && abort_cycle < cycle && rd_cmd_valid) begin
        fail("read command still raised after an abort before it was taken");
      end
      if (rd_cmd_valid && rd_cmd_ready) begin
        checks = checks + 1;
        if (cmd_taken) fail("second read command");
        if (rd_cmd_addr !== job_in_addr || rd_cmd_len !== job_e[15:0]) begin
          fail($sformatf(
               "read command at %h length %0d, expected %h length %0d",
               rd_cmd_addr,
               rd_cmd_len,
               job_in_addr,
               job_e
               ));
        end
        cmd_taken  = 1'b1;
        cmd_count  = cmd_count + 1;
        beats_due  = job_beats;
        beats_sent = 0;
      end
      rd_cmd_held      = rd_cmd_valid && !rd_cmd_ready;
      rd_cmd_addr_prev = rd_cmd_addr;
      rd_cmd_len_prev  = rd_cmd_len;
      rd_cmd_ready <= !hold_cmd && ($urandom % 100) >= 40;
      if (abort_landed == P_BEFORE_CMD && abort_cycle == cycle) fetch_expected = 1'b0;

      // Read data, realigned, with random gaps
      if (rd_data_valid && rd_data_ready) begin
        beats_taken = beats_taken + 1;
        rd_data_valid <= 1'b0;
        if (rd_data_last) begin
          last_taken     = 1'b1;
          last_cycle     = cycle;
          fetch_expected = 1'b0;
        end
      end
      if ((!rd_data_valid || rd_data_ready) && beats_due > 0 && ($urandom % 100) >= stall_percent) begin
        for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin
          if (beats_sent * 16 + byte_index < job_e) begin
            beat[byte_index*8+:8] = llr_mem[job_llr_base+beats_sent*16+byte_index];
          end else begin
            beat[byte_index*8+:8] = 8'd0;
          end
        end
        rd_data       <= beat;
        rd_data_valid <= 1'b1;
        rd_data_last  <= (beats_due == 1);
        rd_data_err   <= (beats_due == 1) && (job_flags & F_READ_ERR) != 0;
        beats_sent = beats_sent + 1;
        beats_due  = beats_due - 1;
      end

      // Decision
      if (decide_event) begin
        decide_count = decide_count + 1;
        decide_cycle = cycle;
        write_with_decision = wr_cmd_valid;
      end

      // Write command and its one beat
      if (wr_data_valid) begin
        if (!wr_cmd_taken) fail("write beat offered before its command was taken");
        if (wr_beats_taken != 0) fail("second write beat");
        checks = checks + 1;
        expected_beat = 128'd0;
        expected_beat[31:0] = job_value;
        for (byte_index = 0; byte_index < job_bytes; byte_index = byte_index + 1) begin
          if (wr_data[byte_index*8+:8] !== expected_beat[byte_index*8+:8]) begin
            fail($sformatf(
                 "payload byte %0d is %h, model %h (v=%0d)",
                 byte_index,
                 wr_data[byte_index*8+:8],
                 expected_beat[byte_index*8+:8],
                 job_value
                 ));
          end
        end
        if (wr_data_last !== 1'b1) fail("write beat without wr_data_last");
        if (wr_data_ready) begin
          wr_beats_taken = wr_beats_taken + 1;
          wr_data_cycle  = cycle;
        end
      end
      if (wr_cmd_taken && wr_beats_taken == 0 && !wr_data_valid) begin
        wr_idle_run = wr_idle_run + 1;
        if (wr_idle_run == WRITE_GAP_BOUND + 1) fail("write beat owed for more than 64 cycles");
      end else begin
        wr_idle_run = 0;
      end
      wr_data_held = wr_data_valid && !wr_data_ready;
      wr_data_prev = wr_data;
      if (wr_cmd_valid) begin
        wr_cmd_seen = 1'b1;
        if (abort_landed >= P_BEFORE_CMD && abort_landed <= P_DECIDED && abort_cycle < cycle) begin
          fail("write command raised after an abort before it");
        end
        if ((job_flags & F_READ_ERR) != 0) fail("write command after a read error");
      end
      if (wr_cmd_valid && wr_cmd_ready) begin
        checks = checks + 1;
        if (wr_cmd_taken) fail("second write command");
        if (decide_count == 0) fail("write command before the decision");
        if (wr_cmd_addr !== job_out_addr || wr_cmd_len !== job_bytes[15:0]) begin
          fail($sformatf(
               "write command at %h length %0d, expected %h length %0d",
               wr_cmd_addr,
               wr_cmd_len,
               job_out_addr,
               job_bytes
               ));
        end
        wr_cmd_taken = 1'b1;
        wr_cmd_count = wr_cmd_count + 1;
        wr_cmd_cycle = cycle;
      end
      wr_cmd_held      = wr_cmd_valid && !wr_cmd_ready;
      wr_cmd_addr_prev = wr_cmd_addr;
      wr_cmd_len_prev  = wr_cmd_len;
      wr_cmd_ready  <= !hold_wr_cmd && ($urandom % 100) >= 40;
      wr_data_ready <= !hold_wr_data && ($urandom % 100) >= 30;

      // Write response after a random delay
      if (!wr_done_sent && !wr_done_valid && wr_beats_taken == 1 && !hold_wr_done &&
          cycle >= wr_data_cycle + done_delay) begin
        wr_done_valid <= 1'b1;
        wr_done_err   <= (job_flags & F_WRITE_ERR) != 0;
      end else begin
        wr_done_valid <= 1'b0;
        wr_done_err   <= 1'b0;
      end

      // Completion with random backpressure
      if (done_valid) begin
        if (done_ready) begin
          done_seen   = 1'b1;
          holding     = 1'b0;
          seen_id     = done_id;
          seen_status = done_status;
          seen_cycles = done_cycles;
          seen_corr   = done_corr;
          seen_margin = done_margin;
        end
      end
      done_held = done_valid && !done_ready;
      done_prev = {done_id, done_status, done_cycles, done_corr, done_margin};
      done_ready <= !hold_done && ($urandom % 100) >= 35;
      if (wr_done_valid) wr_done_sent = 1'b1;
    end
    cycle = cycle + 1;
  end

  // Check a completed job against the model and the abort table
  integer expected_status;
  integer landed;
  integer asked;
  integer expect_decided;
  reg     acted;
  task automatic check_done();
    acted = job_abort_point != P_NONE && (job_flags & F_OTHER_ID) == 0 &&
            abort_landed >= P_BEFORE_CMD && abort_landed <= P_DECIDED;
    if ((job_flags & F_READ_ERR) != 0) begin
      expected_status = `OGC_ST_READ_ERR;
    end else if (acted) begin
      expected_status = `OGC_ST_ABORTED;
    end else if ((job_flags & F_WRITE_ERR) != 0) begin
      expected_status = `OGC_ST_WRITE_ERR;
    end else begin
      expected_status = `OGC_ST_OK;
    end
    expect_decided = expected_status == `OGC_ST_OK || expected_status == `OGC_ST_WRITE_ERR ||
                     (acted && abort_landed == P_DECIDED);

    checks = checks + 1;
    if (seen_status != expected_status || seen_id != job_id[3:0]) begin
      fail($sformatf(
           "status %0d id %0d, expected %0d id %0d", seen_status, seen_id, expected_status, job_id
           ));
    end

    // Where the abort landed. A unit that raises its write command with
    // decide_event has no point between the two, and there the abort in the
    // decision cycle meets the raised command.
    if (job_abort_point != P_NONE && job_abort_point != P_IDLE) begin
      checks = checks + 1;
      landed = (job_flags & F_OTHER_ID) ? other_landed : abort_landed;
      asked  = job_abort_point == P_BEFORE_DECISION ? P_DECIDING : job_abort_point;
      if (asked == P_DECIDED) begin
        decided_asked = decided_asked + 1;
        if (landed == P_WRITE_CMD && write_with_decision) begin
          decided_on_write = decided_on_write + 1;
          asked = P_WRITE_CMD;
        end
      end
      if (landed != asked) begin
        fail($sformatf("abort landed at point %0d, case asks for %0d", landed, asked));
      end
    end
    if (job_abort_point == P_IDLE && abort_landed != P_IDLE)
      fail("abort before the start was not sent");

    // Reads: the whole command unless the abort came before it
    checks = checks + 1;
    if (acted && abort_landed == P_BEFORE_CMD) begin
      if (cmd_count != 0) fail("read command taken after an abort before it");
    end else if (cmd_count != 1 || beats_taken != job_beats) begin
      fail($sformatf(
           "%0d read commands and %0d of %0d beats taken", cmd_count, beats_taken, job_beats));
    end

    // Decision and write
    checks = checks + 1;
    if (decide_count != (expect_decided ? 1 : 0)) begin
      fail($sformatf("%0d decide_event pulses, expected %0d", decide_count, expect_decided));
    end
    if (expected_status == `OGC_ST_OK || expected_status == `OGC_ST_WRITE_ERR) begin
      if (wr_cmd_count != 1 || wr_beats_taken != 1 || !wr_done_sent) begin
        fail(
            $sformatf(
            "%0d write commands, %0d beats, response %b", wr_cmd_count, wr_beats_taken, wr_done_sent
            ));
      end
    end else if (wr_cmd_seen) begin
      fail("write command raised by a job without output");
    end

    // CORR, MARGIN and the decision cycles
    checks = checks + 1;
    if (expected_status == `OGC_ST_OK || expected_status == `OGC_ST_WRITE_ERR) begin
      if (seen_corr != job_corr || seen_margin != job_margin) begin
        fail($sformatf(
             "CORR %0d MARGIN %0d, model %0d %0d", seen_corr, seen_margin, job_corr, job_margin));
      end
      if (seen_cycles != decide_cycle - last_cycle || seen_cycles > CYCLES_BOUND) begin
        fail($sformatf(
             "done_cycles %0d, %0d cycles from the last beat to decide_event, bound %0d",
             seen_cycles,
             decide_cycle - last_cycle,
             CYCLES_BOUND
             ));
      end
      if (cycles_of_a[job_a] < 0) begin
        cycles_of_a[job_a] = seen_cycles;
      end else if (cycles_of_a[job_a] != seen_cycles) begin
        fail($sformatf(
             "done_cycles %0d, earlier jobs of A=%0d took %0d",
             seen_cycles,
             job_a,
             cycles_of_a[job_a]
             ));
      end
    end else if (decide_count == 0 && (seen_corr != 0 || seen_margin != 0)) begin
      fail($sformatf("CORR %0d MARGIN %0d without a decision", seen_corr, seen_margin));
    end else if (decide_count != 0 && !((seen_corr == job_corr && seen_margin == job_margin) ||
                                          (seen_corr == 0 && seen_margin == 0))) begin
      fail($sformatf(
           "CORR %0d MARGIN %0d after the decision, model %0d %0d",
           seen_corr,
           seen_margin,
           job_corr,
           job_margin
           ));
    end
  endtask

  // Load one case from the case memory
  task automatic load_case(input integer index);
    integer base;
    base                = 1 + index * CASE_WORDS;
    case_index          = index;
    job_a               = case_mem[base+0];
    job_qm              = case_mem[base+1];
    job_e               = case_mem[base+2];
    job_scale           = case_mem[base+3];
    job_id              = case_mem[base+4];
    job_llr_base        = case_mem[base+5];
    job_in_addr         = {case_mem[base+7][7:0], case_mem[base+6]};
    job_out_addr        = {case_mem[base+9][7:0], case_mem[base+8]};
    job_flags           = case_mem[base+10];
    job_abort_point     = case_mem[base+11][7:0];
    job_abort_param     = case_mem[base+11] >> 8;
    job_reset_point     = case_mem[base+12][7:0];
    job_reset_param     = case_mem[base+12] >> 8;
    job_value           = case_mem[base+13];
    job_corr            = case_mem[base+14];
    job_margin          = case_mem[base+15];
    job_beats           = (job_e + 15) / 16;
    job_bytes           = (job_a + 7) / 8;
    stall_percent       = (job_flags & F_NO_GAPS) ? 0 : $urandom % 70;
    done_delay          = $urandom % 12;

    started             = 1'b0;
    cmd_taken           = 1'b0;
    cmd_count           = 0;
    beats_taken         = 0;
    last_taken          = 1'b0;
    decide_count        = 0;
    wr_cmd_seen         = 1'b0;
    write_with_decision = 1'b0;
    wr_cmd_taken        = 1'b0;
    wr_cmd_count        = 0;
    wr_beats_taken      = 0;
    wr_done_sent        = 1'b0;
    done_seen           = 1'b0;
    abort_fired         = 1'b0;
    abort_landed        = P_NONE;
    other_landed        = P_NONE;
  endtask

  // Raise the abort of the case once the job reaches its point
  task automatic drive_abort();
    reg fire;
    fire = 1'b0;
    if (!abort_fired && started && holding) begin
      case (job_abort_point)
        P_BEFORE_CMD: fire = cycle >= start_cycle + job_abort_param;
        P_IN_BEATS: fire = cmd_taken && beats_taken >= job_abort_param;
        P_DECIDING: fire = last_taken && cycle >= last_cycle + job_abort_param;
        P_BEFORE_DECISION:
        fire = last_taken && cycles_of_a[job_a] > 0 &&
               cycle >= last_cycle + cycles_of_a[job_a] - job_abort_param;
        P_DECIDED:
        fire = (decide_count > 0 && cycle >= decide_cycle + job_abort_param) ||
               (decide_event && job_abort_param == 0);
        P_WRITE_CMD:
        fire = job_abort_param == 0 ? wr_cmd_valid : wr_cmd_taken && wr_beats_taken == 0;
        P_WRITE_SENT: fire = wr_beats_taken != 0 && !wr_done_sent;
        P_DONE_WAIT: fire = done_valid;
        default: fire = 1'b0;
      endcase
    end

    // One assignment a cycle, because a second one in the same step is lost in some simulators
    if (fire) begin
      abort_fired = 1'b1;
      abort_id <= (job_flags & F_OTHER_ID) ? job_id[3:0] ^ (4'd1 + $urandom % 15) : job_id[3:0];
    end
    if (abort_valid != fire) abort_valid <= fire;
  endtask

  // Decide whether the job has reached the point of its reset
  function automatic reg reset_due();
    if (!started || !holding) return 1'b0;
    case (job_reset_point)
      P_IN_BEATS:   return cmd_taken && beats_taken >= job_reset_param;
      P_DECIDING:   return last_taken && cycle >= last_cycle + job_reset_param;
      P_WRITE_SENT: return wr_beats_taken != 0 && !wr_done_sent;
      default:      return 1'b0;
    endcase
  endfunction

  // Run one case; after a reset the job starts in the first cycle out of it
  reg after_reset = 1'b0;
  integer job_cycles;
  integer reset_point;
  task automatic run_case(input integer index);
    load_case(index);

    // Abort of an idle unit that names the coming job
    if (job_abort_point == P_IDLE) begin
      abort_valid <= 1'b1;
      abort_id    <= job_id[3:0];
      @(negedge clk);
      abort_valid <= 1'b0;
      repeat (job_abort_param) @(negedge clk);
    end else if (!after_reset) begin
      repeat ($urandom % 4) @(negedge clk);
    end
    after_reset = 1'b0;

    start_valid    <= 1'b1;
    start_id       <= job_id[3:0];
    start_a        <= job_a[3:0];
    start_qm       <= job_qm[3:0];
    start_e        <= job_e[13:0];
    start_scale    <= job_scale[2:0];
    start_in_addr  <= job_in_addr;
    start_out_addr <= job_out_addr;
    job_cycles = 0;
    while (!done_seen && job_cycles < WATCHDOG) begin
      @(negedge clk);
      job_cycles = job_cycles + 1;
      if (started && start_valid) start_valid <= 1'b0;
      drive_abort();

      // Reset in mid-job, and back to a new job at once
      if (job_reset_point != P_NONE && reset_due()) begin
        reset_point = point_now(decide_event, wr_cmd_valid);
        $display("case %0d: reset at point %0d, %0d of %0d beats taken", index, reset_point,
                 beats_taken, job_beats);
        checks = checks + 1;
        if (reset_point != job_reset_point) begin
          fail($sformatf(
               "reset landed at point %0d, case asks for %0d", reset_point, job_reset_point));
        end
        reset_count = reset_count + 1;
        rst_n <= 1'b0;
        repeat (3) @(negedge clk);
        started         = 1'b0;
        job_reset_point = P_NONE;
        job_abort_point = P_NONE;
        rst_n <= 1'b1;
        after_reset = 1'b1;
        return;
      end
    end
    if (abort_valid) abort_valid <= 1'b0;
    if (!done_seen) begin
      fail($sformatf("no completion within %0d cycles", WATCHDOG));
      $display("FAIL: watchdog, %0d errors", errors);
      $error("short-code decoder watchdog");
      $finish;
    end
    check_done();
    $display(
        "case %0d: A %0d Qm %0d E %0d SCALE %0d id %0d: status %0d v %0d CORR %0d MARGIN %0d, %0d cycles%0s%0s",
        index, job_a, job_qm, job_e, job_scale, job_id, seen_status, job_value, seen_corr,
        seen_margin, seen_cycles, job_abort_point != P_NONE ? $sformatf
        (", abort at point %0d%0s", (job_flags & F_OTHER_ID) ? other_landed : abort_landed,
         (job_flags & F_OTHER_ID) ? " of another job" : "") : "",
        (job_flags & (F_READ_ERR | F_WRITE_ERR)) ? ", error response" : "");
  endtask

  string  dir;
  integer case_count;
  integer index;
  integer point;
  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = "build/rmd";
    $readmemh({dir, "/cases.hex"}, case_mem);
    $readmemh({dir, "/llrs.hex"}, llr_mem);
    case_count = case_mem[0];
    if (case_count === 'x || case_count == 0 || case_count > (MAX_WORDS - 1) / CASE_WORDS) begin
      $display("FAIL: no test cases in %0s/cases.hex", dir);
      $error("no test cases");
      $finish;
    end
    for (point = 0; point < NUM_POINTS; point = point + 1) begin
      landed_count[point] = 0;
      other_count[point]  = 0;
    end
    for (index = 1; index <= 11; index = index + 1) cycles_of_a[index] = -1;

    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);

    for (index = 0; index < case_count; index = index + 1) begin
      run_case(index);
    end
    repeat (20) @(negedge clk);

    // Every abort point reached, and the resets
    for (point = P_BEFORE_CMD; point <= P_IDLE; point = point + 1) begin
      $display("abort point %0d: %0d aborts of the job, %0d of another", point,
               landed_count[point], other_count[point]);
      checks = checks + 1;
      if (point == P_DECIDED && landed_count[point] == 0 && decided_asked > 0 &&
          decided_on_write == decided_asked) begin
        $display("abort point %0d: the write command rises with decide_event, so all %0d aborts",
                 point, decided_asked);
        $display("  in the decision cycle met a raised write command");
      end else if (landed_count[point] == 0) begin
        fail($sformatf("no abort landed at point %0d", point));
      end
    end
    checks = checks + 1;
    if (reset_count != 3) fail($sformatf("%0d resets in mid-job, expected 3", reset_count));
    for (index = 1; index <= 11; index = index + 1) begin
      $display("A=%0d: %0d cycles from the last beat to the decision", index, cycles_of_a[index]);
      checks = checks + 1;
      if (cycles_of_a[index] < 0) fail($sformatf("no decided job with A=%0d", index));
    end

    if (errors == 0 && checks > case_count) begin
      $display("PASS: %0d jobs, %0d checks", case_count, checks);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
      $error("short-code decoder checks failed");
    end
    $finish;
  end

endmodule
