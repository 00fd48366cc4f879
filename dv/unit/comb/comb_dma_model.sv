// DMA client port and memory for the combining store

module comb_dma_model #(
    parameter ADDR_WIDTH = 40
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rd_cmd_valid,
    output logic                  rd_cmd_ready,
    input  logic [ADDR_WIDTH-1:0] rd_cmd_addr,
    input  logic [          15:0] rd_cmd_len,
    output logic                  rd_data_valid,
    input  logic                  rd_data_ready,
    output logic [         127:0] rd_data,
    output logic                  rd_data_last,
    output logic                  rd_data_err,
    input  logic                  wr_cmd_valid,
    output logic                  wr_cmd_ready,
    input  logic [ADDR_WIDTH-1:0] wr_cmd_addr,
    input  logic [          15:0] wr_cmd_len,
    input  logic                  wr_data_valid,
    output logic                  wr_data_ready,
    input  logic [         127:0] wr_data,
    input  logic                  wr_data_last,
    output logic                  wr_done_valid,
    output logic                  wr_done_err
);

  typedef struct {
    longint addr;
    int     len;
    longint due;
    bit     err;
  } command_t;

  // Sparse memory, error windows and the timing knobs the test sets
  logic [7:0] mem[longint];
  longint     rd_err_lo = -1;
  longint     rd_err_hi = -1;
  longint     wr_err_lo = -1;
  longint     wr_err_hi = -1;
  int         latency_min = 10;
  int         latency_max = 60;
  int         stall_percent = 20;
  int         protocol_errors = 0;
  int         read_commands = 0;
  int         write_commands = 0;
  int         beats_read = 0;
  int         beats_written = 0;

  command_t   reads[$];
  command_t   writes[$];
  command_t   answers[$];
  longint     now = 0;
  int         read_beat = 0;
  int         write_beat = 0;

  always @(posedge clk) now <= now + 1;

  function automatic logic [7:0] peek(longint addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic bit overlaps(longint addr, int len, longint lo, longint hi);
    return lo >= 0 && addr < hi && addr + len > lo;
  endfunction

  function automatic bit stall();
    return $urandom_range(0, 99) < stall_percent;
  endfunction

  // Read commands wait out their latency, then give their beats in order
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_data_last  <= 1'b0;
      rd_data_err   <= 1'b0;
      reads.delete();
      read_beat = 0;
    end else begin
      rd_cmd_ready <= !stall();
      if (rd_cmd_valid && rd_cmd_ready) begin
        command_t c;
        c.addr = rd_cmd_addr;
        c.len  = rd_cmd_len;
        c.due  = now + $urandom_range(latency_min, latency_max);
        c.err  = overlaps(c.addr, c.len, rd_err_lo, rd_err_hi);
        if (c.len == 0) protocol_errors++;
        reads.push_back(c);
        read_commands++;
      end

      if (rd_data_valid && rd_data_ready) begin
        beats_read++;
        read_beat = rd_data_last ? 0 : read_beat + 1;
        if (rd_data_last) void'(reads.pop_front());
        rd_data_valid <= 1'b0;
      end

      if ((!rd_data_valid || rd_data_ready) && reads.size() > 0 && reads[0].due <= now && !stall()) begin
        int beats;
        beats = (reads[0].len + 15) / 16;
        for (int b = 0; b < 16; b++) begin
          int offset;
          offset = 16 * read_beat + b;
          rd_data[8*b+:8] <= (offset < reads[0].len) ? peek(reads[0].addr + offset) : 8'h00;
        end
        rd_data_valid <= 1'b1;
        rd_data_last  <= (read_beat == beats - 1);
        rd_data_err   <= (read_beat == beats - 1) && reads[0].err;
      end
    end
  end

  // Writes land as their beats arrive and are answered after their latency
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_cmd_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      writes.delete();
      answers.delete();
      write_beat = 0;
    end else begin
      wr_cmd_ready  <= !stall();
      wr_data_ready <= !stall();
      wr_done_valid <= 1'b0;

      if (wr_cmd_valid && wr_cmd_ready) begin
        command_t c;
        c.addr = wr_cmd_addr;
        c.len  = wr_cmd_len;
        c.due  = 0;
        c.err  = overlaps(c.addr, c.len, wr_err_lo, wr_err_hi);
        writes.push_back(c);
        write_commands++;
      end

      if (wr_data_valid && wr_data_ready) begin
        if (writes.size() == 0) begin
          protocol_errors++;
          $display("ERROR comb_dma_model: write data without a command");
        end else begin
          int beats;
          beats = (writes[0].len + 15) / 16;
          beats_written++;
          for (int b = 0; b < 16; b++) begin
            int offset;
            offset = 16 * write_beat + b;
            if (offset < writes[0].len && !writes[0].err) mem[writes[0].addr+offset] = wr_data[8*b+:8];
          end
          if (wr_data_last != (write_beat == beats - 1)) begin
            protocol_errors++;
            $display("ERROR comb_dma_model: last flag on beat %0d of %0d", write_beat, beats);
          end
          if (write_beat == beats - 1) begin
            command_t c;
            c = writes.pop_front();
            c.due = now + $urandom_range(latency_min, latency_max);
            answers.push_back(c);
            write_beat = 0;
          end else begin
            write_beat++;
          end
        end
      end

      if (answers.size() > 0 && answers[0].due <= now) begin
        command_t c;
        c = answers.pop_front();
        wr_done_valid <= 1'b1;
        wr_done_err   <= c.err;
      end
    end
  end

  // Handshake rules of the client
  logic        rd_cmd_hold;
  logic [55:0] rd_cmd_seen;
  logic        wr_cmd_hold;
  logic [55:0] wr_cmd_seen;
  logic        wr_data_hold;
  logic [128:0] wr_data_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_hold  <= 1'b0;
      wr_cmd_hold  <= 1'b0;
      wr_data_hold <= 1'b0;
    end else begin
      if (rd_cmd_hold && (!rd_cmd_valid || {rd_cmd_addr, rd_cmd_len} != rd_cmd_seen)) begin
        protocol_errors++;
        $display("ERROR comb_dma_model: read command changed before it was taken");
      end
      if (wr_cmd_hold && (!wr_cmd_valid || {wr_cmd_addr, wr_cmd_len} != wr_cmd_seen)) begin
        protocol_errors++;
        $display("ERROR comb_dma_model: write command changed before it was taken");
      end
      if (wr_data_hold && (!wr_data_valid || {wr_data_last, wr_data} != wr_data_seen)) begin
        protocol_errors++;
        $display("ERROR comb_dma_model: write data changed before it was taken");
      end
      rd_cmd_hold  <= rd_cmd_valid && !rd_cmd_ready;
      rd_cmd_seen  <= {rd_cmd_addr, rd_cmd_len};
      wr_cmd_hold  <= wr_cmd_valid && !wr_cmd_ready;
      wr_cmd_seen  <= {wr_cmd_addr, wr_cmd_len};
      wr_data_hold <= wr_data_valid && !wr_data_ready;
      wr_data_seen <= {wr_data_last, wr_data};
    end
  end

endmodule
