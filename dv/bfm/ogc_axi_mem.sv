// AXI4 memory model

module ogc_axi_mem #(
    parameter ADDR_WIDTH = 40,
    parameter ID_WIDTH   = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  ID_WIDTH-1:0] s_axi_awid,
    input  logic [ADDR_WIDTH-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [         127:0] s_axi_wdata,
    input  logic [          15:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  ID_WIDTH-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  ID_WIDTH-1:0] s_axi_arid,
    input  logic [ADDR_WIDTH-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  ID_WIDTH-1:0] s_axi_rid,
    output logic [         127:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready
);

  localparam longint BEAT_BYTES = 16;
  localparam longint LANE_MASK = BEAT_BYTES - 1;

  typedef struct {
    longint   lo;
    longint   hi;
    bit       is_write;
    bit [1:0] resp;
  } error_region_t;

  typedef struct {
    longint lo;
    longint hi;
    bit     is_write;
    int     extra;
  } slow_region_t;

  typedef struct {
    int unsigned         tag;
    logic [ID_WIDTH-1:0] id;
    longint              addr;
    int                  len;
    int                  beat;
    longint              due;
    bit [1:0]            resp;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    bit           last;
  } wbeat_t;

  // Settings
  int unsigned latency = 10;
  int unsigned stall_percent = 0;
  bit reorder = 1'b0;
  bit error_first_beat = 1'b0;
  bit verbose = 1'b0;
  int unsigned rng_state = 32'h2545_f491;

  // Counters
  longint rd_bursts = 0;
  longint wr_bursts = 0;
  longint rd_beats = 0;
  longint wr_beats = 0;
  longint rd_err_bursts = 0;
  longint wr_err_bursts = 0;
  int rd_outstanding = 0;
  int max_rd_outstanding = 0;
  int wr_outstanding = 0;
  int max_wr_outstanding = 0;
  int protocol_errors = 0;
  longint cycle = 0;

  // Storage
  byte unsigned mem[longint];

  // Bytes written since the log was last cleared
  bit log_writes = 1'b0;
  bit written[longint];
  error_region_t errors[$];
  slow_region_t slow[$];
  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  wbeat_t w_q[$];
  int w_lasts = 0;
  int unsigned next_tag = 0;

  // Configure
  task automatic set_seed(int seed);
    rng_state = seed ^ 32'h9e37_79b9;
    if (rng_state == 0) rng_state = 1;
  endtask

  task automatic set_latency(int cycles);
    latency = (cycles < 1) ? 1 : cycles;
  endtask

  task automatic set_stall(int percent);
    stall_percent = (percent < 0) ? 0 : (percent > 100) ? 100 : percent;
  endtask

  task automatic set_reorder(bit on);
    reorder = on;
  endtask

  // Error response on the first R beat of a burst only, the rest OKAY
  task automatic set_error_first_beat(bit on);
    error_first_beat = on;
  endtask

  task automatic set_verbose(bit on);
    verbose = on;
  endtask

  // Error regions; an errored write burst leaves memory unchanged
  task automatic add_error(longint lo, longint hi, bit is_write, bit [1:0] resp);
    error_region_t region;
    region.lo       = lo;
    region.hi       = hi;
    region.is_write = is_write;
    region.resp     = resp;
    errors.push_back(region);
  endtask

  task automatic clear_errors();
    errors.delete();
  endtask

  // Slow regions. A burst that starts in one gets its read data or its write
  // response `extra` cycles late.
  task automatic add_slow(longint lo, longint hi, bit is_write, int extra);
    slow_region_t region;
    region.lo       = lo;
    region.hi       = hi;
    region.is_write = is_write;
    region.extra    = extra;
    slow.push_back(region);
  endtask

  task automatic clear_slow();
    slow.delete();
  endtask

  function automatic int slow_extra(longint addr, bit is_write);
    foreach (slow[i]) begin
      if (slow[i].is_write == is_write && addr >= slow[i].lo && addr <= slow[i].hi) return slow[i].extra;
    end
    return 0;
  endfunction

  // Byte access
  task automatic write_byte(longint addr, byte data);
    mem[addr] = data;
  endtask

  function automatic byte read_byte(longint addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  task automatic write_bytes(longint addr, byte data[]);
    foreach (data[i]) mem[addr+longint'(i)] = data[i];
  endtask

  task automatic read_bytes(longint addr, int len, output byte data[]);
    data = new[len];
    foreach (data[i]) data[i] = read_byte(addr + longint'(i));
  endtask

  task automatic fill_bytes(longint addr, int len, byte value);
    for (int i = 0; i < len; i++) mem[addr+longint'(i)] = value;
  endtask

  task automatic clear_counters();
    rd_bursts          = 0;
    wr_bursts          = 0;
    rd_beats           = 0;
    wr_beats           = 0;
    rd_err_bursts      = 0;
    wr_err_bursts      = 0;
    max_rd_outstanding = rd_outstanding;
    max_wr_outstanding = wr_outstanding;
    protocol_errors    = 0;
  endtask

  // Random source, xorshift32
  function automatic int unsigned next_rand();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit stall_now();
    if (stall_percent == 0) return 1'b0;
    return (next_rand() % 100) < stall_percent;
  endfunction

  // Error response of a burst
  function automatic bit [1:0] burst_resp(longint addr, int len, bit is_write);
    longint first;
    longint last;
    first = addr;
    last  = (addr & ~LANE_MASK) + longint'(len) * BEAT_BYTES - 1;
    foreach (errors[i]) begin
      if (errors[i].is_write == is_write && errors[i].lo <= last && errors[i].hi >= first) begin
        return errors[i].resp;
      end
    end
    return 2'b00;
  endfunction

  // Check one address request
  task automatic check_request(string channel, longint addr, int len, logic [2:0] size,
                               logic [1:0] burst);
    longint last;
    last = (addr & ~LANE_MASK) + longint'(len) * BEAT_BYTES - 1;
    if (size != 3'd4) begin
      protocol_errors++;
      $error("ogc_axi_mem: %s size %0d, expected 4", channel, size);
    end
    if (burst != 2'b01) begin
      protocol_errors++;
      $error("ogc_axi_mem: %s burst type %0d, expected INCR", channel, burst);
    end
    if ((addr >> 12) != (last >> 12)) begin
      protocol_errors++;
      $error("ogc_axi_mem: %s burst at 0x%0h of %0d beats crosses 4 KiB", channel, addr, len);
    end
  endtask

  // Pick the next burst to answer, oldest of its ID first
  function automatic int pick_burst(ref burst_t queue[$]);
    int eligible[$];
    bit seen[longint];
    foreach (queue[i]) begin
      if (!seen.exists(longint'(queue[i].id))) begin
        seen[longint'(queue[i].id)] = 1'b1;
        if (queue[i].due <= cycle) eligible.push_back(i);
      end
      // Answer in order, except that a late burst lets other IDs pass
      if (!reorder && (slow.size() == 0 || eligible.size() > 0)) break;
    end
    if (eligible.size() == 0) return -1;
    if (!reorder) return eligible[0];
    return eligible[next_rand()%eligible.size()];
  endfunction

  // Commit every write whose address and data are both here
  task automatic commit_writes();
    burst_t burst;
    wbeat_t wbeat;
    longint base;
    int beats;
    while (aw_q.size() > 0 && w_lasts > 0) begin
      burst = aw_q.pop_front();
      base  = burst.addr & ~LANE_MASK;
      beats = 0;
      do begin
        wbeat = w_q.pop_front();
        if (burst.resp == 2'b00 && beats < burst.len) begin
          for (int lane = 0; lane < 16; lane++) begin
            if (wbeat.strb[lane]) begin
              mem[base+longint'(beats)*BEAT_BYTES+longint'(lane)] = wbeat.data[lane*8+:8];
              if (log_writes) written[base+longint'(beats)*BEAT_BYTES+longint'(lane)] = 1'b1;
            end
          end
        end
        beats++;
      end while (!wbeat.last);
      w_lasts--;
      if (beats != burst.len) begin
        protocol_errors++;
        $error("ogc_axi_mem: write to 0x%0h has %0d beats, AWLEN says %0d", burst.addr, beats,
               burst.len);
      end
      if (verbose) begin
        $display("[%0t] ogc_axi_mem: write id %0d addr 0x%0h beats %0d resp %0d", $time, burst.id,
                 burst.addr, burst.len, burst.resp);
      end
      burst.due = cycle + longint'(latency) + longint'(slow_extra(burst.addr, 1'b1));
      b_q.push_back(burst);
    end
  endtask

  // Data of one read beat
  function automatic logic [127:0] beat_data(longint addr, int beat);
    logic [127:0] data;
    longint base;
    base = (addr & ~LANE_MASK) + longint'(beat) * BEAT_BYTES;
    for (int lane = 0; lane < 16; lane++) data[lane*8+:8] = read_byte(base + longint'(lane));
    return data;
  endfunction

  // Drop everything in flight
  task automatic drop_all();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_q.delete();
    w_lasts        = 0;
    rd_outstanding = 0;
    wr_outstanding = 0;
  endtask

  always @(posedge clk) begin
    burst_t burst;
    wbeat_t wbeat;
    int index;

    cycle++;

    if (!rst_n) begin
      drop_all();
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_rid     <= '0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= 2'b00;
      s_axi_rlast   <= 1'b0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= 2'b00;
    end else begin
      // Accept a read address
      if (s_axi_arvalid && s_axi_arready) begin
        burst.tag  = next_tag++;
        burst.id   = s_axi_arid;
        burst.addr = longint'(s_axi_araddr);
        burst.len  = int'(s_axi_arlen) + 1;
        burst.beat = 0;
        burst.due  = cycle + longint'(latency) + longint'(slow_extra(burst.addr, 1'b0));
        burst.resp = burst_resp(burst.addr, burst.len, 1'b0);
        check_request("AR", burst.addr, burst.len, s_axi_arsize, s_axi_arburst);
        rd_q.push_back(burst);
        rd_bursts++;
        if (burst.resp != 2'b00) rd_err_bursts++;
        if (verbose) begin
          $display("[%0t] ogc_axi_mem: read id %0d addr 0x%0h beats %0d resp %0d", $time,
                   burst.id, burst.addr, burst.len, burst.resp);
        end
      end

      // Accept a write address
      if (s_axi_awvalid && s_axi_awready) begin
        burst.tag  = next_tag++;
        burst.id   = s_axi_awid;
        burst.addr = longint'(s_axi_awaddr);
        burst.len  = int'(s_axi_awlen) + 1;
        burst.beat = 0;
        burst.due  = 0;
        burst.resp = burst_resp(burst.addr, burst.len, 1'b1);
        check_request("AW", burst.addr, burst.len, s_axi_awsize, s_axi_awburst);
        aw_q.push_back(burst);
        wr_bursts++;
        wr_outstanding++;
        if (wr_outstanding > max_wr_outstanding) max_wr_outstanding = wr_outstanding;
        if (burst.resp != 2'b00) wr_err_bursts++;
      end

      // Accept a write beat
      if (s_axi_wvalid && s_axi_wready) begin
        wbeat.data = s_axi_wdata;
        wbeat.strb = s_axi_wstrb;
        wbeat.last = s_axi_wlast;
        w_q.push_back(wbeat);
        wr_beats++;
        if (s_axi_wlast) w_lasts++;
      end
      commit_writes();

      // Retire a read beat, then count the outstanding reads
      if (s_axi_rvalid && s_axi_rready) begin
        rd_beats++;
        if (s_axi_rlast) rd_outstanding--;
      end
      if (s_axi_arvalid && s_axi_arready) begin
        rd_outstanding++;
        if (rd_outstanding > max_rd_outstanding) max_rd_outstanding = rd_outstanding;
      end

      // Present the next read beat
      if (!s_axi_rvalid || s_axi_rready) begin
        index = stall_now() ? -1 : pick_burst(rd_q);
        if (index >= 0) begin
          s_axi_rvalid <= 1'b1;
          s_axi_rid    <= rd_q[index].id;
          s_axi_rdata  <= beat_data(rd_q[index].addr, rd_q[index].beat);
          s_axi_rresp  <= (error_first_beat && rd_q[index].beat != 0) ? 2'b00 : rd_q[index].resp;
          s_axi_rlast  <= (rd_q[index].beat == rd_q[index].len - 1);
          rd_q[index].beat++;
          if (rd_q[index].beat == rd_q[index].len) rd_q.delete(index);
        end else begin
          s_axi_rvalid <= 1'b0;
          s_axi_rlast  <= 1'b0;
        end
      end

      // Present the next write response
      if (s_axi_bvalid && s_axi_bready) wr_outstanding--;
      if (!s_axi_bvalid || s_axi_bready) begin
        index = stall_now() ? -1 : pick_burst(b_q);
        if (index >= 0) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid    <= b_q[index].id;
          s_axi_bresp  <= b_q[index].resp;
          b_q.delete(index);
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // Ready for the next cycle
      s_axi_awready <= !stall_now();
      s_axi_wready  <= !stall_now();
      s_axi_arready <= !stall_now();
    end
  end

endmodule
