// Rate-recovery gather in mother-code order

`include "ogc_defines.vh"

module ogc_rrec_gather #(
    parameter BANK_AW = 9
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Job
    input wire                    start,
    input wire [    `OGC_E_W-1:0] e_len,
    input wire [`OGC_LOG2N_W-1:0] log2n,
    input wire [             1:0] rm_mode,
    input wire [             2:0] scale,
    input wire                    combine,
    input wire                    slot,

    // Bank reads
    output reg  [          15:0] bank_rd_en,
    output reg  [16*BANK_AW-1:0] bank_rd_addr,
    input  wire [         127:0] bank_rd_data,

    // Combining store
    output wire         comb_in_valid,
    input  wire         comb_in_ready,
    output wire [255:0] comb_in_data,
    input  wire         comb_out_valid,
    output wire         comb_out_ready,
    input  wire [255:0] comb_out_data,

    // Channel buffer
    output reg                        chan_wr_en,
    output reg                        chan_wr_slot,
    output reg [`OGC_CHAN_ROW_AW-1:0] chan_wr_row,
    output reg [ `OGC_CHAN_ROW_W-1:0] chan_wr_data,
    output reg                        done
);

  `include "froz/ogc_sbi_table.vh"

  localparam SW = 16;
  localparam ACC_W = 16;
  localparam RW = `OGC_CHAN_ROW_AW;

  // Job geometry, fixed from the start of the gather
  wire [2:0] start_block_log2 = log2n[2:0] - 3'd5;
  wire [2:0] start_run_log2 = (start_block_log2 > 3'd4) ? 3'd4 : start_block_log2;
  wire [10:0] start_code_len = 11'd1 << log2n;
  wire signed [SW-1:0] e_signed = {{(SW - `OGC_E_W) {1'b0}}, e_len};
  wire signed [SW-1:0] n_signed = {{(SW - 11) {1'b0}}, start_code_len};
  wire signed [SW-1:0] start_shift = (rm_mode == `OGC_RM_PUNCTURE) ? (n_signed - e_signed)
                                                                   : {SW{1'b0}};

  reg [2:0] block_log2;
  reg [2:0] run_log2;
  reg [4:0] run_len;
  reg [4:0] run_last;
  reg [5:0] row_count;
  reg repeat_mode;
  reg shorten_mode;
  reg signed [SW-1:0] punct_shift;

  always @(posedge clk) begin
    if (start) begin
      block_log2   <= start_block_log2;
      run_log2     <= start_run_log2;
      run_len      <= 5'd1 << start_run_log2;
      run_last     <= (5'd16 >> start_run_log2) - 5'd1;
      row_count    <= 6'd1 << start_block_log2;
      repeat_mode  <= (rm_mode == `OGC_RM_REPEAT);
      shorten_mode <= (rm_mode == `OGC_RM_SHORTEN);
      punct_shift  <= start_shift;
    end
  end

  // Walk state
  wire                sum_take;
  wire                flag_in_ready;
  reg                 sum_valid_reg;
  reg                 walk_active_reg;
  reg        [RW-1:0] walk_row_reg;
  reg                 walk_half_reg;
  reg        [   3:0] walk_run_reg;
  reg signed [SW-1:0] walk_start_reg;
  reg        [   1:0] rows_pending_reg;

  // Find the first deinterleaved index of a run
  function signed [SW-1:0] run_start;
    input [RW-1:0] row;
    input half;
    input [3:0] run;
    input [3:0] n_log2;
    input [2:0] b_log2;
    input [2:0] r_log2;
    input signed [SW-1:0] shift;
    reg [9:0] position;
    reg [9:0] offset_mask;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [9:0] block;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [9:0] sub_block;
    begin
      position    = ({9'd0, half} << (n_log2 - 4'd1)) + {1'b0, row, 4'd0} + ({6'd0, run} << r_log2);
      block       = position >> b_log2;
      offset_mask = (10'd1 << b_log2) - 10'd1;
      sub_block   = ({5'd0, ogc_sbi_inverse(block[4:0])} << b_log2) | (position & offset_mask);
      run_start   = $signed({{(SW - 10) {1'b0}}, sub_block}) - shift;
    end
  endfunction

  // Next read
  wire signed [SW-1:0] copy_next = walk_start_reg + n_signed;
  wire more_copies = repeat_mode && (copy_next < e_signed);
  wire last_run = ({1'b0, walk_run_reg} == run_last);
  wire last_half = walk_half_reg && last_run;
  wire last_row = ({1'b0, walk_row_reg} == row_count - 6'd1);
  wire row_last = last_half && !more_copies;
  wire lower_last = !walk_half_reg && last_run && !more_copies;
  wire row_free = (rows_pending_reg == 2'd0) || (rows_pending_reg == 2'd1 && sum_take);
  // Without combining the row leaves the cycle after it is done, so only the
  // combining store can make the next lower half wait.
  wire issue = walk_active_reg && !(combine && lower_last && !row_free);

  reg [RW-1:0] target_row;
  reg target_half;
  reg [3:0] target_run;
  always @(*) begin
    target_row  = walk_row_reg;
    target_half = walk_half_reg;
    target_run  = walk_run_reg + 4'd1;
    if (last_run) begin
      target_run = 4'd0;
      if (walk_half_reg) begin
        target_half = 1'b0;
        target_row  = walk_row_reg + 1'b1;
      end else begin
        target_half = 1'b1;
      end
    end
  end

  wire signed [SW-1:0] target_start = run_start(
      target_row, target_half, target_run, log2n, block_log2, run_log2, punct_shift
  );
  wire signed [SW-1:0] first_start = run_start(
      {RW{1'b0}}, 1'b0, 4'd0, log2n, start_block_log2, start_run_log2, start_shift
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_active_reg <= 1'b0;
      walk_row_reg    <= {RW{1'b0}};
      walk_half_reg   <= 1'b0;
      walk_run_reg    <= 4'd0;
      walk_start_reg  <= {SW{1'b0}};
    end else if (start) begin
      walk_active_reg <= 1'b1;
      walk_row_reg    <= {RW{1'b0}};
      walk_half_reg   <= 1'b0;
      walk_run_reg    <= 4'd0;
      walk_start_reg  <= first_start;
    end else if (issue) begin
      if (more_copies) begin
        walk_start_reg <= copy_next;
      end else begin
        walk_row_reg   <= target_row;
        walk_half_reg  <= target_half;
        walk_run_reg   <= target_run;
        walk_start_reg <= target_start;
        if (last_half && last_row) begin
          walk_active_reg <= 1'b0;
        end
      end
    end
  end

  // Index of slot 0, and the slots this read fills
  wire        [   4:0] slot_low = {1'b0, walk_run_reg} << run_log2;
  wire signed [SW-1:0] slot_base = walk_start_reg - $signed({{(SW - 5) {1'b0}}, slot_low});
  wire        [   3:0] base_low = slot_base[3:0];
  wire        [   4:0] slot_end = slot_low + run_len;
  reg         [  15:0] slot_mask;
  reg         [  15:0] bank_mask;
  reg         [   4:0] slot_number;
  reg         [   3:0] bank_slot;
  integer              slot_index;
  integer              bank;
  reg signed  [SW-1:0] slot_k;
  always @(*) begin
    for (slot_index = 0; slot_index < 16; slot_index = slot_index + 1) begin
      slot_number = slot_index[4:0];
      slot_k = slot_base + $signed({{(SW - 5) {1'b0}}, slot_number});
      slot_mask[slot_index] = (slot_number >= slot_low) && (slot_number < slot_end) &&
                              (slot_k >= 0) && (slot_k < e_signed);
    end
    for (bank = 0; bank < 16; bank = bank + 1) begin
      bank_slot = bank[3:0] - base_low;
      bank_mask[bank] = slot_mask[bank_slot];
    end
  end

  // Address every bank that holds a slot of this read, from registers
  wire [BANK_AW-1:0] addr_base = slot_base[BANK_AW+3:4];
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_rd_en <= 16'd0;
    end else begin
      bank_rd_en <= issue ? bank_mask : 16'd0;
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < 16; bank = bank + 1) begin
      if (bank[3:0] < base_low) begin
        bank_rd_addr[bank*BANK_AW+:BANK_AW] <= addr_base + 1'b1;
      end else begin
        bank_rd_addr[bank*BANK_AW+:BANK_AW] <= addr_base;
      end
    end
  end

  // Request and read stages
  reg          request_valid_reg;
  reg [   3:0] request_low_reg;
  reg [  15:0] request_mask_reg;
  reg          request_half_reg;
  reg          request_last_reg;
  reg          request_lower_reg;
  reg [RW-1:0] request_row_reg;
  reg          read_valid_reg;
  reg [   3:0] read_low_reg;
  reg [  15:0] read_mask_reg;
  reg          read_half_reg;
  reg          read_last_reg;
  reg          read_lower_reg;
  reg [RW-1:0] read_row_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_valid_reg <= 1'b0;
      read_valid_reg    <= 1'b0;
    end else begin
      request_valid_reg <= issue;
      read_valid_reg    <= request_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      request_low_reg   <= base_low;
      request_mask_reg  <= slot_mask;
      request_half_reg  <= walk_half_reg;
      request_last_reg  <= row_last;
      request_lower_reg <= lower_last;
      request_row_reg   <= walk_row_reg;
    end
    if (request_valid_reg) begin
      read_low_reg   <= request_low_reg;
      read_mask_reg  <= request_mask_reg;
      read_half_reg  <= request_half_reg;
      read_last_reg  <= request_last_reg;
      read_lower_reg <= request_lower_reg;
      read_row_reg   <= request_row_reg;
    end
  end

  // Put bank (base + slot) in slot order
  wire [ 255:0] read_twice = {bank_rd_data, bank_rd_data};
  wire [ 127:0] read_slots = read_twice[{1'b0, read_low_reg, 3'b000}+:128];

  // Add stage
  reg           add_valid_reg;
  reg  [ 127:0] add_data_reg;
  reg  [  15:0] add_mask_reg;
  reg           add_half_reg;
  reg           add_last_reg;
  reg           add_lower_reg;
  reg  [RW-1:0] add_row_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      add_valid_reg <= 1'b0;
    end else begin
      add_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      add_data_reg  <= read_slots;
      add_mask_reg  <= read_mask_reg;
      add_half_reg  <= read_half_reg;
      add_last_reg  <= read_last_reg;
      add_lower_reg <= read_lower_reg;
      add_row_reg   <= read_row_reg;
    end
  end

  // Sum every copy of a position, saturating only after the shift
  reg        [32*ACC_W-1:0] acc_reg;
  reg        [        31:0] carried_reg;
  reg        [32*ACC_W-1:0] acc_sum;
  reg        [        31:0] carried_sum;
  reg        [       127:0] half_sums;
  reg signed [   ACC_W-1:0] shifted;
  integer                   position;
  reg                       take;
  reg        [         7:0] slot_llr;
  always @(*) begin
    for (position = 0; position < 32; position = position + 1) begin
      slot_llr = add_data_reg[(position%16)*8+:8];
      take = add_valid_reg && add_mask_reg[position%16] && (add_half_reg == (position >= 16));
      acc_sum[position*ACC_W+:ACC_W] = acc_reg[position*ACC_W+:ACC_W] +
                                       (take ? {{(ACC_W - 8) {slot_llr[7]}}, slot_llr} : {ACC_W{1'b0}});
      carried_sum[position] = carried_reg[position] || take;
    end

    // Shift and saturate the half that the read completes
    for (position = 0; position < 16; position = position + 1) begin
      if (add_half_reg) begin
        shifted = $signed(acc_sum[(position+16)*ACC_W+:ACC_W]) >>> scale;
      end else begin
        shifted = $signed(acc_sum[position*ACC_W+:ACC_W]) >>> scale;
      end
      if (shifted > 127) begin
        half_sums[position*8+:8] = 8'sd127;
      end else if (shifted < -127) begin
        half_sums[position*8+:8] = -8'sd127;
      end else begin
        half_sums[position*8+:8] = shifted[7:0];
      end
    end
  end

  wire half_done = add_valid_reg && add_lower_reg;
  wire row_done = add_valid_reg && add_last_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      acc_reg     <= {(32 * ACC_W) {1'b0}};
      carried_reg <= 32'd0;
    end else if (row_done) begin
      acc_reg     <= {(32 * ACC_W) {1'b0}};
      carried_reg <= 32'd0;
    end else if (add_valid_reg) begin
      acc_reg     <= acc_sum;
      carried_reg <= carried_sum;
    end
  end

  // Finished row of 8-bit sums
  reg [ 255:0] sum_data_reg;
  reg [  31:0] sum_carried_reg;
  reg [RW-1:0] sum_row_reg;

  assign sum_take = combine ? (comb_in_valid && comb_in_ready) : sum_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid_reg <= 1'b0;
    end else if (row_done) begin
      sum_valid_reg <= 1'b1;
    end else if (sum_take) begin
      sum_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (half_done) begin
      sum_data_reg[127:0]   <= half_sums;
      sum_carried_reg[15:0] <= carried_sum[15:0];
    end
    if (row_done) begin
      sum_data_reg[255:128]  <= half_sums;
      sum_carried_reg[31:16] <= carried_sum[31:16];
      sum_row_reg            <= add_row_reg;
    end
  end

  // Allow one row between the last lower-half read and the combining hand-off
  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      rows_pending_reg <= 2'd0;
    end else begin
      case ({
        issue && lower_last, sum_take
      })
        2'b10:   rows_pending_reg <= rows_pending_reg + 2'd1;
        2'b01:   rows_pending_reg <= rows_pending_reg - 2'd1;
        default: rows_pending_reg <= rows_pending_reg;
      endcase
    end
  end

  // Keep the flags of the rows inside the combining store
  wire           flag_out_valid;
  wire [RW+31:0] flag_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    2:0] flag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign comb_in_valid  = combine && sum_valid_reg && flag_in_ready;
  assign comb_in_data   = sum_data_reg;
  assign comb_out_ready = flag_out_valid;

  ogc_fifo #(
      .WIDTH(RW + 32),
      .DEPTH(4)
  ) u_flag_fifo (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (comb_in_valid && comb_in_ready),
      .in_ready (flag_in_ready),
      .in_data  ({sum_row_reg, sum_carried_reg}),
      .out_valid(flag_out_valid),
      .out_ready(comb_out_valid && comb_out_ready),
      .out_data (flag_out_data),
      .count    (flag_count)
  );

  // Pick the path of the finished row
  wire final_valid = combine ? (comb_out_valid && comb_out_ready) : sum_valid_reg;
  wire [255:0] final_sums = combine ? comb_out_data : sum_data_reg;
  wire [31:0] final_carried = combine ? flag_out_data[31:0] : sum_carried_reg;
  wire [RW-1:0] final_row = combine ? flag_out_data[RW+31:32] : sum_row_reg;

  // Saturate to the channel width and fill the positions no LLR carries
  reg [`OGC_CHAN_ROW_W-1:0] final_data;
  reg signed [7:0] sum_value;
  always @(*) begin
    for (position = 0; position < 32; position = position + 1) begin
      sum_value = final_sums[position*8+:8];
      if (!final_carried[position]) begin
        final_data[position*6+:6] = shorten_mode ? 6'sd31 : 6'sd0;
      end else if (sum_value > 31) begin
        final_data[position*6+:6] = 6'sd31;
      end else if (sum_value < -31) begin
        final_data[position*6+:6] = -6'sd31;
      end else begin
        final_data[position*6+:6] = sum_value[5:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      chan_wr_en <= 1'b0;
      done       <= 1'b0;
    end else begin
      chan_wr_en <= final_valid;
      done       <= chan_wr_en && (chan_wr_row == row_count[RW-1:0] - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (final_valid) begin
      chan_wr_slot <= slot;
      chan_wr_row  <= final_row;
      chan_wr_data <= final_data;
    end
  end

endmodule
