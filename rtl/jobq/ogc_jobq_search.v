// Search entry store and entry checks

`include "ogc_defines.vh"

module ogc_jobq_search #(
    // Three RNTIs, NRNTI, NENT, FULL and the search flag
    parameter FIELD_W = 3 * 16 + 3 + `OGC_SRCH_ENT_W + 2
) (
    input  wire                       clk,
    // Descriptor beats of the job picked on the first beat. Reserved entry
    // bits are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`OGC_AXI_DATA_W-1:0] beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       beat_first,
    input  wire                       beat_low,
    input  wire                       beat_high,
    input  wire [     `OGC_JOB_W-1:0] beat_id,
    // Word 0 checks, with the first beat
    input  wire                       first_search,
    input  wire [                1:0] first_size_bad,
    input  wire [                1:0] first_size_long,
    // An entry below NENT of this beat fails its checks
    output wire                       entries_bad,
    // Search fields for the dispatch store, written with the last beat
    output wire                       field_wr_en,
    output wire [     `OGC_JOB_W-1:0] field_wr_id,
    output wire [        FIELD_W-1:0] field_wr_data,
    // Entry reads from the sequencer
    input  wire                       srch_rd_en,
    input  wire [     `OGC_JOB_W-1:0] srch_rd_id,
    input  wire [`OGC_SRCH_ENT_W-1:0] srch_rd_ent,
    output wire [    `OGC_SENT_W-1:0] srch_rd_data
);

  localparam LANES = 8;
  localparam SENT_W = `OGC_SENT_W;
  localparam ROW_W = LANES * SENT_W;
  localparam ENT_W = `OGC_SRCH_ENT_W;

  // Word 0 fields, held until the entries arrive
  reg             search_reg;
  reg             full_reg;
  reg [ENT_W-1:0] nent_reg;
  reg [      2:0] nrnti_reg;
  reg [     15:0] rnti1_reg;
  reg [      1:0] size_bad_reg;
  reg [      1:0] size_long_reg;

  always @(posedge clk) begin
    if (beat_first) begin
      search_reg    <= first_search;
      full_reg      <= beat_data[`OGC_D0_FULL];
      nent_reg      <= beat_data[`OGC_D0_NENT];
      nrnti_reg     <= beat_data[`OGC_D0_NRNTI];
      // Take RNTI1 from the high half of word 3
      rnti1_reg     <= beat_data[112+:16];
      size_bad_reg  <= first_size_bad;
      size_long_reg <= first_size_long;
    end
  end

  // Check and pack the eight entries of a beat
  wire [LANES-1:0] lane_used;
  wire [LANES-1:0] lane_alc_over;
  wire [LANES-1:0] lane_cce_over;
  wire [LANES-1:0] lane_size_bad;
  wire [LANES-1:0] lane_size_long;
  wire [ROW_W-1:0] row_data;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // Take the used fields of the 16-bit entry
      wire [6:0] cce = beat_data[16*lane+0+:7];
      wire [2:0] alc = beat_data[16*lane+8+:3];
      wire sel = beat_data[16*lane+12];
      wire [ENT_W-1:0] index = {beat_high, lane[2:0]};
      wire [7:0] cce_end = {1'b0, cce} + (8'd1 << alc);

      assign lane_used[lane] = (index < nent_reg);
      assign lane_alc_over[lane] = (alc > `OGC_SRCH_ALC_MAX);
      assign lane_cce_over[lane] = (cce_end > `OGC_SRCH_CCES);
      assign lane_size_bad[lane] = size_bad_reg[sel];
      assign lane_size_long[lane] = (alc == 3'd0) && size_long_reg[sel];
      assign row_data[lane*SENT_W+:SENT_W] = {sel, alc, cce};
    end
  endgenerate

  wire [LANES-1:0] lane_bad = lane_used &
      (lane_alc_over | lane_cce_over | lane_size_bad | lane_size_long);
  assign entries_bad = search_reg && (|lane_bad);

  // Entry store: entries 0 to 7 in row 2 id, entries 8 to 13 in row 2 id + 1
  wire [ROW_W-1:0] entry_rd_row;

  ogc_ram_1r1w #(
      .DEPTH(2 * `OGC_JOBS),
      .WIDTH(ROW_W)
  ) u_entry_ram (
      .clk    (clk),
      .wr_en  (search_reg && (beat_low || beat_high)),
      .wr_addr({beat_id, beat_high}),
      .wr_data(row_data),
      .rd_en  (srch_rd_en),
      .rd_addr({srch_rd_id, srch_rd_ent[ENT_W-1]}),
      .rd_data(entry_rd_row)
  );

  // Pick the entry out of its row a cycle later
  reg [2:0] lane_reg;

  always @(posedge clk) begin
    if (srch_rd_en) begin
      lane_reg <= srch_rd_ent[2:0];
    end
  end

  assign srch_rd_data = entry_rd_row[lane_reg*SENT_W+:SENT_W];

  // Zero the RNTIs at and above NRNTI, and every field of other opcodes
  wire [ 2:0] nrnti = search_reg ? nrnti_reg : 3'd0;
  wire [15:0] rnti1 = (nrnti >= 3'd2) ? rnti1_reg : 16'd0;
  // Take RNTI2 and RNTI3 from word 15
  wire [15:0] rnti2 = (nrnti >= 3'd3) ? beat_data[96+:16] : 16'd0;
  wire [15:0] rnti3 = (nrnti >= 3'd4) ? beat_data[112+:16] : 16'd0;

  assign field_wr_en = beat_high;
  assign field_wr_id = beat_id;
  assign field_wr_data = {
    rnti3,
    rnti2,
    rnti1,
    nrnti,
    search_reg ? nent_reg : {ENT_W{1'b0}},
    search_reg && full_reg,
    search_reg
  };

endmodule
