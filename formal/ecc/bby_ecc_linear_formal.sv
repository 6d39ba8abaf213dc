// Syndrome of a flipped code word against the syndrome of its flips alone
module bby_ecc_linear_formal
  import bby_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [BANK_DATA_W-1:0] data_i,
    input logic [     CODE_W-1:0] mask_i
);

  logic [CODE_W-1:0] code;

  bby_ecc_encode u_encode (
      .data_i(data_i),
      .code_o(code)
  );

  // Word with flips, and the flips on their own
  logic word_valid;
  logic [BANK_DATA_W-1:0] word_data;
  logic word_corrected;
  logic word_uncorrectable;
  logic [CHECK_W-1:0] word_syndrome;
  logic mask_valid;
  logic [BANK_DATA_W-1:0] mask_data;
  logic mask_corrected;
  logic mask_uncorrectable;
  logic [CHECK_W-1:0] mask_syndrome;

  bby_ecc_decode u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (1'b1),
      .code_i         (code ^ mask_i),
      .valid_o        (word_valid),
      .data_o         (word_data),
      .corrected_o    (word_corrected),
      .uncorrectable_o(word_uncorrectable),
      .syndrome_o     (word_syndrome)
  );

  bby_ecc_decode u_decode_mask (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (1'b1),
      .code_i         (mask_i),
      .valid_o        (mask_valid),
      .data_o         (mask_data),
      .corrected_o    (mask_corrected),
      .uncorrectable_o(mask_uncorrectable),
      .syndrome_o     (mask_syndrome)
  );

  // Proved property
  always_comb begin
    p_linear : assert (u_decode.syndrome_d == u_decode_mask.syndrome_d);
  end

endmodule
