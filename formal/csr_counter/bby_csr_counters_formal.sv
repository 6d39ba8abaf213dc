// Counter harness: one tracked 48-bit counter against a plain reference count.
// The reference adds the tracked counter's events straight from the inputs,
// one cycle late like the event register, so it equals the counter's value
// with its carry applied in every cycle. Reads of the tracked counter are
// checked two cycles after their select, and the high-word latch against a
// shadow of the value it was taken from. Nothing limits how far the counter
// has counted, so a proof covers both carries and the wrap at full width.
module bby_csr_counters_formal
  import bby_pkg::*;
#(
    parameter int unsigned STREAM_COUNTERS = 16,
    parameter int unsigned INDEX_SEL_W = 4,
    parameter int unsigned WORD_W = 32
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  tracked_global_i,
    input  logic                                  tracked_port_i,
    input  logic           [        STREAM_W-1:0] tracked_group_i,
    input  logic           [     INDEX_SEL_W-1:0] tracked_index_i,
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
    input  logic                                  read_global_i,
    input  logic                                  read_port_i,
    input  logic           [        STREAM_W-1:0] read_group_i,
    input  logic           [     INDEX_SEL_W-1:0] read_index_i,
    input  logic                                  read_latch_i,
    output logic           [          WORD_W-1:0] read_low_o,
    output logic           [COUNTER_W-WORD_W-1:0] read_high_o
);

  localparam int unsigned HALF_W = COUNTER_W / 2;
  localparam int unsigned TAG_W = 2 + STREAM_W + INDEX_SEL_W;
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

  typedef logic [COUNTER_W-1:0] value_t;

  bby_csr_counters #(
      .STREAM_COUNTERS(STREAM_COUNTERS),
      .INDEX_SEL_W    (INDEX_SEL_W),
      .WORD_W         (WORD_W)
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
      .read_global_i       (read_global_i),
      .read_port_i         (read_port_i),
      .read_group_i        (read_group_i),
      .read_index_i        (read_index_i),
      .read_latch_i        (read_latch_i),
      .read_low_o          (read_low_o),
      .read_high_o         (read_high_o)
  );

  // Tracked counter, fixed from reset on
  logic tracked_global;
  logic tracked_port;
  stream_t tracked_group;
  logic [INDEX_SEL_W-1:0] tracked_index;
  logic [TAG_W-1:0] tracked_tag;
  logic tracked_right;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked_global <= tracked_global_i;
      tracked_port   <= tracked_port_i;
      tracked_group  <= tracked_group_i;
      tracked_index  <= tracked_index_i;
    end
  end

  // The unit ignores the port and group bits of a global select, so they stay free here
  assign tracked_tag = {tracked_global, tracked_port, tracked_group, tracked_index};
  assign tracked_right = tracked_global ? int'(tracked_index) < GLOBAL_COUNTERS :
      tracked_port ? (int'(tracked_group) < NUM_PORTS && int'(tracked_index) < RX_OUTCOMES) :
      int'(tracked_index) < STREAM_COUNTERS;

  // Events of the tracked counter, decoded from the inputs
  logic [INDEX_W-1:0] amount;

  always_comb begin
    amount = '0;
    if (tracked_global) begin
      amount = INDEX_W'(int'(tracked_index) == COUNT_CORRECTED ? ecc_corrected_i :
          ecc_uncorrectable_i);
    end else if (tracked_port) begin
      if (rx_outcome_valid_i[tracked_group[PORT_W-1:0]]
          && int'(rx_outcome_i[tracked_group[PORT_W-1:0]]) == int'(tracked_index)) begin
        amount = INDEX_W'(1);
      end
    end else if (int'(tracked_index) < ARRIVAL_CLASSES) begin
      if (class_valid_i && class_stream_i == tracked_group
          && int'(class_i) == int'(tracked_index)) begin
        amount = INDEX_W'(1);
      end
    end else begin
      unique case (int'(tracked_index))
        COUNT_ZERO: begin
          if (zero_valid_i && zero_stream_i == tracked_group) begin
            amount = zero_count_i;
          end
        end
        COUNT_DISCARD: amount = INDEX_W'(discard_valid_i && discard_stream_i == tracked_group);
        COUNT_LAST_GUARD: amount = INDEX_W'(radio_event_i[tracked_group].last_guard);
        COUNT_SATURATED: amount = INDEX_W'(radio_event_i[tracked_group].saturated);
        COUNT_ALIGN_ERROR: amount = INDEX_W'(radio_event_i[tracked_group].align_error);
        COUNT_ECC_ZEROED: begin
          if (ecc_zeroed_valid_i && ecc_zeroed_stream_i == tracked_group) begin
            amount = INDEX_W'(ecc_zeroed_count_i);
          end
        end
        COUNT_REASSEMBLED: begin
          amount = INDEX_W'(reasm_event_valid_i && reasm_event_stream_i == tracked_group
              && reasm_event_i == REASM_DONE);
        end
        COUNT_FRAGMENTS_DROPPED: begin
          amount = INDEX_W'(reasm_event_valid_i && reasm_event_stream_i == tracked_group
              && reasm_event_i == REASM_FRAGMENT_DROP);
        end
        COUNT_ENTRIES_DROPPED: begin
          amount = INDEX_W'(reasm_event_valid_i && reasm_event_stream_i == tracked_group
              && reasm_event_i == REASM_ENTRY_DROP);
        end
        default: amount = '0;
      endcase
    end
  end

  // Reference count, and its values on the way to the read port
  logic [INDEX_W-1:0] amount_q;
  value_t reference_q;
  value_t [1:0] reference_past_q;
  logic [TAG_W-1:0] read_tag;
  logic [1:0][TAG_W-1:0] read_tag_past_q;

  assign read_tag = {read_global_i, read_port_i, read_group_i, read_index_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amount_q         <= '0;
      reference_q      <= '0;
      reference_past_q <= '0;
      read_tag_past_q  <= '0;
    end else begin
      amount_q         <= amount;
      reference_q      <= reference_q + COUNTER_W'(amount_q);
      reference_past_q <= {reference_past_q[0], reference_q};
      read_tag_past_q  <= {read_tag_past_q[0], read_tag};
    end
  end

  // Latch shadow: whether the last latch was the tracked counter's, and the
  // value whose low word was on the read port then
  logic   latched_q;
  value_t latched_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latched_q       <= 1'b0;
      latched_value_q <= '0;
    end else if (read_latch_i) begin
      latched_q       <= read_tag == tracked_tag;
      latched_value_q <= reference_past_q[1];
    end
  end

  // Unit state seen by the checks
  logic tracked_carry;
  value_t tracked_value;
  logic [HALF_W-1:0] tracked_high;
  logic [HALF_W-1:0] tracked_low;

  always_comb begin
    if (tracked_global) begin
      tracked_carry = u_counters.global_count[tracked_index[0]].carry;
      tracked_high  = u_counters.global_count[tracked_index[0]].high;
      tracked_low   = u_counters.global_count[tracked_index[0]].low;
    end else if (tracked_port) begin
      tracked_carry = u_counters.port_count[tracked_group[PORT_W-1:0]][tracked_index].carry;
      tracked_high  = u_counters.port_count[tracked_group[PORT_W-1:0]][tracked_index].high;
      tracked_low   = u_counters.port_count[tracked_group[PORT_W-1:0]][tracked_index].low;
    end else begin
      tracked_carry = u_counters.stream_count[tracked_group][tracked_index].carry;
      tracked_high  = u_counters.stream_count[tracked_group][tracked_index].high;
      tracked_low   = u_counters.stream_count[tracked_group][tracked_index].low;
    end
    tracked_value = {tracked_high + HALF_W'(tracked_carry), tracked_low};
  end

  // Checked relations
  logic read_tracked;
  logic value_right;
  logic read_right;
  logic pair_right;
  logic latch_state_right;
  logic latch_right;
  logic live_right;

  assign read_tracked = read_tag_past_q[1] == tracked_tag && read_tag_past_q[0] == tracked_tag
      && read_tag == tracked_tag;
  assign value_right = !tracked_right || tracked_value == reference_q;
  assign read_right = !tracked_right || !read_tracked
      || read_low_o == reference_past_q[1][WORD_W-1:0];
  assign pair_right = !tracked_right || !(read_latch_i && read_tag == tracked_tag)
      || read_low_o == reference_past_q[1][WORD_W-1:0];
  assign latch_state_right = !tracked_right || (latched_q == (u_counters.latch_valid_q
      && u_counters.latch_tag_q == tracked_tag)
      && (!latched_q || u_counters.latch_q == latched_value_q[COUNTER_W-1:WORD_W]));
  assign latch_right = !tracked_right || !(latched_q && read_tag == tracked_tag)
      || read_high_o == latched_value_q[COUNTER_W-1:WORD_W];
  assign live_right = !tracked_right || !read_tracked || latched_q
      || read_high_o == reference_past_q[1][COUNTER_W-1:WORD_W];

  // Proved properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_value : assert (value_right);
      p_read : assert (read_right);
      p_pair : assert (pair_right);
      p_latch_state : assert (latch_state_right);
      p_latch : assert (latch_right);
      p_live : assert (live_right);
    end
  end

`ifdef FORMAL
  // Reset at the start
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The register block holds the select from two cycles before a latch on
  logic select_held;

  assign select_held = !read_latch_i
      || (read_tag == read_tag_past_q[0] && read_tag == read_tag_past_q[1]);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (tracked_right);
    if (rst_ni) begin
      assume (select_held);
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      c_carry_read : cover (tracked_carry && read_tag == tracked_tag);
      c_latch_returned :
      cover (latched_q && read_tag == tracked_tag && reference_past_q[1] != latched_value_q
             && latched_value_q[HALF_W-1:0] > reference_past_q[1][HALF_W-1:0]);
      c_global_read : cover (tracked_global && read_tracked && read_low_o > WORD_W'(CELL_WORDS));
      c_global_latch_returned :
      cover (tracked_global && latched_q && read_tag == tracked_tag
             && reference_past_q[1] != latched_value_q);
      c_zeroed_read :
      cover (!tracked_global && !tracked_port && int'(tracked_index) == COUNT_ECC_ZEROED
             && read_tracked && read_low_o > WORD_W'(LANES));
      c_entries_dropped_read :
      cover (!tracked_global && !tracked_port && int'(tracked_index) == COUNT_ENTRIES_DROPPED
             && read_tracked && read_low_o > WORD_W'(2));
    end
  end
`else
  // Register block rule
  m_select_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      read_latch_i |-> read_tag == read_tag_past_q[0] && read_tag == read_tag_past_q[1]);

  // Properties
  p_value_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_right |-> tracked_value == reference_q);

  p_read_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_right && read_tracked |-> read_low_o == reference_past_q[1][WORD_W-1:0]);

  p_pair_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_right && read_latch_i && read_tag == tracked_tag
      |-> read_low_o == reference_past_q[1][WORD_W-1:0]);

  p_latch_state_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_right |-> latched_q == (u_counters.latch_valid_q
      && u_counters.latch_tag_q == tracked_tag)
      && (!latched_q || u_counters.latch_q == latched_value_q[COUNTER_W-1:WORD_W]));

  p_latch_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_right && latched_q && read_tag == tracked_tag
      |-> read_high_o == latched_value_q[COUNTER_W-1:WORD_W]);

  p_live_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_right && read_tracked && !latched_q
      |-> read_high_o == reference_past_q[1][COUNTER_W-1:WORD_W]);
`endif

endmodule
