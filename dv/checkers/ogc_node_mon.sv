// Simplified-node cycle monitor

module ogc_node_mon (
    input wire       clk,
    input wire       rst_n,
    input wire       dec_start,
    input wire       dec_leaf,
    input wire [1:0] dec_log2l,
    input wire       dec_abort,
    input wire       verdict_valid,
    input wire       verdict_early,
    input wire       iss_valid,
    input wire       ex_node,
    input wire       ex_node_first,
    input wire       nd_valid,
    input wire [1:0] nd_kind,
    input wire [3:0] nd_level,
    input wire       sp_valid,
    input wire       sp_zero,
    input wire       nc_valid,
    input wire       nc_spc
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  localparam KINDS = 4;
  localparam LEVELS = 10;
  localparam [1:0] KIND_SPC = 2'd3;

  // Decode in progress and its fields
  reg running;
  reg leaf_job;
  reg [1:0] job_log2l;
  longint start_cycle;
  longint cycle;
  int verdicts;
  int node_verdicts;
  int wide_verdicts;
  int steps;

  // Node being timed: kind, level, cycle of chunk 0 in execute, and the wait after its step
  reg node_open;
  reg waiting;
  reg [1:0] open_kind;
  reg [3:0] open_level;
  longint first_cycle;

  // Rate-1 or SPC node between its entry and its commit
  reg wide_open;
  reg [1:0] wide_kind;
  reg [3:0] wide_level;

  // Per decode and kind: node count, splits, single steps, commits, cycles
  // from chunk 0 to the step, and cycles from the step to the next issue
  int count[KINDS][LEVELS];
  int splits[KINDS][LEVELS];
  int singles[KINDS][LEVELS];
  int commits[KINDS][LEVELS];
  longint compute[KINDS][LEVELS];
  longint wait_cycles[KINDS][LEVELS];

  function automatic string kind_name(int kind);
    case (kind)
      0: return "rate-0    ";
      1: return "repetition";
      2: return "rate-1    ";
      default: return "SPC       ";
    endcase
  endfunction

  task automatic clear_counts();
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int level = 0; level < LEVELS; level++) begin
        count[kind][level] = 0;
        splits[kind][level] = 0;
        singles[kind][level] = 0;
        commits[kind][level] = 0;
        compute[kind][level] = 0;
        wait_cycles[kind][level] = 0;
      end
    end
  endtask

  task automatic report(longint cycles);
    longint node_total = 0;
    longint kind_cycles;
    int kind_count;
    int kind_splits;
    int kind_singles;
    int kind_commits;
    for (int kind = 0; kind < KINDS; kind++) begin
      kind_cycles = 0;
      kind_count = 0;
      kind_splits = 0;
      kind_singles = 0;
      kind_commits = 0;
      for (int level = 0; level < LEVELS; level++) begin
        if (count[kind][level] == 0) continue;
        kind_cycles += compute[kind][level] + wait_cycles[kind][level];
        kind_count += count[kind][level];
        kind_splits += splits[kind][level];
        kind_singles += singles[kind][level];
        kind_commits += commits[kind][level];
        if (kind >= 2)
          $display("[node] verdict %0d: %s level %0d: %0d nodes, %0d splits, %0d single steps, %0d commits, %0d cycles to the step, %0d waiting",
                   verdicts, kind_name(kind), level, count[kind][level], splits[kind][level],
                   singles[kind][level], commits[kind][level], compute[kind][level], wait_cycles[kind][level]);
        else
          $display("[node] verdict %0d: %s level %0d: %0d nodes, %0d cycles to the step, %0d waiting", verdicts,
                   kind_name(kind), level, count[kind][level], compute[kind][level], wait_cycles[kind][level]);
      end
      node_total += kind_cycles;
      if (kind_count != 0)
        $display("[node] verdict %0d: %s all levels: %0d nodes, %0d splits, %0d single steps, %0d commits, %0d cycles",
                 verdicts, kind_name(kind), kind_count, kind_splits, kind_singles, kind_commits, kind_cycles);
    end
    $display("[node] verdict %0d (L %0d, LEAF %0d): %0d cycles, %0d in nodes, %0d in the plain walk", verdicts,
             1 << job_log2l, leaf_job, cycles, node_total, cycles - node_total);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      verdicts = 0;
      node_verdicts = 0;
      wide_verdicts = 0;
      running = 1'b0;
      node_open = 1'b0;
      waiting = 1'b0;
      wide_open = 1'b0;
    end else begin
      cycle++;

      // Start a decode, or drop one on abort
      if (dec_start) begin
        running = 1'b1;
        leaf_job = dec_leaf;
        job_log2l = dec_log2l;
        start_cycle = cycle;
        steps = 0;
        node_open = 1'b0;
        waiting = 1'b0;
        wide_open = 1'b0;
        clear_counts();
      end else if (dec_abort) begin
        running = 1'b0;
        node_open = 1'b0;
        waiting = 1'b0;
        wide_open = 1'b0;
      end

      if (running) begin
        // End the wait at the next issue
        if (waiting && iss_valid) waiting = 1'b0;
        if (waiting) wait_cycles[open_kind][open_level]++;

        // Time a node from its chunk 0 in execute to its step
        if (ex_node && ex_node_first) begin
          node_open = 1'b1;
          first_cycle = cycle;
        end
        if (nd_valid) begin
          open_kind = nd_kind;
          open_level = nd_level;
          count[nd_kind][nd_level]++;
          steps++;
          compute[nd_kind][nd_level] += node_open ? cycle - first_cycle + 1 : 0;
          node_open = 1'b0;
          waiting = !iss_valid;
          if (nd_kind[1]) begin
            wide_open = 1'b1;
            wide_kind = nd_kind;
            wide_level = nd_level;
          end
        end

        // Count the splits and the commit of a rate-1 or SPC node
        if (sp_valid && wide_open) splits[wide_kind][wide_level]++;
        if (sp_zero && wide_open) singles[wide_kind][wide_level]++;
        if (nc_valid && wide_open) begin
          commits[wide_kind][wide_level]++;
          wide_open = 1'b0;
        end

        // Report at the verdict, which ends CYCLES
        if (verdict_valid) begin
          verdicts++;
          if (steps > 0) node_verdicts++;
          if (wide_commits() > 0) wide_verdicts++;
          report(cycle - start_cycle);
          running = 1'b0;
          waiting = 1'b0;
        end
      end
    end
  end

  function automatic int wide_commits();
    int total = 0;
    for (int kind = 2; kind < KINDS; kind++)
      for (int level = 0; level < LEVELS; level++) total += commits[kind][level];
    return total;
  endfunction

  // A decode with LEAF has no simplified node
  a_leaf_no_node :
  assert property (running && leaf_job |-> !ex_node && !nd_valid && !sp_valid && !sp_zero && !nc_valid);

  // Every step closes a node whose chunk 0 was seen
  a_step_timed :
  assert property (nd_valid && running |-> node_open);

  // Splits and the commit belong to an open rate-1 or SPC node of the same kind
  a_split_in_node :
  assert property (running && (sp_valid || sp_zero) |-> wide_open);
  a_commit_in_node :
  assert property (running && nc_valid |-> wide_open && nc_spc == (wide_kind == KIND_SPC));

  // A rate-1 or SPC node commits before the next node and before the verdict.
  // A search entry that stops early may leave the node it had entered.
  a_commit_before_next :
  assert property (running && wide_open |-> !nd_valid && !(verdict_valid && !verdict_early));

endmodule

bind ogc_dec ogc_node_mon u_node_mon (.*);
