// Abort requests

`include "ogc_defines.vh"

module ogc_jobq_abort #(
    parameter ABORT_INDEX_W = `OGC_RING_IDX_W
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Requests from the registers
    input  wire                             abort_req_valid,
    input  wire [          `OGC_RING_W-1:0] abort_req_ring,
    input  wire [      `OGC_RING_IDX_W-1:0] abort_req_index,
    output wire                             abort_req_ready,
    output wire [                      1:0] abort_status,
    output wire                             abort_done_event,
    // Rings
    input  wire [                     31:0] ring_prod,
    input  wire [                     31:0] ring_index_mask,
    input  wire [                     31:0] commit_index_flat,
    input  wire [                     31:0] ring_cons,
    // Job table, each entry with the low bits of its ring index
    input  wire [          2*`OGC_JOBS-1:0] entry_state_flat,
    input  wire [`OGC_JOBS*`OGC_RING_W-1:0] entry_ring_flat,
    input  wire [ `OGC_JOBS*`OGC_JOB_W-1:0] entry_tag_flat,
    input  wire [            `OGC_JOBS-1:0] entry_enc,
    input  wire                             stall,
    output wire                             flag_valid,
    output wire [           `OGC_JOB_W-1:0] flag_id,
    // Descriptor commit
    input  wire                             commit,
    input  wire [          `OGC_RING_W-1:0] commit_ring,
    input  wire [      `OGC_RING_IDX_W-1:0] commit_index,
    output wire                             commit_abort_valid,
    output wire                             commit_abort,
    output wire                             bits_ready,
    // Engine aborts
    output wire                             dec_abort_valid,
    output wire [           `OGC_JOB_W-1:0] dec_abort_id,
    output wire                             enc_abort_valid,
    output wire [           `OGC_JOB_W-1:0] enc_abort_id
);

  localparam JOBS = `OGC_JOBS;
  localparam JOB_W = `OGC_JOB_W;
  localparam RING_W = `OGC_RING_W;
  localparam IDX_W = `OGC_RING_IDX_W;

  // Entry states, as in the job table
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_ACTIVE = 2'd1;

  // Abort results
  localparam [1:0] ABORT_IDLE = 2'd0;
  localparam [1:0] ABORT_BUSY = 2'd1;
  localparam [1:0] ABORT_FOUND = 2'd2;
  localparam [1:0] ABORT_NOT_FOUND = 2'd3;

  integer              job_index;

  // Unpack the table
  wire    [       1:0] entry_state[0:JOBS-1];
  wire    [RING_W-1:0] entry_ring [0:JOBS-1];
  wire    [ JOB_W-1:0] entry_tag  [0:JOBS-1];

  genvar entry;
  generate
    for (entry = 0; entry < JOBS; entry = entry + 1) begin : g_entry
      assign entry_state[entry] = entry_state_flat[2*entry+:2];
      assign entry_ring[entry]  = entry_ring_flat[RING_W*entry+:RING_W];
      assign entry_tag[entry]   = entry_tag_flat[JOB_W*entry+:JOB_W];
    end
  endgenerate

  // Request held while it is worked on. ogc_regs holds the next request
  // until this one is done.
  reg [       1:0] abort_status_reg;
  reg              abort_done_reg;
  reg              abort_busy_reg;
  reg [RING_W-1:0] abort_ring_reg;
  reg [ IDX_W-1:0] abort_index_reg;

  assign abort_req_ready = !abort_busy_reg;

  // Ring window of the request. The jobs of a ring in the table hold the
  // indices from its consumer index up to its commit index, fewer than
  // JOBS of them, so the low index bits name one entry within the window.
  wire [IDX_W-1:0] abort_mask = ring_index_mask[IDX_W*abort_ring_reg+:IDX_W];
  wire [IDX_W-1:0] abort_prod = ring_prod[IDX_W*abort_ring_reg+:IDX_W];
  wire [IDX_W-1:0] abort_commit = commit_index_flat[IDX_W*abort_ring_reg+:IDX_W] & abort_mask;
  wire [IDX_W-1:0] abort_cons = ring_cons[IDX_W*abort_ring_reg+:IDX_W];
  wire abort_index_ok = (abort_index_reg == (abort_index_reg & abort_mask));
  wire              abort_in_ring = (((abort_index_reg - abort_commit) & abort_mask) <
      ((abort_prod - abort_commit) & abort_mask)) && abort_index_ok;
  wire abort_in_table = (((abort_index_reg - abort_cons) & abort_mask) <
      ((abort_commit - abort_cons) & abort_mask)) && abort_index_ok;

  // Find the aborted job in the table
  reg abort_hit;
  reg [JOB_W-1:0] abort_hit_id;
  always @(*) begin
    abort_hit    = 1'b0;
    abort_hit_id = {JOB_W{1'b0}};
    for (job_index = 0; job_index < JOBS; job_index = job_index + 1) begin
      if (entry_state[job_index] != ST_FREE && entry_ring[job_index] == abort_ring_reg &&
          entry_tag[job_index] == abort_index_reg[JOB_W-1:0] && abort_in_table) begin
        abort_hit    = 1'b1;
        abort_hit_id = job_index[JOB_W-1:0];
      end
    end
  end

  wire [1:0] abort_hit_state = entry_state[abort_hit_id];

  // Act only while the table is quiet and the abort bits are cleared
  wire abort_act = abort_busy_reg && !stall && bits_ready;
  // An active job is flagged, so that it completes ABORTED even when its
  // engine finishes before the engine abort arrives. The engine abort goes
  // out for every active job, and an engine that does not hold it ignores it.
  wire abort_flag = abort_act && abort_hit && abort_hit_state == ST_ACTIVE;
  wire abort_ring_set = abort_act && !abort_hit && abort_in_ring;
  wire abort_found = abort_flag || abort_ring_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_busy_reg   <= 1'b0;
      abort_status_reg <= ABORT_IDLE;
      abort_done_reg   <= 1'b0;
      abort_ring_reg   <= {RING_W{1'b0}};
      abort_index_reg  <= {IDX_W{1'b0}};
    end else begin
      abort_done_reg <= abort_act;
      if (abort_req_valid) begin
        abort_busy_reg  <= 1'b1;
        abort_ring_reg  <= abort_req_ring;
        abort_index_reg <= abort_req_index;
      end else if (abort_act) begin
        abort_busy_reg <= 1'b0;
      end

      // Show the latest result, or in progress while a request is held
      if (abort_req_valid) begin
        abort_status_reg <= ABORT_BUSY;
      end else if (abort_act) begin
        abort_status_reg <= abort_found ? ABORT_FOUND : ABORT_NOT_FOUND;
      end
    end
  end

  ogc_jobq_abort_bits #(
      .INDEX_W(ABORT_INDEX_W)
  ) u_abort_bits (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (bits_ready),
      .set_en     (abort_ring_set),
      .set_ring   (abort_ring_reg),
      .set_index  (abort_index_reg),
      .clear_en   (commit),
      .clear_ring (commit_ring),
      .clear_index(commit_index),
      .read_valid (commit_abort_valid),
      .read_bit   (commit_abort)
  );

  // Engine aborts, in the cycle the job's abort bit is set. A job still
  // offered is withdrawn then, so an engine never takes an aborted job.
  reg             dec_abort_reg;
  reg             enc_abort_reg;
  reg [JOB_W-1:0] engine_abort_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_abort_reg <= 1'b0;
      enc_abort_reg <= 1'b0;
    end else begin
      dec_abort_reg <= abort_flag && !entry_enc[abort_hit_id];
      enc_abort_reg <= abort_flag && entry_enc[abort_hit_id];
    end
  end

  always @(posedge clk) begin
    if (abort_flag) begin
      engine_abort_id_reg <= abort_hit_id;
    end
  end

  assign dec_abort_valid  = rst_n && dec_abort_reg;
  assign dec_abort_id     = engine_abort_id_reg;
  assign enc_abort_valid  = rst_n && enc_abort_reg;
  assign enc_abort_id     = engine_abort_id_reg;
  assign flag_valid       = abort_flag;
  assign flag_id          = abort_hit_id;
  assign abort_status     = abort_status_reg;
  assign abort_done_event = abort_done_reg;

endmodule
