// Round-robin arbiter of the cell manager
`include "bby_assert.svh"

module bby_cellmgr_rr #(
    parameter int unsigned REQUESTERS = 3,
    localparam int unsigned INDEX_W = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [REQUESTERS-1:0] request_i,
    output logic [REQUESTERS-1:0] grant_o
);

  logic [INDEX_W-1:0] first_q, first_d;
  logic [INDEX_W-1:0] winner;

  // Search from the requester after the last winner, then wrap around
  always_comb begin
    logic found;
    found   = 1'b0;
    grant_o = '0;
    winner  = '0;
    for (int unsigned index = 0; index < REQUESTERS; index++) begin
      if (!found && request_i[index] && index >= 32'(first_q)) begin
        found = 1'b1;
        grant_o[index] = 1'b1;
        winner = INDEX_W'(index);
      end
    end
    for (int unsigned index = 0; index < REQUESTERS; index++) begin
      if (!found && request_i[index]) begin
        found = 1'b1;
        grant_o[index] = 1'b1;
        winner = INDEX_W'(index);
      end
    end
  end

  always_comb begin
    first_d = first_q;
    if (|request_i) begin
      first_d = (32'(winner) == REQUESTERS - 1) ? '0 : winner + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else begin
      first_q <= first_d;
    end
  end

  // Assertions
  `BBY_ASSERT(a_grant_one_hot, $onehot0(grant_o))

  `BBY_ASSERT(a_grant_requested, (grant_o & ~request_i) == '0)

  `BBY_ASSERT(a_work_conserving, |request_i |-> |grant_o)

endmodule
