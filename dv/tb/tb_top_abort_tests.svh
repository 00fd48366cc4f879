  // ---------------------------------------------------------------------
  // Abort sweeps
  // ---------------------------------------------------------------------

  // Places that a burst of a sweep job can touch
  localparam int WH_NONE = 0;
  localparam int WH_IN_A = 1;
  localparam int WH_IN_B1 = 2;
  localparam int WH_IN_B2 = 3;
  localparam int WH_OUT_A = 4;
  localparam int WH_OUT_B = 5;
  localparam int WH_CTX = 6;
  localparam int WH_CQ = 7;
  localparam int WH_DESC = 8;
  localparam int WH_COUNT = 9;

  // Kinds of event at a place
  localparam int EV_FIRST_ADDR = 0;
  localparam int EV_LAST_DATA = 1;
  localparam int EV_FIRST_B = 2;
  localparam int EV_LAST_B = 3;
  localparam int EV_COUNT = 4;

  bit     sw_on = 0;
  int     sw_inst_a = -1;
  int     sw_inst_b = -1;
  int     sw_ctx = -1;
  longint ev_at[WH_COUNT][EV_COUNT];
  longint ev_cal[WH_COUNT][EV_COUNT];
  int     sw_ar_where[16][$];
  int     sw_aw_where[$];
  int     sw_b_where[16][$];
  int     sw_w_ahead = 0;
  logic [127:0] sw_w_ahead_data[$];
  logic [31:0] sw_records[$];
  logic [31:0] sw_cycles[$];
  logic [31:0] sw_word3[$];

  // Descriptor reads of ring 0 as a place of their own, for the short-code tests only
  bit     sw_desc_watch = 0;
  int     sw_short_pos = -1;
  int     sw_in_beats = 0;
  int     sw_stall_seed = 0;
  longint sw_abort_taken = -1;

  function automatic string sw_place_name(int where);
    case (where)
      WH_IN_A: return "input A";
      WH_IN_B1: return "input B, first codeword";
      WH_IN_B2: return "input B, second codeword";
      WH_OUT_A: return "output A";
      WH_OUT_B: return "output B";
      WH_CTX: return "context sums";
      WH_CQ: return "completion record";
      WH_DESC: return "descriptor read";
      default: return "elsewhere";
    endcase
  endfunction

  function automatic string sw_event_name(int where, int kind);
    string what;
    bit is_read = where <= WH_IN_B2 || where == WH_DESC;
    case (kind)
      EV_FIRST_ADDR: what = is_read ? "first AR" : "first AW";
      EV_LAST_DATA: what = is_read ? "last R" : "last W";
      EV_FIRST_B: what = "first B";
      default: what = "last B";
    endcase
    return $sformatf("%s of %s", what, sw_place_name(where));
  endfunction

  function automatic bit sw_inside(longint addr, longint lo, longint len);
    return len > 0 && addr >= (lo & ~64'hF) && addr < lo + len;
  endfunction

  // Place of a burst by its start address
  function automatic int sw_where(longint addr);
    longint split;
    if (sw_inst_a >= 0) begin
      if (sw_inside(addr, inst_in_addr[sw_inst_a], def_in_len[inst_def[sw_inst_a]])) return WH_IN_A;
      if (sw_inside(addr, inst_out_addr[sw_inst_a], inst_out_span[sw_inst_a])) return WH_OUT_A;
    end
    if (sw_inst_b >= 0) begin
      split = inst_in_addr[sw_inst_b] + def_in_len[inst_def[sw_inst_b]] / 2;
      if (sw_inside(addr, inst_in_addr[sw_inst_b], def_in_len[inst_def[sw_inst_b]]))
        return addr < (split & ~64'hF) ? WH_IN_B1 : WH_IN_B2;
      if (sw_inside(addr, inst_out_addr[sw_inst_b], inst_out_span[sw_inst_b])) return WH_OUT_B;
    end
    if (sw_ctx >= 0 && addr >= comb_lo + 2048 * sw_ctx && addr < comb_lo + 2048 * (sw_ctx + 1)) return WH_CTX;
    if (addr >= cq_lo && addr < cq_hi) return WH_CQ;
    if (sw_desc_watch && addr >= fetch_area_lo[0] && addr < fetch_area_hi[0]) return WH_DESC;
    return WH_NONE;
  endfunction

  function automatic void sw_event(int where, int kind, bit first);
    if (where == WH_NONE) return;
    if (first && ev_at[where][kind] >= 0) return;
    ev_at[where][kind] = cycle;
  endfunction

  // Words 1 to 3 of a completion record written at the port
  function automatic void sw_record_push(logic [127:0] data);
    sw_records.push_back(data[63:32]);
    sw_cycles.push_back(data[95:64]);
    sw_word3.push_back(data[127:96]);
  endfunction

  // Record the port events of the jobs under test
  always @(posedge clk) begin
    int where;
    // Forget the bursts that a reset drops
    if (!rst_n) begin
      for (int i = 0; i < loop_16; i++) begin
        sw_ar_where[i].delete();
        sw_b_where[i].delete();
      end
      sw_aw_where.delete();
      sw_w_ahead = 0;
      sw_w_ahead_data.delete();
    end
    if (rst_n && sw_on) begin
      if (m_axi_rvalid && m_axi_rready && sw_ar_where[m_axi_rid].size() > 0 && sw_ar_where[m_axi_rid][0] == WH_IN_A)
        sw_in_beats++;
      if (m_axi_arvalid && m_axi_arready) begin
        where = sw_where(longint'(m_axi_araddr));
        sw_ar_where[m_axi_arid].push_back(where);
        sw_event(where, EV_FIRST_ADDR, 1);
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && sw_ar_where[m_axi_rid].size() > 0) begin
        where = sw_ar_where[m_axi_rid].pop_front();
        sw_event(where, EV_LAST_DATA, 0);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        where = sw_where(longint'(m_axi_awaddr));
        sw_b_where[m_axi_awid].push_back(where);
        sw_event(where, EV_FIRST_ADDR, 1);
        // Write data may run ahead of its address
        if (sw_w_ahead > 0) begin
          sw_w_ahead--;
          sw_event(where, EV_LAST_DATA, 0);
          if (where == WH_CQ) sw_record_push(sw_w_ahead_data[0]);
          void'(sw_w_ahead_data.pop_front());
        end else begin
          sw_aw_where.push_back(where);
        end
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        if (sw_aw_where.size() > 0) begin
          if (sw_aw_where[0] == WH_CQ) sw_record_push(m_axi_wdata);
          sw_event(sw_aw_where.pop_front(), EV_LAST_DATA, 0);
        end else begin
          sw_w_ahead++;
          sw_w_ahead_data.push_back(m_axi_wdata);
        end
      end
      if (m_axi_bvalid && m_axi_bready && sw_b_where[m_axi_bid].size() > 0) begin
        where = sw_b_where[m_axi_bid].pop_front();
        sw_event(where, EV_FIRST_B, 1);
        sw_event(where, EV_LAST_B, 0);
      end
    end
  end

  // Cycle in which the register port takes a write to ABORT_REQ
  always @(posedge clk) begin
    if (rst_n && axil_awvalid && s_axil_awready && axil_awaddr == `OGC_REG_ABORT_REQ) sw_abort_taken = cycle;
  end

  function automatic int sw_find_def(string name);
    for (int d = 0; d < def_name.size(); d++) if (def_name[d] == name) return d;
    abort_test($sformatf("job %s is not in the job file", name));
    return -1;
  endfunction

  // Every byte written in a run lies in an output that may be written, its context or the completion ring
  task automatic sw_check_writes(int insts[$], string what);
    int bad = 0;
    longint first_bad = 0;
    bit ok;
    int d;
    foreach (u_mem.written[a]) begin
      ok = a >= cq_lo && a < cq_hi;
      if (sw_ctx >= 0 && a >= comb_lo + 2048 * sw_ctx && a < comb_lo + 2048 * (sw_ctx + 1)) ok = 1;
      foreach (insts[k]) begin
        d = inst_def[insts[k]];
        if (!inst_early.exists(insts[k]) && a >= inst_out_addr[insts[k]] &&
            a < inst_out_addr[insts[k]] + def_out_len[d])
          ok = 1;
      end
      if (!ok) begin
        if (bad == 0) first_bad = a;
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d bytes written outside the outputs, the context and the completion ring, first at 0x%0h",
                              what, bad, first_bad));
    u_mem.written.delete();
  endtask

  // Abort one job at once, with no register delay, and wait for the answer
  task automatic sw_abort(int inst, output int answer);
    logic [31:0] data;
    int polls = 0;
    axil_write(`OGC_REG_ABORT_REQ, {22'd0, 2'(inst_ring[inst]), 8'(inst_index[inst])});
    do begin
      axil_read(`OGC_REG_IRQ_STATUS, data);
      if (++polls > 2000) abort_test($sformatf("abort of ring 0 index %0d never finished", inst_index[inst]));
    end while (!data[6]);
    axil_read(`OGC_REG_ABORT_STATUS, data);
    answer = int'(data[1:0]);
    check(answer >= 2, $sformatf("IRQ_STATUS bit 6 set but ABORT_STATUS is %0d", answer));
    note_abort_answer(inst, answer);
  endtask

  // Collect records until every job of the run has completed once
  task automatic sw_wait_done(string what);
    longint start = cycle;
    while (completed < expected_total) begin
      repeat (32) @(posedge clk);
      collect();
      if (cycle - start > stall_limit)
        abort_test($sformatf("%s: %0d of %0d jobs complete after %0d cycles", what, completed, expected_total,
                             cycle - start));
    end
  endtask

  // Slow memory for places of the jobs under test, set again for every run.
  // Output A here means the outputs of every job but the segmented one.
  int     sw_slow_place[$];
  int     sw_slow_extra[$];

  task automatic sw_apply_slow(int insts[$]);
    longint lo;
    longint hi;
    int where;
    int d;
    u_mem.clear_slow();
    foreach (sw_slow_place[k]) begin
      where = sw_slow_place[k];
      lo = -1;
      if (where == WH_OUT_A) begin
        foreach (insts[i]) begin
          if (insts[i] == sw_inst_b) continue;
          u_mem.add_slow(inst_out_addr[insts[i]] & ~64'hF, inst_out_addr[insts[i]] + inst_out_span[insts[i]] - 1, 1,
                         sw_slow_extra[k]);
          lo = 0;
        end
        if (lo < 0) abort_test("slow memory asked for the output of a job beside the segmented one, and there is none");
        continue;
      end
      if (where == WH_IN_A && sw_inst_a >= 0) begin
        d = inst_def[sw_inst_a];
        lo = inst_in_addr[sw_inst_a] & ~64'hF;
        hi = inst_in_addr[sw_inst_a] + def_in_len[d] - 1;
      end else if (where >= WH_IN_B1 && where <= WH_OUT_B && sw_inst_b >= 0) begin
        d = inst_def[sw_inst_b];
        lo = where == WH_OUT_B ? inst_out_addr[sw_inst_b] & ~64'hF : inst_in_addr[sw_inst_b] & ~64'hF;
        hi = where == WH_OUT_B ? inst_out_addr[sw_inst_b] + inst_out_span[sw_inst_b] - 1 :
                                 inst_in_addr[sw_inst_b] + def_in_len[d] - 1;
        if (where == WH_IN_B2) lo = (inst_in_addr[sw_inst_b] + def_in_len[d] / 2) & ~64'hF;
        if (where == WH_IN_B1) hi = ((inst_in_addr[sw_inst_b] + def_in_len[d] / 2) & ~64'hF) - 1;
      end else if (where == WH_CTX && sw_ctx >= 0) begin
        lo = comb_lo + 2048 * sw_ctx;
        hi = lo + 2047;
      end
      if (lo < 0) abort_test($sformatf("slow memory asked for %s, which no job of the run has", sw_place_name(where)));
      u_mem.add_slow(lo, hi, where == WH_OUT_B, sw_slow_extra[k]);
    end
  endtask

  // Register values seen by polling during a calibration run, as offsets from the doorbell
  bit     sw_poll = 0;
  bit     sw_poll_retry = 0;
  bit     sw_poll_stop = 0;
  bit     sw_poll_busy = 0;
  longint sw_t0 = 0;
  longint sw_dec_at[$];
  int     sw_dec_value[$];
  longint sw_retry_at[$];

  task automatic sw_start_poll();
    sw_dec_at.delete();
    sw_dec_value.delete();
    sw_retry_at.delete();
    sw_poll_stop = 0;
    sw_poll_busy = 1;
    fork
      begin
        logic [31:0] dec_cycles;
        logic [31:0] retries;
        logic [31:0] dec_before;
        logic [31:0] retries_before;
        longint asked;
        axil_read(`OGC_REG_LAST_DEC_CYC, dec_before);
        if (sw_poll_retry) axil_read(`OGC_REG_CNT_RETRY, retries_before);
        while (!sw_poll_stop) begin
          asked = cycle;
          axil_read(`OGC_REG_LAST_DEC_CYC, dec_cycles);
          if (dec_cycles != dec_before) begin
            sw_dec_at.push_back(asked - sw_t0);
            sw_dec_value.push_back(int'(dec_cycles));
            dec_before = dec_cycles;
          end
          if (!sw_poll_retry) continue;
          asked = cycle;
          axil_read(`OGC_REG_CNT_RETRY, retries);
          if (retries != retries_before) begin
            sw_retry_at.push_back(asked - sw_t0);
            retries_before = retries;
          end
        end
        sw_poll_busy = 0;
      end
    join_none
  endtask

  task automatic sw_stop_poll();
    sw_poll_stop = 1;
    while (sw_poll_busy) @(posedge clk);
    foreach (sw_dec_at[k])
      $display("[tb] calibration: LAST_DEC_CYCLES became %0d by +%0d", sw_dec_value[k], sw_dec_at[k]);
    foreach (sw_retry_at[k]) $display("[tb] calibration: CNT_RETRY counted a second pass by +%0d", sw_retry_at[k]);
  endtask

  // An invalid descriptor posted after a run, which completes without touching memory
  int sw_pad_def = -1;

  task automatic sw_pad();
    int inst;
    int records = sw_records.size();
    refresh_cons(0);
    make_instance(sw_pad_def, 0, inst);
    ring_todo[0].push_back(inst);
    expected_total++;
    post_jobs(0, 1);
    sw_wait_done("ring padding");
    while (sw_records.size() > records) void'(sw_records.pop_back());
    while (sw_cycles.size() > records) void'(sw_cycles.pop_back());
    while (sw_word3.size() > records) void'(sw_word3.pop_back());
  endtask

  // One run of the job list on ring 0 with one doorbell. Job `target` is aborted `offset` cycles after the
  // doorbell's write response, or never when offset is negative. The buffers take the same addresses in
  // every run so that the timing repeats.
  longint sw_free_base;
  int     sw_drift_runs = 0;
  longint sw_drift_max = 0;

  task automatic sw_run(int defs[$], int seg_pos, int target, longint offset, string what, output int answer);
    int insts[$];
    int inst;
    int regions = rg_lo.size();
    longint t0;
    longint seen;

    // Same buffers, same ring slots
    next_free = sw_free_base;
    refresh_cons(0);
    for (int k = 0; k < defs.size(); k++) begin
      make_instance(defs[k], 0, inst);
      insts.push_back(inst);
      ring_todo[0].push_back(inst);
      expected_total++;
    end
    sw_inst_b = seg_pos >= 0 ? insts[seg_pos] : -1;
    sw_inst_a = seg_pos == 0 ? (insts.size() > 1 ? insts[1] : -1) : insts[0];
    if (sw_short_pos >= 0) sw_inst_a = insts[sw_short_pos];
    sw_ctx = -1;
    foreach (defs[k]) if (sw_ctx < 0 && def_comb_op(defs[k]) != 0) sw_ctx = int'(def_w0[defs[k]][20:16]);
    for (int w = 0; w < WH_COUNT; w++) for (int k = 0; k < EV_COUNT; k++) ev_at[w][k] = -1;
    u_mem.written.delete();
    u_mem.log_writes = 1;
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    sw_apply_slow(insts);
    sw_records.delete();
    sw_cycles.delete();
    sw_word3.delete();
    sw_in_beats = 0;
    sw_abort_taken = -1;

    // Doorbell, then the abort at its offset. The memory's stalls restart from one seed, so that they repeat.
    if (sw_stall_seed != 0) u_mem.set_seed(sw_stall_seed);
    post_jobs(0, defs.size());
    t0 = cycle;
    sw_t0 = t0;
    answer = 0;
    if (offset < 0 && sw_poll) sw_start_poll();
    if (offset >= 0) begin
      while (cycle < t0 + offset) @(posedge clk);
      sw_abort(insts[target], answer);
      axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    end
    sw_wait_done(what);
    if (offset < 0 && sw_poll) sw_stop_poll();
    if (offset >= 0)
      $display("[tb] %s: %s, every record by +%0d", what, answer == 2 ? "found" : "not found", cycle - t0);
    sw_check_writes(insts, what);
    u_mem.log_writes = 0;

    // Events before the abort must fall where the calibration run put them
    for (int w = 1; w < WH_COUNT; w++) begin
      for (int k = 0; k < EV_COUNT; k++) begin
        if (offset < 0) begin
          ev_cal[w][k] = ev_at[w][k] >= 0 ? ev_at[w][k] - t0 : -1;
        end else if (ev_cal[w][k] >= 0 && ev_cal[w][k] < offset) begin
          seen = ev_at[w][k] >= 0 ? ev_at[w][k] - t0 : -1;
          if (seen != ev_cal[w][k]) begin
            if (sw_drift_runs < 10)
              $display("[tb] %s: %s at +%0d, calibrated at +%0d", what, sw_event_name(w, k), seen, ev_cal[w][k]);
            sw_drift_runs++;
            if (seen < 0 || (seen > ev_cal[w][k] ? seen - ev_cal[w][k] : ev_cal[w][k] - seen) > sw_drift_max)
              sw_drift_max = seen < 0 ? 1000000 : (seen > ev_cal[w][k] ? seen - ev_cal[w][k] : ev_cal[w][k] - seen);
          end
        end
      end
    end

    // Bring a run of three jobs to four ring slots, so that every run starts on slot 0
    if (sw_pad_def >= 0) sw_pad();

    // Forget the buffers of the run, which the next run takes again
    while (rg_lo.size() > regions) begin
      void'(rg_lo.pop_back());
      void'(rg_hi.pop_back());
      void'(rg_id.pop_back());
      void'(rg_dir.pop_back());
      void'(rg_live.pop_back());
      void'(rg_what.pop_back());
    end
  endtask

  // Memory without stalls or reordering, fixed register timing, one small ring
  task automatic sw_setup();
    irq_mode = 0;
    cq_cons_lazy = 0;
    axil_no_delay = 1;
    alloc_offset = 5;
    configure_memory(mem_latency > 0 ? mem_latency : 20, 0, 0);
    setup_all(5, 2);
    reset_counts();
    sw_free_base = next_free;
    sw_on = 1;
  endtask

  function automatic void sw_print_calibration(string what);
    for (int w = 1; w < WH_COUNT; w++)
      for (int k = 0; k < EV_COUNT; k++)
        if (ev_cal[w][k] >= 0) $display("[tb] %s calibration: %s at +%0d", what, sw_event_name(w, k), ev_cal[w][k]);
  endfunction

  // Check that the timing repeated closely enough for the sweep to keep its density
  task automatic sw_check_drift(string what, int tolerance);
    $display("[tb] %s: %0d events before an abort moved from their calibrated cycle, by up to %0d cycles", what,
             sw_drift_runs, sw_drift_max);
    check(sw_drift_max <= tolerance, $sformatf("%s: port events moved by up to %0d cycles between runs (tolerance %0d), so the sweep is not as dense as planned",
                                               what, sw_drift_max, tolerance));
  endtask

  // Segmented decode aborted at a sweep of times, the other slot holding a plain decode. The plain decode
  // goes first in one order and second in the other.
  task automatic test_abort_seg();
    int seg = sw_find_def("abort_seg_segmented");
    int plain = sw_find_def("abort_seg_plain");
    int defs[$];
    int step = 16;
    int fine = 8;
    int tolerance = 2;
    int orders = 2;
    longint last;
    longint offsets[$];
    bit want[longint];
    int answer;
    int found;
    int runs;
    int phase_runs[8];
    string order_name;
    string what;
    void'($value$plusargs("sweep_step=%d", step));
    void'($value$plusargs("sweep_fine=%d", fine));
    void'($value$plusargs("sweep_tolerance=%d", tolerance));
    void'($value$plusargs("sweep_orders=%d", orders));
    check(def_status[seg] == ST_OK && def_w0[seg][5:4] <= 2, "the segmented job must decode with CRC pass in both builds");
    sw_setup();

    for (int order = 0; order < orders; order++) begin
      defs.delete();
      if (order == 0) begin
        defs.push_back(plain);
        defs.push_back(seg);
        order_name = "plain decode first";
      end else begin
        defs.push_back(seg);
        defs.push_back(plain);
        order_name = "segmented decode first";
      end

      // Calibrate without abort
      sw_run(defs, 1 - order, 0, -1, $sformatf("%s, calibration", order_name), answer);
      what = order_name;
      sw_print_calibration(what);
      last = ev_cal[WH_CQ][EV_LAST_B];
      check(last > 0 && ev_cal[WH_IN_B2][EV_FIRST_ADDR] > 0 && ev_cal[WH_OUT_B][EV_LAST_B] > 0,
            $sformatf("%s: calibration saw no second-codeword read or no record", what));
      if (last <= 0) continue;

      // Every step-th cycle, and every cycle near an event seen at the ports
      want.delete();
      for (longint o = 1; o <= last + 32; o += step) want[o] = 1;
      for (int w = 1; w < WH_COUNT; w++)
        for (int k = 0; k < EV_COUNT; k++)
          if (ev_cal[w][k] >= 0)
            for (longint o = ev_cal[w][k] - fine; o <= ev_cal[w][k] + fine; o++) if (o >= 1) want[o] = 1;
      offsets.delete();
      foreach (want[o]) offsets.push_back(o);
      $display("[tb] %s: %0d aborts from +1 to +%0d, every %0d cycles and every cycle within %0d of an event",
               what, offsets.size(), last + 32, step, fine);

      found = 0;
      runs = 0;
      for (int p = 0; p < 8; p++) phase_runs[p] = 0;
      sw_drift_runs = 0;
      sw_drift_max = 0;
      foreach (offsets[i]) begin
        sw_run(defs, 1 - order, 1 - order, offsets[i], $sformatf("%s, abort at +%0d", what, offsets[i]), answer);
        runs++;
        if (answer == 2) found++;
        phase_runs[sw_seg_phase(offsets[i])]++;
        if (runs % 50 == 0 || runs == offsets.size())
          $display("[tb] %s: %0d of %0d aborts done, %0d found, %0d jobs complete", what, runs, offsets.size(),
                   found, completed);
      end
      for (int p = 0; p < 8; p++)
        $display("[tb] %s: %0d aborts while the ports showed %s", what, phase_runs[p], sw_seg_phase_name(p));
      for (int p = 0; p < 7; p++)
        check(phase_runs[p] > 0 || !sw_seg_phase_open(p),
              $sformatf("%s: no abort while the ports showed %s", what, sw_seg_phase_name(p)));
      check(found > 0 && found < runs, $sformatf("%s: %0d of %0d aborts found, expected some found and some not",
                                                 what, found, runs));
      sw_check_drift(what, tolerance);
    end
    print_summary("abort sweep of the segmented decode");
    check_status_counters();
  endtask

  // What the ports had shown of the segmented job when the abort was written
  function automatic int sw_seg_phase(longint offset);
    if (offset < ev_cal[WH_IN_B1][EV_FIRST_ADDR]) return 0;
    if (offset <= ev_cal[WH_IN_B1][EV_LAST_DATA]) return 1;
    if (offset < ev_cal[WH_IN_B2][EV_FIRST_ADDR]) return 2;
    if (offset <= ev_cal[WH_IN_B2][EV_LAST_DATA]) return 3;
    if (offset < ev_cal[WH_OUT_B][EV_FIRST_ADDR]) return 4;
    if (offset <= ev_cal[WH_OUT_B][EV_LAST_B]) return 5;
    return 6;
  endfunction

  // A phase lasts at least a cycle in the calibration run
  function automatic bit sw_seg_phase_open(int phase);
    case (phase)
      2: return ev_cal[WH_IN_B2][EV_FIRST_ADDR] > ev_cal[WH_IN_B1][EV_LAST_DATA] + 1;
      4: return ev_cal[WH_OUT_B][EV_FIRST_ADDR] > ev_cal[WH_IN_B2][EV_LAST_DATA] + 1;
      default: return 1;
    endcase
  endfunction

  function automatic string sw_seg_phase_name(int phase);
    case (phase)
      0: return "no read of the segmented job's input yet";
      1: return "the first codeword's input reads";
      2: return "the first codeword read, the second not started";
      3: return "the second codeword's input reads";
      4: return "every input read, no result write yet";
      5: return "the segmented job's result write";
      6: return "the result write answered";
      default: return "nothing";
    endcase
  endfunction

  // Abort time swept across one output write, one offset per job. The kind
  // decspill aborts a plain decode while the combining job behind it in the
  // other slot writes its stored sums.
  task automatic test_abort_sweep();
    string kind = "dec";
    int d;
    int plain = -1;
    int defs[$];
    int place;
    int lead = 48;
    int after = 24;
    int coarse = 32;
    int tolerance = 0;
    int answer;
    int found = 0;
    int runs = 0;
    int outcome[4];
    longint first;
    longint last;
    string what;
    void'($value$plusargs("sweep=%s", kind));
    void'($value$plusargs("sweep_before=%d", lead));
    void'($value$plusargs("sweep_after=%d", after));
    void'($value$plusargs("sweep_coarse=%d", coarse));
    void'($value$plusargs("sweep_tolerance=%d", tolerance));

    // Directed aborts of sequencer states and of the adaptive decode
    case (kind)
      "seg_held": begin
        test_abort_seg_held();
        return;
      end
      "seg_wait": begin
        test_abort_seg_wait();
        return;
      end
      "rr_start": begin
        test_abort_rr_start();
        return;
      end
      "prefetch_enc": begin
        test_abort_prefetch_enc();
        return;
      end
      "adapt": begin
        test_abort_adapt();
        return;
      end
      "adapt_seg": begin
        test_abort_adapt_seg();
        return;
      end
      "adapt_comb": begin
        test_abort_adapt_comb();
        return;
      end
      "short": begin
        test_short_abort();
        return;
      end
      "short_errors": begin
        test_short_errors();
        return;
      end
      "short_reset": begin
        test_short_reset();
        return;
      end
      default: ;
    endcase

    if (kind == "decspill") begin
      d = sw_find_def("abort_sweep_spill");
      plain = sw_find_def("abort_seg_plain");
    end else begin
      d = sw_find_def({"abort_sweep_", kind});
    end
    check(def_status[d] == ST_OK || def_status[d] == ST_CRC_FAIL,
          $sformatf("abort_sweep_%s completes %0d in this build, so it has no write to sweep", kind, def_status[d]));
    if (def_status[d] != ST_OK && def_status[d] != ST_CRC_FAIL) return;
    place = (kind == "spill" || kind == "decspill") ? WH_CTX : WH_OUT_A;
    case (kind)
      "enc": what = "codeword write";
      "dec", "decleaf": what = "result write";
      "decspill": what = "spill write beside the aborted decode";
      default: what = "spill write";
    endcase
    sw_setup();
    if (kind == "spill" || kind == "decspill") begin
      comb_guard_fill();
      comb_used[int'(def_w0[d][20:16])] = 1;
    end
    if (plain >= 0) defs.push_back(plain);
    defs.push_back(d);

    // Calibrate without abort
    sw_run(defs, -1, 0, -1, {what, " calibration"}, answer);
    sw_print_calibration(what);
    first = ev_cal[place][EV_FIRST_ADDR];
    last = ev_cal[place][EV_LAST_B];
    check(first > 0 && last > first, $sformatf("%s: calibration saw no write", what));
    if (first <= 0) return;
    $display("[tb] %s: first AW at +%0d, last W at +%0d, last B at +%0d, aborts every %0d cycles from +1, then every cycle from +%0d to +%0d", what, first,
             ev_cal[place][EV_LAST_DATA], last, coarse, first - lead, last + after);

    // Every coarse-th cycle from the doorbell on, then one abort per cycle of the window
    sw_drift_runs = 0;
    sw_drift_max = 0;
    for (int o = 0; o < 4; o++) outcome[o] = 0;
    for (longint offset = 1; offset <= last + after; offset += offset < first - lead ? coarse : 1) begin
      sw_run(defs, -1, 0, offset, $sformatf("%s, abort at +%0d", what, offset), answer);
      runs++;
      if (answer == 2) found++;
      outcome[(answer == 2 ? 2 : 0) + (offset < first ? 0 : 1)]++;
      if (runs % 25 == 0) $display("[tb] %s: %0d aborts done, %0d found", what, runs, found);
    end
    $display("[tb] %s: %0d aborts, %0d found (%0d before the first AW, %0d after it), %0d not found",
             what, runs, found, outcome[2], outcome[3], outcome[0] + outcome[1]);
    $display("[tb] %s: found aborts left the output unchanged %0d times and whole %0d times", what,
             abort_left_unchanged, abort_left_full);
    check(outcome[2] > 0, $sformatf("%s: no abort written before the first AW was found", what));
    if (kind == "spill" || kind == "decspill") comb_guard_check("after the spill sweep");
    sw_check_drift(what, tolerance);
    print_summary({"abort sweep of the ", what});
    check_status_counters();
  endtask

  // Descriptors aborted on a disabled ring whose read then fails, then the random abort mix
  task automatic test_abort_fetch();
    int picks[$];
    int insts[$];
    int inst;
    int status;
    bit was_reset;
    for (int d = 0; d < def_name.size() && picks.size() < 4; d++)
      if (def_opcode(d) == 1 && def_comb_op(d) == 0 && def_status[d] inside {ST_OK, ST_CRC_FAIL}) picks.push_back(d);
    if (picks.size() < 4) abort_test("the job file needs four decodes that run");
    configure_memory(mem_latency, mem_stall, mem_reorder);
    hold_ring = 1;
    setup_all(6, 4);
    hold_ring = -1;
    reset_counts();

    // Four decodes posted on ring 1 while it is disabled, every descriptor read of them answered with an error
    $display("[tb] four decodes on disabled ring 1, indices 0 and 2 aborted, then their descriptor read fails");
    ring_on[1] = 1;
    ring_off[1] = 1;
    ring_off_cycle[1] = cycle;
    foreach (picks[k]) begin
      make_instance(picks[k], 1, inst);
      insts.push_back(inst);
      ring_todo[1].push_back(inst);
      expected_total++;
    end
    add_error_range(ring_base[1], ring_base[1] + 64 * 4 - 1, 0, `OGC_RESP_SLVERR, -2);
    ring_fetch_errors[1] = 1;
    post_jobs(1, 4);
    repeat (100) @(posedge clk);
    abort_job(insts[0], status);
    check(status == 2, $sformatf("abort of ring 1 index 0 on the disabled ring: ABORT_STATUS %0d, expected 2", status));
    abort_job(insts[2], status);
    check(status == 2, $sformatf("abort of ring 1 index 2 on the disabled ring: ABORT_STATUS %0d, expected 2", status));
    enable_ring(1);
    run_jobs(0, was_reset);
    check(aborted_fetch_errors == 2,
          $sformatf("%0d records ABORTED after a failed descriptor read, expected 2", aborted_fetch_errors));
    check(halts_serviced[1] > 0, "ring 1 did not halt after its failed descriptor read");
    print_summary("aborts before a failed descriptor read");

    // Then the random mix
    run_file_pass("jobs", 0, def_name.size(), 0, was_reset);
    check_status_counters();
  endtask

  // ---------------------------------------------------------------------
  // Directed aborts of sequencer states
  // ---------------------------------------------------------------------

  // Sequencer states at an abort, as the bound checkers define them
  localparam int SQ_CC_NONE = 0;
  localparam int SQ_RR_NONE = 1;
  localparam int SQ_FULL_NONE = 2;
  localparam int SQ_FULL_FILL = 3;
  localparam int SQ_FULL_FULL = 4;
  localparam int SQ_DEC_FILL = 5;
  localparam int SQ_DEC_FULL = 6;
  localparam int SQ_TB_FILL = 7;
  localparam int SQ_TB_FULL = 8;
  localparam int SQ_HELD_FILL = 9;
  localparam int SQ_HELD_FULL = 10;
  localparam int SQ_HELD_DEC = 11;
  localparam int SQ_BETWEEN = 12;
  localparam int SQ_RR_START = 13;
  localparam int SQ_PREFETCH_ENC = 14;
  localparam int SQ_RETRY_FIRST = 15;
  localparam int SQ_RETRY_RESTART = 16;
  localparam int SQ_RETRY_SECOND = 17;
  localparam int SQ_SEG_RESTART0 = 18;
  localparam int SQ_SEG_RESTART1 = 19;
  localparam int SQ_SEG_SECOND0 = 20;
  localparam int SQ_SEG_SECOND1 = 21;
  localparam int SQ_ACC_WAIT = 22;
  localparam int SQ_COUNT = 23;

  int sq_hits[SQ_COUNT];

  function automatic string sq_name(int point);
    case (point)
      SQ_CC_NONE: return "c_abort_seg_cc_none";
      SQ_RR_NONE: return "c_abort_seg_rr_none";
      SQ_FULL_NONE: return "c_abort_seg_full_none";
      SQ_FULL_FILL: return "c_abort_seg_full_fill";
      SQ_FULL_FULL: return "c_abort_seg_full_full";
      SQ_DEC_FILL: return "c_abort_seg_dec_fill";
      SQ_DEC_FULL: return "c_abort_seg_dec_full";
      SQ_TB_FILL: return "c_abort_seg_tb_fill";
      SQ_TB_FULL: return "c_abort_seg_tb_full";
      SQ_HELD_FILL: return "c_abort_seg_held_fill";
      SQ_HELD_FULL: return "c_abort_seg_held_full";
      SQ_HELD_DEC: return "c_abort_seg_held_dec";
      SQ_BETWEEN: return "cp_seq_abort_between";
      SQ_RR_START: return "cp_seq_abort_rr_start";
      SQ_RETRY_FIRST: return "cp_seq_abort_retry_first";
      SQ_RETRY_RESTART: return "cp_seq_abort_retry_restart";
      SQ_RETRY_SECOND: return "cp_seq_abort_retry_second";
      SQ_SEG_RESTART0: return "cp_seq_abort_retry_seg_restart0";
      SQ_SEG_RESTART1: return "cp_seq_abort_retry_seg_restart1";
      SQ_SEG_SECOND0: return "cp_seq_abort_retry_seg_second0";
      SQ_SEG_SECOND1: return "cp_seq_abort_retry_seg_second1";
      SQ_ACC_WAIT: return "cp_seq_abort_retry_acc_wait";
      default: return "cp_comb_prefetch_beside_enc";
    endcase
  endfunction

  // Count the cycles in which a cover point of the checkers holds. The
  // simulator of make test prints no cover counts, so the testbench reads the
  // conditions of the bound checkers. A netlist has no checkers inside.
`ifndef OGC_NETLIST
  always @(posedge clk) begin
    if (rst_n && sw_on) begin
      if (u_dut.u_seq.u_seq_chk.first_cc && u_dut.u_seq.u_seq_chk.second_none) sq_hits[SQ_CC_NONE]++;
      if (u_dut.u_seq.u_seq_chk.first_rr && u_dut.u_seq.u_seq_chk.second_none) sq_hits[SQ_RR_NONE]++;
      if (u_dut.u_seq.u_seq_chk.first_full && u_dut.u_seq.u_seq_chk.second_none) sq_hits[SQ_FULL_NONE]++;
      if (u_dut.u_seq.u_seq_chk.first_full && u_dut.u_seq.u_seq_chk.second_fill) sq_hits[SQ_FULL_FILL]++;
      if (u_dut.u_seq.u_seq_chk.first_full && u_dut.u_seq.u_seq_chk.second_full) sq_hits[SQ_FULL_FULL]++;
      if (u_dut.u_seq.u_seq_chk.first_dec && u_dut.u_seq.u_seq_chk.second_fill) sq_hits[SQ_DEC_FILL]++;
      if (u_dut.u_seq.u_seq_chk.first_dec && u_dut.u_seq.u_seq_chk.second_full) sq_hits[SQ_DEC_FULL]++;
      if (u_dut.u_seq.u_seq_chk.first_tb && u_dut.u_seq.u_seq_chk.second_fill) sq_hits[SQ_TB_FILL]++;
      if (u_dut.u_seq.u_seq_chk.first_tb && u_dut.u_seq.u_seq_chk.second_full) sq_hits[SQ_TB_FULL]++;
      if (u_dut.u_seq.u_seq_chk.first_held && u_dut.u_seq.u_seq_chk.second_fill) sq_hits[SQ_HELD_FILL]++;
      if (u_dut.u_seq.u_seq_chk.first_held && u_dut.u_seq.u_seq_chk.second_full) sq_hits[SQ_HELD_FULL]++;
      if (u_dut.u_seq.u_seq_chk.first_held && u_dut.u_seq.u_seq_chk.second_dec) sq_hits[SQ_HELD_DEC]++;
      if (u_dut.u_seq.u_cover_seq.abort_fe && u_dut.u_seq.u_cover_seq.fe_state == 4'd7) sq_hits[SQ_BETWEEN]++;
      if (u_dut.u_seq.u_cover_seq.abort_fe && u_dut.u_seq.u_cover_seq.fe_state == 4'd5) sq_hits[SQ_RR_START]++;
      if (u_dut.u_cover_top.sums_open && u_dut.u_cover_top.reads_open_reg[`OGC_CLIENT_ENC] != 6'd0)
        sq_hits[SQ_PREFETCH_ENC]++;
      if (u_dut.u_seq.u_cover_seq.abort_be && u_dut.u_seq.u_cover_seq.be_state == 3'd1 &&
          u_dut.u_seq.u_cover_seq.retry_armed)
        sq_hits[SQ_RETRY_FIRST]++;
      if (u_dut.u_seq.u_cover_seq.abort_be && u_dut.u_seq.u_cover_seq.be_state == 3'd4) sq_hits[SQ_RETRY_RESTART]++;
      if (u_dut.u_seq.u_cover_seq.abort_be && u_dut.u_seq.u_cover_seq.be_state == 3'd1 &&
          u_dut.u_seq.u_cover_seq.second_pass)
        sq_hits[SQ_RETRY_SECOND]++;
      if (u_dut.u_seq.u_cover_seq.abort_seg_restart0) sq_hits[SQ_SEG_RESTART0]++;
      if (u_dut.u_seq.u_cover_seq.abort_seg_restart1) sq_hits[SQ_SEG_RESTART1]++;
      if (u_dut.u_seq.u_cover_seq.abort_seg_second0) sq_hits[SQ_SEG_SECOND0]++;
      if (u_dut.u_seq.u_cover_seq.abort_seg_second1) sq_hits[SQ_SEG_SECOND1]++;
      if (u_dut.u_seq.u_cover_seq.abort_acc_wait) sq_hits[SQ_ACC_WAIT]++;
    end
  end
`endif

  // Names of the points that a run reached, from the counts before it
  function automatic string sq_reached(int counts[SQ_COUNT]);
    string text = "";
    for (int p = 0; p < SQ_COUNT; p++)
      if (sq_hits[p] != counts[p]) text = {text, text.len() > 0 ? ", " : "", sq_name(p)};
    return text.len() > 0 ? text : "no point of the list";
  endfunction

  // One abort of a planned state, logged with the points that it reached
  task automatic sq_abort_run(int defs[$], int seg_pos, int target, longint offset, string plan, string what,
                              ref int found);
    int counts[SQ_COUNT];
    int answer;
    counts = sq_hits;
    sw_run(defs, seg_pos, target, offset, $sformatf("%s, %s, abort at +%0d", what, plan, offset), answer);
    sq_check_records($sformatf("%s, abort at +%0d", what, offset), defs.size());
    if (offset < 0) return;
    if (answer == 2) found++;
    $display("[tb] %s, %s, abort at +%0d: %s, reached %s", what, plan, offset, answer == 2 ? "found" : "not found",
             sq_reached(counts));
  endtask

  // One record a job, and word 1 of an ABORTED record carries no CRC, SEG or RETRY bit
  function automatic void sq_check_records(string what, int jobs);
    check(sw_records.size() == jobs, $sformatf("%s: %0d completion records written for %0d jobs", what,
                                               sw_records.size(), jobs));
    foreach (sw_records[k])
      if (int'(sw_records[k][`OGC_C1_STATUS]) == ST_ABORTED)
        check(sw_records[k][`OGC_C1_RETRY1:`OGC_C1_CRC0] == 5'd0,
              $sformatf("%s: ABORTED record with word 1 0x%08h, CRC, SEG and RETRY bits must be 0", what,
                        sw_records[k]));
  endfunction

  // Report the points that the test aims at and fail for one it missed
  task automatic sq_report(string what, int aims[$]);
`ifndef OGC_NETLIST
    for (int p = 0; p < SQ_COUNT; p++)
      if (sq_hits[p] > 0) $display("[tb] %s: %s true in %0d cycles", what, sq_name(p), sq_hits[p]);
    foreach (aims[k])
      check(sq_hits[aims[k]] > 0, $sformatf("%s: no abort reached %s", what, sq_name(aims[k])));
`endif
  endtask

  // Segmented decode alone, with the second codeword's input read late, so that it fills while the first
  // decodes, traces back and waits in the payload buffer. The decoder states come from LAST_DEC_CYCLES,
  // polled in the calibration run: the first codeword's verdict, its decode cycles and, from the result
  // write, the length of a traceback.
  task automatic test_abort_seg_held();
    int seg = sw_find_def("abort_states_segmented");
    int defs[$];
    int answer;
    int found = 0;
    int runs = 0;
    int extra = 2600;
    int window = 24;
    longint first_full_at;
    longint verdict0;
    longint cycles0;
    longint second_start;
    longint traceback;
    longint held_at;
    int aims[$];
    string what = "held first codeword";
    void'($value$plusargs("sweep_extra=%d", extra));
    void'($value$plusargs("sweep_window=%d", window));
    check(def_status[seg] == ST_OK, "abort_states_segmented must decode with CRC pass");
    sw_setup();
    defs.push_back(seg);
    sw_slow_place.push_back(WH_IN_B2);
    sw_slow_extra.push_back(extra);
    $display("[tb] %s: reads of the second codeword answered %0d cycles late", what, extra);

    // Calibrate, polling the decode cycles register
    sw_poll = 1;
    sw_run(defs, 0, 0, -1, {what, " calibration"}, answer);
    sw_poll = 0;
    sw_print_calibration(what);
    check(sw_dec_at.size() >= 1, $sformatf("%s: LAST_DEC_CYCLES never changed in the calibration run", what));
    if (sw_dec_at.size() < 1) return;

    // The first codeword decodes as soon as it is full, the second as soon as it is full too, because the
    // decoder is idle by then. Both fill the same way after their last read.
    verdict0 = sw_dec_at[0];
    cycles0 = sw_dec_value[0];
    first_full_at = verdict0 - cycles0;
    second_start = ev_cal[WH_IN_B2][EV_LAST_DATA] + (first_full_at - ev_cal[WH_IN_B1][EV_LAST_DATA]);
    traceback = ev_cal[WH_OUT_B][EV_FIRST_ADDR] - (second_start + cycles0);
    held_at = verdict0 + traceback;
    $display("[tb] %s: first codeword decodes from about +%0d to its verdict at +%0d, traces back for about %0d cycles, second starts at about +%0d",
             what, first_full_at, verdict0, traceback, second_start);
    check(second_start > held_at + 32,
          $sformatf("%s: the second codeword is full at about +%0d, before the first is held at +%0d, so the late reads no longer leave it filling",
                    what, second_start, held_at));
    check(traceback > 8 && traceback < 2000, $sformatf("%s: traceback of %0d cycles is out of the expected range", what,
                                                       traceback));

    // One abort in each phase, then every cycle before the second codeword starts
    sq_abort_run(defs, 0, 0, ev_cal[WH_IN_B1][EV_FIRST_ADDR] - 100, "first in code construction", what, found);
    sq_abort_run(defs, 0, 0, (ev_cal[WH_IN_B1][EV_FIRST_ADDR] + ev_cal[WH_IN_B1][EV_LAST_DATA]) / 2,
                 "first reading its input", what, found);
    sq_abort_run(defs, 0, 0, first_full_at + cycles0 / 2, "first decoding, second filling", what, found);
    sq_abort_run(defs, 0, 0, verdict0 + traceback / 2, "first in traceback, second filling", what, found);
    sq_abort_run(defs, 0, 0, (held_at + second_start) / 2, "first held, second filling", what, found);
    sq_abort_run(defs, 0, 0, second_start + cycles0 / 2, "first held, second decoding", what, found);
    runs = 6;
    for (longint o = second_start - window; o <= second_start + 4; o++) begin
      sq_abort_run(defs, 0, 0, o, "second turning full", what, found);
      runs++;
    end
    check(found == runs, $sformatf("%s: %0d of %0d aborts found, every one lands before the result write", what,
                                   found, runs));
    sw_check_drift(what, 0);
    aims.push_back(SQ_CC_NONE);
    aims.push_back(SQ_RR_NONE);
    aims.push_back(SQ_DEC_FILL);
    aims.push_back(SQ_TB_FILL);
    aims.push_back(SQ_HELD_FILL);
    aims.push_back(SQ_HELD_DEC);
    aims.push_back(SQ_HELD_FULL);
    sq_report(what, aims);
    print_summary({"aborts of the ", what});
    check_status_counters();
  endtask

  // Plain decodes ahead of the segmented one, with the write responses of their results late. The
  // segmented job's first codeword waits full while its second waits for a slot, claims it and fills, and
  // both then wait full while the decoder holds off for the two unanswered results.
  task automatic test_abort_seg_wait();
    string seg_name = "abort_states_segmented";
    string plain_name = "abort_states_plain";
    int seg;
    int plain;
    int defs[$];
    int found = 0;
    int runs = 0;
    int hold = 3000;
    int aims[$];
    longint lo;
    longint hi;
    longint plan[$];
    longint verdict0;
    longint traceback;
    string plan_name[$];
    string what = "waiting first codeword";
    void'($value$plusargs("sweep_extra=%d", hold));
    void'($value$plusargs("sweep_seg=%s", seg_name));
    void'($value$plusargs("sweep_plain=%s", plain_name));
    seg = sw_find_def(seg_name);
    plain = sw_find_def(plain_name);
    $display("[tb] %s: segmented job %s, plain job %s", what, seg_name, plain_name);
    check(def_status[seg] == ST_OK && def_status[plain] == ST_OK, "the abort_states jobs must decode with CRC pass");
    sw_setup();
    defs.push_back(plain);
    defs.push_back(plain);
    defs.push_back(seg);
    sw_pad_def = sw_find_def("abort_states_invalid");
    sw_slow_place.push_back(WH_OUT_A);
    sw_slow_extra.push_back(hold);
    $display("[tb] %s: two plain decodes ahead, their write responses %0d cycles late", what, hold);

    sw_poll = 1;
    sq_abort_run(defs, 2, 2, -1, "calibration", what, found);
    sw_poll = 0;
    sw_print_calibration(what);
    check(sw_dec_at.size() >= 2, $sformatf("%s: LAST_DEC_CYCLES changed %0d times, expected at the plain and segmented verdicts",
                                           what, sw_dec_at.size()));
    if (sw_dec_at.size() < 2) return;
    check(ev_cal[WH_IN_B2][EV_FIRST_ADDR] > ev_cal[WH_IN_B1][EV_LAST_DATA] + 256,
          $sformatf("%s: the second codeword was read right after the first, so it never waited for a slot", what));
    check(ev_cal[WH_OUT_A][EV_FIRST_B] > ev_cal[WH_IN_B2][EV_LAST_DATA] + 256,
          $sformatf("%s: the first plain result was answered at +%0d, too soon after the second codeword's read at +%0d",
                    what, ev_cal[WH_OUT_A][EV_FIRST_B], ev_cal[WH_IN_B2][EV_LAST_DATA]));

    // Points of each phase that the ports show
    lo = ev_cal[WH_IN_B1][EV_LAST_DATA] + 256;
    hi = ev_cal[WH_IN_B2][EV_FIRST_ADDR] - 64;
    plan.push_back(lo);
    plan.push_back((lo + hi) / 2);
    plan.push_back(hi);
    repeat (3) plan_name.push_back("first full, second waiting for a slot");
    plan.push_back(ev_cal[WH_IN_B2][EV_FIRST_ADDR] - 16);
    plan_name.push_back("second claiming a slot");
    plan.push_back((ev_cal[WH_IN_B2][EV_FIRST_ADDR] + ev_cal[WH_IN_B2][EV_LAST_DATA]) / 2);
    plan_name.push_back("second reading its input");
    lo = ev_cal[WH_IN_B2][EV_LAST_DATA] + 192;
    hi = ev_cal[WH_OUT_A][EV_FIRST_B] - 32;
    plan.push_back(lo);
    plan.push_back((lo + hi) / 2);
    plan.push_back(hi);
    repeat (3) plan_name.push_back("both read, first plain result unanswered");
    plan.push_back(ev_cal[WH_OUT_A][EV_FIRST_B] + 64);
    plan_name.push_back("first plain result answered");

    // The first codeword's traceback starts at its verdict, the last change of LAST_DEC_CYCLES. The result
    // writer holds each write until its response, so the segmented job's payload write waits for the late
    // answers of the plain results and gives no end of the traceback. Aborts follow the verdict at a few
    // distances instead.
    verdict0 = sw_dec_at[sw_dec_at.size() - 1];
    traceback = ev_cal[WH_OUT_B][EV_FIRST_ADDR] - verdict0;
    $display("[tb] %s: first codeword's verdict by +%0d, the result write %0d cycles later", what, verdict0, traceback);
    check(traceback > 128, $sformatf("%s: the result write follows the first verdict by only %0d cycles", what,
                                     traceback));
    for (int k = 8; k <= 128; k *= 4) begin
      plan.push_back(verdict0 + k);
      plan_name.push_back("first in traceback, second full");
    end
    foreach (plan[k]) begin
      sq_abort_run(defs, 2, 2, plan[k], plan_name[k], what, found);
      runs++;
    end
    sw_pad_def = -1;
    check(found == runs, $sformatf("%s: %0d of %0d aborts found", what, found, runs));
    sw_check_drift(what, 0);
    aims.push_back(SQ_FULL_NONE);
    aims.push_back(SQ_BETWEEN);
    aims.push_back(SQ_FULL_FILL);
    aims.push_back(SQ_FULL_FULL);
    aims.push_back(SQ_TB_FULL);
    sq_report(what, aims);
    print_summary({"aborts of the ", what});
    check_status_counters();
  endtask

  // Plain decode aborted at every cycle before its first input read, across the start of rate recovery
  task automatic test_abort_rr_start();
    int plain = sw_find_def("abort_states_plain");
    int defs[$];
    int answer;
    int found = 0;
    int runs = 0;
    int window = 48;
    int aims[$];
    longint first_read;
    string what = "rate recovery start";
    void'($value$plusargs("sweep_window=%d", window));
    sw_setup();
    defs.push_back(plain);
    sw_run(defs, -1, 0, -1, {what, " calibration"}, answer);
    sw_print_calibration(what);
    first_read = ev_cal[WH_IN_A][EV_FIRST_ADDR];
    check(first_read > window, $sformatf("%s: first input read at +%0d", what, first_read));
    for (longint o = first_read - window; o <= first_read + 2; o++) begin
      sq_abort_run(defs, -1, 0, o, "before the first input read", what, found);
      runs++;
    end
    check(found == runs, $sformatf("%s: %0d of %0d aborts found", what, found, runs));
    sw_check_drift(what, 0);
    aims.push_back(SQ_RR_START);
    sq_report(what, aims);
    print_summary({"aborts at the ", what});
    check_status_counters();
  endtask

  // Accumulate whose prefetch of stored sums is answered late while an encode on ring 1 reads its payload,
  // first run to its end and then aborted in the middle of the prefetch
  task automatic test_abort_prefetch_enc();
    int first = sw_find_def("prefetch_first");
    int second = sw_find_def("prefetch_second");
    int enc = sw_find_def("prefetch_encode");
    int ctx = int'(def_w0[second][`OGC_D0_COMB_CTX]);
    int extra = 600;
    int defs[$];
    int answer;
    int inst_second;
    int inst_enc;
    int seen_before;
    int insts[$];
    int aims[$];
    int regions;
    logic [31:0] state;
    string what = "prefetch beside an encode";
    void'($value$plusargs("sweep_extra=%d", extra));
    if (!ENABLE_COMB || !ENABLE_ENC) begin
      check(def_status[second] == ST_INVALID, $sformatf("%s: the accumulate must be INVALID in this build", what));
      return;
    end
    sw_setup();
    comb_guard_fill();
    comb_used[ctx] = 1;
    for (int pass = 0; pass < 2; pass++) begin
      // First transmission, kept because it fails
      defs.delete();
      defs.push_back(first);
      sw_run(defs, -1, 0, -1, $sformatf("%s, first transmission %0d", what, pass), answer);

      // Accumulate on ring 0, the encode on ring 1 once the prefetch is open
      next_free = sw_free_base;
      regions = rg_lo.size();
      refresh_cons(0);
      refresh_cons(1);
      sw_ctx = ctx;
      sw_records.delete();
      sw_cycles.delete();
      sw_word3.delete();
      u_mem.written.delete();
      u_mem.log_writes = 1;
      make_instance(second, 0, inst_second);
      make_instance(enc, 1, inst_enc);
      ring_todo[0].push_back(inst_second);
      ring_todo[1].push_back(inst_enc);
      expected_total += 2;
      u_mem.clear_slow();
      u_mem.add_slow(comb_lo + 2048 * ctx, comb_lo + 2048 * ctx + 2047, 0, extra);
      seen_before = comb_ar_seen[ctx];
      post_jobs(0, 1);
      while (comb_ar_seen[ctx] == seen_before) @(posedge clk);
      $display("[tb] %s, pass %0d: prefetch of context %0d issued at cycle %0d, encode posted", what, pass, ctx,
               cycle);
      post_jobs(1, 1);
      if (pass == 1) begin
        repeat (extra / 2) @(posedge clk);
        sw_abort(inst_second, answer);
        check(answer == 2, $sformatf("%s: abort in the prefetch not found", what));
        axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
      end
      sw_wait_done(what);
      u_mem.clear_slow();
      insts.delete();
      insts.push_back(inst_second);
      insts.push_back(inst_enc);
      sw_check_writes(insts, what);
      u_mem.log_writes = 0;
      while (rg_lo.size() > regions) begin
        void'(rg_lo.pop_back());
        void'(rg_hi.pop_back());
        void'(rg_id.pop_back());
        void'(rg_dir.pop_back());
        void'(rg_live.pop_back());
        void'(rg_what.pop_back());
      end
      sq_check_records($sformatf("%s, pass %0d", what, pass), 2);

      // The context holds the accumulate's result, or nothing after the abort
      axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx), state);
      if (pass == 1) check(state == 0, $sformatf("%s: COMB_CTX_STATE %0d is 0x%08h after the aborted accumulate, expected 0",
                                                 what, ctx, state));
      if (def_status[second] == ST_OK) check(state == 0, $sformatf("%s: context %0d not freed by a CRC pass", what, ctx));
    end
    comb_guard_check(what);
    aims.push_back(SQ_PREFETCH_ENC);
    sq_report(what, aims);
    print_summary({"runs of the ", what});
    check_status_counters();
  endtask

  // ---------------------------------------------------------------------
  // Abort across an adaptive decode
  // ---------------------------------------------------------------------

  localparam int AP_COUNT = 7;

  function automatic string ap_name(int phase);
    case (phase)
      0: return "before the input read";
      1: return "during the input read";
      2: return "in the first pass";
      3: return "around the first verdict and the restart";
      4: return "in the second pass";
      5: return "during the result write";
      default: return "after the result write";
    endcase
  endfunction

  // Every ADAPT decode of the job file whose first pass fails, one after the other, aborted at a sweep of
  // offsets. The second pass starts where CNT_RETRY counts it in the calibration run.
  task automatic test_abort_adapt();
    int picks[$];
    int defs[$];
    int step = 16;
    int fine = 8;
    int lead = 32;
    int answer;
    int found;
    int runs;
    longint retry_at;
    longint last;
    longint ends[AP_COUNT];
    longint offsets[$];
    bit want[longint];
    int phase;
    int phase_runs[AP_COUNT];
    int phase_found[AP_COUNT];
    int unchanged_before;
    int whole_before;
    int aims[$];
    longint start_cycle;
    string only = "";
    string what;
    void'($value$plusargs("sweep_step=%d", step));
    void'($value$plusargs("sweep_fine=%d", fine));
    void'($value$plusargs("sweep_before=%d", lead));
    void'($value$plusargs("sweep_only=%s", only));
    for (int d = 0; d < def_name.size(); d++)
      if (def_name[d].substr(0, 10) == "abort_adapt" && def_opcode(d) == 1 && def_w0[d][`OGC_D0_ADAPT] &&
          (only == "" || def_name[d] == only))
        picks.push_back(d);
    check(picks.size() > 0, "the job file holds no ADAPT decode named abort_adapt_*");
    if (picks.size() == 0) return;
    sw_setup();
    start_cycle = cycle;

    foreach (picks[k]) begin
      what = $sformatf("adaptive decode %s (L = %0d)", def_name[picks[k]], 1 << def_w0[picks[k]][`OGC_D0_LOG2L]);
      check(def_status[picks[k]] == ST_OK || def_status[picks[k]] == ST_CRC_FAIL,
            $sformatf("%s: completes %0d in this build, so it never decodes", what, def_status[picks[k]]));
      defs.delete();
      defs.push_back(picks[k]);

      // Calibrate, polling CNT_RETRY for the start of the second pass
      sw_poll = 1;
      sw_poll_retry = 1;
      sw_run(defs, -1, 0, -1, {what, ", calibration"}, answer);
      sw_poll = 0;
      sw_poll_retry = 0;
      sw_print_calibration(what);
      sq_check_records({what, ", calibration"}, 1);
      check(sw_records.size() == 1 && sw_records[0][`OGC_C1_RETRY0],
            $sformatf("%s: the calibration record shows no second pass (RETRY0 0), so the case no longer fails its first pass",
                      what));
      check(sw_retry_at.size() == 1, $sformatf("%s: CNT_RETRY counted %0d second passes, expected 1", what,
                                               sw_retry_at.size()));
      if (sw_retry_at.size() == 0) continue;
      retry_at = sw_retry_at[0];
      last = ev_cal[WH_CQ][EV_LAST_B];
      ends[0] = ev_cal[WH_IN_A][EV_FIRST_ADDR];
      ends[1] = ev_cal[WH_IN_A][EV_LAST_DATA] + 1;
      ends[2] = retry_at - lead;
      ends[3] = retry_at + fine + 1;
      ends[4] = ev_cal[WH_OUT_A][EV_FIRST_ADDR];
      ends[5] = ev_cal[WH_OUT_A][EV_LAST_B] + 1;
      ends[6] = last + 33;
      check(ends[1] < ends[2] && ends[3] < ends[4],
            $sformatf("%s: second pass counted at +%0d, too close to the input read or the result write", what, retry_at));

      // Every step-th cycle, every cycle before and just after the restart, and near every port event
      want.delete();
      for (longint o = 1; o <= last + 32; o += step) want[o] = 1;
      for (longint o = retry_at - lead; o <= retry_at + fine; o++) want[o] = 1;
      for (int w = 1; w < WH_COUNT; w++)
        for (int e = 0; e < EV_COUNT; e++)
          if (ev_cal[w][e] >= 0)
            for (longint o = ev_cal[w][e] - fine; o <= ev_cal[w][e] + fine; o++) if (o >= 1) want[o] = 1;
      offsets.delete();
      foreach (want[o]) offsets.push_back(o);
      $display("[tb] %s: second pass counted by +%0d, %0d aborts from +1 to +%0d", what, retry_at, offsets.size(),
               last + 32);

      found = 0;
      runs = 0;
      for (int p = 0; p < AP_COUNT; p++) begin
        phase_runs[p] = 0;
        phase_found[p] = 0;
      end
      sw_drift_runs = 0;
      sw_drift_max = 0;
      unchanged_before = abort_left_unchanged;
      whole_before = abort_left_full;
      foreach (offsets[i]) begin
        sw_run(defs, -1, 0, offsets[i], $sformatf("%s, abort at +%0d", what, offsets[i]), answer);
        sq_check_records($sformatf("%s, abort at +%0d", what, offsets[i]), 1);
        phase = 0;
        while (phase < AP_COUNT - 1 && offsets[i] >= ends[phase]) phase++;
        phase_runs[phase]++;
        runs++;
        if (answer == 2) begin
          found++;
          phase_found[phase]++;
        end
        if (runs % 50 == 0 || runs == offsets.size())
          $display("[tb] %s: %0d of %0d aborts done, %0d found", what, runs, offsets.size(), found);
      end
      for (int p = 0; p < AP_COUNT; p++)
        $display("[tb] %s: %0d aborts %s, %0d found", what, phase_runs[p], ap_name(p), phase_found[p]);
      $display("[tb] %s: found aborts left the output unchanged %0d times and whole %0d times", what,
               abort_left_unchanged - unchanged_before, abort_left_full - whole_before);
      for (int p = 2; p <= 4; p++)
        check(phase_found[p] > 0, $sformatf("%s: no abort found %s", what, ap_name(p)));
      sw_check_drift(what, 0);
    end
    aims.push_back(SQ_RETRY_FIRST);
    aims.push_back(SQ_RETRY_RESTART);
    aims.push_back(SQ_RETRY_SECOND);
    sq_report("adaptive abort sweep", aims);
    $display("[tb] adaptive abort sweep: %0d cycles", cycle - start_cycle);
    print_summary("abort sweep of the adaptive decodes");
    check_status_counters();
  endtask

  // ---------------------------------------------------------------------
  // Abort across a retried segmented decode and an adaptive accumulate
  // ---------------------------------------------------------------------

  // Offsets every step-th cycle from 1 to last, every cycle of each window, and every cycle within fine of a
  // calibrated port event up to last
  function automatic void sw_plan_offsets(longint last, int step, int fine, longint window_lo[$],
                                          longint window_hi[$], ref longint offsets[$]);
    bit want[longint];
    for (longint o = 1; o <= last; o += step) want[o] = 1;
    foreach (window_lo[k]) for (longint o = window_lo[k]; o <= window_hi[k]; o++) if (o >= 1) want[o] = 1;
    for (int w = 1; w < WH_COUNT; w++)
      for (int e = 0; e < EV_COUNT; e++)
        if (ev_cal[w][e] >= 0)
          for (longint o = ev_cal[w][e] - fine; o <= ev_cal[w][e] + fine; o++) if (o >= 1 && o <= last) want[o] = 1;
    offsets.delete();
    foreach (want[o]) offsets.push_back(o);
  endfunction

  // Log the cover points that one abort reached, if any
  function automatic void sw_log_reached(string what, int counts[SQ_COUNT]);
    for (int p = 0; p < SQ_COUNT; p++) begin
      if (sq_hits[p] != counts[p]) begin
        $display("[tb] %s: reached %s", what, sq_reached(counts));
        return;
      end
    end
  endfunction

  // Phase of an offset against the ends of the phases
  function automatic int sw_phase_of(longint offset, longint ends[$]);
    int phase = 0;
    while (phase < ends.size() && offset >= ends[phase]) phase++;
    return phase;
  endfunction

  localparam int AS_COUNT = 10;

  function automatic string as_name(int phase);
    case (phase)
      0: return "before the first codeword is read";
      1: return "in the first codeword's first pass";
      2: return "around the first codeword's failing verdict and restart";
      3: return "in the first codeword's second pass";
      4: return "between the codewords";
      5: return "in the second codeword's first pass";
      6: return "around the second codeword's failing verdict and restart";
      7: return "in the second codeword's second pass and traceback";
      8: return "during the result write";
      default: return "after the result write";
    endcase
  endfunction

  // Segmented ADAPT decode whose codewords both fail their first pass and pass at MAX_L, with a plain decode
  // behind it on the same doorbell, aborted at a sweep of offsets. The restarts are where CNT_RETRY counts
  // them in the calibration run, and the first codeword's final verdict is where LAST_DEC_CYCLES changes.
  task automatic test_abort_adapt_seg();
    int seg = sw_find_def("adapt_seg_swept");
    int behind = sw_find_def("adapt_seg_behind");
    int defs[$];
    int step = 32;
    int fine = 4;
    int lead = 32;
    int tolerance = 0;
    int answer;
    int found = 0;
    int runs = 0;
    int phase;
    int phase_runs[AS_COUNT];
    int phase_found[AS_COUNT];
    int aims[$];
    longint retry0;
    longint retry1;
    longint verdict0;
    longint first_len;
    longint last;
    longint ends[$];
    longint window_lo[$];
    longint window_hi[$];
    longint offsets[$];
    longint start_cycle;
    int counts[SQ_COUNT];
    string what = "segmented adaptive decode";
    void'($value$plusargs("sweep_step=%d", step));
    void'($value$plusargs("sweep_fine=%d", fine));
    void'($value$plusargs("sweep_before=%d", lead));
    void'($value$plusargs("sweep_tolerance=%d", tolerance));
    check(def_status[seg] == ST_OK && def_retry[seg] == 3,
          $sformatf("%s: adapt_seg_swept must retry both codewords and pass (status %0d, RETRY %0d in the job file)",
                    what, def_status[seg], def_retry[seg]));
    check(def_status[behind] == ST_OK, $sformatf("%s: adapt_seg_behind must pass", what));
    sw_setup();
    start_cycle = cycle;
    defs.push_back(seg);
    defs.push_back(behind);

    // Calibrate, polling CNT_RETRY and LAST_DEC_CYCLES
    sw_poll = 1;
    sw_poll_retry = 1;
    sw_run(defs, 0, 0, -1, {what, ", calibration"}, answer);
    sw_poll = 0;
    sw_poll_retry = 0;
    sw_print_calibration(what);
    sq_check_records({what, ", calibration"}, 2);
    check(sw_records.size() == 2 && sw_records[0][`OGC_C1_RETRY1:`OGC_C1_RETRY0] == 2'b11,
          $sformatf("%s: the calibration record does not show both codewords retried", what));
    check(sw_retry_at.size() == 2, $sformatf("%s: CNT_RETRY counted %0d second passes, expected 2", what,
                                             sw_retry_at.size()));
    check(sw_dec_at.size() >= 1, $sformatf("%s: LAST_DEC_CYCLES never changed in the calibration run", what));
    if (sw_retry_at.size() != 2 || sw_dec_at.size() < 1) return;

    // Both codewords are of one code, so their first passes take the same time
    retry0 = sw_retry_at[0];
    retry1 = sw_retry_at[1];
    verdict0 = sw_dec_at[0];
    first_len = sw_dec_value[0] - (verdict0 - retry0);
    last = ev_cal[WH_CQ][EV_FIRST_B] + 32;
    $display("[tb] %s: first codeword restarts by +%0d and ends by +%0d, second restarts by +%0d, first passes of about %0d cycles",
             what, retry0, verdict0, retry1, first_len);
    ends.push_back(ev_cal[WH_IN_B1][EV_LAST_DATA] + 1);
    ends.push_back(retry0 - lead);
    ends.push_back(retry0 + fine + 1);
    ends.push_back(verdict0);
    ends.push_back(retry1 - first_len);
    ends.push_back(retry1 - lead);
    ends.push_back(retry1 + fine + 1);
    ends.push_back(ev_cal[WH_OUT_B][EV_FIRST_ADDR]);
    ends.push_back(ev_cal[WH_OUT_B][EV_LAST_B] + 1);
    for (int p = 1; p < ends.size(); p++)
      check(ends[p] > ends[p-1], $sformatf("%s: the calibration puts the end of phase '%s' at +%0d, after the end of the next at +%0d",
                                           what, as_name(p - 1), ends[p-1], ends[p]));

    // Every step-th cycle, every cycle around each restart, and near every port event
    window_lo.push_back(retry0 - lead);
    window_hi.push_back(retry0 + fine);
    window_lo.push_back(retry1 - lead);
    window_hi.push_back(retry1 + fine);
    sw_plan_offsets(last, step, fine, window_lo, window_hi, offsets);
    $display("[tb] %s: %0d aborts from +1 to +%0d, every %0d cycles, every cycle from %0d before each restart to %0d after it and within %0d of a port event",
             what, offsets.size(), last, step, lead, fine, fine);

    for (int p = 0; p < AS_COUNT; p++) begin
      phase_runs[p] = 0;
      phase_found[p] = 0;
    end
    sw_drift_runs = 0;
    sw_drift_max = 0;
    foreach (offsets[i]) begin
      counts = sq_hits;
      sw_run(defs, 0, 0, offsets[i], $sformatf("%s, abort at +%0d", what, offsets[i]), answer);
      sq_check_records($sformatf("%s, abort at +%0d", what, offsets[i]), 2);
      sw_log_reached($sformatf("%s, abort at +%0d", what, offsets[i]), counts);
      phase = sw_phase_of(offsets[i], ends);
      phase_runs[phase]++;
      runs++;
      if (answer == 2) begin
        found++;
        phase_found[phase]++;
        if (offsets[i] < ev_cal[WH_IN_B1][EV_FIRST_ADDR] && sw_cycles.size() > 0)
          check(sw_cycles[0] == 0, $sformatf("%s, abort at +%0d: CYCLES %0d in the record of a job aborted before its input was read",
                                             what, offsets[i], sw_cycles[0]));
      end
      if (runs % 50 == 0 || runs == offsets.size())
        $display("[tb] %s: %0d of %0d aborts done, %0d found", what, runs, offsets.size(), found);
    end
    for (int p = 0; p < AS_COUNT; p++)
      $display("[tb] %s: %0d aborts %s, %0d found", what, phase_runs[p], as_name(p), phase_found[p]);
    for (int p = 1; p <= 7; p++) check(phase_found[p] > 0, $sformatf("%s: no abort found %s", what, as_name(p)));
    sw_check_drift(what, tolerance);
    aims.push_back(SQ_RETRY_FIRST);
    aims.push_back(SQ_RETRY_RESTART);
    aims.push_back(SQ_RETRY_SECOND);
    aims.push_back(SQ_SEG_RESTART0);
    aims.push_back(SQ_SEG_RESTART1);
    aims.push_back(SQ_SEG_SECOND0);
    aims.push_back(SQ_SEG_SECOND1);
    sq_report(what, aims);
    $display("[tb] %s: %0d aborts in %0d cycles", what, runs, cycle - start_cycle);
    print_summary({"abort sweep of the ", what});
    check_status_counters();
  endtask

  // Step of a step file that gives the context registers after job d
  function automatic int sw_ctx_step(int d, int ctx);
    bit seen = 0;
    foreach (act_kind[t]) begin
      if (act_kind[t] == ACT_JOB && seen) return -1;
      if (act_kind[t] == ACT_JOB && act_arg[t] == d) seen = 1;
      if (seen && act_kind[t] == ACT_CTX && act_arg[t] == ctx) return t;
    end
    return -1;
  endfunction

  // Read a context's registers and compare them with a ctx step, or with a free context when step is negative
  task automatic sw_ctx_expect(int ctx, int step, string what, output logic [31:0] state);
    logic [31:0] tick;
    logic [31:0] expected = step >= 0 ? act_state[step] : 0;
    logic [31:0] mask = step >= 0 ? act_state_mask[step] : '1;
    logic [31:0] tick_expected = step >= 0 ? act_tick[step] : 0;
    logic [31:0] tick_mask = step >= 0 ? act_tick_mask[step] : '1;
    axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx), state);
    axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx + 4), tick);
    check((state & mask) == (expected & mask),
          $sformatf("%s: COMB_CTX_STATE %0d is 0x%08h, expected 0x%08h under mask 0x%08h", what, ctx, state, expected,
                    mask));
    check((tick & tick_mask) == (tick_expected & tick_mask),
          $sformatf("%s: COMB_CTX_TICK %0d is 0x%08h, expected 0x%08h under mask 0x%08h", what, ctx, tick,
                    tick_expected, tick_mask));
  endtask

  localparam int AC_COUNT = 6;

  function automatic string ac_name(int phase);
    case (phase)
      0: return "before the context's sums or the input are read";
      1: return "in the first pass";
      2: return "around the failing verdict and the restart";
      3: return "in the second pass";
      4: return "during the result write";
      default: return "after the result write";
    endcase
  endfunction

  // Adaptive accumulate on a context that a failing first transmission keeps. Each run posts the first
  // transmission, then the accumulate with its abort, reads the context and posts a job behind it on the
  // context: the accumulate again when the context was kept, or one that must find it invalid.
  task automatic test_abort_adapt_comb();
    int first = sw_find_def("adapt_comb_swept_first");
    int acc = sw_find_def("adapt_comb_swept");
    int after = sw_find_def("adapt_comb_swept_after");
    int ctx = int'(def_w0[acc][`OGC_D0_COMB_CTX]);
    int kept_step;
    int defs[$];
    int step = 16;
    int fine = 8;
    int lead = 32;
    int answer;
    int inst;
    int found = 0;
    int runs = 0;
    int kept = 0;
    int freed_before = 0;
    int freed_after = 0;
    int phase;
    int phase_runs[AC_COUNT];
    int phase_found[AC_COUNT];
    int aims[$];
    longint cal[WH_COUNT][EV_COUNT];
    longint retry_at;
    longint touch;
    longint first_read;
    longint last;
    longint ends[$];
    longint window_lo[$];
    longint window_hi[$];
    longint offsets[$];
    longint start_cycle;
    logic [31:0] state;
    string run_name;
    int counts[SQ_COUNT];
    string what = "adaptive accumulate";
    void'($value$plusargs("sweep_step=%d", step));
    void'($value$plusargs("sweep_fine=%d", fine));
    void'($value$plusargs("sweep_before=%d", lead));
    if (!ENABLE_COMB) begin
      check(def_status[acc] == ST_INVALID, $sformatf("%s: the accumulate must be INVALID in this build", what));
      return;
    end
    check(def_status[first] == ST_CRC_FAIL && def_status[acc] == ST_OK && def_retry[acc] == 1 &&
          def_status[after] == ST_COMB_ERR,
          $sformatf("%s: the job file must give CRC_FAIL, OK with RETRY0 and COMB_ERR (it gives %0d, %0d with RETRY %0d, %0d)",
                    what, def_status[first], def_status[acc], def_retry[acc], def_status[after]));
    kept_step = sw_ctx_step(first, ctx);
    check(kept_step >= 0 && act_state[kept_step][0],
          $sformatf("%s: the job file gives no valid context %0d after the first transmission", what, ctx));
    if (kept_step < 0) return;
    sw_setup();
    comb_guard_fill();
    comb_used[ctx] = 1;
    start_cycle = cycle;

    // Calibrate the accumulate, polling CNT_RETRY for its restart
    defs.push_back(first);
    sw_run(defs, -1, 0, -1, {what, ", first transmission"}, answer);
    sw_ctx_expect(ctx, kept_step, {what, ", after the first transmission"}, state);
    defs.delete();
    defs.push_back(acc);
    sw_poll = 1;
    sw_poll_retry = 1;
    sw_run(defs, -1, 0, -1, {what, ", calibration"}, answer);
    sw_poll = 0;
    sw_poll_retry = 0;
    sw_print_calibration(what);
    cal = ev_cal;
    sq_check_records({what, ", calibration"}, 1);
    check(sw_records.size() == 1 && sw_records[0][`OGC_C1_RETRY0],
          $sformatf("%s: the calibration record shows no second pass (RETRY0 0)", what));
    check(sw_retry_at.size() == 1, $sformatf("%s: CNT_RETRY counted %0d second passes, expected 1", what,
                                             sw_retry_at.size()));
    check(cal[WH_CTX][EV_FIRST_ADDR] > 0 && cal[WH_IN_A][EV_FIRST_ADDR] > 0,
          $sformatf("%s: the calibration saw no read of the stored sums or of the input", what));
    if (sw_retry_at.size() != 1 || cal[WH_CTX][EV_FIRST_ADDR] <= 0 || cal[WH_IN_A][EV_FIRST_ADDR] <= 0) return;
    sw_ctx_expect(ctx, -1, {what, ", after a final CRC pass"}, state);
    defs.delete();
    defs.push_back(after);
    sw_run(defs, -1, 0, -1, {what, ", accumulate on the freed context"}, answer);
    sw_ctx_expect(ctx, -1, {what, ", after an accumulate on the freed context"}, state);

    // The context check lies before the first read of its sums or of the input, which the ports show
    retry_at = sw_retry_at[0];
    first_read = cal[WH_IN_A][EV_FIRST_ADDR];
    touch = cal[WH_CTX][EV_FIRST_ADDR] < first_read ? cal[WH_CTX][EV_FIRST_ADDR] : first_read;
    last = cal[WH_CQ][EV_LAST_B] + 32;
    $display("[tb] %s: stored sums read from +%0d, input from +%0d, second pass counted by +%0d, record answered at +%0d",
             what, cal[WH_CTX][EV_FIRST_ADDR], first_read, retry_at, cal[WH_CQ][EV_LAST_B]);
    ends.push_back(touch);
    ends.push_back(retry_at - lead);
    ends.push_back(retry_at + fine + 1);
    ends.push_back(cal[WH_OUT_A][EV_FIRST_ADDR]);
    ends.push_back(cal[WH_OUT_A][EV_LAST_B] + 1);
    for (int p = 1; p < ends.size(); p++)
      check(ends[p] > ends[p-1], $sformatf("%s: the calibration puts the end of phase '%s' at +%0d, after the end of the next at +%0d",
                                           what, ac_name(p - 1), ends[p-1], ends[p]));
    window_lo.push_back(retry_at - lead);
    window_hi.push_back(retry_at + fine);
    sw_plan_offsets(last, step, fine, window_lo, window_hi, offsets);
    $display("[tb] %s: %0d aborts from +1 to +%0d", what, offsets.size(), last);

    for (int p = 0; p < AC_COUNT; p++) begin
      phase_runs[p] = 0;
      phase_found[p] = 0;
    end
    sw_drift_runs = 0;
    sw_drift_max = 0;
    foreach (offsets[i]) begin
      run_name = $sformatf("%s, abort at +%0d", what, offsets[i]);

      // First transmission, kept
      defs.delete();
      defs.push_back(first);
      sw_run(defs, -1, 0, -1, {run_name, ", first transmission"}, answer);
      sq_check_records({run_name, ", first transmission"}, 1);

      // Accumulate aborted at the offset, against the calibration of the accumulate
      ev_cal = cal;
      defs.delete();
      defs.push_back(acc);
      counts = sq_hits;
      sw_run(defs, -1, 0, offsets[i], run_name, answer);
      inst = inst_def.size() - 1;
      sw_log_reached(run_name, counts);
      sq_check_records(run_name, 1);
      phase = sw_phase_of(offsets[i], ends);
      phase_runs[phase]++;
      runs++;

      // The context as it was, or freed once the sums were touched or the final verdict passed
      if (answer == 2) begin
        found++;
        phase_found[phase]++;
        if (offsets[i] < first_read && sw_cycles.size() > 0)
          check(sw_cycles[0] == 0, $sformatf("%s: CYCLES %0d in the record of a job aborted before its input was read",
                                             run_name, sw_cycles[0]));
        if (inst_early.exists(inst)) begin
          sw_ctx_expect(ctx, kept_step, {run_name, ", found before its descriptor was read"}, state);
          kept++;
        end else if (offsets[i] >= touch) begin
          sw_ctx_expect(ctx, -1, {run_name, ", found after the sums or the input were read"}, state);
          freed_after++;
        end else begin
          axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx), state);
          if (state[0]) begin
            sw_ctx_expect(ctx, kept_step, {run_name, ", found before the context was touched"}, state);
            kept++;
          end else begin
            sw_ctx_expect(ctx, -1, {run_name, ", found before the context was touched"}, state);
            freed_before++;
          end
        end
      end else begin
        sw_ctx_expect(ctx, -1, {run_name, ", not found, after a final CRC pass"}, state);
      end

      // The next job on the context: the accumulate again, or one that finds the context invalid
      defs.delete();
      defs.push_back(state[0] ? acc : after);
      sw_run(defs, -1, 0, -1, {run_name, state[0] ? ", accumulate again" : ", accumulate on the freed context"},
             answer);
      sq_check_records({run_name, ", job behind"}, 1);
      sw_ctx_expect(ctx, -1, {run_name, ", after the job behind"}, state);
      if (runs % 50 == 0 || runs == offsets.size())
        $display("[tb] %s: %0d of %0d aborts done, %0d found", what, runs, offsets.size(), found);
    end
    for (int p = 0; p < AC_COUNT; p++)
      $display("[tb] %s: %0d aborts %s, %0d found", what, phase_runs[p], ac_name(p), phase_found[p]);
    $display("[tb] %s: found aborts kept the context %0d times and freed it %0d times before the first read and %0d times after",
             what, kept, freed_before, freed_after);
    for (int p = 1; p <= 3; p++) check(phase_found[p] > 0, $sformatf("%s: no abort found %s", what, ac_name(p)));
    check(kept > 0, $sformatf("%s: no found abort left the context as it was", what));
    check(freed_after > 0, $sformatf("%s: no found abort after the first read freed the context", what));
    sw_check_drift(what, 0);
    comb_guard_check(what);
    aims.push_back(SQ_RETRY_FIRST);
    aims.push_back(SQ_RETRY_RESTART);
    aims.push_back(SQ_RETRY_SECOND);
    aims.push_back(SQ_ACC_WAIT);
    sq_report(what, aims);
    $display("[tb] %s: %0d aborts in %0d cycles", what, runs, cycle - start_cycle);
    print_summary({"abort sweep of the ", what});
    check_status_counters();
  endtask

  // ---------------------------------------------------------------------
  // Short-code jobs: abort sweep, read and write errors, reset in mid-job
  // ---------------------------------------------------------------------

  function automatic int def_a(int d);
    return int'(def_w2[d][10:0]);
  endfunction

  // Record of an instance among those written at the port since the records were last cleared
  function automatic bit ss_record(int inst, output logic [31:0] word1, output logic [31:0] word2,
                                   output logic [31:0] word3);
    word1 = 0;
    word2 = 0;
    word3 = 0;
    for (int k = 0; k < sw_records.size(); k++) begin
      if (int'(sw_records[k][`OGC_C1_RING]) == inst_ring[inst] && int'(sw_records[k][`OGC_C1_INDEX]) == inst_index[inst]) begin
        word1 = sw_records[k];
        word2 = k < sw_cycles.size() ? sw_cycles[k] : 0;
        word3 = k < sw_word3.size() ? sw_word3[k] : 0;
        return 1;
      end
    end
    return 0;
  endfunction

  // Output buffer of an instance: 0 as it was, 1 the model's whole output, 2 either (the guard bytes happen to
  // equal the payload), 3 neither
  function automatic int ss_output_state(int inst);
    int d = inst_def[inst];
    bit as_before = 1;
    bit as_model = 1;
    int first = inst_guard_off[inst] + int'(inst_out_addr[inst] - inst_guard_lo[inst]);
    byte unsigned seen;
    for (int b = 0; b < def_out_len[d]; b++) begin
      seen = u_mem.read_byte(inst_out_addr[inst] + b);
      if (seen != guard_pool[first+b]) as_before = 0;
      if (seen != out_pool[def_out_off[d]+b]) as_model = 0;
    end
    if (as_before && as_model) return 2;
    if (as_before) return 0;
    return as_model ? 1 : 3;
  endfunction

  // CYCLES of a short-code decision depends only on A, so every record of one A must carry the same value
  longint ss_cycles_of_a[int];

  function automatic void ss_check_cycles(int d, logic [31:0] cycles, string what);
    int a = def_a(d);
    check(cycles > 0 && cycles <= 300, $sformatf("%s: CYCLES %0d, expected 1 to 300", what, cycles));
    if (!ss_cycles_of_a.exists(a)) begin
      ss_cycles_of_a[a] = cycles;
      $display("[tb] %s: CYCLES %0d for A = %0d", what, cycles, a);
    end else begin
      check(cycles == ss_cycles_of_a[a], $sformatf("%s: CYCLES %0d, but an earlier record of A = %0d gave %0d", what,
                                                   cycles, a, ss_cycles_of_a[a]));
    end
  endfunction

  // Word 3 and CYCLES of a short-code record by its status
  function automatic void ss_check_word3(int inst, int status, logic [31:0] word2, logic [31:0] word3, string what);
    int d = inst_def[inst];
    case (status)
      ST_OK, ST_WRITE_ERR: begin
        check(word3 == def_word3[d], $sformatf("%s: word 3 0x%08h (CORR %0d MARGIN %0d), the model gives 0x%08h", what,
                                              word3, word3[`OGC_C3_CORR], word3[`OGC_C3_MARGIN], def_word3[d]));
        ss_check_cycles(d, word2, what);
      end
      ST_READ_ERR: begin
        check(word3 == 0 && word2 == 0, $sformatf("%s: READ_ERR with word 3 0x%08h and CYCLES %0d, expected 0 and 0",
                                                  what, word3, word2));
      end
      ST_ABORTED: begin
        check(word3 == 0, $sformatf("%s: ABORTED with word 3 0x%08h, CORR and MARGIN must be 0", what, word3));
      end
      default: ;
    endcase
  endfunction

  // Post invalid descriptors until ring 0 stands at slot 0, so that every run of a sweep starts there
  task automatic ss_align_ring(int pad);
    int inst;
    int regions = rg_lo.size();
    while (ring_prod[0] != 0) begin
      refresh_cons(0);
      make_instance(pad, 0, inst);
      ring_todo[0].push_back(inst);
      expected_total++;
      post_jobs(0, 1);
      sw_wait_done("ring alignment");
    end
    while (rg_lo.size() > regions) begin
      void'(rg_lo.pop_back());
      void'(rg_hi.pop_back());
      void'(rg_id.pop_back());
      void'(rg_dir.pop_back());
      void'(rg_live.pop_back());
      void'(rg_what.pop_back());
    end
  endtask

  // Conditions of the short-code decoder's cover points, counted in the cycles they hold. A netlist has no
  // checkers inside.
  localparam int SC_ABORT_CMD = 0;
  localparam int SC_ABORT_READ = 1;
  localparam int SC_ABORT_DECIDE = 2;
  localparam int SC_ABORT_WRITE = 3;
  localparam int SC_READ_ERR = 4;
  localparam int SC_WRITE_ERR = 5;
  localparam int SC_COUNT = 6;

  int ss_cover[SC_COUNT];

  function automatic string sc_name(int point);
    case (point)
      SC_ABORT_CMD: return "cp_rmd_abort_cmd";
      SC_ABORT_READ: return "cp_rmd_abort_read";
      SC_ABORT_DECIDE: return "cp_rmd_abort_decide";
      SC_ABORT_WRITE: return "cp_rmd_abort_write";
      SC_READ_ERR: return "cp_rmd_read_err";
      default: return "cp_rmd_write_err";
    endcase
  endfunction

`ifndef OGC_NETLIST
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_seq.u_rmd.u_rmd_chk.abort_hit && !u_dut.u_seq.u_rmd.u_rmd_chk.cmd_taken &&
          !u_dut.u_seq.u_rmd.u_rmd_chk.rd_cmd_fire)
        ss_cover[SC_ABORT_CMD]++;
      if (u_dut.u_seq.u_rmd.u_rmd_chk.abort_hit && u_dut.u_seq.u_rmd.u_rmd_chk.cmd_taken &&
          !u_dut.u_seq.u_rmd.u_rmd_chk.read_done)
        ss_cover[SC_ABORT_READ]++;
      if (u_dut.u_seq.u_rmd.u_rmd_chk.abort_hit && u_dut.u_seq.u_rmd.u_rmd_chk.read_done &&
          !u_dut.u_seq.u_rmd.u_rmd_chk.read_err && !u_dut.u_seq.u_rmd.u_rmd_chk.write_raised)
        ss_cover[SC_ABORT_DECIDE]++;
      if (u_dut.u_seq.u_rmd.u_rmd_chk.abort_hit && u_dut.u_seq.u_rmd.u_rmd_chk.write_raised &&
          !u_dut.u_seq.u_rmd.u_rmd_chk.done_valid)
        ss_cover[SC_ABORT_WRITE]++;
      if (u_dut.u_seq.u_rmd.u_rmd_chk.last_fire && u_dut.u_seq.u_rmd.u_rmd_chk.rd_data_err) ss_cover[SC_READ_ERR]++;
      if (u_dut.u_seq.u_rmd.u_rmd_chk.wr_done_valid && u_dut.u_seq.u_rmd.u_rmd_chk.wr_done_err)
        ss_cover[SC_WRITE_ERR]++;
    end
  end
`endif

  // Report the cover points of the short-code decoder from first to last, and fail for a missed one from
  // needed on
  task automatic ss_cover_report(string what, int first, int needed, int last);
`ifndef OGC_NETLIST
    for (int p = first; p <= last; p++) begin
      $display("[tb] %s: %s true in %0d cycles", what, sc_name(p), ss_cover[p]);
      if (p >= needed) check(ss_cover[p] > 0, $sformatf("%s: %s never held", what, sc_name(p)));
    end
`endif
  endtask

  localparam int SP_COUNT = 6;

  function automatic string sp_name(int phase);
    case (phase)
      0: return "in the ring, before the descriptor read was answered";
      1: return "in the table, before the input read";
      2: return "in the input read";
      3: return "between the last input beat and the payload write";
      4: return "during the payload write";
      default: return "after the payload write was answered";
    endcase
  endfunction

  // Phase of the short-code job in the calibration run at an offset from the doorbell
  function automatic int ss_phase(longint offset);
    if (offset <= ev_cal[WH_DESC][EV_LAST_DATA]) return 0;
    if (offset < ev_cal[WH_IN_A][EV_FIRST_ADDR]) return 1;
    if (offset <= ev_cal[WH_IN_A][EV_LAST_DATA]) return 2;
    if (offset < ev_cal[WH_OUT_A][EV_FIRST_ADDR]) return 3;
    if (offset <= ev_cal[WH_OUT_A][EV_LAST_B]) return 4;
    return 5;
  endfunction

  int ss_phase_runs[SP_COUNT];
  int ss_phase_found[SP_COUNT];
  int ss_found_whole = 0;
  int ss_found_unchanged = 0;

  // One run of a sweep configuration, with the abort of the short-code job at an offset (none when negative).
  // The rules that tie the answer and the output to the time the abort was taken leave a margin of cycles
  // on either side of the port event, because the specification gives no latency for an abort to act.
  task automatic ss_run(int defs[$], int pos, int polar_pos, longint offset, int margin, string what,
                        output int answer);
    logic [31:0] short_before;
    logic [31:0] short_after;
    logic [31:0] dec_before;
    logic [31:0] dec_after;
    logic [31:0] word1;
    logic [31:0] word2;
    logic [31:0] word3;
    int base = inst_def.size();
    int inst;
    int last_polar = -1;
    int status;
    int state;
    int phase;
    int counted_min;
    int counted_max;
    longint taken;
    longint out_first;
    longint out_answered;
    axil_read(`OGC_REG_CNT_SHORT, short_before);
    axil_read(`OGC_REG_LAST_DEC_CYC, dec_before);
    sw_run(defs, polar_pos, pos, offset, what, answer);
    inst = base + pos;
    foreach (defs[k]) if (!def_short(defs[k])) last_polar = base + k;
    sq_check_records(what, defs.size());
    if (!ss_record(inst, word1, word2, word3)) begin
      fail($sformatf("%s: no record of the short-code job at the port", what));
      return;
    end
    status = int'(word1[`OGC_C1_STATUS]);
    if (offset >= 0 && answer == 2) check(status == ST_ABORTED, $sformatf("%s: found, but status %0d", what, status));
    if (offset >= 0 && answer == 3) check(status == ST_OK, $sformatf("%s: not found, but status %0d", what, status));
    ss_check_word3(inst, status, word2, word3, what);
    state = ss_output_state(inst);

    // A short-code decode leaves LAST_DEC_CYCLES to the polar decodes
    axil_read(`OGC_REG_LAST_DEC_CYC, dec_after);
    if (last_polar >= 0)
      check(dec_after == inst_cycles[last_polar],
            $sformatf("%s: LAST_DEC_CYCLES %0d, expected %0d of the last polar decode", what, dec_after,
                      inst_cycles[last_polar]));
    else
      check(dec_after == dec_before, $sformatf("%s: LAST_DEC_CYCLES changed from %0d to %0d by a short-code job", what,
                                               dec_before, dec_after));

    // CNT_SHORT counts a decision, which an abort may or may not have let happen
    counted_min = status inside {ST_OK, ST_WRITE_ERR} ? 1 : 0;
    counted_max = counted_min;
    taken = sw_abort_taken >= 0 ? sw_abort_taken - sw_t0 : -1;
    if (status == ST_ABORTED) begin
      if (state == 1) counted_min = 1;
      counted_max = state == 1 ? 1 : (taken >= 0 && taken < ev_cal[WH_IN_A][EV_LAST_DATA] - margin ? 0 : 1);
    end
    axil_read(`OGC_REG_CNT_SHORT, short_after);
    check(short_after - short_before >= counted_min && short_after - short_before <= counted_max,
          $sformatf("%s: CNT_SHORT went from %0d to %0d, expected an increase of %0d to %0d", what, short_before,
                    short_after, counted_min, counted_max));
    if (offset < 0) return;

    // Answer and output against the calibrated events of the short-code job
    out_first = ev_cal[WH_OUT_A][EV_FIRST_ADDR];
    out_answered = ev_cal[WH_OUT_A][EV_LAST_B];
    check(taken >= offset, $sformatf("%s: the abort request was not seen on the register port", what));
    phase = ss_phase(taken);
    ss_phase_runs[phase]++;
    if (answer == 2) ss_phase_found[phase]++;
    $display("[tb] %s: taken at +%0d %s, %s, status %0d, output %s", what, taken, sp_name(phase),
             answer == 2 ? "found" : "not found", status,
             state == 0 ? "unchanged" : state == 1 ? "whole" : state == 2 ? "unchanged and whole" : "partial");
    if (taken < out_first)
      check(answer == 2, $sformatf("%s: abort taken at +%0d, before the payload write at +%0d, not found", what,
                                   taken, out_first));
    if (taken > out_answered + margin)
      check(answer == 3, $sformatf("%s: abort taken at +%0d, after the payload write was answered at +%0d, found",
                                   what, taken, out_answered));
    if (answer != 2) return;
    if (state == 0) ss_found_unchanged++;
    if (state == 1) ss_found_whole++;
    if (taken < out_first - margin)
      check(state != 1, $sformatf("%s: abort taken at +%0d, before the payload write at +%0d, left the whole output",
                                  what, taken, out_first));
    if (taken >= out_first)
      check(state != 0, $sformatf("%s: abort taken at +%0d, after the payload write started at +%0d, left the output unchanged",
                                  what, taken, out_first));
    if (taken < ev_cal[WH_IN_A][EV_LAST_DATA] - margin)
      check(word2 == 0, $sformatf("%s: CYCLES %0d in the record of a job aborted in its input read or before it", what,
                                  word2));
  endtask

  // Short-code jobs alone and beside polar decodes on ring 0, each aborted at a sweep of offsets from the
  // doorbell. The memory stalls from a seed that restarts at every doorbell, so the calibration holds.
  task automatic test_short_abort();
    string configs[$];
    string names[$];
    int defs[$];
    int pad = sw_find_def("abort_short_pad");
    int pos;
    int polar_pos;
    int only = -1;
    int at = -1;
    int step = 16;
    int fine = 4;
    int margin = 16;
    int lead = 24;
    int tolerance = 0;
    int runs;
    int found;
    int answer;
    int total_runs = 0;
    longint last;
    longint offsets[$];
    longint window_lo[$];
    longint window_hi[$];
    longint start_cycle;
    string what;
    void'($value$plusargs("sweep_only=%d", only));
    void'($value$plusargs("sweep_at=%d", at));
    void'($value$plusargs("sweep_step=%d", step));
    void'($value$plusargs("sweep_fine=%d", fine));
    void'($value$plusargs("sweep_margin=%d", margin));
    void'($value$plusargs("sweep_before=%d", lead));
    void'($value$plusargs("sweep_tolerance=%d", tolerance));
    configs.push_back("abort_short_a1_q4");
    configs.push_back("abort_short_polar abort_short_a2_q6");
    configs.push_back("abort_short_a3");
    configs.push_back("abort_short_a7 abort_short_polar");
    configs.push_back("abort_short_a11");
    configs.push_back("abort_short_a11_long");
    configs.push_back("abort_short_polar abort_short_a3 abort_short_polar");
    check(def_status[pad] == ST_INVALID, "abort_short_pad must be invalid");
    sw_setup();
    configure_memory(mem_latency > 0 ? mem_latency : 30, mem_stall, mem_reorder);
    sw_stall_seed = seed;
    sw_desc_watch = 1;
    start_cycle = cycle;
    for (int p = 0; p < SP_COUNT; p++) begin
      ss_phase_runs[p] = 0;
      ss_phase_found[p] = 0;
    end

    foreach (configs[c]) begin
      if (only >= 0 && c != only) continue;
      split_names(configs[c], names);
      defs.delete();
      pos = -1;
      polar_pos = -1;
      foreach (names[k]) begin
        defs.push_back(sw_find_def(names[k]));
        if (def_short(defs[k])) pos = k;
        else if (polar_pos < 0) polar_pos = k;
      end
      what = $sformatf("short-code abort sweep, %s", configs[c]);
      check(pos >= 0 && def_status[defs[pos]] == ST_OK,
            $sformatf("%s: the short-code job must complete OK in the job file", what));
      if (pos < 0 || def_status[defs[pos]] != ST_OK) continue;
      sw_short_pos = pos;
      sw_pad_def = defs.size() == 3 ? pad : -1;
      ss_align_ring(pad);

      // Calibrate without abort
      ss_run(defs, pos, polar_pos, -1, margin, {what, ", calibration"}, answer);
      sw_print_calibration(what);
      last = ev_cal[WH_CQ][EV_LAST_B] + 32;
      check(ev_cal[WH_DESC][EV_LAST_DATA] > 0 && ev_cal[WH_IN_A][EV_LAST_DATA] > 0 && ev_cal[WH_OUT_A][EV_LAST_B] > 0,
            $sformatf("%s: calibration saw no descriptor read, input read or payload write of the short-code job", what));
      if (ev_cal[WH_OUT_A][EV_LAST_B] <= 0) continue;
      $display("[tb] %s: input read from +%0d to +%0d, payload write from +%0d, answered at +%0d", what,
               ev_cal[WH_IN_A][EV_FIRST_ADDR], ev_cal[WH_IN_A][EV_LAST_DATA], ev_cal[WH_OUT_A][EV_FIRST_ADDR],
               ev_cal[WH_OUT_A][EV_LAST_B]);

      // Every step-th cycle, and every cycle near the events of the short-code job
      window_lo.delete();
      window_hi.delete();
      window_lo.push_back(ev_cal[WH_DESC][EV_LAST_DATA] - fine);
      window_hi.push_back(ev_cal[WH_DESC][EV_LAST_DATA] + fine);
      window_lo.push_back(ev_cal[WH_IN_A][EV_FIRST_ADDR] - lead);
      window_hi.push_back(ev_cal[WH_IN_A][EV_FIRST_ADDR] + fine);
      window_lo.push_back(ev_cal[WH_IN_A][EV_LAST_DATA] - fine);
      window_hi.push_back(ev_cal[WH_IN_A][EV_LAST_DATA] + fine);
      window_lo.push_back(ev_cal[WH_OUT_A][EV_FIRST_ADDR] - fine);
      window_hi.push_back(ev_cal[WH_OUT_A][EV_FIRST_ADDR] + fine);
      window_lo.push_back(ev_cal[WH_OUT_A][EV_LAST_B] - fine);
      window_hi.push_back(ev_cal[WH_OUT_A][EV_LAST_B] + fine);
      sw_plan_offsets(last, step, 0, window_lo, window_hi, offsets);
      if (at > 0) begin
        offsets.delete();
        offsets.push_back(at);
      end
      $display("[tb] %s: %0d aborts from +1 to +%0d", what, offsets.size(), last);

      runs = 0;
      found = 0;
      sw_drift_runs = 0;
      sw_drift_max = 0;
      foreach (offsets[i]) begin
        ss_run(defs, pos, polar_pos, offsets[i], margin, $sformatf("%s, abort at +%0d", what, offsets[i]), answer);
        runs++;
        if (answer == 2) found++;
        if (runs % 50 == 0 || runs == offsets.size())
          $display("[tb] %s: %0d of %0d aborts done, %0d found", what, runs, offsets.size(), found);
      end
      check(at > 0 || (found > 0 && found < runs), $sformatf("%s: %0d of %0d aborts found, expected some found and some not", what,
                                                 found, runs));
      sw_check_drift(what, tolerance);
      total_runs += runs;
    end
    sw_pad_def = -1;
    sw_short_pos = -1;
    sw_desc_watch = 0;
    sw_stall_seed = 0;

    for (int p = 0; p < SP_COUNT; p++)
      $display("[tb] short-code abort sweep: %0d aborts taken %s, %0d found", ss_phase_runs[p], sp_name(p),
               ss_phase_found[p]);
    $display("[tb] short-code abort sweep: found aborts left the output unchanged %0d times and whole %0d times",
             ss_found_unchanged, ss_found_whole);
    for (int p = 0; p < SP_COUNT - 1; p++)
      check(only >= 0 || at > 0 || ss_phase_found[p] > 0, $sformatf("short-code abort sweep: no abort found %s", sp_name(p)));
    check(only >= 0 || at > 0 || ss_phase_runs[SP_COUNT-1] > ss_phase_found[SP_COUNT-1],
          "short-code abort sweep: no abort taken after the payload write was answered");
    check(only >= 0 || at > 0 || ss_found_whole > 0, "short-code abort sweep: no found abort left the whole output");
    $display("[tb] short-code abort sweep: %0d aborts in %0d cycles", total_runs, cycle - start_cycle);
    // No abort of the sweep has met the decoder holding its job with the read command not yet taken, also
    // with every cycle before the first LLR read tried, so cp_rmd_abort_cmd is reported and not required
    if (only < 0 && at <= 0) ss_cover_report("short-code abort sweep", SC_ABORT_CMD, SC_ABORT_READ, SC_ABORT_WRITE);
    print_summary("short-code abort sweep");
    check_status_counters();
  endtask

  // Make the instances of one run on ring 0, in order
  task automatic ss_make(int defs[$], ref int insts[$]);
    int inst;
    insts.delete();
    refresh_cons(0);
    foreach (defs[k]) begin
      make_instance(defs[k], 0, inst);
      insts.push_back(inst);
    end
  endtask

  // Post instances with one doorbell, and wait for their records
  task automatic ss_post(int insts[$]);
    sw_records.delete();
    sw_cycles.delete();
    sw_word3.delete();
    foreach (insts[k]) begin
      ring_todo[0].push_back(insts[k]);
      expected_total++;
    end
    post_jobs(0, insts.size());
  endtask

  task automatic ss_post_wait(int insts[$], string what);
    ss_post(insts);
    sw_wait_done(what);
  endtask

  // Short-code jobs that the job file completes OK, and the polar decode beside them
  task automatic ss_pick(ref int shorts[$], output int polar);
    shorts.delete();
    for (int d = 0; d < def_name.size(); d++)
      if (def_short(d) && def_status[d] == ST_OK && def_out_len[d] > 0) shorts.push_back(d);
    polar = sw_find_def("abort_short_polar");
    check(shorts.size() >= 2, $sformatf("the job file holds %0d short-code jobs that complete OK, expected two or more",
                                        shorts.size()));
    check(def_status[polar] == ST_OK, "abort_short_polar must pass its CRC");
  endtask

  // Run each short-code job alone once and check its record
  task automatic ss_calibrate(int shorts[$]);
    int insts[$];
    int one[$];
    logic [31:0] word1;
    logic [31:0] word2;
    logic [31:0] word3;
    foreach (shorts[k]) begin
      one.delete();
      one.push_back(shorts[k]);
      ss_make(one, insts);
      ss_post_wait(insts, {def_name[shorts[k]], " alone"});
      if (!ss_record(insts[0], word1, word2, word3)) fail($sformatf("%s alone: no record at the port", def_name[shorts[k]]));
      check(int'(word1[`OGC_C1_STATUS]) == ST_OK && word1[`OGC_C1_RETRY1:`OGC_C1_CRC0] == 0,
            $sformatf("%s alone: word 1 0x%08h, expected OK with CRC0, CRC1, SEG, RETRY0 and RETRY1 0",
                      def_name[shorts[k]], word1));
      ss_check_word3(insts[0], ST_OK, word2, word3, {def_name[shorts[k]], " alone"});
    end
  endtask

  // Read errors at the first, a middle and the last input byte, and a payload write error, on every short-code
  // job, each posted with a polar decode and another short-code job on the same doorbell, in both orders
  task automatic test_short_errors();
    int shorts[$];
    int polar;
    int defs[$];
    int insts[$];
    int d;
    int err;
    int next;
    int pos;
    int polar_inst;
    int errors_read = 0;
    int errors_write = 0;
    longint at;
    longint port_rd_before;
    longint port_wr_before;
    logic [1:0] resp;
    logic [31:0] rd_before;
    logic [31:0] wr_before;
    logic [31:0] short_before;
    logic [31:0] value;
    logic [31:0] word1;
    logic [31:0] word2;
    logic [31:0] word3;
    string what;
    irq_mode = 0;
    cq_cons_lazy = 0;
    configure_memory(mem_latency, mem_stall, mem_reorder);
    setup_all(6, 3);
    reset_counts();
    sw_on = 1;
    sw_inst_a = -1;
    sw_inst_b = -1;
    sw_ctx = -1;
    ss_pick(shorts, polar);
    if (shorts.size() < 2) return;
    ss_calibrate(shorts);

    for (int k = 0; k < shorts.size(); k++) begin
      for (int v = 0; v < loop_4; v++) begin
        d = shorts[k];
        next = shorts[(k+1)%shorts.size()];
        defs.delete();
        if ((k + v) % 2 == 0) begin
          defs.push_back(d);
          defs.push_back(polar);
          pos = 0;
        end else begin
          defs.push_back(polar);
          defs.push_back(d);
          pos = 1;
        end
        defs.push_back(next);
        ss_make(defs, insts);
        err = insts[pos];
        polar_inst = insts[1-pos];
        resp = v % 2 ? `OGC_RESP_DECERR : `OGC_RESP_SLVERR;
        if (v < 3) begin
          at = inst_in_addr[err] + (v == 0 ? 0 : v == 1 ? def_in_len[d] / 2 : def_in_len[d] - 1);
          what = $sformatf("%s, read error at input byte %0d of %0d%s", def_name[d], at - inst_in_addr[err],
                           def_in_len[d], pos == 1 ? ", behind a polar decode" : "");
          inst_force[err] = ST_READ_ERR;
          rg_live[inst_out_region[err]] = 1'b0;
          add_error_range(at, at, 0, resp, err);
        end else begin
          what = $sformatf("%s, payload write error%s", def_name[d], pos == 1 ? ", behind a polar decode" : "");
          inst_force[err] = ST_WRITE_ERR;
          add_error_range(inst_out_addr[err], inst_out_addr[err] + def_out_len[d] - 1, 1, resp, err);
        end
        axil_read(`OGC_REG_CNT_RD_ERR, rd_before);
        axil_read(`OGC_REG_CNT_WR_ERR, wr_before);
        axil_read(`OGC_REG_CNT_SHORT, short_before);
        port_rd_before = read_err_bursts;
        port_wr_before = write_err_bursts;
        ss_post_wait(insts, what);

        // The failing job's record
        if (!ss_record(err, word1, word2, word3)) begin
          fail($sformatf("%s: no record at the port", what));
          continue;
        end
        check(word1[`OGC_C1_RETRY1:`OGC_C1_CRC0] == 0, $sformatf("%s: word 1 0x%08h with CRC, SEG or RETRY bits", what,
                                                                  word1));
        ss_check_word3(err, int'(word1[`OGC_C1_STATUS]), word2, word3, what);
        if (v < 3) errors_read++;
        else errors_write++;

        // The jobs beside it are checked by their records. The short-code job behind it keeps its CYCLES.
        if (ss_record(insts[2], word1, word2, word3)) ss_check_word3(insts[2], int'(word1[`OGC_C1_STATUS]), word2, word3,
                                                                     {what, ", the short-code job behind"});
        else fail($sformatf("%s: no record of the short-code job behind at the port", what));

        // Counters
        axil_read(`OGC_REG_CNT_RD_ERR, value);
        check(value - rd_before == read_err_bursts - port_rd_before && (v == 3 || value != rd_before),
              $sformatf("%s: CNT_RD_ERR rose by %0d, the port answered %0d read bursts with an error", what,
                        value - rd_before, read_err_bursts - port_rd_before));
        axil_read(`OGC_REG_CNT_WR_ERR, value);
        check(value - wr_before == write_err_bursts - port_wr_before && value - wr_before == (v == 3 ? 1 : 0),
              $sformatf("%s: CNT_WR_ERR rose by %0d, the port answered %0d write bursts with an error", what,
                        value - wr_before, write_err_bursts - port_wr_before));
        axil_read(`OGC_REG_CNT_SHORT, value);
        check(value - short_before == (v == 3 ? 2 : 1),
              $sformatf("%s: CNT_SHORT rose by %0d, expected %0d (the decisions of the run)", what, value - short_before,
                        v == 3 ? 2 : 1));
        axil_read(`OGC_REG_LAST_DEC_CYC, value);
        check(value == inst_cycles[polar_inst], $sformatf("%s: LAST_DEC_CYCLES %0d, expected %0d of the polar decode", what,
                                                          value, inst_cycles[polar_inst]));
      end
    end
    $display("[tb] short-code errors: %0d read errors and %0d write errors", errors_read, errors_write);
    ss_cover_report("short-code errors", SC_READ_ERR, SC_READ_ERR, SC_WRITE_ERR);
    check(status_count[ST_READ_ERR] == errors_read && status_count[ST_WRITE_ERR] == errors_write,
          $sformatf("short-code errors: %0d READ_ERR and %0d WRITE_ERR records for %0d and %0d errors",
                    status_count[ST_READ_ERR], status_count[ST_WRITE_ERR], errors_read, errors_write));
    print_summary("short-code errors");
    check_status_counters();
  endtask

  localparam int SR_COUNT = 3;

  function automatic string sr_name(int point);
    case (point)
      0: return "in the input read";
      1: return "between the last input beat and the payload write";
      default: return "during the payload write";
    endcase
  endfunction

  // Reset while a short-code job reads its input, between its last beat and its payload write, and while its
  // payload write is open, then the jobs after the reset. The first cycle after the reset carries a register
  // read and a doorbell.
  task automatic test_short_reset();
    int shorts[$];
    int targets[$];
    int polar;
    int defs[$];
    int insts[$];
    int d;
    int pos;
    int inst;
    int hits[SR_COUNT];
    int beats;
    bit in_place;
    longint start;
    logic [31:0] value;
    logic [31:0] word1;
    logic [31:0] word2;
    logic [31:0] word3;
    string what;
    check(def_status[0] == ST_INVALID, "the first job of the file must be invalid, for the doorbell after each reset");
    irq_mode = 0;
    cq_cons_lazy = 0;
    configure_memory(mem_latency, mem_stall, mem_reorder);
    setup_all(6, 3);
    reset_counts();
    sw_on = 1;
    sw_ctx = -1;
    ss_pick(shorts, polar);
    if (shorts.size() < 2) return;
    ss_calibrate(shorts);

    // Jobs with four or more input beats, so that a reset can fall between the first and the last
    foreach (shorts[k]) if (def_in_len[shorts[k]] >= 64) targets.push_back(shorts[k]);
    check(targets.size() > 0, "no short-code job of the file reads 64 LLRs or more");
    for (int p = 0; p < SR_COUNT; p++) hits[p] = 0;

    foreach (targets[t]) begin
      for (int p = 0; p < SR_COUNT; p++) begin
        d = targets[t];
        defs.delete();
        pos = (t + p) % 2;
        if (pos == 1) defs.push_back(polar);
        defs.push_back(d);
        what = $sformatf("%s%s, reset %s", def_name[d], pos == 1 ? " behind a polar decode" : "", sr_name(p));
        ss_make(defs, insts);
        inst = insts[pos];
        sw_inst_a = inst;
        sw_inst_b = pos == 1 ? insts[0] : -1;
        for (int w = 0; w < WH_COUNT; w++) for (int e = 0; e < EV_COUNT; e++) ev_at[w][e] = -1;
        sw_in_beats = 0;
        beats = int'(((inst_in_addr[inst] + def_in_len[d] + 15) >> 4) - (inst_in_addr[inst] >> 4));
        ss_post(insts);

        // Wait for the point: the first input beat, the last one, or the payload write address
        start = cycle;
        while (cycle - start < stall_limit) begin
          @(posedge clk);
          if (p == 0 && sw_in_beats > 0) break;
          if (p == 1 && sw_in_beats >= beats) break;
          if (p == 2 && ev_at[WH_OUT_A][EV_FIRST_ADDR] >= 0) break;
        end
        if (p == 1) repeat (int'(ss_cycles_of_a[def_a(d)] / 2)) @(posedge clk);
        case (p)
          0: in_place = sw_in_beats > 0 && sw_in_beats < beats;
          1: in_place = sw_in_beats == beats && ev_at[WH_OUT_A][EV_FIRST_ADDR] < 0;
          default: in_place = ev_at[WH_OUT_A][EV_FIRST_ADDR] >= 0 && ev_at[WH_OUT_A][EV_LAST_B] < 0;
        endcase
        if (in_place) hits[p]++;
        $display("[tb] @%0d %s: %s, %0d of %0d input beats taken, %0d read and %0d write bursts open", cycle, what,
                 in_place ? "in place" : "missed", sw_in_beats, beats, reads_open, writes_open);
        reset_and_first_cycle($urandom_range(8, 1));
        axil_expect(`OGC_REG_CNT_SHORT, 0, '1, {what, ": CNT_SHORT after the reset"});

        // Jobs after the reset, on fresh rings
        defs.delete();
        defs.push_back(d);
        defs.push_back(polar);
        defs.push_back(shorts[(t+1)%shorts.size()]);
        ss_make(defs, insts);
        ss_post_wait(insts, {what, ", jobs after the reset"});
        foreach (insts[k]) begin
          if (!def_short(defs[k])) continue;
          if (ss_record(insts[k], word1, word2, word3))
            ss_check_word3(insts[k], int'(word1[`OGC_C1_STATUS]), word2, word3, {what, ", ", def_name[defs[k]], " after the reset"});
          else
            fail($sformatf("%s: no record of %s after the reset", what, def_name[defs[k]]));
        end
        axil_expect(`OGC_REG_CNT_SHORT, 2, '1, {what, ": CNT_SHORT after the jobs behind the reset"});
      end
    end
    for (int p = 0; p < SR_COUNT; p++) begin
      $display("[tb] short-code resets: %0d of %0d %s", hits[p], targets.size(), sr_name(p));
      check(hits[p] > 0, $sformatf("short-code resets: none landed %s", sr_name(p)));
    end
    print_summary("short-code resets");
    check_status_counters();
  endtask
