// Round-robin block scheduler of the resampler with output buffer credit
//
// Each cycle one stream with a ready block and room for L more outputs in its
// output buffer is granted, starting the search after the last granted stream.
// Outstanding outputs count up by L on a grant and down by the releases.
module bby_src_sched
  import bby_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic    [NUM_STREAMS-1:0]              request_i,
    input  ratio_t  [NUM_STREAMS-1:0]              interp_i,
    input  logic    [NUM_STREAMS-1:0]              clear_i,
    input  logic    [NUM_STREAMS-1:0][RATIO_W-1:0] release_i,
    output logic    [NUM_STREAMS-1:0]              grant_o,
    output logic                                   grant_valid_o,
    output stream_t                                grant_stream_o
);

  localparam int unsigned CREDIT_W = $clog2(OBUF_DEPTH + 1);

  logic [NUM_STREAMS-1:0][CREDIT_W-1:0] outstanding_d, outstanding_q;
  logic [NUM_STREAMS-1:0] eligible;
  stream_t pointer_d, pointer_q;

  // Credit check
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      eligible[s] = request_i[s] && !clear_i[s] &&
          ({1'b0, outstanding_q[s]} + (CREDIT_W + 1)'(interp_i[s]) <= (CREDIT_W + 1)'(OBUF_DEPTH));
    end
  end

  // Arbitration
  always_comb begin
    logic    found;
    stream_t candidate;
    found          = 1'b0;
    grant_o        = '0;
    grant_stream_o = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      candidate = pointer_q + stream_t'(k);
      if (!found && eligible[candidate]) begin
        found              = 1'b1;
        grant_o[candidate] = 1'b1;
        grant_stream_o     = candidate;
      end
    end
    grant_valid_o = found;
    pointer_d     = found ? grant_stream_o + stream_t'(1) : pointer_q;
  end

  // Outstanding outputs
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      outstanding_d[s] = outstanding_q[s] - CREDIT_W'(release_i[s]);
      if (grant_o[s]) begin
        outstanding_d[s] = outstanding_d[s] + CREDIT_W'(interp_i[s]);
      end
      if (clear_i[s]) begin
        outstanding_d[s] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      pointer_q     <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      pointer_q     <= pointer_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  property p_one_grant;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        grant_o
    );
  endproperty
  assert property (p_one_grant)
  else $error("sched: more than one grant in a cycle");

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    property p_credit;
      @(posedge clk_i) disable iff (!rst_ni) outstanding_q[s] <= CREDIT_W'(OBUF_DEPTH);
    endproperty
    assert property (p_credit)
    else $error("sched: output buffer credit exceeded on stream %0d", s);

    property p_release_bound;
      @(posedge clk_i) disable iff (!rst_ni) !clear_i[s] |-> CREDIT_W'(release_i[s]) <= outstanding_q[s];
    endproperty
    assert property (p_release_bound)
    else $error("sched: stream %0d released more outputs than it holds", s);

    property p_grant_request;
      @(posedge clk_i) disable iff (!rst_ni) grant_o[s] |-> request_i[s];
    endproperty
    assert property (p_grant_request)
    else $error("sched: grant without a request on stream %0d", s);
  end
`endif

endmodule
