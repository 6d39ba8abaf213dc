// Payload protection registers: error log, error injection and its outcome
//
// The log keeps the first uncorrectable word after a clear, and a word that
// meets the clearing write is logged rather than lost. An injection is armed
// by a write, offered to the parsers until one takes it, and ends with a done
// or missed pulse, which clears ARM and sets ECC_STATUS.
`include "bby_assert.svh"

module bby_csr_ecc
  import bby_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Register access
    input  logic                         setup_i,
    input  logic        [APB_DATA_W-1:0] data_i,
    input  logic                         log_write_i,
    input  logic                         inject_write_i,
    input  logic                         status_write_i,
    output logic                         inject_refuse_o,
    output logic        [APB_DATA_W-1:0] log_word_o,
    output logic        [APB_DATA_W-1:0] inject_word_o,
    output logic        [APB_DATA_W-1:0] status_word_o,
    // Cell buffer reads
    input  logic                         log_valid_i,
    input  ecc_log_t                     log_i,
    // Parsers
    output ecc_inject_t                  inject_o,
    input  logic        [ NUM_PORTS-1:0] taken_i,
    input  logic        [ NUM_PORTS-1:0] done_i,
    input  logic        [ NUM_PORTS-1:0] missed_i
);

  localparam int unsigned LOG_W = $bits(ecc_log_t);
  localparam int unsigned LOG_VALID_BIT = 31;

  // ECC_INJECT holds the fields below ARM in the order of ecc_inject_t, so
  // bits 24:0 of the register are the struct without its arm bit.
  localparam int unsigned FIELDS_W = $bits(ecc_inject_t) - 1;
  localparam int unsigned BIT_A_LSB = 0;
  localparam int unsigned BIT_B_LSB = 8;
  localparam int unsigned DOUBLE_BIT = 16;
  localparam int unsigned CELL_LSB = 19;
  localparam int unsigned ARM_BIT = 31;
  localparam int unsigned CODE_BIT_MAX = CODE_W - 1;
  localparam int unsigned CELL_MAX = MAX_FRAME_CELLS - 1;

  localparam int unsigned STATUS_INJECTED = 0;
  localparam int unsigned STATUS_MISSED = 1;
  localparam int unsigned STATUS_W = 2;

  // Write checks of ECC_INJECT
  logic arm_q;
  logic arm_at_setup_q;
  logic arm_request;
  logic [CODE_BIT_W-1:0] bit_a;
  logic [CODE_BIT_W-1:0] bit_b;
  logic [CELL_INDEX_W-1:0] cell_number;

  assign arm_request = data_i[ARM_BIT];
  assign bit_a = data_i[BIT_A_LSB+:CODE_BIT_W];
  assign bit_b = data_i[BIT_B_LSB+:CODE_BIT_W];
  assign cell_number = data_i[CELL_LSB+:CELL_INDEX_W];
  assign inject_refuse_o = arm_request && (arm_at_setup_q
      || (bit_a > CODE_BIT_W'(CODE_BIT_MAX)) || (cell_number > CELL_INDEX_W'(CELL_MAX))
      || (data_i[DOUBLE_BIT] && ((bit_b > CODE_BIT_W'(CODE_BIT_MAX)) || (bit_b == bit_a))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_at_setup_q <= 1'b0;
    end else if (setup_i) begin
      arm_at_setup_q <= arm_q;
    end
  end

  // Injection state. A write of ARM = 0 withdraws only an injection that no
  // parser has taken. A parser reports its take a cycle after the first beat,
  // so a take that arrives in the cycle after a withdrawal belongs to a frame
  // that started before it, and it puts ARM back.
  logic [FIELDS_W-1:0] fields_q;
  logic taken_q;
  logic arm_seen_q;
  logic arm_d;
  logic taken_d;
  logic take;
  logic finish;
  logic withdrawn_q;

  assign take   = (|taken_i) && (arm_q || withdrawn_q);
  assign finish = |(done_i | missed_i);

  always_comb begin
    arm_d   = arm_q || take;
    taken_d = taken_q || take;
    if (inject_write_i) begin
      if (arm_request) begin
        arm_d   = 1'b1;
        taken_d = 1'b0;
      end else if (!taken_d) begin
        arm_d = 1'b0;
      end
    end
    if (finish) begin
      arm_d   = 1'b0;
      taken_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_q   <= '0;
      arm_q      <= 1'b0;
      taken_q    <= 1'b0;
      arm_seen_q <= 1'b0;
      withdrawn_q <= 1'b0;
    end else begin
      if (inject_write_i) begin
        fields_q <= data_i[FIELDS_W-1:0];
      end
      arm_q      <= arm_d;
      taken_q    <= taken_d;
      arm_seen_q <= arm_q;
      withdrawn_q <= inject_write_i && !arm_request && arm_q && !taken_d;
    end
  end

  // The parsers see ARM one cycle after it is set, so a frame that starts in
  // the cycle the arming write completes is never taken. A withdrawal reaches
  // them at once.
  assign inject_o = ecc_inject_t'({arm_q && arm_seen_q && !taken_q, fields_q});

  // Outcome, an event wins over a clear in the same cycle
  logic [STATUS_W-1:0] status_q;
  logic [STATUS_W-1:0] status_set;

  assign status_set[STATUS_INJECTED] = |done_i;
  assign status_set[STATUS_MISSED]   = |missed_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~(status_write_i ? data_i[STATUS_W-1:0] : '0)) | status_set;
    end
  end

  // Error log, fed from a register so the cell buffer's output sees one load
  logic event_q;
  ecc_log_t event_log_q;
  logic log_valid_q;
  ecc_log_t log_q;
  logic log_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q     <= 1'b0;
      event_log_q <= '0;
    end else begin
      event_q <= log_valid_i;
      if (log_valid_i) begin
        event_log_q <= log_i;
      end
    end
  end

  assign log_clear = log_write_i && data_i[LOG_VALID_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end else if (event_q && (!log_valid_q || log_clear)) begin
      log_valid_q <= 1'b1;
      log_q       <= event_log_q;
    end else if (log_clear) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end
  end

  // Read words
  always_comb begin
    log_word_o                  = '0;
    log_word_o[LOG_W-1:0]       = log_q;
    log_word_o[LOG_VALID_BIT]   = log_valid_q;

    inject_word_o               = '0;
    inject_word_o[FIELDS_W-1:0] = fields_q;
    inject_word_o[ARM_BIT]      = arm_q;

    status_word_o               = APB_DATA_W'(status_q);
  end

  // verilog_format: off
  `BBY_ASSERT_INIT(a_fields_fit, FIELDS_W <= ARM_BIT && LOG_W <= LOG_VALID_BIT,
      "bby_csr_ecc register fields overlap")

  `BBY_ASSERT(a_events_known,
      !$isunknown({log_valid_i, taken_i, done_i, missed_i})
      && (log_valid_i -> !$isunknown(log_i)))

  // Parser handshake: one take per arming, then exactly one outcome
  `BBY_ASSERT(a_take_offered,
      |taken_i |-> $past(inject_o.arm) && $onehot(taken_i) && taken_i[$past(inject_o.port)])
  `BBY_ASSERT(a_outcome_after_take,
      finish |-> arm_q && taken_q && $onehot(done_i | missed_i))
  `BBY_ASSERT(a_offer_ends_on_take, take |=> !inject_o.arm)
  `BBY_ASSERT(a_armed_only_by_write,
      $rose(arm_q) |-> $past(inject_write_i && arm_request) || $past(take))
  `BBY_ASSERT(a_taken_armed, taken_q |-> arm_q)

  `BBY_COVER(c_withdraw_meets_take, inject_write_i && !arm_request && take)
  `BBY_COVER(c_take_after_withdraw, take && withdrawn_q)
  `BBY_COVER(c_finish_meets_write, inject_write_i && finish)
  `BBY_COVER(c_log_meets_clear, event_q && log_valid_q && log_clear)
  // verilog_format: on

endmodule
