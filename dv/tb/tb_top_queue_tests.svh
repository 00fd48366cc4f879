  // ---------------------------------------------------------------------
  // Job queue, counter and DMA tests
  // ---------------------------------------------------------------------

  // Master-port observations of these tests
  longint qt_fetch_cycle[4][256];
  longint qt_abort_cycle[4][256];
  int     qt_fetch_seq = 0;
  int     qt_fetch_ring = 0;
  int     qt_fetch_first = 0;
  int     qt_fetch_count = 0;
  longint qt_rd_err = 0;
  longint qt_wr_err = 0;
  longint qt_fetch_err = 0;
  longint qt_id_switches = 0;
  int     qt_last_rid = -1;
  bit     qt_rd_bad[16];
  bit     qt_in_burst[16];
  int     qt_near_pairs = 0;
  int     qt_aborts = 0;
  int     qt_burst_aborts = 0;
  int     qt_not_found_fetched = 0;
  bit     qt_trace = $test$plusargs("queue_trace");
  int     qt_short_decodes[$];
  longint qt_beat_runs = 0;
  longint qt_meet_rd_wr = 0;
  longint qt_meet_rd_cpl = 0;
  bit     qt_rd_end_bad;
  longint qt_last_beat[16];

  // Note a descriptor read: ring, first index and descriptor count
  function automatic void qt_note_fetch(longint addr, int len);
    int index;
    for (int r = 0; r < 4; r++) begin
      if (fetch_area_hi[r] <= fetch_area_lo[r] || addr < fetch_area_lo[r] || addr >= fetch_area_hi[r]) continue;
      index = int'((addr - fetch_area_lo[r]) / 64);
      qt_fetch_ring = r;
      qt_fetch_first = index;
      qt_fetch_count = (len + 4) / 4;
      for (int k = 0; k < qt_fetch_count && index + k < 256; k++) qt_fetch_cycle[r][index+k] = cycle;
      qt_fetch_seq++;
      if (qt_trace) $display("[tb] @%0d fetch of ring %0d indices %0d to %0d", cycle, r, index, index + qt_fetch_count - 1);
    end
  endfunction

  // Count error bursts, descriptor fetches and read interleaving
  always @(posedge clk) begin
    if (!rst_n) begin
      qt_rd_err = 0;
      qt_wr_err = 0;
      qt_fetch_err = 0;
      qt_last_rid = -1;
      for (int i = 0; i < 16; i++) begin
        qt_rd_bad[i]   = 1'b0;
        qt_in_burst[i] = 1'b0;
      end
    end else begin
      qt_rd_end_bad = 1'b0;
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 4'd0)
        qt_note_fetch(longint'(m_axi_araddr), int'(m_axi_arlen));
      if (m_axi_rvalid && m_axi_rready) begin
        if (qt_last_rid >= 0 && int'(m_axi_rid) != qt_last_rid && qt_in_burst[qt_last_rid]) qt_id_switches++;
        if (qt_in_burst[m_axi_rid] && qt_last_beat[m_axi_rid] == cycle - 1) qt_beat_runs++;
        qt_last_beat[m_axi_rid] = cycle;
        qt_last_rid = int'(m_axi_rid);
        if (m_axi_rresp[1]) qt_rd_bad[m_axi_rid] = 1'b1;
        qt_in_burst[m_axi_rid] = !m_axi_rlast;
        qt_rd_end_bad = m_axi_rlast && qt_rd_bad[m_axi_rid];
        if (m_axi_rlast) begin
          if (qt_rd_bad[m_axi_rid]) begin
            qt_rd_err++;
            if (m_axi_rid == 4'd0) qt_fetch_err++;
          end
          qt_rd_bad[m_axi_rid] = 1'b0;
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) qt_wr_err++;

      // Counted events that meet in one cycle
      if (qt_rd_end_bad && m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) qt_meet_rd_wr++;
      if (qt_rd_end_bad && m_axi_bvalid && m_axi_bready && m_axi_bid == 4'd0 && !m_axi_bresp[1]) qt_meet_rd_cpl++;
    end
  end

  // Split the loaded jobs into long ring heads and short jobs
  task automatic qt_split_defs(output int heads[$], output int fast[$], output int decodes[$],
                               output int encodes[$]);
    heads = {};
    fast = {};
    decodes = {};
    encodes = {};
    for (int d = 0; d < def_name.size(); d++) begin
      if (def_comb_op(d) != 0 && def_status[d] != ST_INVALID) continue;
      if (def_name[d].substr(0, 4) == "head_") begin
        if (def_status[d] == ST_OK) heads.push_back(d);
        continue;
      end
      if (def_opcode(d) == 1 && def_status[d] inside {ST_OK, ST_CRC_FAIL}) decodes.push_back(d);
      if (def_opcode(d) inside {2, 3}) encodes.push_back(d);
      if (def_in_len[d] <= 4096) fast.push_back(d);
    end
    $display("[tb] %0d ring heads, %0d short jobs, %0d decodes, %0d encodes", heads.size(), fast.size(),
             decodes.size(), encodes.size());
  endtask

  task automatic qt_need_heads(int heads[$], int fast[$]);
    if (heads.size() == 0 || fast.size() == 0) abort_test("the job files need ring heads and short jobs");
    qt_short_decodes = {};
    foreach (fast[k]) if (def_opcode(fast[k]) == 1 && def_status[fast[k]] inside {ST_OK, ST_CRC_FAIL})
      qt_short_decodes.push_back(fast[k]);
  endtask

  // Place a job with its input and output at chosen byte offsets
  function automatic longint qt_alloc(int nbytes, int offset);
    longint addr;
    next_free = ((next_free + 63) & ~64'h3F) + 64;
    addr = next_free + offset;
    next_free = addr + nbytes + 32;
    return addr;
  endfunction

  task automatic qt_make_instance(int d, int ring, int in_offset, int out_offset, output int inst);
    longint in_addr;
    longint out_addr;
    longint guard_lo;
    int span;
    int guard_len;
    int op;
    inst = inst_def.size();
    op = def_opcode(d);
    in_addr = qt_alloc(def_in_len[d] > 0 ? def_in_len[d] : 16, in_offset);
    for (int b = 0; b < def_in_len[d]; b++) u_mem.write_byte(in_addr + b, in_pool[def_in_off[d]+b]);
    span = def_out_span(d);
    out_addr = qt_alloc(span, out_offset);
    guard_lo = (out_addr & ~64'hF) - 16;
    guard_len = int'((((out_addr + span + 15) & ~64'hF) + 16) - guard_lo);
    inst_guard_off.push_back(guard_pool.size());
    for (int b = 0; b < guard_len; b++) begin
      byte unsigned v = 8'($urandom);
      guard_pool.push_back(v);
      u_mem.write_byte(guard_lo + b, v);
    end
    tag_count++;
    inst_def.push_back(d);
    inst_ring.push_back(ring);
    inst_index.push_back(-1);
    inst_tag.push_back({8'hA5, 8'($urandom), 16'(tag_count)});
    inst_in_addr.push_back(in_addr);
    inst_out_addr.push_back(out_addr);
    inst_out_span.push_back(span);
    inst_guard_lo.push_back(guard_lo);
    inst_guard_len.push_back(guard_len);
    inst_state.push_back(STATE_NEW);
    inst_force.push_back(-1);
    inst_abort.push_back(0);
    inst_post_cycle.push_back(0);
    inst_done_cycle.push_back(0);
    inst_cycles.push_back(0);
    inst_in_region.push_back(add_region(in_addr, in_addr + (def_in_len[d] > 0 ? def_in_len[d] : 1),
                                        op == 1 ? `OGC_CLIENT_RREC : `OGC_CLIENT_ENC, DIR_READ,
                                        $sformatf("input of %s", def_name[d])));
    inst_out_region.push_back(add_region(out_addr, out_addr + span, op == 1 ? `OGC_CLIENT_RES : `OGC_CLIENT_ENC,
                                         DIR_WRITE, $sformatf("output of %s", def_name[d])));
    if (def_status[d] == ST_INVALID || def_status[d] == ST_COMB_ERR) begin
      rg_live[inst_in_region[inst]]  = 1'b0;
      rg_live[inst_out_region[inst]] = 1'b0;
    end
  endtask

  // Write a job straight into a ring slot, without a doorbell
  task automatic qt_place(int d, int r, int index, output int inst);
    make_instance(d, r, inst);
    inst_index[inst] = index;
    write_desc(inst);
    inst_state[inst] = STATE_POSTED;
    inst_post_cycle[inst] = cycle;
    slot_inst[r][index] = inst;
    ring_open[r].push_back(inst);
    expected_total++;
  endtask

  // Fill count slots from the ring's producer index: a head first when asked, then short jobs, half of
  // them decodes
  task automatic qt_fill(int r, int count, bit with_head, int heads[$], int fast[$]);
    int inst;
    int size = 1 << ring_log2[r];
    for (int k = 0; k < count; k++) begin
      if (k == 0 && with_head) qt_place(heads[$urandom_range(heads.size() - 1, 0)], r, ring_prod[r], inst);
      else if (qt_short_decodes.size() > 0 && $urandom_range(1, 0))
        qt_place(qt_short_decodes[$urandom_range(qt_short_decodes.size() - 1, 0)], r, ring_prod[r], inst);
      else qt_place(fast[$urandom_range(fast.size() - 1, 0)], r, ring_prod[r], inst);
      ring_prod[r] = (ring_prod[r] + 1) % size;
    end
  endtask

  function automatic int qt_open_at(int r, int index);
    for (int k = 0; k < ring_open[r].size(); k++) if (inst_index[ring_open[r][k]] == index) return ring_open[r][k];
    return -1;
  endfunction

  // A decode behind an unfinished decode of its ring cannot have finished, so an abort must find it.
  // Other jobs are aborted only with an answer, since a finished job that waits to complete in index
  // order may be reported either way.
  function automatic bit qt_certain(int inst);
    int d = inst_def[inst];
    return def_opcode(d) == 1 && def_status[d] inside {ST_OK, ST_CRC_FAIL} && def_comb_op(d) == 0;
  endfunction

  // Abort one posted decode behind its ring head, without waiting for the answer
  task automatic qt_abort_now(int r, int index);
    int inst = qt_open_at(r, index);
    if (inst < 0 || inst_abort[inst] != 0 || !qt_certain(inst)) return;
    inst_abort[inst] = 2;
    axil_write(`OGC_REG_ABORT_REQ, {22'd0, 2'(r), 8'(index)});
    qt_abort_cycle[r][index] = cycle;
    qt_aborts++;
    qt_burst_aborts++;
    if (qt_trace) $display("[tb] @%0d abort of ring %0d index %0d written", cycle, r, index);
  endtask

  // Wait until queued aborts have finished, and check that the last one was found
  task automatic qt_drain_aborts(string what);
    logic [31:0] data;
    int quiet = 0;
    int polls = 0;
    while (quiet < 2) begin
      axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
      repeat (60) @(posedge clk);
      axil_read(`OGC_REG_ABORT_STATUS, data);
      if (data[1:0] == 2'd1) quiet = 0;
      else quiet++;
      if (++polls > 200) abort_test($sformatf("%s: ABORT_STATUS stays in progress", what));
    end
    if (qt_burst_aborts > 0)
      check(data[1:0] == 2'd2, $sformatf("%s: ABORT_STATUS %0d after %0d aborts of posted, unfinished decodes, expected 2",
                                         what, data[1:0], qt_burst_aborts));
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    qt_burst_aborts = 0;
  endtask

  // Abort one job and wait for the answer
  task automatic qt_abort_wait(int r, int index, output int status);
    logic [31:0] data;
    int polls = 0;
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    axil_write(`OGC_REG_ABORT_REQ, {22'd0, 2'(r), 8'(index)});
    qt_abort_cycle[r][index] = cycle;
    qt_aborts++;
    do begin
      axil_read(`OGC_REG_IRQ_STATUS, data);
      if (++polls > 2000) abort_test($sformatf("abort of ring %0d index %0d never finished", r, index));
    end while (!data[6]);
    axil_read(`OGC_REG_ABORT_STATUS, data);
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    status = int'(data[1:0]);
  endtask

  function automatic bit qt_record_in_memory(int r, int index);
    logic [31:0] word1;
    int size = 1 << cq_log2;
    for (int q = 0; q < size; q++) begin
      word1 = mem_read_word(cq_base + 16 * q + 4);
      if (word1 != 32'hEEEE_EEEE && int'(word1[9:8]) == r && int'(word1[7:0]) == index) return 1;
    end
    return 0;
  endfunction

  // Jobs behind an unfinished head must have no record yet
  task automatic qt_check_no_record(int r, int first_inst, string what);
    for (int k = 0; k < ring_open[r].size(); k++) begin
      int inst = ring_open[r][k];
      if (inst < first_inst) continue;
      check(inst_state[inst] != STATE_DONE && !qt_record_in_memory(r, inst_index[inst]),
            $sformatf("%s: ring %0d index %0d completed %0d cycles after its doorbell while a decode with E = 8192 ahead of it was still open; the test relies on that order",
                      what, r, inst_index[inst], cycle - inst_post_cycle[inst]));
    end
  endtask

  // Count aborts written within a few cycles of a fetch of the neighbouring index
  task automatic qt_count_near_pairs(int r, int first, int last);
    for (int i = first; i <= last && i < 256; i++) begin
      if (qt_abort_cycle[r][i] == 0) continue;
      for (int j = i - 1; j <= i + 1; j += 2) begin
        if (j < 0 || j > 255 || j / 32 != i / 32 || qt_fetch_cycle[r][j] == 0) continue;
        if (qt_fetch_cycle[r][j] - qt_abort_cycle[r][i] <= 8 && qt_abort_cycle[r][i] - qt_fetch_cycle[r][j] <= 8)
          qt_near_pairs++;
      end
    end
  endtask

  function automatic void qt_clear_marks();
    for (int r = 0; r < 4; r++)
      for (int i = 0; i < 256; i++) begin
        qt_fetch_cycle[r][i] = 0;
        qt_abort_cycle[r][i] = 0;
      end
  endfunction

  function automatic bit qt_certain_at(int r, int index);
    int inst = qt_open_at(r, index);
    return inst >= 0 && qt_certain(inst);
  endfunction

  // Pick count decodes of a ring from index first to last, with neighbours in pairs
  function automatic void qt_pick(int r, int first, int last, int count, output int picked[$]);
    bit taken[256];
    int index;
    picked = {};
    for (int tries = 0; tries < 1000 && picked.size() < count; tries++) begin
      index = $urandom_range(last, first);
      if (taken[index] || !qt_certain_at(r, index)) continue;
      taken[index] = 1;
      picked.push_back(index);
      if (index + 1 <= last && !taken[index+1] && qt_certain_at(r, index + 1) && picked.size() < count &&
          $urandom_range(1, 0)) begin
        taken[index+1] = 1;
        picked.push_back(index + 1);
      end
    end
  endfunction

  // Counters against the records and the error responses seen
  task automatic qt_check_counters(string what);
    $display("[tb] %s: expected counters CNT_STATUS %0d %0d %0d %0d %0d %0d %0d %0d, CNT_FETCH_ERR %0d, CNT_RD_ERR %0d, CNT_WR_ERR %0d",
             what, status_count[0], status_count[1], status_count[2], status_count[3], status_count[4],
             status_count[5], status_count[6], status_count[7], qt_fetch_err, qt_rd_err, qt_wr_err);
    for (int s = 0; s < loop_8; s++)
      axil_expect(`OGC_REG_CNT_BASE + 16'(4 * s), status_count[s], 32'hFFFF_FFFF,
                  $sformatf("%s: CNT_STATUS %0d", what, s));
    axil_expect(`OGC_REG_CNT_DESC_ERR, 32'(qt_fetch_err), '1, $sformatf("%s: CNT_FETCH_ERR", what));
    axil_expect(`OGC_REG_CNT_RD_ERR, 32'(qt_rd_err), '1, $sformatf("%s: CNT_RD_ERR", what));
    axil_expect(`OGC_REG_CNT_WR_ERR, 32'(qt_wr_err), '1, $sformatf("%s: CNT_WR_ERR", what));
  endtask

  // Program a ring register by register, as quickly as the port allows
  task automatic qt_ring_regs(int r, int log2size, bit base_too);
    ring_log2[r] = log2size;
    fetch_area_lo[r] = ring_base[r];
    fetch_area_hi[r] = ring_base[r] + 64 * (1 << log2size);
    if (base_too) begin
      axil_write(ring_reg(r, `OGC_RING_BASE_LO), ring_base[r][31:0]);
      if (ring_base[r][63:32] != 0) axil_write(ring_reg(r, `OGC_RING_BASE_HI), ring_base[r][63:32]);
    end
    axil_write(ring_reg(r, `OGC_RING_LOG2SIZE), log2size);
  endtask

  task automatic qt_cq_regs(int log2size);
    cq_log2 = log2size;
    cq_base = CQ_AREA + (use_high ? HIGH_OFFSET : 0);
    cq_seen = 0;
    fill_cq_pattern();
    cq_lo = cq_base;
    cq_hi = cq_base + 16 * (1 << log2size);
    axil_write(`OGC_REG_CQ_BASE_LO, cq_base[31:0]);
    if (cq_base[63:32] != 0) axil_write(`OGC_REG_CQ_BASE_HI, cq_base[63:32]);
    axil_write(`OGC_REG_CQ_LOG2SIZE, log2size);
  endtask

  // ---------------------------------------------------------------------
  // Posting and aborts in the first cycles after reset
  // ---------------------------------------------------------------------

  // Ring 0 at its reset base of 0, enabled and rung in the first cycles and aborted behind the doorbell;
  // ring 1 rung and aborted while disabled, then enabled and aborted again
  task automatic qt_boot_round(string what, int heads[$], int fast[$]);
    int picked[$];
    int count0 = $urandom_range(48, 33);
    int count1 = $urandom_range(40, 20);
    longint start = cycle;
    longint doorbell_at;
    logic [31:0] data;
    bit was_reset;

    reset_counts();
    irq_mode = 0;
    axil_no_delay = 1;
    ring_base[0] = 0;
    ring_base[1] = RING_AREA + 64'h4000 + (use_high ? HIGH_OFFSET : 0);
    ring_log2[0] = 6;
    ring_log2[1] = 8;
    fetch_area_lo[0] = ring_base[0];
    fetch_area_hi[0] = ring_base[0] + 64 * 64;
    fetch_area_lo[1] = ring_base[1];
    fetch_area_hi[1] = ring_base[1] + 64 * 256;
    cq_base = CQ_AREA + (use_high ? HIGH_OFFSET : 0);
    cq_lo = cq_base;
    cq_hi = cq_base + 16 * 64;
    monitor_on = 1;
    for (int r = 0; r < loop_2; r++) begin
      ring_prod[r] = 0;
      ring_cons[r] = 0;
    end

    // Descriptors are in memory before the first register access
    qt_fill(0, count0, 1, heads, fast);
    qt_fill(1, count1, 1, heads, fast);

    // Ring 0 enabled and rung at once, so that its first fetches and aborts meet the clear after reset
    axil_write(ring_reg(0, `OGC_RING_LOG2SIZE), 6);
    axil_write(ring_reg(0, `OGC_RING_CTRL), 1);
    ring_on[0] = 1;
    doorbell_at = cycle;
    axil_write(ring_reg(0, `OGC_RING_PROD), ring_prod[0]);
    qt_pick(0, 1, count0 - 1, 12, picked);
    foreach (picked[k]) qt_abort_now(0, picked[k]);
    $display("[tb] %s: ring 0 doorbell %0d cycles after reset, %0d aborts by cycle %0d", what, doorbell_at - start,
             picked.size(), cycle - start);

    // Ring 1 rung and aborted while disabled, then enabled
    qt_ring_regs(1, 8, 1);
    axil_write(ring_reg(1, `OGC_RING_PROD), ring_prod[1]);
    qt_pick(1, 1, count1 - 1, 6, picked);
    foreach (picked[k]) qt_abort_now(1, picked[k]);
    axil_write(ring_reg(1, `OGC_RING_CTRL), 1);
    ring_on[1] = 1;
    qt_pick(1, 1, count1 - 1, 6, picked);
    foreach (picked[k]) qt_abort_now(1, picked[k]);
    $display("[tb] %s: last abort written %0d cycles after reset, %0d aborts in all", what, cycle - start,
             qt_aborts);

    // The completion ring last, since nothing can complete before the heads
    qt_cq_regs(6);

    // Every job sits behind an unfinished head, so no record can exist yet
    axil_read(`OGC_REG_CQ_PROD, data);
    check(data == 0, $sformatf("%s: CQ_PROD %0d %0d cycles after reset, expected 0 behind two open E = 8192 heads",
                               what, data, cycle - start));
    for (int r = 0; r < loop_2; r++) qt_check_no_record(r, 0, what);
    axil_no_delay = 0;
    qt_drain_aborts(what);

    // Collect every record
    run_jobs(0, was_reset);
    print_summary(what);
  endtask

  // Abort jobs of a disabled ring so that their abort bits stay set, then reset and post new jobs on the
  // same indices, which must run normally
  task automatic qt_stale_abort_round(int heads[$], int fast[$]);
    int picked[$];
    int status;
    int count2 = 48;
    bit was_reset;
    longint start;

    $display("[tb] stale abort bits: ring 2 disabled, %0d posted, aborts by index, then reset in traffic", count2);
    setup_ring(2, 6, 0);
    reset_counts();
    qt_fill(2, count2, 0, heads, fast);
    axil_write(ring_reg(2, `OGC_RING_PROD), ring_prod[2]);
    picked = '{0, 1, 30, 31, 32, 33, 47};
    foreach (picked[k]) begin
      qt_abort_wait(2, picked[k], status);
      check(status == 2, $sformatf("abort of ring 2 index %0d, posted in a disabled ring: ABORT_STATUS %0d, expected 2",
                                   picked[k], status));
    end

    // Ring 3 fetching with aborts in flight when the reset comes
    ring_base[3] = RING_AREA + 3 * 64'h4000 + (use_high ? HIGH_OFFSET : 0);
    ring_prod[3] = 0;
    ring_cons[3] = 0;
    qt_ring_regs(3, 5, 1);
    qt_fill(3, 24, 1, heads, fast);
    axil_write(ring_reg(3, `OGC_RING_CTRL), 1);
    axil_no_delay = 1;
    axil_write(ring_reg(3, `OGC_RING_PROD), ring_prod[3]);
    qt_pick(3, 1, 23, 10, picked);
    foreach (picked[k]) qt_abort_now(3, picked[k]);
    axil_no_delay = 0;
    qt_burst_aborts = 0;
    $display("[tb] stale abort bits: reset %0d cycles after the ring 3 doorbell, with %0d aborts behind it",
             cycle - inst_post_cycle[ring_open[3][0]], picked.size());

    // Reset with the bits set
    assert_reset($urandom_range(8, 2));
    retire_all();
    for (int s = 0; s < loop_8; s++) status_count[s] = 0;
    monitor_on = 0;
    rst_n <= 1'b1;
    start = cycle;

    // New jobs on the same indices, posted in the first cycles after reset
    reset_counts();
    axil_no_delay = 1;
    ring_prod[2] = 0;
    ring_cons[2] = 0;
    ring_log2[2] = 6;
    qt_fill(2, count2, 1, heads, fast);
    monitor_on = 1;
    qt_ring_regs(2, 6, 1);
    axil_write(ring_reg(2, `OGC_RING_CTRL), 1);
    ring_on[2] = 1;
    axil_write(ring_reg(2, `OGC_RING_PROD), ring_prod[2]);
    $display("[tb] stale abort bits: new ring 2 doorbell %0d cycles after reset", cycle - start);

    // Ring 3 with a head and aborts right behind its doorbell
    ring_base[3] = RING_AREA + 3 * 64'h4000 + (use_high ? HIGH_OFFSET : 0);
    ring_prod[3] = 0;
    ring_cons[3] = 0;
    qt_ring_regs(3, 5, 1);
    qt_fill(3, 24, 1, heads, fast);
    axil_write(ring_reg(3, `OGC_RING_CTRL), 1);
    ring_on[3] = 1;
    axil_write(ring_reg(3, `OGC_RING_PROD), ring_prod[3]);
    qt_pick(3, 1, 23, 8, picked);
    foreach (picked[k]) qt_abort_now(3, picked[k]);
    qt_cq_regs(6);
    qt_check_no_record(2, 0, "stale abort bits");
    qt_check_no_record(3, 0, "stale abort bits");
    axil_no_delay = 0;
    qt_drain_aborts("stale abort bits");
    run_jobs(0, was_reset);
    print_summary("stale abort bits");
  endtask

  task automatic test_queue_boot();
    int heads[$];
    int fast[$];
    int decodes[$];
    int encodes[$];
    qt_split_defs(heads, fast, decodes, encodes);
    qt_need_heads(heads, fast);
    qt_clear_marks();
    qt_boot_round("boot", heads, fast);
    qt_stale_abort_round(heads, fast);
    check_status_counters();
    check(status_count[ST_ABORTED] > 0, "no job completed ABORTED after the stale-bit round, so its aborts were lost");
  endtask

  // ---------------------------------------------------------------------
  // Aborts and fetches on indices of one abort-bit word
  // ---------------------------------------------------------------------

  // Queued aborts chasing the fetch pointer while the heads hold their rings
  task automatic qt_chase_queued(int first_inst, longint window);
    longint start = cycle;
    int seen = qt_fetch_seq;
    int r;
    int next;
    int budget[4] = '{12, 12, 12, 12};
    while (cycle - start < window) begin
      @(posedge clk);
      if (qt_fetch_seq == seen) continue;
      seen = qt_fetch_seq;
      r = qt_fetch_ring;
      next = qt_fetch_first + qt_fetch_count;
      if (budget[r] <= 0) continue;

      // Land the aborts at a different point of the fetch each time
      repeat ($urandom_range(8, 0)) @(posedge clk);

      // The next index to be fetched, its neighbour, and one of the burst just fetched
      for (int k = 0; k < loop_2; k++) begin
        int pick = k == 0 ? next : ($urandom_range(1, 0) ? next + 1 : next - 1);
        int inst = qt_open_at(r, pick % (1 << ring_log2[r]));
        if (inst >= first_inst && inst_abort[inst] == 0 && qt_certain(inst) &&
            def_name[inst_def[inst]].substr(0, 4) != "head_") begin
          qt_abort_now(r, pick % (1 << ring_log2[r]));
          budget[r]--;
        end
      end
    end
  endtask

  // Aborts with an answer each, right behind every fetch, while the records are collected
  task automatic qt_chase_answered(int limit);
    int seen = qt_fetch_seq;
    int r;
    int index;
    int inst;
    int status;
    int done_before;
    int answered = 0;
    longint last_progress = cycle;
    while (completed < expected_total) begin
      if (qt_fetch_seq != seen && answered < limit) begin
        seen = qt_fetch_seq;
        r = qt_fetch_ring;
        index = (qt_fetch_first + qt_fetch_count - ($urandom_range(2, 0) == 0 ? 1 : 0)) % (1 << ring_log2[r]);
        inst = qt_open_at(r, index);
        if (inst >= 0 && inst_abort[inst] == 0) begin
          qt_abort_wait(r, index, status);
          answered++;
          if (status == 2) begin
            check(inst_state[inst] != STATE_DONE,
                  $sformatf("abort of ring %0d index %0d reported found after its record was taken", r, index));
            inst_abort[inst] = 2;
          end else begin
            check(status == 3, $sformatf("abort of ring %0d index %0d: ABORT_STATUS %0d", r, index, status));
            inst_abort[inst] = 3;
            if (qt_fetch_cycle[r][index] != 0) qt_not_found_fetched++;
            check(qt_fetch_cycle[r][index] != 0,
                  $sformatf("abort of ring %0d index %0d (%s, posted %0d cycles earlier): ABORT_STATUS 3 (not found) while its descriptor had not been read, expected 2 (found)",
                            r, index, def_name[inst_def[inst]], cycle - inst_post_cycle[inst]));
          end
        end
      end
      done_before = completed;
      repeat ($urandom_range(6, 1)) @(posedge clk);
      collect();
      if (completed != done_before) last_progress = cycle;
      if (cycle - last_progress > stall_limit)
        abort_test($sformatf("no completion for %0d cycles, %0d of %0d jobs complete", stall_limit, completed,
                             expected_total));
    end
  endtask

  task automatic test_queue_word();
    int heads[$];
    int fast[$];
    int decodes[$];
    int encodes[$];
    int rounds = 10;
    int first_inst;
    int size;
    int ring_first[2];
    logic [31:0] data;
    qt_split_defs(heads, fast, decodes, encodes);
    qt_need_heads(heads, fast);
    irq_mode = 0;
    setup_cq(6);
    if (ENABLE_COMB) setup_comb();
    setup_ring(0, 8, 1);
    setup_ring(1, 6, 1);
    setup_ring(2, 2, 0);
    setup_ring(3, 2, 0);
    monitor_on = 1;
    for (int round = 0; round < rounds; round++) begin
      qt_clear_marks();
      reset_counts();
      first_inst = inst_def.size();
      for (int r = 0; r < loop_2; r++) begin
        refresh_cons(r);
        ring_first[r] = ring_prod[r];
      end

      // A head and short jobs on each ring, one doorbell each; ring 1 starts off the word boundary once
      axil_no_delay = 1;
      qt_fill(0, 32, 1, heads, fast);
      qt_fill(1, round == 0 ? 16 : 32, 1, heads, fast);
      axil_write(ring_reg(0, `OGC_RING_PROD), ring_prod[0]);
      axil_write(ring_reg(1, `OGC_RING_PROD), ring_prod[1]);
      $display("[tb] round %0d: ring 0 indices %0d to %0d, ring 1 indices %0d to %0d", round, ring_first[0],
               (ring_prod[0] + 255) % 256, ring_first[1], (ring_prod[1] + 63) % 64);

      // Queued aborts while nothing can complete, then answered ones until every job is done
      qt_chase_queued(first_inst, 420);
      axil_read(`OGC_REG_CQ_PROD, data);
      check(data == cq_seen, $sformatf("round %0d: CQ_PROD moved to %0d within 420 cycles of the doorbells, while every job sat behind an open E = 8192 head",
                                       round, data));
      axil_no_delay = 0;
      qt_drain_aborts($sformatf("round %0d", round));
      qt_chase_answered(24);
      for (int r = 0; r < loop_2; r++) begin
        size = 1 << ring_log2[r];
        qt_count_near_pairs(r, 0, size - 1);
      end
      print_summary($sformatf("round %0d", round));
    end
    $display("[tb] %0d aborts, %0d written within 8 cycles of a fetch of the neighbouring index in one word, %0d of fetched jobs answered not found",
             qt_aborts, qt_near_pairs, qt_not_found_fetched);
    check(qt_near_pairs > 0, "no abort met a fetch of its neighbouring index, so the test missed its case");
    check_status_counters();
  endtask

  // ---------------------------------------------------------------------
  // Counters after bursts of CRC failures and of aborts
  // ---------------------------------------------------------------------

  task automatic test_queue_counters();
    int heads[$];
    int fast[$];
    int decodes[$];
    int encodes[$];
    int crc_fail[$];
    int others[$];
    int inst;
    int first_inst;
    int waited;
    bit was_reset;
    qt_split_defs(heads, fast, decodes, encodes);
    qt_need_heads(heads, fast);
    foreach (decodes[k]) if (def_status[decodes[k]] == ST_CRC_FAIL) crc_fail.push_back(decodes[k]);
    foreach (fast[k]) if (def_status[fast[k]] != ST_CRC_FAIL) others.push_back(fast[k]);
    if (crc_fail.size() == 0) abort_test("the job files hold no CRC_FAIL decode");
    irq_mode = 0;
    setup_cq(6);
    if (ENABLE_COMB) setup_comb();
    for (int r = 0; r < loop_4; r++) setup_ring(r, 6, 1);
    monitor_on = 1;

    // CRC failures back to back on rings 0 and 1, errors of every kind on rings 2 and 3
    $display("[tb] burst of CRC failures beside read, write and fetch errors");
    reset_counts();
    for (int k = 0; k < loop_48; k++) begin
      make_instance(crc_fail[k%crc_fail.size()], k % 2, inst);
      ring_todo[k%2].push_back(inst);
      expected_total++;
    end
    err_read_pct = 30;
    err_write_pct = 30;
    for (int k = 0; k < loop_48; k++) begin
      make_instance(others[$urandom_range(others.size() - 1, 0)], 2 + k % 2, inst);
      plan_errors(inst);
      ring_todo[2+k%2].push_back(inst);
      expected_total++;
    end
    err_read_pct = 0;
    err_write_pct = 0;
    post_jobs(0, 256);
    post_jobs(1, 256);
    err_fetch_pct = 25;
    post_jobs(2, 256);
    post_jobs(3, 256);
    err_fetch_pct = 0;
    run_jobs(0, was_reset);
    print_summary("CRC failures and errors");
    check(status_count[ST_CRC_FAIL] >= 48, $sformatf("only %0d CRC_FAIL records", status_count[ST_CRC_FAIL]));
    check(qt_rd_err > 0 && qt_wr_err > 0, $sformatf("the errors were not injected (read %0d, write %0d)", qt_rd_err,
                                                     qt_wr_err));
    qt_check_counters("after the CRC failures");

    // Sixteen decodes on ring 0 behind a long head, aborted back to back once the table holds them,
    // while short jobs with read errors complete on the other rings
    $display("[tb] burst of aborts of table-resident decodes");
    reset_counts();
    first_inst = inst_def.size();
    for (int k = 0; k < loop_16; k++) begin
      make_instance(k == 0 ? heads[0] : decodes[$urandom_range(decodes.size() - 1, 0)], 0, inst);
      ring_todo[0].push_back(inst);
      expected_total++;
    end
    err_read_pct = 30;
    for (int k = 0; k < loop_48; k++) begin
      make_instance(k % 3 == 0 ? crc_fail[k%crc_fail.size()] : others[$urandom_range(others.size() - 1, 0)],
                    1 + k % 3, inst);
      plan_errors(inst);
      ring_todo[1+k%3].push_back(inst);
      expected_total++;
    end
    err_read_pct = 0;
    for (int r = 1; r < loop_4; r++) post_jobs(r, 256);
    axil_no_delay = 1;
    qt_clear_marks();
    post_jobs(0, 256);

    // Wait until the table has taken several of them
    waited = 0;
    while (qt_fetch_cycle[0][(inst_index[first_inst] + 4) % 64] == 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    // The head goes last, because every job behind it is certain to be found only while it runs
    for (int k = 1; k < loop_16; k++) qt_abort_now(0, inst_index[first_inst+k]);
    qt_check_no_record(0, first_inst, "abort burst");
    qt_abort_now(0, inst_index[first_inst]);
    axil_no_delay = 0;
    qt_drain_aborts("abort burst");
    run_jobs(0, was_reset);
    print_summary("abort burst");
    qt_check_counters("after the abort burst");

    // Read errors on rings 0 and 1 and write errors on rings 2 and 3, all at once, with encodes on rings 1
    // and 2 where the build has the encoder
    $display("[tb] read, write and fetch errors together");
    reset_counts();
    for (int k = 0; k < loop_48; k++) begin
      if (ENABLE_ENC && k % 4 inside {1, 2}) make_instance(encodes[$urandom_range(encodes.size() - 1, 0)], k % 4, inst);
      else make_instance(decodes[$urandom_range(decodes.size() - 1, 0)], k % 4, inst);
      err_read_pct = k % 4 < 2 ? 100 : 0;
      err_write_pct = k % 4 < 2 ? 0 : 100;
      plan_errors(inst);
      ring_todo[k%4].push_back(inst);
      expected_total++;
    end
    err_read_pct = 0;
    err_write_pct = 0;
    err_fetch_pct = 20;
    for (int r = 0; r < loop_4; r++) begin
      refresh_cons(r);
      post_jobs(r, 256);
    end
    err_fetch_pct = 0;
    run_jobs(0, was_reset);
    print_summary("error storm");
    $display("[tb] cycles in which a read burst with an error ends beside a write response with an error: %0d, beside a record write response: %0d",
             qt_meet_rd_wr, qt_meet_rd_cpl);
    qt_check_counters("after the error storm");
  endtask

  // ---------------------------------------------------------------------
  // DMA at every byte offset
  // ---------------------------------------------------------------------

  // One pass of 64 jobs with every input and output offset, posted at once
  task automatic qt_dma_pass(string what, int decodes[$], int encodes[$]);
    int inst;
    int first_inst;
    int d;
    int in_offset;
    int out_offset;
    int bad;
    bit was_reset;
    longint switches_before = qt_id_switches;
    longint runs_before = qt_beat_runs;
    reset_counts();
    first_inst = inst_def.size();

    // Every input and every output offset from 0 to 15, for decodes and for encodes
    for (int pass = 0; pass < loop_2; pass++) begin
      for (int k = 0; k < loop_16; k++) begin
        in_offset = pass == 0 ? k : (3 * k + 1) % 16;
        out_offset = pass == 0 ? (5 * k + 3) % 16 : k;
        d = decodes[(k + 7 * pass) % decodes.size()];
        qt_make_instance(d, k % 2, in_offset, out_offset, inst);
        ring_todo[k%2].push_back(inst);
        d = encodes[(k + 5 * pass) % encodes.size()];
        qt_make_instance(d, 2 + k % 2, in_offset, out_offset, inst);
        ring_todo[2+k%2].push_back(inst);
        expected_total += 2;
      end
    end
    $display("[tb] %s: %0d jobs with inputs and outputs at every byte offset", what, expected_total);
    for (int r = 0; r < loop_4; r++) begin
      refresh_cons(r);
      post_jobs(r, 256);
    end
    run_jobs(0, was_reset);
    print_summary(what);

    // Inputs are only read
    for (int i = first_inst; i < inst_def.size(); i++) begin
      bad = 0;
      for (int b = 0; b < def_in_len[inst_def[i]]; b++)
        if (u_mem.read_byte(inst_in_addr[i] + b) != in_pool[def_in_off[inst_def[i]]+b]) bad++;
      check(bad == 0, $sformatf("job %s: %0d bytes of its input changed", def_name[inst_def[i]], bad));
    end
    $display("[tb] %s: %0d read beats inside a burst of another ID, %0d beats right behind a beat of their own burst",
             what, qt_id_switches - switches_before, qt_beat_runs - runs_before);
  endtask

  task automatic test_queue_dma();
    int heads[$];
    int fast[$];
    int decodes[$];
    int encodes[$];
    longint switches_before;
    longint runs_before;
    qt_split_defs(heads, fast, decodes, encodes);
    if (decodes.size() == 0 || encodes.size() == 0) abort_test("the DMA job file needs decodes and encodes");
    irq_mode = 0;
    setup_cq(7);
    if (ENABLE_COMB) setup_comb();
    for (int r = 0; r < loop_4; r++) setup_ring(r, 6, 1);
    monitor_on = 1;

    // Beats back to back in order, then interleaved between IDs, then with the stalls of the run
    u_mem.set_stall(0);
    u_mem.set_reorder(0);
    runs_before = qt_beat_runs;
    qt_dma_pass("DMA without stalls, in order", decodes, encodes);
    check(qt_beat_runs > runs_before, "no read beat came right behind one of its own burst");
    u_mem.set_reorder(1);
    switches_before = qt_id_switches;
    qt_dma_pass("DMA without stalls, reordered", decodes, encodes);
    check(qt_id_switches > switches_before, "no read beats of different IDs interleaved, so reordering was not tested");
    configure_memory(mem_latency, mem_stall, mem_reorder);
    qt_dma_pass("DMA with stalls", decodes, encodes);
    check_status_counters();
  endtask

  // ---------------------------------------------------------------------
  // Completion-record writes one at a time
  // ---------------------------------------------------------------------

  // Every write of ID 0 is a completion-record write, so the monitor counts ID 0 alone
  int     qt_record_open = 0;
  int     qt_record_open_max = 0;
  bit     qt_record_offer_flagged = 0;
  longint qt_record_aws = 0;
  longint qt_record_fail_addr = -1;
  longint qt_record_fail_aws = -1;
  longint qt_record_fail_aw_cycle = 0;
  longint qt_record_after[$];
  longint qt_id0_ar_addr[$];
  int     qt_id0_ar_len[$];
  longint qt_desc_arrive[4][256];
  longint qt_last_fetch_cycle = 0;

  // Flag a record write offered while an earlier one awaits its response. An offer in the cycle of that
  // response counts too, because the next write may start only after the response.
  always @(posedge clk) begin
    if (!rst_n) begin
      qt_record_open = 0;
      qt_record_offer_flagged = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awid == `OGC_CLIENT_JOBQ && qt_record_open > 0 && !qt_record_offer_flagged) begin
        fail($sformatf("completion-record write to 0x%0h offered while %0d record write%s await%s a response",
                       longint'(m_axi_awaddr), qt_record_open, qt_record_open == 1 ? "" : "s",
                       qt_record_open == 1 ? "s" : ""));
        qt_record_offer_flagged = 1;
      end

      // Count accepted record writes and note those behind the armed one
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == `OGC_CLIENT_JOBQ) begin
        qt_record_offer_flagged = 0;
        qt_record_aws++;
        if (qt_record_fail_aws >= 0) begin
          qt_record_after.push_back(longint'(m_axi_awaddr));
        end else if (longint'(m_axi_awaddr) == qt_record_fail_addr) begin
          qt_record_fail_aws = qt_record_aws;
          qt_record_fail_aw_cycle = cycle;
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == `OGC_CLIENT_JOBQ && qt_record_open > 0) qt_record_open--;
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == `OGC_CLIENT_JOBQ) qt_record_open++;
      if (qt_record_open > qt_record_open_max) qt_record_open_max = qt_record_open;
    end
  end

  // Note when each descriptor arrives
  always @(posedge clk) begin
    if (!rst_n) begin
      qt_id0_ar_addr.delete();
      qt_id0_ar_len.delete();
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == `OGC_CLIENT_JOBQ && m_axi_rlast &&
          qt_id0_ar_addr.size() > 0) begin
        for (int r = 0; r < 4; r++) begin
          if (fetch_area_hi[r] <= fetch_area_lo[r]) continue;
          for (longint a = qt_id0_ar_addr[0]; a < qt_id0_ar_addr[0] + 16 * (qt_id0_ar_len[0] + 1); a += 64)
            if (a >= fetch_area_lo[r] && a < fetch_area_hi[r])
              qt_desc_arrive[r][int'((a - fetch_area_lo[r]) / 64)] = cycle;
        end
        void'(qt_id0_ar_addr.pop_front());
        void'(qt_id0_ar_len.pop_front());
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == `OGC_CLIENT_JOBQ) begin
        qt_id0_ar_addr.push_back(longint'(m_axi_araddr));
        qt_id0_ar_len.push_back(int'(m_axi_arlen));
        qt_last_fetch_cycle = cycle;
        if (fatal_seen && cycle > fatal_cycle) qt_fetch_after_fatal++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Completion-record write error with later records ready
  // ---------------------------------------------------------------------

  int qt_fatal_ready_min = -1;
  int qt_fetch_after_fatal = 0;
  bit qt_fatal_halt_fetch = $test$plusargs("fatal_halt_fetch");

  // Invalid descriptors and short decodes of the loaded files
  task automatic qt_fatal_defs(output int invalid[$], output int quick[$]);
    invalid = {};
    quick = {};
    for (int d = 0; d < def_name.size(); d++) begin
      if (def_status[d] == ST_INVALID) invalid.push_back(d);
      else if (def_opcode(d) == 1 && def_status[d] == ST_OK && def_comb_op(d) == 0 && def_in_len[d] <= 1100)
        quick.push_back(d);
    end
    $display("[tb] %0d invalid descriptors and %0d short decodes", invalid.size(), quick.size());
    if (invalid.size() == 0) abort_test("the job files hold no invalid descriptor");
  endtask

  // Reset the block and set up four rings of 32 and a completion ring of 64 records
  task automatic qt_fatal_reset(int latency);
    assert_reset($urandom_range(8, 2));
    retire_all();
    for (int s = 0; s < loop_8; s++) status_count[s] = 0;
    monitor_on = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    u_mem.set_latency(latency);
    setup_all(6, 5);
    for (int r = 0; r < loop_4; r++)
      for (int i = 0; i < loop_256; i++) qt_desc_arrive[r][i] = 0;
  endtask

  // Check every byte of the completion ring from one slot on against the fill pattern
  task automatic qt_check_cq_beyond(int first, string what);
    int size = 1 << cq_log2;
    int changed = 0;
    int first_changed = -1;
    for (int slot = first; slot < size; slot++) begin
      bit slot_changed = 0;
      for (int b = 0; b < loop_16; b++) if (u_mem.read_byte(cq_base + 16 * slot + b) != 8'hEE) slot_changed = 1;
      if (slot_changed) begin
        changed++;
        if (first_changed < 0) first_changed = slot;
      end
    end
    check(changed == 0, $sformatf("%s: %0d completion-ring slots from %0d on were written, first slot %0d (word 1 0x%08h)",
                                  what, changed, first, first_changed,
                                  first_changed < 0 ? 0 : mem_read_word(cq_base + 16 * first_changed + 4)));
  endtask

  // One round: short jobs on four rings, the write of record k answered with an error
  task automatic qt_fatal_round(int round, int k, logic [1:0] resp, int latency, int invalid[$], int quick[$]);
    int inst;
    int d;
    int first_inst;
    int ready;
    int extra;
    int size;
    longint start;
    longint halt_seen;
    logic [31:0] data;
    logic [31:0] expected_cons;
    string what = $sformatf("round %0d", round);

    $display("[tb] %s: record %0d answered %s, memory latency %0d", what, k,
             resp == `OGC_RESP_SLVERR ? "SLVERR" : "DECERR", latency);
    qt_fatal_reset(latency);
    reset_counts();

    // Eight jobs a ring, invalid descriptors first so that their records are ready together
    first_inst = inst_def.size();
    for (int r = 0; r < loop_4; r++) begin
      for (int j = 0; j < loop_8; j++) begin
        if (j >= 5 && quick.size() > 0 && $urandom_range(1, 0)) d = quick[$urandom_range(quick.size() - 1, 0)];
        else d = invalid[$urandom_range(invalid.size() - 1, 0)];
        make_instance(d, r, inst);
        ring_todo[r].push_back(inst);
        expected_total++;
      end
    end

    // Arm the error on record k, then ring every doorbell
    qt_record_fail_addr = cq_base + 16 * k;
    qt_record_fail_aws = -1;
    qt_record_after.delete();
    add_error_range(qt_record_fail_addr, qt_record_fail_addr + 15, 1, resp, -3);
    axil_no_delay = 1;
    for (int r = 0; r < loop_4; r++) post_jobs(r, 256);
    axil_no_delay = 0;

    // Wait for the failing response
    qt_fetch_after_fatal = 0;
    start = cycle;
    while (!fatal_seen && cycle - start < stall_limit) @(posedge clk);
    if (!fatal_seen) abort_test($sformatf("%s: the write of record %0d was never answered", what, k));
    $display("[tb] %s: record write accepted at cycle %0d, error response at cycle %0d", what,
             qt_record_fail_aw_cycle, fatal_cycle);

    // Premise: more finished jobs than records written and the failed one
    ready = 0;
    for (int i = first_inst; i < inst_def.size(); i++) begin
      longint arrived = qt_desc_arrive[inst_ring[i]][inst_index[i]];
      if (def_status[inst_def[i]] == ST_INVALID && arrived > 0 && arrived + 32 < fatal_cycle) ready++;
    end
    $display("[tb] %s: %0d invalid descriptors had arrived 32 cycles before the error response", what, ready);
    check(ready >= k + 2, $sformatf("%s: only %0d invalid descriptors had arrived before the error on record %0d, so no later record was ready",
                                    what, ready, k));
    if (qt_fatal_ready_min < 0 || ready - k - 1 < qt_fatal_ready_min) qt_fatal_ready_min = ready - k - 1;

    // Wait for the halt, then ring a halted ring once more
    repeat (40) @(posedge clk);
    for (int r = 0; r < loop_4; r++)
      axil_expect(ring_reg(r, `OGC_RING_STATUS), 32'h2, 32'h2, $sformatf("%s: RING_STATUS %0d fatal halt", what, r));
    halt_seen = cycle;
    extra = $urandom_range(3, 0);
    for (int j = 0; j < loop_4; j++) begin
      make_instance(invalid[$urandom_range(invalid.size() - 1, 0)], extra, inst);
      ring_todo[extra].push_back(inst);
      expected_total++;
    end
    post_jobs(extra, 4);

    // The block stays quiet on the completion ring
    repeat (4000) @(posedge clk);
    check(qt_record_fail_aws >= 0, $sformatf("%s: no write of record %0d at 0x%0h was seen", what, k,
                                             qt_record_fail_addr));
    check(qt_record_after.size() == 0,
          $sformatf("%s: %0d completion-record writes accepted after the failed one, first at 0x%0h (slot %0d)",
                    what, qt_record_after.size(), qt_record_after.size() > 0 ? qt_record_after[0] : 0,
                    qt_record_after.size() > 0 ? (qt_record_after[0] - cq_base) / 16 : 0));
    // Reads requested before the error may still start, at most four
    $display("[tb] %s: %0d descriptor reads started after the error response, the last at cycle %0d", what,
             qt_fetch_after_fatal, qt_last_fetch_cycle);
    if (qt_fatal_halt_fetch)
      check(qt_fetch_after_fatal <= 4,
            $sformatf("%s: %0d descriptor reads started after the error response at cycle %0d, more than four", what,
                      qt_fetch_after_fatal, fatal_cycle));
    qt_check_cq_beyond(k, what);

    // Registers after the error
    axil_expect(`OGC_REG_FATAL, 1, '1, $sformatf("%s: FATAL", what));
    axil_expect(`OGC_REG_IRQ_STATUS, 32'h20, 32'h20, $sformatf("%s: IRQ_STATUS bit 5", what));
    axil_expect(`OGC_REG_CQ_PROD, k, '1, $sformatf("%s: CQ_PROD stays at the failed record", what));
    for (int r = 0; r < loop_4; r++)
      axil_expect(ring_reg(r, `OGC_RING_STATUS), 32'h2, 32'h2, $sformatf("%s: RING_STATUS %0d after the quiet time",
                                                                          what, r));

    // Records before k, then each ring's consumer index at its oldest job without a record
    collect();
    check(completed == k, $sformatf("%s: %0d records collected, expected %0d", what, completed, k));
    for (int r = 0; r < loop_4; r++) begin
      size = 1 << ring_log2[r];
      expected_cons = ring_open[r].size() > 0 ? inst_index[ring_open[r][0]] : ring_prod[r];
      axil_expect(ring_reg(r, `OGC_RING_CONS), expected_cons, 32'hFF,
                  $sformatf("%s: RING_CONS %0d stops at its oldest job without a written record", what, r));
    end
    axil_write(`OGC_REG_IRQ_STATUS, 32'h20);
    axil_expect(`OGC_REG_FATAL, 1, '1, $sformatf("%s: FATAL after clearing its interrupt", what));
  endtask

  // Recover by reset: a doorbell in the first cycle, then a short clean list on every ring
  task automatic qt_fatal_recover(int round, int invalid[$], int quick[$]);
    int inst;
    int d;
    bit was_reset;
    string what = $sformatf("round %0d recovery", round);
    reset_and_first_cycle($urandom_range(6, 2));
    reset_counts();
    for (int j = 0; j < loop_16; j++) begin
      if (quick.size() > 0 && j % 3 == 2) d = quick[$urandom_range(quick.size() - 1, 0)];
      else d = invalid[$urandom_range(invalid.size() - 1, 0)];
      make_instance(d, j % 4, inst);
      ring_todo[j%4].push_back(inst);
      expected_total++;
    end
    run_jobs(0, was_reset);
    print_summary(what);
    axil_expect(`OGC_REG_FATAL, 0, '1, $sformatf("%s: FATAL", what));
    for (int r = 0; r < loop_4; r++)
      axil_expect(ring_reg(r, `OGC_RING_STATUS), 0, 32'h3, $sformatf("%s: RING_STATUS %0d", what, r));
    check_status_counters();
  endtask

  task automatic test_queue_fatal_next();
    int invalid[$];
    int quick[$];
    int records[6] = '{0, 1, 2, 4, 7, 11};
    logic [1:0] resp;
    int latency;
    qt_fatal_defs(invalid, quick);
    for (int round = 0; round < 6; round++) begin
      resp = (round % 2 == 0) ? `OGC_RESP_SLVERR : `OGC_RESP_DECERR;
      latency = mem_latency + $urandom_range(mem_latency, 0);
      qt_fatal_round(round, records[round], resp, latency, invalid, quick);
      qt_fatal_recover(round, invalid, quick);
    end
    $display("[tb] fatal rounds: at least %0d finished jobs waited behind the failed record, at most %0d record writes open at once",
             qt_fatal_ready_min, qt_record_open_max);
  endtask
