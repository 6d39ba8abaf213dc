// APB4 register block for configuration, stream control, status, interrupts and counters
//
// Every access takes the setup cycle and four access cycles, in which the
// address is captured, decoded with a first read selection, checked with a
// second read selection and answered while a write commits. The enable checks
// run all the time in bby_csr_enable_check, and the fixed access length keeps
// a commit at least three cycles ahead of the next check. A write that arms a
// switch holds five more wait states while bby_csr_switch checks its frame.
// Events from the datapath set status and interrupt bits and feed the counters.

`include "bby_assert.svh"

module bby_csr
  import bby_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    // APB4
    input  logic                                                         psel_i,
    input  logic                                                         penable_i,
    input  logic                                                         pwrite_i,
    input  logic           [     APB_ADDR_W-1:0]                         paddr_i,
    input  logic           [     APB_DATA_W-1:0]                         pwdata_i,
    input  logic           [     APB_STRB_W-1:0]                         pstrb_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [     APB_PROT_W-1:0]                         pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [     APB_DATA_W-1:0]                         prdata_o,
    output logic                                                         pready_o,
    output logic                                                         pslverr_o,
    // Configuration
    output stream_cfg_t    [    NUM_STREAMS-1:0]                         stream_cfg_o,
    output logic           [    NUM_STREAMS-1:0]                         stream_enable_o,
    // Hitless switch
    output logic           [    NUM_STREAMS-1:0]                         switch_armed_o,
    output switch_cfg_t    [    NUM_STREAMS-1:0]                         switch_cfg_o,
    output frame_t         [    NUM_STREAMS-1:0]                         switch_frame_o,
    output logic           [    NUM_STREAMS-1:0]                         switch_taken_o,
    output eaxc_entry_t    [      NUM_PORTS-1:0][EAXC_TABLE_ENTRIES-1:0] eaxc_table_o,
    output coef_t          [      COEF_SETS-1:0][          TAPS_MAX-1:0] coef_o,
    output logic           [      COEF_SETS-1:0][               TAP_W:0] tap_count_o,
    // Time base updates
    output period_t                                                      period_value_o,
    output logic                                                         period_update_o,
    output frame_t                                                       frame_load_value_o,
    output logic                                                         frame_load_update_o,
    input  logic                                                         timebase_update_busy_i,
    input  epoch_t                                                       epoch_i,
    input  time_t                                                        time_now_i,
    input  logic           [      TOD_SEC_W-1:0]                         tod_sec_i,
    input  logic           [     TOD_NSEC_W-1:0]                         tod_nsec_i,
    // Stream state and events
    input  logic           [    NUM_STREAMS-1:0]                         stream_stopped_i,
    input  logic           [      NUM_PORTS-1:0]                         rx_outcome_valid_i,
    input  rx_outcome_e    [      NUM_PORTS-1:0]                         rx_outcome_i,
    input  logic                                                         class_valid_i,
    input  stream_t                                                      class_stream_i,
    input  arrival_class_e                                               class_i,
    input  logic                                                         zero_valid_i,
    input  stream_t                                                      zero_stream_i,
    input  logic           [        INDEX_W-1:0]                         zero_count_i,
    input  logic                                                         discard_valid_i,
    input  stream_t                                                      discard_stream_i,
    input  radio_event_t   [    NUM_STREAMS-1:0]                         radio_event_i,
    // Fragment reassembly
    output logic                                                         reassembly_o,
    output logic           [REASM_TIMEOUT_W-1:0]                         reassembly_timeout_o,
    input  logic                                                         reasm_event_valid_i,
    input  stream_t                                                      reasm_event_stream_i,
    input  reasm_event_e                                                 reasm_event_i,
    // Cell buffer
    input  logic           [   CELL_COUNT_W-1:0]                         free_count_i,
    input  logic           [   CELL_COUNT_W-1:0]                         high_water_i,
    output logic                                                         high_water_clear_o,
    // Payload protection
    input  logic           [    ECC_COUNT_W-1:0]                         ecc_corrected_i,
    input  logic           [    ECC_COUNT_W-1:0]                         ecc_uncorrectable_i,
    input  logic                                                         ecc_log_valid_i,
    input  ecc_log_t                                                     ecc_log_i,
    input  logic                                                         ecc_zeroed_valid_i,
    input  stream_t                                                      ecc_zeroed_stream_i,
    input  logic           [           LANE_W:0]                         ecc_zeroed_count_i,
    output ecc_inject_t                                                  ecc_inject_o,
    input  logic           [      NUM_PORTS-1:0]                         inject_taken_i,
    input  logic           [      NUM_PORTS-1:0]                         inject_done_i,
    input  logic           [      NUM_PORTS-1:0]                         inject_missed_i,
    // Radio reset and interrupt
    input  logic                                                         radio_in_reset_i,
    output logic                                                         irq_o
);

  localparam int unsigned STREAM_COUNTERS = 16;
  localparam int unsigned IRQ_W = 10;
  localparam int unsigned HIGH_WORD_W = COUNTER_W - APB_DATA_W;
  localparam int unsigned GLOBAL_INDEX_W = 5;
  localparam int unsigned GLOBAL_REGS = 18;
  localparam int unsigned SWITCH_OFFSET_W = 2;
  localparam int unsigned SWITCH_REGS = 3;
  localparam int unsigned ARM_HOLD_CYCLES = 5;

  typedef enum logic [3:0] {
    REGION_NONE,
    REGION_GLOBAL,
    REGION_EAXC,
    REGION_TAPS,
    REGION_STREAM,
    REGION_SWITCH,
    REGION_COEF,
    REGION_STREAM_COUNT,
    REGION_PORT_COUNT,
    REGION_GLOBAL_COUNT
  } region_e;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_DECODE,
    APB_CHECK,
    APB_HOLD,
    APB_RESPOND,
    APB_DONE
  } apb_state_e;

  // Address map
  function automatic region_e decode_region(logic [APB_ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) begin
      return REGION_NONE;
    end else if (addr[APB_ADDR_W-1:8] == 8'h00) begin
      return (addr[7:2] < 6'(GLOBAL_REGS)) ? REGION_GLOBAL : REGION_NONE;
    end else if (addr[APB_ADDR_W-1:7] == 9'h002) begin
      return REGION_EAXC;
    end else if (addr[APB_ADDR_W-1:5] == 11'h010) begin
      return REGION_TAPS;
    end else if (addr[APB_ADDR_W-1:9] == 7'h02) begin
      if (!addr[5]) begin
        return REGION_STREAM;
      end
      return (addr[4:2] < 3'(SWITCH_REGS)) ? REGION_SWITCH : REGION_NONE;
    end else if (addr[APB_ADDR_W-1:11] == 5'h02) begin
      return (addr[7:2] < 6'(TAPS_MAX)) ? REGION_COEF : REGION_NONE;
    end else if (addr[APB_ADDR_W-1:11] == 5'h04) begin
      return (!addr[7] && (5'(addr[6:3]) < 5'(STREAM_COUNTERS))) ? REGION_STREAM_COUNT : REGION_NONE;
    end else if (addr[APB_ADDR_W-1:7] == 9'h050) begin
      return (addr[5:3] < 3'(RX_OUTCOMES)) ? REGION_PORT_COUNT : REGION_NONE;
    end else if (addr[APB_ADDR_W-1:4] == 12'h290) begin
      return REGION_GLOBAL_COUNT;
    end
    return REGION_NONE;
  endfunction

  // Access registers
  apb_state_e state_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic write_q;
  logic full_strobe_q;
  region_e region_q;
  logic error_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic pready_q;
  logic pslverr_q;
  logic [$clog2(ARM_HOLD_CYCLES)-1:0] hold_q;

  // Address fields
  logic [GLOBAL_INDEX_W-1:0] global_index;
  logic [PORT_W-1:0] eaxc_port;
  logic [EAXC_INDEX_W-1:0] eaxc_index;
  logic [COEF_SET_W-1:0] coef_set;
  logic [TAP_W-1:0] coef_tap;
  stream_t stream_index;
  logic [STREAM_REG_W-1:0] stream_offset;
  logic [SWITCH_OFFSET_W-1:0] switch_offset;
  logic counter_high;

  assign global_index  = addr_q[6:2];
  assign eaxc_port     = addr_q[6];
  assign eaxc_index    = addr_q[5:2];
  assign coef_set      = addr_q[12] ? addr_q[10:8] : addr_q[4:2];
  assign coef_tap      = addr_q[7:2];
  assign stream_index  = addr_q[8:6];
  assign stream_offset = addr_q[4:2];
  assign switch_offset = addr_q[3:2];
  assign counter_high  = addr_q[2];

  // Register state
  period_t period;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic irq_status_write;
  logic irq_enable_write;
  logic [APB_DATA_W-1:0] ecc_log_word;
  logic [APB_DATA_W-1:0] ecc_inject_word;
  logic [APB_DATA_W-1:0] ecc_status_word;
  logic ecc_inject_refuse;
  logic ecc_log_write;
  logic ecc_inject_write;
  logic ecc_status_write;

  // Stream control
  stream_cfg_t [NUM_STREAMS-1:0] stream_cfg;
  logic [NUM_STREAMS-1:0] stream_enable;
  logic [NUM_STREAMS-1:0] stream_stop;
  logic [NUM_STREAMS-1:0] stream_stop_event;
  logic [NUM_STREAMS-1:0] not_stopped;
  logic [COEF_SETS-1:0] set_in_use;
  logic [NUM_STREAMS-1:0] enable_ok;
  logic [COEF_SETS-1:0][TAP_W-1:0] coef_taps;
  logic busy;
  logic stream_refuse;
  logic stream_late_refuse;
  logic [APB_DATA_W-1:0] stream_word;
  logic commit;
  logic commit_ok;
  logic global_commit;
  logic eaxc_commit;
  logic stream_commit;
  logic switch_commit;
  logic taps_commit;
  logic coef_commit;
  logic radio_reset_event;
  logic align_error_event;
  logic arm_missed_event;

  // Hitless switch
  switch_cfg_t [NUM_STREAMS-1:0] switch_cfg;
  logic [NUM_STREAMS-1:0] switch_armed;
  logic [NUM_STREAMS-1:0] switch_counted;
  logic [NUM_STREAMS-1:0] switch_take;
  logic [NUM_STREAMS-1:0] switch_cancel;
  logic [NUM_STREAMS-1:0] switch_arm_write;
  logic arm_ok;
  logic [COEF_SETS-1:0] set_armed;
  logic switch_refuse;
  logic switch_arm_access;
  logic switch_arm_refuse;
  logic switch_late_refuse;
  logic [APB_DATA_W-1:0] switch_word;

  bby_csr_streams u_streams (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stream_i        (stream_index),
      .offset_i        (stream_offset),
      .data_i          (wdata_q),
      .write_i         (stream_commit),
      .enable_ok_i     (enable_ok),
      .refuse_o        (stream_refuse),
      .late_refuse_o   (stream_late_refuse),
      .read_word_o     (stream_word),
      .stream_stopped_i(stream_stopped_i),
      .radio_event_i   (radio_event_i),
      .radio_in_reset_i(radio_in_reset_i),
      .switch_take_i   (switch_take),
      .switch_cancel_i (switch_cancel),
      .switch_cfg_i    (switch_cfg),
      .stop_o          (stream_stop),
      .stop_event_o    (stream_stop_event),
      .stream_cfg_o    (stream_cfg),
      .stream_enable_o (stream_enable),
      .not_stopped_o   (not_stopped),
      .set_in_use_o    (set_in_use),
      .busy_o          (busy),
      .radio_reset_o   (radio_reset_event),
      .align_error_o   (align_error_event),
      .arm_missed_o    (arm_missed_event)
  );

  bby_csr_enable_check u_enable_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stream_cfg_i(stream_cfg),
      .tap_count_i (coef_taps),
      .period_i    (period),
      .frame_now_i (epoch_i.frame),
      .running_i   (not_stopped),
      .pending_i   (switch_cfg),
      .counted_i   (switch_counted),
      .stream_i    (stream_index),
      .capture_i   (switch_arm_write),
      .enable_ok_o (enable_ok),
      .arm_ok_o    (arm_ok)
  );

  bby_csr_switch #(
      .OFFSET_W(SWITCH_OFFSET_W)
  ) u_switch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stream_i      (stream_index),
      .offset_i      (switch_offset),
      .data_i        (wdata_q),
      .write_i       (switch_commit),
      .refuse_o      (switch_refuse),
      .arm_access_o  (switch_arm_access),
      .arm_refuse_o  (switch_arm_refuse),
      .late_refuse_o (switch_late_refuse),
      .read_word_o   (switch_word),
      .set_armed_o   (set_armed),
      .stream_cfg_i  (stream_cfg),
      .enable_i      (stream_enable),
      .stop_i        (stream_stop),
      .stop_event_i  (stream_stop_event),
      .arm_ok_i      (arm_ok),
      .epoch_i       (epoch_i),
      .time_now_i    (time_now_i),
      .radio_event_i (radio_event_i),
      .armed_o       (switch_armed),
      .counted_o     (switch_counted),
      .arm_write_o   (switch_arm_write),
      .switch_cfg_o  (switch_cfg),
      .switch_frame_o(switch_frame_o),
      .take_o        (switch_take),
      .cancel_o      (switch_cancel)
  );

  // Access sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= APB_IDLE;
      addr_q        <= '0;
      wdata_q       <= '0;
      write_q       <= 1'b0;
      full_strobe_q <= 1'b0;
      hold_q        <= '0;
    end else begin
      case (state_q)
        APB_IDLE: begin
          // An access whose setup cycle fell inside reset is taken up in its
          // access cycle, so the master is never left waiting.
          if (psel_i) begin
            state_q       <= APB_DECODE;
            addr_q        <= paddr_i;
            wdata_q       <= pwdata_i;
            write_q       <= pwrite_i;
            full_strobe_q <= (pstrb_i == '1);
          end
        end
        APB_DECODE:  state_q <= APB_CHECK;
        APB_CHECK: begin
          if (write_q && (region_q == REGION_SWITCH) && switch_arm_access) begin
            state_q <= APB_HOLD;
            hold_q  <= ($clog2(ARM_HOLD_CYCLES))'(ARM_HOLD_CYCLES - 1);
          end else begin
            state_q <= APB_RESPOND;
          end
        end
        APB_HOLD: begin
          if (hold_q == '0) begin
            state_q <= APB_RESPOND;
          end else begin
            hold_q <= hold_q - 1'b1;
          end
        end
        APB_RESPOND: state_q <= APB_DONE;
        default:     state_q <= APB_IDLE;
      endcase
    end
  end

  // Decode and first read selection
  logic [APB_DATA_W-1:0] global_word;
  logic global_refuse;
  logic global_read;
  logic [APB_DATA_W-1:0] eaxc_word;

  assign global_read = (state_q == APB_DECODE) && !write_q
      && (addr_q[APB_ADDR_W-1:7] == '0) && (addr_q[1:0] == 2'b00);

  bby_csr_global #(
      .ADDR_INDEX_W(GLOBAL_INDEX_W),
      .REGS        (GLOBAL_REGS),
      .IRQ_W       (IRQ_W)
  ) u_global (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .index_i               (global_index),
      .data_i                (wdata_q[PERIOD_W-1:0]),
      .capture_i             (state_q == APB_DECODE),
      .read_i                (global_read),
      .write_i               (global_commit),
      .refuse_o              (global_refuse),
      .read_word_o           (global_word),
      .running_i             (not_stopped),
      .busy_i                (busy),
      .radio_in_reset_i      (radio_in_reset_i),
      .frame_now_i           (epoch_i.frame),
      .tod_sec_i             (tod_sec_i),
      .tod_nsec_i            (tod_nsec_i),
      .free_count_i          (free_count_i),
      .high_water_i          (high_water_i),
      .irq_status_i          (irq_status),
      .irq_enable_i          (irq_enable),
      .ecc_log_word_i        (ecc_log_word),
      .ecc_inject_word_i     (ecc_inject_word),
      .ecc_status_word_i     (ecc_status_word),
      .ecc_inject_refuse_i   (ecc_inject_refuse),
      .irq_status_write_o    (irq_status_write),
      .irq_enable_write_o    (irq_enable_write),
      .ecc_log_write_o       (ecc_log_write),
      .ecc_inject_write_o    (ecc_inject_write),
      .ecc_status_write_o    (ecc_status_write),
      .high_water_clear_o    (high_water_clear_o),
      .period_o              (period),
      .period_update_o       (period_update_o),
      .frame_load_o          (frame_load_value_o),
      .frame_load_update_o   (frame_load_update_o),
      .timebase_update_busy_i(timebase_update_busy_i),
      .reassembly_o          (reassembly_o),
      .reassembly_timeout_o  (reassembly_timeout_o)
  );

  bby_csr_eaxc u_eaxc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .port_i     (eaxc_port),
      .index_i    (eaxc_index),
      .data_i     (wdata_q),
      .capture_i  (state_q == APB_DECODE),
      .write_i    (eaxc_commit),
      .read_word_o(eaxc_word),
      .table_o    (eaxc_table_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= REGION_NONE;
    end else if (state_q == APB_DECODE) begin
      region_q <= decode_region(addr_q);
    end
  end

  // Check and second read selection
  logic refuse;
  logic [APB_DATA_W-1:0] region_word_q;
  logic global_write_q;
  logic eaxc_write_q;
  logic stream_write_q;
  logic switch_write_q;
  logic taps_write_q;
  logic coef_write_q;
  logic [COEF_SETS-1:0] coef_select_q;

  always_comb begin
    case (region_q)
      REGION_GLOBAL:            refuse = global_refuse;
      REGION_EAXC:              refuse = 1'b0;
      REGION_TAPS, REGION_COEF: refuse = set_in_use[coef_set];
      REGION_STREAM:            refuse = stream_refuse;
      REGION_SWITCH:            refuse = switch_refuse;
      default:                  refuse = 1'b1;
    endcase
  end

  // The commit and the late refusal take the region and the coefficient set
  // from these flops, set in the check cycle, so the address decode and the
  // set select stay off the write enables of the register banks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_write_q <= 1'b0;
      eaxc_write_q   <= 1'b0;
      stream_write_q <= 1'b0;
      switch_write_q <= 1'b0;
      taps_write_q   <= 1'b0;
      coef_write_q   <= 1'b0;
      coef_select_q  <= '0;
    end else if (state_q == APB_CHECK) begin
      global_write_q <= write_q && (region_q == REGION_GLOBAL);
      eaxc_write_q   <= write_q && (region_q == REGION_EAXC);
      stream_write_q <= write_q && (region_q == REGION_STREAM);
      switch_write_q <= write_q && (region_q == REGION_SWITCH);
      taps_write_q   <= write_q && (region_q == REGION_TAPS);
      coef_write_q   <= write_q && (region_q == REGION_COEF);
      coef_select_q  <= COEF_SETS'(1) << coef_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q       <= 1'b0;
      region_word_q <= '0;
    end else if (state_q == APB_CHECK) begin
      error_q <= (region_q == REGION_NONE) || (write_q && (!full_strobe_q || refuse));
      if (region_q == REGION_EAXC) begin
        region_word_q <= eaxc_word;
      end else begin
        region_word_q <= global_word;
      end
    end else if ((state_q == APB_HOLD) && (hold_q == '0)) begin
      error_q <= error_q || switch_arm_refuse;
    end
  end

  // Answer and commit. A radio reset can start between the check and the
  // commit, so an enable is checked against BUSY once more here. Whatever a
  // switch makes armed or not is also judged here, from the commit cycle.
  logic late_error;
  logic read_counter_low;
  logic counter_region;
  logic [APB_DATA_W-1:0] counter_low_word;
  logic [HIGH_WORD_W-1:0] counter_high_word;
  logic [COEF_W-1:0] coef_word;
  logic [TAP_W-1:0] taps_word;
  logic [APB_DATA_W-1:0] read_word;

  assign late_error = (stream_write_q && stream_late_refuse)
      || (switch_write_q && switch_late_refuse)
      || ((taps_write_q || coef_write_q) && |(coef_select_q & set_armed));
  assign commit_ok = (state_q == APB_RESPOND) && !error_q;
  assign global_commit = commit_ok && global_write_q;
  assign eaxc_commit = commit_ok && eaxc_write_q;
  assign stream_commit = commit_ok && stream_write_q && !stream_late_refuse;
  assign switch_commit = commit_ok && switch_write_q && !switch_late_refuse;
  assign taps_commit = commit_ok && taps_write_q && !(|(coef_select_q & set_armed));
  assign coef_commit = commit_ok && coef_write_q && !(|(coef_select_q & set_armed));
  assign commit = global_commit || eaxc_commit || stream_commit || switch_commit || taps_commit
      || coef_commit;
  assign counter_region = (region_q == REGION_STREAM_COUNT) || (region_q == REGION_PORT_COUNT)
      || (region_q == REGION_GLOBAL_COUNT);
  assign read_counter_low = (state_q == APB_RESPOND) && !write_q && !error_q && counter_region
      && !counter_high;

  always_comb begin
    case (region_q)
      REGION_COEF:   read_word = APB_DATA_W'(coef_word);
      REGION_TAPS:   read_word = APB_DATA_W'(taps_word);
      REGION_STREAM: read_word = stream_word;
      REGION_SWITCH: read_word = switch_word;
      REGION_STREAM_COUNT, REGION_PORT_COUNT, REGION_GLOBAL_COUNT: begin
        read_word = counter_high ? APB_DATA_W'(counter_high_word) : counter_low_word;
      end
      default:       read_word = region_word_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else if (state_q == APB_RESPOND) begin
      prdata_q  <= (write_q || error_q) ? '0 : read_word;
      pready_q  <= 1'b1;
      pslverr_q <= error_q || late_error;
    end else begin
      prdata_q  <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end
  end

  // Interrupts
  bby_csr_irq #(
      .IRQ_W(IRQ_W)
  ) u_irq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .radio_reset_i     (radio_reset_event),
      .align_error_i     (align_error_event),
      .arm_missed_i      (arm_missed_event),
      .radio_event_i     (radio_event_i),
      .rx_outcome_valid_i(rx_outcome_valid_i),
      .rx_outcome_i      (rx_outcome_i),
      .uncorrectable_i   (|ecc_uncorrectable_i),
      .corrected_i       (|ecc_corrected_i),
      .switch_done_i     (|switch_take),
      .reassembly_drop_i (reasm_event_valid_i && (reasm_event_i == REASM_ENTRY_DROP)),
      .status_write_i    (irq_status_write),
      .enable_write_i    (irq_enable_write),
      .data_i            (wdata_q[IRQ_W-1:0]),
      .status_o          (irq_status),
      .enable_o          (irq_enable),
      .irq_o             (irq_o)
  );

  // Error log and injection
  bby_csr_ecc u_ecc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .setup_i        ((state_q == APB_IDLE) && psel_i),
      .data_i         (wdata_q),
      .log_write_i    (ecc_log_write),
      .inject_write_i (ecc_inject_write),
      .status_write_i (ecc_status_write),
      .inject_refuse_o(ecc_inject_refuse),
      .log_word_o     (ecc_log_word),
      .inject_word_o  (ecc_inject_word),
      .status_word_o  (ecc_status_word),
      .log_valid_i    (ecc_log_valid_i),
      .log_i          (ecc_log_i),
      .inject_o       (ecc_inject_o),
      .taken_i        (inject_taken_i),
      .done_i         (inject_done_i),
      .missed_i       (inject_missed_i)
  );

  // Coefficient sets
  bby_csr_coef u_coef (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .coef_write_i(coef_commit),
      .taps_write_i(taps_commit),
      .write_set_i (coef_set),
      .write_tap_i (coef_tap),
      .write_data_i(wdata_q[COEF_W-1:0]),
      .read_set_i  (coef_set),
      .read_tap_i  (coef_tap),
      .read_coef_o (coef_word),
      .read_taps_o (taps_word),
      .coef_o      (coef_o),
      .tap_count_o (coef_taps)
  );

  // Counters
  bby_csr_counters #(
      .STREAM_COUNTERS(STREAM_COUNTERS)
  ) u_counters (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .class_valid_i       (class_valid_i),
      .class_stream_i      (class_stream_i),
      .class_i             (class_i),
      .zero_valid_i        (zero_valid_i),
      .zero_stream_i       (zero_stream_i),
      .zero_count_i        (zero_count_i),
      .discard_valid_i     (discard_valid_i),
      .discard_stream_i    (discard_stream_i),
      .radio_event_i       (radio_event_i),
      .rx_outcome_valid_i  (rx_outcome_valid_i),
      .rx_outcome_i        (rx_outcome_i),
      .ecc_corrected_i     (ecc_corrected_i),
      .ecc_uncorrectable_i (ecc_uncorrectable_i),
      .ecc_zeroed_valid_i  (ecc_zeroed_valid_i),
      .ecc_zeroed_stream_i (ecc_zeroed_stream_i),
      .ecc_zeroed_count_i  (ecc_zeroed_count_i),
      .reasm_event_valid_i (reasm_event_valid_i),
      .reasm_event_stream_i(reasm_event_stream_i),
      .reasm_event_i       (reasm_event_i),
      .read_global_i       (addr_q[11] && addr_q[8]),
      .read_port_i         (addr_q[11]),
      .read_group_i        (addr_q[11] ? stream_t'(addr_q[6]) : addr_q[10:8]),
      .read_index_i        (addr_q[11] ? {1'b0, addr_q[5:3]} : addr_q[6:3]),
      .read_latch_i        (read_counter_low),
      .read_low_o          (counter_low_word),
      .read_high_o         (counter_high_word)
  );

  // Outputs
  always_comb begin
    for (int c = 0; c < COEF_SETS; c++) begin
      tap_count_o[c] = (TAP_W + 1)'(coef_taps[c]);
    end
  end

  assign prdata_o        = prdata_q;
  assign pready_o        = pready_q;
  assign pslverr_o       = pslverr_q;
  assign stream_cfg_o    = stream_cfg;
  assign stream_enable_o = stream_enable;
  assign switch_armed_o  = switch_armed;
  assign switch_cfg_o    = switch_cfg;
  assign switch_taken_o  = switch_take;
  assign period_value_o  = period;

  // verilog_format: off
  // APB protocol
  `BBY_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `BBY_ASSERT(a_access_stable,
      psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(paddr_i)
      && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `BBY_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i)
  `BBY_ASSERT(a_ready_bounded, psel_i && !penable_i |-> ##[1:9] pready_o)
  `BBY_ASSERT(a_error_with_ready, pslverr_o |-> pready_o)
  `BBY_ASSERT(a_outputs_known,
      !$isunknown({pready_o, pslverr_o, irq_o, stream_enable_o, period_update_o,
                   frame_load_update_o, high_water_clear_o, switch_armed_o, switch_taken_o}))
  `BBY_ASSERT(a_hold_only_to_arm,
      state_q == APB_HOLD |-> write_q && region_q == REGION_SWITCH && switch_arm_access)
  `BBY_ASSERT(a_read_data_known, pready_o && !pwrite_i |-> !$isunknown(prdata_o))
  `BBY_ASSERT(a_request_known,
      !$isunknown(psel_i) && (psel_i -> !$isunknown({penable_i, pwrite_i, paddr_i})))

  // Write flags of the commit
  `BBY_ASSERT(a_write_flags,
      state_q == APB_RESPOND |->
      {global_write_q, eaxc_write_q, stream_write_q, switch_write_q, taps_write_q, coef_write_q}
      == {write_q && region_q == REGION_GLOBAL, write_q && region_q == REGION_EAXC,
          write_q && region_q == REGION_STREAM, write_q && region_q == REGION_SWITCH,
          write_q && region_q == REGION_TAPS, write_q && region_q == REGION_COEF}
      && coef_select_q == (COEF_SETS'(1) << coef_set))

  // Counter latch
`ifndef SYNTHESIS
  logic read_counter_high;

  assign read_counter_high = !write_q && counter_region && counter_high;
