// Output buffer and alignment of one stream
//
// Finished samples wait in a buffer, and the sample K after every tagged one
// is marked as output 0 of a frame. A frame whose first strobe finds its mark
// further on in the buffer sends it and drops the entries before it, and one
// that finds no mark flushes to the next one. Every zero sent in place of a
// missing sample becomes debt, paid by dropping buffered samples or by
// resampler skips. Each strobe is decided from registered state alone. Owed
// samples are dropped in the cycle they become available, so a strobe only
// reads the head entry, and the flush search runs a cycle ahead of its use
// on entry ranges decoded from the next head and tail.
// Across a hitless switch every skip pays with the L of its own block.

`include "bby_assert.svh"

module bby_align_stream
  import bby_pkg::*;
#(
    parameter int unsigned CLEAR_CYCLES  = 16,
    parameter int unsigned GRANT_LATENCY = SRC_LATENCY + ALIGN_GAIN_LATENCY
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    // Control
    input  stream_cfg_t                  cfg_i,
    input  logic                         run_i,
    output logic                         run_ack_o,
    output stream_cfg_t                  shadow_cfg_o,
    output logic                         active_o,
    output logic                         window_start_o,
    output logic                         src_run_o,
    output logic                         src_clear_o,
    output logic                         fifo_flush_o,
    // Hitless switch, and the L of blocks and skips
    input  switch_cfg_t                  switch_cfg_i,
    input  logic                         switch_window_i,
    input  logic                         switch_take_i,
    input  rate_e                        cadence_rate_i,
    input  ratio_t                       cadence_interp_i,
    input  ratio_t                       cadence_decim_i,
    input  ratio_t                       block_interp_i,
    input  ratio_t                       skip_interp_i,
    input  ratio_t                       upcoming_interp_i,
    // Time base
    input  logic                         frame_start_i,
    input  frame_t                       frame_i,
    input  period_t                      period_i,
    // Finished block and skips, in resampler order
    input  logic                         block_valid_i,
    input  ratio_t                       block_count_i,
    input  logic                         block_tag_i,
    input  sample_t      [RATIO_MAX-1:0] block_i_i,
    input  sample_t      [RATIO_MAX-1:0] block_q_i,
    input  logic         [RATIO_MAX-1:0] block_saturated_i,
    input  logic                         skip_i,
    // Grants of blocks and skips as the resampler makes them
    input  logic                         skip_issue_i,
    input  logic                         grant_notice_i,
    input  logic                         grant_switched_i,
    output logic                         skip_req_o,
    output logic                         skip_short_o,
    output ratio_t                       release_o,
    // Up-converter
    output logic                         valid_o,
    output sample_t                      i_o,
    output sample_t                      q_o,
    output radio_event_t                 event_o
);

  localparam int unsigned ADDR_W = $clog2(OBUF_DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  // Debt saturates at 4,095 samples, and a longer loss realigns at the next frame
  localparam int unsigned DEBT_W = 12;
  localparam logic [DEBT_W-1:0] DEBT_MAX = '1;
  localparam int unsigned PAY_W = PTR_W + 1;
  localparam int unsigned GAP_W = 6;
  localparam int unsigned LOW_W = 3;
  localparam int unsigned HIGH_W = ADDR_W - LOW_W;

  // Control and cadence
  stream_cfg_t shadow;
  logic active;
  logic capture;
  logic arm_missed;
  logic state_change;
  logic strobe;
  logic window_start;
  logic early;
  logic late;

  bby_align_cadence #(
      .CLEAR_CYCLES(CLEAR_CYCLES)
  ) u_cadence (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .cfg_i          (cfg_i),
      .run_i          (run_i),
      .run_ack_o      (run_ack_o),
      .shadow_cfg_o   (shadow),
      .fifo_flush_o   (fifo_flush_o),
      .active_o       (active),
      .capture_o      (capture),
      .arm_missed_o   (arm_missed),
      .state_change_o (state_change),
      .switch_cfg_i   (switch_cfg_i),
      .switch_window_i(switch_window_i),
      .switch_take_i  (switch_take_i),
      .frame_start_i  (frame_start_i),
      .frame_i        (frame_i),
      .period_i       (period_i),
      .strobe_o       (strobe),
      .window_start_o (window_start),
      .early_o        (early),
      .late_o         (late)
  );

  // Buffer state
  sample_t [OBUF_DEPTH-1:0] entry_i_q;
  sample_t [OBUF_DEPTH-1:0] entry_q_q;
  logic [OBUF_DEPTH-1:0] entry_mark_q;
  logic [OBUF_DEPTH-1:0] entry_sat_q;
  logic [OBUF_DEPTH-1:0][GAP_W-1:0] entry_gap_q;
  logic [GAP_W-1:0] gap_d, gap_q;
  logic [GAP_W-1:0] gap_now;
  logic [GAP_W-1:0] head_zeros_d, head_zeros_q;
  logic [PTR_W-1:0] head_d, head_q;
  logic [PTR_W-1:0] tail_d, tail_q;
  logic [ADDR_W-1:0] tail_neg_d, tail_neg_q;
  logic [ADDR_W-1:0] head_neg_q;
  logic [RATIO_MAX-1:0] write_lane_q;
  sample_t [OBUF_DEPTH-1:0] read_i_by_neg;
  sample_t [OBUF_DEPTH-1:0] read_q_by_neg;
  logic [OBUF_DEPTH-1:0] read_sat_by_neg;
  logic [PTR_W-1:0] fill;
  logic [ADDR_W-1:0] head_index;
  logic [ADDR_W-1:0] found_index;
  logic [PTR_W-1:0] written;

  // Strobe decision
  logic owing;
  logic empty_d, empty_q;
  logic restart;
  logic debt_step;
  logic gap_take;
  logic gap_zero;
  logic jump;
  logic found_live;
  logic owing_last_d, owing_last_q;
  logic sent_mark_d, sent_mark_q;
  logic starve;
  logic sent;

  // Mark and gap of the head entry, kept a cycle ahead
  logic head_mark_d, head_mark_q;
  logic head_gap_d, head_gap_q;
  logic [1:0][ADDR_W-1:0] next_index;
  logic [1:0] next_at_tail;
  logic [1:0] next_mark;
  logic [1:0] next_gap;
  logic [1:0][ADDR_W-1:0] settle_index;
  logic [1:0] settle_mark;
  logic [1:0] settle_gap;
  logic [K_W:0] stay_offset;
  logic stay_mark;
  logic [GAP_W-1:0] stay_gap;

  // Flush search, one cycle ahead of its use
  logic found_d, found_q;
  logic [PTR_W-1:0] found_ptr_d, found_ptr_q;
  logic [PTR_W-1:0] found_fill_d, found_fill_q;
  logic [PTR_W-1:0] found_pay_d, found_pay_q;
  ratio_t mark_pay_q;
  logic [PTR_W-1:0] search_end_q;
  logic [2**HIGH_W-1:0] high_above_q;
  logic [2**HIGH_W-1:0] high_at_q;
  logic [2**LOW_W-1:0] low_from_q;
  logic [OBUF_DEPTH-1:0] from_head;
  logic [OBUF_DEPTH-1:0] below_tail_q;

  // Marks, flush and debt
  logic mark_pending_d, mark_pending_q;
  logic [K_W:0] mark_distance_d, mark_distance_q;
  logic [K_W:0] distance_now;
  logic pending_now;
  logic mark_in_block;
  logic mark_in_skip;
  logic mark_near_q;
  logic flushing_d, flushing_q;
  // The flush state split by the search result, so the payment selects
  // each load a register of their own
  logic flush_found_q;
  logic flush_search_q;
  logic seeking;
  logic settle;
  logic skip_ends_flush;
  logic [DEBT_W-1:0] debt_d, debt_q;
  logic [DEBT_W-1:0] debt_now;
  logic [PTR_W-1:0] base;
  logic [PTR_W-1:0] restart_base;
  logic [PTR_W-1:0] write_avail;
  logic [RATIO_W-1:0] skip_pay;
  logic [RATIO_W-1:0] mark_pay;
  logic [RATIO_W-1:0] pay;
  logic [PTR_W-1:0] skip_avail;
  logic [PAY_W-1:0] skip_payable;
  logic [1:0][DEBT_W-1:0] step_debt;
  logic [1:0][GAP_W-1:0] step_excess;
  logic [1:0][PTR_W-1:0] step_drop;
  logic [1:0][PTR_W-1:0] step_head;
  logic [1:0] step_empty;
  logic at_write;
  logic at_skip;
  logic [PTR_W-1:0] drop;
  logic [GAP_W-1:0] excess;
  logic write;
  logic skip;

  // Outputs
  logic valid_d, valid_q;
  sample_t i_d, i_q;
  sample_t q_d, q_q;
  radio_event_t event_d, event_q;

  assign fill = tail_q - head_q;
  assign tail_neg_d = -tail_d[ADDR_W-1:0];
  assign head_index = head_q[ADDR_W-1:0];
  assign found_index = found_ptr_q[ADDR_W-1:0];
  // The search ran a cycle ago, so its mark may have left since. With nothing
  // owed in either cycle the head only moves by a sent sample or by a jump,
  // and both record whether a mark went out. A jump always sends the found
  // mark, so two first strobes on adjacent cycles never reuse it.
  assign found_live = !owing_last_q && !sent_mark_q;
  // The sample read takes its index from a negated copy of the head, which
  // keeps the wide read multiplexer off the head pointer. The entries are
  // wired to the multiplexer in negated order, so no adder undoes the
  // negation in front of it.
  always_comb begin
    for (int e = 0; e < OBUF_DEPTH; e++) begin
      read_i_by_neg[e]   = entry_i_q[ADDR_W'(OBUF_DEPTH-e)];
      read_q_by_neg[e]   = entry_q_q[ADDR_W'(OBUF_DEPTH-e)];
      read_sat_by_neg[e] = entry_sat_q[ADDR_W'(OBUF_DEPTH-e)];
    end
  end
  // Blocks and skips still in flight after a stop need no gating, because
  // every register they reach is cleared or ignored while inactive
  assign write = block_valid_i;
  assign skip = skip_i;
  assign written = write ? PTR_W'(block_count_i) : '0;

  // Entries at or above an index
  function automatic logic [OBUF_DEPTH-1:0] entries_from(logic [ADDR_W-1:0] index);
    for (int e = 0; e < OBUF_DEPTH; e++) begin
      entries_from[e] = ADDR_W'(e) >= index;
    end
  endfunction

  // The entries at or above the head come from the head's high and low bits
  // decoded into flops of their own. A full decode behind the head's next
  // value lengthened the strobe decision, and a plain copy of the head would
  // be joined with it by synthesis.
  always_comb begin
    for (int e = 0; e < OBUF_DEPTH; e++) begin
      from_head[e] = high_above_q[e>>LOW_W] || (high_at_q[e>>LOW_W] && low_from_q[e%(2**LOW_W)]);
    end
  end

  // First mark from the head. The result is used one cycle later, when the
  // head may only have moved to the end of the searched entries or stayed,
  // and the entries behind it have not changed.
  bby_align_search u_search (
      .mark_i       (entry_mark_q),
      .from_head_i  (from_head),
      .below_tail_i (below_tail_q),
      .head_i       (head_q),
      .tail_i       (tail_q),
      .written_i    (written),
      .skip_interp_i(upcoming_interp_i),
      .found_o      (found_d),
      .found_ptr_o  (found_ptr_d),
      .found_fill_o (found_fill_d),
      .found_pay_o  (found_pay_d)
  );

  // Marks of the incoming block
  always_comb begin
    pending_now  = mark_pending_q;
    distance_now = mark_distance_q;
    if (write && block_tag_i) begin
      pending_now  = 1'b1;
      distance_now = (K_W + 1)'(shadow.delay_drop);
    end
    mark_in_block = write && pending_now && (distance_now < (K_W + 1)'(block_count_i));
    // A skip never comes with a block, so its mark is the pending one. The
    // distance was compared with the skip's L a cycle ahead, because the
    // compare in front of the payment selects missed the radio clock.
    mark_in_skip = skip && mark_pending_q && mark_near_q;

    mark_pending_d = pending_now;
    mark_distance_d = distance_now;
    if (mark_in_block || mark_in_skip) begin
      mark_pending_d = 1'b0;
    end else if (write && pending_now) begin
      mark_distance_d = distance_now - (K_W + 1)'(block_count_i);
    end else if (skip && pending_now) begin
      mark_distance_d = distance_now - (K_W + 1)'(skip_interp_i);
    end
  end

  // Strobe decision
  assign owing = flushing_q || (debt_q != '0);
  assign owing_last_d = owing;
  assign sent_mark_d = jump || (sent && head_mark_q);

  always_comb begin
    restart   = 1'b0;
    debt_step = 1'b0;
    gap_take  = 1'b0;
    gap_zero  = 1'b0;
    jump      = 1'b0;
    starve    = 1'b0;
    sent      = 1'b0;
    valid_d   = 1'b0;
    i_d       = '0;
    q_d       = '0;
    event_d   = '0;

    if (strobe) begin
      valid_d = 1'b1;
      event_d.last_guard = 1'b1;
      event_d.align_error = early || late;
      // The head entry's mark decides only between a restart and a sent
      // sample, which keeps it off the debt arithmetic. After an early pulse
      // the frame's first sample may already wait behind the head, and then
      // it is sent and the entries before it are dropped.
      if (window_start) begin
        jump    = !owing && !head_mark_q && found_q && found_live;
        restart = (owing || empty_q || !head_mark_q) && !jump;
        sent    = !restart;
      end else if (owing) begin
        debt_step = (debt_q != DEBT_MAX);
      end else if (empty_q) begin
        if (gap_q != '0) begin
          gap_take = 1'b1;
        end else begin
          debt_step = 1'b1;
          starve    = 1'b1;
        end
      end else if (head_gap_q) begin
        gap_zero = 1'b1;
      end else begin
        sent = 1'b1;
      end
      if (sent) begin
        event_d.last_guard = 1'b0;
        event_d.saturated = jump ? entry_sat_q[found_index] : read_sat_by_neg[head_neg_q];
        i_d = jump ? entry_i_q[found_index] : read_i_by_neg[head_neg_q];
        q_d = jump ? entry_q_q[found_index] : read_q_by_neg[head_neg_q];
      end
    end
    event_d.arm_missed   = capture && arm_missed;
    event_d.switch_taken = switch_take_i;
  end

  // Owed samples, with the strobe's own step, less a payment they cover. The
  // payment only reaches the low bits, and the high bits take a copy stepped
  // by their carry, which keeps a full-width ripple off the late skip.
  function automatic logic [DEBT_W-1:0] owed_less(logic [DEBT_W-1:0] debt,
                                                  logic [PAY_W-1:0] payment, logic step);
    logic [PAY_W+1:0] low;
    logic [DEBT_W-PAY_W-1:0] high;
    low  = (PAY_W + 2)'(debt[PAY_W-1:0]) + (PAY_W + 2)'(step) - (PAY_W + 2)'(payment);
    high = debt[DEBT_W-1:PAY_W];
    if (low[PAY_W+1]) begin
      high = high - (DEBT_W - PAY_W)'(1);
    end else if (low[PAY_W]) begin
      high = high + (DEBT_W - PAY_W)'(1);
    end
    owed_less = {high, low[PAY_W-1:0]};
  endfunction

  // Whether the owed samples cover a payment. Payments stay below
  // 2^(PAY_W - 1), so a short compare of the low bits decides.
  function automatic logic covers(logic [DEBT_W-1:0] debt, logic [PAY_W-1:0] payment, logic step);
    covers = (debt[DEBT_W-1:PAY_W-1] != '0)
        || ((PAY_W'(debt[PAY_W-2:0]) + PAY_W'(step)) >= payment);
  endfunction

  // Payment of the debt. Owed samples are dropped from the buffered entries
  // first, and a skip pays what is left. Outside a flush, debt is only owed
  // with an empty buffer, so only a written block can pay it. A flush that
  // found its mark drops the debt from the mark on, in a cycle without a
  // write to keep the write off this arithmetic. Skip samples past what is
  // owed become a gap of zeros before the next block.
  always_comb begin
    mark_pay = mark_in_skip ? mark_pay_q : '0;
    skip_pay = skip ? skip_interp_i : '0;

    // From registered state and the inputs alone. A written block pays from
    // its first sample outside a flush. Otherwise the entries from a found
    // mark pay first, then a skip.
    if (flush_found_q && !write) begin
      base = found_ptr_q;
      pay  = skip_pay;
    end else if (flush_found_q) begin
      base = head_q;
      pay  = mark_pay;
    end else if (flush_search_q) begin
      base = search_end_q;
      pay  = mark_pay;
    end else begin
      base = head_q;
      pay  = skip_pay;
    end
    write_avail = (flush_found_q || flush_search_q) ? '0 : PTR_W'(block_count_i);
    skip_avail  = flush_found_q ? found_fill_q : '0;
    // Sums with the skip prepared a cycle ahead
    if (flush_found_q) begin
      skip_payable = PAY_W'(skip ? found_pay_q : found_fill_q);
    end else if (flush_search_q) begin
      skip_payable = PAY_W'(mark_pay);
    end else begin
      skip_payable = PAY_W'(skip_pay);
    end

    // Each drop is compared with the tail before the coverage picks one
    tail_d   = tail_q + written;
    at_write = (tail_d == base + write_avail);
    at_skip  = (tail_d == base + skip_avail);

    // Outcomes for a strobe that adds no debt and one that adds one. The new
    // head and empty flag are worked out for both, and the strobe's step only
    // picks one at the end. With the step in front of the head adder and the
    // tail compare, the path from the window flag and the debt through the
    // strobe decision missed the radio clock.
    for (int step = 0; step < 2; step++) begin
      logic write_covered;
      logic buffer_covered;
      logic skip_covered;
      logic at_owed;
      logic [PAY_W-1:0] owed_low;
      write_covered  = covers(debt_q, PAY_W'(write_avail), 1'(step));
      buffer_covered = covers(debt_q, PAY_W'(skip_avail), 1'(step));
      skip_covered   = covers(debt_q, skip_payable, 1'(step));
      owed_low       = PAY_W'(debt_q) + PAY_W'(step);
      at_owed        = (tail_d == base + PTR_W'(owed_low));

      if (write) begin
        step_debt[step]  = write_covered ? owed_less(debt_q, PAY_W'(write_avail), 1'(step)) : '0;
        step_drop[step]  = write_covered ? write_avail : PTR_W'(owed_low);
        step_empty[step] = write_covered ? at_write : at_owed;
      end else begin
        step_debt[step]  = skip_covered ? owed_less(debt_q, skip_payable, 1'(step)) : '0;
        step_drop[step]  = buffer_covered ? skip_avail : PTR_W'(owed_low);
        step_empty[step] = buffer_covered ? at_skip : at_owed;
      end
      step_head[step] = base + step_drop[step];

      if (skip_covered) begin
        step_excess[step] = '0;
      end else if (buffer_covered) begin
        step_excess[step] = GAP_W'(skip_payable - owed_low);
      end else begin
        step_excess[step] = GAP_W'(pay);
      end
    end

    // A restart keeps the head, or in a flush moves it to the mark or the end
    // of the search
    if (!flushing_q) begin
      restart_base = head_q;
    end else if (found_q) begin
      restart_base = found_ptr_q;
    end else begin
      restart_base = search_end_q;
    end

    // The strobe decision selects one
    seeking = restart || (flushing_q && !(found_q && !write));
    settle = flushing_q && found_q && !write && !restart;
    skip_ends_flush = seeking && mark_in_skip;
    drop = step_drop[debt_step];
    if (restart) begin
      debt_now = DEBT_W'(1);
      gap_now  = '0;
      debt_d   = (mark_pay > ratio_t'(1)) ? '0 : DEBT_W'(1) - DEBT_W'(mark_pay);
      excess   = (mark_pay > ratio_t'(1)) ? GAP_W'(mark_pay) - GAP_W'(1) : '0;
    end else begin
      debt_now = debt_step ? debt_q + DEBT_W'(1) : debt_q;
      gap_now  = gap_take ? gap_q - GAP_W'(1) : gap_q;
      debt_d   = step_debt[debt_step];
      excess   = step_excess[debt_step];
    end

    if (jump) begin
      head_d = found_ptr_q + PTR_W'(1);
    end else if (sent) begin
      head_d = head_q + PTR_W'(1);
    end else if (skip_ends_flush) begin
      head_d = tail_q;
    end else if (restart) begin
      head_d = restart_base;
    end else begin
      head_d = step_head[debt_step];
    end

    // Every head candidate is compared with the tail before the strobe
    // decision picks one, which keeps the decision off the compare
    if (jump) begin
      empty_d = (tail_d == found_ptr_q + PTR_W'(1));
    end else if (sent) begin
      empty_d = (tail_d == head_q + PTR_W'(1));
    end else if (skip_ends_flush) begin
      empty_d = (tail_d == tail_q);
    end else if (restart) begin
      empty_d = (tail_d == restart_base);
    end else begin
      empty_d = step_empty[debt_step];
    end
    flushing_d = seeking && !skip_ends_flush;

    // A pending gap goes with the first sample written after it. A gap is
    // only pending with nothing owed and no flush, and then a skip adds all
    // its samples to it.
    if (restart || (gap_q == '0)) begin
      gap_d = excess;
    end else if (write) begin
      gap_d = '0;
    end else if (gap_take) begin
      gap_d = (gap_q - GAP_W'(1)) + GAP_W'(skip_pay);
    end else begin
      gap_d = gap_q + GAP_W'(skip_pay);
    end

    // Zeros already sent for the head entry's gap
    if (settle && (drop == '0)) begin
      head_zeros_d = '1;
    end else if (sent || flushing_q || skip_ends_flush || (!restart && (drop != '0))) begin
      head_zeros_d = '0;
    end else begin
      head_zeros_d = gap_zero ? head_zeros_q + GAP_W'(1) : head_zeros_q;
    end

    if (capture) begin
      flushing_d = !arm_missed;
      debt_d     = '0;
    end

    if (!active) begin
      head_d       = '0;
      tail_d       = '0;
      flushing_d   = capture && !arm_missed;
      debt_d       = '0;
      gap_d        = '0;
      head_zeros_d = '0;
      empty_d      = 1'b1;
    end
  end

  // Mark and gap of the next head entry. The strobe decision only reads them
  // with nothing owed and samples buffered, and the head then got there in one
  // of four ways: it sent one entry or jumped past the found mark, it stayed or
  // moved into a block written to an empty buffer, or a flush ended and dropped
  // what was owed from the mark on. An entry written in this cycle is read from
  // the block. The entry after a sent one or after the found mark is only
  // written when it is the tail, and the fill counts tell that without the
  // tail pointer, which already drives every entry's write decode.
  always_comb begin
    next_index[0]   = head_index + ADDR_W'(1);
    next_index[1]   = found_index + ADDR_W'(1);
    next_at_tail[0] = (fill == PTR_W'(1));
    next_at_tail[1] = (found_fill_q == PTR_W'(1));
    for (int c = 0; c < 2; c++) begin
      if (write && next_at_tail[c]) begin
        next_mark[c] = mark_in_block && (distance_now == '0);
        next_gap[c]  = (gap_now != '0);
      end else begin
        next_mark[c] = entry_mark_q[next_index[c]];
        next_gap[c]  = (entry_gap_q[next_index[c]] != '0);
      end
    end

    // A flush only ends at its mark in a cycle without a write
    for (int step = 0; step < 2; step++) begin
      settle_index[step] = found_index + ADDR_W'(debt_q) + ADDR_W'(step);
      settle_mark[step]  = entry_mark_q[settle_index[step]];
      settle_gap[step]   = (entry_gap_q[settle_index[step]] != '0);
    end

    // A block written to an empty buffer pays what is owed from its first
    // entry, and it only carries a gap when nothing is owed
    stay_offset = (K_W + 1)'(debt_q) + (K_W + 1)'(debt_step);
    if (write && empty_q) begin
      stay_mark = mark_in_block && (distance_now == stay_offset);
      stay_gap  = gap_now;
    end else begin
      stay_mark = entry_mark_q[head_index];
      stay_gap  = entry_gap_q[head_index];
    end

    if (jump) begin
      head_mark_d = next_mark[1];
      head_gap_d  = next_gap[1];
    end else if (sent) begin
      head_mark_d = next_mark[0];
      head_gap_d  = next_gap[0];
    end else if (!flushing_q) begin
      head_mark_d = stay_mark;
      head_gap_d  = gap_zero ? (stay_gap > head_zeros_q + GAP_W'(1)) : (stay_gap > head_zeros_q);
    end else begin
      head_mark_d = settle_mark[debt_step];
      head_gap_d  = settle_gap[debt_step] && (debt_step || (debt_q != '0));
    end
  end

  // Skip requests and buffer credit
  bby_align_credit #(
      .GRANT_LATENCY(GRANT_LATENCY),
      .DEBT_W       (DEBT_W)
  ) u_credit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (active),
      .state_change_i   (state_change),
      .cadence_rate_i   (cadence_rate_i),
      .cadence_interp_i (cadence_interp_i),
      .cadence_decim_i  (cadence_decim_i),
      .interp_i         (block_interp_i),
      .shadow_interp_i  (shadow.interp),
      .switch_interp_i  (switch_cfg_i.interp),
      .flushing_i       (flushing_q),
      .debt_i           (debt_q),
      .fill_i           (fill),
      .head_i           (head_q),
      .starve_i         (starve),
      .notice_i         (grant_notice_i),
      .notice_switched_i(grant_switched_i),
      .skip_issue_i     (skip_issue_i),
      .arrive_i         (write || skip),
      .arrive_count_i   (write ? block_count_i : skip_interp_i),
      .skip_req_o       (skip_req_o),
      .skip_short_o     (skip_short_o),
      .release_o        (release_o)
  );

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q          <= '0;
      tail_q          <= '0;
      tail_neg_q      <= '0;
      head_neg_q      <= '0;
      write_lane_q    <= RATIO_MAX'(1);
      empty_q         <= 1'b1;
      mark_pending_q  <= 1'b0;
      mark_distance_q <= '0;
      flushing_q      <= 1'b0;
      flush_found_q   <= 1'b0;
      flush_search_q  <= 1'b0;
      found_q         <= 1'b0;
      found_ptr_q     <= '0;
      found_fill_q    <= '0;
      found_pay_q     <= '0;
      mark_pay_q      <= '0;
      search_end_q    <= '0;
      high_above_q    <= ~(2 ** HIGH_W)'(1);
      high_at_q       <= (2 ** HIGH_W)'(1);
      low_from_q      <= '1;
      below_tail_q    <= '0;
      mark_near_q     <= 1'b1;
      debt_q          <= '0;
      gap_q           <= '0;
      head_zeros_q    <= '0;
      valid_q         <= 1'b0;
      i_q             <= '0;
      q_q             <= '0;
      event_q         <= '0;
      owing_last_q    <= 1'b1;
      sent_mark_q     <= 1'b0;
      head_mark_q     <= 1'b0;
      head_gap_q      <= 1'b0;
    end else begin
      head_q          <= head_d;
      tail_q          <= tail_d;
      tail_neg_q      <= tail_neg_d;
      head_neg_q      <= -head_d[ADDR_W-1:0];
      write_lane_q    <= RATIO_MAX'(1) << tail_neg_d[RATIO_W-2:0];
      empty_q         <= empty_d;
      mark_pending_q  <= active ? mark_pending_d : 1'b0;
      mark_distance_q <= mark_distance_d;
      flushing_q      <= flushing_d;
      flush_found_q   <= flushing_d && found_d;
      flush_search_q  <= flushing_d && !found_d;
      found_q         <= found_d;
      found_ptr_q     <= found_ptr_d;
      found_fill_q    <= found_fill_d;
      found_pay_q     <= found_pay_d;
      mark_pay_q      <= upcoming_interp_i - ratio_t'(mark_distance_d);
      search_end_q    <= tail_q;
      below_tail_q    <= ~entries_from(tail_d[ADDR_W-1:0]);
      mark_near_q     <= mark_distance_d < (K_W + 1)'(upcoming_interp_i);
      debt_q          <= debt_d;
      gap_q           <= gap_d;
      head_zeros_q    <= head_zeros_d;
      valid_q         <= valid_d && !clear_i;
      i_q             <= i_d;
      q_q             <= q_d;
      event_q         <= clear_i ? '0 : event_d;
      owing_last_q    <= owing_last_d || !active;
      sent_mark_q     <= sent_mark_d;
      head_mark_q     <= head_mark_d;
      head_gap_q      <= head_gap_d;
      for (int j = 0; j < 2 ** HIGH_W; j++) begin
        high_above_q[j] <= HIGH_W'(j) > head_d[ADDR_W-1:LOW_W];
        high_at_q[j]    <= HIGH_W'(j) == head_d[ADDR_W-1:LOW_W];
      end
      for (int k = 0; k < 2 ** LOW_W; k++) begin
        low_from_q[k] <= LOW_W'(k) >= head_d[LOW_W-1:0];
      end
    end
  end

  // Buffer entries, data only. The entry offset from the tail comes from a
  // negated copy of the tail, which keeps the write decode off the tail
  // pointer. Bit 0 of the copy still equals that of the tail, and synthesis
  // joins the two flops, so the lane that each entry takes its data from
  // comes from a one-hot register instead. Entry e takes lane k when bit
  // (k - e) mod RATIO_MAX of it is set.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < OBUF_DEPTH; e++) begin
      logic [ADDR_W-1:0] offset;
      sample_t in_i;
      sample_t in_q;
      logic in_sat;
      offset = ADDR_W'(e) + tail_neg_q;
      in_i   = '0;
      in_q   = '0;
      in_sat = 1'b0;
      for (int k = 0; k < RATIO_MAX; k++) begin
        if (write_lane_q[(k-e)&(RATIO_MAX-1)]) begin
          in_i   = in_i | block_i_i[k];
          in_q   = in_q | block_q_i[k];
          in_sat = in_sat | block_saturated_i[k];
        end
      end
      if (write && (PTR_W'(offset) < PTR_W'(block_count_i))) begin
        entry_i_q[e]    <= in_i;
        entry_q_q[e]    <= in_q;
        entry_sat_q[e]  <= in_sat;
        entry_mark_q[e] <= mark_in_block && ((K_W + 1)'(offset) == distance_now);
        entry_gap_q[e]  <= (offset == '0) ? gap_now : '0;
      end
    end
  end

  assign shadow_cfg_o   = shadow;
  assign active_o       = active;
  assign window_start_o = window_start;
  assign src_run_o      = active;
  assign src_clear_o    = !active;
  assign valid_o        = valid_q && !clear_i;
  assign i_o            = i_q;
  assign q_o            = q_q;
  assign event_o        = event_q;

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_buffer_bound, (tail_q - head_q) <= PTR_W'(OBUF_DEPTH),
      "align_stream: output buffer overflow")

  `BBY_ASSERT_MESSAGE(a_block_fits,
      write |-> (tail_q - head_q) + PTR_W'(block_count_i) <= PTR_W'(OBUF_DEPTH),
      "align_stream: block arrived without room")

  `BBY_ASSERT_MESSAGE(a_block_or_skip, !(block_valid_i && skip_i),
      "align_stream: block and skip on one cycle")

  `BBY_ASSERT_MESSAGE(a_no_strobe_unless_running, valid_q |-> $past(active),
      "align_stream: strobe outside a run")

  `BBY_ASSERT_MESSAGE(a_pointer_copies,
      (tail_neg_q == -tail_q[ADDR_W-1:0]) && (head_neg_q == -head_q[ADDR_W-1:0])
      && (empty_q == (tail_q == head_q)),
      "align_stream: negated pointer copy differs from its pointer")

  // Debt, gap and flush invariants
  `BBY_ASSERT_MESSAGE(a_debt_waits_on_empty, !flushing_q && (debt_q != '0) |-> fill == '0,
      "align_stream: samples left in the buffer while debt is owed")

  `BBY_ASSERT_MESSAGE(a_gap_without_debt, (gap_q != '0) |-> (debt_q == '0) && !flushing_q,
      "align_stream: gap with debt or during a flush")

  `BBY_ASSERT_MESSAGE(a_found_in_buffer,
      flushing_q && found_q |-> ((found_ptr_q - head_q) < fill)
      && entry_mark_q[found_ptr_q[ADDR_W-1:0]] && (found_fill_q == tail_q - found_ptr_q),
      "align_stream: flush found a mark outside the buffer")

  `BBY_ASSERT_MESSAGE(a_prepared_pay,
      (!found_q || (found_pay_q == found_fill_q + PTR_W'(skip_interp_i)))
      && (!mark_pending_q || (mark_pay_q == skip_interp_i - ratio_t'(mark_distance_q))),
      "align_stream: prepared skip payment out of step")

  `BBY_ASSERT_MESSAGE(a_search_copies,
      (from_head == entries_from(head_index)) && (below_tail_q == ~entries_from(tail_q[ADDR_W-1:0]))
      && (mark_near_q == (mark_distance_q < (K_W + 1)'(skip_interp_i))),
      "align_stream: decoded range or skip compare differs from its source")

  `BBY_ASSERT_MESSAGE(a_payment_bound,
      (skip_payable < PAY_W'(1 << (PAY_W - 1))) && (PAY_W'(write_avail) < PAY_W'(1 << (PAY_W - 1))),
      "align_stream: payment too large for the short compare")

  `BBY_ASSERT_MESSAGE(a_search_end_reached,
      flushing_q && !found_q |-> (search_end_q - head_q) <= fill,
      "align_stream: flush would drop past the tail")

  `BBY_ASSERT_MESSAGE(a_jump_in_buffer,
      jump |-> ((found_ptr_q - head_q) < fill) && entry_mark_q[found_index],
      "align_stream: frame start sent a mark outside the buffer")

  // A search result that a first strobe could still use lies in the buffer,
  // whatever the cadence does on the next cycle
  `BBY_ASSERT_MESSAGE(a_live_mark_in_buffer,
      found_q && found_live && !owing |-> ((found_ptr_q - head_q) < fill),
      "align_stream: mark already sent is still offered to a frame start")

  `BBY_ASSERT_MESSAGE(a_split_copies,
      (write_lane_q == RATIO_MAX'(1) << tail_neg_q[RATIO_W-2:0])
      && (flush_found_q == (flushing_q && found_q)) && (flush_search_q == (flushing_q && !found_q)),
      "align_stream: lane or flush copy differs from its source")

  `BBY_ASSERT_MESSAGE(a_head_flags,
      !owing && !empty_q |-> (head_mark_q == entry_mark_q[head_index])
      && (head_gap_q == (entry_gap_q[head_index] > head_zeros_q)),
      "align_stream: registered head flag differs from the head entry")

  `BBY_ASSERT_MESSAGE(a_sent_owes_nothing, sent |-> debt_now == '0 && !seeking,
      "align_stream: sample sent while samples are owed")

  // Frame pulses, guards and saturation
  `BBY_COVER(c_last_guard_zero, valid_q && event_q.last_guard)
  `BBY_COVER(c_saturated_sample, valid_q && event_q.saturated)

  // Flush endings and skips past the debt
  `BBY_COVER(c_found_mark_held, flushing_q && found_q && write && !restart)
  `BBY_COVER(c_found_mark_with_skip, settle && skip)
  `BBY_COVER(c_skip_past_debt, skip && !seeking && (excess != '0))
  // verilog_format: on

endmodule
