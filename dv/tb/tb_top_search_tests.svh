  // Search job tests

  int search_runs = 0;

  // Queue one instance of a definition on a ring, with an optional planned error
  localparam int PLAN_NONE = 0;
  localparam int PLAN_READ = 1;
  localparam int PLAN_WRITE = 2;

  task automatic search_instance(int d, int ring, int plan, int which, output int inst);
    make_instance(d, ring, inst);
    if (plan == PLAN_READ) plan_search_read(inst, which);
    else if (plan == PLAN_WRITE) plan_search_write(inst, which);
    ring_todo[ring].push_back(inst);
    expected_total++;
  endtask

  // Run one definition alone and return its instance
  task automatic search_alone(int d, int plan, int which, output int inst);
    bit was_reset;
    reset_counts();
    search_instance(d, 0, plan, which, inst);
    run_jobs(0, was_reset);
    search_runs++;
  endtask

  function automatic bit search_ok(int d);
    return def_search(d) && def_status[d] == ST_OK && def_entries[d].len() == def_nent(d);
  endfunction

  // Search descriptors that a build without the encoder must reject whole, with entries to arm errors on
  localparam int SEARCH_ENTRIES_MAX = 14;

  function automatic bit search_rejected(int d);
    return def_search(d) && def_status[d] == ST_INVALID && def_nent(d) >= 1 && def_nent(d) <= SEARCH_ENTRIES_MAX;
  endfunction

  // Without the search: arm an error on the LLRs of each entry, then on each record slot, of every list.
  // The job reads and writes nothing, so it completes INVALID and no error is ever answered.
  task automatic test_search_errors_absent();
    int inst;
    int lists = 0;
    bit was_reset;
    for (int d = 0; d < def_name.size(); d++) begin
      if (!search_rejected(d)) continue;
      lists++;
      for (int n = 0; n < def_nent(d); n++) begin
        for (int is_write = 0; is_write < loop_2; is_write++) begin
          $display("[tb] %s: %s error armed on %s %0d of %0d, expecting INVALID", def_name[d],
                   is_write ? "write" : "read", is_write ? "record" : "entry", n, def_nent(d));
          reset_counts();
          search_instance(d, 0, PLAN_NONE, 0, inst);
          if (is_write)
            add_error_range(inst_out_addr[inst] + `OGC_SRCH_REC_BYTES * n,
                            inst_out_addr[inst] + `OGC_SRCH_REC_BYTES * (n + 1) - 1, 1, `OGC_RESP_SLVERR, inst);
          else
            add_error_range(inst_in_addr[inst] + entry_first(d, n),
                            inst_in_addr[inst] + entry_first(d, n) + entry_bytes(d, n) - 1, 0, `OGC_RESP_SLVERR,
                            inst);
          run_jobs(0, was_reset);
          drop_errors(inst);
          search_runs++;
          check(inst_status[inst] == ST_INVALID, $sformatf("%s: status %0d with an error armed, expected INVALID",
                                                           def_name[d], inst_status[inst]));
        end
      end
    end
    if (lists == 0) abort_test("search_errors: no search list that this build rejects in the job file");
    check(read_err_bursts == 0 && write_err_bursts == 0,
          $sformatf("%0d read and %0d write bursts met an armed error, expected none", read_err_bursts,
                    write_err_bursts));
    $display("[tb] search errors without the search: %0d lists, %0d runs", lists, search_runs);
  endtask

  // A read error on each entry of every short list, then a write error on each hit record
  task automatic test_search_errors();
    int inst;
    int lists = 0;
    if (ENABLE_ENC == 0) begin
      test_search_errors_absent();
      return;
    end
    for (int d = 0; d < def_name.size(); d++) begin
      if (!search_ok(d)) continue;
      lists++;
      for (int n = 0; n < def_nent(d); n++) begin
        $display("[tb] %s: read error on entry %0d of %0d (%0d hits before it)", def_name[d], n, def_nent(d),
                 entries_with(d, n, "h"));
        search_alone(d, PLAN_READ, n, inst);
        check(inst_status[inst] == ST_READ_ERR, $sformatf("%s: read error on entry %0d completed with status %0d",
                                                          def_name[d], n, inst_status[inst]));
      end
      for (int h = 0; h < def_out_len[d] / `OGC_SRCH_REC_BYTES; h++) begin
        $display("[tb] %s: write error on record %0d of %0d", def_name[d], h, def_out_len[d] / `OGC_SRCH_REC_BYTES);
        search_alone(d, PLAN_WRITE, h, inst);
      end
    end
    if (lists == 0) abort_test("search_errors: no search job that completes OK in the job file");
    $display("[tb] search errors: %0d lists, %0d runs", lists, search_runs);
  endtask

  // Abort a search at points spread over its run, after a run that measures it
  int search_sweep_points = 24;

  task automatic test_search_abort();
    int inst;
    int status;
    bit was_reset;
    longint length;
    longint step;
    longint start;
    int lists = 0;
    int found = 0;
    int late = 0;
    void'($value$plusargs("sweep_points=%d", search_sweep_points));
    for (int d = 0; d < def_name.size(); d++) begin
      // Without the search every list completes INVALID, and an abort that finds it gives ABORTED with nothing
      if (ENABLE_ENC == 0 ? !search_rejected(d) : (!search_ok(d) || def_out_len[d] == 0)) continue;
      lists++;
      search_alone(d, PLAN_NONE, 0, inst);
      length = inst_done_cycle[inst] - inst_post_cycle[inst];
      step = length / search_sweep_points > 0 ? length / search_sweep_points : 1;
      $display("[tb] %s: %0d cycles from post to record, aborts every %0d cycles", def_name[d], length, step);
      for (longint at = 0; at <= length + step; at += step) begin
        reset_counts();
        search_instance(d, 0, PLAN_NONE, 0, inst);
        post_jobs(0, 1);
        start = cycle;
        while (cycle < start + at) @(posedge clk);
        abort_job(inst, status);
        if (status == 2) found++;
        else late++;
        run_jobs(0, was_reset);
        $display("[tb] %s aborted %0d cycles after its post: status %0d, word 3 HITS %0d", def_name[d], at,
                 inst_status[inst], srch_last_hits);
      end
    end
    if (lists == 0)
      abort_test(ENABLE_ENC == 0 ? "search_abort: no search list that this build rejects in the job file" :
                                   "search_abort: no search job with hits in the job file");
    check(found > 0 && late > 0, $sformatf("search abort sweep: %0d aborts found the job and %0d came too late, expected some of each",
                                           found, late));
    $display("[tb] search abort sweep: %0d lists, %0d aborts found the job, %0d came after it", lists, found, late);
  endtask

  // Loopback through the block's own encoder: each encode job runs alone, its output bits become LLRs of
  // magnitude 100 in the CORESET buffer of the search job, and the search runs on them
  localparam int LOOP_LLR = 100;

  function automatic int def_by_name(string name);
    for (int d = 0; d < def_name.size(); d++) if (def_name[d] == name) return d;
    return -1;
  endfunction

  task automatic test_search_loop();
    string names[$];
    int ccefirst[$];
    string word;
    int value;
    int pos;
    int e;
    int inst;
    int enc_inst[$];
    int searches = 0;
    bit was_reset;
    byte unsigned bit_byte;
    longint at;
    for (int d = 0; d < def_name.size(); d++) begin
      if (!def_search(d) || def_loop[d].len() == 0) continue;
      names.delete();
      ccefirst.delete();
      enc_inst.delete();
      split_names(def_loop[d], names);
      if (names.size() % 2 != 0) abort_test($sformatf("%s: bad loop_from list", def_name[d]));

      // Run each encode alone, which checks its output against the model
      for (int k = 0; k < names.size(); k += 2) begin
        e = def_by_name(names[k]);
        if (e < 0 || def_opcode(e) != 2) abort_test($sformatf("%s: loop_from names no DCI encode %s", def_name[d],
                                                              names[k]));
        search_alone(e, PLAN_NONE, 0, inst);
        check(inst_status[inst] == ST_OK, $sformatf("%s: loopback encode %s completed with status %0d",
                                                    def_name[d], names[k], inst_status[inst]));
        enc_inst.push_back(inst);
        void'($sscanf(names[k+1], "%d", value));
        ccefirst.push_back(value);
      end

      // Place the encoder's bits as LLRs and search
      reset_counts();
      search_instance(d, 0, PLAN_NONE, 0, inst);
      for (int k = 0; k < enc_inst.size(); k++) begin
        e = inst_def[enc_inst[k]];
        for (int b = 0; b < int'(def_w2[e][29:16]); b++) begin
          bit_byte = u_mem.read_byte(inst_out_addr[enc_inst[k]] + b / 8);
          at = inst_in_addr[inst] + `OGC_SRCH_CCE_LLRS * ccefirst[k] + b;
          u_mem.write_byte(at, bit_byte[b%8] ? 8'(-LOOP_LLR) : 8'(LOOP_LLR));
        end
      end
      run_jobs(0, was_reset);
      searches++;
      $display("[tb] loopback %s: %0d encodes, word 3 HITS %0d", def_name[d], enc_inst.size(), srch_last_hits);
    end
    if (searches == 0) abort_test("search_loop: no search job with loop_from lines for this build");
  endtask

  // CYCLES of each search run alone: one entry, and the mean over the entries of a list
  task automatic test_search_cycles();
    logic [31:0] last;
    int inst;
    int runs = 0;
    string line;
    for (int d = 0; d < def_name.size(); d++) begin
      if (!search_ok(d)) continue;
      search_alone(d, PLAN_NONE, 0, inst);
      check(inst_status[inst] == ST_OK, $sformatf("%s: status %0d", def_name[d], inst_status[inst]));

      // LAST_DEC_CYCLES holds the cycles of the last entry, all of CYCLES when there is one entry
      axil_read(`OGC_REG_LAST_DEC_CYC, last);
      if (def_nent(d) == 1)
        check(last == inst_cycles[inst], $sformatf("%s: LAST_DEC_CYCLES %0d, CYCLES %0d of its one entry", def_name[d],
                                                   last, inst_cycles[inst]));
      else
        check(last != 0 && last < inst_cycles[inst], $sformatf("%s: LAST_DEC_CYCLES %0d, CYCLES %0d of %0d entries",
                                                              def_name[d], last, inst_cycles[inst], def_nent(d)));
      line = $sformatf("[tb] search cycles: %s L %0d FULL %0d LEAF %0d entries %0d hits %0d early %0d CYCLES %0d",
                       pad_name(def_name[d], 18), 1 << def_w0[d][5:4], def_w0[d][`OGC_D0_FULL], def_w0[d][7],
                       def_nent(d), entries_with(d, def_nent(d), "h"), entries_with(d, def_nent(d), "e"),
                       inst_cycles[inst]);
      $display("%s mean per entry %0.1f", line, real'(inst_cycles[inst]) / def_nent(d));
      runs++;
    end
    if (runs == 0) abort_test("search_cycles: no search job that completes OK in the job file");
  endtask

  // Early stops in the cycle of a metric step: each search list runs alone, completes as the model says, and
  // the node checker counts the rate-0 steps and single steps that fall in the cycle of an early stop. The
  // lists are chosen so that, with the memory timing of this test, every one of them meets at least once.
  task automatic test_search_stop_step();
    int inst;
    int steps_before;
    int met;
    int lists = 0;
    int total = 0;
    if (ENABLE_ENC == 0) abort_test("search_stop_step: this build has no search");
`ifdef OGC_NODE_CHECKERS
    for (int d = 0; d < def_name.size(); d++) begin
      if (!search_ok(d)) continue;
      lists++;
      steps_before = u_dut.u_dec.u_cover_node.stop_steps;
      search_alone(d, PLAN_NONE, 0, inst);
      met = u_dut.u_dec.u_cover_node.stop_steps - steps_before;
      total += met;
      check(inst_status[inst] == ST_OK, $sformatf("%s: status %0d", def_name[d], inst_status[inst]));
      check(met > 0, $sformatf("%s: no rate-0 step or single step fell in the cycle of an early stop",
                               def_name[d]));
      $display("[tb] %s: L %0d, %0d entries, %0d early, %0d steps in the cycle of an early stop", def_name[d],
               1 << def_w0[d][5:4], def_nent(d), entries_with(d, def_nent(d), "e"), met);
    end
    if (lists == 0) abort_test("search_stop_step: no search job that completes OK in the job file");
    $display("[tb] search stop-step: %0d lists, %0d steps in the cycle of an early stop", lists, total);
`else
    abort_test("search_stop_step: the node checkers are not compiled in");
`endif
  endtask
