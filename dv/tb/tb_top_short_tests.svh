// Short-code tests of the top-level testbench

  // ---------------------------------------------------------------------
  // Port events of decode jobs
  // ---------------------------------------------------------------------

  // First and last LLR read address, last LLR beat and first payload write address of each instance. Read
  // data of one ID returns in order, so each beat belongs to the oldest open read of the rate-recovery ID.
  bit     track_short = 0;
  int     port_read_inst[$];
  longint port_first_read[int];
  longint port_last_read[int];
  longint port_last_beat[int];
  longint port_first_write[int];
  int     record_seq[int];
  int     records_taken = 0;

  always @(posedge clk) begin
    int inst;
    if (!rst_n) begin
      port_read_inst.delete();
    end else if (track_short) begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == `OGC_CLIENT_RREC && port_read_inst.size() > 0) begin
        if (port_read_inst[0] >= 0) port_last_beat[port_read_inst[0]] = cycle;
        if (m_axi_rlast) void'(port_read_inst.pop_front());
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == `OGC_CLIENT_RREC) begin
        inst = inst_of_buffer(longint'(m_axi_araddr), 0);
        port_read_inst.push_back(inst);
        if (inst >= 0) begin
          if (!port_first_read.exists(inst)) port_first_read[inst] = cycle;
          port_last_read[inst] = cycle;
        end
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == `OGC_CLIENT_RES) begin
        inst = inst_of_buffer(longint'(m_axi_awaddr), 1);
        if (inst >= 0 && !port_first_write.exists(inst)) port_first_write[inst] = cycle;
      end
    end
  end

  // Note the order in which records arrive
  function automatic void note_record(int inst);
    record_seq[inst] = records_taken++;
  endfunction

  function automatic bit inst_decided(int inst);
    return def_opcode(inst_def[inst]) == 1 && inst_status[inst] inside {ST_OK, ST_CRC_FAIL, ST_WRITE_ERR};
  endfunction

  // ---------------------------------------------------------------------
  // Order of short jobs among polar decodes
  // ---------------------------------------------------------------------

  // The input read of a short job follows those of the decodes taken before it, and on one ring the decodes
  // are taken in index order. Nothing fixes the order of reads, writes or records across rings, so those are
  // only counted.
  task automatic check_short_order(int first_inst);
    int ds;
    int dp;
    int ahead_same = 0;
    int ahead_other = 0;
    int record_first_other = 0;
    int pairs = 0;
    int overtake_case = 0;
    for (int s = first_inst; s < inst_def.size(); s++) begin
      ds = inst_def[s];
      if (!def_short(ds) || !inst_decided(s)) continue;
      check(port_first_read.exists(s) && port_first_write.exists(s),
            $sformatf("short job %s: no LLR read or no payload write seen at the port", def_name[ds]));
      if (!port_first_read.exists(s) || !port_first_write.exists(s)) continue;
      for (int p = first_inst; p < inst_def.size(); p++) begin
        dp = inst_def[p];
        if (p == s || !inst_decided(p) || !port_first_read.exists(p)) continue;
        if (inst_ring[p] == inst_ring[s] && inst_index[p] < inst_index[s]) begin
          pairs++;
          check(port_first_read[s] > port_last_read[p],
                $sformatf("short job %s (ring %0d index %0d) read its LLRs from cycle %0d, before the last LLR read of %s (index %0d) at cycle %0d",
                          def_name[ds], inst_ring[s], inst_index[s], port_first_read[s], def_name[dp], inst_index[p],
                          port_last_read[p]));
          if (!def_short(dp) && port_first_write.exists(p) && port_first_write[s] < port_first_write[p]) begin
            ahead_same++;
            if (def_name[dp] == "order_long_ahead") overtake_case++;
          end
        end else if (inst_ring[p] != inst_ring[s] && !def_short(dp) && port_first_read[p] < port_first_read[s]) begin
          if (port_first_write.exists(p) && port_first_write[s] < port_first_write[p]) ahead_other++;
          if (record_seq.exists(s) && record_seq.exists(p) && record_seq[s] < record_seq[p]) record_first_other++;
        end
      end
    end
    $display("[tb] short order: %0d pairs of a short job behind a decode of its ring, read order checked", pairs);
    $display("[tb] short order: a short job wrote its payload before an earlier polar decode of its ring %0d times, before one of another ring that read first %0d times, and its record came first %0d times",
             ahead_same, ahead_other, record_first_other);
    check(pairs > 0, "short order: no short job behind a decode on its ring");

    // The short job right behind the long polar decode reads 64 LLRs and decides in at most 300 cycles, while
    // the polar decode takes over 1,000 cycles after its own read, so the case of a short job finishing during
    // an earlier decode must have held
    check(overtake_case > 0,
          "short order: the short job behind order_long_ahead did not write its payload during that decode, so the case did not hold");
  endtask

  task automatic test_short_order();
    bit was_reset;
    int first_inst = inst_def.size();
    track_short = 1;
    reset_counts();
    queue_defs(0, def_name.size(), "file");
    $display("[tb] short order: %0d jobs posted with one doorbell per ring", expected_total);
    for (int r = 0; r < loop_4; r++) post_jobs(r, 256);
    run_jobs(0, was_reset);
    print_summary("short order");
    check_short_order(first_inst);
  endtask

  // ---------------------------------------------------------------------
  // Sustained load with short codes
  // ---------------------------------------------------------------------

  // The whole mix of one slot: encodes on ring 0, the polar decodes at MAX_L with the short jobs spread
  // between them on ring 1, searches on ring 2. The small build runs the decodes and short jobs only.
  task automatic test_load_whole();
    int dec[$];
    int enc[$];
    int srch[$];
    int short_defs[$];
    int inst;
    int placed = 0;
    bit was_reset;
    longint slot_start;
    int encodes = ENABLE_ENC ? 48 : 0;
    for (int d = 0; d < def_name.size(); d++) begin
      if (def_polar_at(d, MAX_L)) dec.push_back(d);
      if (def_opcode(d) == 2) enc.push_back(d);
      if (def_search(d) && ENABLE_ENC) srch.push_back(d);
      if (def_short(d) && def_status[d] == ST_OK) short_defs.push_back(d);
    end
    if (dec.size() == 0 || short_defs.size() == 0) abort_test("the load job file needs decodes at MAX_L and short-code jobs");
    if (ENABLE_ENC && (enc.size() == 0 || srch.size() != 3))
      abort_test($sformatf("the whole load mix needs DCI encodes and three search jobs, the files give %0d and %0d",
                           enc.size(), srch.size()));
    reset_counts();
    track_short = 1;
    for (int k = 0; k < encodes; k++) begin
      make_instance(enc[k%enc.size()], 0, inst);
      ring_todo[0].push_back(inst);
    end
    for (int k = 0; k < loop_24; k++) begin
      make_instance(dec[k%dec.size()], 1, inst);
      ring_todo[1].push_back(inst);
      while (placed < 64 * (k + 1) / 24) begin
        make_instance(short_defs[placed%short_defs.size()], 1, inst);
        ring_todo[1].push_back(inst);
        placed++;
      end
    end
    for (int k = 0; k < srch.size(); k++) begin
      make_instance(srch[k], 2, inst);
      ring_todo[2].push_back(inst);
    end
    expected_total = encodes + 24 + 64 + srch.size();
    slot_start = cycle;
    for (int r = 0; r < loop_4; r++) post_jobs(r, 256);
    run_jobs(0, was_reset);
    print_summary("load, whole mix");
    $display("[tb] load (whole mix): %0d decodes at L = %0d, %0d short-code jobs, %0d encodes, %0d search jobs: last completion %0d cycles after the slot start (slot 160000)",
             24, MAX_L, placed, encodes, srch.size(), last_done_cycle - slot_start);
    check(last_done_cycle - slot_start <= 160000,
          $sformatf("load (whole mix): last completion at %0d cycles, past the 160000-cycle slot",
                    last_done_cycle - slot_start));
  endtask

  // ---------------------------------------------------------------------
  // Short-code latency
  // ---------------------------------------------------------------------

  // CYCLES of each short job of a latency run (+short_latency), and the cycles from its last LLR beat at the
  // port to its payload write address. The decision comes before the write, so the second figure is at least
  // CYCLES.
  task automatic print_short_latency();
    int d;
    int a11 = 0;
    longint gap;
    for (int inst = 0; inst < inst_def.size(); inst++) begin
      d = inst_def[inst];
      if (!def_short(d) || inst_status[inst] != ST_OK) continue;
      if (!port_last_beat.exists(inst) || !port_first_write.exists(inst)) begin
        fail($sformatf("short job %s: no LLR beat or no payload write seen at the port", def_name[d]));
        continue;
      end
      gap = port_first_write[inst] - port_last_beat[inst];
      $display("[latency] short %s A %0d E %0d: CYCLES %0d, last LLR beat to payload write address %0d cycles",
               def_name[d], def_w2[d][10:0], def_w2[d][29:16], inst_cycles[inst], gap);
      check(gap >= inst_cycles[inst], $sformatf("short job %s: payload write %0d cycles after the last LLR beat, CYCLES %0d",
                                                def_name[d], gap, inst_cycles[inst]));
      if (def_w2[d][10:0] == 11) a11++;
    end
    check(a11 > 0, "latency: no short-code decode at A = 11 completed OK");
  endtask
