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

  logic [11:0] expected [0:TOTAL-1];
  logic [5:0]   rank_row;
  logic [159:0] rank_data;
  int          errors = 0;
  int          compared = 0;

  ogc_froz_rel_rom dut (
      .rank_row (rank_row),
      .rank_data(rank_data)
  );

  // Read the rank of one polar index from the ROM
  task automatic rom_rank(input int index, output int rank);
    rank_row = index[9:4];
    #1;
    rank = int'(rank_data[10*index[3:0]+:10]);
  endtask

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

    // Reliability sequence: the entry of rank r has rank r in the ROM
    for (int rank = 0; rank < 1024; rank++) begin
      int rom_value;
      rom_rank(int'(expected[SEQ_BASE+rank]), rom_value);
      compare("reliability sequence", rank, rom_value, rank);
    end
    $display("[tb_froz_tables] reliability sequence: %0d entries compared", compared);

    // Reliability rank by polar index
    for (int index = 0; index < 1024; index++) begin
      int rom_value;
      rom_rank(index, rom_value);
      compare("rank", index, rom_value, int'(expected[RANK_BASE+index]));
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
