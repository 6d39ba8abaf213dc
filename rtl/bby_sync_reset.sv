// Reset synchronizer, asserts asynchronously and releases on the clock
`include "bby_assert.svh"

module bby_sync_reset #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = stage_q[STAGES-1];

  `BBY_ASSERT_INIT(a_two_stages, STAGES >= 2, "bby_sync_reset needs at least two stages")

endmodule
