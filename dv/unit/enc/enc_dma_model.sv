// Behavioral DMA client port with memory

module enc_dma_model #(
    parameter ADDR_WIDTH = 40,
    parameter SEED = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rd_cmd_valid,
    output logic                  rd_cmd_ready,
    input  logic [ADDR_WIDTH-1:0] rd_cmd_addr,
    input  logic [15:0]           rd_cmd_len,
    output logic                  rd_data_valid,
    input  logic                  rd_data_ready,
    output logic [127:0]          rd_data,
    output logic                  rd_data_last,
    output logic                  rd_data_err,
    input  logic                  wr_cmd_valid,
    output logic                  wr_cmd_ready,
    input  logic [ADDR_WIDTH-1:0] wr_cmd_addr,
    input  logic [15:0]           wr_cmd_len,
    input  logic                  wr_data_valid,
    output logic                  wr_data_ready,
    input  logic [127:0]          wr_data,
    input  logic                  wr_data_last,
    output logic                  wr_done_valid,
    output logic                  wr_done_err
);

  // Sparse byte memory and error regions
  logic [7:0] mem [longint];
  longint     err_lo [$];
  longint     err_hi [$];
  int         latency_min = 20;
  int         latency_max = 200;
  int         stall_percent = 30;
  int         write_hold = 0;
  int         write_hold_count = 0;

  // Hold write data off in long stretches when asked, to fill the encoder's pack buffer
  initial begin
    void'($value$plusargs("write_hold=%d", write_hold));
  end
  int         protocol_errors = 0;

  function automatic logic [7:0] read_byte(longint addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic bit in_error(longint addr, int len);
    for (int i = 0; i < err_lo.size(); i++) begin
      if (addr < err_hi[i] && addr + len > err_lo[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void add_error(longint addr, int len);
    err_lo.push_back(addr);
    err_hi.push_back(addr + len);
  endfunction

  function automatic bit stall();
    return ($urandom_range(0, 99) < stall_percent);
  endfunction

  // Read commands wait out their latency, then stream their beats
  typedef struct {
    longint addr;
    int     len;
    longint due;
  } command_t;

  command_t read_queue [$];
  command_t write_queue [$];
  longint   now = 0;
  int       read_beat = 0;

  always @(posedge clk) now <= now + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_ready <= 1'b0;
      read_queue.delete();
    end else begin
      rd_cmd_ready <= !stall();
      if (rd_cmd_valid && rd_cmd_ready) begin
        command_t c;
        c.addr = rd_cmd_addr;
        c.len  = rd_cmd_len;
        c.due  = now + $urandom_range(latency_min, latency_max);
        if (rd_cmd_len == 0) protocol_errors++;
        read_queue.push_back(c);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_valid <= 1'b0;
      read_beat = 0;
    end else begin
      if (rd_data_valid && rd_data_ready) begin
        if (rd_data_last) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
        rd_data_valid <= 1'b0;
      end
      if ((!rd_data_valid || rd_data_ready) && read_queue.size() > 0 &&
          read_queue[0].due <= now && !stall()) begin
        command_t c;
        int beats;
        c = read_queue[0];
        beats = (c.len + 15) / 16;
        if (read_beat < beats) begin
          for (int b = 0; b < 16; b++) begin
            int offset;
            offset = 16 * read_beat + b;
            rd_data[8*b+:8] <= (offset < c.len) ? read_byte(c.addr + offset) : 8'h00;
          end
          rd_data_valid <= 1'b1;
          rd_data_last  <= (read_beat == beats - 1);
          rd_data_err   <= (read_beat == beats - 1) && in_error(c.addr, c.len);
        end
      end
    end
  end

  // Writes land byte by byte and answer after their latency
  int write_beat = 0;
  command_t done_queue [$];
  bit       done_err_queue [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_cmd_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_done_valid <= 1'b0;
      write_queue.delete();
      done_queue.delete();
      done_err_queue.delete();
      write_beat = 0;
    end else begin
      wr_cmd_ready  <= !stall();
      write_hold_count <= (write_hold_count + 1) % (2 * (write_hold + 1));
      wr_data_ready <= !stall() && !(write_hold != 0 && write_hold_count < write_hold);
      if (wr_cmd_valid && wr_cmd_ready) begin
        command_t c;
        c.addr = wr_cmd_addr;
        c.len  = wr_cmd_len;
        c.due  = 0;
        write_queue.push_back(c);
      end
      if (wr_data_valid && wr_data_ready) begin
        if (write_queue.size() == 0) begin
          protocol_errors++;
          $display("ERROR write data without a command");
        end else begin
          command_t c;
          int beats;
          c = write_queue[0];
          beats = (c.len + 15) / 16;
          for (int b = 0; b < 16; b++) begin
            int offset;
            offset = 16 * write_beat + b;
            if (offset < c.len && !in_error(c.addr, c.len)) mem[c.addr + offset] = wr_data[8*b+:8];
          end
          if (wr_data_last != (write_beat == beats - 1)) begin
            protocol_errors++;
            $display("ERROR write last flag on beat %0d of %0d", write_beat, beats);
          end
          if (write_beat == beats - 1) begin
            c.due = now + $urandom_range(latency_min, latency_max);
            done_queue.push_back(c);
            done_err_queue.push_back(in_error(c.addr, c.len));
            void'(write_queue.pop_front());
            write_beat = 0;
          end else begin
            write_beat++;
          end
        end
      end
      wr_done_valid <= 1'b0;
      if (done_queue.size() > 0 && done_queue[0].due <= now) begin
        wr_done_valid <= 1'b1;
        wr_done_err   <= done_err_queue[0];
        void'(done_queue.pop_front());
        void'(done_err_queue.pop_front());
      end
    end
  end

endmodule
