// Skip requests and buffer credit of one stream
//
// The resampler sends a notice on every grant of a block or a skip, and we
// count those outputs until they reach the buffer. Around a switch every
// notice and every landing counts the L of its own block. A skip is asked for
// while the debt exceeds the buffer fill plus the outputs in flight, less the
// strobes due before a newly granted block could land. Head moves go back to
// the resampler's scheduler as released buffer credit.

`include "bby_assert.svh"

module bby_align_credit
  import bby_pkg::*;
#(
    // Cycles from a grant notice to its block or skip at the buffer
    parameter  int unsigned GRANT_LATENCY = SRC_LATENCY + ALIGN_GAIN_LATENCY,
    parameter  int unsigned DEBT_W        = 12,
    localparam int unsigned PTR_W         = $clog2(OBUF_DEPTH) + 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                active_i,
    input  logic                state_change_i,
    // Ratios of the cadence in force, the next block and both configurations
    input  rate_e               cadence_rate_i,
    input  ratio_t              cadence_interp_i,
    input  ratio_t              cadence_decim_i,
    input  ratio_t              interp_i,
    input  ratio_t              shadow_interp_i,
    input  ratio_t              switch_interp_i,
    // Buffer state
    input  logic                flushing_i,
    input  logic   [DEBT_W-1:0] debt_i,
    input  logic   [ PTR_W-1:0] fill_i,
    input  logic   [ PTR_W-1:0] head_i,
    // Resampler
    input  logic                starve_i,
    input  logic                notice_i,
    input  logic                notice_switched_i,
    input  logic                skip_issue_i,
    input  logic                arrive_i,
    input  ratio_t              arrive_count_i,
    output logic                skip_req_o,
    output logic                skip_short_o,
    output ratio_t              release_o
);

  localparam int unsigned INFLIGHT_W = 8;
  localparam int unsigned DUE_W = 6;
  localparam int unsigned RATES = 4;
  localparam int unsigned RATIO_INDEX_W = $clog2(RATIO_MAX);
  localparam int unsigned DUE_ENTRIES = RATES * RATIO_MAX * RATIO_MAX;
  localparam int unsigned MARGIN_W = DEBT_W + 2;
  localparam int unsigned OWED_W = 7;
  localparam int unsigned RELEASE_MAX = (1 << RATIO_W) - 1;

  // Strobes due within the grant latency, ceil(latency x L / (M x cps)), for
  // every rate code, L and M. The table is a constant, so no divider is built.
  function automatic logic [DUE_ENTRIES*DUE_W-1:0] due_table();
    logic [DUE_ENTRIES*DUE_W-1:0] table_bits;
    table_bits = '0;
    for (int rate = 0; rate < RATES; rate++) begin
      for (int interp = 1; interp <= RATIO_MAX; interp++) begin
        for (int decim = 1; decim <= RATIO_MAX; decim++) begin
          int cadence;
          int index;
          cadence = decim << rate_shift(rate_e'(rate));
          index = (rate * RATIO_MAX + interp - 1) * RATIO_MAX + decim - 1;
          table_bits[index*DUE_W+:DUE_W] = DUE_W'((GRANT_LATENCY * interp + cadence - 1) / cadence);
        end
      end
    end
    return table_bits;
  endfunction

  localparam logic [DUE_ENTRIES*DUE_W-1:0] DUE_TABLE = due_table();

  logic [DUE_W-1:0] due_d, due_q;
  logic [INFLIGHT_W-1:0] inflight_d, inflight_q;
  logic skip_req_d, skip_req_q;
  logic skip_short_d, skip_short_q;
  logic starved_d, starved_q;
  logic skipped_d, skipped_q;
  logic [PTR_W-1:0] head_last_q;
  logic [OWED_W-1:0] owed_d, owed_q;
  ratio_t release_d, release_q;

  // Due strobes of the cadence in force
  always_comb begin
    logic [$clog2(DUE_ENTRIES)-1:0] index;
    index = {
        cadence_rate_i,
        RATIO_INDEX_W'(cadence_interp_i - ratio_t'(1)),
        RATIO_INDEX_W'(cadence_decim_i - ratio_t'(1))
    };
    due_d = DUE_TABLE[index*DUE_W+:DUE_W];
  end

  // Outputs in flight. The notice's configuration bit only selects between
  // two sums, which keeps it off the adders.
  always_comb begin
    logic [INFLIGHT_W-1:0] landed;
    landed = inflight_q - (arrive_i ? INFLIGHT_W'(arrive_count_i) : '0);
    if (!notice_i) begin
      inflight_d = landed;
    end else if (notice_switched_i) begin
      inflight_d = landed + INFLIGHT_W'(switch_interp_i);
    end else begin
      inflight_d = landed + INFLIGHT_W'(shadow_interp_i);
    end
    if (!active_i) begin
      inflight_d = '0;
    end
  end

  // Skip requests
  //
  // The margin comes from registers alone, and this cycle's notice only
  // picks the threshold. A strobe that found the buffer empty keeps a skip
  // asked for, because a block that lands one strobe late pays its own zero
  // and leaves no debt in a register. A skip for less than a block of debt
  // must be followed by a granted block before the next one. In a flush
  // only whole blocks of debt count, since the buffer is dropped anyway.
  //
  // A request is marked short when the margin is below L, or when only a
  // starved strobe holds it. The resampler takes a short skip only on a full
  // engine, because elsewhere a short wait pays the debt by dropping. Here L
  // is that of the next block, which a switch changes at the flagged grant.
  // A notice adds its own L to the cover, and both of its possible values are
  // compared before the notice's configuration bit picks one.
  always_comb begin
    logic signed [MARGIN_W-1:0] margin;
    logic short;
    logic whole;
    logic near;
    logic [1:0] notice_short;
    logic [1:0] notice_near;
    margin = $signed(MARGIN_W'(debt_i)) + $signed(MARGIN_W'(due_q)) - $signed(MARGIN_W'(fill_i)) -
        $signed(MARGIN_W'(inflight_q));
    notice_short[0] = margin > $signed(MARGIN_W'(shadow_interp_i));
    notice_short[1] = margin > $signed(MARGIN_W'(switch_interp_i));
    notice_near[0] = margin < $signed(MARGIN_W'(shadow_interp_i) + MARGIN_W'(interp_i));
    notice_near[1] = margin < $signed(MARGIN_W'(switch_interp_i) + MARGIN_W'(interp_i));
    if (notice_i) begin
      short = notice_short[notice_switched_i] && (debt_i != '0);
      near  = notice_near[notice_switched_i];
    end else begin
      short = (margin > 0) && (debt_i != '0);
      near  = margin < $signed(MARGIN_W'(interp_i));
    end
    whole = short && (debt_i >= DEBT_W'(interp_i));

    starved_d = starve_i ||
        (starved_q && !skip_issue_i && (margin > -$signed(MARGIN_W'({interp_i, 1'b0}))));
    skipped_d = (skipped_q || skip_issue_i) && !(notice_i && !skip_issue_i);
    if (flushing_i) begin
      skip_req_d   = (debt_i >= DEBT_W'(interp_i));
      skip_short_d = 1'b0;
    end else begin
      skip_req_d   = whole || ((short || starved_q) && !skipped_d);
      skip_short_d = !short || near;
    end
    if (!active_i || state_change_i) begin
      skip_req_d = 1'b0;
      starved_d  = 1'b0;
      skipped_d  = 1'b0;
    end
  end

  // Credit back to the resampler, at most RELEASE_MAX per cycle. It is taken
  // from the head one cycle late to keep the head logic off this path.
  always_comb begin
    logic [OWED_W-1:0] owed_all;
    logic [ PTR_W-1:0] advance;
    advance  = head_i - head_last_q;
    owed_all = owed_q + OWED_W'(advance);
    if (!active_i) begin
      owed_all = '0;
    end
    release_d = (owed_all > OWED_W'(RELEASE_MAX)) ? ratio_t'(RELEASE_MAX) : ratio_t'(owed_all);
    owed_d = owed_all - OWED_W'(release_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q        <= '0;
      inflight_q   <= '0;
      skip_req_q   <= 1'b0;
      skip_short_q <= 1'b0;
      starved_q    <= 1'b0;
      skipped_q    <= 1'b0;
      head_last_q  <= '0;
      owed_q       <= '0;
      release_q    <= '0;
    end else begin
      due_q        <= due_d;
      inflight_q   <= inflight_d;
      skip_req_q   <= skip_req_d;
      skip_short_q <= skip_short_d && skip_req_d;
      starved_q    <= starved_d;
      skipped_q    <= skipped_d;
      head_last_q  <= head_i;
      owed_q       <= owed_d;
      release_q    <= release_d;
    end
  end

  assign skip_req_o = skip_req_q;
  assign skip_short_o = skip_short_q;
  assign release_o = release_q;

  // Notices of the last grant latency, for the checks
`ifndef SYNTHESIS
  logic [GRANT_LATENCY-1:0] notice_history;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_history <= '0;
    end else begin
      notice_history <= {notice_history[GRANT_LATENCY-2:0], notice_i};
    end
  end
