// DMA client port model with a sparse memory

module jobq_dma_model #(
    parameter AW = 40
) (
    input  logic          clk,
    input  logic          rst_n,
    // Read port
    input  logic          rd_cmd_valid,
    output logic          rd_cmd_ready,
    input  logic [AW-1:0] rd_cmd_addr,
    input  logic [  15:0] rd_cmd_len,
    output logic          rd_data_valid,
    input  logic          rd_data_ready,
    output logic [ 127:0] rd_data,
    output logic          rd_data_last,
    output logic          rd_data_err,
    // Write port
    input  logic          wr_cmd_valid,
    output logic          wr_cmd_ready,
    input  logic [AW-1:0] wr_cmd_addr,
    input  logic [  15:0] wr_cmd_len,
    input  logic          wr_data_valid,
    output logic          wr_data_ready,
    input  logic [ 127:0] wr_data,
    input  logic          wr_data_last,
    output logic          wr_done_valid,
    output logic          wr_done_err
);

  // Memory and error ranges
  logic            [7:0] mem              [longint unsigned];
  longint unsigned       rd_err_lo        [$];
  longint unsigned       rd_err_hi        [$];
  longint unsigned       wr_err_lo        [$];
  longint unsigned       wr_err_hi        [$];

  // Knobs
  int unsigned           stall_pct = 20;
  int unsigned           latency_min = 4;
  int unsigned           latency_max = 30;

  // Log of read commands, for tests that need the grouping
  longint unsigned       rd_log_addr      [$];
  int unsigned           rd_log_len       [$];
  bit                    rd_log_err       [$];
  int unsigned           wr_count = 0;
  int unsigned           wr_err_count = 0;

  function automatic void write_byte(longint unsigned addr, logic [7:0] value);
    mem[addr] = value;
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic void write_word(longint unsigned addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) mem[addr+i] = value[8*i+:8];
  endfunction

  function automatic logic [31:0] read_word(longint unsigned addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function automatic bit in_ranges(longint unsigned lo, longint unsigned hi,
                                   ref longint unsigned los[$], ref longint unsigned his[$]);
    foreach (los[i]) begin
      if (lo < his[i] && hi > los[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void clear_errors();
    rd_err_lo.delete();
    rd_err_hi.delete();
    wr_err_lo.delete();
    wr_err_hi.delete();
  endfunction

  function automatic bit stall();
    return ($urandom_range(99) < stall_pct);
  endfunction

  // Read side
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned due;
  } rd_cmd_t;

  rd_cmd_t rd_queue[$];
  longint unsigned cycle = 0;
  int unsigned beat_index = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Command acceptance, up to four outstanding
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_ready <= 1'b0;
      rd_queue.delete();
    end else begin
      if (rd_cmd_valid && rd_cmd_ready) begin
        rd_cmd_t cmd;
        cmd.addr = rd_cmd_addr;
        cmd.len  = rd_cmd_len;
        cmd.due  = cycle + $urandom_range(latency_max, latency_min);
        if (rd_queue.size() > 0 && cmd.due < rd_queue[$].due) cmd.due = rd_queue[$].due;
        rd_queue.push_back(cmd);
        rd_log_addr.push_back(cmd.addr);
        rd_log_len.push_back(cmd.len);
        rd_log_err.push_back(in_ranges(cmd.addr, cmd.addr + cmd.len, rd_err_lo, rd_err_hi));
      end
      rd_cmd_ready <= !stall() && rd_queue.size() < 4;
    end
  end

  // Data beats in command order
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_valid <= 1'b0;
      rd_data_last  <= 1'b0;
      rd_data_err   <= 1'b0;
      rd_data       <= '0;
      beat_index = 0;
    end else begin
      if (rd_data_valid && rd_data_ready) begin
        rd_data_valid <= 1'b0;
        if (rd_data_last) begin
          void'(rd_queue.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
      if ((!rd_data_valid || rd_data_ready) && rd_queue.size() > 0 && rd_queue[0].due <= cycle && !stall()) begin
        rd_cmd_t cmd;
        int unsigned beats;
        logic [127:0] beat;
        cmd   = rd_queue[0];
        beats = (cmd.len + 15) / 16;
        for (int i = 0; i < 16; i++) begin
          if (beat_index * 16 + i < cmd.len)
            beat[8*i+:8] = read_byte(cmd.addr + beat_index * 16 + i);
          else beat[8*i+:8] = 8'h00;
        end
        rd_data_valid <= 1'b1;
        rd_data <= beat;
        rd_data_last <= (beat_index == beats - 1);
        rd_data_err <= (beat_index == beats - 1) && in_ranges(
            cmd.addr, cmd.addr + cmd.len, rd_err_lo, rd_err_hi
        );
      end
    end
  end

  // Write side
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
  } wr_cmd_t;

  wr_cmd_t                 wr_cmds [$];
  logic            [127:0] wr_beats[$];
  bit                      wr_last [$];
  longint unsigned         done_due[$];
  bit                      done_err[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_cmd_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      wr_cmds.delete();
      wr_beats.delete();
      wr_last.delete();
      done_due.delete();
      done_err.delete();
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) begin
        wr_cmd_t cmd;
        cmd.addr = wr_cmd_addr;
        cmd.len  = wr_cmd_len;
        wr_cmds.push_back(cmd);
      end
      if (wr_data_valid && wr_data_ready) begin
        wr_beats.push_back(wr_data);
        wr_last.push_back(wr_data_last);
      end
      wr_cmd_ready  <= !stall();
      wr_data_ready <= !stall();

      // Retire a command once all of its beats are in
      if (wr_cmds.size() > 0) begin
        int unsigned beats;
        beats = (wr_cmds[0].len + 15) / 16;
        if (wr_beats.size() >= beats) begin
          bit err;
          err = in_ranges(wr_cmds[0].addr, wr_cmds[0].addr + wr_cmds[0].len, wr_err_lo, wr_err_hi);
          for (int b = 0; b < beats; b++) begin
            logic [127:0] beat;
            beat = wr_beats.pop_front();
            if (wr_last.pop_front() != (b == beats - 1)) begin
              $error("dma model: wr_data_last wrong on beat %0d", b);
            end
            for (int i = 0; i < 16; i++) begin
              if (!err && b * 16 + i < wr_cmds[0].len)
                write_byte(wr_cmds[0].addr + b * 16 + i, beat[8*i+:8]);
            end
          end
          void'(wr_cmds.pop_front());
          wr_count++;
          if (err) wr_err_count++;
          done_due.push_back(cycle + $urandom_range(latency_max, latency_min));
          done_err.push_back(err);
        end
      end

      // Done pulses in command order
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      if (done_due.size() > 0 && done_due[0] <= cycle) begin
        void'(done_due.pop_front());
        wr_done_valid <= 1'b1;
        wr_done_err   <= done_err.pop_front();
      end
    end
  end

endmodule
