// Radio event pulses carried to the packet clock as Gray running counts
//
// Every event bit keeps a small running count on the radio side, Gray coded,
// that steps by at most one per radio cycle. The packet side follows each
// count one step per cycle and pulses once per step. Because the packet
// clock is the faster one, it never falls behind by more than a step.

`include "bby_assert.svh"

module bby_cdc_event #(
    parameter int unsigned EVENTS  = 32,
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned STAGES  = 3
) (
    input  logic              clk_radio_i,
    input  logic              rst_radio_ni,
    input  logic              radio_clear_i,
    input  logic [EVENTS-1:0] event_i,
    input  logic              clk_pkt_i,
    input  logic              rst_pkt_ni,
    input  logic              pkt_clear_i,
    output logic [EVENTS-1:0] event_o
);

  // Radio counts
  logic [EVENTS-1:0][COUNT_W-1:0] count_d, count_q;
  logic [EVENTS-1:0][COUNT_W-1:0] gray_q;

  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      if (radio_clear_i) begin
        count_d[e] = '0;
      end else begin
        count_d[e] = count_q[e] + COUNT_W'(event_i[e]);
      end
    end
  end

  always_ff @(posedge clk_radio_i or negedge rst_radio_ni) begin
    if (!rst_radio_ni) begin
      count_q <= '0;
      gray_q  <= '0;
    end else begin
      count_q <= count_d;
      for (int e = 0; e < EVENTS; e++) begin
        gray_q[e] <= count_d[e] ^ (count_d[e] >> 1);
      end
    end
  end

  // Packet side followers
  logic [EVENTS-1:0][COUNT_W-1:0] count_sync;
  logic [EVENTS-1:0][COUNT_W-1:0] seen_d, seen_q;
  logic [EVENTS-1:0] step;
  logic [EVENTS-1:0] event_q;

  for (genvar e = 0; e < EVENTS; e++) begin : g_event
    bby_cdc_gray #(
        .WIDTH (COUNT_W),
        .STAGES(STAGES)
    ) u_sync_count (
        .clk_i (clk_pkt_i),
        .rst_ni(rst_pkt_ni),
        .gray_i(gray_q[e]),
        .bin_o (count_sync[e])
    );
  end

  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      step[e] = !pkt_clear_i && (count_sync[e] != seen_q[e]);
      if (pkt_clear_i) begin
        seen_d[e] = '0;
      end else begin
        seen_d[e] = seen_q[e] + COUNT_W'(step[e]);
      end
    end
  end

  always_ff @(posedge clk_pkt_i or negedge rst_pkt_ni) begin
    if (!rst_pkt_ni) begin
      seen_q  <= '0;
      event_q <= '0;
    end else begin
      seen_q  <= seen_d;
      event_q <= step;
    end
  end

  assign event_o = event_q;

  // verilog_format: off
  // Assertions
`ifndef SYNTHESIS
  for (genvar e = 0; e < EVENTS; e++) begin : g_check
    `BBY_ASSERT_MESSAGE(a_radio_step,
        !radio_clear_i |=> count_q[e] - $past(count_q[e]) <= COUNT_W'(1) || $past(radio_clear_i),
        "cdc_event: radio count stepped by more than one", clk_radio_i, rst_radio_ni)

    `BBY_ASSERT_MESSAGE(a_radio_gray_step,
        !radio_clear_i && !$past(radio_clear_i) |-> $countones(gray_q[e] ^ $past(gray_q[e])) <= 1,
        "cdc_event: Gray count moved by more than one bit", clk_radio_i, rst_radio_ni)

    `BBY_ASSERT_MESSAGE(a_pkt_keeps_up, pkt_clear_i || count_sync[e] - seen_q[e] <= COUNT_W'(1),
        "cdc_event: packet side fell more than one step behind", clk_pkt_i, rst_pkt_ni)
  end
`endif
  // verilog_format: on

endmodule
