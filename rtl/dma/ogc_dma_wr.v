// DMA write engine

`include "ogc_defines.vh"

module ogc_dma_wr #(
    parameter ADDR_WIDTH  = 40,
    parameter NUM_CLIENTS = 5,
    parameter NUM_SLOTS   = 8,
    parameter B_DEPTH     = 8
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [                NUM_CLIENTS-1:0] wr_cmd_valid,
    output wire [                NUM_CLIENTS-1:0] wr_cmd_ready,
    input  wire [     NUM_CLIENTS*ADDR_WIDTH-1:0] wr_cmd_addr,
    input  wire [ NUM_CLIENTS*`OGC_DMA_LEN_W-1:0] wr_cmd_len,
    input  wire [                NUM_CLIENTS-1:0] wr_data_valid,
    output wire [                NUM_CLIENTS-1:0] wr_data_ready,
    input  wire [NUM_CLIENTS*`OGC_AXI_DATA_W-1:0] wr_data,
    input  wire [                NUM_CLIENTS-1:0] wr_data_last,
    output wire [                NUM_CLIENTS-1:0] wr_done_valid,
    output wire [                NUM_CLIENTS-1:0] wr_done_err,
    output wire                                   wr_err_event,
    output wire [              `OGC_AXI_ID_W-1:0] m_axi_awid,
    output wire [                 ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                            7:0] m_axi_awlen,
    output wire [                            2:0] m_axi_awsize,
    output wire [                            1:0] m_axi_awburst,
    output wire                                   m_axi_awvalid,
    input  wire                                   m_axi_awready,
    output wire [            `OGC_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [            `OGC_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                                   m_axi_wlast,
    output wire                                   m_axi_wvalid,
    input  wire                                   m_axi_wready,
    input  wire [              `OGC_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                            1:0] m_axi_bresp,
    input  wire                                   m_axi_bvalid,
    output wire                                   m_axi_bready
);

  localparam DATA_W = `OGC_AXI_DATA_W;
  localparam STRB_W = `OGC_AXI_STRB_W;
  localparam ID_W = `OGC_AXI_ID_W;
  localparam LEN_W = `OGC_DMA_LEN_W;
  localparam BAW = ADDR_WIDTH - 4;
  localparam BEATS_W = LEN_W - 3;
  localparam BURST_W = 5;
  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam QPTR_W = SLOT_W + 1;
  localparam BUF_AW = SLOT_W + 4;
  localparam CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;

  // Per-client signals gathered for the shared logic
  wire [NUM_CLIENTS-1:0] alloc_req;
  wire [NUM_CLIENTS-1:0] alloc_grant;
  wire [NUM_CLIENTS-1:0] gather_req;
  wire [NUM_CLIENTS-1:0] gather_grant;
  wire [NUM_CLIENTS-1:0] gather_flush_flat;
  wire [NUM_CLIENTS-1:0] gather_end_flat;
  wire [NUM_CLIENTS*BUF_AW-1:0] gather_addr_flat;
  wire [NUM_CLIENTS*4-1:0] gather_offset_flat;
  wire [NUM_CLIENTS*DATA_W-1:0] carry_flat;
  wire [NUM_CLIENTS-1:0] start_flat;
  wire [NUM_CLIENTS*BAW-1:0] start_addr_flat;
  wire [NUM_CLIENTS*BURST_W-1:0] start_beats_flat;
  wire [NUM_CLIENTS*BEATS_W-1:0] start_left_flat;
  wire [BAW-1:0] start_step_addr;
  wire [BEATS_W-1:0] start_step_left;
  wire [NUM_CLIENTS*4-1:0] start_first_lane_flat;
  wire [NUM_CLIENTS*4-1:0] start_last_lane_flat;
  wire [NUM_CLIENTS-1:0] start_cmd_last_flat;
  wire [NUM_CLIENTS-1:0] b_fifo_in_ready;
  wire [NUM_CLIENTS-1:0] b_fifo_out;

  // Slot pool
  reg [NUM_SLOTS-1:0] free_reg;
  wire [NUM_SLOTS-1:0] free_first;
  reg [SLOT_W-1:0] alloc_slot;
  wire any_free = |free_reg;
  reg [NUM_SLOTS-1:0] release_onehot;

  // Burst descriptors by slot
  reg [CLIENT_W-1:0] meta_client_reg[0:NUM_SLOTS-1];
  reg [BAW-1:0] meta_addr_reg[0:NUM_SLOTS-1];
  reg [BURST_W-1:0] meta_beats_reg[0:NUM_SLOTS-1];
  reg [3:0] meta_first_lane_reg[0:NUM_SLOTS-1];
  reg [3:0] meta_last_lane_reg[0:NUM_SLOTS-1];
  reg meta_cmd_last_reg[0:NUM_SLOTS-1];

  // Issue queue of gathered slots, AW pointer runs ahead of the W pointer
  reg [SLOT_W-1:0] queue_reg[0:NUM_SLOTS-1];
  reg [QPTR_W-1:0] tail_ptr_reg;
  reg [QPTR_W-1:0] aw_ptr_reg;
  reg [QPTR_W-1:0] w_ptr_reg;

  // Gather port
  reg [BUF_AW-1:0] buf_wr_addr;
  reg [DATA_W-1:0] gather_data;
  reg [DATA_W-1:0] gather_carry;
  reg [3:0] gather_offset;
  reg gather_end;
  reg [SLOT_W-1:0] gather_slot;
  wire buf_wr_en = |gather_grant;
  wire [2*DATA_W-1:0] gather_pair = {gather_data, gather_carry} << {gather_offset, 3'b000};
  integer client;
  integer slot;

  // AW and W stages
  reg awvalid_reg;
  reg [ID_W-1:0] awid_reg;
  reg [BAW-1:0] awaddr_reg;
  reg [BURST_W-1:0] awbeats_reg;
  reg w_active_reg;
  reg [SLOT_W-1:0] w_slot_reg;
  reg [3:0] w_beat_reg;
  reg [3:0] w_final_reg;
  reg [3:0] w_first_lane_reg;
  reg [3:0] w_last_lane_reg;
  reg wvalid_reg;
  reg [STRB_W-1:0] wstrb_reg;
  reg wlast_reg;
  reg [SLOT_W-1:0] w_out_slot_reg;
  wire [DATA_W-1:0] buf_rd_data;
  wire buf_rd_en;
  wire [BUF_AW-1:0] buf_rd_addr;
  wire [SLOT_W-1:0] aw_slot;
  wire [CLIENT_W-1:0] awid_next;
  wire aw_pending;
  wire aw_load;
  reg b_room;

  // B stage
  reg b_valid_reg;
  reg [ID_W-1:0] b_id_reg;
  reg b_err_reg;
  reg wr_err_event_reg;

  // B is never held off
  assign m_axi_bready = rst_n;

  genvar c;
  generate
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin : g_client
      localparam [ID_W-1:0] CLIENT_ID = c;
      localparam [CLIENT_W-1:0] CLIENT_INDEX = c;

      wire [ADDR_WIDTH-1:0] cmd_addr = wr_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH];
      wire [     LEN_W-1:0] cmd_len = wr_cmd_len[c*LEN_W+:LEN_W];
      wire                  cmd_accept = wr_cmd_valid[c] && wr_cmd_ready[c];

      // Command state
      reg                   cmd_active_reg;
      reg  [           3:0] offset_reg;
      reg  [           3:0] last_lane_reg;
      reg                   first_burst_reg;
      reg  [       BAW-1:0] next_addr_reg;
      reg  [   BEATS_W-1:0] mem_left_reg;
      reg  [   BEATS_W-1:0] client_left_reg;
      reg                   flush_reg;
      reg  [    DATA_W-1:0] carry_reg;

      // Burst being gathered
      reg                   slot_valid_reg;
      reg  [    SLOT_W-1:0] slot_reg;
      reg  [           3:0] beat_reg;
      reg  [           3:0] final_beat_reg;

      assign wr_cmd_ready[c] = !cmd_active_reg;

      // Beats of the command in memory and from the client
      wire [LEN_W:0] mem_bytes = {1'b0, cmd_len} + {{(LEN_W - 3) {1'b0}}, cmd_addr[3:0]} + 17'd15;
      wire [LEN_W:0] client_bytes = {1'b0, cmd_len} + 17'd15;
      wire [3:0] end_lane = cmd_addr[3:0] + cmd_len[3:0] - 4'd1;

      // Next burst size from the 4 KiB page and the remaining beats
      wire [8:0] page_left = 9'd256 - {1'b0, next_addr_reg[7:0]};
      wire [BURST_W-1:0] page_cap = (page_left < 9'd16) ? page_left[BURST_W-1:0] : 5'd16;
      wire [BEATS_W-1:0] page_cap_wide = {{(BEATS_W - BURST_W) {1'b0}}, page_cap};
      wire [BURST_W-1:0]  burst_beats = (mem_left_reg < page_cap_wide) ? mem_left_reg[BURST_W-1:0] : page_cap;
      wire [BEATS_W-1:0] burst_beats_wide = {{(BEATS_W - BURST_W) {1'b0}}, burst_beats};
      wire burst_is_last = (mem_left_reg == burst_beats_wide);

      // One beat into the slot. When the buffer ends in a later memory beat than
      // the client's last beat, a final step writes the carried bytes alone.
      wire flush = flush_reg;
      wire step = gather_grant[c];
      wire burst_end = step && (beat_reg == final_beat_reg);
      // Take the next slot a cycle after the burst ends, keeping the gather grant off this path
      wire need_slot = cmd_active_reg && (mem_left_reg != {BEATS_W{1'b0}}) && !slot_valid_reg;
      wire start = need_slot && alloc_grant[c];

      assign gather_req[c] = slot_valid_reg && (flush || wr_data_valid[c]);
      assign wr_data_ready[c] = step && !flush;
      assign alloc_req[c] = need_slot;
      assign gather_flush_flat[c] = flush;
      assign gather_end_flat[c] = burst_end;
      assign gather_addr_flat[c*BUF_AW+:BUF_AW] = {slot_reg, beat_reg};
      assign gather_offset_flat[c*4+:4] = offset_reg;
      assign carry_flat[c*DATA_W+:DATA_W] = carry_reg;

      // Burst descriptor at its start
      assign start_flat[c] = start;
      assign start_addr_flat[c*BAW+:BAW] = next_addr_reg;
      assign start_beats_flat[c*BURST_W+:BURST_W] = burst_beats;
      assign start_left_flat[c*BEATS_W+:BEATS_W] = mem_left_reg;
      assign start_first_lane_flat[c*4+:4] = first_burst_reg ? offset_reg : 4'd0;
      assign start_last_lane_flat[c*4+:4] = burst_is_last ? last_lane_reg : 4'd15;
      assign start_cmd_last_flat[c] = burst_is_last;

      always @(posedge clk) begin
        if (!rst_n) begin
          cmd_active_reg  <= 1'b0;
          offset_reg      <= 4'd0;
          last_lane_reg   <= 4'd0;
          first_burst_reg <= 1'b0;
          next_addr_reg   <= {BAW{1'b0}};
          mem_left_reg    <= {BEATS_W{1'b0}};
          client_left_reg <= {BEATS_W{1'b0}};
          flush_reg       <= 1'b1;
          slot_valid_reg  <= 1'b0;
          slot_reg        <= {SLOT_W{1'b0}};
          beat_reg        <= 4'd0;
          final_beat_reg  <= 4'd0;
        end else begin
          if (cmd_accept) begin
            cmd_active_reg  <= (mem_bytes[LEN_W:4] != {BEATS_W{1'b0}});
            offset_reg      <= cmd_addr[3:0];
            last_lane_reg   <= end_lane;
            first_burst_reg <= 1'b1;
            next_addr_reg   <= cmd_addr[ADDR_WIDTH-1:4];
            mem_left_reg    <= mem_bytes[LEN_W:4];
            client_left_reg <= client_bytes[LEN_W:4];
            flush_reg       <= (client_bytes[LEN_W:4] == {BEATS_W{1'b0}});
          end

          // Take a slot for the next burst
          if (start) begin
            first_burst_reg <= 1'b0;
            next_addr_reg   <= start_step_addr;
            mem_left_reg    <= start_step_left;
            slot_valid_reg  <= 1'b1;
            slot_reg        <= alloc_slot;
            beat_reg        <= 4'd0;
            final_beat_reg  <= burst_beats[3:0] - 4'd1;
          end else if (burst_end) begin
            slot_valid_reg <= 1'b0;
          end else if (step) begin
            beat_reg <= beat_reg + 4'd1;
          end

          if (step && !flush) begin
            client_left_reg <= client_left_reg - 1'b1;
            flush_reg       <= (client_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});
          end

          // Command ends with the last beat of its last burst
          if (burst_end && (mem_left_reg == {BEATS_W{1'b0}})) begin
            cmd_active_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (step && !flush) begin
          carry_reg <= wr_data[c*DATA_W+:DATA_W];
        end
      end

      // Last-burst flags in B order
      wire b_unused_valid;
      wire [$clog2(B_DEPTH):0] b_unused_count;
      wire b_hit = b_valid_reg && (b_id_reg == CLIENT_ID);
      reg err_acc_reg;
      reg done_valid_reg;
      reg done_err_reg;

      ogc_fifo #(
          .WIDTH(1),
          .DEPTH(B_DEPTH)
      ) u_b_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (aw_load && (awid_next == CLIENT_INDEX)),
          .in_ready (b_fifo_in_ready[c]),
          .in_data  (meta_cmd_last_reg[queue_reg[aw_ptr_reg[SLOT_W-1:0]]]),
          .out_valid(b_unused_valid),
          .out_ready(b_hit),
          .out_data (b_fifo_out[c]),
          .count    (b_unused_count)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          err_acc_reg    <= 1'b0;
          done_valid_reg <= 1'b0;
          done_err_reg   <= 1'b0;
        end else begin
          done_valid_reg <= b_hit && b_fifo_out[c];
          done_err_reg   <= b_hit && b_fifo_out[c] && (err_acc_reg || b_err_reg);
          if (b_hit) begin
            err_acc_reg <= !b_fifo_out[c] && (err_acc_reg || b_err_reg);
          end
        end
      end

      wire unused_low = ^{mem_bytes[3:0], client_bytes[3:0], wr_data_last[c], b_unused_valid};

      assign wr_done_valid[c] = done_valid_reg;
      assign wr_done_err[c]   = done_err_reg;
    end
  endgenerate

  // Allocate the lowest free slot, one a cycle
  ogc_arb_fixed #(
      .N(NUM_SLOTS)
  ) u_free_first (
      .req  (free_reg),
      .grant(free_first)
  );

  ogc_arb_rr #(
      .N(NUM_CLIENTS)
  ) u_alloc_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (alloc_req & {NUM_CLIENTS{any_free}}),
      .accept(1'b1),
      .grant (alloc_grant)
  );

  // Pick one client beat a cycle
  ogc_arb_rr #(
      .N(NUM_CLIENTS)
  ) u_gather_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (gather_req),
      .accept(1'b1),
      .grant (gather_grant)
  );

  always @* begin
    b_room        = 1'b0;
    alloc_slot    = {SLOT_W{1'b0}};
    buf_wr_addr   = {BUF_AW{1'b0}};
    gather_data   = {DATA_W{1'b0}};
    gather_carry  = {DATA_W{1'b0}};
    gather_offset = 4'd0;
    gather_end    = 1'b0;
    gather_slot   = {SLOT_W{1'b0}};
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (free_first[slot]) begin
        alloc_slot = slot[SLOT_W-1:0];
      end
    end
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (awid_next == client[CLIENT_W-1:0]) begin
        b_room = b_fifo_in_ready[client];
      end
      if (gather_grant[client]) begin
        buf_wr_addr   = gather_addr_flat[client*BUF_AW+:BUF_AW];
        gather_data   = gather_flush_flat[client] ? {DATA_W{1'b0}} : wr_data[client*DATA_W+:DATA_W];
        gather_carry  = carry_flat[client*DATA_W+:DATA_W];
        gather_offset = gather_offset_flat[client*4+:4];
        gather_end    = gather_end_flat[client];
        gather_slot   = gather_addr_flat[client*BUF_AW+4+:SLOT_W];
      end
    end
  end

  // Slot buffer, client bytes shifted up to the start offset
  ogc_ram_1r1w #(
      .DEPTH(NUM_SLOTS * 16),
      .WIDTH(DATA_W)
  ) u_buf (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(gather_pair[2*DATA_W-1:DATA_W]),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // Select the starting burst and step its client with one shared adder
  reg [CLIENT_W-1:0] start_client;
  reg [     BAW-1:0] start_addr;
  reg [ BURST_W-1:0] start_beats;
  reg [ BEATS_W-1:0] start_left;
  reg [         3:0] start_first_lane;
  reg [         3:0] start_last_lane;
  reg                start_cmd_last;

  always @* begin
    start_client     = {CLIENT_W{1'b0}};
    start_addr       = {BAW{1'b0}};
    start_beats      = {BURST_W{1'b0}};
    start_left       = {BEATS_W{1'b0}};
    start_first_lane = 4'd0;
    start_last_lane  = 4'd0;
    start_cmd_last   = 1'b0;
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (start_flat[client]) begin
        start_client     = client[CLIENT_W-1:0];
        start_addr       = start_addr | start_addr_flat[client*BAW+:BAW];
        start_beats      = start_beats | start_beats_flat[client*BURST_W+:BURST_W];
        start_left       = start_left | start_left_flat[client*BEATS_W+:BEATS_W];
        start_first_lane = start_first_lane | start_first_lane_flat[client*4+:4];
        start_last_lane  = start_last_lane | start_last_lane_flat[client*4+:4];
        start_cmd_last   = start_cmd_last | start_cmd_last_flat[client];
      end
    end
  end

  assign start_step_addr = start_addr + {{(BAW - BURST_W) {1'b0}}, start_beats};
  assign start_step_left = start_left - {{(BEATS_W - BURST_W) {1'b0}}, start_beats};

  // Record each burst descriptor as it starts
  always @(posedge clk) begin
    if (|start_flat) begin
      meta_client_reg[alloc_slot]     <= start_client;
      meta_addr_reg[alloc_slot]       <= start_addr;
      meta_beats_reg[alloc_slot]      <= start_beats;
      meta_first_lane_reg[alloc_slot] <= start_first_lane;
      meta_last_lane_reg[alloc_slot]  <= start_last_lane;
      meta_cmd_last_reg[alloc_slot]   <= start_cmd_last;
    end
  end

  // Queue a slot when its last beat is written
  always @(posedge clk) begin
    if (buf_wr_en && gather_end) begin
      queue_reg[tail_ptr_reg[SLOT_W-1:0]] <= gather_slot;
    end
  end

  // AW from the queue, once the client can take another B
  assign aw_slot = queue_reg[aw_ptr_reg[SLOT_W-1:0]];
  assign awid_next = meta_client_reg[aw_slot];
  assign aw_pending = (aw_ptr_reg != tail_ptr_reg);
  assign aw_load = aw_pending && b_room && (!awvalid_reg || m_axi_awready);

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (!awvalid_reg || m_axi_awready) begin
      awvalid_reg <= aw_load;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      awid_reg    <= {{(ID_W - CLIENT_W) {1'b0}}, awid_next};
      awaddr_reg  <= meta_addr_reg[aw_slot];
      awbeats_reg <= meta_beats_reg[aw_slot];
    end
  end

  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awid    = awid_reg;
  assign m_axi_awaddr  = {awaddr_reg, 4'd0};
  assign m_axi_awlen   = {3'd0, awbeats_reg - 5'd1};
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;

  // W reads the slot one beat a cycle. The RAM output keeps its last read while
  // W stalls, so WDATA comes straight from the RAM without a register.
  wire              w_advance = !wvalid_reg || m_axi_wready;
  wire [SLOT_W-1:0] w_new_slot = queue_reg[w_ptr_reg[SLOT_W-1:0]];
  wire              w_new = !w_active_reg && (w_ptr_reg != aw_ptr_reg);
  assign buf_rd_en = w_advance && (w_active_reg || w_new);
  wire [SLOT_W-1:0] w_slot = w_active_reg ? w_slot_reg : w_new_slot;
  wire [3:0] w_beat = w_active_reg ? w_beat_reg : 4'd0;
  wire [3:0] w_final = w_active_reg ? w_final_reg : meta_beats_reg[w_new_slot][3:0] - 4'd1;
  wire [3:0] w_first_lane = w_active_reg ? w_first_lane_reg : meta_first_lane_reg[w_new_slot];
  wire [3:0] w_last_lane = w_active_reg ? w_last_lane_reg : meta_last_lane_reg[w_new_slot];
  assign buf_rd_addr = {w_slot, w_beat};
  wire [STRB_W:0] w_upto = ({{STRB_W{1'b0}}, 1'b1} << w_last_lane) << 1;
  wire [STRB_W-1:0] w_head_mask = {STRB_W{1'b1}} << w_first_lane;
  wire [STRB_W-1:0] w_tail_mask = w_upto[STRB_W-1:0] - 1'b1;
  wire [STRB_W-1:0] w_strb = ((w_beat == 4'd0) ? w_head_mask : {STRB_W{1'b1}}) &
                             ((w_beat == w_final) ? w_tail_mask : {STRB_W{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      w_active_reg <= 1'b0;
      wvalid_reg   <= 1'b0;
      w_ptr_reg    <= {QPTR_W{1'b0}};
    end else if (w_advance) begin
      wvalid_reg   <= buf_rd_en;
      w_active_reg <= buf_rd_en && (w_beat != w_final);
      if (w_new) begin
        w_ptr_reg <= w_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (buf_rd_en) begin
      w_slot_reg       <= w_slot;
      w_beat_reg       <= w_beat + 4'd1;
      w_final_reg      <= w_final;
      w_first_lane_reg <= w_first_lane;
      w_last_lane_reg  <= w_last_lane;
      w_out_slot_reg   <= w_slot;
      wstrb_reg        <= w_strb;
      wlast_reg        <= (w_beat == w_final);
    end
  end

  assign m_axi_wvalid = wvalid_reg;
  assign m_axi_wdata  = buf_rd_data;
  assign m_axi_wstrb  = wstrb_reg;
  assign m_axi_wlast  = wlast_reg;

  // Queue pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_ptr_reg <= {QPTR_W{1'b0}};
      aw_ptr_reg   <= {QPTR_W{1'b0}};
    end else begin
      if (buf_wr_en && gather_end) begin
        tail_ptr_reg <= tail_ptr_reg + 1'b1;
      end
      if (aw_load) begin
        aw_ptr_reg <= aw_ptr_reg + 1'b1;
      end
    end
  end

  // Free a slot when its last W beat is taken
  always @* begin
    release_onehot = {NUM_SLOTS{1'b0}};
    if (wvalid_reg && m_axi_wready && wlast_reg) begin
      release_onehot[w_out_slot_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {NUM_SLOTS{1'b1}};
    end else begin
      free_reg <= (free_reg & ~(free_first &{NUM_SLOTS{|alloc_grant}})) | release_onehot;
    end
  end

  // Register B and report errors
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg      <= 1'b0;
      wr_err_event_reg <= 1'b0;
    end else begin
      b_valid_reg      <= m_axi_bvalid;
      wr_err_event_reg <= b_valid_reg && b_err_reg;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid) begin
      b_id_reg  <= m_axi_bid;
      b_err_reg <= m_axi_bresp[1];
    end
  end

  assign wr_err_event = wr_err_event_reg;

  // Only the error bit of BRESP matters
  wire unused_resp = ^{m_axi_bresp[0], gather_pair[DATA_W-1:0], w_upto[STRB_W]};

endmodule
