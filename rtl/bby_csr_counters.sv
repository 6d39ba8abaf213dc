// Stream, port and buffer event counters with a two-stage read port and the high-word latch
//
// Events are registered once and then added to their counters, so a count
// shows up two cycles after its event. A read selects within each group in
// the first stage and across groups in the second, where the pending carry of
// the chosen counter is applied. A latch request stores the high word of the
// value on the read port, which later reads of the same counter return in
// place of the live high word.
`include "bby_assert.svh"

module bby_csr_counters
  import bby_pkg::*;
#(
    parameter int unsigned STREAM_COUNTERS = 16,
    parameter int unsigned INDEX_SEL_W = 4,
    parameter int unsigned WORD_W = APB_DATA_W
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Events
    input  logic                                  class_valid_i,
    input  stream_t                               class_stream_i,
    input  arrival_class_e                        class_i,
    input  logic                                  zero_valid_i,
    input  stream_t                               zero_stream_i,
    input  logic           [         INDEX_W-1:0] zero_count_i,
    input  logic                                  discard_valid_i,
    input  stream_t                               discard_stream_i,
    input  radio_event_t   [     NUM_STREAMS-1:0] radio_event_i,
    input  logic           [       NUM_PORTS-1:0] rx_outcome_valid_i,
    input  rx_outcome_e    [       NUM_PORTS-1:0] rx_outcome_i,
    input  logic           [     ECC_COUNT_W-1:0] ecc_corrected_i,
    input  logic           [     ECC_COUNT_W-1:0] ecc_uncorrectable_i,
    input  logic                                  ecc_zeroed_valid_i,
    input  stream_t                               ecc_zeroed_stream_i,
    input  logic           [            LANE_W:0] ecc_zeroed_count_i,
    input  logic                                  reasm_event_valid_i,
    input  stream_t                               reasm_event_stream_i,
    input  reasm_event_e                          reasm_event_i,
    // Read port, words two cycles after the select
    input  logic                                  read_global_i,
    input  logic                                  read_port_i,
    input  logic           [        STREAM_W-1:0] read_group_i,
    input  logic           [     INDEX_SEL_W-1:0] read_index_i,
    input  logic                                  read_latch_i,
    output logic           [          WORD_W-1:0] read_low_o,
    output logic           [COUNTER_W-WORD_W-1:0] read_high_o
);

  localparam int unsigned HALF_W = COUNTER_W / 2;
  localparam int unsigned HIGH_W = COUNTER_W - WORD_W;
  localparam int unsigned COUNT_ZERO = ARRIVAL_CLASSES;
  localparam int unsigned COUNT_DISCARD = ARRIVAL_CLASSES + 1;
  localparam int unsigned COUNT_LAST_GUARD = ARRIVAL_CLASSES + 2;
  localparam int unsigned COUNT_SATURATED = ARRIVAL_CLASSES + 3;
  localparam int unsigned COUNT_ALIGN_ERROR = ARRIVAL_CLASSES + 4;
  localparam int unsigned COUNT_ECC_ZEROED = ARRIVAL_CLASSES + 5;
  localparam int unsigned COUNT_REASSEMBLED = ARRIVAL_CLASSES + 6;
  localparam int unsigned COUNT_FRAGMENTS_DROPPED = ARRIVAL_CLASSES + 7;
  localparam int unsigned COUNT_ENTRIES_DROPPED = ARRIVAL_CLASSES + 8;
  localparam int unsigned GLOBAL_COUNTERS = 2;
  localparam int unsigned COUNT_CORRECTED = 0;
  localparam int unsigned COUNT_UNCORRECTABLE = 1;

  typedef struct packed {
    logic              carry;
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] low;
  } split_count_t;

  // Event register. Zero runs are sorted by stream here, so each sample
  // counter adds from a register of its own.
  logic class_valid_q;
  stream_t class_stream_q;
  arrival_class_e class_q;
  logic [NUM_STREAMS-1:0] zero_add_q;
  logic [NUM_STREAMS-1:0][INDEX_W-1:0] zero_count_q;
  logic discard_valid_q;
  stream_t discard_stream_q;
  radio_event_t [NUM_STREAMS-1:0] radio_event_q;
  logic [NUM_PORTS-1:0] rx_valid_q;
  rx_outcome_e [NUM_PORTS-1:0] rx_outcome_q;
  logic [GLOBAL_COUNTERS-1:0][ECC_COUNT_W-1:0] ecc_count_q;
  logic [NUM_STREAMS-1:0] zeroed_add_q;
  logic [NUM_STREAMS-1:0][LANE_W:0] zeroed_count_q;
  logic reasm_valid_q;
  stream_t reasm_stream_q;
  reasm_event_e reasm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_valid_q    <= 1'b0;
      class_stream_q   <= '0;
      class_q          <= CLASS_ON_TIME;
      zero_add_q       <= '0;
      zero_count_q     <= '0;
      discard_valid_q  <= 1'b0;
      discard_stream_q <= '0;
      radio_event_q    <= '0;
      rx_valid_q       <= '0;
      rx_outcome_q     <= {NUM_PORTS{RX_ACCEPTED}};
      ecc_count_q      <= '0;
      zeroed_add_q     <= '0;
      zeroed_count_q   <= '0;
      reasm_valid_q    <= 1'b0;
      reasm_stream_q   <= '0;
      reasm_q          <= REASM_NONE;
    end else begin
      class_valid_q  <= class_valid_i;
      class_stream_q <= class_stream_i;
      class_q        <= class_i;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        zero_add_q[s] <= zero_valid_i && (zero_stream_i == stream_t'(s));
        if (zero_valid_i && (zero_stream_i == stream_t'(s))) begin
          zero_count_q[s] <= zero_count_i;
        end
        zeroed_add_q[s] <= ecc_zeroed_valid_i && (ecc_zeroed_stream_i == stream_t'(s));
        if (ecc_zeroed_valid_i && (ecc_zeroed_stream_i == stream_t'(s))) begin
          zeroed_count_q[s] <= ecc_zeroed_count_i;
        end
      end
      discard_valid_q                  <= discard_valid_i;
      discard_stream_q                 <= discard_stream_i;
      radio_event_q                    <= radio_event_i;
      rx_valid_q                       <= rx_outcome_valid_i;
      rx_outcome_q                     <= rx_outcome_i;
      ecc_count_q[COUNT_CORRECTED]     <= ecc_corrected_i;
      ecc_count_q[COUNT_UNCORRECTABLE] <= ecc_uncorrectable_i;
      reasm_valid_q                    <= reasm_event_valid_i;
      reasm_stream_q                   <= reasm_event_stream_i;
      reasm_q                          <= reasm_event_i;
    end
  end

  // Stream counters
  split_count_t [NUM_STREAMS-1:0][STREAM_COUNTERS-1:0] stream_count;
  logic [NUM_STREAMS-1:0][STREAM_COUNTERS-1:0] stream_add;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < ARRIVAL_CLASSES; c++) begin
        stream_add[s][c] = class_valid_q && (class_stream_q == stream_t'(s))
            && (class_q == arrival_class_e'(c));
      end
      stream_add[s][COUNT_ZERO] = zero_add_q[s];
      stream_add[s][COUNT_DISCARD] = discard_valid_q && (discard_stream_q == stream_t'(s));
      stream_add[s][COUNT_LAST_GUARD] = radio_event_q[s].last_guard;
      stream_add[s][COUNT_SATURATED] = radio_event_q[s].saturated;
      stream_add[s][COUNT_ALIGN_ERROR] = radio_event_q[s].align_error;
      stream_add[s][COUNT_ECC_ZEROED] = zeroed_add_q[s];
      stream_add[s][COUNT_REASSEMBLED] = reasm_valid_q && (reasm_stream_q == stream_t'(s))
          && (reasm_q == REASM_DONE);
      stream_add[s][COUNT_FRAGMENTS_DROPPED] = reasm_valid_q && (reasm_stream_q == stream_t'(s))
          && (reasm_q == REASM_FRAGMENT_DROP);
      stream_add[s][COUNT_ENTRIES_DROPPED] = reasm_valid_q && (reasm_stream_q == stream_t'(s))
          && (reasm_q == REASM_ENTRY_DROP);
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    for (genvar c = 0; c < STREAM_COUNTERS; c++) begin : g_counter
      if (c == COUNT_ZERO) begin : g_samples
        bby_csr_counter #(
            .AMOUNT_W(INDEX_W)
        ) u_counter (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .add_i   (stream_add[s][c]),
            .amount_i(zero_count_q[s]),
            .low_o   (stream_count[s][c].low),
            .high_o  (stream_count[s][c].high),
            .carry_o (stream_count[s][c].carry)
        );
      end else if (c == COUNT_ECC_ZEROED) begin : g_zeroed
        bby_csr_counter #(
            .AMOUNT_W(LANE_W + 1)
        ) u_counter (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .add_i   (stream_add[s][c]),
            .amount_i(zeroed_count_q[s]),
            .low_o   (stream_count[s][c].low),
            .high_o  (stream_count[s][c].high),
            .carry_o (stream_count[s][c].carry)
        );
      end else begin : g_events
        bby_csr_counter #(
            .AMOUNT_W(1)
        ) u_counter (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .add_i   (stream_add[s][c]),
            .amount_i(1'b1),
            .low_o   (stream_count[s][c].low),
            .high_o  (stream_count[s][c].high),
            .carry_o (stream_count[s][c].carry)
        );
      end
    end
  end

  // Port counters
  split_count_t [NUM_PORTS-1:0][RX_OUTCOMES-1:0] port_count;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < RX_OUTCOMES; c++) begin : g_counter
      bby_csr_counter #(
          .AMOUNT_W(1)
      ) u_counter (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .add_i   (rx_valid_q[p] && (rx_outcome_q[p] == rx_outcome_e'(c))),
          .amount_i(1'b1),
          .low_o   (port_count[p][c].low),
          .high_o  (port_count[p][c].high),
          .carry_o (port_count[p][c].carry)
      );
    end
  end

  // Buffer word counters, up to four words a cycle
  split_count_t [GLOBAL_COUNTERS-1:0] global_count;

  for (genvar c = 0; c < GLOBAL_COUNTERS; c++) begin : g_global
    bby_csr_counter #(
        .AMOUNT_W(ECC_COUNT_W)
    ) u_counter (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .add_i   (|ecc_count_q[c]),
        .amount_i(ecc_count_q[c]),
        .low_o   (global_count[c].low),
        .high_o  (global_count[c].high),
        .carry_o (global_count[c].carry)
    );
  end

  // Read stage 1, within each group. The group is registered one-hot, so the
  // second stage selects with plain AND-OR terms and no decode of its own.
  split_count_t [NUM_STREAMS-1:0] stream_pick_d, stream_pick_q;
  split_count_t [NUM_PORTS-1:0] port_pick_d, port_pick_q;
  logic [NUM_STREAMS-1:0] read_stream_hot_d, read_stream_hot_q;
  logic [NUM_PORTS-1:0] read_port_hot_d, read_port_hot_q;
  split_count_t global_pick_d, global_pick_q;
  logic read_global_hot_q;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_pick_d[s] = '0;
      for (int c = 0; c < STREAM_COUNTERS; c++) begin
        if (read_index_i == INDEX_SEL_W'(c)) begin
          stream_pick_d[s] = stream_count[s][c];
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_pick_d[p] = '0;
      for (int c = 0; c < RX_OUTCOMES; c++) begin
        if (read_index_i == INDEX_SEL_W'(c)) begin
          port_pick_d[p] = port_count[p][c];
        end
      end
    end

    global_pick_d = global_count[read_index_i[0]];

    for (int s = 0; s < NUM_STREAMS; s++) begin
      read_stream_hot_d[s] = !read_global_i && !read_port_i && (read_group_i == STREAM_W'(s));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_port_hot_d[p] = !read_global_i && read_port_i
          && (read_group_i[PORT_W-1:0] == PORT_W'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_pick_q     <= '0;
      port_pick_q       <= '0;
      read_stream_hot_q <= '0;
      read_port_hot_q   <= '0;
      global_pick_q     <= '0;
      read_global_hot_q <= 1'b0;
    end else begin
      stream_pick_q     <= stream_pick_d;
      port_pick_q       <= port_pick_d;
      read_stream_hot_q <= read_stream_hot_d;
      read_port_hot_q   <= read_port_hot_d;
      global_pick_q     <= global_pick_d;
      read_global_hot_q <= read_global_i;
    end
  end

  // Read stage 2, across groups, carry applied
  localparam int unsigned QUARTER_W = HALF_W / 2;
  localparam int unsigned PICK_W = $bits(split_count_t);

  split_count_t group_pick;
  logic lower_ones;
  logic [HALF_W-1:0] high_sum;
  logic [COUNTER_W-1:0] read_value_q;

  always_comb begin
    group_pick = global_pick_q & {PICK_W{read_global_hot_q}};
    for (int s = 0; s < NUM_STREAMS; s++) begin
      group_pick = group_pick | (stream_pick_q[s] & {PICK_W{read_stream_hot_q[s]}});
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      group_pick = group_pick | (port_pick_q[p] & {PICK_W{read_port_hot_q[p]}});
    end
  end

  // The carry is added to the two quarters of the high half side by side,
  // because a single increment ripples through all of it and misses the
  // packet clock.
  assign lower_ones = &group_pick.high[QUARTER_W-1:0];
  assign high_sum[QUARTER_W-1:0] = group_pick.high[QUARTER_W-1:0] + QUARTER_W'(group_pick.carry);
  assign high_sum[HALF_W-1:QUARTER_W] = group_pick.high[HALF_W-1:QUARTER_W]
      + (HALF_W - QUARTER_W)'(group_pick.carry && lower_ones);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_value_q <= '0;
    end else begin
      read_value_q <= {high_sum, group_pick.low};
    end
  end

  // High-word latch, tagged with the select of the counter it belongs to
  localparam int unsigned TAG_W = 2 + STREAM_W + INDEX_SEL_W;

  logic [TAG_W-1:0] read_tag;
  logic [HIGH_W-1:0] latch_q;
  logic [TAG_W-1:0] latch_tag_q;
  logic latch_valid_q;

  assign read_tag = {read_global_i, read_port_i, read_group_i, read_index_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q       <= '0;
      latch_tag_q   <= '0;
      latch_valid_q <= 1'b0;
    end else if (read_latch_i) begin
      latch_q       <= read_value_q[COUNTER_W-1:WORD_W];
      latch_tag_q   <= read_tag;
      latch_valid_q <= 1'b1;
    end
  end

  assign read_low_o = read_value_q[WORD_W-1:0];
  assign read_high_o = (latch_valid_q && (latch_tag_q == read_tag)) ? latch_q :
      read_value_q[COUNTER_W-1:WORD_W];

  // verilog_format: off
  `BBY_ASSERT_INIT(a_stream_counters, STREAM_COUNTERS == COUNT_ENTRIES_DROPPED + 1,
      "bby_csr_counters: every stream counter of the map is placed")
  `BBY_ASSERT_INIT(a_index_select, STREAM_COUNTERS <= 2 ** INDEX_SEL_W,
      "bby_csr_counters: the read index is too narrow for the stream counters")
  `BBY_ASSERT(a_reasm_known,
      !$isunknown(reasm_event_valid_i)
      && (reasm_event_valid_i -> !$isunknown({reasm_event_stream_i, reasm_event_i})))
  `BBY_ASSERT(a_reasm_event, reasm_event_valid_i |-> reasm_event_i != REASM_NONE)
  `BBY_ASSERT(a_class_known,
      !$isunknown(class_valid_i) && (class_valid_i -> !$isunknown({class_stream_i, class_i})))
  `BBY_ASSERT(a_class_code, class_valid_i |-> (int'(class_i) < ARRIVAL_CLASSES))
  `BBY_ASSERT(a_outcome_code,
      (rx_outcome_valid_i[0] -> int'(rx_outcome_i[0]) < RX_OUTCOMES)
      && (rx_outcome_valid_i[NUM_PORTS-1] -> int'(rx_outcome_i[NUM_PORTS-1]) < RX_OUTCOMES))
  `BBY_ASSERT(a_zero_known,
      !$isunknown(zero_valid_i) && (zero_valid_i -> !$isunknown({zero_stream_i, zero_count_i})))
  `BBY_ASSERT(a_discard_known,
      !$isunknown(discard_valid_i) && (discard_valid_i -> !$isunknown(discard_stream_i)))
  `BBY_ASSERT(a_radio_event_known, !$isunknown(radio_event_i))
  `BBY_ASSERT(a_zeroed_known,
      !$isunknown(ecc_zeroed_valid_i)
      && (ecc_zeroed_valid_i -> !$isunknown({ecc_zeroed_stream_i, ecc_zeroed_count_i})))
  `BBY_ASSERT(a_zeroed_amount,
      ecc_zeroed_valid_i |-> ecc_zeroed_count_i != '0 && ecc_zeroed_count_i <= (LANE_W + 1)'(LANES))
  `BBY_ASSERT(a_word_counts,
      !$isunknown({ecc_corrected_i, ecc_uncorrectable_i})
      && ecc_corrected_i + ecc_uncorrectable_i <= (ECC_COUNT_W + 1)'(CELL_WORDS))
  `BBY_ASSERT(a_read_group_one_hot,
      $onehot0({read_stream_hot_q, read_port_hot_q, read_global_hot_q}))

  // A latch takes the value of the counter that has been selected since the read began
  `BBY_ASSERT(a_latch_select_held,
      read_latch_i |-> $stable(read_tag) && read_tag == $past(read_tag, 2))
  `BBY_ASSERT(a_latch_taken,
      read_latch_i |=> latch_valid_q && latch_q == $past(read_value_q[COUNTER_W-1:WORD_W])
      && latch_tag_q == $past(read_tag))
  `BBY_ASSERT(a_latch_held,
      !read_latch_i |=> $stable(latch_q) && $stable(latch_tag_q) && $stable(latch_valid_q))

  // A latched high word that the live count has moved past
  `BBY_COVER(c_counter_high_latched,
      latch_valid_q && latch_tag_q == read_tag && latch_q != read_value_q[COUNTER_W-1:WORD_W])
  // verilog_format: on

endmodule
