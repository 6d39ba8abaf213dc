// Stream registers, ENABLE, sticky status and the stopped view
//
// A stream counts as stopped only when ENABLE has been clear for a few cycles
// and playout reports it stopped, so an enable that playout has not yet seen
// still blocks configuration writes. A radio reset or an arm-missed event
// clears ENABLE, and a radio reset holds BUSY until every stream has stopped.
// A taken switch is the only change to CFG and GAIN while a stream runs.
// Reads take two cycles from the address like the other register banks.
`include "bby_assert.svh"

module bby_csr_streams
  import bby_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Access, stable from the decode cycle to the commit
    input  stream_t                         stream_i,
    input  logic         [STREAM_REG_W-1:0] offset_i,
    input  logic         [  APB_DATA_W-1:0] data_i,
    input  logic                            write_i,
    input  logic         [ NUM_STREAMS-1:0] enable_ok_i,
    output logic                            refuse_o,
    output logic                            late_refuse_o,
    output logic         [  APB_DATA_W-1:0] read_word_o,
    // Datapath
    input  logic         [ NUM_STREAMS-1:0] stream_stopped_i,
    input  radio_event_t [ NUM_STREAMS-1:0] radio_event_i,
    input  logic                            radio_in_reset_i,
    // Switch
    input  logic         [ NUM_STREAMS-1:0] switch_take_i,
    input  logic         [ NUM_STREAMS-1:0] switch_cancel_i,
    input  switch_cfg_t  [ NUM_STREAMS-1:0] switch_cfg_i,
    output logic         [ NUM_STREAMS-1:0] stop_o,
    output logic         [ NUM_STREAMS-1:0] stop_event_o,
    // State
    output stream_cfg_t  [ NUM_STREAMS-1:0] stream_cfg_o,
    output logic         [ NUM_STREAMS-1:0] stream_enable_o,
    output logic         [ NUM_STREAMS-1:0] not_stopped_o,
    output logic         [   COEF_SETS-1:0] set_in_use_o,
    output logic                            busy_o,
    // Interrupt sources
    output logic                            radio_reset_o,
    output logic                            align_error_o,
    output logic                            arm_missed_o
);

  localparam int unsigned STOP_SETTLE = 8;

  // Register word index
  localparam logic [STREAM_REG_W-1:0] SREG_CFG = 0;
  localparam logic [STREAM_REG_W-1:0] SREG_EARLY_LIMIT = 1;
  localparam logic [STREAM_REG_W-1:0] SREG_LATE_LIMIT = 2;
  localparam logic [STREAM_REG_W-1:0] SREG_TIMING_ADVANCE = 3;
  localparam logic [STREAM_REG_W-1:0] SREG_ARM_FRAME = 4;
  localparam logic [STREAM_REG_W-1:0] SREG_GAIN = 5;
  localparam logic [STREAM_REG_W-1:0] SREG_ENABLE = 6;
  localparam logic [STREAM_REG_W-1:0] SREG_STATUS = 7;

  // Fields of CFG, ENABLE and STATUS
  localparam int unsigned CFG_RATE_LSB = 0;
  localparam int unsigned CFG_PACKING_LSB = 2;
  localparam int unsigned CFG_INTERP_LSB = 4;
  localparam int unsigned CFG_DECIM_LSB = 8;
  localparam int unsigned CFG_COEF_SET_LSB = 12;
  localparam int unsigned CFG_DELAY_DROP_LSB = 16;
  localparam int unsigned CFG_PHASE_LSB = 24;
  localparam int unsigned RATE_W = $bits(rate_e);
  localparam int unsigned PACKING_W = $bits(packing_e);
  localparam int unsigned ENABLE_BIT = 0;
  localparam int unsigned STATUS_STOPPED = 0;
  localparam int unsigned STATUS_ALIGN_ERROR = 1;
  localparam int unsigned STATUS_ARM_MISSED = 2;
  localparam int unsigned STATUS_SWITCH_DONE = 3;
  localparam int unsigned STATUS_SWITCH_CANCELLED = 4;

  typedef struct packed {
    stream_cfg_t cfg;
    logic        enable;
    logic        stopped;
    logic        align_error;
    logic        arm_missed;
    logic        switch_done;
    logic        switch_cancelled;
  } stream_view_t;

  stream_cfg_t [NUM_STREAMS-1:0] cfg_q;
  logic [NUM_STREAMS-1:0] enable_q;
  logic [NUM_STREAMS-1:0] align_error_q;
  logic [NUM_STREAMS-1:0] arm_missed_q;
  logic [NUM_STREAMS-1:0] switch_done_q;
  logic [NUM_STREAMS-1:0] switch_cancelled_q;
  logic [NUM_STREAMS-1:0] stopped_in_q;
  logic [NUM_STREAMS-1:0][STOP_SETTLE-1:0] enable_history_q;
  logic busy_q;
  logic [NUM_STREAMS-1:0] not_stopped;
  logic [NUM_STREAMS-1:0] stopped;

  // Stopped view
  always_comb begin
    set_in_use_o = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      not_stopped[s] = enable_q[s] || (|enable_history_q[s]) || !stopped_in_q[s];
      if (not_stopped[s]) begin
        set_in_use_o[cfg_q[s].coef_set] = 1'b1;
      end
    end
  end

  assign stopped = ~not_stopped;

  // Refusal of a write to this stream
  always_comb begin
    case (offset_i)
      SREG_ENABLE:
      refuse_o = data_i[ENABLE_BIT] && !(stopped[stream_i] && enable_ok_i[stream_i] && !busy_q);
      SREG_STATUS: refuse_o = 1'b0;
      default: refuse_o = !stopped[stream_i];
    endcase
  end

  // Events
  logic [NUM_STREAMS-1:0] arm_missed_event_q;
  logic [NUM_STREAMS-1:0] align_event_q;
  logic radio_in_reset_q;
  logic radio_reset_rise;

  // A radio reset already under way when the packet reset ends is not an event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_missed_event_q <= '0;
      align_event_q      <= '0;
      radio_in_reset_q   <= 1'b1;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        arm_missed_event_q[s] <= radio_event_i[s].arm_missed;
        align_event_q[s]      <= radio_event_i[s].align_error;
      end
      radio_in_reset_q <= radio_in_reset_i;
    end
  end

  assign radio_reset_rise = radio_in_reset_i && !radio_in_reset_q;
  assign late_refuse_o = (offset_i == SREG_ENABLE) && data_i[ENABLE_BIT]
      && (busy_q || radio_reset_rise);

  // Configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        cfg_q[s] <= '{
            rate: RATE_122M88,
            packing: PACK_16BIT,
            interp: ratio_t'(1),
            decim: ratio_t'(1),
            coef_set: '0,
            phase: '0,
            delay_drop: '0,
            early_limit: '0,
            late_limit: '0,
            timing_advance: '0,
            arm_frame: '0,
            gain: GAIN_UNITY
        };
      end
    end else begin
      // A take and a write never meet in one stream, because configuration
      // writes are refused while a stream runs.
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (switch_take_i[s]) begin
          cfg_q[s].rate     <= switch_cfg_i[s].rate;
          cfg_q[s].interp   <= switch_cfg_i[s].interp;
          cfg_q[s].decim    <= switch_cfg_i[s].decim;
          cfg_q[s].coef_set <= switch_cfg_i[s].coef_set;
          cfg_q[s].phase    <= switch_cfg_i[s].phase;
          cfg_q[s].gain     <= switch_cfg_i[s].gain;
        end
      end
      if (write_i) begin
        case (offset_i)
          SREG_CFG: begin
            cfg_q[stream_i].rate       <= rate_e'(data_i[CFG_RATE_LSB+:RATE_W]);
            cfg_q[stream_i].packing    <= packing_e'(data_i[CFG_PACKING_LSB+:PACKING_W]);
            cfg_q[stream_i].interp     <= data_i[CFG_INTERP_LSB+:RATIO_W];
            cfg_q[stream_i].decim      <= data_i[CFG_DECIM_LSB+:RATIO_W];
            cfg_q[stream_i].coef_set   <= data_i[CFG_COEF_SET_LSB+:COEF_SET_W];
            cfg_q[stream_i].delay_drop <= data_i[CFG_DELAY_DROP_LSB+:K_W];
            cfg_q[stream_i].phase      <= data_i[CFG_PHASE_LSB+:PHASE_W];
          end
          SREG_EARLY_LIMIT:    cfg_q[stream_i].early_limit <= data_i[LIMIT_W-1:0];
          SREG_LATE_LIMIT:     cfg_q[stream_i].late_limit <= data_i[LIMIT_W-1:0];
          SREG_TIMING_ADVANCE: cfg_q[stream_i].timing_advance <= data_i[TA_W-1:0];
          SREG_ARM_FRAME:      cfg_q[stream_i].arm_frame <= data_i[FRAME_W-1:0];
          SREG_GAIN:           cfg_q[stream_i].gain <= data_i[GAIN_W-1:0];
          default:             ;
        endcase
      end
    end
  end

  // ENABLE and sticky status, an event wins over a write in the same cycle
  logic [NUM_STREAMS-1:0] stream_write;
  logic [NUM_STREAMS-1:0] status_write;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_write[s] = write_i && (stream_i == stream_t'(s));
      status_write[s] = stream_write[s] && (offset_i == SREG_STATUS);
      stop_event_o[s] = radio_reset_rise || arm_missed_event_q[s];
      stop_o[s] = stop_event_o[s]
          || (stream_write[s] && (offset_i == SREG_ENABLE) && !data_i[ENABLE_BIT]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q           <= '0;
      align_error_q      <= '0;
      arm_missed_q       <= '0;
      switch_done_q      <= '0;
      switch_cancelled_q <= '0;
      enable_history_q   <= '0;
      stopped_in_q       <= '1;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (radio_reset_rise || arm_missed_event_q[s]) begin
          enable_q[s] <= 1'b0;
        end else if (stream_write[s] && (offset_i == SREG_ENABLE)) begin
          enable_q[s] <= data_i[ENABLE_BIT];
        end
        if (status_write[s]) begin
          align_error_q[s] <= (align_error_q[s] && !data_i[STATUS_ALIGN_ERROR]) || align_event_q[s];
          arm_missed_q[s] <= (arm_missed_q[s] && !data_i[STATUS_ARM_MISSED])
              || arm_missed_event_q[s];
          switch_done_q[s] <= (switch_done_q[s] && !data_i[STATUS_SWITCH_DONE]) || switch_take_i[s];
          switch_cancelled_q[s] <= (switch_cancelled_q[s] && !data_i[STATUS_SWITCH_CANCELLED])
              || switch_cancel_i[s];
        end else begin
          align_error_q[s]      <= align_error_q[s] || align_event_q[s];
          arm_missed_q[s]       <= arm_missed_q[s] || arm_missed_event_q[s];
          switch_done_q[s]      <= switch_done_q[s] || switch_take_i[s];
          switch_cancelled_q[s] <= switch_cancelled_q[s] || switch_cancel_i[s];
        end
        enable_history_q[s] <= {enable_history_q[s][STOP_SETTLE-2:0], enable_q[s]};
      end
      stopped_in_q <= stream_stopped_i;
    end
  end

  // Busy until the radio side is out of reset and every stream has stopped.
  // Busy follows the synchronized level, not only its rise, because a packet
  // reset inside a radio reset leaves the level high with no rise to see.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (radio_in_reset_i) begin
      busy_q <= 1'b1;
    end else if (&stopped && !radio_in_reset_q) begin
      busy_q <= 1'b0;
    end
  end

  // Read stage 1, the stream
  stream_view_t pick_q;
  logic [STREAM_REG_W-1:0] offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q   <= '0;
      offset_q <= '0;
    end else begin
      pick_q <= '{
          cfg: cfg_q[stream_i],
          enable: enable_q[stream_i],
          stopped: stopped[stream_i],
          align_error: align_error_q[stream_i],
          arm_missed: arm_missed_q[stream_i],
          switch_done: switch_done_q[stream_i],
          switch_cancelled: switch_cancelled_q[stream_i]
      };
      offset_q <= offset_i;
    end
  end

  // Read stage 2, the word
  logic [APB_DATA_W-1:0] word_d;
  logic [APB_DATA_W-1:0] word_q;

  always_comb begin
    word_d = '0;
    case (offset_q)
      SREG_CFG: begin
        word_d[CFG_RATE_LSB+:RATE_W]         = pick_q.cfg.rate;
        word_d[CFG_PACKING_LSB+:PACKING_W]   = pick_q.cfg.packing;
        word_d[CFG_INTERP_LSB+:RATIO_W]      = pick_q.cfg.interp;
        word_d[CFG_DECIM_LSB+:RATIO_W]       = pick_q.cfg.decim;
        word_d[CFG_COEF_SET_LSB+:COEF_SET_W] = pick_q.cfg.coef_set;
        word_d[CFG_DELAY_DROP_LSB+:K_W]      = pick_q.cfg.delay_drop;
        word_d[CFG_PHASE_LSB+:PHASE_W]       = pick_q.cfg.phase;
      end
      SREG_EARLY_LIMIT: word_d = APB_DATA_W'(pick_q.cfg.early_limit);
      SREG_LATE_LIMIT: word_d = APB_DATA_W'(pick_q.cfg.late_limit);
      SREG_TIMING_ADVANCE: word_d = APB_DATA_W'(pick_q.cfg.timing_advance);
      SREG_ARM_FRAME: word_d = APB_DATA_W'(pick_q.cfg.arm_frame);
      SREG_GAIN: word_d = APB_DATA_W'(pick_q.cfg.gain);
      SREG_ENABLE: word_d[ENABLE_BIT] = pick_q.enable;
      default: begin
        word_d[STATUS_STOPPED]          = pick_q.stopped;
        word_d[STATUS_ALIGN_ERROR]      = pick_q.align_error;
        word_d[STATUS_ARM_MISSED]       = pick_q.arm_missed;
        word_d[STATUS_SWITCH_DONE]      = pick_q.switch_done;
        word_d[STATUS_SWITCH_CANCELLED] = pick_q.switch_cancelled;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else begin
      word_q <= word_d;
    end
  end

  assign read_word_o     = word_q;
  assign stream_cfg_o    = cfg_q;
  assign stream_enable_o = enable_q;
  assign not_stopped_o   = not_stopped;
  assign busy_o          = busy_q;
  assign radio_reset_o   = radio_reset_rise;
  assign align_error_o   = |align_event_q;
  assign arm_missed_o    = |arm_missed_event_q;

  // verilog_format: off
  `BBY_ASSERT(a_inputs_known, !$isunknown({write_i, stream_stopped_i, radio_in_reset_i}))
  `BBY_ASSERT(a_align_event_kept,
      align_event_q != '0 |=> (align_error_q & $past(align_event_q)) == $past(align_event_q))
  `BBY_ASSERT(a_arm_event_kept,
      arm_missed_event_q != '0
      |=> (arm_missed_q & $past(arm_missed_event_q)) == $past(arm_missed_event_q))
  `BBY_ASSERT(a_busy_blocks_enable, busy_q |=> (enable_q & ~$past(enable_q)) == '0)

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_assert
    `BBY_ASSERT(a_stop_seen, $rose(enable_q[s]) |-> ##[1:STOP_SETTLE-1] !stopped_in_q[s])
    `BBY_ASSERT(a_config_frozen, not_stopped[s] && !switch_take_i[s] |=> $stable(cfg_q[s]))
    `BBY_ASSERT(a_take_copies,
        switch_take_i[s] |=> cfg_q[s].interp == $past(switch_cfg_i[s].interp)
        && cfg_q[s].decim == $past(switch_cfg_i[s].decim)
        && cfg_q[s].phase == $past(switch_cfg_i[s].phase)
        && cfg_q[s].gain == $past(switch_cfg_i[s].gain))
    `BBY_ASSERT(a_take_while_running, switch_take_i[s] |-> enable_q[s])
    `BBY_ASSERT(a_enable_only_when_stopped, $rose(enable_q[s]) |-> $past(stopped[s]))
  end
`endif
  // verilog_format: on

endmodule
