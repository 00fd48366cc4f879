// Descriptor fetch issue

`include "ogc_defines.vh"

module ogc_jobq_fetch #(
    parameter ADDR_WIDTH = 40
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // Ring settings
    input  wire [     `OGC_NUM_RINGS*ADDR_WIDTH-1:0] ring_base,
    input  wire [`OGC_NUM_RINGS*`OGC_RING_IDX_W-1:0] ring_index_mask,
    input  wire [                              31:0] ring_prod,
    input  wire [                `OGC_NUM_RINGS-1:0] ring_enable,
    input  wire [                `OGC_NUM_RINGS-1:0] ring_halted,
    input  wire                                      fatal,
    input  wire                                      start,
    // Table places held and jobs waiting, per ring
    input  wire [                              15:0] ring_occupancy,
    input  wire [                              11:0] ring_waiting,
    // Read command port
    output wire                                      rd_cmd_valid,
    input  wire                                      rd_cmd_ready,
    output wire [                    ADDR_WIDTH-1:0] rd_cmd_addr,
    output wire [                `OGC_DMA_LEN_W-1:0] rd_cmd_len,
    // Issued read, one cycle after its command is registered
    output wire                                      issue_valid,
    output wire [                   `OGC_RING_W-1:0] issue_ring,
    output wire [                               2:0] issue_count,
    // Oldest read whose data is still due
    output wire                                      head_valid,
    output wire [                   `OGC_RING_W-1:0] head_ring,
    output wire [                               2:0] head_count,
    input  wire                                      head_pop
);

  localparam RINGS = `OGC_NUM_RINGS;
  localparam RING_W = `OGC_RING_W;
  localparam IDX_W = `OGC_RING_IDX_W;
  localparam [3:0] SHARED_PLACES = 4'(`OGC_JOBS - RINGS * `OGC_RING_RESERVED);
  localparam [3:0] RESERVED = `OGC_RING_RESERVED;
  localparam [2:0] MAX_WAITING = `OGC_RING_MAX_WAITING;
  localparam [3:0] MAX_PER_READ = 4'd4;
  localparam CMD_W = RING_W + 3;

  reg     [ IDX_W-1:0] fetch_index_reg [0:RINGS-1];
  wire    [ IDX_W-1:0] fetch_index     [0:RINGS-1];
  wire    [ IDX_W-1:0] ring_mask       [0:RINGS-1];
  reg                  cmd_valid_reg;
  reg     [ IDX_W-1:0] cmd_index_reg;
  reg     [       2:0] cmd_count_reg;
  reg                  issued_reg;
  reg     [RING_W-1:0] issued_ring_reg;
  wire                 issue;

  // Count shared places in use
  reg     [       3:0] shared_used;
  integer              ring_index;
  always @(*) begin
    shared_used = 4'd0;
    for (ring_index = 0; ring_index < RINGS; ring_index = ring_index + 1) begin
      if (ring_occupancy[4*ring_index+:4] > RESERVED) begin
        shared_used = shared_used + ring_occupancy[4*ring_index+:4] - RESERVED;
      end
    end
  end

  wire             shared_free = (shared_used != SHARED_PLACES);

  wire             cmd_fifo_ready;
  wire [IDX_W-1:0] issued_next;
  wire [RINGS-1:0] eligible;
  wire [RINGS-1:0] grant;

  genvar ring;
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      assign ring_mask[ring]   = ring_index_mask[IDX_W*ring+:IDX_W];

      // An index left over from a larger ring size is read modulo the new size
      assign fetch_index[ring] = fetch_index_reg[ring] & ring_mask[ring];

      // Find rings that may fetch
      wire unfetched = (ring_prod[IDX_W*ring+:IDX_W] & ring_mask[ring]) != fetch_index[ring];
      wire has_place = (ring_occupancy[4*ring+:4] < RESERVED) || shared_free;
      wire wait_room = (ring_waiting[3*ring+:3] < MAX_WAITING);

      assign eligible[ring] = ring_enable[ring] && !ring_halted[ring] && !fatal && unfetched &&
          has_place && wait_room;

      // Advance the index a cycle after the issue, which blocks the next one
      always @(posedge clk) begin
        if (!rst_n) begin
          fetch_index_reg[ring] <= {IDX_W{1'b0}};
        end else if (issued_reg && issued_ring_reg == ring) begin
          fetch_index_reg[ring] <= issued_next;
        end
      end
    end
  endgenerate

  ogc_arb_fixed #(
      .N(RINGS)
  ) u_priority (
      .req  (eligible),
      .grant(grant)
  );

  // Encode the granted ring
  reg [RING_W-1:0] grant_ring;
  always @(*) begin
    grant_ring = {RING_W{1'b0}};
    for (ring_index = RINGS - 1; ring_index >= 0; ring_index = ring_index - 1) begin
      if (grant[ring_index]) begin
        grant_ring = ring_index[RING_W-1:0];
      end
    end
  end

  // The ring is chosen a cycle ahead and checked again when its read issues
  reg              pick_valid_reg;
  reg [RING_W-1:0] pick_ring_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= |eligible;
    end
  end

  always @(posedge clk) begin
    pick_ring_reg <= grant_ring;
  end

  // Size the read for the picked ring
  wire [IDX_W-1:0] grant_mask = ring_mask[pick_ring_reg];
  wire [IDX_W-1:0] grant_index = fetch_index[pick_ring_reg];
  wire [IDX_W-1:0] grant_unfetched = (ring_prod[IDX_W*pick_ring_reg+:IDX_W] - grant_index) & grant_mask;
  wire [IDX_W:0] grant_to_wrap = {1'b0, ~grant_index & grant_mask} + 1'b1;
  wire [3:0] grant_occupancy = ring_occupancy[4*pick_ring_reg+:4];
  wire [2:0] grant_waiting = ring_waiting[3*pick_ring_reg+:3];
  wire [4:0] grant_room = ((grant_occupancy < RESERVED) ? {1'b0, RESERVED - grant_occupancy} : 5'd0) +
      {1'b0, SHARED_PLACES - shared_used};
  wire [2:0] grant_wait_room = MAX_WAITING - grant_waiting;

  reg [3:0] count;
  always @(*) begin
    count = MAX_PER_READ;
    if (grant_unfetched < {4'd0, count}) count = grant_unfetched[3:0];
    if (grant_to_wrap < {5'd0, count}) count = grant_to_wrap[3:0];
    if (grant_room < {1'b0, count}) count = grant_room[3:0];
    if ({1'b0, grant_wait_room} < count) count = {1'b0, grant_wait_room};
  end

  assign issue = start && !cmd_valid_reg && cmd_fifo_ready && pick_valid_reg && eligible[pick_ring_reg];

  // Command register
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg <= 1'b0;
      issued_reg    <= 1'b0;
    end else begin
      issued_reg <= issue;
      if (issue) begin
        cmd_valid_reg <= 1'b1;
      end else if (rd_cmd_ready) begin
        cmd_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      cmd_index_reg   <= grant_index;
      cmd_count_reg   <= count[2:0];
      issued_ring_reg <= pick_ring_reg;
    end
  end

  assign issued_next = (cmd_index_reg + {5'd0, cmd_count_reg}) & ring_mask[issued_ring_reg];
  assign issue_valid = issued_reg;
  assign issue_ring = issued_ring_reg;
  assign issue_count = cmd_count_reg;

  assign rd_cmd_valid = rst_n && cmd_valid_reg;
  // A ring's base changes only while the ring is empty, so no read of it is pending
  assign rd_cmd_addr  = ring_base[issued_ring_reg*ADDR_WIDTH+:ADDR_WIDTH] +
      {{(ADDR_WIDTH - IDX_W - 6) {1'b0}}, cmd_index_reg, 6'd0};
  assign rd_cmd_len = {9'd0, cmd_count_reg, 4'd0} << 2;

  // Queue reads whose data is due
  wire [CMD_W-1:0] head_data;
  // Room is checked through in_ready, so the count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      2:0] cmd_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ogc_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(4)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (cmd_fifo_ready),
      .in_data  ({pick_ring_reg, count[2:0]}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_data),
      .count    (cmd_fifo_count)
  );

  assign head_ring  = head_data[CMD_W-1:3];
  assign head_count = head_data[2:0];

endmodule
