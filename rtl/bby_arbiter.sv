// Round-robin arbiter with a registered search mask and a one-hot grant
//
// The mask holds the requesters above the last one granted. A request inside
// the mask wins first, lowest index first, and otherwise the lowest request
// wins. The mask moves past the winner only in a cycle with advance_i set, so
// a user that may have to refuse a grant keeps the same order.
`include "bby_assert.svh"

module bby_arbiter #(
    parameter  int unsigned REQUESTERS = 8,
    localparam int unsigned INDEX_W    = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [REQUESTERS-1:0] request_i,
    input  logic                  advance_i,
    output logic [REQUESTERS-1:0] grant_o,
    output logic                  grant_valid_o,
    output logic [   INDEX_W-1:0] grant_index_o
);

  typedef logic [REQUESTERS-1:0] requests_t;

  function automatic requests_t below(int index);
    return requests_t'((1 << index) - 1);
  endfunction

  function automatic requests_t first_one(requests_t bits);
    requests_t first;
    for (int index = 0; index < REQUESTERS; index++) begin
      first[index] = bits[index] && ((bits & below(index)) == '0);
    end
    return first;
  endfunction

  requests_t after_q, after_d;
  requests_t masked;

  // Requesters after the last winner first
  assign masked = request_i & after_q;

  always_comb begin
    grant_o       = (masked != '0) ? first_one(masked) : first_one(request_i);
    grant_valid_o = request_i != '0;
    grant_index_o = '0;
    for (int index = 0; index < REQUESTERS; index++) begin
      if (grant_o[index]) begin
        grant_index_o |= INDEX_W'(index);
      end
    end
  end

  // Mask of the requesters above the winner
  always_comb begin
    after_d = after_q;
    if (advance_i && grant_valid_o) begin
      for (int index = 0; index < REQUESTERS; index++) begin
        after_d[index] = (grant_o & below(index)) != '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '0;
    end else begin
      after_q <= after_d;
    end
  end

  // Assertions
  // verilog_format: off
  `BBY_ASSERT(a_grant_one_hot, $onehot0(grant_o))

  `BBY_ASSERT(a_grant_requested, (grant_o & ~request_i) == '0)

  `BBY_ASSERT(a_work_conserving, |request_i |-> |grant_o)

  // A requester that keeps asking waits for at most every other requester
  // once, counted in cycles that advance the mask
`ifndef SYNTHESIS
  logic [REQUESTERS-1:0][INDEX_W:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int index = 0; index < REQUESTERS; index++) begin
        if (!request_i[index] || (advance_i && grant_o[index])) begin
          passed_q[index] <= '0;
        end else if (advance_i && grant_valid_o) begin
          passed_q[index] <= passed_q[index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < REQUESTERS; index++) begin : g_fair
    `BBY_ASSERT(a_fair, 32'(passed_q[index]) <= REQUESTERS - 1)
  end
`endif

  // verilog_format: on

endmodule
