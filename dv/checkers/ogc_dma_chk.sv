// DMA client port checker

`include "ogc_defines.vh"

module ogc_dma_chk #(
    parameter ADDR_WIDTH  = 40,
    parameter NUM_CLIENTS = 5
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [       NUM_CLIENTS-1:0] rd_cmd_valid,
    input wire [       NUM_CLIENTS-1:0] rd_cmd_ready,
    input wire [NUM_CLIENTS*ADDR_WIDTH-1:0] rd_cmd_addr,
    input wire [    NUM_CLIENTS*16-1:0] rd_cmd_len,
    input wire [       NUM_CLIENTS-1:0] rd_data_valid,
    input wire [       NUM_CLIENTS-1:0] rd_data_ready,
    input wire [   NUM_CLIENTS*128-1:0] rd_data,
    input wire [       NUM_CLIENTS-1:0] rd_data_last,
    input wire [       NUM_CLIENTS-1:0] rd_data_err,
    input wire [       NUM_CLIENTS-1:0] wr_cmd_valid,
    input wire [       NUM_CLIENTS-1:0] wr_cmd_ready,
    input wire [NUM_CLIENTS*ADDR_WIDTH-1:0] wr_cmd_addr,
    input wire [    NUM_CLIENTS*16-1:0] wr_cmd_len,
    input wire [       NUM_CLIENTS-1:0] wr_data_valid,
    input wire [       NUM_CLIENTS-1:0] wr_data_ready,
    input wire [   NUM_CLIENTS*128-1:0] wr_data,
    input wire [       NUM_CLIENTS-1:0] wr_data_last,
    input wire [       NUM_CLIENTS-1:0] wr_done_valid,
    input wire [       NUM_CLIENTS-1:0] wr_done_err,
    input wire                          m_axi_rvalid,
    input wire                          m_axi_rready,
    input wire                          m_axi_bvalid,
    input wire                          m_axi_bready
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Longest wait of a write client that owes beats before it offers the next
  // one. The encoder sets it: rate matching takes N / 32 coded bits a cycle,
  // so a beat takes at most 32 cycles, except at N = 64, whose codeword of at
  // most 72 bits takes 36. The stage RAM read, the pack stages and the flush
  // add a few more. The other writers offer each beat in the cycle after the
  // command or the beat before.
  localparam int WR_PROGRESS_CYCLES = 64;

  genvar c;
  generate
    for (c = 0; c < NUM_CLIENTS; c = c + 1) begin : g_client
      wire                  rd_cmd_hs = rd_cmd_valid[c] && rd_cmd_ready[c];
      wire                  rd_data_hs = rd_data_valid[c] && rd_data_ready[c];
      wire                  wr_cmd_hs = wr_cmd_valid[c] && wr_cmd_ready[c];
      wire                  wr_data_hs = wr_data_valid[c] && wr_data_ready[c];
      wire [ADDR_WIDTH-1:0] rd_addr = rd_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH];
      wire [15:0]           rd_len = rd_cmd_len[c*16+:16];
      wire [ADDR_WIDTH-1:0] wr_addr = wr_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH];
      wire [15:0]           wr_len = wr_cmd_len[c*16+:16];

      // Handshake payloads hold
      a_rd_cmd_stable: assert property (rd_cmd_valid[c] && !rd_cmd_ready[c] |=> rd_cmd_valid[c] &&
          $stable({rd_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH], rd_cmd_len[c*16+:16]}));
      a_wr_cmd_stable: assert property (wr_cmd_valid[c] && !wr_cmd_ready[c] |=> wr_cmd_valid[c] &&
          $stable({wr_cmd_addr[c*ADDR_WIDTH+:ADDR_WIDTH], wr_cmd_len[c*16+:16]}));
      a_rd_data_stable: assert property (rd_data_valid[c] && !rd_data_ready[c] |=> rd_data_valid[c] &&
          $stable({rd_data[c*128+:128], rd_data_last[c], rd_data_err[c]}));
      a_wr_data_stable: assert property (wr_data_valid[c] && !wr_data_ready[c] |=> wr_data_valid[c] &&
          $stable({wr_data[c*128+:128], wr_data_last[c]}));

      // Lengths are 1 to 65,535
      a_rd_len: assert property (rd_cmd_valid[c] |-> rd_len != 16'd0);
      a_wr_len: assert property (wr_cmd_valid[c] |-> wr_len != 16'd0);

      // Error flag only on a last beat
      a_rd_err_last: assert property (rd_data_valid[c] && rd_data_err[c] |-> rd_data_last[c]);
      a_done_err: assert property (wr_done_err[c] |-> wr_done_valid[c]);

      // Read beats follow the commands, in order
      int rd_beats[$];
      int rd_count;
      bit rd_bad;

      always @(posedge clk) begin
        rd_bad = 1'b0;
        if (!rst_n) begin
          rd_beats.delete();
          rd_count = 0;
        end else begin
          if (rd_cmd_hs) rd_beats.push_back((int'(rd_len) + 15) / 16);
          if (rd_data_hs) begin
            if (rd_beats.size() == 0) begin
              rd_bad = 1'b1;
            end else begin
              rd_count++;
              if (rd_data_last[c] != (rd_count == rd_beats[0])) rd_bad = 1'b1;
              if (rd_data_last[c]) begin
                void'(rd_beats.pop_front());
                rd_count = 0;
              end
            end
          end
        end
      end

      a_rd_beats: assert property (!rd_bad);

      // Write-client contract. Beats owed are counted from accepted commands,
      // head_left is what remains of the oldest open command, and later
      // commands wait in wr_open.
      int wr_owed;
      int wr_head_left;
      int wr_open[$];
      int wr_unanswered;
      int wr_idle;
      int wr_idle_max;

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_open.delete();
          wr_owed       = 0;
          wr_head_left  = 0;
          wr_unanswered = 0;
          wr_idle       = 0;
          wr_idle_max   = 0;
        end else begin
          if (wr_data_hs) begin
            wr_owed--;
            wr_head_left--;
            if (wr_head_left == 0 && wr_open.size() != 0) wr_head_left = wr_open.pop_front();
          end
          if (wr_cmd_hs) begin
            wr_owed += (int'(wr_len) + 15) / 16;
            wr_unanswered++;
            if (wr_head_left == 0) wr_head_left = (int'(wr_len) + 15) / 16;
            else wr_open.push_back((int'(wr_len) + 15) / 16);
          end
          if (wr_done_valid[c]) wr_unanswered--;
          wr_idle = (wr_owed != 0 && !wr_data_valid[c]) ? wr_idle + 1 : 0;
          if (wr_idle > wr_idle_max) wr_idle_max = wr_idle;
        end
      end

      // Report the longest wait seen, for the bound below
      final begin
        if (wr_idle_max != 0) begin
          $display("[dma_chk] client %0d: longest wait for an owed write beat %0d cycles (bound %0d)",
                   c, wr_idle_max, WR_PROGRESS_CYCLES);
        end
      end

      // Beats are offered only while owed, from the cycle after the command
      a_wr_beat_owed: assert property (wr_data_valid[c] |-> wr_owed > 0);

      // Last on exactly the final beat of each command
      a_wr_last_final: assert property (wr_data_hs |-> wr_data_last[c] == (wr_head_left == 1));

      // A client that owes beats offers one within WR_PROGRESS_CYCLES
      a_wr_progress: assert property (wr_idle <= WR_PROGRESS_CYCLES);

      // One answer per command
      a_wr_done_owed: assert property (wr_done_valid[c] |-> wr_unanswered > 0);

      // Coverage points
      c_rd_err: cover property (rd_data_hs && rd_data_err[c]);
      c_rd_stall: cover property (rd_data_valid[c] && !rd_data_ready[c]);
      c_wr_err: cover property (wr_done_err[c]);
    end
  endgenerate

  // Engine invariants, by name from the bound scope
  wire [3:0] wr_queued = u_wr.tail_ptr_reg - u_wr.w_ptr_reg;
  wire [3:0] wr_aw_ahead = u_wr.aw_ptr_reg - u_wr.w_ptr_reg;

  a_rd_outstanding_count: assert property (u_rd.outstanding_reg <= `OGC_MAX_RD_OUTSTANDING);
  a_wr_queue_bound: assert property (wr_queued <= 8);
  a_wr_aw_before_w: assert property (wr_aw_ahead <= wr_queued);
  a_wr_queued_slots_busy: assert property (wr_queued <= 8 - $countones(u_wr.free_reg));
  a_wr_one_grant: assert property ($onehot0(u_wr.gather_grant) && $onehot0(u_wr.alloc_grant));
  a_rd_one_grant: assert property ($onehot0(u_rd.sched_grant) && $onehot0(u_rd.ar_grant));

  // R and B are never held off
  a_rready: assert property (rst_n |-> m_axi_rready);
  a_bready: assert property (rst_n |-> m_axi_bready);

endmodule

// DMA flag queue checker

module ogc_dma_bitq_chk #(
    parameter DEPTH = 8,
    parameter CW    = 4
) (
    input wire          clk,
    input wire          rst_n,
    input wire          push,
    input wire          pop,
    input wire          full,
    input wire [CW-1:0] count
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Every flag pushed has room and every pop has a flag
  a_no_overflow: assert property (push && !pop |-> !full);
  a_no_underflow: assert property (pop |-> count != '0);
  a_count_bound: assert property (count <= DEPTH);

endmodule
