// Intake of the reassembly unit, one descriptor of either port a cycle
//
// A descriptor is taken only while every queue behind it has room for what
// it can produce. A fragment is taken only after a cycle in which nothing was
// taken, so its lookup never runs beside another decision and always sees the
// table as every earlier descriptor left it. Both ports take turns.
`include "bby_assert.svh"

module bby_reassembly_intake
  import bby_pkg::*;
#(
    parameter int unsigned JOIN_DEPTH   = 8,
    parameter int unsigned ALONE_DEPTH  = 4,
    parameter int unsigned OUT_DEPTH    = 4,
    parameter int unsigned LEVEL_W      = 3,
    parameter int unsigned JOIN_COUNT_W = 5
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // From the parsers
    input  logic       [    NUM_PORTS-1:0]              frag_valid_i,
    input  frag_desc_t [    NUM_PORTS-1:0]              frag_i,
    output logic       [    NUM_PORTS-1:0]              frag_ready_o,
    // Room behind
    input  logic       [ JOIN_COUNT_W-1:0]              owed_i,
    input  logic       [      LEVEL_W-1:0]              alone_level_i,
    input  logic       [    NUM_PORTS-1:0][LEVEL_W-1:0] whole_level_i,
    input  logic       [    NUM_PORTS-1:0][LEVEL_W-1:0] done_level_i,
    input  logic                                        pending_fragment_i,
    input  logic       [       PORT_W-1:0]              pending_port_i,
    input  logic       [              1:0]              complete_i,
    input  logic       [              1:0][ PORT_W-1:0] complete_port_i,
    // Descriptor taken
    output logic                                        valid_o,
    output frag_desc_t                                  desc_o,
    output logic       [       PORT_W-1:0]              port_o,
    output logic       [  NUM_STREAMS-1:0]              stream_o,
    output logic       [MAX_FRAGMENTS-1:0]              bit_o,
    output logic       [MAX_FRAGMENTS-1:0]              above_o,
    output logic       [MAX_FRAGMENTS-1:0]              below_o
);

  localparam int unsigned INTAKE_BOUND = 8;

  logic turn_q;
  logic gap_q;
  logic [LEVEL_W:0] owed_limit;
  logic [NUM_PORTS-1:0][LEVEL_W:0] done_ahead;
  logic [NUM_PORTS-1:0] allowed;
  logic [NUM_PORTS-1:0] candidate;
  logic [NUM_PORTS-1:0] grant;
  frag_desc_t taken;

  // A fragment in the decision stage has not yet shown up in any count, so
  // it is taken to owe two joins, a returned chain and a message.
  assign owed_limit = pending_fragment_i ? (LEVEL_W + 1)'(JOIN_DEPTH - 4) :
      (LEVEL_W + 1)'(JOIN_DEPTH - 2);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      done_ahead[p] = (LEVEL_W + 1)'(done_level_i[p]) +
          (LEVEL_W + 1)'(pending_fragment_i && pending_port_i == PORT_W'(p)) +
          (LEVEL_W + 1)'(complete_i[0] && complete_port_i[0] == PORT_W'(p)) +
          (LEVEL_W + 1)'(complete_i[1] && complete_port_i[1] == PORT_W'(p));
      if (frag_i[p].fragment) begin
        allowed[p] = !gap_q && owed_i <= JOIN_COUNT_W'(owed_limit) &&
            (LEVEL_W + 1)'(alone_level_i) + (LEVEL_W + 1)'(pending_fragment_i) <
            (LEVEL_W + 1)'(ALONE_DEPTH) && done_ahead[p] < (LEVEL_W + 1)'(OUT_DEPTH);
      end else begin
        allowed[p] = whole_level_i[p] +
            LEVEL_W'(valid_o && !desc_o.fragment && port_o == PORT_W'(p)) < LEVEL_W'(OUT_DEPTH);
      end
    end
    candidate = frag_valid_i & allowed;
    grant = candidate;
    if (&candidate) begin
      grant = turn_q ? 2'b10 : 2'b01;
    end
  end

  assign frag_ready_o = grant;
  assign taken = grant[1] ? frag_i[1] : frag_i[0];

  // Subsequence decoded for the lookup
  //
  // Each port's subsequence is decoded ahead of the grant, and the lookup
  // checks every slot against these flops. Comparing the raw number there
  // put a fan-out to all 16 slots in front of the compares.
  logic [NUM_PORTS-1:0][MAX_FRAGMENTS-1:0] port_bit;
  logic [NUM_PORTS-1:0][MAX_FRAGMENTS-1:0] port_above;
  logic [NUM_PORTS-1:0][MAX_FRAGMENTS-1:0] port_below;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < MAX_FRAGMENTS; k++) begin
        port_bit[p][k]   = SUBSEQ_W'(k) == frag_i[p].subseq;
        port_above[p][k] = SUBSEQ_W'(k) > frag_i[p].subseq;
        port_below[p][k] = SUBSEQ_W'(k) < frag_i[p].subseq;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      gap_q <= 1'b0;
      valid_o <= 1'b0;
      desc_o <= '0;
      port_o <= '0;
      stream_o <= '0;
      bit_o <= '0;
      above_o <= '0;
      below_o <= '0;
    end else begin
      if (|grant) begin
        turn_q <= grant[0];
      end
      gap_q   <= |grant;
      valid_o <= |grant;
      if (|grant) begin
        desc_o   <= taken;
        port_o   <= grant[1];
        stream_o <= NUM_STREAMS'(1) << taken.msg.stream;
        bit_o    <= port_bit[grant[1]];
        above_o  <= port_above[grant[1]];
        below_o  <= port_below[grant[1]];
      end
    end
  end

  // Assertions
  logic [NUM_PORTS-1:0][3:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        wait_q[p] <= (frag_valid_i[p] && !frag_ready_o[p]) ? wait_q[p] + 1'b1 : '0;
      end
    end
  end

  // verilog_format: off
  `BBY_ASSERT(a_fragment_after_gap, valid_o |-> !(|grant && taken.fragment))

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    `BBY_ASSERT(a_frag_held, frag_valid_i[p] && !frag_ready_o[p] |=> frag_valid_i[p] && $stable(frag_i[p]))

    `BBY_ASSERT(a_intake_bound, wait_q[p] < 4'(INTAKE_BOUND))
  end
  // verilog_format: on

  `BBY_COVER(c_whole_beside_fragment, &frag_valid_i && frag_i[0].fragment != frag_i[1].fragment)

  `BBY_ASSERT(a_stream_decoded, valid_o |-> stream_o == NUM_STREAMS'(1) << desc_o.msg.stream)
  `BBY_ASSERT(
      a_subseq_decoded,
      valid_o |-> bit_o == MAX_FRAGMENTS'(1) << desc_o.subseq && above_o == ~((MAX_FRAGMENTS'(2) << desc_o.subseq) - 1'b1) && below_o == (MAX_FRAGMENTS'(1) << desc_o.subseq) - 1'b1)

endmodule
