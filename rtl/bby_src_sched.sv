// Round-robin block scheduler of the resampler with output buffer credit
//
// Each cycle one stream with a ready block and room for the block's L outputs
// in its output buffer is granted, starting the search after the last granted
// stream. Outstanding outputs count up by L on a grant and down by the
// releases. The room is decided a cycle ahead from the next outstanding count
// and the next cycle's block L, so the grant cycle only masks the requests and
// picks the first one.
`include "bby_assert.svh"

module bby_src_sched
  import bby_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic    [NUM_STREAMS-1:0]              request_i,
    input  ratio_t  [NUM_STREAMS-1:0]              interp_i,
    input  ratio_t  [NUM_STREAMS-1:0]              next_interp_i,
    input  logic    [NUM_STREAMS-1:0]              clear_i,
    input  logic    [NUM_STREAMS-1:0][RATIO_W-1:0] release_i,
    output logic    [NUM_STREAMS-1:0]              grant_o,
    output logic                                   grant_valid_o,
    output stream_t                                grant_stream_o
);

  localparam int unsigned CREDIT_W = $clog2(OBUF_DEPTH + 1);
  localparam int unsigned ROOM_W = CREDIT_W + 1;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [NUM_STREAMS-1:0] streams_t;

  // Room for L more outputs
  function automatic logic fits(credit_t outstanding, ratio_t interp);
    return ROOM_W'(outstanding) + ROOM_W'(interp) <= ROOM_W'(OBUF_DEPTH);
  endfunction

  credit_t [NUM_STREAMS-1:0] outstanding_d, outstanding_q;
  streams_t room_d, room_q;
  streams_t eligible;

  // Arbitration, streams after the last grant first
  assign eligible = request_i & room_q & ~clear_i;

  bby_arbiter #(
      .REQUESTERS(NUM_STREAMS)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .advance_i    (1'b1),
      .grant_o      (grant_o),
      .grant_valid_o(grant_valid_o),
      .grant_index_o(grant_stream_o)
  );

  // Outstanding outputs and room for the next block
  //
  // The room for the next cycle is found for both outcomes of the grant, and
  // the grant only picks one. It is taken with the L of the stream's block in
  // the next cycle, which differs from this cycle's L only in the cycle in
  // which the first input of a block enters.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      credit_t kept;
      credit_t added;
      kept  = outstanding_q[s] - CREDIT_W'(release_i[s]);
      added = kept + CREDIT_W'(interp_i[s]);
      if (grant_o[s]) begin
        outstanding_d[s] = added;
        room_d[s]        = fits(added, next_interp_i[s]);
      end else begin
        outstanding_d[s] = kept;
        room_d[s]        = fits(kept, next_interp_i[s]);
      end
      if (clear_i[s]) begin
        outstanding_d[s] = '0;
        room_d[s]        = fits('0, next_interp_i[s]);
      end
    end
  end

  // An empty output buffer has room for every L
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      room_q        <= '1;
    end else begin
      outstanding_q <= outstanding_d;
      room_q        <= room_d;
    end
  end

  // Assertions
  // verilog_format: off
  `BBY_ASSERT_MESSAGE(a_one_grant, $onehot0(grant_o), "sched: more than one grant in a cycle")

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    `BBY_ASSERT_MESSAGE(a_credit, outstanding_q[s] <= CREDIT_W'(OBUF_DEPTH),
        $sformatf("sched: output buffer credit exceeded on stream %0d", s))

    `BBY_ASSERT_MESSAGE(a_room, room_q[s] == fits(outstanding_q[s], interp_i[s]),
        $sformatf("sched: room of stream %0d does not match its block's L", s))

    `BBY_ASSERT_MESSAGE(a_release_bound,
        !clear_i[s] |-> CREDIT_W'(release_i[s]) <= outstanding_q[s],
        $sformatf("sched: stream %0d released more outputs than it holds", s))

    `BBY_ASSERT_MESSAGE(a_grant_request, grant_o[s] |-> request_i[s],
        $sformatf("sched: grant without a request on stream %0d", s))
  end
`endif

  // A ready block that waits for room in its output buffer
  `BBY_COVER(c_waits_for_room, (request_i & ~room_q & ~clear_i) != '0)
  // verilog_format: on

endmodule
