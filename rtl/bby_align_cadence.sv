// Stream control and output cadence of one stream
//
// The stream captures its configuration at run rise, arms for its frame and
// runs until run falls or the packet side resets. From each frame pulse we
// count TA + D_ALIGN cycles to output 0 and strobe output k on cycle
// ceil(k x M x cps / L), for one period. Each frame window takes its ratio at
// its first strobe, so a switched frame changes the spacing there and not at
// its pulse. The countdown load, the frame window, the window's ratio and the
// state flags are prepared ahead, so the strobe comes from registers through a
// short compare.

`include "bby_assert.svh"

module bby_align_cadence
  import bby_pkg::*;
#(
    parameter int unsigned CLEAR_CYCLES = 16
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    // Control
    input  stream_cfg_t cfg_i,
    input  logic        run_i,
    output logic        run_ack_o,
    output stream_cfg_t shadow_cfg_o,
    output logic        fifo_flush_o,
    output logic        active_o,
    output logic        capture_o,
    output logic        arm_missed_o,
    output logic        state_change_o,
    // Hitless switch
    input  switch_cfg_t switch_cfg_i,
    input  logic        switch_window_i,
    input  logic        switch_take_i,
    // Time base
    input  logic        frame_start_i,
    input  frame_t      frame_i,
    input  period_t     period_i,
    // Cadence
    output logic        strobe_o,
    output logic        window_start_o,
    output logic        early_o,
    output logic        late_o
);

  localparam int unsigned CADENCE_W = 8;
  localparam int unsigned CLEAR_W = $clog2(CLEAR_CYCLES + 1);
  localparam int unsigned START_W = TA_W + 1;
  localparam int unsigned COUNT_LOW_W = START_W / 2;
  localparam int unsigned COUNT_HIGH_W = START_W - COUNT_LOW_W;
  // The strobe register adds one cycle, the frame start comes one cycle after
  // the pulse and the countdown is loaded one cycle after the frame start, so
  // it is loaded with TA + D_ALIGN - START_LATENCY.
  localparam int unsigned START_LATENCY = 4;
  localparam int unsigned START_OFFSET = D_ALIGN - START_LATENCY;
  localparam logic [CADENCE_W-1:0] CADENCE_RESET = CADENCE_W'(1) << rate_shift(RATE_122M88);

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
  ratio_t window_interp_q;
  logic [CADENCE_W-1:0] window_cadence_q;
  logic [CADENCE_W-1:0] window_phase_q;
  logic active_q;
  logic running_q;
  logic run_ack_q;
  logic capture;
  logic arm_missed;
  frame_t arm_distance;

  // Cadence state
  logic counting_d, counting_q;
  logic [START_W-1:0] countdown_d, countdown_q;
  logic open_d, open_q;
  logic last_d, last_q;
  logic first_d, first_q;
  period_t remain_d, remain_q;
  logic [CADENCE_W-1:0] phase_d, phase_q;
  logic window_d, window_q;
  logic load_q;
  logic loading;
  logic window_start;
  logic strobe;
  logic early;
  logic late;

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

    if (switch_take_i) begin
      shadow_d.rate     = switch_cfg_i.rate;
      shadow_d.interp   = switch_cfg_i.interp;
      shadow_d.decim    = switch_cfg_i.decim;
      shadow_d.coef_set = switch_cfg_i.coef_set;
      shadow_d.phase    = switch_cfg_i.phase;
      shadow_d.gain     = switch_cfg_i.gain;
    end

    if (window_q) begin
      interp_d  = window_interp_q;
      cadence_d = window_cadence_q;
    end
  end

  // Ratio for the next frame window. Its inputs settle at a frame start or
  // earlier, at least START_OFFSET cycles before the window opens, so two
  // register stages are enough.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_interp_q  <= ratio_t'(1);
      window_cadence_q <= CADENCE_RESET;
      window_phase_q   <= CADENCE_W'(1);
    end else begin
      if (switch_window_i) begin
        window_interp_q  <= switch_cfg_i.interp;
        window_cadence_q <= CADENCE_W'(switch_cfg_i.decim) << rate_shift(switch_cfg_i.rate);
      end else begin
        window_interp_q  <= shadow_q.interp;
        window_cadence_q <= CADENCE_W'(shadow_q.decim) << rate_shift(shadow_q.rate);
      end
      if (CADENCE_W'(window_interp_q) >= window_cadence_q) begin
        window_phase_q <= CADENCE_W'(window_interp_q) - window_cadence_q;
      end else begin
        window_phase_q <= CADENCE_W'(window_interp_q);
      end
    end
  end

  // Cadence
  always_comb begin
    counting_d                   = counting_q;
    countdown_d                  = countdown_q;
    open_d                       = open_q;
    remain_d                     = remain_q;
    phase_d                      = phase_q;
    first_d                      = first_q;

    window_start                 = window_q;
    loading                      = frame_start_i && ((state_q == ST_RUN) || (state_d == ST_RUN));
    strobe                       = 1'b0;
    early                        = 1'b0;
    late                         = 1'b0;

    // The countdown runs on when it is not counting, where its value does not
    // matter, and its halves decrement in parallel
    countdown_d[COUNT_LOW_W-1:0] = countdown_q[COUNT_LOW_W-1:0] - COUNT_LOW_W'(1);
    if (countdown_q[COUNT_LOW_W-1:0] == '0) begin
      countdown_d[START_W-1:COUNT_LOW_W] = countdown_q[START_W-1:COUNT_LOW_W] - COUNT_HIGH_W'(1);
    end
    if (window_start) begin
      counting_d = 1'b0;
    end
    // The frame start only stops the countdown. It is loaded in the next
    // cycle, to keep the arm frame compare off the countdown's wide mux.
    if (load_q) begin
      counting_d  = 1'b1;
      countdown_d = start_load_q;
    end
    if (loading) begin
      counting_d = 1'b0;
    end

    // Accumulator of L modulo M x cps, which starts each window from the
    // window's own ratio
    if (window_start) begin
      strobe   = 1'b1;
      early    = !first_q && open_q;
      late     = !first_q && !open_q && !last_q;
      first_d  = 1'b0;
      open_d   = (period_i > period_t'(1));
      remain_d = period_i - period_t'(1);
      phase_d  = window_phase_q;
    end else if (open_q) begin
      strobe   = (phase_q < CADENCE_W'(interp_q));
      open_d   = (remain_q > period_t'(1));
      remain_d = remain_q - period_t'(1);
      if (phase_q + CADENCE_W'(interp_q) >= cadence_q) begin
        phase_d = phase_q + CADENCE_W'(interp_q) - cadence_q;
      end else begin
        phase_d = phase_q + CADENCE_W'(interp_q);
      end
    end

    last_d = open_q && !window_start && (remain_q == period_t'(1));

    if (!running_q) begin
      strobe = 1'b0;
    end
    if (!active_q) begin
      counting_d = 1'b0;
      open_d     = 1'b0;
      last_d     = 1'b0;
      first_d    = 1'b1;
    end

    // The countdown reaches zero in the next cycle
    if (load_q) begin
      window_d = counting_d && (start_load_q == '0);
    end else begin
      window_d = counting_d && (countdown_q == START_W'(1));
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      active_q      <= 1'b0;
      running_q     <= 1'b0;
      run_ack_q     <= 1'b0;
      clear_count_q <= '0;
      shadow_q      <= '0;
      interp_q      <= ratio_t'(1);
      cadence_q     <= CADENCE_RESET;
      start_load_q  <= '0;
      counting_q    <= 1'b0;
      countdown_q   <= '0;
      window_q      <= 1'b0;
      load_q        <= 1'b0;
      open_q        <= 1'b0;
      last_q        <= 1'b0;
      first_q       <= 1'b1;
      remain_q      <= '0;
      phase_q       <= '0;
    end else begin
      state_q       <= state_d;
      active_q      <= (state_d == ST_ARMED) || (state_d == ST_RUN);
      running_q     <= (state_d == ST_RUN);
      run_ack_q     <= (state_d != ST_IDLE);
      clear_count_q <= clear_count_d;
      shadow_q      <= shadow_d;
      interp_q      <= interp_d;
      cadence_q     <= cadence_d;
      start_load_q  <= start_load_d;
      counting_q    <= counting_d;
      countdown_q   <= countdown_d;
      window_q      <= window_d;
      load_q        <= loading;
      open_q        <= open_d;
      last_q        <= last_d;
      first_q       <= first_d;
      remain_q      <= remain_d;
      phase_q       <= phase_d;
    end
  end

  assign shadow_cfg_o   = shadow_q;
  assign fifo_flush_o   = (state_q == ST_IDLE) || (state_q == ST_CLEAR);
  assign active_o       = active_q;
  assign capture_o      = capture;
  assign arm_missed_o   = arm_missed;
  assign state_change_o = (state_d != state_q);
  assign strobe_o       = strobe;
  assign window_start_o = window_start;
  assign early_o        = early;
  assign late_o         = late;

  // The acknowledge crosses to the packet clock, so it leaves from a flop of
  // its own. A decode of the state bits could glitch low between two busy
  // states, and a captured dip would end a stop early on the packet side.
  assign run_ack_o      = run_ack_q;

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_ack_follows_run, !run_i && (state_q == ST_IDLE) |-> !run_ack_o,
      "align_cadence: acknowledge without run")

  `BBY_ASSERT_MESSAGE(a_strobe_only_running, strobe |-> state_q == ST_RUN,
      "align_cadence: strobe outside a run")

  `BBY_ASSERT_MESSAGE(a_state_copies,
      (active_q == ((state_q == ST_ARMED) || (state_q == ST_RUN)))
      && (running_q == (state_q == ST_RUN)), "align_cadence: state flags differ from the state")

  `BBY_ASSERT_MESSAGE(a_ack_register, run_ack_q == (state_q != ST_IDLE),
      "align_cadence: acknowledge register differs from the state")

  `BBY_ASSERT_MESSAGE(a_window_at_zero, window_q == (counting_q && (countdown_q == '0)),
      "align_cadence: frame window out of step with its countdown")

  `BBY_ASSERT_MESSAGE(a_one_output_per_cycle, open_q |-> CADENCE_W'(interp_q) <= cadence_q,
      "align_cadence: cadence ratio gives more than one output per cycle")

  // Frame pulses
  `BBY_COVER(c_early_pulse, window_start && early)
  `BBY_COVER(c_late_pulse, window_start && late)
  // verilog_format: on

endmodule
