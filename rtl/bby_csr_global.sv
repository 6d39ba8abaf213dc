// Global registers, their read word and write checks, and the time base requests

`include "bby_assert.svh"

module bby_csr_global
  import bby_pkg::*;
#(
    parameter int unsigned ADDR_INDEX_W = 5,
    parameter int unsigned REGS    = 18,
    parameter int unsigned IRQ_W   = 10
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Access
    input  logic    [   ADDR_INDEX_W-1:0] index_i,
    input  logic    [       PERIOD_W-1:0] data_i,
    input  logic                          capture_i,
    input  logic                          read_i,
    input  logic                          write_i,
    output logic                          refuse_o,
    output logic    [     APB_DATA_W-1:0] read_word_o,
    // Register views
    input  logic    [    NUM_STREAMS-1:0] running_i,
    input  logic                          busy_i,
    input  logic                          radio_in_reset_i,
    input  frame_t                        frame_now_i,
    input  logic    [      TOD_SEC_W-1:0] tod_sec_i,
    input  logic    [     TOD_NSEC_W-1:0] tod_nsec_i,
    input  logic    [   CELL_COUNT_W-1:0] free_count_i,
    input  logic    [   CELL_COUNT_W-1:0] high_water_i,
    input  logic    [          IRQ_W-1:0] irq_status_i,
    input  logic    [          IRQ_W-1:0] irq_enable_i,
    input  logic    [     APB_DATA_W-1:0] ecc_log_word_i,
    input  logic    [     APB_DATA_W-1:0] ecc_inject_word_i,
    input  logic    [     APB_DATA_W-1:0] ecc_status_word_i,
    input  logic                          ecc_inject_refuse_i,
    // Writes to registers kept elsewhere
    output logic                          irq_status_write_o,
    output logic                          irq_enable_write_o,
    output logic                          ecc_log_write_o,
    output logic                          ecc_inject_write_o,
    output logic                          ecc_status_write_o,
    output logic                          high_water_clear_o,
    // Time base
    output period_t                       period_o,
    output logic                          period_update_o,
    output frame_t                        frame_load_o,
    output logic                          frame_load_update_o,
    input  logic                          timebase_update_busy_i,
    // Fragment reassembly
    output logic                          reassembly_o,
    output logic    [REASM_TIMEOUT_W-1:0] reassembly_timeout_o
);

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h4242_4A14;
  localparam period_t PERIOD_RESET = period_t'(4_915_200);
  localparam int unsigned PERIOD_MIN = 1024;
  localparam int unsigned TIMEOUT_MIN = 1024;
  localparam int unsigned TOD_HIGH_W = TOD_SEC_W - APB_DATA_W;

  // Word index
  localparam logic [ADDR_INDEX_W-1:0] REG_ID = 0;
  localparam logic [ADDR_INDEX_W-1:0] REG_FRAME_PERIOD = 1;
  localparam logic [ADDR_INDEX_W-1:0] REG_FRAME_LOAD = 2;
  localparam logic [ADDR_INDEX_W-1:0] REG_FRAME_NOW = 3;
  localparam logic [ADDR_INDEX_W-1:0] REG_TOD_SEC_LO = 4;
  localparam logic [ADDR_INDEX_W-1:0] REG_TOD_SEC_HI = 5;
  localparam logic [ADDR_INDEX_W-1:0] REG_TOD_NSEC = 6;
  localparam logic [ADDR_INDEX_W-1:0] REG_STATUS = 7;
  localparam logic [ADDR_INDEX_W-1:0] REG_FREE_CELLS = 8;
  localparam logic [ADDR_INDEX_W-1:0] REG_HIGH_WATER = 9;
  localparam logic [ADDR_INDEX_W-1:0] REG_IRQ_STATUS = 10;
  localparam logic [ADDR_INDEX_W-1:0] REG_IRQ_ENABLE = 11;
  localparam logic [ADDR_INDEX_W-1:0] REG_STREAM_STOPPED = 12;
  localparam logic [ADDR_INDEX_W-1:0] REG_ECC_LOG = 13;
  localparam logic [ADDR_INDEX_W-1:0] REG_ECC_INJECT = 14;
  localparam logic [ADDR_INDEX_W-1:0] REG_ECC_STATUS = 15;
  localparam logic [ADDR_INDEX_W-1:0] REG_REASSEMBLY = 16;
  localparam logic [ADDR_INDEX_W-1:0] REG_REASSEMBLY_TIMEOUT = 17;

  period_t period_q;
  frame_t frame_load_q;
  logic reassembly_q;
  logic [REASM_TIMEOUT_W-1:0] reassembly_timeout_q;
  logic period_request_q;
  logic load_request_q;
  logic update_sent_q;
  logic high_water_clear_q;
  logic update_active;
  logic [NUM_STREAMS-1:0] stopped;

  assign stopped = ~running_i;
  assign update_active = period_request_q || load_request_q || update_sent_q
      || timebase_update_busy_i;

  // ToD latch, taken in the cycle that samples the low word
  logic [TOD_HIGH_W-1:0] tod_high_q;
  logic [TOD_NSEC_W-1:0] tod_nsec_q;
  logic tod_high_valid_q;
  logic tod_low_read;

  assign tod_low_read = read_i && (index_i == REG_TOD_SEC_LO);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_high_q       <= '0;
      tod_nsec_q       <= '0;
      tod_high_valid_q <= 1'b0;
    end else if (tod_low_read) begin
      tod_high_q       <= tod_sec_i[TOD_SEC_W-1:APB_DATA_W];
      tod_nsec_q       <= tod_nsec_i;
      tod_high_valid_q <= 1'b1;
    end
  end

  // Read word
  logic [TOD_HIGH_W-1:0] tod_high_word;
  logic [TOD_NSEC_W-1:0] tod_nsec_word;
  logic [APB_DATA_W-1:0] global_word;
  logic [APB_DATA_W-1:0] global_word_q;

  assign tod_high_word = tod_high_valid_q ? tod_high_q : tod_sec_i[TOD_SEC_W-1:APB_DATA_W];
  assign tod_nsec_word = tod_high_valid_q ? tod_nsec_q : tod_nsec_i;

  always_comb begin
    case (index_i)
      REG_ID:                 global_word = BLOCK_ID;
      REG_FRAME_PERIOD:       global_word = APB_DATA_W'(period_q);
      REG_FRAME_LOAD:         global_word = APB_DATA_W'(frame_load_q);
      REG_FRAME_NOW:          global_word = APB_DATA_W'(frame_now_i);
      REG_TOD_SEC_LO:         global_word = tod_sec_i[APB_DATA_W-1:0];
      REG_TOD_SEC_HI:         global_word = APB_DATA_W'(tod_high_word);
      REG_TOD_NSEC:           global_word = APB_DATA_W'(tod_nsec_word);
      REG_STATUS:             global_word = APB_DATA_W'({update_active, busy_i});
      REG_FREE_CELLS:         global_word = APB_DATA_W'(free_count_i);
      REG_HIGH_WATER:         global_word = APB_DATA_W'(high_water_i);
      REG_IRQ_STATUS:         global_word = APB_DATA_W'(irq_status_i);
      REG_IRQ_ENABLE:         global_word = APB_DATA_W'(irq_enable_i);
      REG_STREAM_STOPPED:     global_word = APB_DATA_W'(stopped);
      REG_ECC_LOG:            global_word = ecc_log_word_i;
      REG_ECC_INJECT:         global_word = ecc_inject_word_i;
      REG_ECC_STATUS:         global_word = ecc_status_word_i;
      REG_REASSEMBLY:         global_word = APB_DATA_W'(reassembly_q);
      REG_REASSEMBLY_TIMEOUT: global_word = APB_DATA_W'(reassembly_timeout_q);
      default:                global_word = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_word_q <= '0;
    end else if (capture_i) begin
      global_word_q <= global_word;
    end
  end

  // Write checks
  always_comb begin
    case (index_i)
      REG_FRAME_PERIOD: begin
        refuse_o = (|running_i) || update_active || (data_i < PERIOD_W'(PERIOD_MIN));
      end
      // A load sent while the radio side is in reset would be lost there, so
      // it is refused until the reset has been seen to end and busy clears.
      REG_FRAME_LOAD: begin
        refuse_o = (|running_i) || update_active || busy_i || radio_in_reset_i;
      end
      REG_ECC_INJECT: refuse_o = ecc_inject_refuse_i;
      REG_REASSEMBLY: refuse_o = |running_i;
      REG_REASSEMBLY_TIMEOUT: begin
        refuse_o = data_i[REASM_TIMEOUT_W-1:0] < REASM_TIMEOUT_W'(TIMEOUT_MIN);
      end
      REG_HIGH_WATER, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ECC_LOG, REG_ECC_STATUS: begin
        refuse_o = 1'b0;
      end
      default: refuse_o = 1'b1;
    endcase
  end

  // Frame period, frame load and reassembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q             <= PERIOD_RESET;
      frame_load_q         <= '0;
      reassembly_q         <= 1'b0;
      reassembly_timeout_q <= REASM_TIMEOUT_W'(REASM_TIMEOUT_RESET);
    end else if (write_i) begin
      if (index_i == REG_FRAME_PERIOD) begin
        period_q <= data_i;
      end
      if (index_i == REG_FRAME_LOAD) begin
        frame_load_q <= data_i[FRAME_W-1:0];
      end
      if (index_i == REG_REASSEMBLY) begin
        reassembly_q <= data_i[0];
      end
      if (index_i == REG_REASSEMBLY_TIMEOUT) begin
        reassembly_timeout_q <= data_i[REASM_TIMEOUT_W-1:0];
      end
    end
  end

  // Time base updates, each held until the crossing has taken it
  logic period_write;
  logic load_write;

  assign period_write = write_i && (index_i == REG_FRAME_PERIOD);
  assign load_write = write_i && (index_i == REG_FRAME_LOAD);
  assign period_update_o = period_request_q && !timebase_update_busy_i;
  assign frame_load_update_o = load_request_q && !period_request_q && !timebase_update_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_request_q <= 1'b0;
      load_request_q   <= 1'b0;
      update_sent_q    <= 1'b0;
    end else begin
      period_request_q <= period_write || (period_request_q && !period_update_o);
      load_request_q   <= load_write || (load_request_q && !frame_load_update_o);
      update_sent_q    <= period_update_o || frame_load_update_o;
    end
  end

  // High-water restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_water_clear_q <= 1'b0;
    end else begin
      high_water_clear_q <= write_i && (index_i == REG_HIGH_WATER);
    end
  end

  assign irq_status_write_o   = write_i && (index_i == REG_IRQ_STATUS);
  assign irq_enable_write_o   = write_i && (index_i == REG_IRQ_ENABLE);
  assign ecc_log_write_o      = write_i && (index_i == REG_ECC_LOG);
  assign ecc_inject_write_o   = write_i && (index_i == REG_ECC_INJECT);
  assign ecc_status_write_o   = write_i && (index_i == REG_ECC_STATUS);
  assign high_water_clear_o   = high_water_clear_q;
  assign read_word_o          = global_word_q;
  assign period_o             = period_q;
  assign frame_load_o         = frame_load_q;
  assign reassembly_o         = reassembly_q;
  assign reassembly_timeout_o = reassembly_timeout_q;

  // verilog_format: off
  `BBY_ASSERT_INIT(a_index_range, REGS == int'(REG_REASSEMBLY_TIMEOUT) + 1,
      "bby_csr_global: REGS must count the word indices")
  `BBY_ASSERT_INIT(a_data_width, (FRAME_W <= PERIOD_W) && (REASM_TIMEOUT_W <= PERIOD_W),
      "bby_csr_global: every written field must fit in data_i")

  `BBY_ASSERT(a_tod_latch_taken,
      tod_low_read |=> tod_high_valid_q && tod_high_q == $past(tod_sec_i[TOD_SEC_W-1:APB_DATA_W])
      && tod_nsec_q == $past(tod_nsec_i))
  `BBY_ASSERT(a_tod_latch_held,
      !tod_low_read |=> $stable(tod_high_q) && $stable(tod_nsec_q) && $stable(tod_high_valid_q))

  // Time base writes. The crossing keeps its own copy of what it sends, so the
  // registers need only hold while a request of ours is open. A write checked
  // in the cycle before the crossing went busy (the period resend after a
  // reset) still commits, and its request waits until the crossing is free.
  // The access checks a write in the cycle before its commit.
  `BBY_ASSERT(a_request_value_held,
      period_request_q || load_request_q || update_sent_q
      |=> $stable(period_q) && $stable(frame_load_q))
  `BBY_ASSERT(a_write_checked_clear, period_write || load_write |-> $past(!update_active))
  `BBY_COVER(c_write_behind_crossing, (period_write || load_write) && timebase_update_busy_i)

  // REASSEMBLY only changes while every stream is stopped
  `BBY_ASSERT(a_reassembly_stopped, !$stable(reassembly_q) |-> $past(running_i) == '0)
  `BBY_ASSERT(a_timeout_minimum, reassembly_timeout_q >= REASM_TIMEOUT_W'(TIMEOUT_MIN))

  // A latched high word that the live ToD has moved past
  `BBY_COVER(c_tod_high_latched,
      read_i && index_i == REG_TOD_SEC_HI
      && tod_high_valid_q && tod_high_q != tod_sec_i[TOD_SEC_W-1:APB_DATA_W])
  // verilog_format: on

endmodule