`endif

  `BBY_ASSERT(a_latch_returned,
      (state_q == APB_RESPOND) && read_counter_high && !error_q
      |=> prdata_o == APB_DATA_W'($past(counter_high_word)))

  // Enable checks settle between a commit and the next check
`ifndef SYNTHESIS
  localparam int unsigned ENABLE_CHECK_LATENCY = 3;
  int unsigned since_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_commit <= ENABLE_CHECK_LATENCY;
    end else if (commit) begin
      since_commit <= 0;
    end else if (since_commit < ENABLE_CHECK_LATENCY) begin
      since_commit <= since_commit + 1;
    end
  end
`endif

  `BBY_ASSERT(a_check_settled, state_q == APB_CHECK |-> since_commit >= ENABLE_CHECK_LATENCY)

  // Time base handover, dropped by the crossing while the radio side is in reset
  `BBY_ASSERT(a_update_taken,
      (period_update_o || frame_load_update_o) && !radio_in_reset_i |=> timebase_update_busy_i)

  // Arms accepted and refused
  `BBY_COVER(c_arm_accepted, commit && region_q == REGION_SWITCH && switch_arm_access)
  `BBY_COVER(c_arm_refused,
      state_q == APB_RESPOND && write_q && region_q == REGION_SWITCH && switch_arm_access
      && (error_q || late_error))

  // Refused writes
  `BBY_COVER(c_write_refused,
      state_q == APB_RESPOND && write_q && region_q != REGION_NONE
      && (error_q || late_error))
  // verilog_format: on

endmodule
