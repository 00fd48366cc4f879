// Prune unit testbench

`include "ogc_defines.vh"

module tb_prune #(
    parameter MAX_L = 8
);

  localparam PM_W = `OGC_PM_W;
  localparam LLR_W = `OGC_LLR_W;
  localparam SLOT_W = $clog2(MAX_L);
  localparam PM_MAX = `OGC_PM_MAX;
  localparam LOG2_MAX_L = $clog2(MAX_L);
  localparam CYCLE_LIMIT = 2000000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #2 clk = !clk;

  // DUT ports
  logic                    init = 1'b0;
  logic [             1:0] log2l = 2'd0;
  logic                    leaf_valid = 1'b0;
  logic [             1:0] leaf_kind = 2'd0;
  logic [ LLR_W*MAX_L-1:0] leaf_llr = '0;
  logic [       MAX_L-1:0] leaf_pcbit = '0;
  wire  [  PM_W*MAX_L-1:0] pm;
  wire  [       MAX_L-1:0] live;
  wire                     info_done;
  wire  [SLOT_W*MAX_L-1:0] info_parent;
  wire  [       MAX_L-1:0] info_bit;
  wire  [       MAX_L-1:0] info_live;

  ogc_prune #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .log2l      (log2l),
      .leaf_valid (leaf_valid),
      .leaf_kind  (leaf_kind),
      .leaf_llr   (leaf_llr),
      .leaf_pcbit (leaf_pcbit),
      .node_valid (1'b0),
      .node_rep   (1'b0),
      .node_p0    ({(`OGC_NODE_PEN_W * MAX_L) {1'b0}}),
      .node_p1    ({(`OGC_NODE_PEN_W * MAX_L) {1'b0}}),
      .pm         (pm),
      .live       (live),
      .info_done  (info_done),
      .info_parent(info_parent),
      .info_bit   (info_bit),
      .info_live  (info_live)
  );

  // Reference model state
  int model_pm[MAX_L];
  bit model_live[MAX_L];
  int model_norm;
  int model_l;
  int model_parent[MAX_L];
  int model_bit[MAX_L];
  int llr[MAX_L];
  bit pcbit[MAX_L];

  // Statistics
  int errors = 0;
  bit [MAX_L-1:0] weak_slots = '0;
  int leaves = 0;
  int info_leaves = 0;
  int saturated_candidates = 0;
  int tied_candidates = 0;
  int cycles = 0;
  int info_expected = 0;

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL cycle watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Flag an unexpected info_done
  always @(negedge clk) begin
    if (rst_n && info_done && info_expected == 0) begin
      errors++;
      $display("ERROR info_done without an information leaf at cycle %0d", cycles);
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR %s (leaf %0d, cycle %0d)", what, leaves, cycles);
  endtask

  function automatic int abs_llr(input int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int hard(input int value);
    return value < 0 ? 1 : 0;
  endfunction

  function automatic int sat12(input int value);
    return value > PM_MAX ? PM_MAX : value;
  endfunction

  function automatic int model_min();
    int result = PM_MAX;
    for (int s = 0; s < MAX_L; s++) if (model_live[s] && model_pm[s] < result) result = model_pm[s];
    return result;
  endfunction

  // Apply a frozen or parity-check leaf to the model
  task automatic model_fast_leaf(input logic [1:0] kind);
    int next_norm;
    next_norm = model_min() - model_norm;
    if (next_norm < 0) fail("model normalization went negative");
    for (int s = 0; s < MAX_L; s++) begin
      int b, d;
      b = (kind == `OGC_LEAF_PC) ? int'(pcbit[s]) : 0;
      d = b ^ hard(llr[s]);
      if (model_live[s]) model_pm[s] = sat12(model_pm[s] - model_norm + d * abs_llr(llr[s]));
    end
    model_norm = next_norm;
  endtask

  // Apply an information leaf to the model
  task automatic model_info_leaf();
    int key_metric[2*MAX_L];
    int key_index [2*MAX_L];
    int count, survivors, next_norm;
    bit keep[MAX_L];
    bit split[MAX_L];
    bit taken[MAX_L];
    int new_pm[MAX_L];
    bit new_live[MAX_L];

    next_norm = model_min() - model_norm;

    // List the candidates of every live path below L
    count = 0;
    for (int p = 0; p < MAX_L; p++) begin
      if (model_live[p] && p < model_l) begin
        for (int d = 0; d < 2; d++) begin
          key_metric[count] = sat12(model_pm[p] - model_norm + d * abs_llr(llr[p]));
          key_index[count]  = 2 * p + d;
          if (key_metric[count] == PM_MAX) saturated_candidates++;
          count++;
        end
      end
    end

    // Sort by metric, then path, then d
    for (int i = 0; i < count; i++) begin
      for (int j = i + 1; j < count; j++) begin
        if (key_metric[j] < key_metric[i] ||
            (key_metric[j] == key_metric[i] && key_index[j] < key_index[i])) begin
          int t;
          t = key_metric[i];
          key_metric[i] = key_metric[j];
          key_metric[j] = t;
          t = key_index[i];
          key_index[i] = key_index[j];
          key_index[j] = t;
        end
      end
    end
    for (int i = 1; i < count; i++) if (key_metric[i] == key_metric[i-1]) tied_candidates++;

    // Mark survivors per parent
    survivors = count < model_l ? count : model_l;
    for (int p = 0; p < MAX_L; p++) begin
      keep[p] = 0;
      split[p] = 0;
      taken[p] = 0;
      new_live[p] = 0;
      new_pm[p] = 0;
      model_parent[p] = p;
      model_bit[p] = 0;
    end
    for (int i = 0; i < survivors; i++) begin
      if (key_index[i] % 2 == 0) keep[key_index[i]/2] = 1;
      else split[key_index[i]/2] = 1;
    end

    // Keep the d = 0 child in the parent slot
    for (int p = 0; p < MAX_L; p++) begin
      if (split[p] && !keep[p]) fail("model: d = 1 survivor without its d = 0 sibling");
      if (keep[p]) begin
        new_live[p] = 1;
        model_parent[p] = p;
        model_bit[p] = hard(llr[p]);
        new_pm[p] = sat12(model_pm[p] - model_norm);
      end
    end

    // Place each d = 1 child in the lowest free slot
    for (int p = 0; p < MAX_L; p++) begin
      if (split[p]) begin
        int slot = -1;
        for (int s = 0; s < model_l && slot < 0; s++) if (!keep[s] && !taken[s]) slot = s;
        if (slot < 0) begin
          fail("model: no free slot");
        end else begin
          taken[slot] = 1;
          new_live[slot] = 1;
          model_parent[slot] = p;
          model_bit[slot] = 1 - hard(llr[p]);
          new_pm[slot] = sat12(model_pm[p] - model_norm + abs_llr(llr[p]));
        end
      end
    end

    for (int s = 0; s < MAX_L; s++) begin
      model_pm[s]   = new_pm[s];
      model_live[s] = new_live[s];
    end
    model_norm = next_norm;
  endtask

  // Compare metrics and live mask with the model
  task automatic check_state(input string where);
    for (int s = 0; s < MAX_L; s++) begin
      if (live[s] !== model_live[s]) begin
        fail($sformatf("%s: live[%0d] = %0b, model %0b", where, s, live[s], model_live[s]));
      end else if (int'(pm[s*PM_W+:PM_W]) != model_pm[s]) begin
        fail($sformatf("%s: pm[%0d] = %0d, model %0d", where, s, pm[s*PM_W+:PM_W], model_pm[s]));
      end
    end
  endtask

  // Compare the slot assignment with the model
  task automatic check_info();
    if (info_done !== 1'b1) fail("info_done missing in cycle c + 3");
    for (int s = 0; s < MAX_L; s++) begin
      if (info_live[s] !== model_live[s]) begin
        fail($sformatf("info_live[%0d] = %0b, model %0b", s, info_live[s], model_live[s]));
      end else if (model_live[s]) begin
        if (int'(info_parent[s*SLOT_W+:SLOT_W]) != model_parent[s])
          fail(
              $sformatf(
              "info_parent[%0d] = %0d, model %0d", s, info_parent[s*SLOT_W+:SLOT_W], model_parent[s]
              ));
        if (info_bit[s] !== model_bit[s][0])
          fail($sformatf("info_bit[%0d] = %0b, model %0b", s, info_bit[s], model_bit[s]));
      end
    end
  endtask

  // Drive the LLR and parity-check arrays
  task automatic drive_leaf_data();
    for (int s = 0; s < MAX_L; s++) begin
      leaf_llr[s*LLR_W+:LLR_W] = llr[s][LLR_W-1:0];
      leaf_pcbit[s] = pcbit[s];
    end
  endtask

  // Start a codeword
  task automatic start(input int l_log);
    log2l = l_log[1:0];
    init  = 1'b1;
    @(negedge clk);
    init = 1'b0;
    model_l = 1 << l_log;
    model_norm = 0;
    for (int s = 0; s < MAX_L; s++) begin
      model_pm[s]   = 0;
      model_live[s] = (s == 0);
    end
    check_state("init");
  endtask

  // Give one leaf and check its result
  task automatic leaf(input logic [1:0] kind);
    leaves++;
    leaf_valid = 1'b1;
    leaf_kind  = kind;
    drive_leaf_data();
    if (kind == `OGC_LEAF_INFO) begin
      info_leaves++;
      info_expected++;
      model_info_leaf();
      @(negedge clk);
      leaf_valid = 1'b0;
      leaf_llr   = {(LLR_W * MAX_L) {1'b1}};
      leaf_pcbit = '1;
      if (info_done) fail("info_done in cycle c + 1");
      @(negedge clk);
      if (info_done) fail("info_done in cycle c + 2");
      @(negedge clk);
      check_info();
      @(negedge clk);
      info_expected--;
      check_state("information leaf");
    end else begin
      model_fast_leaf(kind);
      @(negedge clk);
      leaf_valid = 1'b0;
      check_state(kind == `OGC_LEAF_PC ? "parity-check leaf" : "frozen leaf");
    end
  endtask

  task automatic idle(input int count);
    for (int i = 0; i < count; i++) @(negedge clk);
  endtask

  // Random LLRs in one of several shapes
  task automatic random_llrs(input int shape);
    for (int s = 0; s < MAX_L; s++) begin
      case (shape)
        0: llr[s] = $signed($urandom_range(254)) - 127;
        1: llr[s] = $signed($urandom_range(6)) - 3;
        2: llr[s] = 0;
        3: llr[s] = ($urandom_range(1) == 1 ? 1 : -1) * $signed($urandom_range(127, 100));
        default: llr[s] = weak_slots[s] ? -127 : $signed($urandom_range(127));
      endcase
      pcbit[s] = 1'($urandom_range(1));
    end
  endtask

  // Random leaf sequence of one codeword
  task automatic random_codeword(input int l_log, input int length);
    int shape;
    int info_percent;
    start(l_log);
    shape = $urandom_range(4);
    weak_slots = MAX_L'($urandom);
    info_percent = ($urandom_range(2) == 0) ? 2 + 3 * $urandom_range(1) : 35;
    for (int i = 0; i < length; i++) begin
      int roll;
      logic [1:0] kind;
      if ($urandom_range(63) == 0) shape = $urandom_range(4);
      random_llrs(shape);
      roll = $urandom_range(99);
      kind = roll < info_percent ? `OGC_LEAF_INFO : (roll < info_percent + 15 ? `OGC_LEAF_PC : `OGC_LEAF_FROZEN);
      leaf(kind);
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end
  endtask

  // Set every LLR to one value
  task automatic all_llrs(input int value);
    for (int s = 0; s < MAX_L; s++) begin
      llr[s]   = value;
      pcbit[s] = 0;
    end
  endtask

  // Grow to L paths of metric zero
  task automatic grow_zero(input int l_log);
    start(l_log);
    for (int k = 0; k < l_log; k++) begin
      all_llrs(0);
      leaf(`OGC_LEAF_INFO);
    end
  endtask

  // Directed: every candidate metric equal
  task automatic test_equal_metrics(input int l_log);
    int l = 1 << l_log;
    grow_zero(l_log);
    all_llrs(0);
    leaf(`OGC_LEAF_INFO);
    // Keys tie on metric, so paths 0 to L/2 - 1 split and the rest die
    for (int s = 0; s < MAX_L; s++) begin
      bit want_live = (s < l);
      int want_parent = (s < l / 2) ? s : (s < l ? s - l / 2 : s);
      if (l == 1) want_parent = 0;
      if (live[s] !== want_live) fail($sformatf("equal metrics: live[%0d]", s));
      if (want_live && model_parent[s] != want_parent)
        fail($sformatf(
             "equal metrics: parent of slot %0d is %0d, expected %0d",
             s,
             model_parent[s],
             want_parent
             ));
    end
  endtask

  // Directed: saturated metrics, paths 0 and 3 at 4095 and path 1 at 4000
  task automatic test_saturated_four();
    grow_zero(2);
    for (int i = 0; i < 33; i++) begin
      all_llrs(0);
      llr[0] = -127;
      llr[1] = (i < 31) ? -127 : (i == 31 ? -63 : 50);
      llr[2] = 100;
      llr[3] = -127;
      leaf(`OGC_LEAF_FROZEN);
    end
    if (pm[0+:PM_W] != 4095 || pm[PM_W+:PM_W] != 4000 || pm[2*PM_W+:PM_W] != 0 ||
        pm[3*PM_W+:PM_W] != 4095)
      fail("saturation set-up did not reach metrics 4095, 4000, 0, 4095");
    all_llrs(0);
    llr[0] = -20;
    llr[1] = 100;
    llr[2] = -100;
    llr[3] = -50;
    leaf(`OGC_LEAF_INFO);
    // Survivors: path 2 both ways (0, 100), path 1 d = 0 (4000), path 0 d = 0 (4095)
    if (live[3:0] !== 4'b1111) fail("saturation: four survivors expected");
    if (model_parent[0] != 0 || model_bit[0] != 1 || pm[0+:PM_W] != 4095)
      fail("saturation: slot 0 must keep path 0 with its d = 0 bit");
    if (model_parent[1] != 1 || model_bit[1] != 0 || pm[PM_W+:PM_W] != 4000)
      fail("saturation: slot 1 must keep path 1 with metric 4000");
    if (model_parent[2] != 2 || pm[2*PM_W+:PM_W] != 0)
      fail("saturation: slot 2 must hold metric 0");
    if (model_parent[3] != 2 || pm[3*PM_W+:PM_W] != 100)
      fail("saturation: slot 3 must take path 2's d = 1 child with metric 100");
  endtask

  // Directed: all paths saturated but one
  task automatic test_saturated_many(input int l_log);
    grow_zero(l_log);
    for (int i = 0; i < 40; i++) begin
      all_llrs(-127);
      llr[0] = 90;
      leaf(i % 3 == 0 ? `OGC_LEAF_PC : `OGC_LEAF_FROZEN);
    end
    for (int i = 0; i < 6; i++) begin
      random_llrs(i % 2 == 0 ? 3 : 0);
      leaf(`OGC_LEAF_INFO);
    end
  endtask

  // Directed: long frozen prefix with one path
  task automatic test_frozen_prefix(input int l_log);
    int worst = 0;
    start(l_log);
    for (int i = 0; i < 1000; i++) begin
      random_llrs(i < 500 ? 0 : 3);
      leaf(i % 7 == 0 ? `OGC_LEAF_PC : `OGC_LEAF_FROZEN);
      if (int'(pm[0+:PM_W]) > worst) worst = int'(pm[0+:PM_W]);
    end
    // Each metric is the sum of the last two penalties
    if (worst > 254) fail($sformatf("frozen prefix: metric reached %0d", worst));
    for (int i = 0; i < 4; i++) begin
      random_llrs(0);
      leaf(`OGC_LEAF_INFO);
    end
  endtask

  // Directed: LLR zero at information leaves
  task automatic test_zero_llr(input int l_log);
    start(l_log);
    for (int i = 0; i < 12; i++) begin
      random_llrs(0);
      leaf(i % 2 == 0 ? `OGC_LEAF_FROZEN : `OGC_LEAF_PC);
      all_llrs(0);
      leaf(`OGC_LEAF_INFO);
      for (int s = 0; s < MAX_L; s++)
      if (live[s] && model_parent[s] == s && model_bit[s] != 0)
        fail("zero LLR: the slot's own child must take bit 0");
    end
  endtask

  // Directed: back-to-back fast leaves, then init cancels a leaf in flight
  task automatic test_init_cancel(input int l_log);
    start(l_log);
    for (int i = 0; i < 20; i++) begin
      random_llrs(0);
      leaf(i % 4 == 0 ? `OGC_LEAF_INFO : `OGC_LEAF_FROZEN);
    end
    random_llrs(0);
    leaf_valid = 1'b1;
    leaf_kind  = `OGC_LEAF_INFO;
    drive_leaf_data();
    @(negedge clk);
    leaf_valid = 1'b0;
    start(l_log);
    idle(4);
    check_state("init after a cancelled leaf");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_prune: MAX_L = %0d, seed %0d", MAX_L, seed);
    model_l = 1;
    model_norm = 0;
    for (int s = 0; s < MAX_L; s++) begin
      model_pm[s]   = 0;
      model_live[s] = (s == 0);
    end
    idle(3);
    rst_n = 1'b1;
    @(negedge clk);
    check_state("reset");

    for (int l_log = 0; l_log <= LOG2_MAX_L; l_log++) begin
      $display("[prune] directed tests at L = %0d", 1 << l_log);
      test_equal_metrics(l_log);
      test_frozen_prefix(l_log);
      test_zero_llr(l_log);
      test_init_cancel(l_log);
      if (l_log > 0) test_saturated_many(l_log);
    end
    $display("[prune] saturated four-path case");
    test_saturated_four();

    for (int l_log = 0; l_log <= LOG2_MAX_L; l_log++) begin
      for (int word = 0; word < 40; word++) random_codeword(l_log, 250);
      $display("[prune] random codewords at L = %0d done, %0d leaves, %0d errors", 1 << l_log,
               leaves, errors);
    end

    $display("[prune] %0d leaves, %0d information, %0d saturated and %0d tied candidates", leaves,
             info_leaves, saturated_candidates, tied_candidates);
    if (saturated_candidates == 0 || tied_candidates == 0)
      fail("stimulus missed saturation or ties");
    if (errors == 0) $display("PASS tb_prune MAX_L = %0d", MAX_L);
    else $display("FAIL tb_prune MAX_L = %0d with %0d errors", MAX_L, errors);
    $finish;
  end

endmodule
