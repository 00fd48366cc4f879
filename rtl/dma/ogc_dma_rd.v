// DMA read engine

`include "ogc_defines.vh"

module ogc_dma_rd #(
    parameter ADDR_WIDTH  = 40,
    parameter NUM_CLIENTS = 5,
    parameter BUF_DEPTHS  = 40'h10_00_20_40_10,
    parameter CMD_DEPTH   = 2,
    parameter OUT_DEPTHS  = 10'b01_00_01_10_01
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [                NUM_CLIENTS-1:0] rd_cmd_valid,
    output wire [                NUM_CLIENTS-1:0] rd_cmd_ready,
    input  wire [     NUM_CLIENTS*ADDR_WIDTH-1:0] rd_cmd_addr,
    input  wire [ NUM_CLIENTS*`OGC_DMA_LEN_W-1:0] rd_cmd_len,
    output wire [                NUM_CLIENTS-1:0] rd_data_valid,
    input  wire [                NUM_CLIENTS-1:0] rd_data_ready,
    output wire [NUM_CLIENTS*`OGC_AXI_DATA_W-1:0] rd_data,
    output wire [                NUM_CLIENTS-1:0] rd_data_last,
    output wire [                NUM_CLIENTS-1:0] rd_data_err,
    output wire                                   rd_err_event,
    output wire [              `OGC_AXI_ID_W-1:0] m_axi_arid,
    output wire [                 ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                            7:0] m_axi_arlen,
    output wire [                            2:0] m_axi_arsize,
    output wire [                            1:0] m_axi_arburst,
    output wire                                   m_axi_arvalid,
    input  wire                                   m_axi_arready,
    input  wire [              `OGC_AXI_ID_W-1:0] m_axi_rid,
    input  wire [            `OGC_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                            1:0] m_axi_rresp,
    input  wire                                   m_axi_rlast,
    input  wire                                   m_axi_rvalid,
    output wire                                   m_axi_rready
);

  localparam DATA_W = `OGC_AXI_DATA_W;
  localparam ID_W = `OGC_AXI_ID_W;
  localparam LEN_W = `OGC_DMA_LEN_W;
  localparam BAW = ADDR_WIDTH - 4;
  localparam BEATS_W = LEN_W - 3;
  localparam BURST_W = 5;
  localparam OUT_W = DATA_W + 2;
  localparam CMD_W = 4 + LEN_W;
  localparam AR_W = ID_W + BAW + BURST_W;
  localparam MAX_OUT = `OGC_MAX_RD_OUTSTANDING;
  localparam OUT_CNT_W = $clog2(MAX_OUT + 1);
  localparam CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;

  // Receive buffer partition, 8 bits of depth per client
  function integer depth_of;
    input integer client;
    begin
      depth_of = {24'd0, BUF_DEPTHS[8*client+:8]};
    end
  endfunction

  function integer base_of;
    input integer client;
    integer index;
    begin
      base_of = 0;
      for (index = 0; index < client; index = index + 1) begin
        base_of = base_of + depth_of(index);
      end
    end
  endfunction

  // Output queue depth, 2 bits per client: 2 gives one beat a cycle, 1 gives half
  function integer out_depth_of;
    input integer client;
    begin
      out_depth_of = {30'd0, OUT_DEPTHS[2*client+:2]};
    end
  endfunction

  localparam BUF_TOTAL = base_of(NUM_CLIENTS);
  localparam BUF_AW = (BUF_TOTAL > 1) ? $clog2(BUF_TOTAL) : 1;

  // Per-client signals gathered for the shared logic
  wire    [        NUM_CLIENTS-1:0] ar_req;
  wire    [        NUM_CLIENTS-1:0] ar_grant;
  wire    [    NUM_CLIENTS*BAW-1:0] ar_addr_flat;
  wire    [NUM_CLIENTS*BURST_W-1:0] ar_beats_flat;
  wire    [        NUM_CLIENTS-1:0] sched_req;
  wire    [        NUM_CLIENTS-1:0] sched_grant;
  wire    [        NUM_CLIENTS-1:0] sched_read_flat;
  wire    [        NUM_CLIENTS-1:0] sched_emit_flat;
  wire    [        NUM_CLIENTS-1:0] sched_last_flat;
  wire    [      NUM_CLIENTS*4-1:0] sched_offset_flat;
  wire    [      NUM_CLIENTS*4-1:0] sched_tail_flat;
  wire    [ NUM_CLIENTS*BUF_AW-1:0] sched_addr_flat;
  wire    [ NUM_CLIENTS*BUF_AW-1:0] fill_addr_flat;
  wire    [        NUM_CLIENTS-1:0] fill_hit_flat;
  wire    [ NUM_CLIENTS*DATA_W-1:0] carry_flat;
  wire    [        NUM_CLIENTS-1:0] burst_err_flat;

  // AR issue state
  reg                               arvalid_reg;
  reg     [          OUT_CNT_W-1:0] outstanding_reg;
  reg     [               AR_W-1:0] ar_next;
  reg     [                BAW-1:0] ar_sel_addr;
  reg     [            BURST_W-1:0] ar_sel_beats;
  wire                              ar_skid_ready;
  wire                              ar_free = !arvalid_reg || ar_skid_ready;
  wire                              ar_room = ar_free && (outstanding_reg < MAX_OUT);
  wire                              ar_issue = |ar_grant;

  // R beats go straight into the buffer
  wire                              r_valid = m_axi_rvalid && m_axi_rready;
  wire                              r_err = m_axi_rresp[1];
  reg                               rd_err_event_reg;

  // Shared realign stage
  reg                               s1_valid_reg;
  reg     [           CLIENT_W-1:0] s1_client_reg;
  reg                               s1_read_reg;
  reg                               s1_emit_reg;
  reg                               s1_last_reg;
  reg     [                    3:0] s1_offset_reg;
  reg     [                    3:0] s1_tail_reg;

  reg     [             DATA_W-1:0] s1_carry;
  wire    [             DATA_W-1:0] s1_raw;
  wire    [           2*DATA_W-1:0] s1_pair;
  wire    [                   15:0] s1_keep;
  reg     [             DATA_W-1:0] s1_out_data;
  integer                           client;
  integer                           lane;

  // Buffer ports
  reg     [             BUF_AW-1:0] buf_wr_addr;
  reg     [             BUF_AW-1:0] buf_rd_addr;
  wire                              buf_wr_en = r_valid && (|fill_hit_flat);
  wire                              buf_rd_en = |(sched_grant & sched_read_flat);
  wire    [             DATA_W-1:0] buf_rd_data;
  wire                              buf_rd_err;

  // R is never held off, because every burst has its buffer room reserved
  assign m_axi_rready = rst_n;

  assign s1_raw = s1_read_reg ? buf_rd_data : {DATA_W{1'b0}};
  assign s1_pair = {s1_raw, s1_carry} >> {s1_offset_reg, 3'b000};
  assign s1_keep      = (s1_last_reg && (s1_tail_reg != 4'd0)) ? ((16'd1 << s1_tail_reg) - 1'b1) : 16'hffff;

  genvar c;
  generate
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin : g_client
      localparam DEPTH = depth_of(c);
      localparam BASE = base_of(c);
      localparam [ID_W-1:0] CLIENT_ID = c;
      localparam [CLIENT_W-1:0] CLIENT_INDEX = c;

      if (DEPTH == 0) begin : g_none
        wire unused_port = ^{rd_cmd_valid[c], rd_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH], rd_cmd_len[c*LEN_W+:LEN_W], rd_data_ready[c]};

        assign rd_cmd_ready[c]                   = 1'b0;
        assign rd_data_valid[c]                  = 1'b0;
        assign rd_data[c*DATA_W+:DATA_W]         = {DATA_W{1'b0}};
        assign rd_data_last[c]                   = 1'b0;
        assign rd_data_err[c]                    = 1'b0;
        assign ar_req[c]                         = 1'b0;
        assign ar_addr_flat[c*BAW+:BAW]          = {BAW{1'b0}};
        assign ar_beats_flat[c*BURST_W+:BURST_W] = {BURST_W{1'b0}};
        assign sched_req[c]                      = 1'b0;
        assign sched_read_flat[c]                = 1'b0;
        assign sched_emit_flat[c]                = 1'b0;
        assign sched_last_flat[c]                = 1'b0;
        assign sched_offset_flat[c*4+:4]         = 4'd0;
        assign sched_tail_flat[c*4+:4]           = 4'd0;
        assign sched_addr_flat[c*BUF_AW+:BUF_AW] = {BUF_AW{1'b0}};
        assign fill_addr_flat[c*BUF_AW+:BUF_AW]  = {BUF_AW{1'b0}};
        assign fill_hit_flat[c]                  = 1'b0;
        assign carry_flat[c*DATA_W+:DATA_W]      = {DATA_W{1'b0}};
        assign burst_err_flat[c]                 = 1'b0;
      end else begin : g_port
        localparam PTR_W = $clog2(DEPTH);
        localparam CREDIT_W = PTR_W + 1;
        localparam OUT_DEPTH = out_depth_of(c);
        localparam [2:0] OUT_LIMIT = (OUT_DEPTH == 1) ? 3'd1 : 3'd2;

        wire [     ADDR_WIDTH-1:0] cmd_addr = rd_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH];
        wire [          LEN_W-1:0] cmd_len = rd_cmd_len[c*LEN_W+:LEN_W];
        wire                       cmd_fifo_in_ready;
        wire                       cmd_fifo_out_valid;
        wire [          CMD_W-1:0] cmd_fifo_out;
        wire                       cmd_accept = rd_cmd_valid[c] && rd_cmd_ready[c];
        wire                       ra_load;
        wire [$clog2(CMD_DEPTH):0] cmd_unused_count;

        // Splitter state
        reg                        split_active_reg;
        reg  [            BAW-1:0] split_addr_reg;
        reg  [        BEATS_W-1:0] split_left_reg;
        reg  [       CREDIT_W-1:0] credit_reg;

        // Buffer pointers
        reg  [          PTR_W-1:0] fill_ptr_reg;
        reg  [          PTR_W-1:0] drain_ptr_reg;
        reg  [       CREDIT_W-1:0] avail_reg;
        reg                        burst_err_reg;

        // Realign state
        reg                        ra_busy_reg;
        reg                        ra_first_reg;
        reg  [        BEATS_W-1:0] ra_raw_left_reg;
        reg  [        BEATS_W-1:0] ra_out_left_reg;
        reg  [                3:0] ra_offset_reg;
        reg  [                3:0] ra_tail_reg;
        reg  [         DATA_W-1:0] carry_reg;
        reg                        err_acc_reg;

        // Output queue
        wire                       out_unused_ready;
        wire [                1:0] out_count;
        wire [          OUT_W-1:0] out_data;
        wire                       s1_mine = s1_valid_reg && (s1_client_reg == CLIENT_INDEX);
        wire                       out_push = s1_mine && s1_emit_reg;

        // Command handshake
        assign rd_cmd_ready[c] = !split_active_reg && cmd_fifo_in_ready;

        ogc_fifo #(
            .WIDTH(CMD_W),
            .DEPTH(CMD_DEPTH)
        ) u_cmd_fifo (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (cmd_accept),
            .in_ready (cmd_fifo_in_ready),
            .in_data  ({cmd_addr[3:0], cmd_len}),
            .out_valid(cmd_fifo_out_valid),
            .out_ready(ra_load),
            .out_data (cmd_fifo_out),
            .count    (cmd_unused_count)
        );

        // Burst size from the 4 KiB page and the remaining beats
        wire [8:0] page_left = 9'd256 - {1'b0, split_addr_reg[7:0]};
        wire [BURST_W-1:0] page_cap = (page_left < 9'd16) ? page_left[BURST_W-1:0] : 5'd16;
        wire [BURST_W-1:0] burst_beats = (split_left_reg < {{(BEATS_W - BURST_W) {1'b0}}, page_cap}) ?
            split_left_reg[BURST_W-1:0] : page_cap;
        wire [CREDIT_W+BURST_W-1:0] burst_credit_wide = {{CREDIT_W{1'b0}}, burst_beats};
        wire [CREDIT_W-1:0] burst_credit = burst_credit_wide[CREDIT_W-1:0];
        wire ar_take = ar_grant[c];

        // Step each client's own split, so the grant only enables the load
        wire [BAW-1:0] own_step_addr = split_addr_reg + {{(BAW - BURST_W) {1'b0}}, burst_beats};
        wire [BEATS_W-1:0] own_step_left = split_left_reg - {{(BEATS_W - BURST_W) {1'b0}}, burst_beats};

        assign ar_req[c] = split_active_reg && (credit_reg >= burst_credit);
        assign ar_addr_flat[c*BAW+:BAW] = split_addr_reg;
        assign ar_beats_flat[c*BURST_W+:BURST_W] = burst_beats;

        // Raw beats of a command
        wire [LEN_W:0] cmd_raw_bytes = {1'b0, cmd_len} + {{(LEN_W - 3) {1'b0}}, cmd_addr[3:0]} + 17'd15;

        always @(posedge clk) begin
          if (!rst_n) begin
            split_active_reg <= 1'b0;
            split_addr_reg   <= {BAW{1'b0}};
            split_left_reg   <= {BEATS_W{1'b0}};
          end else if (cmd_accept) begin
            split_active_reg <= (cmd_raw_bytes[LEN_W:4] != {BEATS_W{1'b0}});
            split_addr_reg   <= cmd_addr[ADDR_WIDTH-1:4];
            split_left_reg   <= cmd_raw_bytes[LEN_W:4];
          end else if (ar_take) begin
            split_active_reg <= (own_step_left != {BEATS_W{1'b0}});
            split_addr_reg   <= own_step_addr;
            split_left_reg   <= own_step_left;
          end
        end

        // Fill from R
        wire [BUF_AW+PTR_W-1:0] fill_ptr_wide = {{BUF_AW{1'b0}}, fill_ptr_reg};
        wire [BUF_AW+PTR_W-1:0] drain_ptr_wide = {{BUF_AW{1'b0}}, drain_ptr_reg};
        wire fill_hit = (m_axi_rid == CLIENT_ID);
        assign fill_hit_flat[c] = fill_hit;
        assign fill_addr_flat[c*BUF_AW+:BUF_AW] = BASE[BUF_AW-1:0] + fill_ptr_wide[BUF_AW-1:0];
        assign burst_err_flat[c] = burst_err_reg;

        wire fill = r_valid && fill_hit;
        wire drain = sched_grant[c] && sched_read_flat[c];

        always @(posedge clk) begin
          if (!rst_n) begin
            fill_ptr_reg  <= {PTR_W{1'b0}};
            drain_ptr_reg <= {PTR_W{1'b0}};
            avail_reg     <= {CREDIT_W{1'b0}};
            credit_reg    <= DEPTH[CREDIT_W-1:0];
            burst_err_reg <= 1'b0;
          end else begin
            if (fill) begin
              fill_ptr_reg  <= fill_ptr_reg + 1'b1;
              burst_err_reg <= !m_axi_rlast && (burst_err_reg || r_err);
            end
            if (drain) begin
              drain_ptr_reg <= drain_ptr_reg + 1'b1;
            end
            if (fill && !drain) begin
              avail_reg <= avail_reg + 1'b1;
            end else if (drain && !fill) begin
              avail_reg <= avail_reg - 1'b1;
            end
            // Credit returns as a beat is read out. Its entry is written again only by
            // a burst issued later, so the read in flight is safe.
            credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, drain} -
                          (ar_take ? burst_credit : {CREDIT_W{1'b0}});
          end
        end

        // Schedule one realign step
        wire read_step = (ra_raw_left_reg != {BEATS_W{1'b0}});
        wire emit_step = !read_step || !ra_first_reg;
        wire out_pop = rd_data_valid[c] && rd_data_ready[c];
        wire [2:0] out_used = {1'b0, out_count} + {2'b00, s1_mine && s1_emit_reg};
        wire out_room = out_used < OUT_LIMIT + {2'b00, out_pop};
        wire ra_step = sched_grant[c];
        wire ra_end = ra_step && emit_step && (ra_out_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});
        assign ra_load = cmd_fifo_out_valid && (!ra_busy_reg || ra_end);

        assign sched_req[c] = ra_busy_reg && (!read_step || (avail_reg != {CREDIT_W{1'b0}})) && (!emit_step || out_room);
        assign sched_read_flat[c] = read_step;
        assign sched_emit_flat[c] = emit_step;
        assign sched_last_flat[c] = (ra_out_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});
        assign sched_offset_flat[c*4+:4] = ra_offset_reg;
        assign sched_tail_flat[c*4+:4] = ra_tail_reg;
        assign sched_addr_flat[c*BUF_AW+:BUF_AW] = BASE[BUF_AW-1:0] + drain_ptr_wide[BUF_AW-1:0];

        wire [3:0] head_offset = cmd_fifo_out[LEN_W+:4];
        wire [LEN_W-1:0] head_len = cmd_fifo_out[LEN_W-1:0];
        wire [LEN_W:0]   head_raw_bytes = {1'b0, head_len} + {{(LEN_W - 3) {1'b0}}, head_offset} + 17'd15;
        wire [LEN_W:0] head_out_bytes = {1'b0, head_len} + 17'd15;
        wire unused_low = ^{cmd_raw_bytes[3:0], head_raw_bytes[3:0], head_out_bytes[3:0]};

        always @(posedge clk) begin
          if (!rst_n) begin
            ra_busy_reg     <= 1'b0;
            ra_first_reg    <= 1'b0;
            ra_raw_left_reg <= {BEATS_W{1'b0}};
            ra_out_left_reg <= {BEATS_W{1'b0}};
            ra_offset_reg   <= 4'd0;
            ra_tail_reg     <= 4'd0;
          end else if (ra_load) begin
            ra_busy_reg     <= 1'b1;
            ra_first_reg    <= 1'b1;
            ra_raw_left_reg <= head_raw_bytes[LEN_W:4];
            ra_out_left_reg <= head_out_bytes[LEN_W:4];
            ra_offset_reg   <= head_offset;
            ra_tail_reg     <= head_len[3:0];
          end else if (ra_step) begin
            ra_busy_reg <= !ra_end;
            if (read_step) begin
              ra_raw_left_reg <= ra_raw_left_reg - 1'b1;
              ra_first_reg    <= 1'b0;
            end
            if (emit_step) begin
              ra_out_left_reg <= ra_out_left_reg - 1'b1;
            end
          end
        end

        // Carry and error accumulation in the shared stage
        assign carry_flat[c*DATA_W+:DATA_W] = carry_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            err_acc_reg <= 1'b0;
          end else if (s1_mine) begin
            err_acc_reg <= !s1_last_reg && (err_acc_reg || (s1_read_reg && buf_rd_err));
          end
        end

        always @(posedge clk) begin
          if (s1_mine && s1_read_reg) begin
            carry_reg <= buf_rd_data;
          end
        end

        wire [OUT_W-1:0] out_in_data = {
          s1_last_reg, s1_last_reg && (err_acc_reg || (s1_read_reg && buf_rd_err)), s1_out_data
        };

        if (OUT_DEPTH == 1) begin : g_out_reg
          reg             out_valid_reg;
          reg [OUT_W-1:0] out_data_reg;

          assign rd_data_valid[c] = out_valid_reg;
          assign out_data = out_data_reg;
          assign out_count = {1'b0, out_valid_reg};
          assign out_unused_ready = 1'b1;

          always @(posedge clk) begin
            if (!rst_n) begin
              out_valid_reg <= 1'b0;
            end else if (out_push) begin
              out_valid_reg <= 1'b1;
            end else if (rd_data_ready[c]) begin
              out_valid_reg <= 1'b0;
            end
          end

          always @(posedge clk) begin
            if (out_push) begin
              out_data_reg <= out_in_data;
            end
          end
        end else begin : g_out_fifo
          ogc_fifo #(
              .WIDTH(OUT_W),
              .DEPTH(2)
          ) u_out_fifo (
              .clk(clk),
              .rst_n(rst_n),
              .in_valid(out_push),
              .in_ready(out_unused_ready),
              .in_data(out_in_data),
              .out_valid(rd_data_valid[c]),
              .out_ready(rd_data_ready[c]),
              .out_data(out_data),
              .count(out_count)
          );
        end

        assign rd_data[c*DATA_W+:DATA_W] = out_data[DATA_W-1:0];
        assign rd_data_err[c]            = out_data[DATA_W];
        assign rd_data_last[c]           = out_data[DATA_W+1];
      end
    end
  endgenerate

  // Arbitrate read bursts
  ogc_arb_rr #(
      .N(NUM_CLIENTS)
  ) u_ar_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ar_req & {NUM_CLIENTS{ar_room}}),
      .accept(1'b1),
      .grant (ar_grant)
  );

  always @* begin
    ar_sel_addr  = {BAW{1'b0}};
    ar_sel_beats = {BURST_W{1'b0}};
    buf_wr_addr  = {BUF_AW{1'b0}};
    buf_rd_addr  = {BUF_AW{1'b0}};
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (ar_grant[client]) begin
        ar_sel_addr  = ar_sel_addr | ar_addr_flat[client*BAW+:BAW];
        ar_sel_beats = ar_sel_beats | ar_beats_flat[client*BURST_W+:BURST_W];
      end
      if (m_axi_rid == client[ID_W-1:0]) begin
        buf_wr_addr = fill_addr_flat[client*BUF_AW+:BUF_AW];
      end
      if (sched_grant[client]) begin
        buf_rd_addr = sched_addr_flat[client*BUF_AW+:BUF_AW];
      end
    end
  end

  // Step the granted client's splitter with one shared adder
  reg [ID_W-1:0] ar_sel_id;

  always @* begin
    ar_sel_id = {ID_W{1'b0}};
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (ar_grant[client]) begin
        ar_sel_id = client[ID_W-1:0];
      end
    end
    ar_next = {ar_sel_id, ar_sel_addr, ar_sel_beats - 1'b1};
  end


  // AR register, reloaded in the cycle the skid buffer takes it
  reg [AR_W-1:0] ar_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
    end else if (ar_free) begin
      arvalid_reg <= ar_issue;
    end
  end

  always @(posedge clk) begin
    if (ar_issue) begin
      ar_reg <= ar_next;
    end
  end

  // Skid buffer at the port, so ARREADY reaches no issue logic
  wire [AR_W-1:0] ar_port;

  ogc_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arvalid_reg),
      .in_ready (ar_skid_ready),
      .in_data  (ar_reg),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_port)
  );

  assign m_axi_arid    = ar_port[AR_W-1-:ID_W];
  assign m_axi_araddr  = {ar_port[BURST_W+:BAW], 4'd0};
  assign m_axi_arlen   = {3'd0, ar_port[BURST_W-1:0]};
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;

  // Count bursts from issue to their last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUT_CNT_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUT_CNT_W - 1) {1'b0}}, ar_issue} -
                         {{(OUT_CNT_W - 1) {1'b0}}, r_valid && m_axi_rlast};
    end
  end

  // Flag a burst with any errored beat
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_err_event_reg <= 1'b0;
    end else begin
      rd_err_event_reg <= r_valid && m_axi_rlast && (|(fill_hit_flat & burst_err_flat) || r_err);
    end
  end

  assign rd_err_event = rd_err_event_reg;

  // Only the error bit of RRESP matters
  wire unused_resp = m_axi_rresp[0];

  // Receive buffer and its error bits
  ogc_ram_1r1w #(
      .DEPTH(BUF_TOTAL),
      .WIDTH(DATA_W)
  ) u_buf (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(m_axi_rdata),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  ogc_ram_1r1w #(
      .DEPTH(BUF_TOTAL),
      .WIDTH(1)
  ) u_buf_err (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(r_err),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_err)
  );

  // Pick one client step a cycle
  ogc_arb_rr #(
      .N(NUM_CLIENTS)
  ) u_sched_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (sched_req),
      .accept(1'b1),
      .grant (sched_grant)
  );

  reg [CLIENT_W-1:0] grant_index;
  reg                grant_read;
  reg                grant_emit;
  reg                grant_last;
  reg [         3:0] grant_offset;
  reg [         3:0] grant_tail;

  always @* begin
    grant_index  = {CLIENT_W{1'b0}};
    grant_read   = 1'b0;
    grant_emit   = 1'b0;
    grant_last   = 1'b0;
    grant_offset = 4'd0;
    grant_tail   = 4'd0;
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (sched_grant[client]) begin
        grant_index  = client[CLIENT_W-1:0];
        grant_read   = sched_read_flat[client];
        grant_emit   = sched_emit_flat[client];
        grant_last   = sched_emit_flat[client] && sched_last_flat[client];
        grant_offset = sched_offset_flat[client*4+:4];
        grant_tail   = sched_tail_flat[client*4+:4];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= |sched_grant;
    end
  end

  always @(posedge clk) begin
    if (|sched_grant) begin
      s1_client_reg <= grant_index;
      s1_read_reg   <= grant_read;
      s1_emit_reg   <= grant_emit;
      s1_last_reg   <= grant_last;
      s1_offset_reg <= grant_offset;
      s1_tail_reg   <= grant_tail;
    end
  end

  // Realign: bytes from the offset of the carried beat, then the new beat
  always @* begin
    s1_carry = {DATA_W{1'b0}};
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (s1_client_reg == client[CLIENT_W-1:0]) begin
        s1_carry = carry_flat[client*DATA_W+:DATA_W];
      end
    end
    for (lane = 0; lane < 16; lane = lane + 1) begin
      s1_out_data[lane*8+:8] = s1_keep[lane] ? s1_pair[lane*8+:8] : 8'd0;
    end
  end

endmodule
