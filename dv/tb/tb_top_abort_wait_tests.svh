// Aborts of jobs that wait behind a busy engine

  // ---------------------------------------------------------------------
  // Port events of the jobs of one case
  // ---------------------------------------------------------------------

  bit     wt_on = 0;
  int     wt_insts[$];
  longint wt_desc_done[int];
  longint wt_in_first[int];
  longint wt_in_done[int];
  longint wt_out_first[int];
  int     wt_in_beats[int];
  int     wt_read_inst[16][$];
  longint wt_desc_addr[$];
  int     wt_desc_len[$];

  // Job whose abort the case makes, and the bursts that touch its buffers
  int     wt_target = -1;
  longint wt_found = -1;
  int     wt_early_bursts = 0;
  int     wt_late_bursts = 0;
  longint wt_first_late = -1;
  string  wt_case_name = "";

  function automatic bit wt_meets(longint addr, int len, longint lo, longint bytes);
    longint hi = addr + 16 * (len + 1);
    return bytes > 0 && addr < lo + bytes && hi > (lo & ~64'hF);
  endfunction

  // Instance of the case whose input or output a burst meets, or -1
  function automatic int wt_owner(longint addr, int len, bit output_side);
    int inst;
    foreach (wt_insts[k]) begin
      inst = wt_insts[k];
      if (output_side && wt_meets(addr, len, inst_out_addr[inst], inst_out_span[inst])) return inst;
      if (!output_side && wt_meets(addr, len, inst_in_addr[inst], def_in_len[inst_def[inst]])) return inst;
    end
    return -1;
  endfunction

  // Beats that cover an input buffer
  function automatic int wt_beats_needed(int inst);
    longint lo = inst_in_addr[inst] & ~64'hF;
    longint hi = (inst_in_addr[inst] + def_in_len[inst_def[inst]] + 15) & ~64'hF;
    return int'((hi - lo) / 16);
  endfunction

  // Mark the descriptors of a finished descriptor read
  function automatic void wt_desc_answered(longint addr, int len);
    int index;
    int inst;
    for (int r = 0; r < loop_4; r++) begin
      if (fetch_area_hi[r] <= fetch_area_lo[r]) continue;
      for (longint a = addr; a < addr + 16 * (len + 1); a += 64) begin
        if (a < fetch_area_lo[r] || a >= fetch_area_hi[r]) continue;
        index = int'((a - fetch_area_lo[r]) / 64);
        inst = slot_inst[r][index];
        if (inst >= 0 && inst < inst_def.size() && inst_index[inst] == index && inst_ring[inst] == r &&
            !wt_desc_done.exists(inst))
          wt_desc_done[inst] = cycle;
      end
    end
  endfunction

  // Bursts that meet the buffers of the aborted job, kept until the found answer is known
  longint wt_burst_cycle[$];
  string  wt_burst_text[$];

  function automatic void wt_judge(longint at, string text);
    if (at <= wt_found) begin
      wt_early_bursts++;
      $display("[tb] %s: before the found answer, %s", wt_case_name, text);
      return;
    end
    wt_late_bursts++;
    if (wt_first_late < 0) wt_first_late = at;
    fail($sformatf("%s: %s, %0d cycles after its abort was reported found at cycle %0d while it waited", wt_case_name,
                   text, at - wt_found, wt_found));
  endfunction

  function automatic void wt_target_burst(string kind, int id, longint addr, int len);
    bit meets_in;
    bit meets_out;
    string text;
    if (wt_target < 0) return;
    meets_in = wt_meets(addr, len, inst_in_addr[wt_target], def_in_len[inst_def[wt_target]]);
    meets_out = wt_meets(addr, len, inst_out_addr[wt_target], inst_out_span[wt_target]);
    if (!meets_in && !meets_out) return;
    text = $sformatf("%s burst id %0d at 0x%0h, %0d beats, @%0d touches the %s of %s (ring %0d index %0d)", kind, id,
                     addr, len + 1, cycle, meets_in ? "input" : "output", def_name[inst_def[wt_target]],
                     inst_ring[wt_target], inst_index[wt_target]);
    if (wt_found >= 0) wt_judge(cycle, text);
    else begin
      wt_burst_cycle.push_back(cycle);
      wt_burst_text.push_back(text);
    end
  endfunction

  // Judge the bursts seen before the found answer was known
  function automatic void wt_set_found(longint found);
    wt_found = found;
    foreach (wt_burst_cycle[k]) wt_judge(wt_burst_cycle[k], wt_burst_text[k]);
    wt_burst_cycle.delete();
    wt_burst_text.delete();
  endfunction

  always @(posedge clk) begin
    int inst;
    if (!rst_n) begin
      for (int i = 0; i < loop_16; i++) wt_read_inst[i].delete();
      wt_desc_addr.delete();
      wt_desc_len.delete();
    end else if (wt_on) begin
      // Read data of one ID returns in order. An input is read once its last beat has arrived.
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rid == `OGC_CLIENT_JOBQ && m_axi_rlast && wt_desc_addr.size() > 0) begin
          wt_desc_answered(wt_desc_addr.pop_front(), wt_desc_len.pop_front());
        end else if (m_axi_rid != `OGC_CLIENT_JOBQ && wt_read_inst[m_axi_rid].size() > 0) begin
          inst = wt_read_inst[m_axi_rid][0];
          if (m_axi_rlast) void'(wt_read_inst[m_axi_rid].pop_front());
          if (inst >= 0) begin
            wt_in_beats[inst] = wt_in_beats.exists(inst) ? wt_in_beats[inst] + 1 : 1;
            if (wt_in_beats[inst] == wt_beats_needed(inst)) wt_in_done[inst] = cycle;
          end
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arid == `OGC_CLIENT_JOBQ) begin
          wt_desc_addr.push_back(longint'(m_axi_araddr));
          wt_desc_len.push_back(int'(m_axi_arlen));
        end else begin
          inst = wt_owner(longint'(m_axi_araddr), int'(m_axi_arlen), 1'b0);
          wt_read_inst[m_axi_arid].push_back(inst);
          if (inst >= 0 && !wt_in_first.exists(inst)) wt_in_first[inst] = cycle;
        end
        wt_target_burst("read", int'(m_axi_arid), longint'(m_axi_araddr), int'(m_axi_arlen));
      end
      if (m_axi_awvalid && m_axi_awready) begin
        inst = wt_owner(longint'(m_axi_awaddr), int'(m_axi_awlen), 1'b1);
        if (inst >= 0 && !wt_out_first.exists(inst)) wt_out_first[inst] = cycle;
        wt_target_burst("write", int'(m_axi_awid), longint'(m_axi_awaddr), int'(m_axi_awlen));
      end
    end
  end

  // ---------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------

  // Cycle of an event by the given cycle, or -1 when it had not happened
  function automatic longint wt_by(longint at[int], int inst, longint limit);
    if (!at.exists(inst) || at[inst] > limit) return -1;
    return at[inst];
  endfunction

  function automatic string wt_when(longint at[int], int inst, longint origin);
    if (!at.exists(inst)) return "never";
    return $sformatf("+%0d", at[inst] - origin);
  endfunction

  // Fresh block and rings for the next case
  task automatic wt_restart();
    assert_reset(4);
    retire_all();
    for (int s = 0; s < loop_8; s++) status_count[s] = 0;
    monitor_on = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    setup_all(6, 3);
    reset_counts();
  endtask

  // Abort ring 1 index 0 with no register delay and return the cycle in which the found answer was read
  task automatic wt_abort(int inst, output int answer, output longint found);
    logic [31:0] data;
    int polls = 0;
    axil_no_delay = 1;
    axil_write(`OGC_REG_ABORT_REQ, {22'd0, 2'(inst_ring[inst]), 8'(inst_index[inst])});
    do begin
      axil_read(`OGC_REG_ABORT_STATUS, data);
      if (++polls > 2000) abort_test($sformatf("%s: the abort never finished", wt_case_name));
    end while (data[1:0] < 2);
    axil_no_delay = 0;
    answer = int'(data[1:0]);
    found = last_read_taken;
    note_abort_answer(inst, answer);
  endtask

  // Whether the abort may be written: the target's descriptor has been answered, and the job on ring 0
  // that it waits behind has reached the point that the trigger names
  task automatic wt_ready(string trigger, int ahead, output bit ready);
    logic [31:0] data;
    ready = wt_desc_done.exists(wt_target) && cycle > wt_desc_done[wt_target] + 16;
    case (trigger)
      "payload_read": ready = ready && wt_in_done.exists(ahead);
      "input_read": ready = ready && wt_in_first.exists(ahead);
      default: begin
        if (!ready) return;
        axil_read(`OGC_REG_LAST_DEC_CYC, data);
        ready = data != 0;
      end
    endcase
  endtask

  // One case: jobs on the four rings, ring 1 index 0 aborted while the engine of its kind is busy with
  // ring 0. The trigger sets when the abort is written:
  //   payload_read  the first encode on ring 0 has read its payload
  //   input_read    the last decode on ring 0 has begun its input read
  //   verdict       LAST_DEC_CYCLES shows the first verdict, so the last decode on ring 0 has a channel slot
  task automatic wt_case(string what, string trigger, string rings[4]);
    string names[$];
    int ring0[$];
    int inst;
    int ahead;
    int answer;
    int bad;
    int other_bad;
    longint t0;
    longint found;
    longint limit;
    logic [31:0] data;
    logic [31:0] short_before;
    bit decode = trigger != "payload_read";
    bit ready;
    string late;

    wt_case_name = what;
    $display("[tb] %s: ring 0 %s, ring 1 %s, ring 2 %s, ring 3 %s", what, rings[0], rings[1],
             rings[2] == "" ? "empty" : rings[2], rings[3] == "" ? "empty" : rings[3]);
    wt_insts.delete();
    wt_desc_done.delete();
    wt_in_first.delete();
    wt_in_done.delete();
    wt_out_first.delete();
    wt_in_beats.delete();
    wt_burst_cycle.delete();
    wt_burst_text.delete();
    wt_target = -1;
    wt_found = -1;
    wt_early_bursts = 0;
    wt_late_bursts = 0;
    wt_first_late = -1;

    // Place the jobs
    for (int r = 0; r < loop_4; r++) begin
      split_names(rings[r], names);
      foreach (names[k]) begin
        make_instance(sw_find_def(names[k]), r, inst);
        check(def_status[inst_def[inst]] == ST_OK, $sformatf("%s: %s must complete OK in this build", what,
                                                             names[k]));
        ring_todo[r].push_back(inst);
        expected_total++;
        wt_insts.push_back(inst);
        if (r == 0) ring0.push_back(inst);
        if (r == 1 && k == 0) wt_target = inst;
      end
    end
    if (ring0.size() == 0 || wt_target < 0) abort_test($sformatf("%s: the case needs jobs on rings 0 and 1", what));
    ahead = decode ? ring0[ring0.size()-1] : ring0[0];
    axil_read(`OGC_REG_CNT_SHORT, short_before);

    // Post ring 0 first and wait for the trigger
    wt_on = 1;
    for (int r = 0; r < loop_4; r++) post_jobs(r, 8);
    t0 = cycle;
    ready = 0;
    while (!ready && cycle - t0 < 40000) begin
      @(posedge clk);
      wt_ready(trigger, ahead, ready);
    end

    if (!ready) begin
      fail($sformatf("%s: construction did not hold, %0d cycles after the doorbells the target's descriptor read ended %s and %s began its input read %s and ended it %s",
                     what, cycle - t0, wt_when(wt_desc_done, wt_target, t0), def_name[inst_def[ahead]],
                     wt_when(wt_in_first, ahead, t0), wt_when(wt_in_done, ahead, t0)));
    end else begin
      wt_abort(wt_target, answer, found);
      if (answer == 2) wt_set_found(found);
      $display("[tb] %s: abort of ring 1 index 0 taken at +%0d, %s read at +%0d", what, sw_abort_taken - t0,
               answer == 2 ? "found" : "not found", found - t0);

      // The target waits in the block: its descriptor is in, and no burst has met its buffers
      check(answer == 2, $sformatf("%s: construction did not hold, the abort of %s was not found", what,
                                   def_name[inst_def[wt_target]]));
      check(wt_by(wt_desc_done, wt_target, sw_abort_taken) >= 0,
            $sformatf("%s: construction did not hold, the target's descriptor read had not ended when the abort was taken",
                      what));
      check(wt_by(wt_in_first, wt_target, found) < 0 && wt_early_bursts == 0,
            $sformatf("%s: construction did not hold, %0d bursts met the target's buffers before the found answer, first input read %s",
                      what, wt_early_bursts, wt_when(wt_in_first, wt_target, t0)));

      // The engine holds the first job of ring 0, whose output write has not begun
      check(wt_by(wt_in_first, ring0[0], found) >= 0 && wt_by(wt_out_first, ring0[0], found) < 0,
            $sformatf("%s: construction did not hold, %s began its input read at %s and its output write at %s, found at +%0d",
                      what, def_name[inst_def[ring0[0]]], wt_when(wt_in_first, ring0[0], t0),
                      wt_when(wt_out_first, ring0[0], t0), found - t0));

      // A short-code decode reads its input after the decodes taken before it, and the last decode on
      // ring 0 is taken first, so the target cannot have begun while that input read is open
      if (decode)
        check(wt_by(wt_in_done, ahead, found) < 0,
              $sformatf("%s: construction did not hold, %s ended its input read at %s, before the found answer at +%0d",
                        what, def_name[inst_def[ahead]], wt_when(wt_in_done, ahead, t0), found - t0));
    end

    // Collect every record, then nothing more
    sw_wait_done(what);
    limit = cycle + 2000;
    while (cycle < limit) @(posedge clk);
    axil_read(`OGC_REG_CQ_PROD, data);
    check(int'(data) == cq_seen, $sformatf("%s: CQ_PROD %0d 2000 cycles after the last record, expected %0d", what,
                                           data, cq_seen));
    wt_on = 0;

    // Record, output and engine time of the aborted job
    late = wt_first_late < 0 ? "none" : $sformatf("first at +%0d", wt_first_late - t0);
    $display("[tb] %s: from the doorbells, target descriptor in by %s, input of ring 0 index %0d %s to %s, output write of ring 0 index 0 at %s, found at +%0d, target input read %s, bursts on the target after found %0d (%s)",
             what, wt_when(wt_desc_done, wt_target, t0), inst_index[ahead], wt_when(wt_in_first, ahead, t0),
             wt_when(wt_in_done, ahead, t0), wt_when(wt_out_first, ring0[0], t0),
             wt_found < 0 ? -1 : wt_found - t0, wt_when(wt_in_first, wt_target, t0), wt_late_bursts, late);
    check(wt_late_bursts == 0, $sformatf("%s: %0d bursts met the buffers of %s after its abort was reported found", what,
                                         wt_late_bursts, def_name[inst_def[wt_target]]));
    check(inst_state[wt_target] == STATE_DONE && inst_status[wt_target] == ST_ABORTED,
          $sformatf("%s: %s completed with status %0d, expected ABORTED", what, def_name[inst_def[wt_target]],
                    inst_status[wt_target]));
    check(inst_cycles[wt_target] == 0, $sformatf("%s: the ABORTED record of %s carries CYCLES %0d, expected 0", what,
                                                 def_name[inst_def[wt_target]], inst_cycles[wt_target]));
    bad = 0;
    for (int b = 0; b < inst_guard_len[wt_target]; b++)
      if (u_mem.read_byte(inst_guard_lo[wt_target] + b) != guard_pool[inst_guard_off[wt_target]+b]) bad++;
    check(bad == 0, $sformatf("%s: %0d bytes in or around the output of %s changed, expected it unchanged", what,
                              bad, def_name[inst_def[wt_target]]));
    if (decode) begin
      axil_read(`OGC_REG_CNT_SHORT, data);
      check(data - short_before == short_seen,
            $sformatf("%s: CNT_SHORT rose by %0d and the records show %0d decisions, so the aborted job was decided",
                      what, data - short_before, short_seen));
    end

    // Every other job as the model gives it
    other_bad = 0;
    foreach (wt_insts[k]) begin
      inst = wt_insts[k];
      if (inst == wt_target) continue;
      if (inst_state[inst] != STATE_DONE || inst_status[inst] != def_status[inst_def[inst]]) other_bad++;
    end
    check(other_bad == 0, $sformatf("%s: %0d of the other jobs did not complete as the model gives them", what,
                                    other_bad));
    print_summary(what);
    check_status_counters();
    wt_target = -1;
  endtask

  // Broadcast and DCI encodes behind a long encode, and a short-code decode behind one or three polar
  // decodes, each case from a reset
  task automatic test_abort_wait();
    string rings[4];
    string polar = "abort_wait_polar_long";
    int cases = 0;
    configure_memory(mem_latency, mem_stall, mem_reorder);
    if (ENABLE_ENC) begin
      rings = '{"abort_wait_enc_long", "abort_wait_bch abort_wait_bch_next", "abort_wait_dci_ring2",
                "abort_wait_bch_ring3"};
      wt_restart();
      wt_case("broadcast encode behind a long encode", "payload_read", rings);
      cases++;
      rings[1] = "abort_wait_dci abort_wait_bch_next";
      wt_restart();
      wt_case("DCI encode behind a long encode", "payload_read", rings);
      cases++;
    end
    rings = '{polar, "abort_wait_short abort_wait_short_next", "abort_wait_short_next", ""};
    wt_restart();
    wt_case("short-code decode behind a polar decode reading its input", "input_read", rings);
    cases++;
    rings[0] = {polar, " ", polar, " ", polar};
    wt_restart();
    wt_case("short-code decode behind a third polar decode given a slot", "verdict", rings);
    cases++;
    wt_restart();
    wt_case("short-code decode behind a third polar decode reading its input", "input_read", rings);
    cases++;
    $display("[tb] aborts of waiting jobs: %0d cases", cases);
  endtask
