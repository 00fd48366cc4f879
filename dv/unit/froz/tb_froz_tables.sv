// ROM table testbench

`include "ogc_defines.vh"

module tb_froz_tables;

  localparam SEQ_BASE = 0;
  localparam RANK_BASE = 1024;
  localparam SBI_BASE = 2048;
  localparam SBI_INV_BASE = 2080;
  localparam ILV_BASE = 2112;
  localparam TOTAL = 2276;

`include "froz/ogc_sbi_table.vh"
`include "froz/ogc_ilv_table.vh"

  logic [11:0]  expected [0:TOTAL-1];
  logic [5:0]   seq_row;
  logic [159:0] seq_data;
  logic [5:0]   rank_row;
  logic [159:0] rank_data;
  int           errors = 0;
  int           compared = 0;

  ogc_froz_rel_rom dut (
      .seq_row  (seq_row),
      .seq_data (seq_data),
      .rank_row (rank_row),
      .rank_data(rank_data)
  );

  task automatic compare(string table_name, int index, int value, int reference);
    compared++;
    if (value != reference) begin
      errors++;
      $display("ERROR %s entry %0d: ROM %0d, py3gpp %0d", table_name, index, value, reference);
    end
  endtask

  initial begin
    expected[TOTAL-1] = 12'hfff;
    $readmemh("build/frozenc/tables.hex", expected);
    if (expected[TOTAL-1] === 12'hfff || $isunknown(expected[TOTAL-1])) begin
      $display("FAIL tb_froz_tables: reference file incomplete");
      $finish;
    end

    // Reliability sequence by rank
    for (int row = 0; row < 64; row++) begin
      seq_row = row[5:0];
      #1;
      for (int lane = 0; lane < 16; lane++) begin
        compare("reliability", 16 * row + lane, int'(seq_data[10*lane+:10]),
                int'(expected[SEQ_BASE+16*row+lane]));
      end
    end
    $display("[tb_froz_tables] reliability sequence: %0d entries compared", compared);

    // Reliability rank by polar index
    for (int row = 0; row < 64; row++) begin
      rank_row = row[5:0];
      #1;
      for (int lane = 0; lane < 16; lane++) begin
        compare("rank", 16 * row + lane, int'(rank_data[10*lane+:10]),
                int'(expected[RANK_BASE+16*row+lane]));
      end
    end
    $display("[tb_froz_tables] reliability rank: %0d entries compared", compared);

    // Sub-block interleaver and its inverse
    for (int index = 0; index < 32; index++) begin
      compare("sub-block pattern", index, int'(ogc_sbi_pattern(index[4:0])),
              int'(expected[SBI_BASE+index]));
      compare("sub-block inverse", index, int'(ogc_sbi_inverse(index[4:0])),
              int'(expected[SBI_INV_BASE+index]));
    end
    $display("[tb_froz_tables] sub-block interleaver: %0d entries compared", compared);

    // Input interleaver
    for (int index = 0; index < 164; index++) begin
      compare("input interleaver", index, int'(ogc_ilv_pattern(index[7:0])),
              int'(expected[ILV_BASE+index]));
    end
    $display("[tb_froz_tables] input interleaver: %0d entries compared", compared);

    if (errors == 0 && compared == TOTAL) begin
      $display("PASS tb_froz_tables: %0d entries equal to py3gpp", compared);
    end else begin
      $display("FAIL tb_froz_tables: %0d mismatches in %0d entries", errors, compared);
    end
    $finish;
  end

endmodule
