// Register file

`include "ogc_defines.vh"

module ogc_regs #(
    parameter ADDR_WIDTH  = 40,
    parameter ENABLE_ENC  = 1,
    parameter ENABLE_COMB = 1,
    parameter MAX_L       = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Register slave
    input  wire [         `OGC_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                                 s_axil_awvalid,
    output wire                                 s_axil_awready,
    input  wire [         `OGC_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                          3:0] s_axil_wstrb,
    input  wire                                 s_axil_wvalid,
    output wire                                 s_axil_wready,
    output wire [                          1:0] s_axil_bresp,
    output wire                                 s_axil_bvalid,
    input  wire                                 s_axil_bready,
    input  wire [         `OGC_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                                 s_axil_arvalid,
    output wire                                 s_axil_arready,
    output wire [         `OGC_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                          1:0] s_axil_rresp,
    output wire                                 s_axil_rvalid,
    input  wire                                 s_axil_rready,
    // Ring and completion-ring settings
    output wire [`OGC_NUM_RINGS*ADDR_WIDTH-1:0] ring_base,
    output wire [                         15:0] ring_log2size,
    output wire [                         31:0] ring_prod,
    output wire [           `OGC_NUM_RINGS-1:0] ring_enable,
    output wire [           `OGC_NUM_RINGS-1:0] ring_enable_set,
    output wire [               ADDR_WIDTH-1:0] cq_base,
    output wire [                          3:0] cq_log2size,
    output wire [            `OGC_CQ_IDX_W-1:0] cq_cons,
    output wire                                 abort_req_valid,
    output wire [              `OGC_RING_W-1:0] abort_req_ring,
    output wire [          `OGC_RING_IDX_W-1:0] abort_req_index,
    input  wire                                 abort_req_ready,
    // Job queue status
    input  wire [                         31:0] ring_cons,
    input  wire [           `OGC_NUM_RINGS-1:0] ring_halted,
    input  wire                                 ring_fatal,
    input  wire [            `OGC_CQ_IDX_W-1:0] cq_prod,
    input  wire                                 cpl_event,
    input  wire [            `OGC_STATUS_W-1:0] cpl_status,
    input  wire [           `OGC_NUM_RINGS-1:0] halt_event,
    input  wire                                 fatal_event,
    input  wire                                 fetch_err_event,
    input  wire [                          1:0] abort_status,
    input  wire                                 abort_done_event,
    // Decode cycles and bus errors
    input  wire                                 dec_cycles_valid,
    input  wire                                 retry_event,
    input  wire                                 short_event,
    // Search verdicts, unread without the downlink side
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                 srch_ent_event,
    input  wire                                 srch_early_event,
    input  wire                                 srch_hit_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                         31:0] dec_cycles,
    input  wire                                 rd_err_event,
    input  wire                                 wr_err_event,
    // Combining store settings
    output wire [               ADDR_WIDTH-1:0] comb_base,
    output wire [                         15:0] comb_timeout,
    output wire                                 slot_tick,
    // Combining context reads
    output wire                                 stat_rd_en,
    output wire [          `OGC_COMB_CTX_W-1:0] stat_rd_ctx,
    output wire                                 stat_rd_word,
    input  wire [                         31:0] stat_rd_data,
    output wire                                 irq
);

  localparam NUM_EVENT_COUNTERS = 3;
  localparam CNT_FETCH = 0;
  localparam CNT_RD = 1;
  localparam CNT_WR = 2;
  localparam COUNT_AW = 4;
  // RAM words: completions by status, then retries, search verdicts and
  // short-code decisions. The search counters exist only with the downlink
  // side, and the sweep clears all 16 words in every build.
  localparam [COUNT_AW-1:0] COUNT_HELD_FIRST = 4'd11;
  localparam [COUNT_AW-1:0] COUNT_SHORT_WORD = 4'd15;
  localparam HELD_EVENTS = (ENABLE_ENC != 0) ? 5 : 2;
  localparam [COUNT_AW-1:0] COUNT_LAST_WORD = 4'd15;
  // Keep the high base bits below ADDR_WIDTH
  localparam [31:0] HIGH_MASK = (ADDR_WIDTH >= 64) ? 32'hFFFF_FFFF : (ADDR_WIDTH <= 32) ? 32'd0 :
      ~(32'hFFFF_FFFF << (ADDR_WIDTH - 32));
  localparam [31:0] BUILD_VALUE = {
    `OGC_REG_MAP_VERSION, 8'd0, MAX_L[3:0], 2'b00, ENABLE_COMB[0], ENABLE_ENC[0]
  };

  genvar ring;
  genvar counter;
  integer                        index;

  // Write channel state
  reg                            b_valid_reg;
  reg     [                 1:0] b_resp_reg;

  // Read channel state
  reg                            r_valid_reg;
  reg                            stat_rd_reg;
  reg                            stat_wait_reg;
  reg     [ `OGC_COMB_CTX_W-1:0] stat_ctx_reg;
  reg                            stat_word_reg;
  reg     [                 1:0] r_resp_reg;
  reg     [`OGC_AXIL_DATA_W-1:0] r_data_reg;

  // Register contents
  reg     [      `OGC_IRQ_W-1:0] irq_status_reg;
  reg     [      `OGC_IRQ_W-1:0] irq_mask_reg;
  reg                            irq_reg;
  reg     [                31:4] cq_base_lo_reg;
  reg     [                31:0] cq_base_hi_reg;
  reg     [                 3:0] cq_log2size_reg;
  reg     [   `OGC_CQ_IDX_W-1:0] cq_cons_reg;
  reg     [               31:11] comb_base_lo_reg;
  reg     [                31:0] comb_base_hi_reg;
  reg     [                15:0] comb_timeout_reg;
  reg     [                31:0] last_dec_cycles_reg;
  reg     [                31:6] ring_base_lo_reg     [    0:`OGC_NUM_RINGS-1];
  reg     [                31:0] ring_base_hi_reg     [    0:`OGC_NUM_RINGS-1];
  reg     [                 3:0] ring_log2size_reg    [    0:`OGC_NUM_RINGS-1];
  reg     [ `OGC_RING_IDX_W-1:0] ring_prod_reg        [    0:`OGC_NUM_RINGS-1];
  reg     [  `OGC_NUM_RINGS-1:0] ring_enable_reg;
  reg     [                31:0] event_count_reg      [0:NUM_EVENT_COUNTERS-1];

  // Completion, retry, search and short-code counters, one RAM word each
  reg                            count_sweep_reg;
  reg                            count_write_reg;
  reg     [        COUNT_AW-1:0] count_write_addr_reg;
  reg                            count_missed_reg;
  reg                            count_cleared_reg;
  reg                            count_read_reg;
  reg                            count_read_zero_reg;
  reg     [     HELD_EVENTS-1:0] held_pending_reg;
  wire    [                31:0] count_rd_data;
  wire    [     HELD_EVENTS-1:0] held_event;

  // Hold these events for the counter RAM, in the order they take it
  generate
    if (ENABLE_ENC != 0) begin : g_search_events
      assign held_event = {
        short_event, srch_hit_event, srch_early_event, srch_ent_event, retry_event
      };
    end else begin : g_retry_event
      assign held_event = {short_event, retry_event};
    end
  endgenerate

  // RAM word of each held flag
  function [COUNT_AW-1:0] held_word;
    input integer flag;
    begin
      held_word = (flag == HELD_EVENTS - 1) ? COUNT_SHORT_WORD : COUNT_HELD_FIRST + flag[COUNT_AW-1:0];
    end
  endfunction

  // Counter words kept in the RAM, which leaves out the error counters and,
  // without the downlink side, the search counters
  function ram_word;
    input [COUNT_AW-1:0] word;
    begin
      ram_word = !word[3] || (word == COUNT_HELD_FIRST) || (word == COUNT_SHORT_WORD) ||
          ((ENABLE_ENC != 0) && word > COUNT_HELD_FIRST);
    end
  endfunction

  // Drive the handshakes, all low in reset
  assign s_axil_bvalid = rst_n && b_valid_reg;
  assign s_axil_bresp = b_resp_reg;
  // A read waits while a RAM counter is updated or a count is held, so that it returns the
  // counter as it stands
  assign s_axil_arready = rst_n && !r_valid_reg && !stat_rd_reg && !stat_wait_reg && !count_read_reg &&
      !cpl_event && !(|held_event) && !(|held_pending_reg) && !count_write_reg;
  assign s_axil_rvalid = rst_n && r_valid_reg;
  assign s_axil_rresp = r_resp_reg;
  assign s_axil_rdata = r_data_reg;

  wire                        ar_fire = s_axil_arvalid && s_axil_arready;

  // Hold the offered write
  // The write is taken a cycle after both its address and data are offered, from these
  // flops, so that the port reaches them alone and not the register file. The master holds
  // the address and data until the handshake, so the held copy is the one offered.
  reg                         write_held_reg;
  reg  [`OGC_AXIL_ADDR_W-1:0] write_addr_reg;
  reg  [`OGC_AXIL_DATA_W-1:0] write_data_reg;
  reg  [                 3:0] write_strb_reg;
  wire                        write_go;
  wire                        write_offered = s_axil_awvalid && s_axil_wvalid;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_held_reg <= 1'b0;
    end else if (write_go) begin
      write_held_reg <= 1'b0;
    end else if (write_offered) begin
      write_held_reg <= 1'b1;
    end
  end

  // Capture the address, data and strobes
  always @(posedge clk) begin
    if (write_offered && !write_held_reg) begin
      write_addr_reg <= s_axil_awaddr;
      write_data_reg <= s_axil_wdata;
      write_strb_reg <= s_axil_wstrb;
    end
  end

  // Take the held write, which takes effect in the cycle that it is taken
  wire [`OGC_AXIL_ADDR_W-1:0] write_addr = write_addr_reg;
  wire [`OGC_AXIL_DATA_W-1:0] write_data = write_data_reg;
  wire [3:0] write_strb = write_strb_reg;
  wire [31:0] strb_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };

  // Merge write data into the old value under WSTRB
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Decode an address into a register select
  localparam SEL_NONE = 6'd0;
  localparam SEL_ID = 6'd1;
  localparam SEL_BUILD = 6'd2;
  localparam SEL_IRQ_STATUS = 6'd3;
  localparam SEL_IRQ_MASK = 6'd4;
  localparam SEL_FATAL = 6'd5;
  localparam SEL_CQ_BASE_LO = 6'd6;
  localparam SEL_CQ_BASE_HI = 6'd7;
  localparam SEL_CQ_LOG2SIZE = 6'd8;
  localparam SEL_CQ_PROD = 6'd9;
  localparam SEL_CQ_CONS = 6'd10;
  localparam SEL_ABORT_REQ = 6'd11;
  localparam SEL_ABORT_STATUS = 6'd12;
  localparam SEL_COMB_BASE_LO = 6'd13;
  localparam SEL_COMB_BASE_HI = 6'd14;
  localparam SEL_COMB_TIMEOUT = 6'd15;
  localparam SEL_SLOT_TICK = 6'd16;
  localparam SEL_LAST_DEC = 6'd17;
  localparam SEL_RING = 6'd18;
  localparam SEL_COUNTER = 6'd19;
  localparam SEL_COMB_CTX = 6'd20;

  // Ignore address bits 1:0
  /* verilator lint_off UNUSEDSIGNAL */
  function [5:0] decode_select;
    input [`OGC_AXIL_ADDR_W-1:0] addr;
    reg [`OGC_AXIL_ADDR_W-1:0] word;
    begin
      word = {addr[`OGC_AXIL_ADDR_W-1:2], 2'b00};
      case (word)
        `OGC_REG_ID:           decode_select = SEL_ID;
        `OGC_REG_BUILD:        decode_select = SEL_BUILD;
        `OGC_REG_IRQ_STATUS:   decode_select = SEL_IRQ_STATUS;
        `OGC_REG_IRQ_MASK:     decode_select = SEL_IRQ_MASK;
        `OGC_REG_FATAL:        decode_select = SEL_FATAL;
        `OGC_REG_CQ_BASE_LO:   decode_select = SEL_CQ_BASE_LO;
        `OGC_REG_CQ_BASE_HI:   decode_select = SEL_CQ_BASE_HI;
        `OGC_REG_CQ_LOG2SIZE:  decode_select = SEL_CQ_LOG2SIZE;
        `OGC_REG_CQ_PROD:      decode_select = SEL_CQ_PROD;
        `OGC_REG_CQ_CONS:      decode_select = SEL_CQ_CONS;
        `OGC_REG_ABORT_REQ:    decode_select = SEL_ABORT_REQ;
        `OGC_REG_ABORT_STATUS: decode_select = SEL_ABORT_STATUS;
        `OGC_REG_COMB_BASE_LO: decode_select = SEL_COMB_BASE_LO;
        `OGC_REG_COMB_BASE_HI: decode_select = SEL_COMB_BASE_HI;
        `OGC_REG_COMB_TIMEOUT: decode_select = SEL_COMB_TIMEOUT;
        `OGC_REG_SLOT_TICK:    decode_select = SEL_SLOT_TICK;
        `OGC_REG_LAST_DEC_CYC: decode_select = SEL_LAST_DEC;
        default: begin
          if (word[15:7] == 9'h002 && word[4:0] <= `OGC_RING_STATUS) begin
            decode_select = SEL_RING;
          end else if (word >= `OGC_REG_CNT_BASE && word <= `OGC_REG_CNT_SHORT) begin
            decode_select = SEL_COUNTER;
          end else if (word >= `OGC_REG_COMB_CTX_BASE && word <= `OGC_REG_COMB_CTX_END) begin
            decode_select = SEL_COMB_CTX;
          end else begin
            decode_select = SEL_NONE;
          end
        end
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [5:0] write_select = decode_select(write_addr);

  // Hold back a write that cannot take effect yet
  // An abort request waits until the job queue can take it, and a clear of a
  // RAM counter waits while the counter RAM writes an increment.
  wire [3:0] write_counter = write_addr[5:2];
  wire write_ram_counter = (write_select == SEL_COUNTER) && ram_word(write_counter);
  assign write_go = rst_n && write_held_reg && !b_valid_reg &&
      (write_select != SEL_ABORT_REQ || abort_req_ready) && !(write_ram_counter && count_write_reg);

  assign s_axil_awready = write_go;
  assign s_axil_wready = write_go;
  wire [`OGC_RING_W-1:0] write_ring = write_addr[6:5];
  wire [            4:0] write_field = write_addr[4:0];
  wire                   write_ok = (write_select != SEL_NONE);

  wire [            5:0] read_select = decode_select(s_axil_araddr);
  wire [`OGC_RING_W-1:0] read_ring = s_axil_araddr[6:5];
  wire [            4:0] read_field = s_axil_araddr[4:0];
  wire [            3:0] read_counter = s_axil_araddr[5:2];

  // Answer the write
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_resp_reg  <= `OGC_RESP_OKAY;
    end else if (write_go) begin
      b_valid_reg <= 1'b1;
      b_resp_reg  <= write_ok ? `OGC_RESP_OKAY : `OGC_RESP_SLVERR;
    end else if (b_valid_reg && s_axil_bready) begin
      b_valid_reg <= 1'b0;
    end
  end

  // Select the event counter, without reading past the last one
  reg [31:0] counter_value;
  always @(*) begin
    counter_value = 32'd0;
    for (index = 0; index < NUM_EVENT_COUNTERS; index = index + 1) begin
      if (read_counter == index[3:0] + 4'd8) begin
        counter_value = event_count_reg[index];
      end
    end
  end

  // Select the read value
  reg [31:0] read_value;
  reg [31:0] ring_value;
  always @(*) begin
    case (read_field)
      `OGC_RING_BASE_LO: ring_value = {ring_base_lo_reg[read_ring], 6'd0};
      `OGC_RING_BASE_HI: ring_value = ring_base_hi_reg[read_ring];
      `OGC_RING_LOG2SIZE: ring_value = {28'd0, ring_log2size_reg[read_ring]};
      `OGC_RING_PROD: ring_value = {24'd0, ring_prod_reg[read_ring]};
      `OGC_RING_CONS: ring_value = {24'd0, ring_cons[read_ring*`OGC_RING_IDX_W+:`OGC_RING_IDX_W]};
      `OGC_RING_CTRL: ring_value = {31'd0, ring_enable_reg[read_ring]};
      `OGC_RING_STATUS: ring_value = {30'd0, ring_fatal, ring_halted[read_ring]};
      default: ring_value = 32'd0;
    endcase
    case (read_select)
      SEL_ID:           read_value = `OGC_ID_VALUE;
      SEL_BUILD:        read_value = BUILD_VALUE;
      SEL_IRQ_STATUS:   read_value = {{(32 - `OGC_IRQ_W) {1'b0}}, irq_status_reg};
      SEL_IRQ_MASK:     read_value = {{(32 - `OGC_IRQ_W) {1'b0}}, irq_mask_reg};
      SEL_FATAL:        read_value = {31'd0, ring_fatal};
      SEL_CQ_BASE_LO:   read_value = {cq_base_lo_reg, 4'd0};
      SEL_CQ_BASE_HI:   read_value = cq_base_hi_reg;
      SEL_CQ_LOG2SIZE:  read_value = {28'd0, cq_log2size_reg};
      SEL_CQ_PROD:      read_value = {{(32 - `OGC_CQ_IDX_W) {1'b0}}, cq_prod};
      SEL_CQ_CONS:      read_value = {{(32 - `OGC_CQ_IDX_W) {1'b0}}, cq_cons_reg};
      SEL_ABORT_STATUS: read_value = {30'd0, abort_status};
      SEL_COMB_BASE_LO: read_value = {comb_base_lo_reg, 11'd0};
      SEL_COMB_BASE_HI: read_value = comb_base_hi_reg;
      SEL_COMB_TIMEOUT: read_value = {16'd0, comb_timeout_reg};
      SEL_LAST_DEC:     read_value = last_dec_cycles_reg;
      SEL_RING:         read_value = ring_value;
      SEL_COUNTER:      read_value = counter_value;
      default:          read_value = 32'd0;
    endcase
  end

  // RAM counters answer a cycle later. Counter words past the last one read
  // 0 through the event counter select.
  wire count_read = ar_fire && (read_select == SEL_COUNTER) && ram_word(read_counter);

  // Context reads go to the combining store and answer two cycles later
  wire stat_read = (ENABLE_COMB != 0) && ar_fire && (read_select == SEL_COMB_CTX);

  // Track the context read
  always @(posedge clk) begin
    if (!rst_n) begin
      stat_rd_reg   <= 1'b0;
      stat_wait_reg <= 1'b0;
    end else begin
      stat_rd_reg   <= stat_read;
      stat_wait_reg <= stat_rd_reg;
    end
  end

  // Latch the context address
  always @(posedge clk) begin
    if (stat_read) begin
      stat_ctx_reg  <= s_axil_araddr[7:3];
      stat_word_reg <= s_axil_araddr[2];
    end
  end

  // Answer the read
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_resp_reg  <= `OGC_RESP_OKAY;
    end else if (stat_wait_reg || count_read_reg) begin
      r_valid_reg <= 1'b1;
      r_resp_reg  <= `OGC_RESP_OKAY;
    end else if (ar_fire && !stat_read && !count_read) begin
      r_valid_reg <= 1'b1;
      r_resp_reg  <= (read_select == SEL_NONE) ? `OGC_RESP_SLVERR : `OGC_RESP_OKAY;
    end else if (r_valid_reg && s_axil_rready) begin
      r_valid_reg <= 1'b0;
    end
  end

  // Load the read data, which is not reset because RDATA means nothing while RVALID is low
  always @(posedge clk) begin
    if (stat_wait_reg) begin
      r_data_reg <= stat_rd_data;
    end else if (count_read_reg) begin
      r_data_reg <= count_read_zero_reg ? 32'd0 : count_rd_data;
    end else if (ar_fire && !stat_read && !count_read) begin
      r_data_reg <= read_value;
    end
  end

  // Decode the write strobes
  wire wr_irq_status = write_go && write_select == SEL_IRQ_STATUS;
  wire wr_irq_mask = write_go && write_select == SEL_IRQ_MASK;
  wire wr_cq_base_lo = write_go && write_select == SEL_CQ_BASE_LO;
  wire wr_cq_base_hi = write_go && write_select == SEL_CQ_BASE_HI;
  wire wr_cq_log2size = write_go && write_select == SEL_CQ_LOG2SIZE;
  wire wr_cq_cons = write_go && write_select == SEL_CQ_CONS;
  wire wr_abort_req = write_go && write_select == SEL_ABORT_REQ;
  wire wr_comb_base_lo = (ENABLE_COMB != 0) && write_go && write_select == SEL_COMB_BASE_LO;
  wire wr_comb_base_hi = (ENABLE_COMB != 0) && write_go && write_select == SEL_COMB_BASE_HI;
  wire wr_comb_timeout = (ENABLE_COMB != 0) && write_go && write_select == SEL_COMB_TIMEOUT;
  wire wr_slot_tick = write_go && write_select == SEL_SLOT_TICK;
  wire wr_ring = write_go && write_select == SEL_RING;
  wire wr_counter = write_go && write_select == SEL_COUNTER;

  wire [9:0] abort_word = write_data[9:0] & strb_mask[9:0];

  // Merge the written values under WSTRB
  // Each register keeps only its own field of the merged value.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] irq_mask_new = merge(
      {{(32 - `OGC_IRQ_W) {1'b0}}, irq_mask_reg}, write_data, strb_mask
  );
  wire [31:0] cq_base_lo_new = merge({cq_base_lo_reg, 4'd0}, write_data, strb_mask);
  wire [31:0] cq_log2size_new = merge({28'd0, cq_log2size_reg}, write_data, strb_mask);
  wire [31:0] cq_cons_new = merge(
      {{(32 - `OGC_CQ_IDX_W) {1'b0}}, cq_cons_reg}, write_data, strb_mask
  );
  wire [31:0] comb_base_lo_new = merge({comb_base_lo_reg, 11'd0}, write_data, strb_mask);
  wire [31:0] comb_timeout_new = merge({16'd0, comb_timeout_reg}, write_data, strb_mask);
  /* verilator lint_on UNUSEDSIGNAL */

  // Set and clear the interrupt status, set winning over clear
  wire [`OGC_IRQ_W-1:0] irq_set = {abort_done_event, fatal_event, halt_event, cpl_event};
  wire [`OGC_IRQ_W-1:0] irq_clear = wr_irq_status ? (write_data[`OGC_IRQ_W-1:0] & strb_mask[`OGC_IRQ_W-1:0]) :
      {`OGC_IRQ_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`OGC_IRQ_W{1'b0}};
      irq_mask_reg   <= {`OGC_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (wr_irq_mask) begin
        irq_mask_reg <= irq_mask_new[`OGC_IRQ_W-1:0];
      end
      irq_reg <= |(irq_status_reg & irq_mask_reg);
    end
  end

  // Write the global settings
  always @(posedge clk) begin
    if (!rst_n) begin
      cq_base_lo_reg      <= 28'd0;
      cq_base_hi_reg      <= 32'd0;
      cq_log2size_reg     <= 4'd0;
      cq_cons_reg         <= {`OGC_CQ_IDX_W{1'b0}};
      comb_base_lo_reg    <= 21'd0;
      comb_base_hi_reg    <= 32'd0;
      comb_timeout_reg    <= 16'd0;
      last_dec_cycles_reg <= 32'd0;
    end else begin
      if (wr_cq_base_lo) begin
        cq_base_lo_reg <= cq_base_lo_new[31:4];
      end
      if (wr_cq_base_hi) begin
        cq_base_hi_reg <= merge(cq_base_hi_reg, write_data, strb_mask) & HIGH_MASK;
      end
      if (wr_cq_log2size) begin
        cq_log2size_reg <= cq_log2size_new[3:0];
      end
      if (wr_cq_cons) begin
        cq_cons_reg <= cq_cons_new[`OGC_CQ_IDX_W-1:0];
      end
      if (wr_comb_base_lo) begin
        comb_base_lo_reg <= comb_base_lo_new[31:11];
      end
      if (wr_comb_base_hi) begin
        comb_base_hi_reg <= merge(comb_base_hi_reg, write_data, strb_mask) & HIGH_MASK;
      end
      if (wr_comb_timeout) begin
        comb_timeout_reg <= comb_timeout_new[15:0];
      end
      if (dec_cycles_valid) begin
        last_dec_cycles_reg <= dec_cycles;
      end
    end
  end

  // Write the per-ring settings
  wire [`OGC_NUM_RINGS-1:0] ring_enable_set_pulse;

  generate
    for (ring = 0; ring < `OGC_NUM_RINGS; ring = ring + 1) begin : g_ring
      wire ring_hit = wr_ring && (write_ring == ring);
      wire ctrl_write = ring_hit && write_field == `OGC_RING_CTRL && strb_mask[0];

      assign ring_enable_set_pulse[ring] = ctrl_write && write_data[0];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] base_lo_new = merge({ring_base_lo_reg[ring], 6'd0}, write_data, strb_mask);
      wire [31:0] log2size_new = merge({28'd0, ring_log2size_reg[ring]}, write_data, strb_mask);
      wire [31:0] prod_new = merge({24'd0, ring_prod_reg[ring]}, write_data, strb_mask);
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (!rst_n) begin
          ring_base_lo_reg[ring]  <= 26'd0;
          ring_base_hi_reg[ring]  <= 32'd0;
          ring_log2size_reg[ring] <= 4'd0;
          ring_prod_reg[ring]     <= {`OGC_RING_IDX_W{1'b0}};
          ring_enable_reg[ring]   <= 1'b0;
        end else begin
          if (ring_hit && write_field == `OGC_RING_BASE_LO) begin
            ring_base_lo_reg[ring] <= base_lo_new[31:6];
          end
          if (ring_hit && write_field == `OGC_RING_BASE_HI) begin
            ring_base_hi_reg[ring] <= merge(ring_base_hi_reg[ring], write_data, strb_mask) &
                HIGH_MASK;
          end
          if (ring_hit && write_field == `OGC_RING_LOG2SIZE) begin
            ring_log2size_reg[ring] <= log2size_new[3:0];
          end
          if (ring_hit && write_field == `OGC_RING_PROD) begin
            ring_prod_reg[ring] <= prod_new[`OGC_RING_IDX_W-1:0];
          end
          if (ctrl_write) begin
            ring_enable_reg[ring] <= write_data[0];
          end
        end
      end

      // Pack the ring outputs
      if (ADDR_WIDTH > 32) begin : g_wide
        assign ring_base[ring*ADDR_WIDTH+:ADDR_WIDTH] = {
          ring_base_hi_reg[ring][ADDR_WIDTH-33:0], ring_base_lo_reg[ring], 6'd0
        };
      end else begin : g_narrow
        assign ring_base[ring*ADDR_WIDTH+:ADDR_WIDTH] = {ring_base_lo_reg[ring], 6'd0};
      end
      assign ring_log2size[ring*4+:4] = ring_log2size_reg[ring];
      assign ring_prod[ring*`OGC_RING_IDX_W+:`OGC_RING_IDX_W] = ring_prod_reg[ring];
    end
  endgenerate

  // Count bus errors, each with its own incrementer because their events can
  // fall in one cycle
  reg [NUM_EVENT_COUNTERS-1:0] counter_inc;
  always @(*) begin
    counter_inc[CNT_FETCH] = fetch_err_event;
    counter_inc[CNT_RD]    = rd_err_event;
    counter_inc[CNT_WR]    = wr_err_event;
  end

  generate
    for (counter = 0; counter < NUM_EVENT_COUNTERS; counter = counter + 1) begin : g_counter
      wire        counter_clear = wr_counter && (write_counter == counter + 8);
      wire [32:0] counter_sum = {1'b0, event_count_reg[counter]} + 33'd1;

      // Saturate where the increment carries out. The clear is applied last,
      // off the adder path, and an increment with it counts 1.
      always @(posedge clk) begin
        if (!rst_n) begin
          event_count_reg[counter] <= 32'd0;
        end else if (counter_clear) begin
          event_count_reg[counter] <= {31'd0, counter_inc[counter]};
        end else if (counter_inc[counter] && !counter_sum[32]) begin
          event_count_reg[counter] <= counter_sum[31:0];
        end
      end
    end
  endgenerate

  // Count completions, retries and search verdicts in the counter RAM
  // An increment reads its word and writes it back a cycle later through one
  // incrementer. A read issued while the same word is written returns the word
  // before that write, so the sum then adds 2, and after a clear the result is 1.
  wire count_clear = wr_counter && write_ram_counter && !count_sweep_reg;

  // Hold each retry, search and short-code event, then give it the RAM when
  // no completion takes it, in the order of the list. A clear drops a held
  // count of its word, whose event came before the clear. An event in the
  // cycle of the clear is held after it, so it leaves 1. The three search
  // events of one verdict come together, and verdicts and short-code
  // decisions are far apart, so each is written before its next event.
  wire [HELD_EVENTS-1:0] held_clear;
  wire [HELD_EVENTS-1:0] held_live;
  wire [HELD_EVENTS-1:0] held_issue;
  reg [COUNT_AW-1:0] held_issue_addr;

  generate
    for (counter = 0; counter < HELD_EVENTS; counter = counter + 1) begin : g_held
      localparam [COUNT_AW-1:0] HELD_WORD = held_word(counter);
      assign held_clear[counter] = wr_counter && write_counter == HELD_WORD;
      assign held_live[counter] = held_event[counter] ||
          (held_pending_reg[counter] && !held_clear[counter]);
      if (counter == 0) begin : g_first
        assign held_issue[counter] = held_live[counter] && !cpl_event && !count_sweep_reg;
      end else begin : g_next
        assign held_issue[counter] = held_live[counter] && !cpl_event && !count_sweep_reg &&
            !(|held_live[counter-1:0]);
      end
    end
  endgenerate

  always @(*) begin
    held_issue_addr = COUNT_HELD_FIRST;
    for (index = HELD_EVENTS - 1; index >= 0; index = index - 1) begin
      if (held_live[index]) begin
        held_issue_addr = held_word(index);
      end
    end
  end

  wire held_any = |held_issue;
  wire count_issue = cpl_event || held_any;
  wire [COUNT_AW-1:0] count_issue_addr = cpl_event ? cpl_status : held_issue_addr;

  wire count_missed = count_write_reg && count_write_addr_reg == count_issue_addr;
  wire count_cleared = count_clear && write_counter == count_issue_addr;
  wire [32:0] count_sum = {1'b0, count_rd_data} + (count_missed_reg ? 33'd2 : 33'd1);
  wire [31:0] count_next = count_cleared_reg ? 32'd1 : count_sum[32] ? 32'hFFFF_FFFF : count_sum[31:0];

  // Sweep the counter RAM after reset up to the last word, walking the write address
  always @(posedge clk) begin
    if (!rst_n) begin
      count_sweep_reg      <= 1'b1;
      count_write_addr_reg <= {COUNT_AW{1'b0}};
      count_write_reg      <= 1'b0;
      count_read_reg       <= 1'b0;
      held_pending_reg     <= {HELD_EVENTS{1'b0}};
    end else begin
      if (count_sweep_reg) begin
        count_write_addr_reg <= count_write_addr_reg + 1'b1;
        if (count_write_addr_reg == COUNT_LAST_WORD) begin
          count_sweep_reg <= 1'b0;
        end
      end else if (count_issue) begin
        count_write_addr_reg <= count_issue_addr;
      end
      count_write_reg  <= count_issue;
      count_read_reg   <= count_read;
      held_pending_reg <= held_live & ~held_issue;
    end
  end

  // Latch the increment and the read
  always @(posedge clk) begin
    if (count_issue) begin
      count_missed_reg  <= count_missed;
      count_cleared_reg <= count_cleared;
    end
    if (count_read) begin
      count_read_zero_reg <= count_sweep_reg;
    end
  end

  // The RAM has no reset, so its words are cleared after reset, and a read in
  // that time returns 0
  ogc_ram_1r1w #(
      .DEPTH(1 << COUNT_AW),
      .WIDTH(32)
  ) u_count_ram (
      .clk(clk),
      .wr_en(count_sweep_reg || count_write_reg || count_clear),
      .wr_addr((count_sweep_reg || count_write_reg) ? count_write_addr_reg : write_counter),
      .wr_data(count_write_reg ? count_next : 32'd0),
      .rd_en(count_issue || (count_read && !count_sweep_reg)),
      .rd_addr(count_issue ? count_issue_addr : read_counter),
      .rd_data(count_rd_data)
  );

  // Drive the outputs
  generate
    if (ADDR_WIDTH > 32) begin : g_wide_global
      assign cq_base   = {cq_base_hi_reg[ADDR_WIDTH-33:0], cq_base_lo_reg, 4'd0};
      assign comb_base = {comb_base_hi_reg[ADDR_WIDTH-33:0], comb_base_lo_reg, 11'd0};
    end else begin : g_narrow_global
      assign cq_base   = {cq_base_lo_reg, 4'd0};
      assign comb_base = {comb_base_lo_reg, 11'd0};
    end
  endgenerate

  assign ring_enable     = ring_enable_reg;
  assign ring_enable_set = ring_enable_set_pulse;
  assign cq_log2size     = cq_log2size_reg;
  assign cq_cons         = cq_cons_reg;
  // Pulses and the abort request leave in the cycle the write takes effect
  assign abort_req_valid = wr_abort_req;
  assign abort_req_ring  = abort_word[9:8];
  assign abort_req_index = abort_word[7:0];
  assign comb_timeout    = comb_timeout_reg;
  assign slot_tick       = wr_slot_tick;
  assign stat_rd_en      = stat_rd_reg;
  assign stat_rd_ctx     = stat_ctx_reg;
  assign stat_rd_word    = stat_word_reg;
  assign irq             = irq_reg;

endmodule
