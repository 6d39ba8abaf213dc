// Playout's decide requests to reorder
//
// A stream waits here with its ready count once its gate has passed, or with
// the stop flag once it is flushing, and an arbiter sends the waiting streams
// round-robin through one request register. The register is loaded only when
// empty, which keeps reorder's ready out of its enables at the cost of one
// idle cycle per decide.

`include "bby_assert.svh"

module bby_playout_decide
  import bby_pkg::*;
#(
    parameter int unsigned RUN_W = $clog2(ZERO_RUN_MAX) + 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  frame_t      [NUM_STREAMS-1:0] cursor_frame_i,
    input  index_t      [NUM_STREAMS-1:0] cursor_index_i,
    input  logic                          flush_i,
    input  stream_t                       flush_stream_i,
    input  logic                          ready_i,
    input  stream_t                       ready_stream_i,
    input  logic        [      RUN_W-1:0] ready_count_i,
    output logic        [NUM_STREAMS-1:0] pending_o,
    output logic                          dec_valid_o,
    output decide_req_t                   dec_o,
    input  logic                          dec_ready_i
);

  logic [NUM_STREAMS-1:0] pending_d, pending_q;
  logic [NUM_STREAMS-1:0] stopping_d, stopping_q;
  logic [NUM_STREAMS-1:0][RUN_W-1:0] count_d, count_q;

  // A flush decide skips the gate and waits one cycle to be queued
  logic flush_q;
  stream_t flush_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q        <= 1'b0;
      flush_stream_q <= '0;
    end else begin
      flush_q        <= flush_i;
      flush_stream_q <= flush_stream_i;
    end
  end

  // Send arbiter
  //
  // The mask moves on only when the request register takes the grant, and the
  // one-hot grant selects the request fields by AND-OR.
  logic [NUM_STREAMS-1:0] send_grant;
  logic send_valid;
  logic send_load;
  stream_t send_stream;
  decide_req_t send_fields;

  bby_arbiter #(
      .REQUESTERS(NUM_STREAMS)
  ) u_send_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pending_q),
      .advance_i    (send_load),
      .grant_o      (send_grant),
      .grant_valid_o(send_valid),
      .grant_index_o(send_stream)
  );

  always_comb begin
    send_fields = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (send_grant[s]) begin
        send_fields.frame |= cursor_frame_i[s];
        send_fields.index |= cursor_index_i[s];
        send_fields.ready_count |= INDEX_W'(count_q[s]);
        send_fields.stopping |= stopping_q[s];
      end
    end
    send_fields.stream = send_stream;
  end

  // Request register
  logic dec_valid_q;
  decide_req_t dec_q;

  assign send_load = send_valid && !dec_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_q       <= '0;
    end else begin
      if (send_load) begin
        dec_valid_q <= 1'b1;
        dec_q       <= send_fields;
      end else if (dec_ready_i) begin
        dec_valid_q <= 1'b0;
      end
    end
  end

  assign dec_valid_o = dec_valid_q;
  assign dec_o       = dec_q;

  // Waiting streams
  always_comb begin
    pending_d  = pending_q;
    stopping_d = stopping_q;
    count_d    = count_q;

    if (flush_q) begin
      pending_d[flush_stream_q]  = 1'b1;
      stopping_d[flush_stream_q] = 1'b1;
      count_d[flush_stream_q]    = RUN_W'(1);
    end
    if (ready_i) begin
      pending_d[ready_stream_i]  = 1'b1;
      stopping_d[ready_stream_i] = 1'b0;
      count_d[ready_stream_i]    = ready_count_i;
    end

    if (send_load) begin
      pending_d &= ~send_grant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      stopping_q <= '0;
      count_q    <= '0;
    end else begin
      pending_q  <= pending_d;
      stopping_q <= stopping_d;
      count_q    <= count_d;
    end
  end

  assign pending_o = pending_q;

  // Assertions
  // verilog_format: off
  `BBY_ASSERT(a_one_wait, flush_q |-> !pending_q[flush_stream_q])
  `BBY_ASSERT(a_one_wait_gate, ready_i |-> !pending_q[ready_stream_i])
  `BBY_ASSERT(a_flush_or_gate, !(flush_q && ready_i && flush_stream_q == ready_stream_i))
  `BBY_ASSERT(a_ready_count,
      dec_valid_o |-> dec_o.ready_count != '0 && dec_o.ready_count <= INDEX_W'(ZERO_RUN_MAX))
  `BBY_ASSERT(a_dec_stable, dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable(dec_o))
  `BBY_ASSERT(a_known, !$isunknown(dec_valid_o))
  // verilog_format: on

endmodule
