// DMA write engine

`include "ogc_defines.vh"

module ogc_dma_wr #(
    parameter ADDR_WIDTH  = 40,
    parameter NUM_CLIENTS = 5,
    parameter NUM_SLOTS   = 8,
    parameter B_DEPTH     = 8,
    parameter CLIENTS     = {NUM_CLIENTS{1'b1}}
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
  localparam BEAT_AW = ADDR_WIDTH - 4;
  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam QPTR_W = SLOT_W + 1;
  localparam BUF_AW = SLOT_W + 4;
  localparam CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;

  // Burst record fields
  localparam M_LAST_LANE = 0;
  localparam M_OFFSET = 4;
  localparam M_CMD_LAST = 8;
  localparam M_FIRST = 9;
  localparam M_BEATS = 10;
  localparam M_CLIENT = 14;
  localparam META_W = M_CLIENT + CLIENT_W;

  // Per-client signals gathered for the shared logic
  wire [NUM_CLIENTS-1:0] alloc_req;
  wire [NUM_CLIENTS-1:0] alloc_grant;
  wire [NUM_CLIENTS-1:0] gather_req;
  wire [NUM_CLIENTS-1:0] gather_grant;
  wire [NUM_CLIENTS-1:0] gather_flush_flat;
  wire [NUM_CLIENTS-1:0] gather_end_flat;
  wire [NUM_CLIENTS*BUF_AW-1:0] gather_addr_flat;
  wire [NUM_CLIENTS*4-1:0] gather_offset_flat;
  wire [NUM_CLIENTS*META_W-1:0] start_meta_flat;
  wire [NUM_CLIENTS*BEAT_AW-1:0] aw_addr_flat;
  wire [NUM_CLIENTS*(SLOT_W+4)-1:0] tail_flat;
  wire [NUM_CLIENTS-1:0] b_room_flat;

  // Slot pool
  reg [NUM_SLOTS-1:0] free_reg;
  wire [NUM_SLOTS-1:0] free_first;
  reg [SLOT_W-1:0] alloc_slot;
  wire any_free = |free_reg;
  reg [NUM_SLOTS-1:0] release_onehot;

  // Burst records by slot
  reg [META_W-1:0] meta_reg[0:NUM_SLOTS-1];

  // Issue queue of gathered slots, AW pointer runs ahead of the W pointer
  reg [SLOT_W-1:0] queue_reg[0:NUM_SLOTS-1];
  reg [QPTR_W-1:0] tail_ptr_reg;
  reg [QPTR_W-1:0] aw_ptr_reg;
  reg [QPTR_W-1:0] w_ptr_reg;

  // Gather port
  reg [BUF_AW-1:0] buf_wr_addr;
  reg [DATA_W-1:0] gather_data;
  reg [3:0] gather_offset;
  reg gather_end;
  reg [SLOT_W-1:0] gather_slot;
  wire buf_wr_en = |gather_grant;
  wire [2*DATA_W-1:0] gather_rot = {gather_data, gather_data} << {gather_offset, 3'b000};
  integer client;
  integer slot;

  // AW stage
  reg awvalid_reg;
  reg [CLIENT_W-1:0] awid_reg;
  reg [BEAT_AW-1:0] awaddr_reg;
  reg [3:0] awlen_reg;
  wire [SLOT_W-1:0] aw_slot;
  wire [META_W-1:0] aw_meta;
  wire [CLIENT_W-1:0] awid_next;
  wire aw_pending;
  wire aw_load;
  reg b_room;
  reg [BEAT_AW-1:0] aw_sel_addr;
  wire [BEAT_AW-1:0] aw_step_addr;

  // W stage
  reg w_active_reg;
  reg w_fetched_reg;
  reg w_prev_valid_reg;
  reg [CLIENT_W-1:0] w_prev_client_reg;
  reg [SLOT_W-1:0] w_slot_reg;
  reg [3:0] w_beat_reg;
  reg [3:0] w_final_reg;
  reg [3:0] w_first_lane_reg;
  reg [3:0] w_last_lane_reg;
  reg [3:0] w_offset_reg;
  reg w_hold_reg;
  reg [CLIENT_W-1:0] w_client_reg;
  reg wvalid_reg;
  reg [STRB_W-1:0] wstrb_reg;
  reg wlast_reg;
  reg [SLOT_W-1:0] w_out_slot_reg;
  reg [3:0] w_out_offset_reg;
  reg w_out_hold_reg;
  reg [DATA_W-1:0] w_carry_reg;
  wire [DATA_W-1:0] buf_rd_data;
  wire buf_rd_en;
  wire [BUF_AW-1:0] buf_rd_addr;
  wire w_tail_set;
  wire w_tail_free;
  wire [CLIENT_W-1:0] w_new_client;
  wire [CLIENT_W-1:0] w_client;
  wire [SLOT_W-1:0] w_slot;
  wire [3:0] w_final;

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
      if (!CLIENTS[c]) begin : g_none
        wire unused_port = ^{wr_cmd_valid[c], wr_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH], wr_cmd_len[c*LEN_W+:LEN_W],
                             wr_data_valid[c], wr_data[c*DATA_W+:DATA_W], wr_data_last[c]};

        assign wr_cmd_ready[c] = 1'b0;
        assign wr_data_ready[c] = 1'b0;
        assign wr_done_valid[c] = 1'b0;
        assign wr_done_err[c] = 1'b0;
        assign gather_req[c] = 1'b0;
        assign alloc_req[c] = 1'b0;
        assign gather_flush_flat[c] = 1'b0;
        assign gather_end_flat[c] = 1'b0;
        assign gather_addr_flat[c*BUF_AW+:BUF_AW] = {BUF_AW{1'b0}};
        assign gather_offset_flat[c*4+:4] = 4'd0;
        assign aw_addr_flat[c*BEAT_AW+:BEAT_AW] = {BEAT_AW{1'b0}};
        assign tail_flat[c*(SLOT_W+4)+:(SLOT_W+4)] = {(SLOT_W + 4) {1'b0}};
        assign start_meta_flat[c*META_W+:META_W] = {META_W{1'b0}};
        assign b_room_flat[c] = 1'b0;
      end else begin : g_port
        ogc_dma_wr_client #(
            .ADDR_WIDTH(ADDR_WIDTH),
            .CLIENT    (c),
            .CLIENT_W  (CLIENT_W),
            .SLOT_W    (SLOT_W),
            .B_DEPTH   (B_DEPTH)
        ) u_client (
            .clk          (clk),
            .rst_n        (rst_n),
            .wr_cmd_valid (wr_cmd_valid[c]),
            .wr_cmd_ready (wr_cmd_ready[c]),
            .wr_cmd_addr  (wr_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH]),
            .wr_cmd_len   (wr_cmd_len[c*LEN_W+:LEN_W]),
            .wr_data_valid(wr_data_valid[c]),
            .wr_data_ready(wr_data_ready[c]),
            .wr_data_last (wr_data_last[c]),
            .wr_done_valid(wr_done_valid[c]),
            .wr_done_err  (wr_done_err[c]),
            .alloc_req    (alloc_req[c]),
            .alloc_grant  (alloc_grant[c]),
            .alloc_slot   (alloc_slot),
            .start_meta   (start_meta_flat[c*META_W+:META_W]),
            .gather_req   (gather_req[c]),
            .gather_grant (gather_grant[c]),
            .gather_flush (gather_flush_flat[c]),
            .gather_end   (gather_end_flat[c]),
            .gather_addr  (gather_addr_flat[c*BUF_AW+:BUF_AW]),
            .gather_offset(gather_offset_flat[c*4+:4]),
            .aw_load      (aw_load),
            .aw_client    (awid_next),
            .aw_cmd_last  (aw_meta[M_CMD_LAST]),
            .aw_step_addr (aw_step_addr),
            .aw_addr      (aw_addr_flat[c*BEAT_AW+:BEAT_AW]),
            .b_room       (b_room_flat[c]),
            .w_tail_set   (w_tail_set),
            .w_client     (w_client),
            .w_slot       (w_slot),
            .w_final      (w_final),
            .tail         (tail_flat[c*(SLOT_W+4)+:(SLOT_W+4)]),
            .b_valid      (b_valid_reg),
            .b_id         (b_id_reg),
            .b_err        (b_err_reg)
        );
      end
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

  // Select the granted clients
  reg [META_W-1:0] start_meta;

  always @* begin
    b_room        = 1'b0;
    alloc_slot    = {SLOT_W{1'b0}};
    buf_wr_addr   = {BUF_AW{1'b0}};
    gather_data   = {DATA_W{1'b0}};
    gather_offset = 4'd0;
    gather_end    = 1'b0;
    gather_slot   = {SLOT_W{1'b0}};
    start_meta    = {META_W{1'b0}};
    aw_sel_addr   = {BEAT_AW{1'b0}};
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (free_first[slot]) begin
        alloc_slot = slot[SLOT_W-1:0];
      end
    end
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (awid_next == client[CLIENT_W-1:0]) begin
        b_room      = b_room_flat[client];
        aw_sel_addr = aw_addr_flat[client*BEAT_AW+:BEAT_AW];
      end
      if (gather_grant[client]) begin
        buf_wr_addr   = gather_addr_flat[client*BUF_AW+:BUF_AW];
        gather_data   = gather_flush_flat[client] ? {DATA_W{1'b0}} : wr_data[client*DATA_W+:DATA_W];
        gather_offset = gather_offset_flat[client*4+:4];
        gather_end    = gather_end_flat[client];
        gather_slot   = gather_addr_flat[client*BUF_AW+4+:SLOT_W];
      end
      if (alloc_grant[client]) begin
        start_meta = start_meta | start_meta_flat[client*META_W+:META_W];
      end
    end
  end

  // Buffer the slots
  //
  // Each client beat is rotated up to the start offset. The bytes that wrap to
  // the bottom belong to the next memory beat and join it on W.
  ogc_ram_1r1w #(
      .DEPTH(NUM_SLOTS * 16),
      .WIDTH(DATA_W)
  ) u_buf (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(gather_rot[2*DATA_W-1:DATA_W]),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // Record each burst as it starts
  always @(posedge clk) begin
    if (|alloc_grant) begin
      meta_reg[alloc_slot] <= start_meta;
    end
  end

  // Queue a slot when its last beat is written
  always @(posedge clk) begin
    if (buf_wr_en && gather_end) begin
      queue_reg[tail_ptr_reg[SLOT_W-1:0]] <= gather_slot;
    end
  end

  // Issue AW once the client can take another B
  assign aw_slot = queue_reg[aw_ptr_reg[SLOT_W-1:0]];
  assign aw_meta = meta_reg[aw_slot];
  assign awid_next = aw_meta[M_CLIENT+:CLIENT_W];
  assign aw_pending = (aw_ptr_reg != tail_ptr_reg);
  assign aw_load = aw_pending && b_room && (!awvalid_reg || m_axi_awready);
  assign aw_step_addr = aw_sel_addr + {{(BEAT_AW - 4) {1'b0}}, aw_meta[M_BEATS+:4]} + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (!awvalid_reg || m_axi_awready) begin
      awvalid_reg <= aw_load;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      awid_reg   <= awid_next;
      awaddr_reg <= aw_sel_addr;
      awlen_reg  <= aw_meta[M_BEATS+:4];
    end
  end

  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awid    = {{(ID_W - CLIENT_W) {1'b0}}, awid_reg};
  assign m_axi_awaddr  = {awaddr_reg, 4'd0};
  assign m_axi_awlen   = {4'd0, awlen_reg};
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;

  // Read the slot one beat a cycle
  //
  // The RAM output keeps its last read while W stalls, so WDATA comes from the
  // RAM and the carry without a register.
  wire              w_advance = !wvalid_reg || m_axi_wready;
  wire [SLOT_W-1:0] w_new_slot = queue_reg[w_ptr_reg[SLOT_W-1:0]];
  wire [META_W-1:0] w_new_meta = meta_reg[w_new_slot];
  wire              w_new = !w_active_reg && (w_ptr_reg != aw_ptr_reg);
  assign w_new_client = w_new_meta[M_CLIENT+:CLIENT_W];

  // A burst that continues an unaligned command takes its low lanes from the
  // last entry of the burst before. When another burst went out in between,
  // that entry is read again first.
  wire w_new_chained = (w_new_meta[M_OFFSET+:4] != 4'd0) && !w_new_meta[M_FIRST];
  wire w_new_follows = w_prev_valid_reg && (w_prev_client_reg == w_new_client);
  wire w_prefetch = w_new && w_new_chained && !w_new_follows && !w_fetched_reg;
  reg [SLOT_W+3:0] w_tail_sel;

  always @* begin
    w_tail_sel = {(SLOT_W + 4) {1'b0}};
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (w_new_client == client[CLIENT_W-1:0]) begin
        w_tail_sel = tail_flat[client*(SLOT_W+4)+:(SLOT_W+4)];
      end
    end
  end

  assign buf_rd_en = w_advance && (w_active_reg || w_new);
  wire w_beat_read = buf_rd_en && !w_prefetch;
  wire w_start = w_beat_read && w_new;
  assign w_slot = w_active_reg ? w_slot_reg : w_new_slot;
  assign w_final = w_active_reg ? w_final_reg : w_new_meta[M_BEATS+:4];
  assign w_client = w_active_reg ? w_client_reg : w_new_client;
  wire [3:0] w_beat = w_active_reg ? w_beat_reg : 4'd0;
  wire [3:0] w_offset = w_active_reg ? w_offset_reg : w_new_meta[M_OFFSET+:4];
  wire [3:0] w_first_lane = w_active_reg ? w_first_lane_reg :
      (w_new_meta[M_FIRST] ? w_new_meta[M_OFFSET+:4] : 4'd0);
  wire [3:0] w_last_lane = w_active_reg ? w_last_lane_reg : w_new_meta[M_LAST_LANE+:4];
  wire w_hold = w_active_reg ? w_hold_reg :
      ((w_new_meta[M_OFFSET+:4] != 4'd0) && !w_new_meta[M_CMD_LAST]);
  assign buf_rd_addr = w_prefetch ? w_tail_sel : {w_slot, w_beat};
  wire [STRB_W:0] w_upto = ({{STRB_W{1'b0}}, 1'b1} << w_last_lane) << 1;
  wire [STRB_W-1:0] w_head_mask = {STRB_W{1'b1}} << w_first_lane;
  wire [STRB_W-1:0] w_tail_mask = w_upto[STRB_W-1:0] - 1'b1;
  wire [STRB_W-1:0] w_strb = ((w_beat == 4'd0) ? w_head_mask : {STRB_W{1'b1}}) &
                             ((w_beat == w_final) ? w_tail_mask : {STRB_W{1'b1}});

  // Note the last entry of a held burst as it is read, and free its slot when
  // the next burst of the command reads its first beat
  assign w_tail_set  = w_beat_read && (w_beat == w_final) && w_hold;
  assign w_tail_free = w_start && w_new_chained;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_active_reg      <= 1'b0;
      w_fetched_reg     <= 1'b0;
      w_prev_valid_reg  <= 1'b0;
      w_prev_client_reg <= {CLIENT_W{1'b0}};
      wvalid_reg        <= 1'b0;
      w_ptr_reg         <= {QPTR_W{1'b0}};
    end else if (w_advance) begin
      wvalid_reg    <= w_beat_read;
      w_active_reg  <= w_beat_read && (w_beat != w_final);
      w_fetched_reg <= w_prefetch;
      if (w_start) begin
        w_ptr_reg         <= w_ptr_reg + 1'b1;
        w_prev_valid_reg  <= 1'b1;
        w_prev_client_reg <= w_new_client;
      end
    end
  end

  always @(posedge clk) begin
    if (w_beat_read) begin
      w_slot_reg       <= w_slot;
      w_beat_reg       <= w_beat + 4'd1;
      w_final_reg      <= w_final;
      w_first_lane_reg <= w_first_lane;
      w_last_lane_reg  <= w_last_lane;
      w_offset_reg     <= w_offset;
      w_hold_reg       <= w_hold;
      w_out_slot_reg   <= w_slot;
      w_out_offset_reg <= w_offset;
      w_out_hold_reg   <= w_hold;
    end
    if (w_start) begin
      w_client_reg <= w_new_client;
    end
  end

  // Reset the strobes and last with the W valid, so that W is known from reset
  always @(posedge clk) begin
    if (!rst_n) begin
      wstrb_reg <= {STRB_W{1'b0}};
      wlast_reg <= 1'b0;
    end else if (w_beat_read) begin
      wstrb_reg <= w_strb;
      wlast_reg <= (w_beat == w_final);
    end
  end

  // Carry the entry read before, for the lanes below the offset
  always @(posedge clk) begin
    if (buf_rd_en) begin
      w_carry_reg <= buf_rd_data;
    end
  end

  // Join the carried low lanes
  wire [STRB_W-1:0] w_low_lanes = ({{(STRB_W - 1) {1'b0}}, 1'b1} << w_out_offset_reg) - 1'b1;
  reg  [DATA_W-1:0] w_joined;
  integer           lane;

  always @* begin
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin
      w_joined[lane*8+:8] = w_low_lanes[lane] ? w_carry_reg[lane*8+:8] : buf_rd_data[lane*8+:8];
    end
  end

  assign m_axi_wvalid = wvalid_reg;
  assign m_axi_wdata  = w_joined;
  assign m_axi_wstrb  = wstrb_reg;
  assign m_axi_wlast  = wlast_reg;

  // Advance the queue pointers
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

  // Free a slot when its last W beat is taken, or a held one when the next
  // burst of its command reads its first beat
  always @* begin
    release_onehot = {NUM_SLOTS{1'b0}};
    if (wvalid_reg && m_axi_wready && wlast_reg && !w_out_hold_reg) begin
      release_onehot[w_out_slot_reg] = 1'b1;
    end
    if (w_tail_free) begin
      release_onehot[w_tail_sel[SLOT_W+3:4]] = 1'b1;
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

  // Mark unused bits
  wire unused_resp = ^{m_axi_bresp[0], gather_rot[DATA_W-1:0], w_upto[STRB_W]};

endmodule
