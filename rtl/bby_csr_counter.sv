// Wrapping 48-bit event counter with the carry between its halves registered
//
// The upper half takes the carry of the lower half one cycle late, so the
// value at any cycle is {high + carry, low}. Readers apply the carry.
`include "bby_assert.svh"

module bby_csr_counter
  import bby_pkg::*;
#(
    parameter int unsigned AMOUNT_W = 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   add_i,
    input  logic [   AMOUNT_W-1:0] amount_i,
    output logic [COUNTER_W/2-1:0] low_o,
    output logic [COUNTER_W/2-1:0] high_o,
    output logic                   carry_o
);

  localparam int unsigned HALF_W = COUNTER_W / 2;
  localparam int unsigned QUARTER_W = HALF_W / 2;

  logic [HALF_W-1:0] low_q;
  logic [HALF_W-1:0] high_q;
  logic carry_q;
  logic [HALF_W:0] low_sum;

  // The lower half is added as two quarters with a carry select between
  // them, because synthesis builds the sum as one ripple chain that does not
  // fit the packet clock.
  logic [HALF_W-1:0] amount;
  logic [QUARTER_W:0] lower_sum;
  logic [QUARTER_W:0] upper_sum;
  logic [QUARTER_W:0] upper_sum_carry;

  assign amount = HALF_W'(amount_i);
  assign lower_sum = {1'b0, low_q[QUARTER_W-1:0]} + {1'b0, amount[QUARTER_W-1:0]};
  assign upper_sum = {1'b0, low_q[HALF_W-1:QUARTER_W]} + {1'b0, amount[HALF_W-1:QUARTER_W]};
  assign upper_sum_carry = {1'b0, low_q[HALF_W-1:QUARTER_W]}
      + {1'b0, amount[HALF_W-1:QUARTER_W]} + (QUARTER_W + 1)'(1);
  assign low_sum = {lower_sum[QUARTER_W] ? upper_sum_carry : upper_sum, lower_sum[QUARTER_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      if (add_i) begin
        low_q <= low_sum[HALF_W-1:0];
      end
      carry_q <= add_i & low_sum[HALF_W];
      high_q  <= high_q + HALF_W'(carry_q);
    end
  end

  assign low_o   = low_q;
  assign high_o  = high_q;
  assign carry_o = carry_q;

  // verilog_format: off
  `BBY_ASSERT_INIT(a_amount_fits, AMOUNT_W <= HALF_W, "bby_csr_counter amount wider than a half")

  `BBY_ASSERT(a_add_known, !$isunknown(add_i))
  `BBY_ASSERT(a_carry_spent, carry_q |=> high_q == $past(high_q) + HALF_W'(1))
  // verilog_format: on

endmodule
