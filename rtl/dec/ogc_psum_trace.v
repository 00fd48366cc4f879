// Survivor memory, verdict and traceback

`include "ogc_defines.vh"

module ogc_psum_trace #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       init,
    input  wire                       abort,
    input  wire [       `OGC_K_W-1:0] k,
    input  wire                       info_done,
    input  wire [   SLOT_W*MAX_L-1:0] info_parent,
    input  wire [          MAX_L-1:0] info_bit,
    input  wire                       nc_valid,
    input  wire                       nc_spc,
    input  wire [                2:0] nc_level,
    input  wire [   SLOT_W*MAX_L-1:0] nc_entry,
    input  wire [       16*MAX_L-1:0] nc_bits,
    output wire                       rows_busy,
    output wire                       rows_pending,
    input  wire                       tree_done,
    input  wire [`OGC_PM_W*MAX_L-1:0] pm,
    input  wire [          MAX_L-1:0] live,
    input  wire [          MAX_L-1:0] crc_ok,
    output reg                        verdict_valid,
    output reg                        verdict_pass,
    output reg                        tb_valid,
    output reg  [     `OGC_POS_W-1:0] tb_index,
    output reg                        tb_bit,
    output reg                        tb_done
);

  localparam PM_W = `OGC_PM_W;
  localparam POS_W = `OGC_POS_W;
  localparam ENTRY_W = SLOT_W + 1;
  localparam ROW_W = ENTRY_W * MAX_L;
  localparam KEY_W = PM_W + 1;
  localparam SCAN_W = $clog2(MAX_L);
  localparam [31:0] SCAN_LAST = MAX_L - 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SCAN = 2'd1;
  localparam [1:0] ST_TRACE = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  reg     [         1:0] state_reg;
  reg     [   POS_W-1:0] row_count_reg;
  reg     [  SCAN_W-1:0] scan_slot_reg;
  reg                    best_found_reg;
  reg     [   KEY_W-1:0] best_key_reg;
  reg     [  SLOT_W-1:0] best_slot_reg;
  reg     [   POS_W-1:0] read_row_reg;
  reg                    read_more_reg;
  reg                    data_valid_reg;
  reg     [   POS_W-1:0] data_row_reg;
  reg     [  SLOT_W-1:0] cur_slot_reg;

  wire    [   ROW_W-1:0] ram_rdata;
  reg     [   ROW_W-1:0] ram_wdata;

  // Buffer the rows of a rate-1 or SPC node after its first, and write one a cycle
  reg     [16*MAX_L-1:0] rows_reg;
  reg     [         3:0] rows_left_reg;
  wire                   row_drain = (rows_left_reg != 4'd0);
  wire                   row_write = info_done || nc_valid || row_drain;
  wire                   ram_read = (state_reg == ST_TRACE) && read_more_reg;
  wire                   ram_en = row_write || ram_read;
  wire    [   POS_W-1:0] ram_addr = row_write ? row_count_reg : read_row_reg;
  wire    [         4:0] node_rows = (5'd1 << nc_level) - (nc_spc ? 5'd1 : 5'd0);

  integer                slot;

  // Pack parent and bit of every slot: the leaf or node step, the node's first row, a buffered row
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (info_done) begin
        ram_wdata[slot*ENTRY_W+:ENTRY_W] = {info_parent[slot*SLOT_W+:SLOT_W], info_bit[slot]};
      end else if (nc_valid) begin
        ram_wdata[slot*ENTRY_W+:ENTRY_W] = {nc_entry[slot*SLOT_W+:SLOT_W], nc_bits[slot*16]};
      end else begin
        ram_wdata[slot*ENTRY_W+:ENTRY_W] = {slot[SLOT_W-1:0], rows_reg[slot*16]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || init || abort) begin
      rows_left_reg <= 4'd0;
    end else if (nc_valid) begin
      rows_left_reg <= node_rows[3:0] - 1'b1;
    end else if (row_drain) begin
      rows_left_reg <= rows_left_reg - 1'b1;
    end
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (nc_valid) rows_reg[slot*16+:16] <= {1'b0, nc_bits[slot*16+1+:15]};
      else if (row_drain) rows_reg[slot*16+:16] <= {1'b0, rows_reg[slot*16+1+:15]};
    end
  end

  // Hold the next step with rows while more rows are left than an information leaf takes cycles
  assign rows_busy    = (rows_left_reg > 4'd4) || (nc_valid && node_rows > 5'd4);
  assign rows_pending = row_drain;

  ogc_ram_sp #(
      .DEPTH(1 << POS_W),
      .WIDTH(ROW_W)
  ) u_survivor (
      .clk  (clk),
      .en   (ram_en),
      .we   (row_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Rank the scanned slot
  // A passing CRC ranks ahead of a smaller metric.
  wire [KEY_W-1:0] scan_key = {!crc_ok[scan_slot_reg], pm[scan_slot_reg*PM_W+:PM_W]};
  wire scan_take = live[scan_slot_reg] && (!best_found_reg || scan_key < best_key_reg);
  wire [SLOT_W+SCAN_W-1:0] scan_slot_wide = {{SLOT_W{1'b0}}, scan_slot_reg};
  wire [SLOT_W-1:0] scan_slot = scan_slot_wide[SLOT_W-1:0];
  wire scan_last = (scan_slot_reg == SCAN_LAST[SCAN_W-1:0]);
  wire [SLOT_W+SCAN_W-1:0] cur_slot_wide = {{SCAN_W{1'b0}}, cur_slot_reg};
  wire [SCAN_W-1:0] cur_entry = cur_slot_wide[SCAN_W-1:0];
  wire [ENTRY_W-1:0] trace_entry = ram_rdata[cur_entry*ENTRY_W+:ENTRY_W];
  wire [`OGC_K_W-1:0] last_wide = k - 1'b1;
  wire [POS_W-1:0] last_row = last_wide[POS_W-1:0];

  // Count the survivor rows
  always @(posedge clk) begin
    if (!rst_n || init) begin
      row_count_reg <= {POS_W{1'b0}};
    end else if (row_write) begin
      row_count_reg <= row_count_reg + 1'b1;
    end
  end

  // Scan the slots, then follow the parents back one row a cycle
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg      <= ST_IDLE;
      verdict_valid  <= 1'b0;
      tb_valid       <= 1'b0;
      tb_done        <= 1'b0;
      data_valid_reg <= 1'b0;
      read_more_reg  <= 1'b0;
    end else begin
      verdict_valid  <= 1'b0;
      tb_valid       <= 1'b0;
      tb_done        <= 1'b0;
      data_valid_reg <= ram_read;
      data_row_reg   <= read_row_reg;
      case (state_reg)
        ST_IDLE: begin
          if (tree_done) begin
            state_reg      <= ST_SCAN;
            scan_slot_reg  <= {SCAN_W{1'b0}};
            best_found_reg <= 1'b0;
          end
        end
        ST_SCAN: begin
          if (scan_take) begin
            best_found_reg <= 1'b1;
            best_key_reg   <= scan_key;
            best_slot_reg  <= scan_slot;
          end
          scan_slot_reg <= scan_slot_reg + 1'b1;
          if (scan_last) begin
            state_reg     <= ST_TRACE;
            verdict_valid <= 1'b1;
            verdict_pass  <= scan_take ? !scan_key[KEY_W-1] : !best_key_reg[KEY_W-1];
            cur_slot_reg  <= scan_take ? scan_slot : best_slot_reg;
            read_row_reg  <= last_row;
            read_more_reg <= 1'b1;
          end
        end
        ST_TRACE: begin
          if (read_more_reg) begin
            read_row_reg <= read_row_reg - 1'b1;
            if (read_row_reg == {POS_W{1'b0}}) read_more_reg <= 1'b0;
          end
          if (data_valid_reg) begin
            tb_valid     <= 1'b1;
            tb_index     <= data_row_reg;
            tb_bit       <= trace_entry[0];
            cur_slot_reg <= trace_entry[ENTRY_W-1:1];
            if (data_row_reg == {POS_W{1'b0}}) state_reg <= ST_DONE;
          end
        end
        default: begin
          tb_done   <= 1'b1;
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
