// Engine model that finishes jobs out of order

module jobq_engine_model #(
    parameter AW = 40,
    parameter ENGINE_NAME = "dec"
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          job_valid,
    output logic          job_ready,
    input  logic [   3:0] job_id,
    input  logic [AW-1:0] job_in_addr,
    input  logic          job_adapt,
    input  logic          job_search,
    input  logic          job_short,
    output logic          done_valid,
    input  logic          done_ready,
    output logic [   3:0] done_id,
    output logic [   3:0] done_status,
    output logic [   1:0] done_crc,
    output logic          done_seg,
    output logic [   1:0] done_retry,
    output logic [  31:0] done_cycles,
    output logic [   3:0] done_hits,
    output logic [   3:0] done_early,
    output logic [  10:0] done_corr,
    output logic [  10:0] done_margin,
    input  logic          abort_valid,
    input  logic [   3:0] abort_id
);

  // Knobs
  int unsigned     capacity = 2;
  int unsigned     run_min = 20;
  int unsigned     run_max = 200;
  bit              hold = 1'b0;
  bit              honour_abort = 1'b1;

  // Log of accepted jobs and of abort requests
  longint unsigned accepted_addr       [$];
  int unsigned     accepted_id         [$];
  longint unsigned accepted_cycle      [$];
  int unsigned     abort_log           [$];

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    longint unsigned due;
    bit              adapt;
    bit              search;
    bit              short_code;
    bit              aborted;
  } run_t;

  run_t running[$];
  longint unsigned cycle = 0;

  // Status and cycle count that a job returns, a function of its input address
  function automatic logic [3:0] status_of(longint unsigned addr);
    if (addr[11:8] == 4'd3) return 4'd1;
    if (addr[11:8] == 4'd5) return 4'd4;
    if (addr[11:8] == 4'd10) return 4'd5;
    if (addr[11:8] == 4'd11) return 4'd7;
    return 4'd0;
  endfunction

  // Codewords decoded twice, from address bits 7:6 of an ADAPT job. They
  // come with every status but ABORTED, beyond what a decoder gives, so that
  // the record's masking is seen.
  function automatic logic [1:0] retry_of(longint unsigned addr, bit adapt);
    return adapt ? addr[7:6] : 2'd0;
  endfunction

  // Search counts, from address bits 19:12, which any 4-bit value may take
  // because the job queues only carry them
  function automatic logic [3:0] hits_of(longint unsigned addr);
    return addr[15:12];
  endfunction

  function automatic logic [3:0] early_of(longint unsigned addr);
    return addr[19:16];
  endfunction

  function automatic logic [31:0] cycles_of(longint unsigned addr);
    return addr[31:0] ^ 32'h0000_5A5A;
  endfunction

  // A short-code decode gives 10 cycle bits, and CORR and MARGIN from the
  // job number in address bits 27:12. It gives them with every status but
  // ABORTED, beyond what the decoder gives, so that the record's masking is
  // seen.
  function automatic logic [31:0] short_cycles_of(longint unsigned addr);
    return {22'd0, addr[9:0] ^ 10'h25A};
  endfunction

  function automatic logic [10:0] corr_of(longint unsigned addr);
    return 11'(addr[27:12] * 37 + 5);
  endfunction

  function automatic logic [10:0] margin_of(longint unsigned addr);
    return 11'(addr[27:12] * 91 + 1030);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready   <= 1'b0;
      done_valid  <= 1'b0;
      done_id     <= '0;
      done_status <= '0;
      done_crc    <= '0;
      done_seg    <= 1'b0;
      done_retry  <= '0;
      done_cycles <= '0;
      done_hits   <= '0;
      done_early  <= '0;
      done_corr   <= '0;
      done_margin <= '0;
      running.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      if (job_valid && job_ready) begin
        run_t job;
        job.id      = job_id;
        job.addr    = job_in_addr;
        job.due     = cycle + $urandom_range(run_max, run_min);
        job.adapt   = job_adapt;
        job.search  = job_search;
        job.short_code = job_short;
        job.aborted = 1'b0;
        foreach (running[i]) begin
          if (running[i].id == job_id)
            $error("%s model: job id %0d given twice", ENGINE_NAME, job_id);
        end
        running.push_back(job);
        accepted_addr.push_back(job_in_addr);
        accepted_id.push_back(job_id);
        accepted_cycle.push_back(cycle);
      end

      if (abort_valid) begin
        abort_log.push_back(abort_id);
        if (honour_abort) begin
          foreach (running[i]) begin
            if (running[i].id == abort_id) begin
              running[i].aborted = 1'b1;
              running[i].due     = cycle + 3;
            end
          end
        end
      end

      // Return the first due job, which need not be the oldest
      if (done_valid && done_ready) begin
        done_valid <= 1'b0;
      end
      if (!done_valid || done_ready) begin
        int pick;
        pick = -1;
        foreach (running[i]) begin
          if (pick < 0 && running[i].due <= cycle) pick = i;
        end
        if (pick >= 0) begin
          done_valid <= 1'b1;
          done_id <= running[pick].id;
          done_status <= running[pick].aborted ? 4'd6 : status_of(running[pick].addr);
          // CRC pass for OK, and for WRITE_ERR and COMB_ERR to show what the record keeps
          done_crc <= (running[pick].aborted || status_of(running[pick].addr) == 4'd1 ||
                       status_of(running[pick].addr) == 4'd4) ? 2'd0 : 2'd1;
          done_retry <= running[pick].aborted ? 2'd0 :
              retry_of(running[pick].addr, running[pick].adapt);
          // Odd-numbered jobs report two codewords
          done_seg <= !running[pick].aborted && running[pick].addr[12];
          done_cycles <= running[pick].aborted ? 32'd0 : cycles_of(running[pick].addr);
          // A search gives no decode flags, and its counts with every status,
          // an abort included
          if (running[pick].search) begin
            done_crc   <= 2'd0;
            done_seg   <= 1'b0;
            done_retry <= 2'd0;
            done_hits  <= hits_of(running[pick].addr);
            done_early <= early_of(running[pick].addr);
          end else begin
            done_hits  <= 4'd0;
            done_early <= 4'd0;
          end
          // A short-code decode gives no decode flags
          done_corr   <= 11'd0;
          done_margin <= 11'd0;
          if (running[pick].short_code) begin
            done_crc    <= 2'd0;
            done_seg    <= 1'b0;
            done_retry  <= 2'd0;
            done_cycles <= running[pick].aborted ? 32'd0 : short_cycles_of(running[pick].addr);
            if (!running[pick].aborted) begin
              done_corr   <= corr_of(running[pick].addr);
              done_margin <= margin_of(running[pick].addr);
            end
          end
          running.delete(pick);
        end
      end

      job_ready <= !hold && (running.size() < capacity) && ($urandom_range(99) < 80);
    end
  end

endmodule
