// Gray-coded value synchronized into another clock and turned back to binary

`include "bby_assert.svh"

module bby_cdc_gray #(
    parameter int unsigned WIDTH  = 5,
    parameter int unsigned STAGES = 3
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] gray_i,
    output logic [WIDTH-1:0] bin_o
);

  logic [WIDTH-1:0] gray_sync;

  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    bby_sync_bit #(
        .STAGES(STAGES)
    ) u_sync (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .async_i(gray_i[b]),
        .sync_o (gray_sync[b])
    );
  end

  // Each binary bit is the parity of the Gray bits at and above it
  always_comb begin
    for (int b = 0; b < WIDTH; b++) begin
      bin_o[b] = ^(gray_sync >> b);
    end
  end

  // verilog_format: off
  // Assertions, the one-bit rule is checked where each Gray value is made
  `BBY_ASSERT_MESSAGE(a_known_after_reset, !$isunknown(gray_sync),
      "cdc_gray: synchronized value unknown")
  // verilog_format: on

endmodule
