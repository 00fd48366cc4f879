  // ---------------------------------------------------------------------
  // Late abort of a combining accumulate
  // ---------------------------------------------------------------------

  localparam int LA_COUNT = 6;

  function automatic string la_name(int phase);
    case (phase)
      0: return "before the stored sums or the input are read";
      1: return "while the sums move and the job decodes";
      2: return "just before the payload write";
      3: return "while the payload write is open";
      4: return "after the payload write is answered, before the record";
      default: return "once the record is being written";
    endcase
  endfunction

  // Offsets of a list as ranges, such as "+10..+14, +20"
  function automatic string la_ranges(longint offsets[$]);
    string text = "";
    int k = 0;
    int j;
    while (k < offsets.size()) begin
      j = k;
      while (j + 1 < offsets.size() && offsets[j+1] == offsets[j] + 1) j++;
      text = {text, text.len() > 0 ? ", " : "", j > k ? $sformatf("+%0d..+%0d", offsets[k], offsets[j]) :
              $sformatf("+%0d", offsets[k])};
      k = j + 1;
    end
    return text.len() > 0 ? text : "none";
  endfunction

  // Step of the job file that gives the context after job d, checked to hold a valid context
  function automatic int la_kept_step(int d, int ctx, string what);
    int t = sw_ctx_step(d, ctx);
    if (t < 0 || !act_state[t][0])
      abort_test($sformatf("%s: the job file gives no valid context %0d after %s", what, ctx, def_name[d]));
    return t;
  endfunction

  // One job run alone, without abort, then its context against the job file
  task automatic la_plain_run(int d, int ctx, int step, string what);
    int defs[$];
    int answer;
    logic [31:0] state;
    defs.push_back(d);
    sw_run(defs, -1, 0, -1, what, answer);
    sq_check_records(what, 1);
    sw_ctx_expect(ctx, step, {what, ", context after the record"}, state);
  endtask

  // A first transmission and an accumulate that fail and keep their context, the accumulate aborted at a
  // sweep of offsets across the end of its decode, each run restoring the context with the first
  // transmission. The offsets are timed from the same accumulate run before the sweep.
  task automatic test_comb_abort();
    string variant = "plain";
    int after;
    int first;
    int acc;
    int third;
    int ctx;
    int first_step;
    int acc_step;
    int third_step;
    int follow;
    int follow_step;
    int step = 16;
    int fine = 4;
    int lead = 48;
    int tail = 24;
    int defs[$];
    int kept_defs[$];
    int answer;
    int inst;
    int phase;
    int errors_before;
    int runs = 0;
    int found = 0;
    int kept = 0;
    int freed = 0;
    int whole = 0;
    int phase_runs[LA_COUNT];
    int phase_found[LA_COUNT];
    longint phase_failed[LA_COUNT][$];
    longint failed_before_b[$];
    longint failed_after_b[$];
    longint cal[WH_COUNT][EV_COUNT];
    longint taken;
    longint touch;
    longint out_aw;
    longint out_b;
    longint rec_aw;
    longint rec_b;
    longint ends[$];
    longint window_lo[$];
    longint window_hi[$];
    longint offsets[$];
    longint start_cycle;
    logic [31:0] state;
    string run_name;
    string what;
    void'($value$plusargs("comb_late=%s", variant));
    void'($value$plusargs("sweep_step=%d", step));
    void'($value$plusargs("sweep_fine=%d", fine));
    void'($value$plusargs("sweep_before=%d", lead));
    void'($value$plusargs("sweep_after=%d", tail));
    what = variant == "seg" ? "late abort of a segmented accumulate" : "late abort of an accumulate";
    after = sw_find_def({"late_", variant, "_after"});
    first = sw_find_def({"late_", variant, "_first"});
    acc = sw_find_def({"late_", variant, "_acc"});
    third = sw_find_def({"late_", variant, "_third"});
    ctx = int'(def_w0[acc][`OGC_D0_COMB_CTX]);
    if (!ENABLE_COMB) begin
      check(def_status[acc] == ST_INVALID, $sformatf("%s: the accumulate must be INVALID in this build", what));
      return;
    end

    // Check the outcomes that the sweep is built on
    check(def_status[after] == ST_COMB_ERR, $sformatf("%s: %s must complete COMB_ERR on the empty context (job file gives %0d)",
                                                      what, def_name[after], def_status[after]));
    kept_defs.push_back(first);
    kept_defs.push_back(acc);
    kept_defs.push_back(third);
    foreach (kept_defs[k]) begin
      int d = kept_defs[k];
      check(def_status[d] == ST_CRC_FAIL, $sformatf("%s: %s must complete CRC_FAIL (job file gives %0d)", what,
                                                    def_name[d], def_status[d]));
      if (variant == "seg")
        check(def_crc[d] == 6, $sformatf("%s: %s must be segmented with only its second codeword passing (CRC flags %0d)",
                                         what, def_name[d], def_crc[d]));
    end
    first_step = la_kept_step(first, ctx, what);
    acc_step = la_kept_step(acc, ctx, what);
    third_step = la_kept_step(third, ctx, what);

    // Set fixed memory timing, fill the combining area and write COMB_TIMEOUT
    sw_setup();
    comb_guard_fill();
    comb_used[ctx] = 1;
    foreach (act_kind[t]) if (act_kind[t] == ACT_TIMEOUT) axil_write(`OGC_REG_COMB_TIMEOUT, act_arg[t]);
    start_cycle = cycle;

    // Run every job once in the order of the job file
    $display("[tb] %s: context %0d, jobs %s, %s, %s and %s", what, ctx, def_name[after], def_name[first],
             def_name[acc], def_name[third]);
    la_plain_run(after, ctx, -1, {what, ", accumulate on the empty context"});
    la_plain_run(first, ctx, first_step, {what, ", first transmission"});
    la_plain_run(acc, ctx, acc_step, {what, ", calibration"});
    cal = ev_cal;
    sw_print_calibration(what);
    la_plain_run(third, ctx, third_step, {what, ", accumulate on the sums of the calibration"});

    // Bound the phases by calibrated port events
    touch = cal[WH_IN_A][EV_FIRST_ADDR];
    if (cal[WH_CTX][EV_FIRST_ADDR] >= 0 && cal[WH_CTX][EV_FIRST_ADDR] < touch) touch = cal[WH_CTX][EV_FIRST_ADDR];
    out_aw = cal[WH_OUT_A][EV_FIRST_ADDR];
    out_b = cal[WH_OUT_A][EV_LAST_B];
    rec_aw = cal[WH_CQ][EV_FIRST_ADDR];
    rec_b = cal[WH_CQ][EV_LAST_B];
    check(cal[WH_CTX][EV_FIRST_ADDR] > 0 && cal[WH_CTX][EV_LAST_B] > 0,
          $sformatf("%s: the calibration saw no read and write of the stored sums", what));
    check(touch > 0 && out_aw > touch && out_b > out_aw && rec_aw > out_b && rec_b >= rec_aw,
          $sformatf("%s: calibrated events out of order: input or sums +%0d, payload AW +%0d and B +%0d, record AW +%0d and B +%0d",
                    what, touch, out_aw, out_b, rec_aw, rec_b));
    check(cal[WH_CTX][EV_LAST_B] < out_aw,
          $sformatf("%s: the spill of the stored sums was answered at +%0d, after the payload write started at +%0d",
                    what, cal[WH_CTX][EV_LAST_B], out_aw));
    if (touch <= 0 || out_aw <= touch || out_b <= out_aw || rec_aw <= out_b) return;
    $display("[tb] %s: input or sums first read at +%0d, payload AW at +%0d, its B at +%0d, record AW at +%0d, its B at +%0d",
             what, touch, out_aw, out_b, rec_aw, rec_b);
    ends.push_back(touch);
    ends.push_back(out_aw - lead);
    ends.push_back(out_aw);
    ends.push_back(out_b + 1);
    ends.push_back(rec_aw);
    window_lo.push_back(out_aw - lead);
    window_hi.push_back(rec_b + tail);
    sw_plan_offsets(rec_b + tail, step, fine, window_lo, window_hi, offsets);
    $display("[tb] %s: %0d aborts, every %0d cycles from +1 and every cycle from +%0d to +%0d", what,
             offsets.size(), step, out_aw - lead, rec_b + tail);

    for (int p = 0; p < LA_COUNT; p++) begin
      phase_runs[p] = 0;
      phase_found[p] = 0;
    end
    sw_drift_runs = 0;
    sw_drift_max = 0;
    foreach (offsets[i]) begin
      phase = sw_phase_of(offsets[i], ends);
      run_name = $sformatf("%s, abort at +%0d", what, offsets[i]);
      errors_before = errors;

      // Restore the context with the first transmission
      defs.delete();
      defs.push_back(first);
      sw_run(defs, -1, 0, -1, {run_name, ", first transmission"}, answer);
      sq_check_records({run_name, ", first transmission"}, 1);

      // Abort the accumulate at the offset, against the calibration
      ev_cal = cal;
      defs.delete();
      defs.push_back(acc);
      sw_run(defs, -1, 0, offsets[i], run_name, answer);
      inst = inst_def.size() - 1;
      taken = sw_abort_taken - sw_t0;
      sq_check_records(run_name, 1);
      runs++;
      phase_runs[phase]++;

      // Expect not found once the record's write has started
      if (offsets[i] >= rec_aw)
        check(answer == 3, $sformatf("%s: found, but the record's write had started at +%0d", run_name, rec_aw));

      // Expect a touched context freed by ABORTED, an untouched one as it was
      if (answer == 2) begin
        found++;
        phase_found[phase]++;
        if (offsets[i] > out_aw) begin
          check(ss_output_state(inst) inside {1, 2},
                $sformatf("%s: the payload write had started at +%0d, but the output is not whole", run_name, out_aw));
          whole++;
        end
        if (inst_early.exists(inst)) begin
          sw_ctx_expect(ctx, first_step, {run_name, ", found before its descriptor was read"}, state);
          kept++;
        end else if (offsets[i] >= touch) begin
          sw_ctx_expect(ctx, -1, {run_name, ", ABORTED after the sums or the input were read"}, state);
          freed++;
        end else begin
          axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx), state);
          sw_ctx_expect(ctx, state[0] ? first_step : -1, {run_name, ", found before the context was touched"}, state);
          if (state[0]) kept++;
          else freed++;
        end
      end else begin
        sw_ctx_expect(ctx, acc_step, {run_name, ", not found, completed CRC_FAIL"}, state);
      end
      $display("[tb] %s (%s), ABORT_REQ taken at +%0d: %s, status %0d, COMB_CTX_STATE %0d 0x%08h", run_name,
               la_name(phase), taken, answer == 2 ? "found" : "not found", inst_status[inst], ctx,
               state);

      // Post the job that the context now allows. An invalid context must give COMB_ERR, and a kept one
      // must combine with the sums that the model holds for its count.
      if (!state[0]) begin
        follow = after;
        follow_step = -1;
      end else if (state[15:12] == 4'd1) begin
        follow = acc;
        follow_step = acc_step;
      end else begin
        follow = third;
        follow_step = third_step;
      end
      defs.delete();
      defs.push_back(follow);
      sw_run(defs, -1, 0, -1, {run_name, ", then ", def_name[follow]}, answer);
      sq_check_records({run_name, ", then ", def_name[follow]}, 1);
      sw_ctx_expect(ctx, follow_step, {run_name, ", after ", def_name[follow]}, state);
      if (errors != errors_before) begin
        phase_failed[phase].push_back(offsets[i]);
        if (taken > out_b) failed_after_b.push_back(offsets[i]);
        else failed_before_b.push_back(offsets[i]);
      end
      if (runs % 50 == 0) $display("[tb] %s: %0d of %0d aborts done, %0d found", what, runs, offsets.size(), found);
    end

    // Report by phase
    for (int p = 0; p < LA_COUNT; p++)
      $display("[tb] %s: %0d aborts %s, %0d found, failing at %s", what, phase_runs[p], la_name(p), phase_found[p],
               la_ranges(phase_failed[p]));
    $display("[tb] %s: failing with ABORT_REQ taken up to the payload write's response at +%0d: %s", what, out_b,
             la_ranges(failed_before_b));
    $display("[tb] %s: failing with ABORT_REQ taken after it: %s", what, la_ranges(failed_after_b));
    $display("[tb] %s: found aborts kept the context %0d times and freed it %0d times, %0d left the whole output",
             what, kept, freed, whole);
    for (int p = 1; p <= 3; p++) check(phase_found[p] > 0, $sformatf("%s: no abort found %s", what, la_name(p)));
    check(phase_runs[5] > 0, $sformatf("%s: no abort offered once the record was being written", what));
    sw_check_drift(what, 0);
    comb_guard_check(what);
    $display("[tb] %s: %0d aborts in %0d cycles", what, runs, cycle - start_cycle);
    print_summary({"sweep of the ", what});
    check_status_counters();
  endtask
