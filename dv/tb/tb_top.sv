// Ogeechee-SCL top-level testbench

`timescale 1ns / 1ps
`include "ogc_defines.vh"

module tb_top #(
    parameter ADDR_WIDTH  = 40,
    parameter ENABLE_ENC  = 1,
    parameter ENABLE_COMB = 1,
    parameter MAX_L       = 8
);

  // Status codes
  localparam int ST_OK = 0;
  localparam int ST_CRC_FAIL = 1;
  localparam int ST_INVALID = 2;
  localparam int ST_FETCH_ERR = 3;
  localparam int ST_READ_ERR = 4;
  localparam int ST_WRITE_ERR = 5;
  localparam int ST_ABORTED = 6;
  localparam int ST_COMB_ERR = 7;

  // Address map of the test
  localparam longint RING_AREA = 64'h0000_0010_0000;
  localparam longint CQ_AREA = 64'h0000_0030_0000;
  localparam longint COMB_AREA = 64'h0000_0040_0000;
  localparam longint DATA_AREA = 64'h0000_0100_0000;
  localparam longint HIGH_OFFSET = 64'h0000_0020_0000_0000;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Register port
  logic [15:0] axil_awaddr = '0;
  logic        axil_awvalid = 1'b0;
  logic [31:0] axil_wdata = '0;
  logic [3:0]  axil_wstrb = '0;
  logic        axil_wvalid = 1'b0;
  logic        axil_bready = 1'b0;
  logic [15:0] axil_araddr = '0;
  logic        axil_arvalid = 1'b0;
  logic        axil_rready = 1'b0;
  wire         s_axil_awready;
  wire         s_axil_wready;
  wire  [1:0]  s_axil_bresp;
  wire         s_axil_bvalid;
  wire         s_axil_arready;
  wire  [31:0] s_axil_rdata;
  wire  [1:0]  s_axil_rresp;
  wire         s_axil_rvalid;
  wire         irq;

  // Master port
  wire [3:0]            m_axi_awid;
  wire [ADDR_WIDTH-1:0] m_axi_awaddr;
  wire [7:0]            m_axi_awlen;
  wire [2:0]            m_axi_awsize;
  wire [1:0]            m_axi_awburst;
  wire                  m_axi_awvalid;
  wire                  m_axi_awready;
  wire [127:0]          m_axi_wdata;
  wire [15:0]           m_axi_wstrb;
  wire                  m_axi_wlast;
  wire                  m_axi_wvalid;
  wire                  m_axi_wready;
  wire [3:0]            m_axi_bid;
  wire [1:0]            m_axi_bresp;
  wire                  m_axi_bvalid;
  wire                  m_axi_bready;
  wire [3:0]            m_axi_arid;
  wire [ADDR_WIDTH-1:0] m_axi_araddr;
  wire [7:0]            m_axi_arlen;
  wire [2:0]            m_axi_arsize;
  wire [1:0]            m_axi_arburst;
  wire                  m_axi_arvalid;
  wire                  m_axi_arready;
  wire [3:0]            m_axi_rid;
  wire [127:0]          m_axi_rdata;
  wire [1:0]            m_axi_rresp;
  wire                  m_axi_rlast;
  wire                  m_axi_rvalid;
  wire                  m_axi_rready;

  // Instantiate a netlist without parameters, which synthesis has fixed
