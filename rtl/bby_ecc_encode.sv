// Hsiao SECDED check bits of one bank word

`include "bby_assert.svh"

module bby_ecc_encode
  import bby_pkg::*;
  import bby_ecc_pkg::*;
(
    input  logic [BANK_DATA_W-1:0] data_i,
    output logic [     CODE_W-1:0] code_o
);

  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int r = 0; r < CHECK_W; r++) begin
      check[r] = ^(data_i & ECC_ROWS[r]);
    end
  end

  assign code_o = {check, data_i};

  // verilog_format: off
  // Widths
  `BBY_ASSERT_INIT(a_data_width, BANK_DATA_W == ECC_DATA_W,
      "ecc_encode: bank word and code data widths differ")
  `BBY_ASSERT_INIT(a_check_width, CHECK_W == ECC_CHECK_W && CODE_W == ECC_CODE_W,
      "ecc_encode: check width differs from the code table")
  // verilog_format: on

endmodule