`endif

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_inflight_underflow,
      arrive_i && active_i |-> inflight_q >= INFLIGHT_W'(arrive_count_i),
      "align_credit: block or skip arrived that was never granted")

  `BBY_ASSERT_MESSAGE(a_inflight_bound,
      inflight_q <= INFLIGHT_W'(GRANT_LATENCY) * INFLIGHT_W'(
          (shadow_interp_i > switch_interp_i) ? shadow_interp_i : switch_interp_i),
      "align_credit: more outputs in flight than the grant latency allows")

  `BBY_ASSERT_MESSAGE(a_arrival_latency, arrive_i && active_i |-> notice_history[GRANT_LATENCY-1],
      "align_credit: arrival without a notice one grant latency earlier")

  `BBY_ASSERT_MESSAGE(a_owed_bound, owed_q <= OWED_W'(OBUF_DEPTH),
      "align_credit: more credit owed than the buffer holds")

  `BBY_ASSERT_MESSAGE(a_short_with_request, skip_short_q |-> skip_req_q,
      "align_credit: short skip marked without a request")

  `BBY_COVER(c_short_skip_request, skip_req_q && skip_short_q)
  `BBY_COVER(c_whole_skip_request, skip_req_q && !skip_short_q && !flushing_i)
  `BBY_COVER(c_skip_for_small_debt, skip_req_q && !flushing_i && (debt_i < DEBT_W'(interp_i)))
  `BBY_COVER(c_notice_covers_debt, notice_i && !flushing_i && (debt_i != '0) && !skip_req_d)
  // verilog_format: on

endmodule
