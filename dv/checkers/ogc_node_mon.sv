// Simplified-node cycle monitor

module ogc_node_mon (
    input wire       clk,
    input wire       rst_n,
    input wire       dec_start,
    input wire       dec_leaf,
    input wire [1:0] dec_log2l,
    input wire       dec_abort,
    input wire       verdict_valid,
    input wire       iss_valid,
    input wire       ex_node,
    input wire       ex_node_first,
    input wire       nd_valid,
    input wire       nd_rep,
    input wire [3:0] nd_level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam LEVELS = 10;

  // Decode in progress and its fields
  reg running;
  reg leaf_job;
  reg [1:0] job_log2l;
  longint start_cycle;
  longint cycle;
  int verdicts;
  int node_verdicts;
  int steps;

  // Node being timed: kind, level, cycle of chunk 0 in execute, and the wait after its step
  reg node_open;
  reg waiting;
  reg open_rep;
  reg [3:0] open_level;
  longint first_cycle;

  // Per decode: node count, cycles from chunk 0 to the step, and cycles from the step to the next issue
  int count[2][LEVELS];
  longint compute[2][LEVELS];
  longint wait_cycles[2][LEVELS];

  task automatic clear_counts();
    for (int kind = 0; kind < 2; kind++) begin
      for (int level = 0; level < LEVELS; level++) begin
        count[kind][level] = 0;
        compute[kind][level] = 0;
        wait_cycles[kind][level] = 0;
      end
    end
  endtask

  task automatic report(longint cycles);
    longint node_total = 0;
    for (int kind = 0; kind < 2; kind++) begin
      for (int level = 0; level < LEVELS; level++) begin
        if (count[kind][level] == 0) continue;
        node_total += compute[kind][level] + wait_cycles[kind][level];
        $display("[node] verdict %0d: %s level %0d: %0d nodes, %0d cycles to the step, %0d waiting", verdicts,
                 kind != 0 ? "repetition" : "rate-0    ", level, count[kind][level], compute[kind][level],
                 wait_cycles[kind][level]);
      end
    end
    $display("[node] verdict %0d (L %0d, LEAF %0d): %0d cycles, %0d in nodes, %0d in the plain walk", verdicts,
             1 << job_log2l, leaf_job, cycles, node_total, cycles - node_total);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      verdicts = 0;
      node_verdicts = 0;
      running = 1'b0;
      node_open = 1'b0;
      waiting = 1'b0;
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
        clear_counts();
      end else if (dec_abort) begin
        running = 1'b0;
        node_open = 1'b0;
        waiting = 1'b0;
      end

      if (running) begin
        // End the wait at the next issue
        if (waiting && iss_valid) waiting = 1'b0;
        if (waiting) wait_cycles[open_rep][open_level]++;

        // Time a node from its chunk 0 in execute to its step
        if (ex_node && ex_node_first) begin
          node_open = 1'b1;
          first_cycle = cycle;
        end
        if (nd_valid) begin
          open_rep = nd_rep;
          open_level = nd_level;
          count[nd_rep][nd_level]++;
          steps++;
          compute[nd_rep][nd_level] += node_open ? cycle - first_cycle + 1 : 0;
          node_open = 1'b0;
          waiting = !iss_valid;
        end

        // Report at the verdict, which ends CYCLES
        if (verdict_valid) begin
          verdicts++;
          if (steps > 0) node_verdicts++;
          report(cycle - start_cycle);
          running = 1'b0;
          waiting = 1'b0;
        end
      end
    end
  end

  // A decode with LEAF has no simplified node
  a_leaf_no_node :
  assert property (running && leaf_job |-> !ex_node && !nd_valid);

  // Every step closes a node whose chunk 0 was seen
  a_step_timed :
  assert property (nd_valid && running |-> node_open);

endmodule

bind ogc_dec ogc_node_mon u_node_mon (.*);