`ifdef OGC_NETLIST
  ogc_top u_dut (
`else
  ogc_top #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .ENABLE_ENC (ENABLE_ENC),
      .ENABLE_COMB(ENABLE_COMB),
      .MAX_L      (MAX_L)
  ) u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (axil_awaddr),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (axil_wdata),
      .s_axil_wstrb  (axil_wstrb),
      .s_axil_wvalid (axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (axil_bready),
      .s_axil_araddr (axil_araddr),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  ogc_axi_mem #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH  (4)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  // Loop bounds in variables so that the coverage build does not unroll loops around tasks
  int loop_2 = 2;
  int loop_4 = 4;
  int loop_8 = 8;
  int loop_16 = 16;
  int loop_24 = 24;
  int loop_48 = 48;
  int loop_200 = 200;
  int loop_256 = 256;

  // ---------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------

  int errors = 0;
  int checks = 0;
  string test_name = "";
  longint watchdog_limit = 2000000;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  task automatic finish_test();
    $display("[tb] top-level checker: %0d completion records matched to doorbells, %0d IRQ_STATUS reads compared with irq",
             u_dut.u_top_chk.records_count, u_dut.u_top_chk.irq_reads_count);
    if (u_dut.u_top_chk.fail_count != 0) begin
      $display("ERROR: %0d failures of the top-level checker", u_dut.u_top_chk.fail_count);
      errors += u_dut.u_top_chk.fail_count;
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS %s: %0d checks, %0d cycles", test_name, checks, cycle);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors in %0d checks, %0d cycles", test_name, errors, checks, cycle);
      $fatal(1, "test failed");
    end
  endtask

  function automatic void abort_test(string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    $display("FAIL %s: %s", test_name, msg);
    $fatal(1, "test aborted");
  endfunction

  // Stop a test that never ends
  always @(posedge clk) begin
    if (cycle > watchdog_limit)
      abort_test($sformatf("watchdog: no end after %0d cycles", watchdog_limit));
  end

  // ---------------------------------------------------------------------
  // Register port tasks
  // ---------------------------------------------------------------------

  int axil_max_delay = 3;
  bit axil_no_delay = 1'b0;
  localparam int AXIL_TIMEOUT = 5000;

  function automatic int axil_delay();
    if (axil_no_delay) return 0;
    return $urandom_range(axil_max_delay, 0);
  endfunction

  // One driver process per channel pair keeps the handshake code in one place. Callers only queue a request
  // and wait for its response, which keeps the compiled testbench small.
  logic [15:0] write_queue_addr[$];
  logic [31:0] write_queue_data[$];
  logic [3:0]  write_queue_strb[$];
  int          write_posted = 0;
  int          write_done = 0;
  logic [1:0]  write_resp[int];
  event        write_kick;
  logic [15:0] read_queue_addr[$];
  int          read_posted = 0;
  int          read_done = 0;
  logic [31:0] read_data[int];
  logic [1:0]  read_resp[int];
  longint      read_taken[int];
  event        read_kick;

  task automatic axil_write_resp(input logic [15:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb, output logic [1:0] resp);
    int ticket;
    ticket = write_posted++;
    write_queue_addr.push_back(addr);
    write_queue_data.push_back(data);
    write_queue_strb.push_back(strb);
    ->write_kick;
    while (write_done <= ticket) @(posedge clk);
    resp = write_resp[ticket];
    write_resp.delete(ticket);
  endtask

  // Cycle in which the address of the latest read was taken
  longint      last_read_taken = 0;

  task automatic axil_read_resp(input logic [15:0] addr, output logic [31:0] data,
                                output logic [1:0] resp);
    int ticket;
    ticket = read_posted++;
    read_queue_addr.push_back(addr);
    ->read_kick;
    while (read_done <= ticket) @(posedge clk);
    data = read_data[ticket];
    resp = read_resp[ticket];
    last_read_taken = read_taken[ticket];
    read_data.delete(ticket);
    read_resp.delete(ticket);
    read_taken.delete(ticket);
  endtask

  // Write driver
  initial begin
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int wait_cycles;
    int delay_addr;
    int delay_data;
    int delay_resp;
    forever begin
      while (write_queue_addr.size() == 0) @(write_kick or posedge clk);
      addr = write_queue_addr.pop_front();
      data = write_queue_data.pop_front();
      strb = write_queue_strb.pop_front();
      delay_addr = axil_delay();
      delay_data = axil_delay();
      delay_resp = axil_delay();
      fork
        begin
          repeat (delay_addr) @(posedge clk);
          axil_awaddr  <= addr;
          axil_awvalid <= 1'b1;
          wait_cycles = 0;
          do begin
            @(posedge clk);
            if (++wait_cycles > AXIL_TIMEOUT) abort_test($sformatf("register write 0x%04h: no AWREADY", addr));
          end while (!s_axil_awready);
          axil_awvalid <= 1'b0;
          axil_awaddr  <= 16'($urandom);
        end
        begin
          repeat (delay_data) @(posedge clk);
          axil_wdata  <= data;
          axil_wstrb  <= strb;
          axil_wvalid <= 1'b1;
          do begin
            @(posedge clk);
          end while (!s_axil_wready);
          axil_wvalid <= 1'b0;
          axil_wdata  <= $urandom;
        end
      join
      repeat (delay_resp) @(posedge clk);
      axil_bready <= 1'b1;
      wait_cycles = 0;
      do begin
        @(posedge clk);
        if (++wait_cycles > AXIL_TIMEOUT) abort_test($sformatf("register write 0x%04h: no BVALID", addr));
      end while (!s_axil_bvalid);
      write_resp[write_done] = s_axil_bresp;
      axil_bready <= 1'b0;
      write_done++;
    end
  end

  // Read driver
  initial begin
    logic [15:0] addr;
    int wait_cycles;
    forever begin
      while (read_queue_addr.size() == 0) @(read_kick or posedge clk);
      addr = read_queue_addr.pop_front();
      repeat (axil_delay()) @(posedge clk);
      axil_araddr  <= addr;
      axil_arvalid <= 1'b1;
      wait_cycles = 0;
      do begin
        @(posedge clk);
        if (++wait_cycles > AXIL_TIMEOUT) abort_test($sformatf("register read 0x%04h: no ARREADY", addr));
      end while (!s_axil_arready);
      read_taken[read_done] = cycle;
      axil_arvalid <= 1'b0;
      axil_araddr  <= 16'($urandom);
      repeat (axil_delay()) @(posedge clk);
      axil_rready <= 1'b1;
      wait_cycles = 0;
      do begin
        @(posedge clk);
        if (++wait_cycles > AXIL_TIMEOUT) abort_test($sformatf("register read 0x%04h: no RVALID", addr));
      end while (!s_axil_rvalid);
      read_data[read_done] = s_axil_rdata;
      read_resp[read_done] = s_axil_rresp;
      axil_rready <= 1'b0;
      read_done++;
    end
  end

  // Write and check for OKAY
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write_resp(addr, data, 4'hF, resp);
    check(resp == `OGC_RESP_OKAY, $sformatf("register write 0x%04h: response %0d, expected OKAY", addr, resp));
  endtask

  // Read and check for OKAY
  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read_resp(addr, data, resp);
    check(resp == `OGC_RESP_OKAY, $sformatf("register read 0x%04h: response %0d, expected OKAY", addr, resp));
  endtask

  task automatic axil_expect(input logic [15:0] addr, input logic [31:0] expected, input logic [31:0] mask,
                             input string what);
    logic [31:0] data;
    axil_read(addr, data);
    check((data & mask) == (expected & mask),
          $sformatf("%s (0x%04h): read 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, data,
                    expected, mask));
  endtask

  function automatic logic [15:0] ring_reg(int ring, logic [4:0] offset);
    return `OGC_REG_RING_BASE + 16'(ring) * `OGC_REG_RING_STRIDE + 16'(offset);
  endfunction

  // ---------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------

  task automatic assert_reset(int cycles);
    @(posedge clk);
    rst_n        <= 1'b0;
    axil_awvalid <= 1'b0;
    axil_wvalid  <= 1'b0;
    axil_bready  <= 1'b0;
    axil_arvalid <= 1'b0;
    axil_rready  <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // Leave reset with a register read and a doorbell in the first cycle
  task automatic release_reset_with_access(input int ring, input logic [7:0] prod);
    logic [31:0] data;
    logic [1:0]  rresp;
    logic [1:0]  bresp;
    rst_n <= 1'b1;
    axil_no_delay = 1'b1;
    fork
      axil_read_resp(`OGC_REG_ID, data, rresp);
      axil_write_resp(ring_reg(ring, `OGC_RING_PROD), {24'd0, prod}, 4'hF, bresp);
    join
    axil_no_delay = 1'b0;
    check(rresp == `OGC_RESP_OKAY && data == `OGC_ID_VALUE,
          $sformatf("first-cycle ID read: 0x%08h response %0d", data, rresp));
    check(bresp == `OGC_RESP_OKAY, $sformatf("first-cycle doorbell: response %0d", bresp));
  endtask

  // ---------------------------------------------------------------------
  // Memory helpers
  // ---------------------------------------------------------------------

  task automatic mem_write_word(longint addr, logic [31:0] word);
    for (int b = 0; b < loop_4; b++) u_mem.write_byte(addr + b, word[8*b+:8]);
  endtask

  function automatic logic [31:0] mem_read_word(longint addr);
    logic [31:0] word;
    for (int b = 0; b < loop_4; b++) word[8*b+:8] = u_mem.read_byte(addr + b);
    return word;
  endfunction

  function automatic longint addr_mask();
    return (64'd1 << ADDR_WIDTH) - 1;
  endfunction

  // ---------------------------------------------------------------------
  // Job definitions from job files
  // ---------------------------------------------------------------------

  string       def_name[$];
  int          def_ring[$];
  logic [31:0] def_w0[$];
  logic [31:0] def_w1[$];
  logic [31:0] def_w2[$];
  logic [31:0] def_w3[$];
  int          def_in_off[$];
  int          def_in_len[$];
  int          def_status[$];
  int          def_crc[$];
  int          def_out_off[$];
  int          def_out_len[$];
  longint      def_cycles_max[$];
  string       def_twin[$];
  int          def_abort_full[$];
  int          def_retry[$];
  string       def_sum[$];
  logic [255:0] def_hi[$];
  logic [31:0] def_word3[$];
  bit          def_word3_set[$];
  string       def_entries[$];
  string       def_loop[$];
  byte unsigned in_pool[$];
  byte unsigned out_pool[$];
  int          search_defs = 0;

  // Steps of a step file, in file order: jobs and register steps
  localparam int ACT_JOB = 0;
  localparam int ACT_SYNC = 1;
  localparam int ACT_TICK = 2;
  localparam int ACT_TIMEOUT = 3;
  localparam int ACT_CTX = 4;
  localparam int ACT_WAIT_BUSY = 5;
  localparam int ACT_ARM = 6;
  localparam int ACT_WATCH = 7;

  int          act_kind[$];
  int          act_arg[$];
  logic [31:0] act_state[$];
  logic [31:0] act_state_mask[$];
  logic [31:0] act_tick[$];
  logic [31:0] act_tick_mask[$];
  string       act_name[$];
  int          steps_other = 0;

  // Expected context registers of a watch step: 0 to 3 while its job runs, 4 to 7 once it has ended
  int          watch_ctx[$];
  int          watch_ticks[$];
  logic [31:0] watch_expect[$];

  function automatic void add_step(int kind, int arg, logic [31:0] state, logic [31:0] state_mask,
                                   logic [31:0] tick, logic [31:0] tick_mask, string name);
    act_kind.push_back(kind);
    act_arg.push_back(arg);
    act_state.push_back(state);
    act_state_mask.push_back(state_mask);
    act_tick.push_back(tick);
    act_tick_mask.push_back(tick_mask);
    act_name.push_back(name);
    if (kind != ACT_JOB) steps_other++;
  endfunction

  function automatic bit build_is_default();
    return ENABLE_ENC == 1 && ENABLE_COMB == 1 && MAX_L == 8;
  endfunction

  function automatic bit build_is_small();
    return ENABLE_ENC == 0 && ENABLE_COMB == 0 && MAX_L == 4;
  endfunction

  function automatic int hex_value(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // Parse a line of hex bytes into a pool, return the count
  function automatic int parse_bytes(string line, bit to_out);
    int count = 0;
    int value = 0;
    int digits = 0;
    int h;
    for (int i = 0; i <= line.len(); i++) begin
      h = (i < line.len()) ? hex_value(line.getc(i)) : -1;
      if (h >= 0) begin
        value = value * 16 + h;
        digits++;
      end else begin
        if (digits > 0) begin
          if (digits > 2) return -1;
          if (to_out) out_pool.push_back(8'(value));
          else in_pool.push_back(8'(value));
          count++;
        end
        if (i < line.len() && !(line.getc(i) inside {8'd32, 8'd9, 8'd10, 8'd13})) return -1;
        value = 0;
        digits = 0;
      end
    end
    return count;
  endfunction

  function automatic string strip(string line);
    int first = 0;
    int last;
    for (int i = 0; i < line.len(); i++) begin
      if (line.getc(i) == "#") begin
        line = line.substr(0, i - 1);
        break;
      end
    end
    last = line.len() - 1;
    while (first <= last && line.getc(first) inside {8'd32, 8'd9, 8'd10, 8'd13}) first++;
    while (last >= first && line.getc(last) inside {8'd32, 8'd9, 8'd10, 8'd13}) last--;
    if (last < first) return "";
    return line.substr(first, last);
  endfunction

  // Record one register step of a step file
  task automatic parse_step(string path, int line_no, string line, string word, bit build_ok);
    int value;
    logic [31:0] state, state_mask, tick, tick_mask;
    string kind;
    int fields;
    int ticks;
    logic [31:0] expected[8];
    if (word == "sync") begin
      fields = 1;
      value = 0;
    end else if (word == "ctx") begin
      fields = $sscanf(line, "ctx %d %h %h %h %h", value, state, state_mask, tick, tick_mask) == 5;
      fields = fields && value >= 0 && value < 32;
    end else if (word == "arm") begin
      fields = $sscanf(line, "arm %s %d", kind, value) == 2;
    end else if (word == "watch") begin
      fields = $sscanf(line, "watch %d %d %h %h %h %h %h %h %h %h", value, ticks, expected[0], expected[1],
                       expected[2], expected[3], expected[4], expected[5], expected[6], expected[7]) == 10;
      fields = fields && value >= 0 && value < 32 && ticks >= 0;
    end else begin
      fields = $sscanf(line, "%s %d", kind, value) == 2 && value >= 0;
    end
    if (!fields) abort_test($sformatf("%s:%0d: bad step '%s'", path, line_no, line));
    if (!build_ok) return;
    case (word)
      "sync": add_step(ACT_SYNC, 0, 0, 0, 0, 0, "");
      "tick": add_step(ACT_TICK, value, 0, 0, 0, 0, "");
      "timeout": add_step(ACT_TIMEOUT, value, 0, 0, 0, 0, "");
      "ctx": add_step(ACT_CTX, value, state, state_mask, tick, tick_mask, "");
      "wait_busy": add_step(ACT_WAIT_BUSY, value, 0, 0, 0, 0, "");
      "watch": begin
        add_step(ACT_WATCH, watch_ctx.size(), 0, 0, 0, 0, "");
        watch_ctx.push_back(value);
        watch_ticks.push_back(ticks);
        for (int k = 0; k < loop_8; k++) watch_expect.push_back(expected[k]);
      end
      default: add_step(ACT_ARM, value, 0, 0, 0, 0, kind);
    endcase
  endtask

  // Load every job of a file that belongs to this build
  task automatic load_jobs(string path);
    int fd;
    string line;
    string word;
    string name;
    int line_no = 0;
    int want_in = 0;
    int want_out = 0;
    bit build_ok = 1;
    bit in_job = 0;
    int ring;
    logic [31:0] w0, w1, w2, w3;
    logic [31:0] hi[8];
    logic [31:0] skip[4];
    logic [31:0] word3;
    int nbytes;
    int value;
    longint big;
    int in_start;
    int out_start;
    int loaded = 0;
    int skipped = 0;
    bit long_desc = 0;
    fd = $fopen(path, "r");
    if (fd == 0) abort_test($sformatf("cannot open job file %s", path));
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_no++;
      line = strip(line);
      if (line.len() == 0) continue;

      // Data lines of an in or expect_out block
      if (want_in > 0 || want_out > 0) begin
        nbytes = parse_bytes(line, want_in == 0);
        if (nbytes < 0) abort_test($sformatf("%s:%0d: bad hex byte line", path, line_no));
        if (want_in > 0) want_in -= nbytes;
        else want_out -= nbytes;
        if (want_in < 0 || want_out < 0)
          abort_test($sformatf("%s:%0d: more bytes than announced", path, line_no));
        continue;
      end

      void'($sscanf(line, "%s", word));
      if (word == "build") begin
        void'($sscanf(line, "build %s", word));
        if (word == "any") build_ok = 1;
        else if (word == "default") build_ok = build_is_default();
        else if (word == "small") build_ok = build_is_small();
        else abort_test($sformatf("%s:%0d: unknown build %s", path, line_no, word));
      end else if (word == "job") begin
        if (in_job) abort_test($sformatf("%s:%0d: job without end", path, line_no));
        void'($sscanf(line, "job %s", name));
        in_job = 1;
        long_desc = 0;
        ring = 0;
        w0 = 0;
        w1 = 0;
        w2 = 0;
        w3 = 0;
        in_start = in_pool.size();
        out_start = out_pool.size();
        def_name.push_back(name);
        def_ring.push_back(0);
        def_w0.push_back(0);
        def_w1.push_back(0);
        def_w2.push_back(0);
        def_w3.push_back(0);
        def_in_off.push_back(in_start);
        def_in_len.push_back(0);
        def_status.push_back(-1);
        def_crc.push_back(0);
        def_out_off.push_back(out_start);
        def_out_len.push_back(0);
        def_cycles_max.push_back(0);
        def_twin.push_back("");
        def_abort_full.push_back(-1);
        def_retry.push_back(0);
        def_sum.push_back("");
        def_hi.push_back('0);
        def_word3.push_back(0);
        def_word3_set.push_back(0);
        def_entries.push_back("");
        def_loop.push_back("");
      end else if (!in_job && word inside {"sync", "tick", "timeout", "ctx", "wait_busy", "arm", "watch"}) begin
        parse_step(path, line_no, line, word, build_ok);
      end else if (!in_job) begin
        abort_test($sformatf("%s:%0d: '%s' outside a job", path, line_no, line));
      end else if (word == "ring") begin
        if ($sscanf(line, "ring %d", value) != 1 || value < 0 || value > 3)
          abort_test($sformatf("%s:%0d: bad ring", path, line_no));
        def_ring[def_name.size() - 1] = value;
      end else if (word == "desc") begin
        // Four words, or sixteen for a search, whose words 4 to 7 the testbench fills
        value = $sscanf(line, "desc %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", w0, w1, w2, w3, skip[0],
                        skip[1], skip[2], skip[3], hi[0], hi[1], hi[2], hi[3], hi[4], hi[5], hi[6], hi[7]);
        // Read a short line again, because Verilator's $sscanf gives -1 when the
        // line ends before the format does
        if (value != 16) value = $sscanf(line, "desc %h %h %h %h", w0, w1, w2, w3);
        long_desc = value == 16;
        if (value == 16) begin
          for (int k = 0; k < loop_8; k++) def_hi[def_name.size() - 1][32*k+:32] = hi[k];
        end else if (value != 4) begin
          abort_test($sformatf("%s:%0d: bad desc", path, line_no));
        end
        def_w0[def_name.size() - 1] = w0;
        def_w1[def_name.size() - 1] = w1;
        def_w2[def_name.size() - 1] = w2;
        def_w3[def_name.size() - 1] = w3;
      end else if (word == "in") begin
        if ($sscanf(line, "in %d", value) != 1 || value < 0)
          abort_test($sformatf("%s:%0d: bad in", path, line_no));
        def_in_len[def_name.size() - 1] = value;
        want_in = value;
      end else if (word == "expect_status") begin
        if ($sscanf(line, "expect_status %d", value) != 1 || value < 0 || value > 7)
          abort_test($sformatf("%s:%0d: bad expect_status", path, line_no));
        def_status[def_name.size() - 1] = value;
      end else if (word == "expect_crc") begin
        if ($sscanf(line, "expect_crc %d", value) != 1 || value < 0 || value > 7)
          abort_test($sformatf("%s:%0d: bad expect_crc", path, line_no));
        def_crc[def_name.size() - 1] = value;
      end else if (word == "expect_out") begin
        if ($sscanf(line, "expect_out %d", value) != 1 || value < 0)
          abort_test($sformatf("%s:%0d: bad expect_out", path, line_no));
        def_out_len[def_name.size() - 1] = value;
        want_out = value;
      end else if (word == "expect_cycles_max") begin
        if ($sscanf(line, "expect_cycles_max %d", big) != 1)
          abort_test($sformatf("%s:%0d: bad expect_cycles_max", path, line_no));
        def_cycles_max[def_name.size() - 1] = big;
      end else if (word == "expect_abort") begin
        void'($sscanf(line, "expect_abort %s", word));
        if (word != "full" && word != "none") abort_test($sformatf("%s:%0d: bad expect_abort", path, line_no));
        def_abort_full[def_name.size() - 1] = word == "full";
      end else if (word == "expect_cycles_twin") begin
        void'($sscanf(line, "expect_cycles_twin %s", word));
        def_twin[def_name.size() - 1] = word;
      end else if (word == "expect_retry") begin
        if ($sscanf(line, "expect_retry %d", value) != 1 || value < 0 || value > 3)
          abort_test($sformatf("%s:%0d: bad expect_retry", path, line_no));
        def_retry[def_name.size() - 1] = value;
      end else if (word == "expect_word3") begin
        if ($sscanf(line, "expect_word3 %h", word3) != 1)
          abort_test($sformatf("%s:%0d: bad expect_word3", path, line_no));
        def_word3[def_name.size() - 1] = word3;
        def_word3_set[def_name.size() - 1] = 1;
      end else if (word == "expect_entries") begin
        void'($sscanf(line, "expect_entries %s", word));
        foreach (word[k])
          if (!(word[k] inside {"h", "m", "e"})) abort_test($sformatf("%s:%0d: bad expect_entries", path, line_no));
        def_entries[def_name.size() - 1] = word;
      end else if (word == "loop_from") begin
        // Encode job whose output, turned into LLRs, replaces the CORESET LLRs from a CCE on
        if ($sscanf(line, "loop_from %s %d", word, value) != 2 || value < 0 || value >= `OGC_SRCH_CCES)
          abort_test($sformatf("%s:%0d: bad loop_from", path, line_no));
        def_loop[def_name.size() - 1] = {def_loop[def_name.size() - 1], $sformatf("%s %0d ", word, value)};
      end else if (word == "expect_cycles_sum") begin
        if (line.len() <= 18) abort_test($sformatf("%s:%0d: expect_cycles_sum names no twin", path, line_no));
        def_sum[def_name.size() - 1] = line.substr(18, line.len() - 1);
      end else if (word == "end") begin
        if (def_status[$] < 0) abort_test($sformatf("%s:%0d: job %s has no expect_status", path, line_no, name));
        in_job = 0;

        // Hand-written jobs leave the whole output after an abort where they write one
        if (def_abort_full[$] < 0)
          def_abort_full[$] = (def_status[$] == ST_OK || def_status[$] == ST_CRC_FAIL) && def_out_len[$] > 0;
        if (build_ok) begin
          loaded++;
          if (long_desc && def_search(def_name.size() - 1)) search_defs++;
          add_step(ACT_JOB, def_name.size() - 1, 0, 0, 0, 0, name);
        end else begin
          // Drop a job of the other build
          skipped++;
          void'(def_name.pop_back());
          void'(def_ring.pop_back());
          void'(def_w0.pop_back());
          void'(def_w1.pop_back());
          void'(def_w2.pop_back());
          void'(def_w3.pop_back());
          void'(def_in_off.pop_back());
          void'(def_in_len.pop_back());
          void'(def_status.pop_back());
          void'(def_crc.pop_back());
          void'(def_out_off.pop_back());
          void'(def_out_len.pop_back());
          void'(def_cycles_max.pop_back());
          void'(def_twin.pop_back());
          void'(def_abort_full.pop_back());
          void'(def_retry.pop_back());
          void'(def_sum.pop_back());
          void'(def_hi.pop_back());
          void'(def_word3.pop_back());
          void'(def_word3_set.pop_back());
          void'(def_entries.pop_back());
          void'(def_loop.pop_back());
          while (in_pool.size() > in_start) void'(in_pool.pop_back());
          while (out_pool.size() > out_start) void'(out_pool.pop_back());
        end
      end else begin
        abort_test($sformatf("%s:%0d: unknown line '%s'", path, line_no, line));
      end
    end
    $fclose(fd);
    if (in_job || want_in > 0 || want_out > 0) abort_test($sformatf("%s: truncated job", path));
    $display("[tb] loaded %0d jobs from %s (%0d for the other build)", loaded, path, skipped);
  endtask

  function automatic int def_opcode(int d);
    return int'(def_w0[d][3:0]);
  endfunction

  function automatic int def_comb_op(int d);
    return int'(def_w0[d][13:12]);
  endfunction

  // Search descriptor fields
  function automatic bit def_search(int d);
    return def_opcode(d) == 4;
  endfunction

  function automatic int def_nent(int d);
    return int'(def_w0[d][`OGC_D0_NENT]);
  endfunction

  function automatic logic [15:0] def_entry(int d, int n);
    return def_hi[d][16*n+:16];
  endfunction

  // Bytes of entry n in the CORESET buffer, first and count
  function automatic int entry_first(int d, int n);
    return `OGC_SRCH_CCE_LLRS * int'(def_entry(d, n)[`OGC_SE_CCE]);
  endfunction

  function automatic int entry_bytes(int d, int n);
    return `OGC_SRCH_CCE_LLRS << int'(def_entry(d, n)[`OGC_SE_ALC]);
  endfunction

  // Hits and early stops of the model among entries 0 to n - 1
  function automatic int entries_with(int d, int n, byte kind);
    int count = 0;
    for (int k = 0; k < n && k < def_entries[d].len(); k++) if (def_entries[d][k] == kind) count++;
    return count;
  endfunction

  // Bytes the job may write, for the guard check
  function automatic int def_out_span(int d);
    int span;
    if (def_search(d)) return `OGC_SRCH_REC_BYTES * (def_nent(d) > 0 ? def_nent(d) : 1);
    if (def_out_len[d] > 0) return def_out_len[d];
    if (def_opcode(d) == 1) span = (int'(def_w2[d][10:0]) + 7) / 8;
    else span = (int'(def_w2[d][29:16]) + 7) / 8;
    if (span < 16) span = 16;
    if (span > 1100) span = 1100;
    return span;
  endfunction

  // ---------------------------------------------------------------------
  // Job instances
  // ---------------------------------------------------------------------

  int          inst_def[$];
  int          inst_ring[$];
  int          inst_index[$];
  logic [31:0] inst_tag[$];
  longint      inst_in_addr[$];
  longint      inst_out_addr[$];
  int          inst_out_span[$];
  longint      inst_guard_lo[$];
  int          inst_guard_len[$];
  int          inst_guard_off[$];
  int          inst_state[$];
  int          inst_force[$];
  int          inst_abort[$];
  longint      inst_post_cycle[$];
  longint      inst_done_cycle[$];
  longint      inst_cycles[$];
  int          inst_status[$];
  int          inst_in_region[$];
  int          inst_out_region[$];
  byte unsigned guard_pool[$];

  localparam int STATE_NEW = 0;
  localparam int STATE_POSTED = 1;
  localparam int STATE_DONE = 2;

  // Memory regions with the client and direction allowed to touch them
  longint rg_lo[$];
  longint rg_hi[$];
  int     rg_id[$];
  int     rg_dir[$];
  bit     rg_live[$];
  string  rg_what[$];

  localparam int DIR_READ = 1;
  localparam int DIR_WRITE = 2;

  longint next_free;
  longint data_base;
  int     tag_count = 0;

  function automatic int add_region(longint lo, longint hi, int id, int dir, string what);
    rg_lo.push_back(lo & ~64'hF);
    rg_hi.push_back((hi + 15) & ~64'hF);
    rg_id.push_back(id);
    rg_dir.push_back(dir);
    rg_live.push_back(1'b1);
    rg_what.push_back(what);
    return rg_lo.size() - 1;
  endfunction

  // Take a buffer with its own 16-byte words and a random byte offset, or a fixed one
  int alloc_offset = -1;

  function automatic longint alloc(int nbytes);
    longint addr;
    next_free = ((next_free + 63) & ~64'h3F) + 64;
    addr = next_free + (alloc_offset >= 0 ? alloc_offset : $urandom_range(15, 0));
    next_free = addr + nbytes + 32;
    return addr;
  endfunction

  // Place a job in memory and fill its descriptor addresses later
  task automatic make_instance(int d, int ring, output int inst);
    longint in_addr;
    longint out_addr;
    longint guard_lo;
    int span;
    int guard_len;
    int op;
    inst = inst_def.size();
    op = def_opcode(d);
    in_addr = alloc(def_in_len[d] > 0 ? def_in_len[d] : 16);
    for (int b = 0; b < def_in_len[d]; b++) u_mem.write_byte(in_addr + b, in_pool[def_in_off[d]+b]);
    span = def_out_span(d);
    out_addr = alloc(span);
    guard_lo = (out_addr & ~64'hF) - 16;
    guard_len = int'((((out_addr + span + 15) & ~64'hF) + 16) - guard_lo);
    inst_guard_off.push_back(guard_pool.size());
    for (int b = 0; b < guard_len; b++) begin
      byte unsigned v = 8'($urandom);
      guard_pool.push_back(v);
      u_mem.write_byte(guard_lo + b, v);
    end
    tag_count++;
    inst_def.push_back(d);
    inst_ring.push_back(ring);
    inst_index.push_back(-1);
    inst_tag.push_back({8'h5A, 8'($urandom), 16'(tag_count)});
    inst_in_addr.push_back(in_addr);
    inst_out_addr.push_back(out_addr);
    inst_out_span.push_back(span);
    inst_guard_lo.push_back(guard_lo);
    inst_guard_len.push_back(guard_len);
    inst_state.push_back(STATE_NEW);
    inst_force.push_back(-1);
    inst_abort.push_back(0);
    inst_post_cycle.push_back(0);
    inst_done_cycle.push_back(0);
    inst_cycles.push_back(0);
    inst_status.push_back(-1);
    inst_in_region.push_back(add_region(in_addr, in_addr + (def_in_len[d] > 0 ? def_in_len[d] : 1),
                                        op inside {1, 4} ? `OGC_CLIENT_RREC : `OGC_CLIENT_ENC, DIR_READ,
                                        $sformatf("input of %s", def_name[d])));
    inst_out_region.push_back(add_region(out_addr, out_addr + span, op inside {1, 4} ? `OGC_CLIENT_RES : `OGC_CLIENT_ENC,
                                         DIR_WRITE, $sformatf("output of %s", def_name[d])));

    // Touch nothing of an invalid job
    if (def_status[d] == ST_INVALID || def_status[d] == ST_COMB_ERR) begin
      rg_live[inst_in_region[inst]]  = 1'b0;
      rg_live[inst_out_region[inst]] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------
  // Master port monitor
  // ---------------------------------------------------------------------

  bit     ring_off[4];
  longint ring_off_cycle[4];
  bit     posted_off[4][256];
  int     toggle_pct = 0;
  int     reads_open = 0;
  int     writes_open = 0;
  longint fetch_area_lo[4];
  longint fetch_area_hi[4];
  bit     fetch_mark[4][256];
  longint fetch_mark_cycle[4][256];
  int     fetch_mark_inst[4][256];
  int     slot_inst[4][256];
  longint id0_ar_addr[$];
  int     id0_ar_len[$];
  longint id0_aw_addr[$];
  longint cq_lo = 0;
  longint cq_hi = 0;
  longint comb_lo = 0;
  longint comb_hi = 0;
  bit     fatal_seen = 0;
  longint fatal_cycle = 0;
  bit     monitor_on = 0;
  longint bursts_read = 0;
  longint bursts_write = 0;
  int     comb_ar_seen[32];
  int     comb_aw_seen[32];

  // Count the stored-sum bursts of each context
  function automatic void count_comb_burst(longint addr, bit is_write);
    int ctx;
    if (comb_hi <= comb_lo || addr < comb_lo || addr >= comb_hi) return;
    ctx = int'((addr - comb_lo) / 2048);
    if (is_write) comb_aw_seen[ctx]++;
    else comb_ar_seen[ctx]++;
  endfunction

  function automatic void check_burst(int id, longint addr, int len, int dir);
    longint lo = addr;
    longint hi = addr + 16 * (len + 1);
    bit hit = 0;
    string kind = dir == DIR_READ ? "read" : "write";
    if (!monitor_on) return;

    // Rings, completion ring and combining store
    for (int r = 0; r < loop_4; r++) begin
      if (fetch_area_hi[r] > fetch_area_lo[r] && lo < fetch_area_hi[r] && hi > fetch_area_lo[r]) begin
        hit = 1;
        if (dir != DIR_READ || id != `OGC_CLIENT_JOBQ)
          fail($sformatf("%s burst id %0d at 0x%0h touches ring %0d", kind, id, addr, r));
      end
    end
    if (cq_hi > cq_lo && lo < cq_hi && hi > cq_lo) begin
      hit = 1;
      if (dir != DIR_WRITE || id != `OGC_CLIENT_JOBQ)
        fail($sformatf("%s burst id %0d at 0x%0h touches the completion ring", kind, id, addr));
      if (dir == DIR_WRITE && fatal_seen && cycle > fatal_cycle + 2)
        fail($sformatf("completion record write at 0x%0h after the fatal error", addr));
    end
    if (comb_hi > comb_lo && lo < comb_hi && hi > comb_lo) begin
      hit = 1;
      if (id != `OGC_CLIENT_COMB)
        fail($sformatf("%s burst id %0d at 0x%0h touches the combining store", kind, id, addr));
    end

    // Job buffers
    for (int g = rg_lo.size() - 1; g >= 0; g--) begin
      if (lo < rg_hi[g] && hi > rg_lo[g]) begin
        hit = 1;
        if (!rg_live[g])
          fail($sformatf("%s burst id %0d at 0x%0h len %0d touches %s, which must not be touched now",
                         kind, id, addr, len, rg_what[g]));
        else if (rg_dir[g] != dir || rg_id[g] != id)
          fail($sformatf("%s burst id %0d at 0x%0h touches %s (expected id %0d)", kind, id, addr,
                         rg_what[g], rg_id[g]));
      end
    end
    if (!hit) fail($sformatf("%s burst id %0d at 0x%0h len %0d outside every buffer", kind, id, addr, len));
  endfunction

  // A disabled ring must not fetch what was posted after it was disabled
  function automatic void check_disabled_fetch(longint addr, int len);
    int index;
    for (int r = 0; r < loop_4; r++) begin
      if (!ring_off[r]) continue;
      for (longint a = addr; a < addr + 16 * (len + 1); a += 16) begin
        if (a >= fetch_area_lo[r] && a < fetch_area_hi[r]) begin
          index = int'((a - fetch_area_lo[r]) / 64);
          if (posted_off[r][index] && a == addr + 64 * (index - int'((addr - fetch_area_lo[r]) / 64)))
            fail($sformatf("ring %0d fetched index %0d (burst at 0x%0h, %0d beats), posted while the ring was disabled since cycle %0d",
                           r, index, addr, len + 1, ring_off_cycle[r]));
        end
      end
    end
  endfunction

  // Mark the ring slots that a descriptor read covers
  bit desc_read[4][256];

  function automatic void mark_desc_read(longint addr, int len);
    for (int r = 0; r < loop_4; r++) begin
      if (fetch_area_hi[r] <= fetch_area_lo[r]) continue;
      for (longint a = addr; a < addr + 16 * (len + 1); a += 16) begin
        if (a >= fetch_area_lo[r] && a < fetch_area_hi[r]) desc_read[r][int'((a - fetch_area_lo[r]) / 64)] = 1;
      end
    end
  endfunction

  // Mark the descriptors of a failed descriptor read
  function automatic void mark_fetch_error(longint addr, int len);
    for (int r = 0; r < loop_4; r++) begin
      for (longint a = addr; a < addr + 16 * (len + 1); a += 16) begin
        if (a >= fetch_area_lo[r] && a < fetch_area_hi[r]) begin
          fetch_mark[r][int'((a - fetch_area_lo[r]) / 64)] = 1;
          fetch_mark_cycle[r][int'((a - fetch_area_lo[r]) / 64)] = cycle;
          fetch_mark_inst[r][int'((a - fetch_area_lo[r]) / 64)] = slot_inst[r][int'((a - fetch_area_lo[r]) / 64)];
        end
      end
    end
  endfunction

  // Bursts answered with an error since the last reset, as the error counters count them
  longint read_err_bursts = 0;
  longint fetch_err_bursts = 0;
  longint write_err_bursts = 0;
  bit     read_burst_err[16];

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= 0;
      writes_open <= 0;
      read_err_bursts = 0;
      fetch_err_bursts = 0;
      write_err_bursts = 0;
      for (int i = 0; i < loop_16; i++) read_burst_err[i] = 0;
      id0_ar_addr.delete();
      id0_ar_len.delete();
      id0_aw_addr.delete();
    end else begin
      reads_open <= reads_open + (m_axi_arvalid && m_axi_arready ? 1 : 0) -
                    (m_axi_rvalid && m_axi_rready && m_axi_rlast ? 1 : 0);
      writes_open <= writes_open + (m_axi_awvalid && m_axi_awready ? 1 : 0) -
                     (m_axi_bvalid && m_axi_bready ? 1 : 0);
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == `OGC_CLIENT_COMB)
        count_comb_burst(longint'(m_axi_araddr), 1'b0);
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == `OGC_CLIENT_COMB)
        count_comb_burst(longint'(m_axi_awaddr), 1'b1);
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rresp[1]) read_burst_err[m_axi_rid] = 1;
        if (m_axi_rlast && read_burst_err[m_axi_rid]) begin
          read_err_bursts++;
          if (m_axi_rid == 4'd0) fetch_err_bursts++;
          read_burst_err[m_axi_rid] = 0;
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) write_err_bursts++;
      if (m_axi_arvalid && m_axi_arready) begin
        bursts_read++;
        check_burst(int'(m_axi_arid), longint'(m_axi_araddr), int'(m_axi_arlen), DIR_READ);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        bursts_write++;
        check_burst(int'(m_axi_awid), longint'(m_axi_awaddr), int'(m_axi_awlen), DIR_WRITE);
      end

      // Descriptor reads answered with an error
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 4'd0) begin
        if (id0_ar_addr.size() == 0) begin
          fail("read data on id 0 without a read address");
        end else begin
          if (m_axi_rresp[1]) begin
            if (qt_trace) $display("[tb] @%0d descriptor read at 0x%0h answered with an error", cycle, id0_ar_addr[0]);
            mark_fetch_error(id0_ar_addr[0], id0_ar_len[0]);
          end
          if (m_axi_rlast) begin
            void'(id0_ar_addr.pop_front());
            void'(id0_ar_len.pop_front());
          end
        end
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 4'd0) begin
        check_disabled_fetch(longint'(m_axi_araddr), int'(m_axi_arlen));
        mark_desc_read(longint'(m_axi_araddr), int'(m_axi_arlen));
        id0_ar_addr.push_back(longint'(m_axi_araddr));
        id0_ar_len.push_back(int'(m_axi_arlen));
      end

      // Completion-record write answered with an error
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 4'd0) begin
        if (id0_aw_addr.size() == 0) begin
          fail("write response on id 0 without a write address");
        end else begin
          if (m_axi_bresp[1] && id0_aw_addr[0] >= cq_lo && id0_aw_addr[0] < cq_hi && !fatal_seen) begin
            fatal_seen = 1;
            fatal_cycle = cycle;
            $display("[tb] @%0d completion-record write at 0x%0h answered with an error", cycle, id0_aw_addr[0]);
          end
          void'(id0_aw_addr.pop_front());
        end
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == 4'd0) id0_aw_addr.push_back(longint'(m_axi_awaddr));
    end
  end

  // ---------------------------------------------------------------------
  // Rings and completion ring
  // ---------------------------------------------------------------------

  longint ring_base[4];
  int     ring_log2[4];
  int     ring_prod[4];
  int     ring_cons[4];
  bit     ring_on[4];
  int     ring_open[4][$];
  int     ring_todo[4][$];
  bit     ring_fetch_errors[4];
  longint cq_base;
  int     cq_log2;
  int     cq_seen;
  bit     use_high;
  bit     addr_junk;
  bit     irq_mode;
  int     completed;
  int     expected_total;
  longint last_done_cycle;
  longint max_dec_cycles;
  longint last_dec_cycles;
  int     status_count[8];
  longint retries_seen = 0;
  longint retries_unsure = 0;

  // Restart the retry tally at every reset of the block, whoever asserts it
  always @(posedge clk) begin
    if (!rst_n) begin
      retries_seen = 0;
      retries_unsure = 0;
    end
  end

  // Active error ranges, kept so that they can be put back after a clear
  longint err_lo[$];
  longint err_hi[$];
  bit     err_write[$];
  logic [1:0] err_resp[$];
  int     err_inst[$];

  task automatic add_error_range(longint lo, longint hi, bit is_write, logic [1:0] resp, int inst);
    err_lo.push_back(lo);
    err_hi.push_back(hi);
    err_write.push_back(is_write);
    err_resp.push_back(resp);
    err_inst.push_back(inst);
    u_mem.add_error(lo, hi, is_write, resp);
  endtask

  // Drop the error ranges of one instance (or -2 for descriptor ranges)
  task automatic drop_errors(int inst);
    u_mem.clear_errors();
    for (int e = err_lo.size() - 1; e >= 0; e--) begin
      if (err_inst[e] == inst) begin
        err_lo.delete(e);
        err_hi.delete(e);
        err_write.delete(e);
        err_resp.delete(e);
        err_inst.delete(e);
      end
    end
    for (int e = 0; e < err_lo.size(); e++) u_mem.add_error(err_lo[e], err_hi[e], err_write[e], err_resp[e]);
  endtask

  task automatic clear_all_errors();
    u_mem.clear_errors();
    err_lo.delete();
    err_hi.delete();
    err_write.delete();
    err_resp.delete();
    err_inst.delete();
  endtask

  // Forget every job, and forbid every old buffer
  task automatic retire_all();
    for (int g = 0; g < rg_live.size(); g++) rg_live[g] = 1'b0;
    for (int r = 0; r < loop_4; r++) begin
      ring_open[r].delete();
      ring_todo[r].delete();
      for (int i = 0; i < loop_256; i++) fetch_mark[r][i] = 0;
      ring_on[r] = 0;
      ring_off[r] = 0;
      for (int i = 0; i < loop_256; i++) posted_off[r][i] = 0;
      ring_fetch_errors[r] = 0;
    end
    clear_all_errors();
    fatal_seen = 0;
  endtask

  task automatic fill_cq_pattern();
    for (int i = 0; i < 16 * (1 << cq_log2); i++) u_mem.write_byte(cq_base + i, 8'hEE);
  endtask

  task automatic setup_cq(int log2size);
    cq_log2 = log2size;
    cq_base = CQ_AREA + (use_high ? HIGH_OFFSET : 0);
    cq_seen = 0;
    fill_cq_pattern();
    axil_write(`OGC_REG_CQ_BASE_LO, cq_base[31:0]);
    axil_write(`OGC_REG_CQ_BASE_HI, cq_base[63:32]);
    axil_write(`OGC_REG_CQ_LOG2SIZE, log2size);
    cq_lo = cq_base;
    cq_hi = cq_base + 16 * (1 << log2size);
  endtask

  task automatic setup_comb();
    comb_lo = COMB_AREA + (use_high ? HIGH_OFFSET : 0);
    comb_hi = comb_lo + 32 * 2048;
    axil_write(`OGC_REG_COMB_BASE_LO, comb_lo[31:0]);
    axil_write(`OGC_REG_COMB_BASE_HI, comb_lo[63:32]);
  endtask

  // Program a disabled, empty ring and enable it
  task automatic setup_ring(int r, int log2size, bit enable);
    ring_log2[r] = log2size;
    ring_base[r] = RING_AREA + r * 64'h4000 + ((use_high && r[0]) ? HIGH_OFFSET : 0);
    ring_prod[r] = 0;
    ring_cons[r] = 0;
    fetch_area_lo[r] = ring_base[r];
    fetch_area_hi[r] = ring_base[r] + 64 * (1 << log2size);
    axil_write(ring_reg(r, `OGC_RING_BASE_LO), ring_base[r][31:0]);
    axil_write(ring_reg(r, `OGC_RING_BASE_HI), ring_base[r][63:32]);
    axil_write(ring_reg(r, `OGC_RING_LOG2SIZE), log2size);
    if (enable) begin
      axil_write(ring_reg(r, `OGC_RING_CTRL), 1);
      ring_on[r] = 1;
    end
  endtask

  // Write one descriptor into its ring slot
  task automatic write_desc(int inst);
    int d = inst_def[inst];
    int r = inst_ring[inst];
    longint at = ring_base[r] + 64 * inst_index[inst];
    longint in_addr = inst_in_addr[inst];
    longint out_addr = inst_out_addr[inst];

    // Junk above ADDR_WIDTH must be ignored
    if (addr_junk && ADDR_WIDTH < 64) begin
      in_addr = in_addr | (longint'($urandom) << ADDR_WIDTH);
      out_addr = out_addr | (longint'($urandom) << ADDR_WIDTH);
    end
    mem_write_word(at + 0, def_w0[d]);
    mem_write_word(at + 4, inst_tag[inst]);
    mem_write_word(at + 8, def_w2[d]);
    mem_write_word(at + 12, def_w3[d]);
    mem_write_word(at + 16, in_addr[31:0]);
    mem_write_word(at + 20, in_addr[63:32]);
    mem_write_word(at + 24, out_addr[31:0]);
    mem_write_word(at + 28, out_addr[63:32]);
    for (int w = 8; w < 16; w++) mem_write_word(at + 4 * w, def_search(d) ? def_hi[d][32*(w-8)+:32] : $urandom);
  endtask

  function automatic int ring_free(int r);
    int size = 1 << ring_log2[r];
    return size - 1 - ((ring_prod[r] - ring_cons[r] + size) % size);
  endfunction

  int err_fetch_pct = 0;
  int err_read_pct = 0;
  int err_write_pct = 0;

  // Post up to count jobs of a ring with one doorbell
  task automatic post_jobs(int r, int count);
    int size = 1 << ring_log2[r];
    int inst;
    int posted = 0;
    while (posted < count && ring_todo[r].size() > 0 && ring_free(r) > 0) begin
      inst = ring_todo[r].pop_front();
      inst_index[inst] = ring_prod[r];
      write_desc(inst);
      desc_read[r][ring_prod[r]] = 0;

      // Inject the planned errors
      if (err_fetch_pct > 0 && !ring_fetch_errors[r] && $urandom_range(99, 0) < err_fetch_pct) begin
        add_error_range(ring_base[r] + 64 * ring_prod[r], ring_base[r] + 64 * ring_prod[r] + 63, 0,
                        $urandom_range(1, 0) ? `OGC_RESP_SLVERR : `OGC_RESP_DECERR, -2);
        ring_fetch_errors[r] = 1;
      end
      inst_state[inst] = STATE_POSTED;
      inst_post_cycle[inst] = cycle;
      slot_inst[r][ring_prod[r]] = inst;
      if (qt_trace) $display("[tb] @%0d %s posted on ring %0d index %0d", cycle, def_name[inst_def[inst]], r, ring_prod[r]);
      if (ring_off[r]) posted_off[r][ring_prod[r]] = 1;
      ring_open[r].push_back(inst);
      ring_prod[r] = (ring_prod[r] + 1) % size;
      posted++;
    end
    if (posted > 0) axil_write(ring_reg(r, `OGC_RING_PROD), ring_prod[r]);
  endtask

  // Search errors: the first entry whose LLR beats meet the read error, and the records whose write bursts
  // meet the write error. The checks assume that an entry reads only the beats of its own LLRs and that a
  // record is written by the beats of its own 32 bytes.
  int srch_read_entry[int];
  bit srch_write_free[int][int];

  function automatic bit beats_meet(longint lo, int len, longint err_lo, longint err_hi);
    longint first = lo & ~64'hF;
    longint last = (lo + len + 15) & ~64'hF;
    return first <= err_hi && last > err_lo;
  endfunction

  // Answer the LLRs of entry n of a search with an error
  task automatic plan_search_read(int inst, int n);
    int d = inst_def[inst];
    longint lo = inst_in_addr[inst] + entry_first(d, n);
    longint hi = lo + entry_bytes(d, n) - 1;
    int first = n;
    for (int k = 0; k < n; k++) begin
      if (beats_meet(inst_in_addr[inst] + entry_first(d, k), entry_bytes(d, k), lo, hi)) begin
        first = k;
        break;
      end
    end
    inst_force[inst] = ST_READ_ERR;
    srch_read_entry[inst] = first;
    add_error_range(lo, hi, 0, $urandom_range(1, 0) ? `OGC_RESP_SLVERR : `OGC_RESP_DECERR, inst);
  endtask

  // Answer the write of hit record h of a search with an error
  task automatic plan_search_write(int inst, int h);
    int d = inst_def[inst];
    longint lo = inst_out_addr[inst] + `OGC_SRCH_REC_BYTES * h;
    longint hi = lo + `OGC_SRCH_REC_BYTES - 1;
    inst_force[inst] = ST_WRITE_ERR;
    for (int r = 0; r < def_out_len[d] / `OGC_SRCH_REC_BYTES; r++)
      if (beats_meet(inst_out_addr[inst] + `OGC_SRCH_REC_BYTES * r, `OGC_SRCH_REC_BYTES, lo, hi))
        srch_write_free[inst][r] = 1;
    add_error_range(lo, hi, 1, $urandom_range(1, 0) ? `OGC_RESP_SLVERR : `OGC_RESP_DECERR, inst);
  endtask

  // Decide read and write errors for a job before it is posted
  task automatic plan_errors(int inst);
    int d = inst_def[inst];
    bit normal = (def_status[d] == ST_OK || def_status[d] == ST_CRC_FAIL) && def_comb_op(d) == 0;
    if (normal && def_search(d)) begin
      if (err_read_pct > 0 && $urandom_range(99, 0) < err_read_pct)
        plan_search_read(inst, $urandom_range(def_nent(d) - 1, 0));
      else if (def_out_len[d] > 0 && err_write_pct > 0 && $urandom_range(99, 0) < err_write_pct)
        plan_search_write(inst, $urandom_range(def_out_len[d] / `OGC_SRCH_REC_BYTES - 1, 0));
      return;
    end
    if (normal && def_in_len[d] > 0 && err_read_pct > 0 && $urandom_range(99, 0) < err_read_pct) begin
      inst_force[inst] = ST_READ_ERR;
      rg_live[inst_out_region[inst]] = 1'b0;
      add_error_range(inst_in_addr[inst] + $urandom_range(def_in_len[d] - 1, 0),
                      inst_in_addr[inst] + def_in_len[d] - 1, 0,
                      $urandom_range(1, 0) ? `OGC_RESP_SLVERR : `OGC_RESP_DECERR, inst);
    end else if (normal && def_out_len[d] > 0 && err_write_pct > 0 && $urandom_range(99, 0) < err_write_pct) begin
      inst_force[inst] = ST_WRITE_ERR;
      add_error_range(inst_out_addr[inst], inst_out_addr[inst] + def_out_len[d] - 1, 1,
                      $urandom_range(1, 0) ? `OGC_RESP_SLVERR : `OGC_RESP_DECERR, inst);
    end
  endtask

  // Check the output buffer and the bytes around it
  int abort_left_unchanged = 0;
  int abort_left_full = 0;
  bit inst_early[int];
  longint inst_found_cycle[int];
  int aborted_fetch_errors = 0;

  function automatic void check_output(int inst, int status);
    int d = inst_def[inst];
    longint out_addr = inst_out_addr[inst];
    bit data_valid = (status == ST_OK || status == ST_CRC_FAIL);
    bit data_free = (status == ST_WRITE_ERR);
    bit aborted = (status == ST_ABORTED);
    bit early = inst_early.exists(inst);
    bit in_out;
    longint a;
    byte unsigned seen;
    byte unsigned expected;
    byte unsigned prior;
    int bad = 0;
    int bad_kept = 0;
    int bad_full = 0;
    int offset;
    string first_bad = "";
    string first_kept = "";
    for (int b = 0; b < inst_guard_len[inst]; b++) begin
      a = inst_guard_lo[inst] + b;
      seen = u_mem.read_byte(a);
      prior = guard_pool[inst_guard_off[inst]+b];
      in_out = a >= out_addr && a < out_addr + def_out_len[d];
      if (in_out) offset = def_out_off[d] + int'(a - out_addr);

      // An aborted job leaves its buffer as it was or holds its whole output
      if (in_out && aborted) begin
        if (seen != prior) begin
          if (bad_kept == 0)
            first_kept = $sformatf("byte %0d (0x%0h) is 0x%02h, was 0x%02h", a - out_addr, a, seen, prior);
          bad_kept++;
        end
        if (seen != out_pool[offset]) bad_full++;
        continue;
      end
      if (in_out && data_valid) expected = out_pool[offset];
      else if (in_out && data_free) continue;
      else expected = prior;
      if (seen != expected) begin
        if (bad == 0)
          first_bad = $sformatf("byte %0d of the output (0x%0h): 0x%02h, expected 0x%02h", a - out_addr, a, seen,
                                expected);
        bad++;
      end
    end
    check(bad == 0, $sformatf("job %s (ring %0d index %0d): %0d wrong bytes in or around the output, first %s",
                              def_name[d], inst_ring[inst], inst_index[inst], bad, first_bad));
    if (!aborted) return;
    if (bad_kept == 0) begin
      abort_left_unchanged++;
    end else if (early) begin
      fail($sformatf("job %s (ring %0d index %0d) aborted before its descriptor was read: output changed, %s",
                     def_name[d], inst_ring[inst], inst_index[inst], first_kept));
    end else if (!def_abort_full[d]) begin
      fail($sformatf("aborted job %s (ring %0d index %0d) writes no output, but %0d bytes changed, first %s",
                     def_name[d], inst_ring[inst], inst_index[inst], bad_kept, first_kept));
    end else if (bad_full != 0) begin
      fail($sformatf("aborted job %s (ring %0d index %0d) left part of its output: %0d of %0d bytes differ from the buffer before, %0d from the model output, first %s",
                     def_name[d], inst_ring[inst], inst_index[inst], bad_kept, def_out_len[d], bad_full, first_kept));
    end else begin
      abort_left_full++;
    end
  endfunction

  // Search counters that the records imply, and what aborted searches may add
  longint srch_ent_seen = 0;
  longint srch_early_seen = 0;
  longint srch_hit_seen = 0;
  longint srch_ent_unsure = 0;
  longint srch_early_unsure = 0;
  longint srch_hit_unsure = 0;
  int     srch_records_checked = 0;
  int     srch_last_hits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      srch_ent_seen = 0;
      srch_early_seen = 0;
      srch_hit_seen = 0;
      srch_ent_unsure = 0;
      srch_early_unsure = 0;
      srch_hit_unsure = 0;
    end
  end

  // Word 3 and CYCLES of a search record. Gives the hit records that the output must hold.
  task automatic check_search_record(int inst, int exp_status, logic [31:0] word2, logic [31:0] word3, string who,
                                     output int hits);
    int d = inst_def[inst];
    int nent = def_nent(d);
    int all_hits = entries_with(d, nent, "h");
    int all_early = entries_with(d, nent, "e");
    int seen_hits = int'(word3[`OGC_C3_HITS]);
    int seen_early = int'(word3[`OGC_C3_EARLY]);
    int decoded;
    int last_entry;
    byte unsigned first_byte;
    srch_last_hits = seen_hits;
    check((word3 & ~32'h0000_0F0F) == 0, $sformatf("%s: reserved bits of word 3 set (0x%08h)", who, word3));
    check(def_entries[d].len() == nent, $sformatf("%s: job file gives %0d entry outcomes for NENT %0d", who,
                                                  def_entries[d].len(), nent));
    check(def_word3[d] == {20'd0, 4'(all_early), 4'd0, 4'(all_hits)},
          $sformatf("%s: job file word 3 0x%08h disagrees with its entry outcomes %s", who, def_word3[d],
                    def_entries[d]));
    hits = 0;
    decoded = 0;
    case (exp_status)
      ST_OK, ST_CRC_FAIL, ST_WRITE_ERR: begin
        decoded = nent;
        hits = all_hits;
        check(word3 == def_word3[d], $sformatf("%s: HITS %0d EARLY %0d, expected %0d and %0d", who, seen_hits,
                                               seen_early, all_hits, all_early));
      end
      ST_READ_ERR: begin
        decoded = srch_read_entry.exists(inst) ? srch_read_entry[inst] : 0;
        hits = entries_with(d, decoded, "h");
        check(seen_hits == hits && seen_early == entries_with(d, decoded, "e"),
              $sformatf("%s: read error on entry %0d, HITS %0d EARLY %0d, expected %0d and %0d", who, decoded,
                        seen_hits, seen_early, hits, entries_with(d, decoded, "e")));
      end
      ST_ABORTED: begin
        // Whole records of the first HITS hits, and every entry before the last of them reached its verdict
        hits = seen_hits <= all_hits ? seen_hits : all_hits;
        check(seen_hits <= all_hits && seen_early <= all_early,
              $sformatf("%s: aborted with HITS %0d EARLY %0d, the model finds %0d and %0d", who, seen_hits,
                        seen_early, all_hits, all_early));
        if (inst_early.exists(inst))
          check(word3 == 0, $sformatf("%s: aborted before its fetch, word 3 0x%08h", who, word3));
        if (hits > 0) begin
          first_byte = out_pool[def_out_off[d]+`OGC_SRCH_REC_BYTES*(hits-1)];
          last_entry = int'(first_byte[`OGC_HR0_ENTRY]);
          check(seen_early >= entries_with(d, last_entry, "e"),
                $sformatf("%s: aborted after the hit of entry %0d with EARLY %0d, expected at least %0d", who,
                          last_entry, seen_early, entries_with(d, last_entry, "e")));
        end
        srch_ent_unsure += nent;
        srch_early_unsure += all_early;
        srch_hit_unsure += all_hits;
      end
      default: ;
    endcase

    // CYCLES sums the entries decoded
    if (decoded == 0 && exp_status != ST_ABORTED) begin
      check(word2 == 0, $sformatf("%s: CYCLES %0d with no entry decoded", who, word2));
    end else if (exp_status != ST_ABORTED) begin
      check(word2 != 0, $sformatf("%s: CYCLES 0 after %0d entries", who, decoded));
      if (def_cycles_max[d] > 0)
        check(word2 <= def_cycles_max[d], $sformatf("%s: CYCLES %0d above %0d", who, word2, def_cycles_max[d]));
      if (word2 > max_dec_cycles) max_dec_cycles = word2;
    end
    srch_ent_seen += decoded;
    srch_early_seen += entries_with(d, decoded, "e");
    srch_hit_seen += exp_status == ST_ABORTED ? seen_hits : entries_with(d, decoded, "h");
    srch_records_checked++;
  endtask

  // Hit records of a search: the expected records, whole, then the buffer as it was
  function automatic void check_search_output(int inst, int status, int hits);
    int d = inst_def[inst];
    longint out_addr = inst_out_addr[inst];
    longint a;
    int rec;
    int offset;
    byte unsigned seen;
    byte unsigned expected;
    int bad = 0;
    string first_bad = "";
    for (int b = 0; b < inst_guard_len[inst]; b++) begin
      a = inst_guard_lo[inst] + b;
      seen = u_mem.read_byte(a);
      expected = guard_pool[inst_guard_off[inst]+b];
      if (a >= out_addr && a < out_addr + `OGC_SRCH_REC_BYTES * hits) begin
        offset = int'(a - out_addr);
        rec = offset / `OGC_SRCH_REC_BYTES;
        if (status == ST_WRITE_ERR && srch_write_free.exists(inst) && srch_write_free[inst].exists(rec)) continue;
        expected = out_pool[def_out_off[d]+offset];
      end
      if (seen != expected) begin
        if (bad == 0)
          first_bad = $sformatf("byte %0d of the records (0x%0h, record %0d): 0x%02h, expected 0x%02h", a - out_addr,
                                a, int'(a - out_addr) / `OGC_SRCH_REC_BYTES, seen, expected);
        bad++;
      end
    end
    check(bad == 0, $sformatf("search %s (ring %0d index %0d): %0d wrong bytes in or around %0d hit records, first %s",
                              def_name[d], inst_ring[inst], inst_index[inst], bad, hits, first_bad));
    if (status == ST_ABORTED && hits == 0) abort_left_unchanged++;
    else if (status == ST_ABORTED) abort_left_full++;
  endfunction

  // ---------------------------------------------------------------------
  // Short-code decodes
  // ---------------------------------------------------------------------

  localparam int SHORT_CYCLES_MAX = 300;

  // Decisions that the records show, and aborted short jobs that may have decided unseen
  longint short_seen = 0;
  longint short_unsure = 0;
  int     short_ok = 0;
  longint short_cycles_max = 0;
  longint short_cycles_of_a[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      short_seen = 0;
      short_unsure = 0;
    end
  end

  function automatic bit def_short(int d);
    return def_opcode(d) == 1 && def_w2[d][10:0] >= 1 && def_w2[d][10:0] <= 11;
  endfunction

  // Polar decode at a list size, ADAPT clear
  function automatic bit def_polar_at(int d, int list);
    return def_opcode(d) == 1 && !def_short(d) && !def_w0[d][11] && (1 << def_w0[d][5:4]) == list;
  endfunction

  // Record of a short-code decode that passed validation. CYCLES depends on A alone, so every decision of
  // one A must give the same count.
  task automatic check_short_record(int inst, int exp_status, int crc, int retry, logic [31:0] word2,
                                    logic [31:0] word3, string who);
    int d = inst_def[inst];
    int a = int'(def_w2[d][10:0]);
    bit decided = exp_status == ST_OK || exp_status == ST_WRITE_ERR;
    check(crc == 0 && retry == 0, $sformatf("%s: CRC0 CRC1 SEG 0x%0h and RETRY 0x%0h, expected 0 for a short code", who,
                                            crc, retry));
    if (!decided) begin
      check(word3 == 0, $sformatf("%s: word 3 0x%08h, expected 0 for status %0d", who, word3, exp_status));
      if (exp_status == ST_READ_ERR) check(word2 == 0, $sformatf("%s: CYCLES %0d after a read error", who, word2));
      if (exp_status == ST_ABORTED) short_unsure++;
      return;
    end
    if (!def_word3_set[d]) abort_test($sformatf("%s: the job file gives no word 3 for a short-code decode", who));
    check(word3 == def_word3[d],
          $sformatf("%s: word 3 0x%08h (CORR %0d MARGIN %0d), expected 0x%08h (CORR %0d MARGIN %0d)", who, word3,
                    word3[`OGC_C3_CORR], word3[`OGC_C3_MARGIN], def_word3[d], def_word3[d][`OGC_C3_CORR],
                    def_word3[d][`OGC_C3_MARGIN]));
    check(word2 > 0 && word2 <= SHORT_CYCLES_MAX,
          $sformatf("%s: CYCLES %0d, expected 1 to %0d", who, word2, SHORT_CYCLES_MAX));
    if (def_cycles_max[d] > 0)
      check(word2 <= def_cycles_max[d], $sformatf("%s: CYCLES %0d above %0d", who, word2, def_cycles_max[d]));
    if (short_cycles_of_a.exists(a))
      check(word2 == short_cycles_of_a[a], $sformatf("%s: CYCLES %0d, but an earlier decision at A = %0d took %0d", who,
                                                     word2, a, short_cycles_of_a[a]));
    else short_cycles_of_a[a] = word2;
    if (word2 > short_cycles_max) short_cycles_max = word2;
    if (exp_status == ST_OK) short_ok++;
    short_seen++;
  endtask

  // CNT_SHORT against the decisions of the records
  task automatic check_short_counter();
    logic [31:0] data;
    axil_read(`OGC_REG_CNT_SHORT, data);
    check(data >= short_seen && data <= short_seen + short_unsure,
          $sformatf("CNT_SHORT %0d, expected %0d from the records%s", data, short_seen,
                    short_unsure > 0 ? $sformatf(" plus up to %0d of aborted jobs", short_unsure) : ""));
    if (short_seen == 0) return;
    $display("[tb] short codes: %0d decisions in the records (%0d OK), CNT_SHORT %0d, largest CYCLES %0d", short_seen,
             short_ok, data, short_cycles_max);
    foreach (short_cycles_of_a[a]) $display("[tb] short codes: CYCLES %0d at A = %0d", short_cycles_of_a[a], a);
  endtask

  // Check one completion record against its job
  task automatic check_record(int slot);
    longint at = cq_base + 16 * slot;
    logic [31:0] word0 = mem_read_word(at);
    logic [31:0] word1 = mem_read_word(at + 4);
    logic [31:0] word2 = mem_read_word(at + 8);
    logic [31:0] word3 = mem_read_word(at + 12);
    int ring = int'(word1[9:8]);
    int index = int'(word1[7:0]);
    int status = int'(word1[19:16]);
    int crc = int'(word1[26:24]);
    int retry = int'(word1[28:27]);
    int inst;
    int d;
    int exp_status;
    bit never_decoded;
    bit kept_write_err;
    bit fetch_failed;
    int srch_hits;
    string who;

    if (word1 == 32'hEEEE_EEEE) begin
      fail($sformatf("CQ_PROD passed slot %0d, but its record was not in memory", slot));
      return;
    end
    check((word1 & ~32'h1F0F_03FF) == 0,
          $sformatf("record %0d: reserved bits set (word1 0x%08h)", slot, word1));
    if (ring_open[ring].size() == 0) begin
      fail($sformatf("record %0d for ring %0d index %0d, which has no open job (status %0d tag 0x%08h)", slot,
                     ring, index, status, word0));
      return;
    end
    inst = ring_open[ring][0];
    d = inst_def[inst];
    if (inst_index[inst] != index) begin
      fail($sformatf("record %0d: ring %0d completed index %0d, expected index %0d next (in order per ring)", slot,
                     ring, index, inst_index[inst]));
      for (int k = 0; k < ring_open[ring].size(); k++) begin
        if (inst_index[ring_open[ring][k]] == index) begin
          inst = ring_open[ring][k];
          ring_open[ring].delete(k);
          break;
        end
      end
      if (inst_index[inst] != index) return;
      d = inst_def[inst];
    end else begin
      void'(ring_open[ring].pop_front());
    end
    who = $sformatf("job %s (ring %0d index %0d, A%s %0d %s %0d%s)", def_name[d], ring, index, def_search(d) ? "0" : "",
                    def_w2[d][10:0], def_search(d) ? "A1" : "E", def_search(d) ? def_w2[d][26:16] : def_w2[d][29:16],
                    def_comb_op(d) == 0 ? "" :
                    $sformatf(" COMB_OP %0d context %0d", def_comb_op(d), def_w0[d][20:16]));

    // A failed read belongs to the job last posted on its slot, which may be a later job than this one
    fetch_failed = fetch_mark[ring][index] && fetch_mark_inst[ring][index] == inst;

    // Expected status. A descriptor found by an abort before its read failed completes ABORTED. When the
    // answer was read after the failure, the block may have found it either before or after.
    if (fetch_failed && inst_abort[inst] == 2 &&
        ((inst_found_cycle.exists(inst) && inst_found_cycle[inst] < fetch_mark_cycle[ring][index]) ||
         status == ST_ABORTED)) begin
      exp_status = ST_ABORTED;
      inst_early[inst] = 1;
      aborted_fetch_errors++;
      $display("[tb] @%0d ring %0d index %0d: aborted, descriptor read failed at cycle %0d", cycle, ring, index,
               fetch_mark_cycle[ring][index]);
    end else if (fetch_failed) exp_status = ST_FETCH_ERR;
    else if (inst_abort[inst] == 2) exp_status = ST_ABORTED;
    else if (inst_force[inst] >= 0) exp_status = inst_force[inst];
    else exp_status = def_status[d];
    if (fetch_failed) fetch_mark[ring][index] = 0;
    check(status == exp_status, $sformatf("%s: status %0d, expected %0d", who, status, exp_status));
    if (!(def_search(d) || def_short(d)) || fetch_failed || exp_status inside {ST_INVALID, ST_FETCH_ERR} ||
        def_status[d] == ST_INVALID)
      check(word3 == 0, $sformatf("%s: word 3 0x%08h, expected 0", who, word3));
    // A record of a failed descriptor read carries tag 0, aborted or not
    check(word0 == (fetch_failed ? 32'd0 : inst_tag[inst]),
          $sformatf("%s: tag 0x%08h, expected 0x%08h", who, word0, fetch_failed ? 0 : inst_tag[inst]));

    // Search: CRC flags 0, HITS, EARLY and CYCLES by status
    srch_hits = 0;
    // A search that the model rejects is checked as any job that never decodes, aborted or not
    if (def_search(d) && def_status[d] != ST_INVALID && !(fetch_failed || exp_status inside {ST_INVALID, ST_FETCH_ERR})) begin
      check(crc == 0 && retry == 0, $sformatf("%s: CRC and RETRY flags 0x%0h, expected 0", who, word1[28:24]));
      check_search_record(inst, exp_status, word2, word3, who, srch_hits);
      never_decoded = 0;
    end else if (def_short(d) && def_status[d] != ST_INVALID && !(fetch_failed || exp_status inside {ST_INVALID, ST_FETCH_ERR})) begin
      check_short_record(inst, exp_status, crc, retry, word2, word3, who);
      never_decoded = 0;
    end else begin

    // CRC flags, retry flags and cycles
    never_decoded = exp_status inside {ST_INVALID, ST_FETCH_ERR, ST_READ_ERR, ST_COMB_ERR} || def_opcode(d) != 1;
    kept_write_err = exp_status == ST_WRITE_ERR && def_opcode(d) == 1 &&
                     (def_status[d] == ST_WRITE_ERR || inst_force[inst] == ST_WRITE_ERR);
    if (exp_status == ST_OK || exp_status == ST_CRC_FAIL) begin
      check(crc == def_crc[d], $sformatf("%s: CRC flags %0d, expected %0d", who, crc, def_crc[d]));
      check(retry == def_retry[d], $sformatf("%s: RETRY1 RETRY0 %0d, expected %0d", who, retry, def_retry[d]));
    end else if (never_decoded || exp_status == ST_ABORTED) begin
      check(crc == 0, $sformatf("%s: CRC flags %0d, expected 0 for status %0d", who, crc, exp_status));
      check(retry == 0, $sformatf("%s: RETRY1 RETRY0 %0d, expected 0 for status %0d", who, retry, exp_status));
    end else if (kept_write_err) begin
      check(crc == def_crc[d], $sformatf("%s: CRC flags %0d after a write error, expected %0d", who, crc, def_crc[d]));
      check(retry == def_retry[d], $sformatf("%s: RETRY1 RETRY0 %0d after a write error, expected %0d", who, retry,
                                             def_retry[d]));
      check(word2 != 0, $sformatf("%s: CYCLES 0 after a write error on a decode that finished", who));
      last_dec_cycles = word2;
    end else begin
      check(retry == 0, $sformatf("%s: RETRY1 RETRY0 %0d, expected 0 for status %0d", who, retry, exp_status));
    end

    // Tally the retries that CNT_RETRY must have counted, and those that an abort may hide
    if (exp_status == ST_OK || exp_status == ST_CRC_FAIL || kept_write_err) retries_seen += $countones(retry);
    else if (exp_status == ST_ABORTED && def_opcode(d) == 1 && def_w0[d][11]) retries_unsure += 2;
    if (never_decoded) begin
      check(word2 == 0, $sformatf("%s: CYCLES %0d, expected 0", who, word2));
    end else if (exp_status == ST_OK || exp_status == ST_CRC_FAIL) begin
      check(word2 != 0, $sformatf("%s: CYCLES 0 for a decode", who));
      if (def_cycles_max[d] > 0)
        check(word2 <= def_cycles_max[d], $sformatf("%s: CYCLES %0d above %0d", who, word2, def_cycles_max[d]));
      if (word2 > max_dec_cycles) max_dec_cycles = word2;
      last_dec_cycles = word2;
    end
    end
    inst_cycles[inst] = word2;
    inst_status[inst] = status;
    note_record(inst);

    // Output bytes
    if (def_search(d)) check_search_output(inst, exp_status, srch_hits);
    else check_output(inst, exp_status);
    inst_state[inst] = STATE_DONE;
    inst_done_cycle[inst] = cycle;
    last_done_cycle = cycle;
    status_count[status & 7]++;
    if (status == ST_FETCH_ERR) ring_fetch_errors[ring] = 1;
    rg_live[inst_in_region[inst]]  = 1'b0;
    rg_live[inst_out_region[inst]] = 1'b0;
    if (inst_force[inst] >= 0) drop_errors(inst);
    completed++;

    // Clear the slot for the next pass
    for (int b = 0; b < loop_16; b++) u_mem.write_byte(at + b, 8'hEE);
  endtask

  bit cq_cons_lazy = 0;

  // Read CQ_PROD and take every new record
  task automatic collect();
    logic [31:0] prod;
    int size = 1 << cq_log2;
    int fresh;
    axil_read(`OGC_REG_CQ_PROD, prod);
    if (prod >= size) begin
      fail($sformatf("CQ_PROD %0d outside a ring of %0d", prod, size));
      return;
    end
    fresh = (int'(prod) - cq_seen + size) % size;
    if (fresh == 0) return;
    for (int k = 0; k < fresh; k++) begin
      check_record(cq_seen);
      cq_seen = (cq_seen + 1) % size;
    end

    // Sometimes leave the completion ring full for a while
    if (cq_cons_lazy && $urandom_range(3, 0) == 0) repeat ($urandom_range(400, 50)) @(posedge clk);
    axil_write(`OGC_REG_CQ_CONS, cq_seen);
  endtask

  // Disable a ring for a while, or enable it again
  task automatic toggle_ring();
    int r = $urandom_range(3, 0);
    if (!ring_on[r]) return;
    if (!ring_off[r]) begin
      axil_write(ring_reg(r, `OGC_RING_CTRL), 0);
      ring_off[r] = 1;
      ring_off_cycle[r] = cycle;
      $display("[tb] @%0d ring %0d disabled", cycle, r);
    end else begin
      enable_ring(r);
    end
  endtask

  // Drop the marks before the write, because the ring may fetch as soon as the write lands
  task automatic enable_ring(int r);
    if (ring_off[r]) $display("[tb] @%0d ring %0d enabled", cycle, r);
    ring_off[r] = 0;
    for (int i = 0; i < loop_256; i++) posted_off[r][i] = 0;
    axil_write(ring_reg(r, `OGC_RING_CTRL), 1);
  endtask

  // Re-enable rings that halted on a fetch error
  int halts_serviced[4];

  task automatic service_halts();
    logic [31:0] status;
    logic [31:0] irq_status;
    for (int r = 0; r < loop_4; r++) begin
      if (!ring_fetch_errors[r]) continue;
      axil_read(ring_reg(r, `OGC_RING_STATUS), status);
      if (!status[0]) begin
        // Halt not visible yet unless a record told us so
        continue;
      end
      axil_read(`OGC_REG_IRQ_STATUS, irq_status);
      check(irq_status[1+r], $sformatf("ring %0d halted but IRQ_STATUS bit %0d is clear (0x%0h)", r, 1 + r,
                                       irq_status));
      axil_write(`OGC_REG_IRQ_STATUS, 32'd1 << (1 + r));
      drop_errors(-2);
      enable_ring(r);
      axil_expect(ring_reg(r, `OGC_RING_STATUS), 0, 32'h1, $sformatf("RING_STATUS %0d after re-enable", r));
      ring_fetch_errors[r] = 0;
      $display("[tb] @%0d ring %0d halted after a fetch error and was re-enabled", cycle, r);
      halts_serviced[r]++;
    end
  endtask

  // Refresh the consumer index and check it against the open jobs
  task automatic refresh_cons(int r);
    logic [31:0] cons;
    int size = 1 << ring_log2[r];
    int moved;
    int in_ring;
    int unseen;
    axil_read(ring_reg(r, `OGC_RING_CONS), cons);
    moved = (int'(cons[7:0]) - ring_cons[r] + size) % size;
    in_ring = (ring_prod[r] - ring_cons[r] + size) % size;
    check(cons < size && moved <= in_ring,
          $sformatf("RING_CONS %0d of ring %0d passed RING_PROD %0d (was %0d)", cons, r, ring_prod[r], ring_cons[r]));
    // A job passed by RING_CONS must have its record in memory, even if CQ_PROD has not reached it
    unseen = ring_open[r].size() - (ring_prod[r] - int'(cons[7:0]) + size) % size;
    for (int k = 0; k < unseen && k < ring_open[r].size(); k++) begin
      bit found = 0;
      int cq_size = 1 << cq_log2;
      for (int q = 0; q < cq_size && q < 64 && !found; q++) begin
        logic [31:0] word1 = mem_read_word(cq_base + 16 * ((cq_seen + q) % cq_size) + 4);
        if (word1 != 32'hEEEE_EEEE && int'(word1[9:8]) == r && int'(word1[7:0]) == inst_index[ring_open[r][k]])
          found = 1;
      end
      check(found, $sformatf("RING_CONS %0d of ring %0d passed index %0d before its completion record was written",
                             cons, r, inst_index[ring_open[r][k]]));
    end
    ring_cons[r] = int'(cons[7:0]) % size;
  endtask

  // Record the answer to an abort. A job found before its descriptor was read never runs, so its buffers
  // must stay untouched.
  function automatic void note_abort_answer(int inst, int answer);
    inst_abort[inst] = (answer == 2) ? 2 : 3;
    if (answer != 2) return;
    inst_found_cycle[inst] = cycle;
    if (desc_read[inst_ring[inst]][inst_index[inst]]) return;
    inst_early[inst] = 1;
    rg_live[inst_in_region[inst]]  = 1'b0;
    rg_live[inst_out_region[inst]] = 1'b0;
    $display("[tb] @%0d ring %0d index %0d was found before its descriptor was read", cycle, inst_ring[inst],
             inst_index[inst]);
  endfunction

  // Abort one job and settle its expected result
  int abort_pct = 0;
  task automatic try_abort();
    int r = $urandom_range(3, 0);
    int inst = -1;
    int index;
    logic [31:0] status;
    logic [31:0] irq_status;
    int polls = 0;

    // Prefer a ring with open jobs
    for (int k = 0; k < 4 && ring_open[r].size() == 0 && $urandom_range(3, 0) != 0; k++) r = (r + 1) % 4;
    if (ring_open[r].size() > 0 && $urandom_range(3, 0) != 0) begin
      // Half of the aborts hit the oldest job, which is the one most likely to be completing
      if ($urandom_range(1, 0)) inst = ring_open[r][0];
      else inst = ring_open[r][$urandom_range(ring_open[r].size() - 1, 0)];
      if (def_comb_op(inst_def[inst]) != 0 || inst_force[inst] >= 0 || inst_abort[inst] != 0) return;
      index = inst_index[inst];
    end else begin
      // An index without a posted job
      if (ring_free(r) == 0) return;
      index = ring_prod[r];
    end
    // Wait for interrupt bit 6, so that a status left by an earlier request is not taken for this one
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    axil_write(`OGC_REG_ABORT_REQ, {22'd0, 2'(r), 8'(index)});
    do begin
      axil_read(`OGC_REG_IRQ_STATUS, irq_status);
      polls++;
      if (polls > 2000) abort_test($sformatf("abort of ring %0d index %0d never finished", r, index));
    end while (!irq_status[6]);
    axil_read(`OGC_REG_ABORT_STATUS, status);
    check(status[1:0] >= 2, $sformatf("IRQ_STATUS bit 6 set but ABORT_STATUS is %0d", status[1:0]));
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    if (inst < 0) begin
      check(status[1:0] == 3, $sformatf("abort of unposted ring %0d index %0d: status %0d, expected 3 (not found)",
                                        r, index, status[1:0]));
    end else begin
      $display("[tb] @%0d abort of ring %0d index %0d: %s", cycle, r, index, status[1:0] == 2 ? "found" : "not found");
      if (status[1:0] == 2) begin
        check(inst_state[inst] != STATE_DONE, $sformatf("abort found ring %0d index %0d after its record", r, index));
      end
      note_abort_answer(inst, status[1:0]);
    end
  endtask

  // Run every instance queued on the rings until all complete
  int  stall_limit = 400000;
  int  post_max = 8;
  int  doorbell_gap = 200;
  bit  keep_full = 0;

  int reset_min_done = 0;
  bit [1:0] reset_need = 2'b11;

  // The job loop runs in its own process, so that the coverage build compiles one copy of it
  longint engine_reset_at;
  bit     engine_was_reset;
  int     engine_posted = 0;
  int     engine_done = 0;
  event   engine_kick;

  task automatic run_jobs(input longint reset_at, output bit was_reset);
    int ticket;
    ticket = engine_posted++;
    engine_reset_at = reset_at;
    ->engine_kick;
    while (engine_done <= ticket) @(posedge clk);
    was_reset = engine_was_reset;
  endtask

  initial begin
    forever begin
      while (engine_done == engine_posted) @(engine_kick or posedge clk);
      run_jobs_body(engine_reset_at, engine_was_reset);
      engine_done++;
    end
  end

  task automatic run_jobs_body(input longint reset_at, output bit was_reset);
    longint last_progress = cycle;
    int done_before;
    int r;
    logic [31:0] irq_status;
    was_reset = 0;
    while (completed < expected_total) begin
      // Post on a random ring
      r = $urandom_range(3, 0);
      if (ring_todo[r].size() > 0 && ring_on[r]) begin
        if (ring_free(r) == 0 || keep_full) refresh_cons(r);
        post_jobs(r, keep_full ? 256 : $urandom_range(post_max, 1));
      end

      // Mid-traffic reset once bursts are open
      if (reset_at > 0 && (cycle >= reset_at || completed >= reset_min_done)) begin
        for (int w = 0; w < 5000 && !((reset_need[0] && reads_open > 0) || (reset_need[1] && writes_open > 0)); w++)
          @(posedge clk);
      end
      if (reset_at > 0 && (cycle >= reset_at || completed >= reset_min_done) &&
          ((reset_need[0] && reads_open > 0) || (reset_need[1] && writes_open > 0))) begin
        $display("[tb] @%0d reset with %0d read and %0d write bursts open, %0d of %0d jobs complete", cycle,
                 reads_open, writes_open, completed, expected_total);
        was_reset = 1;
        return;
      end

      if (abort_pct > 0 && $urandom_range(99, 0) < abort_pct) try_abort();
      if (toggle_pct > 0 && $urandom_range(99, 0) < toggle_pct) toggle_ring();

      // Wait for the interrupt or poll
      if (irq_mode) begin
        for (int w = 0; w < doorbell_gap && !irq; w++) @(posedge clk);
        axil_read(`OGC_REG_IRQ_STATUS, irq_status);
        if (irq_status[0]) axil_write(`OGC_REG_IRQ_STATUS, 32'h1);
      end else begin
        repeat ($urandom_range(doorbell_gap, 1)) @(posedge clk);
      end
      done_before = completed;
      collect();
      service_halts();
      if (completed != done_before) last_progress = cycle;
      for (int q = 0; q < loop_4; q++) if (ring_off[q] && cycle - last_progress > 5000) enable_ring(q);
      if (cycle - last_progress > stall_limit) begin
        for (int q = 0; q < loop_4; q++) begin
          if (ring_open[q].size() > 0)
            $display("[tb] ring %0d: %0d open jobs, oldest %s index %0d", q, ring_open[q].size(),
                     def_name[inst_def[ring_open[q][0]]], inst_index[ring_open[q][0]]);
        end
        abort_test($sformatf("no completion for %0d cycles, %0d of %0d jobs complete", stall_limit, completed,
                             expected_total));
      end
    end
    for (int q = 0; q < loop_4; q++) if (ring_off[q]) enable_ring(q);
  endtask

  // ---------------------------------------------------------------------
  // Run configuration
  // ---------------------------------------------------------------------

  int     seed = 1;
  int     mem_latency = 0;
  int     mem_stall = 0;
  bit     mem_reorder = 0;
  int     cq_log2_arg = 0;
  int     ring_log2_arg = 0;
  string  jobs_path = "";
  string  ring_mode = "file";

  task automatic configure_memory(int latency, int stall, bit reorder);
    u_mem.set_seed(seed);
    u_mem.set_latency(latency);
    u_mem.set_stall(stall);
    u_mem.set_reorder(reorder);
    u_mem.clear_errors();
    $display("[tb] memory latency %0d, stall %0d%%, reorder %0d", latency, stall, reorder);
  endtask

  // Fresh rings, completion ring and combining base after a reset
  int hold_ring = -1;

  task automatic setup_all(int cq_log2size, int ring_log2size);
    int log2size;
    axil_write(`OGC_REG_IRQ_MASK, irq_mode ? 32'h7F : 32'h0);
    setup_cq(cq_log2size);
    if (ENABLE_COMB) setup_comb();
    for (int r = 0; r < loop_4; r++) begin
      log2size = ring_log2size > 0 ? ring_log2size : $urandom_range(8, 2);
      setup_ring(r, log2size, r != hold_ring);
    end
    monitor_on = 1;
  endtask

  // Queue job definitions on rings as instances
  task automatic queue_defs(int first, int last, string mode);
    int inst;
    int r;
    for (int d = first; d < last; d++) begin
      if (mode == "file") r = def_ring[d];
      else if (mode == "one") r = 0;
      else r = $urandom_range(3, 0);
      // Keep combining jobs on their own ring so that their order holds
      if (def_comb_op(d) != 0) r = def_ring[d];
      make_instance(d, r, inst);
      plan_errors(inst);
      ring_todo[r].push_back(inst);
      expected_total++;
    end
  endtask

  function automatic void print_summary(string what);
    if (status_count[ST_ABORTED] > 0)
      $display("[tb] %s: aborted jobs left their output unchanged %0d times and whole %0d times, %0d expected ABORTED after a failed descriptor read",
               what, abort_left_unchanged, abort_left_full, aborted_fetch_errors);
    $display("[tb] %s: %0d jobs complete by cycle %0d, statuses OK %0d CRC_FAIL %0d INVALID %0d FETCH_ERR %0d READ_ERR %0d WRITE_ERR %0d ABORTED %0d COMB_ERR %0d, largest CYCLES %0d",
             what, completed, last_done_cycle, status_count[0], status_count[1], status_count[2], status_count[3],
             status_count[4], status_count[5], status_count[6], status_count[7], max_dec_cycles);
  endfunction

  task automatic reset_counts();
    completed = 0;
    expected_total = 0;
    max_dec_cycles = 0;
  endtask

  // Search counters against the records
  task automatic check_search_counters();
    logic [31:0] data;
    axil_read(`OGC_REG_CNT_SRCH_ENT, data);
    check(data >= srch_ent_seen && data <= srch_ent_seen + srch_ent_unsure,
          $sformatf("CNT_SRCH_ENT %0d, expected %0d from the records plus up to %0d", data, srch_ent_seen,
                    srch_ent_unsure));
    axil_read(`OGC_REG_CNT_SRCH_EARLY, data);
    check(data >= srch_early_seen && data <= srch_early_seen + srch_early_unsure,
          $sformatf("CNT_SRCH_EARLY %0d, expected %0d from the records plus up to %0d", data, srch_early_seen,
                    srch_early_unsure));
    axil_read(`OGC_REG_CNT_SRCH_HIT, data);
    check(data >= srch_hit_seen && data <= srch_hit_seen + srch_hit_unsure,
          $sformatf("CNT_SRCH_HIT %0d, expected %0d from the records plus up to %0d", data, srch_hit_seen,
                    srch_hit_unsure));
  endtask

  // Without the encoder the search counters read 0 and ignore writes, and the error counters hold exactly the
  // bursts answered with an error
  task automatic check_search_absent();
    logic [15:0] addr[3] = '{`OGC_REG_CNT_SRCH_ENT, `OGC_REG_CNT_SRCH_EARLY, `OGC_REG_CNT_SRCH_HIT};
    string name[3] = '{"CNT_SRCH_ENT", "CNT_SRCH_EARLY", "CNT_SRCH_HIT"};
    for (int k = 0; k < 3; k++) begin
      axil_expect(addr[k], 0, '1, $sformatf("%s without the search", name[k]));
      axil_write(addr[k], $urandom | 32'h1);
      axil_expect(addr[k], 0, '1, $sformatf("%s after a write, without the search", name[k]));
    end
    axil_expect(`OGC_REG_CNT_DESC_ERR, 32'(fetch_err_bursts), '1, "CNT_FETCH_ERR against the failed descriptor reads");
    axil_expect(`OGC_REG_CNT_RD_ERR, 32'(read_err_bursts), '1, "CNT_RD_ERR against the failed read bursts");
    axil_expect(`OGC_REG_CNT_WR_ERR, 32'(write_err_bursts), '1, "CNT_WR_ERR against the failed write bursts");
    $display("[tb] search counters read without the search, failed bursts at the port: %0d descriptor reads, %0d reads, %0d writes",
             fetch_err_bursts, read_err_bursts, write_err_bursts);
  endtask

  // Check that the counters agree with the records seen
  task automatic check_status_counters();
    logic [31:0] data;
    for (int s = 0; s < loop_8; s++)
      axil_expect(`OGC_REG_CNT_BASE + 16'(4 * s), status_count[s], 32'hFFFF_FFFF,
                  $sformatf("CNT_STATUS %0d", s));

    // Search entries, early stops and hits, with what aborted searches may add. Runs without a search read
    // them in the register test only.
    if (srch_records_checked > 0) check_search_counters();
    if (ENABLE_ENC == 0 && search_defs > 0) check_search_absent();

    check_short_counter();

    // An aborted adaptive decode may have started a second pass that its record does not show
    axil_read(`OGC_REG_CNT_RETRY, data);
    check(data >= retries_seen && data <= retries_seen + retries_unsure,
          $sformatf("CNT_RETRY %0d, expected %0d from the records%s", data, retries_seen,
                    retries_unsure > 0 ? $sformatf(" plus up to %0d of aborted jobs", retries_unsure) : ""));
  endtask

  // Random ring sizes, ring mode and job set from one file
  task automatic run_file_pass(string what, int first, int last, longint reset_at, output bit was_reset);
    reset_counts();
    queue_defs(first, last, ring_mode);
    $display("[tb] %s: %0d jobs on rings of 2^%0d..2^%0d, completion ring 2^%0d, %s", what, expected_total,
             ring_log2[0], ring_log2[3], cq_log2, irq_mode ? "interrupt driven" : "polled");
    run_jobs(reset_at, was_reset);
    if (!was_reset) print_summary(what);
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // Register checks as a table: optional write, then a read against an expected value
  string       tab_name[$];
  logic [15:0] tab_addr[$];
  bit          tab_write[$];
  logic [31:0] tab_data[$];
  logic [3:0]  tab_strb[$];
  logic [31:0] tab_expected[$];
  logic [31:0] tab_mask[$];

  function automatic void table_clear();
    tab_name.delete();
    tab_addr.delete();
    tab_write.delete();
    tab_data.delete();
    tab_strb.delete();
    tab_expected.delete();
    tab_mask.delete();
  endfunction

  function automatic void table_add(string name, logic [15:0] addr, bit write, logic [31:0] data, logic [3:0] strb,
                                    logic [31:0] expected, logic [31:0] mask);
    tab_name.push_back(name);
    tab_addr.push_back(addr);
    tab_write.push_back(write);
    tab_data.push_back(data);
    tab_strb.push_back(strb);
    tab_expected.push_back(expected);
    tab_mask.push_back(mask);
  endfunction

  task automatic table_run();
    logic [1:0] resp;
    for (int t = 0; t < tab_name.size(); t++) begin
      if (tab_write[t]) begin
        axil_write_resp(tab_addr[t], tab_data[t], tab_strb[t], resp);
        check(resp == `OGC_RESP_OKAY, $sformatf("%s: write response %0d", tab_name[t], resp));
      end
      axil_expect(tab_addr[t], tab_expected[t], tab_mask[t], tab_name[t]);
    end
  endtask

  // Register map, reset values, access types and counters
  task automatic test_regs();
    logic [31:0] data;
    logic [1:0]  resp;
    logic [31:0] build_value;
    longint      high_mask;
    logic [15:0] unmapped[$];
    int inst;
    bit was_reset;

    high_mask = ADDR_WIDTH >= 64 ? 64'hFFFF_FFFF : ((64'd1 << (ADDR_WIDTH - 32)) - 1);
    build_value = {`OGC_REG_MAP_VERSION, 8'd0, 4'(MAX_L), 2'b00, 1'(ENABLE_COMB), 1'(ENABLE_ENC)};

    // Reset values
    $display("[tb] reset values");
    table_clear();
    table_add("ID", `OGC_REG_ID, 0, 0, 4'h0, `OGC_ID_VALUE, '1);
    table_add("BUILD", `OGC_REG_BUILD, 0, 0, 4'h0, build_value, '1);
    table_add("IRQ_STATUS", `OGC_REG_IRQ_STATUS, 0, 0, 4'h0, 0, '1);
    table_add("IRQ_MASK", `OGC_REG_IRQ_MASK, 0, 0, 4'h0, 0, '1);
    table_add("FATAL", `OGC_REG_FATAL, 0, 0, 4'h0, 0, '1);
    table_add("CQ_BASE_LO", `OGC_REG_CQ_BASE_LO, 0, 0, 4'h0, 0, '1);
    table_add("CQ_BASE_HI", `OGC_REG_CQ_BASE_HI, 0, 0, 4'h0, 0, '1);
    table_add("CQ_LOG2SIZE", `OGC_REG_CQ_LOG2SIZE, 0, 0, 4'h0, 0, '1);
    table_add("CQ_PROD", `OGC_REG_CQ_PROD, 0, 0, 4'h0, 0, '1);
    table_add("CQ_CONS", `OGC_REG_CQ_CONS, 0, 0, 4'h0, 0, '1);
    table_add("ABORT_REQ", `OGC_REG_ABORT_REQ, 0, 0, 4'h0, 0, '1);
    table_add("ABORT_STATUS", `OGC_REG_ABORT_STATUS, 0, 0, 4'h0, 0, '1);
    table_add("COMB_BASE_LO", `OGC_REG_COMB_BASE_LO, 0, 0, 4'h0, 0, '1);
    table_add("COMB_BASE_HI", `OGC_REG_COMB_BASE_HI, 0, 0, 4'h0, 0, '1);
    table_add("COMB_TIMEOUT", `OGC_REG_COMB_TIMEOUT, 0, 0, 4'h0, 0, '1);
    table_add("LAST_DEC_CYCLES", `OGC_REG_LAST_DEC_CYC, 0, 0, 4'h0, 0, '1);
    for (int r = 0; r < loop_4; r++) begin
      table_add($sformatf("RING_BASE_LO %0d", r), ring_reg(r, `OGC_RING_BASE_LO), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("RING_BASE_HI %0d", r), ring_reg(r, `OGC_RING_BASE_HI), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("RING_LOG2SIZE %0d", r), ring_reg(r, `OGC_RING_LOG2SIZE), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("RING_PROD %0d", r), ring_reg(r, `OGC_RING_PROD), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("RING_CONS %0d", r), ring_reg(r, `OGC_RING_CONS), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("RING_CTRL %0d", r), ring_reg(r, `OGC_RING_CTRL), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("RING_STATUS %0d", r), ring_reg(r, `OGC_RING_STATUS), 0, 0, 4'h0, 0, '1);
    end
    for (int s = 0; s < loop_8; s++)
      table_add($sformatf("CNT_STATUS %0d", s), `OGC_REG_CNT_BASE + 16'(4 * s), 0, 0, 4'h0, 0, '1);
    table_add("CNT_FETCH_ERR", `OGC_REG_CNT_DESC_ERR, 0, 0, 4'h0, 0, '1);
    table_add("CNT_RD_ERR", `OGC_REG_CNT_RD_ERR, 0, 0, 4'h0, 0, '1);
    table_add("CNT_WR_ERR", `OGC_REG_CNT_WR_ERR, 0, 0, 4'h0, 0, '1);
    table_add("CNT_RETRY", `OGC_REG_CNT_RETRY, 0, 0, 4'h0, 0, '1);
    table_add("CNT_SRCH_ENT", `OGC_REG_CNT_SRCH_ENT, 0, 0, 4'h0, 0, '1);
    table_add("CNT_SRCH_EARLY", `OGC_REG_CNT_SRCH_EARLY, 0, 0, 4'h0, 0, '1);
    table_add("CNT_SRCH_HIT", `OGC_REG_CNT_SRCH_HIT, 0, 0, 4'h0, 0, '1);
    table_add("CNT_SHORT", `OGC_REG_CNT_SHORT, 0, 0, 4'h0, 0, '1);
    table_run();
    check(!irq, "irq high after reset");

    // Writable bits
    $display("[tb] writable bits");
    table_clear();
    table_add("IRQ_MASK all ones", `OGC_REG_IRQ_MASK, 1, '1, 4'hF, 32'h7F, '1);
    table_add("IRQ_MASK cleared", `OGC_REG_IRQ_MASK, 1, 0, 4'hF, 0, '1);
    table_add("CQ_BASE_LO all ones", `OGC_REG_CQ_BASE_LO, 1, '1, 4'hF, 32'hFFFF_FFF0, '1);
    table_add("CQ_BASE_HI all ones", `OGC_REG_CQ_BASE_HI, 1, '1, 4'hF, '1, 32'(high_mask));
    table_add("CQ_LOG2SIZE", `OGC_REG_CQ_LOG2SIZE, 1, 32'hFFFF_FFF5, 4'hF, 5, '1);
    table_add("CQ_CONS all ones", `OGC_REG_CQ_CONS, 1, '1, 4'hF, 32'h3FF, '1);
    table_add("CQ_CONS cleared", `OGC_REG_CQ_CONS, 1, 0, 4'hF, 0, '1);
    // The small build's combining registers are checked by the comb_regs test
    if (ENABLE_COMB) begin
      table_add("COMB_BASE_LO all ones", `OGC_REG_COMB_BASE_LO, 1, '1, 4'hF, 32'hFFFF_F800, '1);
      table_add("COMB_BASE_HI all ones", `OGC_REG_COMB_BASE_HI, 1, '1, 4'hF, '1, 32'(high_mask));
      table_add("COMB_TIMEOUT all ones", `OGC_REG_COMB_TIMEOUT, 1, '1, 4'hF, 32'hFFFF, '1);
    end
    for (int r = 0; r < loop_4; r++) begin
      table_add($sformatf("RING_BASE_LO %0d all ones", r), ring_reg(r, `OGC_RING_BASE_LO), 1, '1, 4'hF,
                32'hFFFF_FFC0, '1);
      table_add($sformatf("RING_BASE_HI %0d all ones", r), ring_reg(r, `OGC_RING_BASE_HI), 1, '1, 4'hF, '1,
                32'(high_mask));
      table_add($sformatf("RING_LOG2SIZE %0d", r), ring_reg(r, `OGC_RING_LOG2SIZE), 1, 32'hFFFF_FFF0 | (r + 2),
                4'hF, r + 2, '1);
    end

    // Byte strobes
    if (ENABLE_COMB) begin
      table_add("COMB_TIMEOUT", `OGC_REG_COMB_TIMEOUT, 1, 32'h0000_ABCD, 4'hF, 32'hABCD, '1);
      table_add("COMB_TIMEOUT after a write of byte 1 only", `OGC_REG_COMB_TIMEOUT, 1, 32'h5555_1234, 4'b0010,
                32'h12CD, '1);
      table_add("COMB_TIMEOUT after a write with no strobes", `OGC_REG_COMB_TIMEOUT, 1, 32'h5555_5555, 4'b0000,
                32'h12CD, '1);
    end
    table_add("RING_BASE_LO 3 after a write of byte 1 only", ring_reg(3, `OGC_RING_BASE_LO), 1, 32'h5555_1234,
              4'b0010, 32'hFFFF_12C0, '1);

    // Address bits 1:0 are ignored
    table_add("ID at byte address 3", 16'h0003, 0, 0, 4'h0, `OGC_ID_VALUE, '1);
    table_add("IRQ_MASK written at byte address 0x16", 16'h0016, 1, 32'h11, 4'hF, 32'h11, '1);
    table_add("IRQ_MASK cleared", `OGC_REG_IRQ_MASK, 1, 0, 4'hF, 0, '1);
    table_run();

    // Read-only registers ignore writes
    $display("[tb] read-only registers");
    table_clear();
    table_add("ID after a write", `OGC_REG_ID, 1, 0, 4'hF, `OGC_ID_VALUE, '1);
    table_add("BUILD after a write", `OGC_REG_BUILD, 1, 0, 4'hF, build_value, '1);
    table_add("FATAL after a write", `OGC_REG_FATAL, 1, '1, 4'hF, 0, '1);
    table_add("CQ_PROD after a write", `OGC_REG_CQ_PROD, 1, 5, 4'hF, 0, '1);
    table_add("ABORT_STATUS after a write", `OGC_REG_ABORT_STATUS, 1, 3, 4'hF, 0, '1);
    table_add("LAST_DEC_CYCLES after a write", `OGC_REG_LAST_DEC_CYC, 1, 32'h1234, 4'hF, 0, '1);
    for (int r = 0; r < loop_4; r++) begin
      table_add($sformatf("RING_CONS %0d after a write", r), ring_reg(r, `OGC_RING_CONS), 1, 7, 4'hF, 0, '1);
      table_add($sformatf("RING_STATUS %0d after a write", r), ring_reg(r, `OGC_RING_STATUS), 1, 3, 4'hF, 0, '1);
    end
    table_run();
    axil_write(`OGC_REG_SLOT_TICK, 32'h1);

    // Unmapped addresses answer SLVERR and change nothing
    $display("[tb] unmapped addresses");
    unmapped = '{16'h0008, 16'h000C, 16'h001C, 16'h0034, 16'h003C, 16'h0048, 16'h004C, 16'h0064, 16'h00FC,
                 16'h011C, 16'h0180, 16'h01FC, 16'h0240, 16'h0244, 16'h0FFC, 16'h1000, 16'h1014, 16'h1100,
                 16'h8014, 16'hFFFC};
    foreach (unmapped[i]) begin
      axil_read_resp(unmapped[i], data, resp);
      check(resp == `OGC_RESP_SLVERR && data == 0,
            $sformatf("read of unmapped 0x%04h: response %0d data 0x%08h, expected SLVERR and 0", unmapped[i], resp,
                      data));
      axil_write_resp(unmapped[i], 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == `OGC_RESP_SLVERR, $sformatf("write of unmapped 0x%04h: response %0d, expected SLVERR",
                                                unmapped[i], resp));
    end
    axil_expect(`OGC_REG_IRQ_MASK, 0, '1, "IRQ_MASK after writes to unmapped aliases");
    axil_expect(ring_reg(0, `OGC_RING_BASE_LO), 32'hFFFF_FFC0, '1, "RING_BASE_LO 0 after writes to unmapped aliases");
    axil_expect(`OGC_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after writes to unmapped addresses");

    // Offer a read 0 to 3 cycles after a write, so that one pair meets in
    // the cycle the write is taken, which is not visible at the ports
    for (int lag = 0; lag < 4; lag++) begin
      fork
        begin
          repeat (lag) @(posedge clk);
          axil_expect(`OGC_REG_ID, `OGC_ID_VALUE, '1, "ID read beside a write");
        end
        axil_write(ring_reg(2, `OGC_RING_BASE_LO), 32'h7700 + 32'h1000 * lag);
      join
      axil_expect(ring_reg(2, `OGC_RING_BASE_LO), 32'h7700 + 32'h1000 * lag, '1,
                  "RING_BASE_LO 2 written beside a read");
    end

    // Abort of nothing reports not found and raises interrupt bit 6
    $display("[tb] abort status and interrupt");
    axil_write(`OGC_REG_ABORT_REQ, {22'd0, 2'd2, 8'd5});
    for (int p = 0; p < loop_200; p++) begin
      axil_read(`OGC_REG_ABORT_STATUS, data);
      if (data[1:0] >= 2) break;
    end
    check(data == 3, $sformatf("ABORT_STATUS %0d after aborting an empty ring, expected 3", data));
    axil_expect(`OGC_REG_IRQ_STATUS, 32'h40, '1, "IRQ_STATUS after an abort");
    check(!irq, "irq high with IRQ_MASK zero");
    axil_write(`OGC_REG_IRQ_MASK, 32'h40);
    repeat (2) @(posedge clk);
    check(irq, "irq low with IRQ_STATUS bit 6 and its mask set");
    axil_write(`OGC_REG_IRQ_STATUS, 32'hFFFF_FFBF);
    axil_expect(`OGC_REG_IRQ_STATUS, 32'h40, '1, "IRQ_STATUS after clearing other bits");
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    axil_expect(`OGC_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after clearing bit 6");
    repeat (2) @(posedge clk);
    check(!irq, "irq high after its status bit was cleared");
    axil_write(`OGC_REG_IRQ_MASK, 32'h0);

    // Counters from invalid descriptors and a fetch error
    $display("[tb] counters");
    use_high = 1;
    irq_mode = 0;
    configure_memory(0, 0, 0);
    axil_write(`OGC_REG_COMB_TIMEOUT, 32'h0);
    for (int r = 0; r < loop_4; r++) axil_write(ring_reg(r, `OGC_RING_BASE_HI), 0);
    setup_all(4, 3);
    reset_counts();
    queue_defs(0, def_name.size(), "file");
    run_jobs(0, was_reset);
    print_summary("invalid descriptors");
    check_status_counters();
    axil_expect(`OGC_REG_CQ_PROD, cq_seen, '1, "CQ_PROD after the invalid descriptors");
    axil_expect(`OGC_REG_IRQ_STATUS, 32'h1, 32'h7F, "IRQ_STATUS after completions");
    for (int s = 0; s < loop_8; s++) begin
      axil_write(`OGC_REG_CNT_BASE + 16'(4 * s), 32'h1234);
      axil_expect(`OGC_REG_CNT_BASE + 16'(4 * s), 0, '1, $sformatf("CNT_STATUS %0d after a write", s));
      status_count[s] = 0;
    end

    // One descriptor fetch that fails
    status_count[ST_INVALID] = 0;
    status_count[ST_OK] = 0;
    reset_counts();
    make_instance(0, 1, inst);
    ring_todo[1].push_back(inst);
    expected_total = 1;
    err_fetch_pct = 100;
    run_jobs(0, was_reset);
    err_fetch_pct = 0;
    check(status_count[ST_FETCH_ERR] == 1, "the failed descriptor read did not complete FETCH_ERR");
    axil_expect(`OGC_REG_CNT_DESC_ERR, 1, '1, "CNT_FETCH_ERR after one failed descriptor read");
    axil_expect(`OGC_REG_CNT_RD_ERR, 1, '1, "CNT_RD_ERR after one failed descriptor read");
    axil_expect(`OGC_REG_CNT_WR_ERR, 0, '1, "CNT_WR_ERR");
    axil_expect(`OGC_REG_CNT_BASE + 16'(4 * ST_FETCH_ERR), 1, '1, "CNT_STATUS 3");
    axil_write(`OGC_REG_CNT_DESC_ERR, 0);
    axil_write(`OGC_REG_CNT_RD_ERR, 0);
    axil_expect(`OGC_REG_CNT_DESC_ERR, 0, '1, "CNT_FETCH_ERR after a write");
    axil_expect(`OGC_REG_CNT_RD_ERR, 0, '1, "CNT_RD_ERR after a write");
    axil_write(`OGC_REG_CNT_WR_ERR, 32'h1234);
    axil_expect(`OGC_REG_CNT_WR_ERR, 0, '1, "CNT_WR_ERR after a write");
    axil_expect(`OGC_REG_CNT_RETRY, 0, '1, "CNT_RETRY after jobs without ADAPT");
    axil_write(`OGC_REG_CNT_RETRY, 32'h1234);
    axil_expect(`OGC_REG_CNT_RETRY, 0, '1, "CNT_RETRY after a write");
    axil_expect(`OGC_REG_CNT_SHORT, 0, '1, "CNT_SHORT after jobs without a short-code decode");
    axil_write(`OGC_REG_CNT_SHORT, 32'h1234);
    axil_expect(`OGC_REG_CNT_SHORT, 0, '1, "CNT_SHORT after a write");
    axil_expect(`OGC_REG_CNT_SRCH_ENT, 0, '1, "CNT_SRCH_ENT after jobs without a search");
    axil_write(`OGC_REG_CNT_SRCH_ENT, 32'h1234);
    axil_write(`OGC_REG_CNT_SRCH_EARLY, 32'hFFFF_FFFF);
    axil_write(`OGC_REG_CNT_SRCH_HIT, 32'h1);
    axil_expect(`OGC_REG_CNT_SRCH_ENT, 0, '1, "CNT_SRCH_ENT after a write");
    axil_expect(`OGC_REG_CNT_SRCH_EARLY, 0, '1, "CNT_SRCH_EARLY after a write");
    axil_expect(`OGC_REG_CNT_SRCH_HIT, 0, '1, "CNT_SRCH_HIT after a write");

    // The ring runs again after the halt was cleared
    reset_counts();
    make_instance(0, 1, inst);
    ring_todo[1].push_back(inst);
    expected_total = 1;
    run_jobs(0, was_reset);
    check(status_count[ST_INVALID] == 1, "ring 1 did not resume after its fetch error");

    // Set wins over a clear in the same cycle
    test_set_wins();
  endtask

  // Sweep a clear of interrupt bit 0 across the cycle of a completion
  task automatic test_set_wins();
    longint start;
    longint rise;
    longint delay;
    int inst;
    logic [31:0] data;
    bit irq_seen;
    int lost = 0;
    int set_after = 0;
    bit was_reset;
    $display("[tb] set wins over clear");
    axil_write(`OGC_REG_IRQ_MASK, 32'h1);
    axil_write(`OGC_REG_IRQ_STATUS, 32'h7F);
    axil_max_delay = 0;

    // Measure the delay from doorbell to interrupt
    reset_counts();
    make_instance(0, 2, inst);
    inst_index[inst] = ring_prod[2];
    write_desc(inst);
    ring_open[2].push_back(inst);
    ring_prod[2] = (ring_prod[2] + 1) % (1 << ring_log2[2]);
    inst_state[inst] = STATE_POSTED;
    expected_total = 1;
    start = cycle;
    axil_write(ring_reg(2, `OGC_RING_PROD), ring_prod[2]);
    while (!irq && cycle - start < 5000) @(posedge clk);
    rise = cycle - start;
    collect();
    axil_write(`OGC_REG_IRQ_STATUS, 32'h1);
    check(rise < 5000, "no interrupt after an invalid descriptor");

    // Clear at every offset around that delay
    for (int offset = -6; offset <= 6; offset++) begin
      make_instance(0, 2, inst);
      inst_index[inst] = ring_prod[2];
      write_desc(inst);
      ring_open[2].push_back(inst);
      ring_prod[2] = (ring_prod[2] + 1) % (1 << ring_log2[2]);
      inst_state[inst] = STATE_POSTED;
      expected_total++;
      start = cycle;
      axil_write(ring_reg(2, `OGC_RING_PROD), ring_prod[2]);
      delay = rise + offset - (cycle - start) - 2;
      irq_seen = 0;
      for (longint w = 0; w < delay; w++) begin
        @(posedge clk);
        if (irq) irq_seen = 1;
      end
      fork
        axil_write(`OGC_REG_IRQ_STATUS, 32'h1);
        for (int w = 0; w < loop_4; w++) begin
          @(posedge clk);
          if (irq) irq_seen = 1;
        end
      join
      while (completed < expected_total) collect();
      axil_read(`OGC_REG_IRQ_STATUS, data);
      if (data[0]) set_after++;
      else if (!irq_seen) lost++;
      axil_write(`OGC_REG_IRQ_STATUS, 32'h1);
    end
    axil_max_delay = 3;
    check(lost == 0, $sformatf("%0d completions left IRQ_STATUS bit 0 clear without irq ever rising", lost));
    $display("[tb] set-wins sweep: bit 0 kept %0d times of 13, no lost set %0d", set_after, lost == 0);
    axil_write(`OGC_REG_IRQ_MASK, 32'h0);
  endtask

  // Combining registers of either build, and a context that times out with no job
  task automatic test_comb_regs();
    logic [31:0] build_value = {`OGC_REG_MAP_VERSION, 8'd0, 4'(MAX_L), 2'b00, 1'(ENABLE_COMB), 1'(ENABLE_ENC)};
    logic [1:0] resp;
    $display("[tb] combining registers, ENABLE_COMB = %0d", ENABLE_COMB);
    table_clear();
    table_add("BUILD", `OGC_REG_BUILD, 0, 0, 4'h0, build_value, '1);
    for (int c = 0; c < 32; c++) begin
      table_add($sformatf("COMB_CTX_STATE %0d at reset", c), `OGC_REG_COMB_CTX_BASE + 16'(8 * c), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("COMB_CTX_TICK %0d at reset", c), `OGC_REG_COMB_CTX_BASE + 16'(8 * c + 4), 0, 0, 4'h0, 0,
                '1);
    end
    table_add("COMB_CTX_STATE 5 after a write", `OGC_REG_COMB_CTX_BASE + 16'(8 * 5), 1, '1, 4'hF, 0, '1);
    table_add("COMB_CTX_TICK 31 after a write", `OGC_REG_COMB_CTX_BASE + 16'(8 * 31 + 4), 1, '1, 4'hF, 0, '1);
    table_add("COMB_BASE_LO all ones", `OGC_REG_COMB_BASE_LO, 1, '1, 4'hF, ENABLE_COMB ? 32'hFFFF_F800 : 0, '1);
    table_add("COMB_BASE_HI all ones", `OGC_REG_COMB_BASE_HI, 1, '1, 4'hF, ENABLE_COMB ? 32'hFF : 0,
              ADDR_WIDTH >= 64 ? '1 : 32'((64'd1 << (ADDR_WIDTH - 32)) - 1));
    table_add("COMB_TIMEOUT all ones", `OGC_REG_COMB_TIMEOUT, 1, '1, 4'hF, ENABLE_COMB ? 32'hFFFF : 0, '1);
    table_add("COMB_TIMEOUT byte 1 only", `OGC_REG_COMB_TIMEOUT, 1, 32'h5555_12AB, 4'b0010,
              ENABLE_COMB ? 32'h12FF : 0, '1);
    table_add("COMB_TIMEOUT cleared", `OGC_REG_COMB_TIMEOUT, 1, 0, 4'hF, 0, '1);
    table_run();
    for (int k = 0; k < loop_4; k++) begin
      axil_write_resp(`OGC_REG_SLOT_TICK, $urandom, 4'hF, resp);
      check(resp == `OGC_RESP_OKAY, $sformatf("SLOT_TICK write: response %0d", resp));
    end
    axil_expect(`OGC_REG_SLOT_TICK, 0, '1, "SLOT_TICK reads 0");
    for (int c = 0; c < 32; c++)
      axil_expect(`OGC_REG_COMB_CTX_BASE + 16'(8 * c), 0, '1, $sformatf("COMB_CTX_STATE %0d after four ticks", c));
  endtask

  // Register values after a reset
  task automatic check_reset_values();
    table_clear();
    table_add("IRQ_STATUS after reset", `OGC_REG_IRQ_STATUS, 0, 0, 4'h0, 0, '1);
    table_add("IRQ_MASK after reset", `OGC_REG_IRQ_MASK, 0, 0, 4'h0, 0, '1);
    table_add("FATAL after reset", `OGC_REG_FATAL, 0, 0, 4'h0, 0, '1);
    table_add("CQ_PROD after reset", `OGC_REG_CQ_PROD, 0, 0, 4'h0, 0, '1);
    table_add("CQ_CONS after reset", `OGC_REG_CQ_CONS, 0, 0, 4'h0, 0, '1);
    table_add("ABORT_STATUS after reset", `OGC_REG_ABORT_STATUS, 0, 0, 4'h0, 0, '1);
    table_add("LAST_DEC_CYCLES after reset", `OGC_REG_LAST_DEC_CYC, 0, 0, 4'h0, 0, '1);
    for (int r = 0; r < loop_4; r++) begin
      table_add($sformatf("RING_CONS %0d after reset", r), ring_reg(r, `OGC_RING_CONS), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("RING_CTRL %0d after reset", r), ring_reg(r, `OGC_RING_CTRL), 0, 0, 4'h0, 0, '1);
      table_add($sformatf("RING_STATUS %0d after reset", r), ring_reg(r, `OGC_RING_STATUS), 0, 0, 4'h0, 0, '1);
    end
    for (int s = 0; s < loop_8; s++)
      table_add($sformatf("CNT_STATUS %0d after reset", s), `OGC_REG_CNT_BASE + 16'(4 * s), 0, 0, 4'h0, 0, '1);
    table_add("CNT_RETRY after reset", `OGC_REG_CNT_RETRY, 0, 0, 4'h0, 0, '1);
    table_add("CNT_SRCH_ENT after reset", `OGC_REG_CNT_SRCH_ENT, 0, 0, 4'h0, 0, '1);
    table_add("CNT_SRCH_EARLY after reset", `OGC_REG_CNT_SRCH_EARLY, 0, 0, 4'h0, 0, '1);
    table_add("CNT_SRCH_HIT after reset", `OGC_REG_CNT_SRCH_HIT, 0, 0, 4'h0, 0, '1);
    table_add("CNT_SHORT after reset", `OGC_REG_CNT_SHORT, 0, 0, 4'h0, 0, '1);
    table_run();
  endtask

  // Reset, then a doorbell in the first cycle that a later setup honours
  task automatic reset_and_first_cycle(int hold);
    int r = $urandom_range(3, 0);
    int count = $urandom_range(3, 1);
    int inst;
    bit was_reset;
    assert_reset(hold);
    retire_all();
    for (int s = 0; s < loop_8; s++) status_count[s] = 0;
    monitor_on = 0;
    release_reset_with_access(r, 8'(count));
    axil_expect(ring_reg(r, `OGC_RING_PROD), count, '1, "RING_PROD written in the first cycle");
    check_reset_values();
    hold_ring = r;
    setup_all(cq_log2_arg > 0 ? cq_log2_arg : $urandom_range(10, 2), 3);
    hold_ring = -1;

    // The doorbell already names the slots, so write them and enable
    reset_counts();
    for (int k = 0; k < count; k++) begin
      make_instance(0, r, inst);
      inst_index[inst] = k;
      write_desc(inst);
      inst_state[inst] = STATE_POSTED;
      slot_inst[r][k] = inst;
      ring_open[r].push_back(inst);
    end
    ring_prod[r] = count;
    expected_total = count;
    axil_write(ring_reg(r, `OGC_RING_CTRL), 1);
    ring_on[r] = 1;
    run_jobs(0, was_reset);
    check(status_count[ST_INVALID] == count,
          $sformatf("%0d of %0d jobs behind the first-cycle doorbell completed INVALID", status_count[ST_INVALID],
                    count));
  endtask

  // Reset alone, in mid-traffic, and a clean run after each
  task automatic test_reset(int invalid_defs);
    bit was_reset;
    int half = invalid_defs + (def_name.size() - invalid_defs) / 2;
    $display("[tb] reset alone from the random start state");
    reset_and_first_cycle($urandom_range(12, 1));
    for (int round = 0; round < loop_2; round++) begin
      $display("[tb] round %0d: traffic with a reset in the middle", round);
      reset_min_done = $urandom_range((half - invalid_defs) / 3, 0);
      reset_need = round == 0 ? 1 : 2;
      run_file_pass("traffic before reset", invalid_defs, half, cycle + $urandom_range(1500, 100), was_reset);
      reset_min_done = 0;
      check(was_reset, "the jobs finished before the reset could hit them, so the reset was not mid-traffic");
      reset_and_first_cycle($urandom_range(8, 1));
      $display("[tb] round %0d: clean run after the reset", round);
      run_file_pass("clean run", half, def_name.size(), 0, was_reset);
      check_status_counters();
    end
  endtask

  // Fatal completion-record write error, then recovery by reset
  task automatic test_fatal(int after);
    bit was_reset;
    longint at;
    logic [31:0] data;
    longint wait_start;
    $display("[tb] completion write error after %0d records", after);
    at = cq_base + 16 * after;
    u_mem.add_error(at, at + 15, 1, `OGC_RESP_SLVERR);
    reset_counts();
    queue_defs(0, def_name.size(), ring_mode);
    wait_start = cycle;
    while (!fatal_seen && cycle - wait_start < stall_limit) begin
      for (int r = 0; r < loop_4; r++) if (ring_todo[r].size() > 0) post_jobs(r, 4);
      repeat (100) @(posedge clk);
      if (cq_seen < after) collect();
    end
    check(fatal_seen, "the failing completion write never happened");
    repeat (3000) @(posedge clk);
    axil_expect(`OGC_REG_FATAL, 1, '1, "FATAL after a failed completion write");
    axil_expect(`OGC_REG_IRQ_STATUS, 32'h20, 32'h20, "IRQ_STATUS bit 5 after a failed completion write");
    axil_expect(`OGC_REG_CQ_PROD, after, '1, "CQ_PROD after a failed completion write");
    for (int r = 0; r < loop_4; r++)
      axil_expect(ring_reg(r, `OGC_RING_STATUS), 32'h2, 32'h2, $sformatf("RING_STATUS %0d fatal halt", r));
    axil_write(`OGC_REG_IRQ_STATUS, 32'h20);
    axil_expect(`OGC_REG_FATAL, 1, '1, "FATAL after clearing its interrupt");
    u_mem.clear_errors();
  endtask

  // Design-review cases on a 4-entry ring
  task automatic test_review(int first, int last);
    bit was_reset;
    int inst;
    logic [31:0] cons;
    $display("[tb] 4-entry ring kept full with reposting");
    keep_full = 1;
    abort_pct = 40;
    run_file_pass("full 4-entry ring", first, last, 0, was_reset);
    keep_full = 0;
    abort_pct = 0;
  endtask

  // Sustained load: all jobs posted at the start of one slot
  task automatic test_load_pass(string arrangement);
    int dec[$];
    int enc[$];
    int srch[$];
    int inst;
    bit was_reset;
    bit adaptive = arrangement == "adaptive";
    bit searches = arrangement inside {"separate, searches", "one ring, searches"};
    bit one_ring = arrangement inside {"one ring", "one ring, searches"};
    longint slot_start;
    longint retries_before = retries_seen;
    logic [31:0] data;
    for (int d = 0; d < def_name.size(); d++) begin
      if (adaptive ? def_opcode(d) == 1 && !def_short(d) && def_w0[d][11] : def_polar_at(d, MAX_L)) dec.push_back(d);
      if (def_opcode(d) == 2) enc.push_back(d);
      if (def_search(d) && searches) srch.push_back(d);
    end
    if (dec.size() == 0 || enc.size() == 0) abort_test("the load job file needs decodes and DCI encodes");
    reset_counts();
    for (int k = 0; k < loop_48; k++) begin
      make_instance(enc[k%enc.size()], 0, inst);
      ring_todo[0].push_back(inst);
    end
    for (int k = 0; k < loop_24; k++) begin
      make_instance(dec[k%dec.size()], one_ring ? 0 : 1, inst);
      ring_todo[one_ring ? 0 : 1].push_back(inst);
    end
    // Search jobs of the slot on a ring of their own, or behind the others
    for (int k = 0; k < srch.size(); k++) begin
      make_instance(srch[k], one_ring ? 0 : 2, inst);
      ring_todo[one_ring ? 0 : 2].push_back(inst);
    end
    if (searches && srch.size() == 0) abort_test("the load job file needs search jobs");
    expected_total = 72 + srch.size();
    slot_start = cycle;
    for (int r = 0; r < loop_4; r++) post_jobs(r, 256);
    run_jobs(0, was_reset);
    print_summary({"load, ", arrangement});
    $display("[tb] load (%s): last completion %0d cycles after the slot start (slot 160000), %0d search jobs of %0d entries",
             arrangement, last_done_cycle - slot_start, srch.size(), srch.size() > 0 ? def_nent(srch[0]) : 0);
    if (adaptive) begin
      axil_read(`OGC_REG_CNT_RETRY, data);
      $display("[tb] load (adaptive): %0d of 24 decodes at L = 2 retried at MAX_L by the records, CNT_RETRY %0d",
               retries_seen - retries_before, data);
      return;
    end
    check(last_done_cycle - slot_start <= 160000,
          $sformatf("load (%s): last completion at %0d cycles, past the 160000-cycle slot", arrangement,
                    last_done_cycle - slot_start));
  endtask


  // ---------------------------------------------------------------------
  // Step files: combining and segmentation
  // ---------------------------------------------------------------------

  bit  comb_used[32];
  bit  ctx_aborted[32];
  localparam int COMB_GUARD_BELOW = 64;
  localparam int COMB_GUARD_ABOVE = 4096;

  function automatic byte unsigned comb_pattern(longint addr);
    return 8'(addr ^ (addr >> 8) ^ 8'h5C);
  endfunction

  // Fill the combining area and the bytes around it with a known pattern
  task automatic comb_guard_fill();
    for (longint a = comb_lo - COMB_GUARD_BELOW; a < comb_hi + COMB_GUARD_ABOVE; a++)
      u_mem.write_byte(a, comb_pattern(a));
    for (int c = 0; c < 32; c++) comb_used[c] = 0;
  endtask

  // Contexts that no job named, and the memory around the area, must hold the pattern
  task automatic comb_guard_check(string when);
    longint a;
    int bad;
    longint first_bad;
    for (int c = -1; c <= 32; c++) begin
      longint lo = c < 0 ? comb_lo - COMB_GUARD_BELOW : comb_lo + 2048 * c;
      longint hi = c < 0 ? comb_lo : (c == 32 ? comb_hi + COMB_GUARD_ABOVE : lo + 2048);
      if (c >= 0 && c < 32 && comb_used[c]) continue;
      bad = 0;
      for (a = lo; a < hi; a++) begin
        if (u_mem.read_byte(a) != comb_pattern(a)) begin
          if (bad == 0) first_bad = a;
          bad++;
        end
      end
      check(bad == 0, $sformatf("%s: %0d bytes changed %s, first at COMB_BASE %s 0x%0h (0x%02h, expected 0x%02h)",
                                when, bad, c < 0 ? "below the combining area" :
                                c == 32 ? "above the combining area" : $sformatf("in context %0d, which no job named", c),
                                first_bad >= comb_lo ? "+" : "-",
                                first_bad >= comb_lo ? first_bad - comb_lo : comb_lo - first_bad,
                                u_mem.read_byte(first_bad), comb_pattern(first_bad)));
    end
  endtask

  // Abort one job and wait for the request to finish
  task automatic abort_job(int inst, output int status);
    logic [31:0] data;
    logic [31:0] irq_status;
    int polls = 0;
    int r = inst_ring[inst];
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    axil_write(`OGC_REG_ABORT_REQ, {22'd0, 2'(r), 8'(inst_index[inst])});
    do begin
      axil_read(`OGC_REG_IRQ_STATUS, irq_status);
      if (++polls > 2000) abort_test($sformatf("abort of ring %0d index %0d never finished", r, inst_index[inst]));
    end while (!irq_status[6]);
    axil_read(`OGC_REG_ABORT_STATUS, data);
    axil_write(`OGC_REG_IRQ_STATUS, 32'h40);
    status = int'(data[1:0]);
    $display("[tb] @%0d abort of %s (ring %0d index %0d): status %0d", cycle, def_name[inst_def[inst]], r,
             inst_index[inst], status);
    note_abort_answer(inst, status);
  endtask

  // Wait for a stored-sum burst of a context that began after the given count
  task automatic wait_comb_burst(int ctx, bit is_write, int seen_before, int inst, output bit seen);
    longint start = cycle;
    int waited = 0;
    seen = 0;
    while (cycle - start < 200000 && inst_state[inst] != STATE_DONE) begin
      if ((is_write ? comb_aw_seen[ctx] : comb_ar_seen[ctx]) > seen_before) begin
        seen = 1;
        return;
      end
      @(posedge clk);
      if (++waited % 500 == 0) collect();
    end
  endtask

  // Wait until every posted job has completed
  task automatic steps_sync();
    longint last_progress = cycle;
    int done_before;
    while (completed < expected_total) begin
      for (int r = 0; r < loop_4; r++) if (ring_todo[r].size() > 0) begin
        if (ring_free(r) == 0) refresh_cons(r);
        post_jobs(r, 256);
      end
      repeat ($urandom_range(doorbell_gap, 20)) @(posedge clk);
      done_before = completed;
      collect();
      if (completed != done_before) last_progress = cycle;
      if (cycle - last_progress > stall_limit) begin
        for (int q = 0; q < loop_4; q++) begin
          if (ring_open[q].size() > 0)
            $display("[tb] ring %0d: %0d open jobs, oldest %s index %0d", q, ring_open[q].size(),
                     def_name[inst_def[ring_open[q][0]]], inst_index[ring_open[q][0]]);
        end
        abort_test($sformatf("no completion for %0d cycles, %0d of %0d jobs complete", stall_limit, completed,
                             expected_total));
      end
    end
    if (ENABLE_COMB) comb_guard_check("after a sync");
  endtask

  // Reset in the middle of a job, with register accesses in the first cycle after it
  task automatic steps_reset();
    logic [31:0] data;
    $display("[tb] @%0d reset with %0d read and %0d write bursts open", cycle, reads_open, writes_open);
    assert_reset($urandom_range(6, 1));
    retire_all();
    for (int s = 0; s < loop_8; s++) status_count[s] = 0;
    monitor_on = 0;
    release_reset_with_access(0, 8'd0);
    check_reset_values();
    for (int c = 0; c < 32; c++) begin
      axil_expect(`OGC_REG_COMB_CTX_BASE + 16'(8 * c), 0, '1, $sformatf("COMB_CTX_STATE %0d after reset", c));
      axil_expect(`OGC_REG_COMB_CTX_BASE + 16'(8 * c + 4), 0, '1, $sformatf("COMB_CTX_TICK %0d after reset", c));
    end
    axil_expect(`OGC_REG_COMB_BASE_LO, 0, '1, "COMB_BASE_LO after reset");
    axil_expect(`OGC_REG_COMB_TIMEOUT, 0, '1, "COMB_TIMEOUT after reset");
    reset_counts();
    setup_cq(cq_log2);
    if (ENABLE_COMB) begin
      axil_write(`OGC_REG_COMB_BASE_LO, comb_lo[31:0]);
      axil_write(`OGC_REG_COMB_BASE_HI, comb_lo[63:32]);
    end
    for (int r = 0; r < loop_4; r++) setup_ring(r, ring_log2[r], 1'b1);
    monitor_on = 1;
  endtask

  // Post one job of a step file, with its armed fault
  task automatic steps_job(int d, string armed);
    int inst;
    int r = def_ring[d];
    int ctx = int'(def_w0[d][20:16]);
    bit comb = def_opcode(d) == 1 && def_comb_op(d) != 0;
    int seen_before;
    int status;
    bit seen;
    logic [31:0] data;
    longint area = comb_lo + 2048 * ctx;
    make_instance(d, r, inst);
    if (comb) begin
      comb_used[ctx] = 1;
      ctx_aborted[ctx] = 0;
    end

    // Faults on the stored sums of the job's context
    if (armed == "read_error") begin
      inst_force[inst] = ST_READ_ERR;
      rg_live[inst_out_region[inst]] = 1'b0;
      add_error_range(area, area + 2047, 0, `OGC_RESP_SLVERR, inst);
    end else if (armed == "write_error") begin
      inst_force[inst] = ST_WRITE_ERR;
      add_error_range(area, area + 2047, 1, `OGC_RESP_DECERR, inst);
    end
    seen_before = armed == "abort_prefetch" ? comb_ar_seen[ctx] : comb_aw_seen[ctx];
    ring_todo[r].push_back(inst);
    expected_total++;
    if (ring_free(r) == 0) refresh_cons(r);
    post_jobs(r, 256);

    if (armed == "abort_queued") begin
      // The job waits for a busy context, so the abort must find it before it runs
      abort_job(inst, status);
      check(status == 2, $sformatf("%s: abort while waiting for busy context %0d: ABORT_STATUS %0d, expected 2",
                                   def_name[d], ctx, status));
      axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx), data);
      check(data[1], $sformatf("%s: context %0d was no longer busy when the abort finished (0x%08h), so the case did not hold",
                               def_name[d], ctx, data));
    end else if (armed == "abort_prefetch" || armed == "abort_spill" || armed == "reset_spill") begin
      wait_comb_burst(ctx, armed != "abort_prefetch", seen_before, inst, seen);
      check(seen, $sformatf("%s: no %s burst on context %0d before the job ended", def_name[d],
                            armed == "abort_prefetch" ? "prefetch" : "spill", ctx));
      if (seen && armed == "reset_spill") begin
        steps_reset();
      end else if (seen) begin
        abort_job(inst, status);
        if (status == 2) ctx_aborted[ctx] = 1;
      end
    end
  endtask

  // Read a context and compare it under the masks of the model
  task automatic steps_ctx(int t);
    int ctx = act_arg[t];
    logic [31:0] state;
    logic [31:0] tick;
    logic [31:0] expected = act_state[t];
    logic [31:0] mask = act_state_mask[t];
    logic [31:0] tick_mask = act_tick_mask[t];
    string why = "";
    if (ctx_aborted[ctx]) begin
      expected = 0;
      mask = 32'h3;
      tick_mask = 0;
      why = " (its last job was aborted after it touched the sums)";
    end
    axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx), state);
    axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx + 4), tick);
    check((state & mask) == (expected & mask),
          $sformatf("COMB_CTX_STATE %0d%s: 0x%08h, expected 0x%08h under mask 0x%08h", ctx, why, state, expected,
                    mask));
    check((tick & tick_mask) == (act_tick[t] & tick_mask),
          $sformatf("COMB_CTX_TICK %0d%s: 0x%08h, expected 0x%08h under mask 0x%08h", ctx, why, tick, act_tick[t],
                    tick_mask));
  endtask

  // Port events of the job under watch: first LLR read, first payload write and its answer
  int     watch_inst = -1;
  longint watch_llr_cycle = -1;
  longint watch_aw_cycle = -1;
  longint watch_b_cycle = -1;
  longint id3_aw_addr[$];

  function automatic bit in_buffer(longint addr, longint lo, int len);
    return addr < lo + len && addr + 16 > (lo & ~64'hF);
  endfunction

  always @(posedge clk) begin
    longint addr;
    if (!rst_n) begin
      id3_aw_addr.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == `OGC_CLIENT_RES)
        id3_aw_addr.push_back(longint'(m_axi_awaddr));
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == `OGC_CLIENT_RES && id3_aw_addr.size() > 0) begin
        addr = id3_aw_addr.pop_front();
        if (watch_inst >= 0 && watch_b_cycle < 0 &&
            in_buffer(addr, inst_out_addr[watch_inst], inst_out_span[watch_inst]))
          watch_b_cycle = cycle;
      end
      if (watch_inst >= 0) begin
        if (watch_llr_cycle < 0 && m_axi_arvalid && m_axi_arready && m_axi_arid == `OGC_CLIENT_RREC &&
            in_buffer(longint'(m_axi_araddr), inst_in_addr[watch_inst], def_in_len[inst_def[watch_inst]]))
          watch_llr_cycle = cycle;
        if (watch_aw_cycle < 0 && m_axi_awvalid && m_axi_awready && m_axi_awid == `OGC_CLIENT_RES &&
            in_buffer(longint'(m_axi_awaddr), inst_out_addr[watch_inst], inst_out_span[watch_inst]))
          watch_aw_cycle = cycle;
      end
    end
  end

  // Context reads that the checkers place in either pass of a retried combining codeword, and the ends of
  // retried accumulates. A netlist has no checkers inside.
  bit watch_on = 0;
  int watch_pass_reads[2];
  int watch_pass_busy[2];
  int watch_end_free = 0;
  int watch_end_keep = 0;
  int watch_stop_cycles = 0;
  int watch_stop_busy = 0;

`ifndef OGC_NETLIST
  always @(posedge clk) begin
    if (rst_n && watch_on) begin
      if (u_dut.u_cover_top.read_first_reg) watch_pass_reads[0]++;
      if (u_dut.u_cover_top.read_second_reg) watch_pass_reads[1]++;
      if (u_dut.u_cover_top.retry_read_busy_first) watch_pass_busy[0]++;
      if (u_dut.u_cover_top.retry_read_busy_second) watch_pass_busy[1]++;
      if (u_dut.u_seq.u_cover_seq.retry_acc_free) watch_end_free++;
      if (u_dut.u_seq.u_cover_seq.retry_acc_keep) watch_end_keep++;
      if (u_dut.u_cover_top.retry_stop_comb) watch_stop_cycles++;
      if (u_dut.u_cover_top.retry_stop_busy) watch_stop_busy++;
    end
  end
`endif

  // Compare a context register read with the value while the job runs, after it, or either
  function automatic void watch_compare(string what, logic [31:0] value, logic [31:0] run_value,
                                        logic [31:0] run_mask, logic [31:0] end_value, logic [31:0] end_mask,
                                        int phase);
    bit as_run = (value & run_mask) == (run_value & run_mask);
    bit as_end = (value & end_mask) == (end_value & end_mask);
    case (phase)
      1: check(as_run, $sformatf("%s while the job runs: 0x%08h, expected 0x%08h under mask 0x%08h", what, value,
                                 run_value, run_mask));
      2: check(as_run || as_end,
               $sformatf("%s between the payload write response and the record: 0x%08h, expected 0x%08h under mask 0x%08h or 0x%08h under mask 0x%08h",
                         what, value, run_value, run_mask, end_value, end_mask));
      3: check(as_end, $sformatf("%s after the record: 0x%08h, expected 0x%08h under mask 0x%08h", what, value,
                                 end_value, end_mask));
      default: ;
    endcase
  endfunction

  // Poll a context through both passes of the adaptive job just posted and read it once after its record.
  // Phases of a read by the cycle its address was taken: 0 before the first LLR read (no check), 1 up to the
  // answer of the payload write (busy with the job's fields), 2 up to the record (either), 3 after the record.
  task automatic steps_watch(int w);
    int ctx = watch_ctx[w];
    int inst = inst_def.size() - 1;
    int d;
    logic [31:0] run_state = watch_expect[8*w];
    logic [31:0] run_mask = watch_expect[8*w+1];
    logic [31:0] run_tick = watch_expect[8*w+2];
    logic [31:0] run_tick_mask = watch_expect[8*w+3];
    logic [31:0] end_state = watch_expect[8*w+4];
    logic [31:0] end_mask = watch_expect[8*w+5];
    logic [31:0] end_tick = watch_expect[8*w+6];
    logic [31:0] end_tick_mask = watch_expect[8*w+7];
    logic [31:0] retry;
    logic [31:0] prod;
    logic [31:0] state;
    logic [31:0] tick;
    longint state_taken;
    longint tick_taken;
    longint start = cycle;
    longint second_cycle = 0;
    longint last_busy = 0;
    longint gap_max = 0;
    int phase;
    int reads[4];
    int before_retry = 0;
    int after_retry = 0;
    bit second = 0;
    bit pending_first = 0;
    bit ticked = 0;
    bit ended = 0;
    string name;
    if (inst < 0) abort_test($sformatf("watch %0d: no job posted before it", ctx));
    d = inst_def[inst];
    name = def_name[d];
    if (!(def_opcode(d) == 1 && def_w0[d][11] && def_comb_op(d) != 0 && int'(def_w0[d][20:16]) == ctx))
      abort_test($sformatf("watch %0d: %s is not an adaptive combining decode on the context", ctx, name));
    if (completed != expected_total - 1)
      abort_test($sformatf("watch %0d: %s must run alone, but %0d jobs are open", ctx, name,
                           expected_total - completed));
    foreach (reads[p]) reads[p] = 0;
    watch_pass_reads = '{0, 0};
    watch_pass_busy = '{0, 0};
    watch_end_free = 0;
    watch_end_keep = 0;
    watch_stop_cycles = 0;
    watch_stop_busy = 0;
    watch_llr_cycle = -1;
    watch_aw_cycle = -1;
    watch_b_cycle = -1;
    watch_inst = inst;
    watch_on = 1;
    $display("[tb] @%0d watching context %0d through %s", cycle, ctx, name);

    while (!ended) begin
      if (cycle - start > stall_limit) abort_test($sformatf("watch %0d: %s has no record after %0d cycles", ctx, name,
                                                            stall_limit));

      // The second pass has started once CNT_RETRY counts past the records
      axil_read(`OGC_REG_CNT_RETRY, retry);
      if (pending_first && retry == retries_seen) before_retry++;
      pending_first = 0;
      if (!second && retry > retries_seen) begin
        second = 1;
        second_cycle = cycle;
        $display("[tb] @%0d %s: CNT_RETRY %0d, a second pass has started", cycle, name, retry);
      end

      // Slot ticks during the second pass must not free the busy context
      if (second && !ticked && watch_ticks[w] > 0) begin
        for (int k = 0; k < watch_ticks[w]; k++) axil_write(`OGC_REG_SLOT_TICK, $urandom);
        ticked = 1;
        $display("[tb] @%0d %s: %0d slot ticks written during the second pass", cycle, name, watch_ticks[w]);
        check(watch_aw_cycle < 0,
              $sformatf("%s: the slot tick came after the payload write, not during the second pass", name));
      end

      // Reads after the record has been seen must show the end state
      axil_read(`OGC_REG_CQ_PROD, prod);
      if (int'(prod) != cq_seen) ended = 1;
      axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx), state);
      state_taken = last_read_taken;
      axil_read(`OGC_REG_COMB_CTX_BASE + 16'(8 * ctx + 4), tick);
      tick_taken = last_read_taken;

      if (ended) phase = 3;
      else if (watch_llr_cycle < 0 || state_taken < watch_llr_cycle) phase = 0;
      else if (watch_b_cycle < 0 || state_taken < watch_b_cycle) phase = 1;
      else phase = 2;
      reads[phase]++;
      watch_compare($sformatf("COMB_CTX_STATE %0d of %s", ctx, name), state, run_state, run_mask, end_state,
                    end_mask, phase);
      if (phase == 1) begin
        if (second) after_retry++;
        else pending_first = 1;
        if (last_busy > 0 && state_taken - last_busy > gap_max) gap_max = state_taken - last_busy;
        last_busy = state_taken;
      end

      if (ended) phase = 3;
      else if (watch_llr_cycle < 0 || tick_taken < watch_llr_cycle) phase = 0;
      else if (watch_b_cycle < 0 || tick_taken < watch_b_cycle) phase = 1;
      else phase = 2;
      watch_compare($sformatf("COMB_CTX_TICK %0d of %s", ctx, name), tick, run_tick, run_tick_mask, end_tick,
                    end_tick_mask, phase);
    end
    watch_on = 0;
    watch_inst = -1;

    $display("[tb] %s: context %0d read %0d times before the first LLR read, %0d busy before and %0d after CNT_RETRY counted, %0d after the payload write, %0d after the record; longest gap %0d cycles",
             name, ctx, reads[0], before_retry, after_retry, reads[2], reads[3], gap_max);
    $display("[tb] %s: first LLR read @%0d, second pass seen @%0d, payload write @%0d answered @%0d", name,
             watch_llr_cycle, second_cycle, watch_aw_cycle, watch_b_cycle);
    check(second, $sformatf("%s: CNT_RETRY never counted its second pass", name));
    check(before_retry > 0 && after_retry > 0,
          $sformatf("%s: context %0d read busy %0d times before CNT_RETRY counted and %0d times after, expected some of each",
                    name, ctx, before_retry, after_retry));
    check(reads[3] == 1, $sformatf("%s: %0d reads after the record, expected 1", name, reads[3]));
    if (watch_ticks[w] > 0) check(ticked, $sformatf("%s: the slot ticks were never written", name));
`ifndef OGC_NETLIST
    $display("[tb] %s: the checkers place %0d reads in a first pass (%0d busy) and %0d in a second pass (%0d busy)",
             name, watch_pass_reads[0], watch_pass_busy[0], watch_pass_reads[1], watch_pass_busy[1]);
    check(watch_pass_reads[0] > 0 && watch_pass_reads[1] > 0,
          $sformatf("%s: %0d context reads fell in a first pass and %0d in a second pass, expected some in each", name,
                    watch_pass_reads[0], watch_pass_reads[1]));
    check(watch_pass_busy[0] == watch_pass_reads[0] && watch_pass_busy[1] == watch_pass_reads[1],
          $sformatf("%s: the context was busy at %0d of %0d reads in a first pass and %0d of %0d in a second pass",
                    name, watch_pass_busy[0], watch_pass_reads[0], watch_pass_busy[1], watch_pass_reads[1]));
    // No register read can land in the two cycles from the failing verdict to the restart, so read busy there
    $display("[tb] %s: context busy in %0d of %0d cycles between a failing first verdict and its second pass", name,
             watch_stop_busy, watch_stop_cycles);
    check(watch_stop_cycles > 0 && watch_stop_busy == watch_stop_cycles,
          $sformatf("%s: context busy in %0d of %0d cycles between a failing first verdict and its second pass, expected all and some",
                    name, watch_stop_busy, watch_stop_cycles));
    if (def_comb_op(d) == 2) begin
      check(end_state[0] ? watch_end_keep == 1 && watch_end_free == 0 : watch_end_free == 1 && watch_end_keep == 0,
            $sformatf("%s: the accumulate ended with %0d frees and %0d keeps of its context, expected one %s", name,
                      watch_end_free, watch_end_keep, end_state[0] ? "keep" : "free"));
    end
`endif
  endtask

  // A segmented job decodes two codewords, each of the same code as its twin
  task automatic check_cycle_twins();
    int twin;
    longint seg_cycles;
    longint one_cycles;
    for (int i = 0; i < inst_def.size(); i++) begin
      if (def_twin[inst_def[i]] == "" || inst_state[i] != STATE_DONE) continue;
      twin = -1;
      for (int k = 0; k < inst_def.size(); k++)
        if (def_name[inst_def[k]] == def_twin[inst_def[i]] && inst_state[k] == STATE_DONE) twin = k;
      if (twin < 0) begin
        fail($sformatf("%s: its one-codeword twin %s did not complete", def_name[inst_def[i]], def_twin[inst_def[i]]));
        continue;
      end
      seg_cycles = inst_cycles[i];
      one_cycles = inst_cycles[twin];
      check(one_cycles > 0 && 100 * seg_cycles >= 150 * one_cycles && 100 * seg_cycles <= 250 * one_cycles,
            $sformatf("%s: CYCLES %0d, expected 1.5 to 2.5 times the %0d of %s, one codeword of the same code",
                      def_name[inst_def[i]], seg_cycles, one_cycles, def_twin[inst_def[i]]));
    end
  endtask

  // Run the steps of the loaded files in order
  task automatic run_steps();
    string armed = "";
    logic [31:0] data;
    logic [1:0] resp;
    longint start;
    int polls;
    reset_counts();
    if (ENABLE_COMB) comb_guard_fill();
    for (int c = 0; c < 32; c++) ctx_aborted[c] = 0;
    for (int t = 0; t < act_kind.size(); t++) begin
      case (act_kind[t])
        ACT_JOB: begin
          steps_job(act_arg[t], armed);
          armed = "";
        end
        ACT_SYNC: steps_sync();
        ACT_TICK: begin
          for (int k = 0; k < act_arg[t]; k++) axil_write(`OGC_REG_SLOT_TICK, $urandom);
          // The timeout takes effect within 40 cycles of the write response
          repeat (48) @(posedge clk);
        end
        ACT_TIMEOUT: axil_write(`OGC_REG_COMB_TIMEOUT, act_arg[t]);
        ACT_CTX: steps_ctx(t);
        ACT_WATCH: steps_watch(act_arg[t]);
        ACT_WAIT_BUSY: begin
          start = cycle;
          polls = 0;
          do begin
            axil_read_resp(`OGC_REG_COMB_CTX_BASE + 16'(8 * act_arg[t]), data, resp);
            polls++;
          end while (!(resp == `OGC_RESP_OKAY && data[1]) && cycle - start < 100000);
          check(resp == `OGC_RESP_OKAY && data[1],
                $sformatf("context %0d never read busy in %0d cycles after its job was posted (last read 0x%08h, response %0d)",
                          act_arg[t], cycle - start, data, resp));
        end
        default: armed = act_name[t];
      endcase
    end
    if (completed < expected_total) steps_sync();
    check_cycle_twins();
    check_cycle_sums(0);
    print_summary("steps");
  endtask

  // ---------------------------------------------------------------------
  // Adaptive list size
  // ---------------------------------------------------------------------

  // Split a line of names at spaces
  function automatic void split_names(string line, ref string names[$]);
    int start = 0;
    names.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line.getc(i) == " ") begin
        if (i > start) names.push_back(line.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // Compare the CYCLES of each adaptive decode with the sum of its one-pass twins
  task automatic check_cycle_sums(bit required);
    string names[$];
    string terms;
    int twin;
    int d;
    int checked = 0;
    bit complete;
    longint total;
    for (int i = 0; i < inst_def.size(); i++) begin
      d = inst_def[i];
      if (def_sum[d] == "" || inst_state[i] != STATE_DONE) continue;
      if (!(inst_status[i] inside {ST_OK, ST_CRC_FAIL, ST_WRITE_ERR})) continue;
      split_names(def_sum[d], names);
      total = 0;
      terms = "";
      complete = 1;
      foreach (names[n]) begin
        twin = -1;
        for (int k = 0; k < inst_def.size(); k++)
          if (def_name[inst_def[k]] == names[n] && inst_state[k] == STATE_DONE &&
              inst_status[k] inside {ST_OK, ST_CRC_FAIL})
            twin = k;
        if (twin < 0) begin
          fail($sformatf("%s: its one-pass twin %s did not complete with a verdict", def_name[d], names[n]));
          complete = 0;
          continue;
        end
        total += inst_cycles[twin];
        if (terms != "") terms = {terms, " + "};
        terms = {terms, $sformatf("%0d (%s)", inst_cycles[twin], names[n])};
      end
      if (!complete) continue;
      checked++;
      $display("[tb] %s: CYCLES %0d, twins %s", def_name[d], inst_cycles[i], terms);
      check(inst_cycles[i] == total, $sformatf("%s: CYCLES %0d, expected %0d, the sum of its one-pass twins %s",
                                               def_name[d], inst_cycles[i], total, terms));
    end
    $display("[tb] CYCLES of %0d adaptive decodes compared with the sums of their twins", checked);
    if (required) check(checked > 0, "no adaptive decode with twins completed, so no cycle sum was checked");
  endtask

  // Note the LLR reads and result writes of each instance at the master port
  bit     track_overlap = 0;
  longint id1_ar_addr[$];
  longint inst_llr_done[int];
  longint inst_result_aw[int];

  function automatic int inst_of_buffer(longint addr, bit output_buffer);
    longint lo;
    longint hi;
    for (int i = 0; i < inst_def.size(); i++) begin
      lo = output_buffer ? inst_out_addr[i] : inst_in_addr[i];
      hi = lo + (output_buffer ? inst_out_span[i] : def_in_len[inst_def[i]]);
      if (addr < hi && addr + 16 > (lo & ~64'hF)) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int inst;
    if (!rst_n) begin
      id1_ar_addr.delete();
    end else if (track_overlap) begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == `OGC_CLIENT_RREC)
        id1_ar_addr.push_back(longint'(m_axi_araddr));
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == `OGC_CLIENT_RREC && id1_ar_addr.size() > 0) begin
        inst = inst_of_buffer(id1_ar_addr.pop_front(), 0);
        if (inst >= 0) inst_llr_done[inst] = cycle;
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == `OGC_CLIENT_RES) begin
        inst = inst_of_buffer(longint'(m_axi_awaddr), 1);
        if (inst >= 0 && !inst_result_aw.exists(inst)) inst_result_aw[inst] = cycle;
      end
    end
  end

  // Find the first retried one-codeword decode of the file
  function automatic int retried_def(int after);
    for (int d = after + 1; d < def_name.size(); d++)
      if (def_opcode(d) == 1 && def_retry[d] == 1 && def_crc[d][2] == 0 && def_status[d] inside {ST_OK, ST_CRC_FAIL})
        return d;
    return -1;
  endfunction

  // Run a retried job alone and compare LAST_DEC_CYCLES with its CYCLES
  task automatic test_adapt_lone();
    int d = retried_def(-1);
    int inst;
    bit was_reset;
    logic [31:0] data;
    if (d < 0) abort_test("the job file has no retried one-codeword decode for the LAST_DEC_CYCLES check");
    $display("[tb] lone retried decode %s", def_name[d]);
    reset_counts();
    make_instance(d, 0, inst);
    ring_todo[0].push_back(inst);
    expected_total = 1;
    run_jobs(0, was_reset);
    axil_read(`OGC_REG_LAST_DEC_CYC, data);
    $display("[tb] %s alone: CYCLES %0d, LAST_DEC_CYCLES %0d", def_name[d], inst_cycles[inst], data);
    check(inst_status[inst] == def_status[d] && data == inst_cycles[inst],
          $sformatf("%s alone: status %0d CYCLES %0d, LAST_DEC_CYCLES %0d, expected status %0d and equal cycles",
                    def_name[d], inst_status[inst], inst_cycles[inst], data, def_status[d]));
  endtask

  // Clear CNT_RETRY by a write once it has counted
  task automatic test_retry_counter_clear();
    logic [31:0] data;
    axil_read(`OGC_REG_CNT_RETRY, data);
    check(data > 0 && data == retries_seen, $sformatf("CNT_RETRY %0d before the clear, expected %0d and above 0", data,
                                                      retries_seen));
    axil_write(`OGC_REG_CNT_RETRY, $urandom | 32'h1);
    axil_expect(`OGC_REG_CNT_RETRY, 0, '1, "CNT_RETRY after a write");
    retries_seen = 0;
  endtask

  // Post a decode during a second pass and time its LLR reads
  task automatic test_adapt_overlap();
    int first = retried_def(-1);
    int second = -1;
    int a;
    int b;
    bit was_reset;
    logic [31:0] data;
    logic [31:0] prod;
    longint start;
    longint retry_cycle;
    for (int d = 0; d < def_name.size(); d++)
      if (d != first && def_opcode(d) == 1 && def_retry[d] == 0 && def_status[d] inside {ST_OK, ST_CRC_FAIL}) second = d;
    if (first < 0 || second < 0) abort_test("the overlap test needs a retried decode and a decode without retry");
    reset_counts();
    track_overlap = 1;
    axil_expect(`OGC_REG_CNT_RETRY, 0, '1, "CNT_RETRY before the first job");
    make_instance(first, 0, a);
    ring_todo[0].push_back(a);
    expected_total = 1;
    post_jobs(0, 1);
    $display("[tb] @%0d %s posted", cycle, def_name[first]);

    // Wait for the second pass to start, or for the job to complete without one
    start = cycle;
    do begin
      axil_read(`OGC_REG_CNT_RETRY, data);
      axil_read(`OGC_REG_CQ_PROD, prod);
    end while (data == 0 && prod == 0 && cycle - start < 200000);
    retry_cycle = cycle;
    check(data == 1, $sformatf("%s: CNT_RETRY %0d and CQ_PROD %0d %0d cycles after its post, expected a second pass under way",
                               def_name[first], data, prod, cycle - start));
    make_instance(second, 1, b);
    ring_todo[1].push_back(b);
    expected_total = 2;
    post_jobs(1, 1);
    $display("[tb] @%0d second pass of %s seen, %s posted", cycle, def_name[first], def_name[second]);
    run_jobs(0, was_reset);
    track_overlap = 0;

    if (!inst_llr_done.exists(b) || !inst_result_aw.exists(a)) begin
      fail($sformatf("overlap: no LLR read of %s (%0d) or no payload write of %s (%0d) seen", def_name[second],
                     inst_llr_done.exists(b), def_name[first], inst_result_aw.exists(a)));
      return;
    end
    $display("[tb] overlap: %s second pass seen at %0d, %s LLR reads done at %0d, %s payload write at %0d, %0d cycles of margin",
             def_name[first], retry_cycle, def_name[second], inst_llr_done[b], def_name[first], inst_result_aw[a],
             inst_result_aw[a] - inst_llr_done[b]);
    check(inst_llr_done[b] < inst_result_aw[a],
          $sformatf("overlap: the LLR reads of %s ended at cycle %0d, not before the payload write of %s at %0d",
                    def_name[second], inst_llr_done[b], def_name[first], inst_result_aw[a]));
  endtask

  // Answer the payload writes of the adaptive decodes with errors
  task automatic test_adapt_write_err();
    int inst;
    int forced = 0;
    bit was_reset;
    reset_counts();
    for (int d = 0; d < def_name.size(); d++) begin
      make_instance(d, def_ring[d], inst);
      if (def_opcode(d) == 1 && def_w0[d][11] && def_status[d] inside {ST_OK, ST_CRC_FAIL} && def_out_len[d] > 0) begin
        inst_force[inst] = ST_WRITE_ERR;
        add_error_range(inst_out_addr[inst], inst_out_addr[inst] + def_out_len[d] - 1, 1,
                        forced % 2 ? `OGC_RESP_DECERR : `OGC_RESP_SLVERR, inst);
        forced++;
      end
      ring_todo[def_ring[d]].push_back(inst);
      expected_total++;
    end
    run_jobs(0, was_reset);
    print_summary("adaptive decodes with write errors");
    check(forced > 0 && status_count[ST_WRITE_ERR] == forced,
          $sformatf("%0d WRITE_ERR records for %0d payload writes answered with an error", status_count[ST_WRITE_ERR],
                    forced));
  endtask

  `include "dv/tb/tb_top_queue_tests.svh"
  `include "dv/tb/tb_top_abort_tests.svh"
  `include "dv/tb/tb_top_search_tests.svh"
  `include "dv/tb/tb_top_short_tests.svh"
  `include "dv/tb/tb_top_abort_wait_tests.svh"
  `include "dv/tb/tb_top_comb_abort_tests.svh"

  function automatic string pad_name(string name, int width);
    string padded = name;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  // CYCLES of every decode of a latency run, one row per job, and the node monitor's count of verdicts
  task automatic print_latency_table();
    int d;
    int decodes = 0;
    int node_decodes = 0;
    $display("[latency] %s L  LEAF  CYCLES", pad_name("job", 32));
    for (int inst = 0; inst < inst_def.size(); inst++) begin
      d = inst_def[inst];
      if (def_opcode(d) != 1 || def_short(d) || !(inst_status[inst] inside {ST_OK, ST_CRC_FAIL})) continue;
      decodes++;
      if (!def_w0[d][7]) node_decodes++;
      $display("[latency] %s %0d  %0d     %0d", pad_name(def_name[d], 32), 1 << def_w0[d][5:4], def_w0[d][7],
               inst_cycles[inst]);
    end
`ifdef OGC_NODE_CHECKERS
    check(u_dut.u_dec.u_node_mon.verdicts == decodes,
          $sformatf("node monitor saw %0d verdicts, the records show %0d decodes", u_dut.u_dec.u_node_mon.verdicts,
                    decodes));
    check(u_dut.u_dec.u_node_mon.node_verdicts == node_decodes,
          $sformatf("node monitor saw %0d verdicts after node steps, the records show %0d decodes without LEAF",
                    u_dut.u_dec.u_node_mon.node_verdicts, node_decodes));
    $display("[latency] %0d of %0d decodes without LEAF had rate-1 or SPC nodes", u_dut.u_dec.u_node_mon.wide_verdicts,
             node_decodes);
    check(node_decodes == 0 || u_dut.u_dec.u_node_mon.wide_verdicts > 0,
          "node monitor saw no rate-1 or SPC commit in any decode without LEAF");
`else
    $display("[latency] node cycles not reported: the node monitor is compiled only with ogc_dec_node in the RTL");
`endif
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  initial begin
    bit was_reset;
    int invalid_defs;
    int fatal_after;
    logic [31:0] data;
    string jobs2;

    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mem_latency=%d", mem_latency));
    void'($value$plusargs("mem_stall=%d", mem_stall));
    void'($value$plusargs("mem_reorder=%d", mem_reorder));
    void'($value$plusargs("err_read=%d", err_read_pct));
    void'($value$plusargs("err_write=%d", err_write_pct));
    void'($value$plusargs("err_fetch=%d", err_fetch_pct));
    void'($value$plusargs("abort=%d", abort_pct));
    void'($value$plusargs("toggle=%d", toggle_pct));
    void'($value$plusargs("cq_log2=%d", cq_log2_arg));
    void'($value$plusargs("ring_log2=%d", ring_log2_arg));
    void'($value$plusargs("ring_mode=%s", ring_mode));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("jobs=%s", jobs_path));
    void'($urandom(seed));

    // Random choices of the run
    use_high = $urandom_range(1, 0);
    addr_junk = $urandom_range(1, 0);
    irq_mode = $urandom_range(1, 0);
    cq_cons_lazy = $urandom_range(1, 0);
    if ($test$plusargs("irq_mode")) irq_mode = 1;
    data_base = DATA_AREA + (use_high ? HIGH_OFFSET : 0);
    next_free = data_base;
    $display("[tb] test %s, seed %0d, build ENABLE_ENC=%0d ENABLE_COMB=%0d MAX_L=%0d, %s addresses%s", test_name,
             seed, ENABLE_ENC, ENABLE_COMB, MAX_L, use_high ? "high" : "low", addr_junk ? " with junk bits" : "");

    // Power-on reset from the random start state
    assert_reset($urandom_range(16, 2));
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "regs": begin
        load_jobs(jobs_path);
        test_regs();
      end

      "reset": begin
        // Invalid descriptors first, then the data jobs
        load_jobs(jobs_path);
        invalid_defs = 0;
        while (invalid_defs < def_name.size() && def_status[invalid_defs] == ST_INVALID) invalid_defs++;
        // Take every job of a second file as traffic, even one that completes INVALID
        if ($value$plusargs("jobs2=%s", jobs2)) begin
          invalid_defs = def_name.size();
          load_jobs(jobs2);
        end
        configure_memory(mem_latency, mem_stall, mem_reorder);
        test_reset(invalid_defs);
      end

      "comb_regs": begin
        test_comb_regs();
      end

      "steps": begin
        load_jobs(jobs_path);
        configure_memory(mem_latency, mem_stall, mem_reorder);
        setup_all(cq_log2_arg > 0 ? cq_log2_arg : $urandom_range(10, 4), ring_log2_arg > 0 ? ring_log2_arg : 4);
        run_steps();
        check_status_counters();
      end

      "jobs", "latency": begin
        load_jobs(jobs_path);
        if ($value$plusargs("jobs2=%s", jobs2)) load_jobs(jobs2);
        if (steps_other > 0) abort_test("the job file has register steps; run it with +test=steps");
        // Fail a run that was given no job, because it would check nothing
        if (def_name.size() == 0) abort_test("the job files hold no job for this build");
        configure_memory(mem_latency, mem_stall, mem_reorder);
        setup_all(cq_log2_arg > 0 ? cq_log2_arg : $urandom_range(10, 1), ring_log2_arg);
        if (test_name == "latency") track_short = 1;
        run_file_pass(test_name, 0, def_name.size(), 0, was_reset);
        check_status_counters();
        check_cycle_sums(0);
        if (test_name == "latency") begin
          axil_read(`OGC_REG_LAST_DEC_CYC, data);
          $display("[tb] latency: largest CYCLES %0d, LAST_DEC_CYCLES %0d, target 4600", max_dec_cycles, data);
          check(data == last_dec_cycles, $sformatf("LAST_DEC_CYCLES %0d, last record CYCLES %0d", data,
                                                   last_dec_cycles));
          check(max_dec_cycles > 0 && max_dec_cycles <= 4600,
                $sformatf("decode latency %0d cycles, target 4600", max_dec_cycles));
          print_latency_table();
          if ($test$plusargs("short_latency")) print_short_latency();
        end
      end

      "adapt", "adapt_overlap", "adapt_write_err": begin
        load_jobs(jobs_path);
        configure_memory(mem_latency, mem_stall, mem_reorder);
        setup_all(cq_log2_arg > 0 ? cq_log2_arg : $urandom_range(10, 2), ring_log2_arg);
        axil_expect(`OGC_REG_CNT_RETRY, 0, '1, "CNT_RETRY after reset");
        if (test_name == "adapt") begin
          run_file_pass(test_name, 0, def_name.size(), 0, was_reset);
          check_status_counters();
          check_cycle_sums(1);
          if ($test$plusargs("lone")) begin
            test_adapt_lone();
            check_status_counters();
          end
          test_retry_counter_clear();
        end else if (test_name == "adapt_overlap") begin
          test_adapt_overlap();
          check_status_counters();
        end else begin
          test_adapt_write_err();
          check_status_counters();
          check_cycle_sums(1);
        end
      end

      "fatal": begin
        load_jobs(jobs_path);
        configure_memory(mem_latency, mem_stall, mem_reorder);
        setup_all(6, 5);
        fatal_after = $urandom_range(5, 1);
        test_fatal(fatal_after);
        reset_and_first_cycle(4);
        $display("[tb] clean run after the fatal error");
        run_file_pass("after fatal", 0, def_name.size(), 0, was_reset);
      end

      "review": begin
        load_jobs(jobs_path);
        if ($value$plusargs("jobs2=%s", jobs2)) load_jobs(jobs2);
        configure_memory(mem_latency, mem_stall, mem_reorder);
        setup_all(cq_log2_arg > 0 ? cq_log2_arg : 4, 2);
        test_review(0, def_name.size());
        check_status_counters();
      end

      "load": begin
        load_jobs(jobs_path);
        irq_mode = 1;
        configure_memory(200, mem_stall, 0);
        setup_all(10, 7);

        // Without the encoder the slot holds decodes and short-code jobs only
        if (ENABLE_ENC == 0) begin
          test_load_whole();
          check_status_counters();
        end else begin
          test_load_pass("separate");
          assert_reset(4);
          retire_all();
          for (int s = 0; s < loop_8; s++) status_count[s] = 0;
          rst_n <= 1'b1;
          @(posedge clk);
          setup_all(10, 7);
          test_load_pass("one ring");

          // The same two slots with three search jobs beside the decodes and encodes, and behind them
          for (int pass = 0; pass < loop_2; pass++) begin
            assert_reset(4);
            retire_all();
            for (int s = 0; s < loop_8; s++) status_count[s] = 0;
            rst_n <= 1'b1;
            @(posedge clk);
            setup_all(10, 7);
            test_load_pass(pass == 0 ? "separate, searches" : "one ring, searches");
          end

          // Run the adaptive decodes after a reset. Their time is reported and not checked, because the
          // slot target is stated for L = 8.
          assert_reset(4);
          retire_all();
          for (int s = 0; s < loop_8; s++) status_count[s] = 0;
          rst_n <= 1'b1;
          @(posedge clk);
          setup_all(10, 7);
          test_load_pass("adaptive");
          check_status_counters();

          // The whole mix of the slot with the short-code jobs, after a reset
          assert_reset(4);
          retire_all();
          for (int s = 0; s < loop_8; s++) status_count[s] = 0;
          rst_n <= 1'b1;
          @(posedge clk);
          setup_all(10, 7);
          test_load_whole();
          check_status_counters();
        end
      end

      "short_order": begin
        load_jobs(jobs_path);
        configure_memory(mem_latency, mem_stall, mem_reorder);
        setup_all(cq_log2_arg > 0 ? cq_log2_arg : 8, ring_log2_arg > 0 ? ring_log2_arg : 6);
        test_short_order();
        check_status_counters();
      end

      "queue_boot", "queue_word", "queue_counters", "queue_dma", "queue_fatal_next": begin
        load_jobs(jobs_path);
        configure_memory(mem_latency, mem_stall, mem_reorder);
        if (test_name == "queue_boot") test_queue_boot();
        else if (test_name == "queue_word") test_queue_word();
        else if (test_name == "queue_counters") test_queue_counters();
        else if (test_name == "queue_dma") test_queue_dma();
        else test_queue_fatal_next();
      end

      "search_errors", "search_abort", "search_loop", "search_cycles", "search_stop_step": begin
        load_jobs(jobs_path);
        configure_memory(mem_latency, mem_stall, mem_reorder);
        setup_all(cq_log2_arg > 0 ? cq_log2_arg : 6, ring_log2_arg > 0 ? ring_log2_arg : 4);
        if (test_name == "search_errors") test_search_errors();
        else if (test_name == "search_abort") test_search_abort();
        else if (test_name == "search_loop") test_search_loop();
        else if (test_name == "search_stop_step") test_search_stop_step();
        else test_search_cycles();
        check_status_counters();
      end

      "abort_fetch": begin
        load_jobs(jobs_path);
        test_abort_fetch();
      end

      "abort_wait": begin
        load_jobs(jobs_path);
        test_abort_wait();
      end

      "abort_seg", "abort_sweep": begin
        load_jobs(jobs_path);
        if (test_name == "abort_seg") test_abort_seg();
        else test_abort_sweep();
      end

      "comb_abort": begin
        load_jobs(jobs_path);
        test_comb_abort();
      end

      default: abort_test($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
