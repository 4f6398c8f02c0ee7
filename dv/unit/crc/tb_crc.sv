// =============================================================================
// tb_crc.sv : CRC-16 function against a table-driven reference
// =============================================================================

module tb_crc;
  import lps_pkg::*;

  import "DPI-C" function int crc_ref_word(input longint word);
  import "DPI-C" function int crc_ref_check();

  localparam int unsigned RANDOM_WORDS = 20000;

  // worked examples of the specification, CRC included
  localparam logic [WORD_W-1:0] EXAMPLES[7] = '{
    64'h2A857FC0F400D3F4,
    64'h6400000004018B4C,
    64'hFF40003FFC04B47B,
    64'h2A4540000000E1B9,
    64'h6480000000007579,
    64'h0000000000000E10,
    64'h817FE00000006305
  };

  int passed = 0;
  int failed = 0;

  task automatic check(input string what, input logic [15:0] seen, input logic [15:0] expected);
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      $display("crc: FAIL %s expected %04h seen %04h", what, expected, seen);
    end
  endtask

  initial begin
    logic [WORD_W-1:0] word;

    // reference self-check
    check("reference check value", 16'(crc_ref_check()), 16'h29B1);

    // worked examples
    foreach (EXAMPLES[i]) begin
      check($sformatf("example %016h", EXAMPLES[i]), lps_crc16(EXAMPLES[i][WORD_W-1:CRC_W]),
            EXAMPLES[i][CRC_W-1:0]);
      check($sformatf("seal %016h", EXAMPLES[i]), lps_seal(EXAMPLES[i][WORD_W-1:CRC_W])
            [CRC_W-1:0], EXAMPLES[i][CRC_W-1:0]);
    end

    // random words, single-bit errors detected
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      word = {$urandom(), $urandom()};
      check($sformatf("random %016h", word), lps_crc16(word[WORD_W-1:CRC_W]),
            16'(crc_ref_word(word)));
      if (lps_crc16(word[WORD_W-1:CRC_W]) ==
          lps_crc16(word[WORD_W-1:CRC_W] ^ (48'd1 << (n % 48)))) begin
        failed++;
        $display("crc: FAIL single-bit error undetected in %016h bit %0d", word, n % 48 + 16);
      end
    end

    $display("crc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "crc: failures");
    $finish;
  end

endmodule
