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
  localparam MAX_OUT = `OGC_MAX_RD_OUTSTANDING;
  localparam OUT_CNT_W = $clog2(MAX_OUT + 1);
  localparam CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
  localparam RUN_LIMIT = 4'd15;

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
  wire    [NUM_CLIENTS*BEATS_W-1:0] ar_left_flat;
  wire    [NUM_CLIENTS*BURST_W-1:0] ar_beats_flat;
  wire    [        NUM_CLIENTS-1:0] sched_req;
  wire    [        NUM_CLIENTS-1:0] sched_grant;
  wire    [        NUM_CLIENTS-1:0] sched_ok_flat;
  wire    [        NUM_CLIENTS-1:0] sched_read_flat;
  wire    [        NUM_CLIENTS-1:0] sched_emit_flat;
  wire    [        NUM_CLIENTS-1:0] sched_aligned_flat;
  wire    [        NUM_CLIENTS-1:0] sched_last_flat;
  wire    [      NUM_CLIENTS*4-1:0] sched_offset_flat;
  wire    [      NUM_CLIENTS*4-1:0] sched_tail_flat;
  wire    [ NUM_CLIENTS*BUF_AW-1:0] sched_addr_flat;
  wire    [ NUM_CLIENTS*BUF_AW-1:0] fill_addr_flat;
  wire    [        NUM_CLIENTS-1:0] fill_hit_flat;
  wire    [        NUM_CLIENTS-1:0] burst_err_flat;

  // AR stage. The granted client's split steps a cycle later from these
  // registers, and no burst is granted while AR is valid.
  reg                               arvalid_reg;
  reg     [               ID_W-1:0] ar_id_reg;
  reg     [                BAW-1:0] ar_addr_reg;
  reg     [            BURST_W-1:0] ar_beats_reg;
  reg     [            BEATS_W-1:0] ar_left_reg;
  reg                               ar_step_reg;
  reg     [          OUT_CNT_W-1:0] outstanding_reg;
  wire                              ar_room = !arvalid_reg && (outstanding_reg < MAX_OUT);
  wire                              ar_issue = |ar_grant;
  wire    [                BAW-1:0] ar_next_addr = ar_addr_reg + {{(BAW - BURST_W) {1'b0}}, ar_beats_reg};
  wire    [            BEATS_W-1:0] ar_next_left = ar_left_reg - {{(BEATS_W - BURST_W) {1'b0}}, ar_beats_reg};

  // R beats go straight into the buffer
  wire                              r_valid = m_axi_rvalid && m_axi_rready;
  wire                              r_err = m_axi_rresp[1];
  reg                               rd_err_event_reg;

  // Carry owner: the client whose read was the last one, so that the carry
  // register holds the beat that client still needs
  reg     [           CLIENT_W-1:0] owner_reg;
  reg                               owner_valid_reg;
  reg     [                    3:0] run_reg;

  // Shared realign stage
  reg                               s1_valid_reg;
  reg     [           CLIENT_W-1:0] s1_client_reg;
  reg                               s1_read_reg;
  reg                               s1_emit_reg;
  reg                               s1_aligned_reg;
  reg                               s1_last_reg;
  reg     [                    3:0] s1_offset_reg;
  reg     [                    3:0] s1_tail_reg;
  reg     [             DATA_W-1:0] carry_reg;
  wire    [             DATA_W-1:0] s1_raw;
  wire    [           2*DATA_W-1:0] s1_pair;
  wire    [             DATA_W-1:0] s1_joined;
  wire    [                   15:0] s1_keep;
  reg     [             DATA_W-1:0] s1_out_data;
  integer                           client;
  integer                           lane;

  // Buffer ports
  reg     [             BUF_AW-1:0] buf_wr_addr;
  reg     [             BUF_AW-1:0] buf_rd_addr;
  wire                              buf_wr_en = r_valid && (|fill_hit_flat);
  wire    [        NUM_CLIENTS-1:0] sched_step = sched_grant & sched_ok_flat;
  wire                              buf_rd_en = |(sched_step & sched_read_flat);
  wire    [             DATA_W-1:0] buf_rd_data;

  // R is never held off, because every burst has its buffer room reserved
  assign m_axi_rready = rst_n;

  assign s1_raw = s1_read_reg ? buf_rd_data : {DATA_W{1'b0}};
  assign s1_pair = {s1_raw, carry_reg} >> {s1_offset_reg, 3'b000};
  assign s1_joined = s1_aligned_reg ? buf_rd_data : s1_pair[DATA_W-1:0];
  assign s1_keep = (s1_last_reg && (s1_tail_reg != 4'd0)) ? ((16'd1 << s1_tail_reg) - 1'b1) : 16'hffff;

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
        assign ar_left_flat[c*BEATS_W+:BEATS_W]  = {BEATS_W{1'b0}};
        assign ar_beats_flat[c*BURST_W+:BURST_W] = {BURST_W{1'b0}};
        assign sched_req[c]                      = 1'b0;
        assign sched_ok_flat[c]                  = 1'b0;
        assign sched_read_flat[c]                = 1'b0;
        assign sched_emit_flat[c]                = 1'b0;
        assign sched_aligned_flat[c]             = 1'b0;
        assign sched_last_flat[c]                = 1'b0;
        assign sched_offset_flat[c*4+:4]         = 4'd0;
        assign sched_tail_flat[c*4+:4]           = 4'd0;
        assign sched_addr_flat[c*BUF_AW+:BUF_AW] = {BUF_AW{1'b0}};
        assign fill_addr_flat[c*BUF_AW+:BUF_AW]  = {BUF_AW{1'b0}};
        assign fill_hit_flat[c]                  = 1'b0;
        assign burst_err_flat[c]                 = 1'b0;
      end else begin : g_port
        localparam PTR_W = $clog2(DEPTH);
        localparam CREDIT_W = PTR_W + 1;
        localparam OUT_DEPTH = out_depth_of(c);
        localparam [2:0] OUT_LIMIT = (OUT_DEPTH == 1) ? 3'd1 : 3'd2;
        // An unaligned command keeps one beat for its carry, so its bursts
        // must leave that entry free or a 16-beat share would wait forever
        localparam [BURST_W-1:0] HELD_CAP = (DEPTH > 16) ? 5'd16 : DEPTH[BURST_W-1:0] - 5'd1;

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
        reg                        split_unaligned_reg;
        reg  [            BAW-1:0] split_addr_reg;
        reg  [        BEATS_W-1:0] split_left_reg;
        reg  [       CREDIT_W-1:0] credit_reg;

        // Buffer pointers
        reg  [          PTR_W-1:0] fill_ptr_reg;
        reg  [          PTR_W-1:0] drain_ptr_reg;
        reg  [       CREDIT_W-1:0] avail_reg;
        reg                        burst_err_reg;
        reg                        cmd_err_reg;

        // Realign state
        reg                        ra_busy_reg;
        reg                        ra_first_reg;
        reg                        ra_extra_reg;
        reg  [        BEATS_W-1:0] ra_left_reg;
        reg  [                3:0] ra_offset_reg;
        reg  [                3:0] ra_tail_reg;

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

        // Burst size from the 4 KiB page, the remaining beats and the share
        wire [8:0] page_left = 9'd256 - {1'b0, split_addr_reg[7:0]};
        wire [BURST_W-1:0] beat_cap = split_unaligned_reg ? HELD_CAP : 5'd16;
        wire [BURST_W-1:0] page_cap = (page_left < {4'd0, beat_cap}) ? page_left[BURST_W-1:0] : beat_cap;
        wire [BURST_W-1:0] burst_beats = (split_left_reg < {{(BEATS_W - BURST_W) {1'b0}}, page_cap}) ?
            split_left_reg[BURST_W-1:0] : page_cap;
        wire [CREDIT_W+BURST_W-1:0] burst_credit_wide = {{CREDIT_W{1'b0}}, burst_beats};
        wire [CREDIT_W-1:0] burst_credit = burst_credit_wide[CREDIT_W-1:0];
        wire ar_take = ar_grant[c];
        wire ar_step = ar_step_reg && (ar_id_reg == CLIENT_ID);

        assign ar_req[c] = split_active_reg && (credit_reg >= burst_credit);
        assign ar_addr_flat[c*BAW+:BAW] = split_addr_reg;
        assign ar_left_flat[c*BEATS_W+:BEATS_W] = split_left_reg;
        assign ar_beats_flat[c*BURST_W+:BURST_W] = burst_beats;

        // Raw beats of a command
        wire [LEN_W:0] cmd_raw_bytes = {1'b0, cmd_len} + {{(LEN_W - 3) {1'b0}}, cmd_addr[3:0]} + 17'd15;

        always @(posedge clk) begin
          if (!rst_n) begin
            split_active_reg    <= 1'b0;
            split_unaligned_reg <= 1'b0;
            split_addr_reg      <= {BAW{1'b0}};
            split_left_reg      <= {BEATS_W{1'b0}};
          end else if (cmd_accept) begin
            split_active_reg    <= (cmd_raw_bytes[LEN_W:4] != {BEATS_W{1'b0}});
            split_unaligned_reg <= (cmd_addr[3:0] != 4'd0);
            split_addr_reg      <= cmd_addr[ADDR_WIDTH-1:4];
            split_left_reg      <= cmd_raw_bytes[LEN_W:4];
          end else if (ar_step) begin
            split_active_reg <= (ar_next_left != {BEATS_W{1'b0}});
            split_addr_reg   <= ar_next_addr;
            split_left_reg   <= ar_next_left;
          end
        end

        // Fill from R
        wire [BUF_AW+PTR_W-1:0] fill_ptr_wide = {{BUF_AW{1'b0}}, fill_ptr_reg};
        wire fill_hit = (m_axi_rid == CLIENT_ID);
        assign fill_hit_flat[c] = fill_hit;
        assign fill_addr_flat[c*BUF_AW+:BUF_AW] = BASE[BUF_AW-1:0] + fill_ptr_wide[BUF_AW-1:0];
        assign burst_err_flat[c] = burst_err_reg;

        wire fill = r_valid && fill_hit;

        // Errors by command: each burst is marked at issue when it ends its
        // command, and the error of a whole command is queued at its last beat
        wire fill_burst_err = cmd_err_reg || burst_err_reg || r_err;
        wire burst_cmd_last;
        wire cmd_err_head;
        wire s1_end = s1_mine && s1_last_reg;
        wire [3:0] unused_last_count;
        wire [2:0] unused_err_count;
        wire unused_last_full;
        wire unused_err_full;
        wire unused_queue = ^{unused_last_count, unused_err_count, unused_last_full, unused_err_full};

        ogc_dma_bitq #(
            .DEPTH(MAX_OUT)
        ) u_burst_last (
            .clk     (clk),
            .rst_n   (rst_n),
            .push    (ar_take),
            .push_bit(split_left_reg == {{(BEATS_W - BURST_W) {1'b0}}, burst_beats}),
            .pop     (fill && m_axi_rlast),
            .head    (burst_cmd_last),
            .full    (unused_last_full),
            .count   (unused_last_count)
        );

        ogc_dma_bitq #(
            .DEPTH(4)
        ) u_cmd_err (
            .clk     (clk),
            .rst_n   (rst_n),
            .push    (fill && m_axi_rlast && burst_cmd_last),
            .push_bit(fill_burst_err),
            .pop     (s1_end),
            .head    (cmd_err_head),
            .full    (unused_err_full),
            .count   (unused_err_count)
        );

        // Classify the next realign step
        wire out_pop = rd_data_valid[c] && rd_data_ready[c];
        wire [2:0] out_used = {1'b0, out_count} + {2'b00, out_push};
        wire room_now = (out_used < OUT_LIMIT);
        wire room_if_taken = rd_data_valid[c] && (out_used == OUT_LIMIT);
        wire aligned = (ra_offset_reg == 4'd0);
        wire last_out = (ra_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});
        wire owned = owner_valid_reg && (owner_reg == CLIENT_INDEX);
        wire step_first = !aligned && ra_first_reg;
        wire step_reload = !aligned && !ra_first_reg && !owned;
        wire step_tail_only = !aligned && !ra_first_reg && owned && last_out && !ra_extra_reg;
        wire step_read = !step_tail_only;
        wire step_advance = step_read && !step_reload;
        wire step_emit = aligned || (!step_first && !step_reload);
        wire step_end = step_emit && last_out;
        wire need_avail = step_advance || (step_reload && !(last_out && !ra_extra_reg));
        wire need_room = step_emit || step_reload;
        // A client whose queue frees only if the beat at its port is taken this
        // cycle asks anyway. The client's ready then only cancels the granted step,
        // because it settles late and must stay off the arbitration.
        wire step_ok = !need_room || room_now || out_pop;
        wire ra_step = sched_grant[c] && step_ok;
        assign ra_load = cmd_fifo_out_valid && (!ra_busy_reg || (ra_step && step_end));

        // Entries given back: a carried beat returns once the beat after it is read
        wire [1:0] step_returns = aligned ? 2'd1 : !step_emit ? 2'd0 : (step_read && last_out) ? 2'd2 : 2'd1;
        wire [CREDIT_W+1:0] returns_wide = {{CREDIT_W{1'b0}}, step_returns};
        wire drain = ra_step && step_advance;
        wire [CREDIT_W-1:0] credit_taken = credit_reg - (ar_take ? burst_credit : {CREDIT_W{1'b0}});
        wire [CREDIT_W-1:0] credit_stepped = credit_taken + returns_wide[CREDIT_W-1:0];
        wire [PTR_W-1:0] held_ptr = drain_ptr_reg - 1'b1;
        wire [PTR_W-1:0] read_ptr = step_reload ? held_ptr : drain_ptr_reg;
        wire [BUF_AW+PTR_W-1:0] read_ptr_wide = {{BUF_AW{1'b0}}, read_ptr};

        assign sched_req[c] = ra_busy_reg && (!need_avail || (avail_reg != {CREDIT_W{1'b0}})) &&
            (!need_room || room_now || room_if_taken);
        assign sched_ok_flat[c] = step_ok;
        assign sched_read_flat[c] = step_read;
        assign sched_emit_flat[c] = step_emit;
        assign sched_aligned_flat[c] = aligned;
        assign sched_last_flat[c] = step_end;
        assign sched_offset_flat[c*4+:4] = ra_offset_reg;
        assign sched_tail_flat[c*4+:4] = ra_tail_reg;
        assign sched_addr_flat[c*BUF_AW+:BUF_AW] = BASE[BUF_AW-1:0] + read_ptr_wide[BUF_AW-1:0];

        always @(posedge clk) begin
          if (!rst_n) begin
            fill_ptr_reg  <= {PTR_W{1'b0}};
            drain_ptr_reg <= {PTR_W{1'b0}};
            avail_reg     <= {CREDIT_W{1'b0}};
            credit_reg    <= DEPTH[CREDIT_W-1:0];
            burst_err_reg <= 1'b0;
            cmd_err_reg   <= 1'b0;
          end else begin
            if (fill) begin
              fill_ptr_reg  <= fill_ptr_reg + 1'b1;
              burst_err_reg <= !m_axi_rlast && (burst_err_reg || r_err);
            end
            if (fill && m_axi_rlast) begin
              cmd_err_reg <= !burst_cmd_last && fill_burst_err;
            end
            if (drain) begin
              drain_ptr_reg <= drain_ptr_reg + 1'b1;
            end
            if (fill && !drain) begin
              avail_reg <= avail_reg + 1'b1;
            end else if (drain && !fill) begin
              avail_reg <= avail_reg - 1'b1;
            end
            // An entry returns after its last read is issued, and is written
            // again only by a burst issued later, so the read in flight is safe.
            // The step grant only selects, because it settles late.
            credit_reg <= ra_step ? credit_stepped : credit_taken;
          end
        end

        // Output beats and extra raw beat of the next command
        wire [3:0] head_offset = cmd_fifo_out[LEN_W+:4];
        wire [LEN_W-1:0] head_len = cmd_fifo_out[LEN_W-1:0];
        wire [BEATS_W-1:0] head_out_beats = head_len[LEN_W-1:4] + {{(BEATS_W - 1) {1'b0}}, (head_len[3:0] != 4'd0)};
        wire [4:0] head_last_end = {1'b0, head_len[3:0]} + {1'b0, head_offset};
        wire head_extra = (head_offset != 4'd0) && ((head_len[3:0] == 4'd0) || (head_last_end > 5'd16));
        wire unused_low = ^{cmd_raw_bytes[3:0], cmd_unused_count};

        always @(posedge clk) begin
          if (!rst_n) begin
            ra_busy_reg   <= 1'b0;
            ra_first_reg  <= 1'b0;
            ra_extra_reg  <= 1'b0;
            ra_left_reg   <= {BEATS_W{1'b0}};
            ra_offset_reg <= 4'd0;
            ra_tail_reg   <= 4'd0;
          end else if (ra_load) begin
            ra_busy_reg   <= 1'b1;
            ra_first_reg  <= 1'b1;
            ra_extra_reg  <= head_extra;
            ra_left_reg   <= head_out_beats;
            ra_offset_reg <= head_offset;
            ra_tail_reg   <= head_len[3:0];
          end else if (ra_step) begin
            ra_busy_reg <= !step_end;
            if (step_first) begin
              ra_first_reg <= 1'b0;
            end
            if (step_emit) begin
              ra_left_reg <= ra_left_reg - 1'b1;
            end
          end
        end

        wire [OUT_W-1:0] out_in_data = {s1_last_reg, s1_last_reg && cmd_err_head, s1_out_data};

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

  reg [     ID_W-1:0] ar_sel_id;
  reg [      BAW-1:0] ar_sel_addr;
  reg [  BEATS_W-1:0] ar_sel_left;
  reg [  BURST_W-1:0] ar_sel_beats;

  always @* begin
    ar_sel_id    = {ID_W{1'b0}};
    ar_sel_addr  = {BAW{1'b0}};
    ar_sel_left  = {BEATS_W{1'b0}};
    ar_sel_beats = {BURST_W{1'b0}};
    buf_wr_addr  = {BUF_AW{1'b0}};
    buf_rd_addr  = {BUF_AW{1'b0}};
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (ar_grant[client]) begin
        ar_sel_id    = client[ID_W-1:0];
        ar_sel_addr  = ar_sel_addr | ar_addr_flat[client*BAW+:BAW];
        ar_sel_left  = ar_sel_left | ar_left_flat[client*BEATS_W+:BEATS_W];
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

  // Hold AR until the port takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
      ar_step_reg <= 1'b0;
    end else begin
      ar_step_reg <= ar_issue;
      if (ar_issue) begin
        arvalid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        arvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_issue) begin
      ar_id_reg    <= ar_sel_id;
      ar_addr_reg  <= ar_sel_addr;
      ar_left_reg  <= ar_sel_left;
      ar_beats_reg <= ar_sel_beats;
    end
  end

  assign m_axi_arvalid = arvalid_reg;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = {ar_addr_reg, 4'd0};
  assign m_axi_arlen   = {3'd0, ar_beats_reg - 5'd1};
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
  wire unused_resp = ^{m_axi_rresp[0], s1_pair[2*DATA_W-1:DATA_W]};

  // Receive buffer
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

  // Pick one client step a cycle. The client that read last keeps the stage
  // for up to 16 steps, because any other client would first reload its carry.
  wire [NUM_CLIENTS-1:0] rr_grant;
  reg  [NUM_CLIENTS-1:0] owner_onehot;
  wire                   stick = owner_valid_reg && (|(sched_req & owner_onehot)) && (run_reg != RUN_LIMIT);

  always @* begin
    owner_onehot = {NUM_CLIENTS{1'b0}};
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (owner_reg == client[CLIENT_W-1:0]) begin
        owner_onehot[client] = 1'b1;
      end
    end
  end

  ogc_arb_rr #(
      .N(NUM_CLIENTS)
  ) u_sched_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (sched_req),
      .accept(!stick),
      .grant (rr_grant)
  );

  assign sched_grant = stick ? owner_onehot : rr_grant;

  reg [CLIENT_W-1:0] grant_index;
  reg                grant_read;
  reg                grant_emit;
  reg                grant_aligned;
  reg                grant_last;
  reg [         3:0] grant_offset;
  reg [         3:0] grant_tail;

  always @* begin
    grant_index   = {CLIENT_W{1'b0}};
    grant_read    = 1'b0;
    grant_emit    = 1'b0;
    grant_aligned = 1'b0;
    grant_last    = 1'b0;
    grant_offset  = 4'd0;
    grant_tail    = 4'd0;
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (sched_grant[client]) begin
        grant_index   = client[CLIENT_W-1:0];
        grant_read    = sched_read_flat[client];
        grant_emit    = sched_emit_flat[client];
        grant_aligned = sched_aligned_flat[client];
        grant_last    = sched_last_flat[client];
        grant_offset  = sched_offset_flat[client*4+:4];
        grant_tail    = sched_tail_flat[client*4+:4];
      end
    end
  end

  // Track the carry owner and its run of grants
  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg       <= {CLIENT_W{1'b0}};
      owner_valid_reg <= 1'b0;
      run_reg         <= 4'd0;
    end else begin
      if (buf_rd_en) begin
        owner_reg       <= grant_index;
        owner_valid_reg <= 1'b1;
      end
      if (|sched_grant) begin
        run_reg <= stick ? run_reg + 4'd1 : 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= |sched_step;
    end
  end

  always @(posedge clk) begin
    if (|sched_grant) begin
      s1_client_reg  <= grant_index;
      s1_read_reg    <= grant_read;
      s1_emit_reg    <= grant_emit;
      s1_aligned_reg <= grant_aligned;
      s1_last_reg    <= grant_last;
      s1_offset_reg  <= grant_offset;
      s1_tail_reg    <= grant_tail;
    end
  end

  // Keep the buffer output of the cycle before, the owner's carried beat
  always @(posedge clk) begin
    carry_reg <= buf_rd_data;
  end

  // Realign: bytes from the offset of the carried beat, then the new beat
  always @* begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      s1_out_data[lane*8+:8] = s1_keep[lane] ? s1_joined[lane*8+:8] : 8'd0;
    end
  end

endmodule
