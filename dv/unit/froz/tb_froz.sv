// Code-construction unit testbench

`include "ogc_defines.vh"

module tb_froz #(
    parameter ENABLE_ENC = 1
);

  localparam KW = `OGC_K_W;
  localparam EW = `OGC_E_W;
  localparam PW = `OGC_POS_W;
  localparam CASE_WORDS = 41;
  localparam MAX_CASES = 4096;
  localparam WATCHDOG = 4000;
  localparam MAX_CYCLES_PLAIN_1024 = 400;
  localparam MAX_CYCLES_PC_256 = 440;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [1:0]            cc_req_valid;
  logic [1:0]            cc_req_ready;
  logic [3:0]            cc_req_target;
  logic [1:0]            cc_req_dec;
  logic [2*KW-1:0]       cc_req_k;
  logic [2*EW-1:0]       cc_req_e;
  logic [3:0]            cc_req_npc;
  logic [1:0]            cc_done_valid;
  logic [3:0]            cc_done_log2n;
  logic [1:0]            cc_done_rm_mode;
  logic [3*PW-1:0]       cc_done_pc_pos;
  logic                  mask_wr_en;
  logic [1:0]            mask_wr_target;
  logic [4:0]            mask_wr_addr;
  logic [31:0]           mask_wr_data;
  logic [1:0]            mask_wr_flags;

  ogc_froz #(
      .ENABLE_ENC(ENABLE_ENC)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cc_req_valid   (cc_req_valid),
      .cc_req_ready   (cc_req_ready),
      .cc_req_target  (cc_req_target),
      .cc_req_dec     (cc_req_dec),
      .cc_req_k       (cc_req_k),
      .cc_req_e       (cc_req_e),
      .cc_req_npc     (cc_req_npc),
      .cc_done_valid  (cc_done_valid),
      .cc_done_log2n  (cc_done_log2n),
      .cc_done_rm_mode(cc_done_rm_mode),
      .cc_done_pc_pos (cc_done_pc_pos),
      .mask_wr_en     (mask_wr_en),
      .mask_wr_target (mask_wr_target),
      .mask_wr_addr   (mask_wr_addr),
      .mask_wr_data   (mask_wr_data),
      .mask_wr_flags  (mask_wr_flags)
  );

  // Expected results, one case of 41 words after a leading count
  logic [31:0] case_mem [0:CASE_WORDS*MAX_CASES];
  int          num_cases;
  int          errors = 0;
  int          checked = 0;
  int          max_cycles [5:10][0:2];

  int          cycle = 0;
  int          idle_cycles = 0;

  // Mask RAMs and word flags of the three targets
  logic [31:0] mask_ram [0:3][0:31];
  logic [1:0]  flag_ram [0:3][0:31];
  int          write_count [0:3];
  int          flag_seen [0:1];

  always @(posedge clk) begin
    if (rst_n && mask_wr_en) begin
      mask_ram[mask_wr_target][mask_wr_addr] <= mask_wr_data;
      flag_ram[mask_wr_target][mask_wr_addr] <= mask_wr_flags;
      write_count[mask_wr_target] = write_count[mask_wr_target] + 1;
    end
  end

  function automatic logic [31:0] field(int index, int word);
    return case_mem[1 + CASE_WORDS * index + word];
  endfunction

  // Cases of one port in turn: even cases on port 0, odd on port 1
  task automatic run_port(int port, int first, int step, int seed_offset);
    int unsigned gap;
    int start_cycle;
    int cycles;
    int target;
    int n;
    int words;
    int kind;
    logic [3*PW-1:0] pc;
    for (int index = first; index < num_cases; index += step) begin
      // The first request comes in the first cycle after reset
      gap = (index == first) ? 0 : $urandom_range(0, 6);
      repeat (gap) @(negedge clk);
      target = (port == 1) ? `OGC_CC_ENC : ((index / 2) % 2);
      cc_req_target[2*port+:2] = target[1:0];
      cc_req_k[KW*port+:KW]    = field(index, 0)[KW-1:0];
      cc_req_e[EW*port+:EW]    = field(index, 1)[EW-1:0];
      cc_req_npc[2*port+:2]    = field(index, 2)[1:0];
      cc_req_dec[port]         = field(index, 3)[0];
      cc_req_valid[port]       = 1'b1;
      #1;
      while (!cc_req_ready[port]) begin
        @(negedge clk);
        #1;
      end
      start_cycle = cycle;
      write_count[target] = 0;
      @(negedge clk);
      cc_req_valid[port] = 1'b0;
      while (!cc_done_valid[port]) @(negedge clk);
      cycles = cycle - start_cycle;
      n = field(index, 4);
      words = (1 << n) / 32;
      kind = (field(index, 2) == 0) ? 0 : (field(index, 1) - field(index, 0) + 3 > 192) ? 2 : 1;
      if (cycles > max_cycles[n][kind]) max_cycles[n][kind] = cycles;
      pc = {field(index, 8)[PW-1:0], field(index, 7)[PW-1:0], field(index, 6)[PW-1:0]};
      if (cc_done_log2n !== n[3:0] || cc_done_rm_mode !== field(index, 5)[1:0] ||
          cc_done_pc_pos !== pc) begin
        errors++;
        $display("ERROR case %0d K=%0d E=%0d npc=%0d dec=%0d: log2n %0d/%0d mode %0d/%0d pc %h/%h",
                 index, field(index, 0), field(index, 1), field(index, 2), field(index, 3),
                 cc_done_log2n, n, cc_done_rm_mode, field(index, 5), cc_done_pc_pos, pc);
      end
      if (write_count[target] != words) begin
        errors++;
        $display("ERROR case %0d: %0d mask writes, expected %0d", index, write_count[target], words);
      end
      for (int w = 0; w < words; w++) begin
        logic [31:0] expect_word;
        logic [1:0] expect_flags;
        // Form the expected flags from the expected word
        expect_word = field(index, 9 + w);
        expect_flags[`OGC_MASK_FLAG_ZERO] = (expect_word == 32'd0);
        expect_flags[`OGC_MASK_FLAG_LAST] = (expect_word == 32'h8000_0000);
        if (flag_ram[target][w] !== expect_flags) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR case %0d K=%0d E=%0d word %0d (%h): flags %b expected %b", index,
                     field(index, 0), field(index, 1), w, expect_word, flag_ram[target][w],
                     expect_flags);
          end
        end
        for (int f = 0; f < 2; f++) flag_seen[f] += expect_flags[f];
        if (mask_ram[target][w] !== field(index, 9 + w)) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR case %0d K=%0d E=%0d npc=%0d dec=%0d word %0d: %h expected %h",
                     index, field(index, 0), field(index, 1), field(index, 2), field(index, 3),
                     w, mask_ram[target][w], field(index, 9 + w));
          end
        end
      end
      checked++;
      if (checked % 200 == 0) $display("[tb_froz] %0d of %0d cases checked", checked, num_cases);
    end
  endtask

  // Any completion seen, for the reset check
  logic saw_done = 1'b0;
  always @(posedge clk) if (|cc_done_valid) saw_done <= 1'b1;

  // Watchdog between completions
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (|cc_done_valid || !rst_n) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (idle_cycles > WATCHDOG) begin
      $display("FAIL tb_froz: watchdog, no completion for %0d cycles", WATCHDOG);
      $finish;
    end
  end

  // Nothing is offered or accepted while in reset
  always @(posedge clk) begin
    if (!rst_n && (|cc_req_ready || |cc_done_valid || mask_wr_en)) begin
      errors++;
      $display("ERROR ready, done or mask write during reset");
    end
  end

  // Abandon a request in mid-walk with a reset, then check a fresh one
  task automatic reset_in_flight();
    @(negedge clk);
    cc_req_k[KW-1:0]   = 11'd300;
    cc_req_e[EW-1:0]   = 14'd700;
    cc_req_npc[1:0]    = 2'd0;
    cc_req_dec[0]      = 1'b1;
    cc_req_target[1:0] = `OGC_CC_SLOT0;
    cc_req_valid[0]    = 1'b1;
    #1;
    while (!cc_req_ready[0]) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    cc_req_valid[0] = 1'b0;
    repeat (40) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (saw_done) begin
      errors++;
      $display("ERROR completion of the request cut by reset");
    end
    rst_n = 1'b1;
  endtask

  // Port 1 is never served without the encoder
  int port1_seen = 0;
  always @(posedge clk) begin
    if (ENABLE_ENC == 0 && (cc_req_ready[1] || cc_done_valid[1])) port1_seen++;
  end

  string case_file;

  initial begin
    if (!$value$plusargs("cases=%s", case_file)) case_file = "build/frozenc/froz_cases.hex";
    $readmemh(case_file, case_mem);
    num_cases = case_mem[0];
    if (num_cases < 1 || num_cases > MAX_CASES) begin
      $display("FAIL tb_froz: no cases read");
      $finish;
    end
    $display("[tb_froz] %0d cases from %s, ENABLE_ENC = %0d", num_cases, case_file, ENABLE_ENC);
    cc_req_valid  = 2'b00;
    cc_req_target = '0;
    cc_req_dec    = '0;
    cc_req_k      = '0;
    cc_req_e      = '0;
    cc_req_npc    = '0;
    for (int t = 0; t < 4; t++) write_count[t] = 0;
    flag_seen = '{0, 0};
    foreach (max_cycles[n, kind]) max_cycles[n][kind] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    reset_in_flight();
    if (ENABLE_ENC != 0) begin
      fork
        run_port(0, 0, 2, 0);
        run_port(1, 1, 2, 1);
      join
    end else begin
      // Port 1 requests too, and must stay unanswered
      cc_req_valid[1] = 1'b1;
      run_port(0, 0, 1, 0);
      cc_req_valid[1] = 1'b0;
    end
    repeat (5) @(posedge clk);
    if (port1_seen != 0) begin
      errors++;
      $display("ERROR port 1 was ready or completed in %0d cycles without the encoder", port1_seen);
    end

    // Longest request by N, without parity-check bits, with n_wm = 0 and with n_wm = 1
    for (int n = 5; n <= 10; n++) begin
      $display("[tb_froz] N = %0d: longest request %0d, %0d and %0d cycles", 1 << n,
               max_cycles[n][0], max_cycles[n][1], max_cycles[n][2]);
    end
    if (max_cycles[10][0] > MAX_CYCLES_PLAIN_1024) begin
      errors++;
      $display("ERROR N = 1024 request without parity-check bits took %0d cycles (limit %0d)",
               max_cycles[10][0], MAX_CYCLES_PLAIN_1024);
    end
    for (int n = 5; n <= 8; n++) begin
      if (max_cycles[n][1] > MAX_CYCLES_PC_256 || max_cycles[n][2] > MAX_CYCLES_PC_256) begin
        errors++;
        $display("ERROR N = %0d request with parity-check bits took over %0d cycles", 1 << n,
                 MAX_CYCLES_PC_256);
      end
    end
    // Both flags must have been expected somewhere, or their check proved nothing
    $display("[tb_froz] mask words with every leaf frozen %0d, with only leaf 31 information %0d",
             flag_seen[`OGC_MASK_FLAG_ZERO], flag_seen[`OGC_MASK_FLAG_LAST]);
    if (flag_seen[`OGC_MASK_FLAG_ZERO] == 0 || flag_seen[`OGC_MASK_FLAG_LAST] == 0) begin
      errors++;
      $display("ERROR the cases hold no word for one of the two flags");
    end
    if (errors == 0 && checked == num_cases) begin
      $display("PASS tb_froz: %0d cases", checked);
    end else begin
      $display("FAIL tb_froz: %0d errors, %0d of %0d cases checked", errors, checked, num_cases);
    end
    $finish;
  end

endmodule
