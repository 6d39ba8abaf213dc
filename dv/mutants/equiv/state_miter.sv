// Checks the miter of two whole copies of a module for the reset-value proofs

module state_miter (
    input logic clk_i,
    input logic rst_ni
);
  logic trigger;
  logic [1:0] reset_cycles_q = 2'b11;

  // Inputs other than the clock and reset are left open, and the script
  // makes them free in every cycle
  miter u_miter (
      .in_clk_i (clk_i),
      .in_rst_ni(rst_ni),
      .trigger  (trigger)
  );

  always_ff @(posedge clk_i) reset_cycles_q <= {reset_cycles_q[0], 1'b0};

  // Both copies power up alike, apart from the flops left out of the
  // comparison. Reset holds for two cycles, so that the outputs in reset are
  // compared in the second one.
  always_comb begin
    if (reset_cycles_q != '0) assume (!rst_ni);
    if (reset_cycles_q[0]) assume (!trigger);
    else assert (!trigger);
  end
endmodule
