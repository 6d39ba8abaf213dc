// Output buffer, cadence and alignment of one stream
//
// Finished samples wait in a buffer, and the sample K after every tagged one
// is marked as output 0 of a frame. From each frame pulse we count
// TA + D_ALIGN cycles to output 0 and strobe output k on cycle
// ceil(k x M x cps / L). A frame whose first strobe finds no mark at the head
// flushes to the next mark, and every zero sent in place of a missing sample
// becomes debt, paid by dropping buffered samples or by resampler skips.

// The reset also disables the assertions, which lint takes for a synchronous use.
// verilator lint_off SYNCASYNCNET
module bby_align_stream
  import bby_pkg::*;
#(
    parameter int unsigned CLEAR_CYCLES = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    // Control
    input  stream_cfg_t                  cfg_i,
    input  logic                         run_i,
    output logic                         run_ack_o,
    output stream_cfg_t                  shadow_cfg_o,
    output logic                         src_run_o,
    output logic                         src_clear_o,
    output logic                         fifo_flush_o,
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
    // Skips as the resampler takes them
    input  logic                         skip_issue_i,
    output logic                         skip_req_o,
    output ratio_t                       release_o,
    // Up-converter
    output logic                         valid_o,
    output sample_t                      i_o,
    output sample_t                      q_o,
    output radio_event_t                 event_o
);
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned ADDR_W = $clog2(OBUF_DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned CADENCE_W = 8;
  // Debt saturates at 4,095 samples, and a longer loss realigns at the next frame
  localparam int unsigned DEBT_W = 13;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam int unsigned INFLIGHT_W = 8;
  localparam int unsigned OWED_W = 7;
  localparam int unsigned GAP_W = 6;
  localparam int unsigned CLEAR_W = $clog2(CLEAR_CYCLES + 1);
  localparam int unsigned START_W = TA_W + 1;
  localparam int unsigned RELEASE_MAX = (1 << RATIO_W) - 1;
  // The strobe register adds one cycle, and the frame start comes one cycle
  // after the pulse, so the countdown is loaded with TA + D_ALIGN - 3.
  localparam int unsigned START_OFFSET = D_ALIGN - 3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ARMED,
    ST_RUN,
    ST_MISSED,
    ST_CLEAR
  } state_e;

  // Control state
  state_e state_d, state_q;
  logic [CLEAR_W-1:0] clear_count_d, clear_count_q;
  stream_cfg_t shadow_d, shadow_q;
  ratio_t interp_d, interp_q;
  logic [CADENCE_W-1:0] cadence_d, cadence_q;
  logic [START_W-1:0] start_load_d, start_load_q;
  logic   active;
  logic   capture;
  logic   arm_missed;
  frame_t arm_distance;

  // Cadence state
  logic counting_d, counting_q;
  logic [START_W-1:0] countdown_d, countdown_q;
  logic open_d, open_q;
  logic last_d, last_q;
  logic first_d, first_q;
  period_t remain_d, remain_q;
  logic [CADENCE_W-1:0] phase_d, phase_q;
  logic window_start;
  logic strobe;
  logic early;
  logic late;

  // Buffer state
  sample_t [OBUF_DEPTH-1:0] entry_i_q;
  sample_t [OBUF_DEPTH-1:0] entry_q_q;
  logic [OBUF_DEPTH-1:0] entry_mark_q;
  logic [OBUF_DEPTH-1:0] entry_sat_q;
  logic [OBUF_DEPTH-1:0][GAP_W-1:0] entry_gap_q;
  logic [GAP_W-1:0] gap_d, gap_q;
  logic [GAP_W-1:0] head_zeros_d, head_zeros_q;
  logic [GAP_W-1:0] head_zeros_now;
  logic [GAP_W-1:0] skip_excess;
  logic [GAP_W-1:0] gap_entry;
  logic head_settled;
  logic [PTR_W-1:0] head_d, head_q;
  logic [PTR_W-1:0] head_last_q;
  logic [PTR_W-1:0] tail_d, tail_q;
  logic [ PTR_W-1:0] fill;
  logic [ PTR_W-1:0] fill_left;
  logic [ADDR_W-1:0] read_index;

  // Marks, flush and debt
  logic mark_pending_d, mark_pending_q;
  logic [K_W:0] mark_distance_d, mark_distance_q;
  logic [K_W:0] distance_now;
  logic pending_now;
  logic mark_in_block;
  logic mark_in_skip;
  logic flushing_d, flushing_q;
  logic signed [DEBT_W-1:0] debt_d, debt_q;
  logic signed [DEBT_W-1:0] debt_left;
  logic signed [DEBT_W-1:0] skip_pay;
  logic [PTR_W-1:0] debt_drop;
  logic [INFLIGHT_W-1:0] inflight_d, inflight_q;
  logic skip_req_d, skip_req_q;
  logic starved_d, starved_q;
  logic found;
  logic [ADDR_W-1:0] found_offset;
  logic write;
  logic skip;

  // Release and outputs
  logic [OWED_W-1:0] owed_d, owed_q;
  ratio_t release_d, release_q;
  logic valid_d, valid_q;
  sample_t i_d, i_q;
  sample_t q_d, q_q;
  radio_event_t event_d, event_q;

  assign active = (state_q == ST_ARMED) || (state_q == ST_RUN);
  assign capture = (state_q == ST_IDLE) && run_i && !clear_i;
  assign arm_distance = cfg_i.arm_frame - frame_i;
  assign arm_missed = (arm_distance == '0) || arm_distance[FRAME_W-1];

  // Stream control
  always_comb begin
    state_d       = state_q;
    clear_count_d = clear_count_q;
    shadow_d      = shadow_q;
    interp_d      = interp_q;
    cadence_d     = cadence_q;
    start_load_d  = start_load_q;

    unique case (state_q)
      ST_IDLE: begin
        if (capture) begin
          shadow_d     = cfg_i;
          interp_d     = cfg_i.interp;
          cadence_d    = CADENCE_W'(cfg_i.decim) << rate_shift(cfg_i.rate);
          start_load_d = START_W'(cfg_i.timing_advance) + START_W'(START_OFFSET);
          state_d      = arm_missed ? ST_MISSED : ST_ARMED;
        end
      end
      ST_ARMED: begin
        if (frame_start_i && (frame_i == shadow_q.arm_frame)) begin
          state_d = ST_RUN;
        end
      end
      ST_CLEAR: begin
        clear_count_d = clear_count_q - CLEAR_W'(1);
        if (clear_count_q == '0) begin
          state_d = ST_IDLE;
        end
      end
      default: ;
    endcase

    if ((state_q != ST_IDLE) && (state_q != ST_CLEAR) && (!run_i || clear_i)) begin
      state_d       = ST_CLEAR;
      clear_count_d = CLEAR_W'(CLEAR_CYCLES - 1);
    end
  end

  // Cadence
  always_comb begin
    counting_d   = counting_q;
    countdown_d  = countdown_q;
    open_d       = open_q;
    remain_d     = remain_q;
    phase_d      = phase_q;
    first_d      = first_q;

    window_start = counting_q && (countdown_q == '0);
    strobe       = 1'b0;
    early        = 1'b0;
    late         = 1'b0;

    if (counting_q) begin
      countdown_d = countdown_q - START_W'(1);
      if (window_start) begin
        counting_d = 1'b0;
      end
    end
    if (frame_start_i && ((state_q == ST_RUN) || (state_d == ST_RUN))) begin
      counting_d  = 1'b1;
      countdown_d = start_load_q;
    end

    if (window_start) begin
      strobe   = 1'b1;
      early    = !first_q && open_q;
      late     = !first_q && !open_q && !last_q;
      first_d  = 1'b0;
      open_d   = (period_i > period_t'(1));
      remain_d = period_i - period_t'(1);
      phase_d  = '0;
    end else if (open_q) begin
      strobe   = (phase_q < CADENCE_W'(interp_q));
      open_d   = (remain_q > period_t'(1));
      remain_d = remain_q - period_t'(1);
    end

    // Next accumulator value, L added modulo M x cps
    if (window_start || open_q) begin
      if ((window_start ? '0 : phase_q) + CADENCE_W'(interp_q) >= cadence_q) begin
        phase_d = (window_start ? '0 : phase_q) + CADENCE_W'(interp_q) - cadence_q;
      end else begin
        phase_d = (window_start ? '0 : phase_q) + CADENCE_W'(interp_q);
      end
    end

    last_d = open_q && !window_start && (remain_q == period_t'(1));

    if (state_q != ST_RUN) begin
      strobe = 1'b0;
    end
    if (!active) begin
      counting_d = 1'b0;
      open_d     = 1'b0;
      last_d     = 1'b0;
      first_d    = 1'b1;
    end
  end

  // First mark in the buffer, searched from the head over the filled entries
  always_comb begin
    logic [2*OBUF_DEPTH-1:0] doubled;
    logic [  OBUF_DEPTH-1:0] rotated;
    found = 1'b0;
    found_offset = '0;
    doubled = {entry_mark_q, entry_mark_q};
    rotated = OBUF_DEPTH'(doubled >> head_q[ADDR_W-1:0]);
    for (int e = OBUF_DEPTH - 1; e >= 0; e--) begin
      if (rotated[e] && (PTR_W'(e) < fill)) begin
        found = 1'b1;
        found_offset = ADDR_W'(e);
      end
    end
  end

  assign fill  = tail_q - head_q;
  assign write = block_valid_i && active;
  assign skip  = skip_i && active;

  // Marks of the incoming block
  always_comb begin
    pending_now  = mark_pending_q;
    distance_now = mark_distance_q;
    if (write && block_tag_i) begin
      pending_now  = 1'b1;
      distance_now = (K_W + 1)'(shadow_q.delay_drop);
    end
    mark_in_block = write && pending_now && (distance_now < (K_W + 1)'(block_count_i));
    mark_in_skip = skip && pending_now && (distance_now < (K_W + 1)'(interp_q));

    mark_pending_d = pending_now;
    mark_distance_d = distance_now;
    if (mark_in_block || mark_in_skip) begin
      mark_pending_d = 1'b0;
    end else if (write && pending_now) begin
      mark_distance_d = distance_now - (K_W + 1)'(block_count_i);
    end else if (skip && pending_now) begin
      mark_distance_d = distance_now - (K_W + 1)'(interp_q);
    end
  end

  // Buffer, flush, debt and strobe
  always_comb begin
    head_d       = head_q;
    tail_d       = tail_q;
    flushing_d   = flushing_q;
    starved_d    = starved_q && !skip_issue_i;
    debt_d       = debt_q;
    gap_d        = gap_q;
    inflight_d   = inflight_q;
    valid_d      = 1'b0;
    i_d          = '0;
    q_d          = '0;
    event_d      = '0;
    debt_drop    = '0;
    skip_pay     = '0;
    skip_excess  = '0;
    head_settled = 1'b0;

    if (write) begin
      tail_d = tail_q + PTR_W'(block_count_i);
    end

    // Drop owed samples from the head, or look for the mark while flushing
    if (flushing_q) begin
      if (found) begin
        head_d       = head_q + PTR_W'(found_offset);
        flushing_d   = 1'b0;
        head_settled = 1'b1;
      end else begin
        head_d = tail_q;
      end
    end else if (debt_q > 0) begin
      debt_drop = (debt_q >= $signed(DEBT_W'(fill))) ? fill : PTR_W'(debt_q);
      head_d    = head_q + debt_drop;
    end
    debt_left = debt_q - $signed(DEBT_W'(debt_drop));
    fill_left = tail_q - head_d;
    read_index = head_d[ADDR_W-1:0];
    head_zeros_now = (head_d == head_q) ? head_zeros_q : '0;

    // Strobe. A frame whose first strobe finds no mark at the head starts a
    // flush, and zeros go out until the mark has been found and the debt paid.
    if (strobe) begin
      valid_d = 1'b1;
      if (window_start && (flushing_q || (fill_left == '0) || !entry_mark_q[read_index]
          || (debt_left != '0))) begin
        flushing_d = 1'b1;
        debt_left = DEBT_W'(1);
        gap_d = '0;
        event_d.last_guard = 1'b1;
      end else if (flushing_q || (debt_left != '0)) begin
        if (debt_left != DEBT_MAX) begin
          debt_left = debt_left + 1;
        end
        event_d.last_guard = 1'b1;
      end else if (fill_left == '0) begin
        if (gap_q != '0) begin
          gap_d = gap_q - GAP_W'(1);
        end else begin
          debt_left = debt_left + 1;
          starved_d = 1'b1;
        end
        event_d.last_guard = 1'b1;
      end else if (!window_start && (entry_gap_q[read_index] > head_zeros_now)) begin
        head_zeros_now = head_zeros_now + GAP_W'(1);
        event_d.last_guard = 1'b1;
      end else begin
        i_d = entry_i_q[read_index];
        q_d = entry_q_q[read_index];
        event_d.saturated = entry_sat_q[read_index];
        head_d = head_d + PTR_W'(1);
      end
      event_d.align_error = early || late;
    end

    // A pending gap goes with the first sample written after it
    gap_entry = gap_d;
    if (write) begin
      gap_d = '0;
    end

    // Skips of the resampler arrive in order with its blocks. A skipped block
    // that held the mark ends a flush, and its samples from the mark on pay
    // debt. Samples of a skip beyond the debt become a gap of zeros.
    if (skip) begin
      if (flushing_d && mark_in_skip) begin
        flushing_d = 1'b0;
        head_d     = tail_d;
        skip_pay   = $signed(DEBT_W'(interp_q)) - $signed(DEBT_W'(distance_now));
      end else if (!flushing_d) begin
        skip_pay = $signed(DEBT_W'(interp_q));
      end
      if (debt_left >= skip_pay) begin
        debt_left = debt_left - skip_pay;
      end else begin
        skip_excess = GAP_W'(skip_pay - debt_left);
        debt_left   = '0;
      end
      gap_d = gap_d + skip_excess;
    end
    debt_d = debt_left;

    if (head_d != head_q) begin
      head_zeros_d = head_settled ? '1 : '0;
    end else begin
      head_zeros_d = head_zeros_now;
    end

    if (skip_issue_i) begin
      inflight_d = inflight_d + INFLIGHT_W'(interp_q);
    end
    if (skip_i) begin
      inflight_d = inflight_d - INFLIGHT_W'(interp_q);
    end

    if (capture) begin
      flushing_d = !arm_missed;
      debt_d     = '0;
    end
    event_d.arm_missed = capture && arm_missed;

    if (!active) begin
      head_d       = '0;
      tail_d       = '0;
      flushing_d   = capture && !arm_missed;
      debt_d       = '0;
      gap_d        = '0;
      inflight_d   = '0;
      head_zeros_d = '0;
      starved_d    = 1'b0;
    end
  end

  // Skip requests, with skips still in flight counted against the debt. We ask
  // for a skip as soon as any debt is left uncovered, and once after every
  // strobe that found the buffer empty, not only from L on. Paying a small
  // debt by dropping computed samples leaves the buffer as empty as before, and
  // on a full engine that repeats on every block. A skip costs no engine cycle
  // and moves the stream one block ahead.
  always_comb begin
    logic signed [DEBT_W+1:0] uncovered;
    logic [INFLIGHT_W-1:0] inflight_now;
    inflight_now = inflight_q + (skip_issue_i ? INFLIGHT_W'(interp_q) : '0);
    uncovered = (DEBT_W + 2)'(debt_q) - $signed((DEBT_W + 2)'(fill)) -
        $signed((DEBT_W + 2)'(inflight_now));
    if (flushing_q) begin
      skip_req_d = (debt_q >= $signed(DEBT_W'(interp_q)));
    end else begin
      skip_req_d = (uncovered > 0) || starved_q;
    end
    if (!active || (state_d != state_q)) begin
      skip_req_d = 1'b0;
    end
  end

  // Credit back to the resampler, at most RELEASE_MAX per cycle. It is taken
  // from the head one cycle late to keep the head logic off this path.
  always_comb begin
    logic [OWED_W-1:0] owed_all;
    logic [ PTR_W-1:0] advance;
    advance  = head_q - head_last_q;
    owed_all = owed_q + OWED_W'(advance);
    if (!active) begin
      owed_all = '0;
    end
    release_d = (owed_all > OWED_W'(RELEASE_MAX)) ? ratio_t'(RELEASE_MAX) : ratio_t'(owed_all);
    owed_d = owed_all - OWED_W'(release_d);
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      clear_count_q   <= '0;
      shadow_q        <= '0;
      interp_q        <= ratio_t'(1);
      cadence_q       <= CADENCE_W'(4);
      start_load_q    <= '0;
      counting_q      <= 1'b0;
      countdown_q     <= '0;
      open_q          <= 1'b0;
      last_q          <= 1'b0;
      first_q         <= 1'b1;
      remain_q        <= '0;
      phase_q         <= '0;
      head_q          <= '0;
      head_last_q     <= '0;
      tail_q          <= '0;
      mark_pending_q  <= 1'b0;
      mark_distance_q <= '0;
      flushing_q      <= 1'b0;
      debt_q          <= '0;
      gap_q           <= '0;
      head_zeros_q    <= '0;
      inflight_q      <= '0;
      skip_req_q      <= 1'b0;
      starved_q       <= 1'b0;
      owed_q          <= '0;
      release_q       <= '0;
      valid_q         <= 1'b0;
      i_q             <= '0;
      q_q             <= '0;
      event_q         <= '0;
    end else begin
      state_q         <= state_d;
      clear_count_q   <= clear_count_d;
      shadow_q        <= shadow_d;
      interp_q        <= interp_d;
      cadence_q       <= cadence_d;
      start_load_q    <= start_load_d;
      counting_q      <= counting_d;
      countdown_q     <= countdown_d;
      open_q          <= open_d;
      last_q          <= last_d;
      first_q         <= first_d;
      remain_q        <= remain_d;
      phase_q         <= phase_d;
      head_q          <= head_d;
      head_last_q     <= head_q;
      tail_q          <= tail_d;
      mark_pending_q  <= active ? mark_pending_d : 1'b0;
      mark_distance_q <= mark_distance_d;
      flushing_q      <= flushing_d;
      debt_q          <= debt_d;
      gap_q           <= gap_d;
      head_zeros_q    <= head_zeros_d;
      inflight_q      <= inflight_d;
      skip_req_q      <= skip_req_d;
      starved_q       <= starved_d;
      owed_q          <= owed_d;
      release_q       <= release_d;
      valid_q         <= valid_d && !clear_i;
      i_q             <= i_d;
      q_q             <= q_d;
      event_q         <= clear_i ? '0 : event_d;
    end
  end

  // Buffer entries, data only
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < OBUF_DEPTH; e++) begin
      logic [ADDR_W-1:0] offset;
      offset = ADDR_W'(e) - tail_q[ADDR_W-1:0];
      if (write && (PTR_W'(offset) < PTR_W'(block_count_i))) begin
        entry_i_q[e]    <= block_i_i[offset[RATIO_W-2:0]];
        entry_q_q[e]    <= block_q_i[offset[RATIO_W-2:0]];
        entry_sat_q[e]  <= block_saturated_i[offset[RATIO_W-2:0]];
        entry_mark_q[e] <= mark_in_block && ((K_W + 1)'(offset) == distance_now);
        entry_gap_q[e]  <= (offset == '0) ? gap_entry : '0;
      end
    end
  end

  assign run_ack_o    = (state_q != ST_IDLE);
  assign shadow_cfg_o = shadow_q;
  assign src_run_o    = active;
  assign src_clear_o  = !active;
  assign fifo_flush_o = (state_q == ST_IDLE) || (state_q == ST_CLEAR);
  assign skip_req_o   = skip_req_q;
  assign release_o    = release_q;
  assign valid_o      = valid_q && !clear_i;
  assign i_o          = i_q;
  assign q_o          = q_q;
  assign event_o      = event_q;

`ifndef SYNTHESIS
  // Assertions
  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tail_q - head_q) <= PTR_W'(OBUF_DEPTH))
  else $error("align_stream: output buffer overflow");

  a_block_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write |-> (tail_q - head_q) + PTR_W'(block_count_i) <= PTR_W'(OBUF_DEPTH))
  else $error("align_stream: block arrived without room");

  a_block_or_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(block_valid_i && skip_i))
  else $error("align_stream: block and skip on one cycle");

  a_no_strobe_unless_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> $past(state_q == ST_RUN))
  else $error("align_stream: strobe outside a run");

  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_i && active |-> inflight_q != '0)
  else $error("align_stream: skip retired that was never issued");

  a_ack_follows_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run_i && (state_q == ST_IDLE) |-> !run_ack_o)
  else $error("align_stream: acknowledge without run");

  // Frame pulses, guards and saturation
  c_last_guard_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_q && event_q.last_guard);
  c_early_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_start && early);
  c_late_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_start && late);
  c_saturated_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_q && event_q.saturated);
`endif

endmodule
