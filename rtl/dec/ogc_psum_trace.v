// Survivor memory, verdict and traceback

`include "ogc_defines.vh"

module ogc_psum_trace #(
    parameter MAX_L       = 8,
    parameter SLOT_W      = 3,
    parameter ENABLE_SRCH = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       init,
    input  wire                       abort,
    input  wire [       `OGC_K_W-1:0] k,
    input  wire                       dl,
    input  wire                       dl_full,
    input  wire [                7:0] walk_head0,
    input  wire [                7:0] walk_head1,
    input  wire                       walk_check,
    output wire [                1:0] walk_pop,
    input  wire [        4*MAX_L-1:0] rmask,
    output wire                       dl_stop,
    input  wire                       info_done,
    input  wire [   SLOT_W*MAX_L-1:0] info_parent,
    input  wire [          MAX_L-1:0] info_bit,
    input  wire                       nc_valid,
    input  wire                       nc_spc,
    input  wire [                2:0] nc_level,
    input  wire [   SLOT_W*MAX_L-1:0] nc_entry,
    input  wire [       16*MAX_L-1:0] nc_bits,
    output wire                       rows_busy,
    output wire                       rows_many,
    output wire                       rows_pending,
    output wire                       rows_after,
    output wire                       drain_valid,
    output wire                       drain_two,
    output wire [        2*MAX_L-1:0] drain_bits,
    input  wire                       tree_done,
    input  wire [`OGC_PM_W*MAX_L-1:0] pm,
    input  wire [          MAX_L-1:0] live,
    input  wire [          MAX_L-1:0] crc_ok,
    output reg                        verdict_valid,
    output reg                        verdict_pass,
    output reg  [                1:0] verdict_rnti,
    output reg  [      `OGC_PM_W-1:0] verdict_metric,
    output reg                        verdict_early,
    output reg                        tb_valid,
    output reg  [     `OGC_POS_W-1:0] tb_index,
    output reg                        tb_bit,
    output reg                        tb_done
);

  localparam PM_W = `OGC_PM_W;
  localparam POS_W = `OGC_POS_W;
  localparam ENTRY_W = SLOT_W + 1;
  localparam ROW_W = ENTRY_W * MAX_L;
  localparam VALUE_W = (ENABLE_SRCH != 0) ? 8 : 0;
  localparam RAM_W = ROW_W + VALUE_W;
  localparam [POS_W-1:0] PATTERN_LEN = 164;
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

  wire    [   RAM_W-1:0] even_rdata;
  wire    [   RAM_W-1:0] odd_rdata;
  reg     [   ROW_W-1:0] first_wdata;
  reg     [   ROW_W-1:0] second_wdata;

  // Buffer the rows of a rate-1 or SPC node after its first two, and write two a cycle
  // The survivor memory keeps even rows in one bank and odd rows in the other, so two
  // consecutive rows always go to different banks.
  reg     [14*MAX_L-1:0] rows_reg;
  reg     [         3:0] rows_left_reg;
  wire    [         4:0] node_rows = (5'd1 << nc_level) - (nc_spc ? 5'd1 : 5'd0);
  wire                   row_drain = (rows_left_reg != 4'd0);
  wire                   row_write = info_done || nc_valid || row_drain;
  wire                   row_second = (nc_valid && node_rows > 5'd1) || (rows_left_reg > 4'd1);
  wire                   ram_read = (state_reg == ST_TRACE) && read_more_reg;

  integer                slot;

  wire                   dl_on = (ENABLE_SRCH != 0) && dl;

  // Pack parent and bit of every slot: the leaf or node step, the node's first two rows,
  // or two buffered rows
  always @* begin
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (info_done) begin
        first_wdata[slot*ENTRY_W+:ENTRY_W] = {info_parent[slot*SLOT_W+:SLOT_W], info_bit[slot]};
      end else if (nc_valid) begin
        first_wdata[slot*ENTRY_W+:ENTRY_W] = {nc_entry[slot*SLOT_W+:SLOT_W], nc_bits[slot*16]};
      end else begin
        first_wdata[slot*ENTRY_W+:ENTRY_W] = {slot[SLOT_W-1:0], rows_reg[slot*14]};
      end
      second_wdata[slot*ENTRY_W+:ENTRY_W] = {
        slot[SLOT_W-1:0], nc_valid ? nc_bits[slot*16+1] : rows_reg[slot*14+1]
      };
    end
  end

  reg [3:0] rows_next;

  always @* begin
    rows_next = rows_left_reg;
    if (nc_valid) rows_next = (node_rows > 5'd2) ? node_rows[3:0] - 4'd2 : 4'd0;
    else if (row_drain) rows_next = (rows_left_reg > 4'd2) ? rows_left_reg - 4'd2 : 4'd0;
  end

  assign rows_after = (rows_next != 4'd0);

  always @(posedge clk) begin
    if (!rst_n || init || abort) begin
      rows_left_reg <= 4'd0;
    end else begin
      rows_left_reg <= rows_next;
    end
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      if (nc_valid) rows_reg[slot*14+:14] <= nc_bits[slot*16+2+:14];
      else if (row_drain) rows_reg[slot*14+:14] <= {2'd0, rows_reg[slot*14+2+:12]};
    end
  end

  // Hand the buffered bits to the CRC as they are written
  genvar gd;
  generate
    for (gd = 0; gd < MAX_L; gd = gd + 1) begin : g_drain
      assign drain_bits[2*gd+:2] = rows_reg[gd*14+:2];
    end
  endgenerate

  assign drain_valid  = row_drain;
  assign drain_two    = rows_left_reg > 4'd1;

  // Hold the next step with rows while its first row could meet a buffered one, at two
  // rows a cycle: an information leaf reaches slot assignment four cycles after its
  // issue, a repetition node or the first split of a node six cycles or more
  wire [4:0] rows_ahead = nc_valid ? node_rows : {1'b0, rows_left_reg};
  assign rows_busy    = (rows_ahead > 5'd8);
  assign rows_many    = (rows_ahead > 5'd12);
  assign rows_pending = row_drain;

  // Steer the first and the second row of the cycle to the bank of its row parity
  // An odd row of the pair always shares its address with the row below it.
  wire first_odd = row_count_reg[0];
  wire even_write = row_write && (!first_odd || row_second);
  wire odd_write = row_write && (first_odd || row_second);
  wire [POS_W-2:0] even_write_addr = row_count_reg[POS_W-1:1] + {{(POS_W - 2) {1'b0}}, first_odd};
  wire [POS_W-2:0] odd_write_addr = row_count_reg[POS_W-1:1];
  wire even_read = ram_read && !read_row_reg[0];
  wire odd_read = ram_read && read_row_reg[0];

  // Keep the pattern value of the row beside it for the downlink traceback
  wire [RAM_W-1:0] first_row;
  wire [RAM_W-1:0] second_row;
  wire [RAM_W-1:0] ram_rdata;
  wire [POS_W-1:0] dl_position;

  generate
    if (ENABLE_SRCH != 0) begin : g_value
      assign first_row  = {walk_head0, first_wdata};
      assign second_row = {walk_head1, second_wdata};

      // Give a downlink bit its payload position v - (164 - K)
      wire [POS_W-1:0] row_value = {{(POS_W - VALUE_W) {1'b0}}, ram_rdata[ROW_W+:VALUE_W]};
      assign dl_position = row_value + k[POS_W-1:0] - PATTERN_LEN;
    end else begin : g_no_value
      assign first_row   = first_wdata;
      assign second_row  = second_wdata;
      assign dl_position = {POS_W{1'b0}};

      wire unused_search = &{1'b0, walk_head0, walk_head1};
    end
  endgenerate

  ogc_ram_sp #(
      .DEPTH(1 << (POS_W - 1)),
      .WIDTH(RAM_W)
  ) u_survivor_even (
      .clk  (clk),
      .en   (even_write || even_read),
      .we   (even_write),
      .addr (even_write ? even_write_addr : read_row_reg[POS_W-1:1]),
      .wdata(first_odd ? second_row : first_row),
      .rdata(even_rdata)
  );

  ogc_ram_sp #(
      .DEPTH(1 << (POS_W - 1)),
      .WIDTH(RAM_W)
  ) u_survivor_odd (
      .clk  (clk),
      .en   (odd_write || odd_read),
      .we   (odd_write),
      .addr (odd_write ? odd_write_addr : read_row_reg[POS_W-1:1]),
      .wdata(first_odd ? first_row : second_row),
      .rdata(odd_rdata)
  );

  assign ram_rdata = data_row_reg[0] ? odd_rdata : even_rdata;

  // Take one pattern value off the walk for every row written
  assign walk_pop = (dl_on && row_write) ? (row_second ? 2'd2 : 2'd1) : 2'd0;

  // Find the end of every decision step and whether it checked a CRC bit
  // A step ends with its last row: a leaf or repetition node at once, a rate-1 or SPC
  // node with the last two rows of its drain.
  wire step_end = row_write && !rows_after;
  reg check_reg;
  reg judge_reg;

  always @(posedge clk) begin
    if (!rst_n || init || abort) begin
      check_reg <= 1'b0;
      judge_reg <= 1'b0;
    end else begin
      judge_reg <= dl_on && step_end && (check_reg || walk_check);
      check_reg <= (ENABLE_SRCH != 0) && !step_end && (check_reg || walk_check);
    end
  end

  // Stop after a check step that leaves no live path with an RNTI, unless it wrote the
  // last row, where the scan reaches the same miss
  wire [`OGC_K_W-1:0] rows_wide = {{(`OGC_K_W - POS_W) {1'b0}}, row_count_reg};
  wire any_rnti = |(live & crc_ok);
  wire stop = (ENABLE_SRCH != 0) && judge_reg && !dl_full && !any_rnti && (rows_wide != k) && (state_reg == ST_IDLE);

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

  // Name the lowest RNTI left on the scanned slot
  // Only the three lower bits decide, since a mask of 8 names RNTI 3 like none at all.
  wire [2:0] scan_rmask = rmask[scan_slot_reg*4+:3];
  wire [1:0] scan_rnti = scan_rmask[0] ? 2'd0 : scan_rmask[1] ? 2'd1 : scan_rmask[2] ? 2'd2 : 2'd3;
  wire [1:0] best_rnti;
  wire scan_pass = scan_take ? !scan_key[KEY_W-1] : !best_key_reg[KEY_W-1];
  wire [PM_W-1:0] scan_metric = scan_take ? scan_key[PM_W-1:0] : best_key_reg[PM_W-1:0];
  wire [`OGC_K_W-1:0] last_wide = k - 1'b1;
  wire [POS_W-1:0] last_row = last_wide[POS_W-1:0];

  // Count the survivor rows
  always @(posedge clk) begin
    if (!rst_n || init) begin
      row_count_reg <= {POS_W{1'b0}};
    end else if (row_write) begin
      row_count_reg <= row_count_reg + {{(POS_W - 2) {1'b0}}, row_second, !row_second};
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
      verdict_early  <= 1'b0;
      verdict_rnti   <= 2'd0;
      verdict_metric <= {PM_W{1'b0}};
    end else if (stop) begin
      verdict_valid  <= 1'b1;
      verdict_pass   <= 1'b0;
      verdict_early  <= 1'b1;
      verdict_rnti   <= 2'd0;
      verdict_metric <= {PM_W{1'b0}};
      tb_valid       <= 1'b0;
      tb_done        <= 1'b0;
      data_valid_reg <= 1'b0;
      read_more_reg  <= 1'b0;
    end else begin
      verdict_early  <= 1'b0;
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
            state_reg      <= ST_TRACE;
            verdict_valid  <= 1'b1;
            verdict_pass   <= scan_pass;
            verdict_rnti   <= (dl_on && scan_pass) ? (scan_take ? scan_rnti : best_rnti) : 2'd0;
            verdict_metric <= (dl_on && scan_pass) ? scan_metric : {PM_W{1'b0}};
            cur_slot_reg   <= scan_take ? scan_slot : best_slot_reg;
            read_row_reg   <= last_row;
            read_more_reg  <= 1'b1;

            // A downlink miss is not traced back
            if (dl_on && !scan_pass) begin
              state_reg     <= ST_IDLE;
              read_more_reg <= 1'b0;
            end
          end
        end
        ST_TRACE: begin
          if (read_more_reg) begin
            read_row_reg <= read_row_reg - 1'b1;
            if (read_row_reg == {POS_W{1'b0}}) read_more_reg <= 1'b0;
          end
          if (data_valid_reg) begin
            tb_valid     <= 1'b1;
            tb_index     <= dl_on ? dl_position : data_row_reg;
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

  // Keep the RNTI of the best slot so far, only with the search built
  generate
    if (ENABLE_SRCH != 0) begin : g_rnti
      reg [1:0] best_rnti_reg;

      always @(posedge clk) begin
        if (rst_n && !abort && !stop && state_reg == ST_SCAN && scan_take) best_rnti_reg <= scan_rnti;
      end

      assign best_rnti = best_rnti_reg;
    end else begin : g_no_rnti
      assign best_rnti = 2'd0;
    end
  endgenerate

  assign dl_stop = verdict_early;

endmodule
