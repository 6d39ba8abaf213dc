// Hsiao SECDED decoder for one bank word, two registered stages
//
// The first stage recomputes the check bits from the stored data and registers
// the syndrome with the code word. The second stage compares the syndrome with
// every data column and every unit column, inverts the data bit that matches,
// and flags the word corrected (matched) or uncorrectable (nonzero, no match).
// A flipped check bit leaves the data as stored but still counts as corrected.

`include "bby_assert.svh"

module bby_ecc_decode
  import bby_pkg::*;
  import bby_ecc_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic [     CODE_W-1:0] code_i,
    output logic                   valid_o,
    output logic [BANK_DATA_W-1:0] data_o,
    output logic                   corrected_o,
    output logic                   uncorrectable_o,
    output logic [    CHECK_W-1:0] syndrome_o
);

  // Syndrome stage
  logic [BANK_DATA_W-1:0] stored_data;
  logic [CHECK_W-1:0] stored_check;
  logic [CHECK_W-1:0] syndrome_d;

  assign stored_data  = code_i[BANK_DATA_W-1:0];
  assign stored_check = code_i[CODE_W-1:BANK_DATA_W];

  always_comb begin
    for (int r = 0; r < CHECK_W; r++) begin
      syndrome_d[r] = stored_check[r] ^ (^(stored_data & ECC_ROWS[r]));
    end
  end

  logic                   syndrome_valid_q;
  logic [BANK_DATA_W-1:0] syndrome_data_q;
  logic [    CHECK_W-1:0] syndrome_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_valid_q <= 1'b0;
    end else begin
      syndrome_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    syndrome_data_q <= stored_data;
    syndrome_q <= syndrome_d;
  end

  // Correction stage
  logic [BANK_DATA_W-1:0] data_flip;
  logic [    CHECK_W-1:0] check_flip;
  logic                   syndrome_nonzero;
  logic                   syndrome_matched;

  always_comb begin
    for (int i = 0; i < BANK_DATA_W; i++) begin
      data_flip[i] = syndrome_q == ECC_COLUMNS[i];
    end
    for (int r = 0; r < CHECK_W; r++) begin
      check_flip[r] = syndrome_q == CHECK_W'(1) << r;
    end
  end

  assign syndrome_nonzero = |syndrome_q;
  assign syndrome_matched = |data_flip || |check_flip;

  logic                   valid_q;
  logic [BANK_DATA_W-1:0] data_q;
  logic                   corrected_q;
  logic                   uncorrectable_q;
  logic [    CHECK_W-1:0] syndrome_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= syndrome_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= syndrome_data_q ^ data_flip;
    corrected_q <= syndrome_nonzero && syndrome_matched;
    uncorrectable_q <= syndrome_nonzero && !syndrome_matched;
    syndrome_out_q <= syndrome_q;
  end

  assign valid_o = valid_q;
  assign data_o = data_q;
  assign corrected_o = corrected_q;
  assign uncorrectable_o = uncorrectable_q;
  assign syndrome_o = syndrome_out_q;

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_INIT(a_data_width, BANK_DATA_W == ECC_DATA_W,
      "ecc_decode: bank word and code data widths differ")
  `BBY_ASSERT_INIT(a_check_width, CHECK_W == ECC_CHECK_W && CODE_W == ECC_CODE_W,
      "ecc_decode: check width differs from the code table")
  `BBY_ASSERT_MESSAGE(a_flags_exclusive, valid_o |-> !(corrected_o && uncorrectable_o),
      "ecc_decode: word both corrected and uncorrectable")
  `BBY_ASSERT_MESSAGE(a_flags_follow_syndrome,
      valid_o |-> ((corrected_o || uncorrectable_o) == (syndrome_o != '0)),
      "ecc_decode: outcome flags disagree with the syndrome")
  `BBY_ASSERT_MESSAGE(a_one_column_matched,
      syndrome_valid_q |-> $onehot0({data_flip, check_flip}),
      "ecc_decode: syndrome matched more than one column")
  `BBY_ASSERT_MESSAGE(a_valid_known, !$isunknown(valid_o),
      "ecc_decode: valid unknown after reset")
  // verilog_format: on

endmodule
