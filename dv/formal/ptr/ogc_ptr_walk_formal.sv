// Formal harness of the LLR pointer table under a node walk

module ogc_ptr_walk_formal #(
    parameter MAX_L  = 4,
    parameter LEVELS = 4,
    parameter DATA_W = 2,
    parameter SLOT_W = $clog2(MAX_L)
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    init,
    input wire                    issue,
    input wire                    stop,
    input wire                    decide,
    input wire [SLOT_W*MAX_L-1:0] clone_parent,
    input wire [       MAX_L-1:0] clone_live,
    input wire [DATA_W*MAX_L-1:0] write_data
);

  localparam SLOTS = 1 << SLOT_W;

  // Tree levels 0 to LEVELS + 1, the channel at the top and table entry t - 1 for level t
  localparam TOP = LEVELS + 1;
  localparam LEVEL_W = 4;
  localparam POS_W = TOP + 1;

  reg                            clone;
  reg  [             LEVELS-1:0] write;
  wire [SLOT_W*MAX_L*LEVELS-1:0] ptr_next;
  wire [SLOT_W*MAX_L*LEVELS-1:0] ptr_reg;

  ogc_dec_ptr #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W),
      .LEVELS(LEVELS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .clone       (clone),
      .clone_parent(clone_parent),
      .clone_live  (clone_live),
      .write       (write),
      .ptr_next    (ptr_next),
      .ptr_reg     (ptr_reg)
  );

  // Walk state: the node entered, its first leaf, and the operation in execute
  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] ENTER = 2'd1;
  localparam [1:0] DECIDE = 2'd2;
  localparam [1:0] DONE = 2'd3;

  reg                started_reg = 1'b0;
  reg  [        1:0] state_reg;
  reg  [LEVEL_W-1:0] node_level_reg;
  reg  [  POS_W-1:0] node_pos_reg;
  reg                ex_valid_reg;
  reg  [LEVEL_W-1:0] ex_level_reg;
  reg  [        1:0] wait_reg;
  reg                clone_due_reg;

  // Find the next operation: the f into the left child, or the g after a node ends
  reg  [LEVEL_W-1:0] op_level;
  reg  [  POS_W-1:0] next_pos;
  reg  [LEVEL_W-1:0] g_level;
  wire               walk_ends = next_pos == (1 << TOP);
  wire               running = rst_n && !init;

  always @* begin : next_op
    integer m;
    next_pos = node_pos_reg + (1 << node_level_reg);
    g_level  = 0;
    for (m = TOP - 1; m >= 0; m = m - 1) begin
      if (next_pos[m]) g_level = m;
    end
    op_level = (state_reg == DECIDE) ? g_level : node_level_reg - 1'b1;
  end

  // Walk the tree as the scheduler does, free in where it stops and how long it waits
  always @* begin
    assume (started_reg || !rst_n);
    if (stop) assume (running && state_reg == ENTER && node_level_reg != TOP);
    if (issue) begin
      assume (running && !stop);
      if (state_reg == ENTER)
        assume (node_level_reg != 0);
        else assume (state_reg == DECIDE && wait_reg == 0 && !walk_ends);
    end
    clone = clone_due_reg && wait_reg == 0 && state_reg == DECIDE && running;
  end

  // Write the level of the operation in execute, never level 0 or the channel
  always @* begin : writes
    integer t;
    for (t = 1; t <= LEVELS; t = t + 1) begin
      write[t-1] = ex_valid_reg && ex_level_reg == t && running;
    end
  end

  // Clone three cycles after a decision, and issue no earlier
  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n || init) begin
      state_reg      <= rst_n ? ENTER : IDLE;
      node_level_reg <= TOP;
      node_pos_reg   <= 0;
      ex_valid_reg   <= 1'b0;
      wait_reg       <= 2'd0;
      clone_due_reg  <= 1'b0;
    end else begin
      ex_valid_reg <= issue;
      ex_level_reg <= op_level;
      if (wait_reg != 0) wait_reg <= wait_reg - 1'b1;
      if (clone) clone_due_reg <= 1'b0;
      if (stop) begin
        state_reg     <= DECIDE;
        wait_reg      <= decide ? 2'd2 : 2'd0;
        clone_due_reg <= decide;
      end
      if (state_reg == DECIDE && wait_reg == 0 && walk_ends) state_reg <= DONE;
      if (issue) begin
        state_reg      <= ENTER;
        node_level_reg <= op_level;
        if (state_reg == DECIDE) node_pos_reg <= next_pos;
      end
    end
  end

  // Each path's own copy beside the lazy table
  wire [SLOTS*LEVELS*DATA_W-1:0] mem_reg;
  wire [MAX_L*LEVELS*DATA_W-1:0] own_reg;
  wire [       MAX_L*LEVELS-1:0] known_reg;
  wire [              MAX_L-1:0] live_reg;
  wire                           fresh;

  ogc_ptr_shadow #(
      .MAX_L (MAX_L),
      .LEVELS(LEVELS),
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .clone       (clone),
      .clone_parent(clone_parent),
      .clone_live  (clone_live),
      .write       (write),
      .write_data  (write_data),
      .ptr_reg     (ptr_reg),
      .mem_reg     (mem_reg),
      .own_reg     (own_reg),
      .known_reg   (known_reg),
      .live_reg    (live_reg),
      .fresh       (fresh)
  );

  // A decision keeps at least one path
  always @* begin
    if (clone) assume (clone_live != 0);
  end

  // An operation reads the level above it through the table as it will be
  reg                    read_valid_reg;
  reg [     LEVEL_W-1:0] read_level_reg;
  reg [SLOT_W*MAX_L-1:0] read_slot_reg;

  always @(posedge clk) begin : reads
    integer p;
    read_valid_reg <= running && issue && op_level < LEVELS;
    read_level_reg <= op_level;
    for (p = 0; p < MAX_L; p = p + 1) begin
      read_slot_reg[p*SLOT_W+:SLOT_W] <= ptr_next[(p*LEVELS+op_level)*SLOT_W+:SLOT_W];
    end
  end

  // The slot read holds the path's own copy of a level written in this codeword
  always @* begin : check
    integer p, t;
    reg [SLOT_W-1:0] slot;
    if (started_reg && read_valid_reg && rst_n) begin
      t = read_level_reg;
      for (p = 0; p < MAX_L; p = p + 1) begin
        slot = read_slot_reg[p*SLOT_W+:SLOT_W];
        if (live_reg[p]) begin
          assert (known_reg[p*LEVELS+t]);
          assert (mem_reg[(slot*LEVELS+t)*DATA_W+:DATA_W] == own_reg[(p*LEVELS+t)*DATA_W+:DATA_W]);
        end
      end
    end
  end

  // Hold the invariants that the induction step needs
  // Every level a live path has written reads its own copy through the table, and the
  // levels of the node entered and its ancestors are written.
  always @* begin : invariants
    integer p, t;
    if (started_reg && state_reg != IDLE) begin
      assert (node_level_reg <= TOP);
      assert ((node_pos_reg & ((1 << node_level_reg) - 1)) == 0);
      assert (node_pos_reg < (1 << TOP));
      if (ex_valid_reg) assert (state_reg == ENTER && ex_level_reg == node_level_reg);
      if (wait_reg != 0) assert (state_reg == DECIDE && clone_due_reg);
      assert (fresh);
      for (p = 0; p < MAX_L; p = p + 1) begin
        for (t = 0; t < LEVELS; t = t + 1) begin
          if (live_reg[p] && (state_reg == ENTER || state_reg == DECIDE) && t + 1 >= node_level_reg &&
              !(ex_valid_reg && ex_level_reg == t + 1))
            assert (known_reg[p*LEVELS+t]);
        end
      end
    end
  end

  // Reach the end of a walk with decisions at a node and at a leaf, and a read of another slot
  reg node_decided_reg;
  reg leaf_decided_reg;
  reg read_other;

  always @(posedge clk) begin
    if (!rst_n || init) begin
      node_decided_reg <= 1'b0;
      leaf_decided_reg <= 1'b0;
    end else if (stop && decide) begin
      if (node_level_reg >= 2) node_decided_reg <= 1'b1;
      if (node_level_reg == 0) leaf_decided_reg <= 1'b1;
    end
  end

  always @* begin : other
    integer p;
    read_other = 1'b0;
    for (p = 0; p < MAX_L; p = p + 1) begin
      if (read_valid_reg && live_reg[p] && read_slot_reg[p*SLOT_W+:SLOT_W] != p) read_other = 1'b1;
    end
  end

  always @* begin
    if (started_reg) begin
      c_walk_done : cover (state_reg == DONE && node_decided_reg && leaf_decided_reg);
      c_read_other : cover (read_other && node_decided_reg);
    end
  end

endmodule
