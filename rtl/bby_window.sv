// Arrival classification of accepted messages
//
// Descriptors of both ports are merged one per cycle and classed by time
// against the air time of their first sample. Messages on time by time go to
// reorder as inserts and take their class from its verdict, while every other
// class is final at once. Each descriptor gives exactly one class event, and
// every message but an inserted one has its chain returned.
`include "bby_assert.svh"

module bby_window
  import bby_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic           [  NUM_PORTS-1:0] desc_valid_i,
    input  msg_desc_t      [  NUM_PORTS-1:0] desc_i,
    output logic           [  NUM_PORTS-1:0] desc_ready_o,
    input  stream_cfg_t    [NUM_STREAMS-1:0] stream_cfg_i,
    input  logic           [NUM_STREAMS-1:0] stream_active_i,
    input  logic           [NUM_STREAMS-1:0] switch_armed_i,
    input  switch_cfg_t    [NUM_STREAMS-1:0] switch_cfg_i,
    input  frame_t         [NUM_STREAMS-1:0] switch_frame_i,
    input  logic           [NUM_STREAMS-1:0] switch_taken_i,
    input  epoch_t                           epoch_i,
    output logic                             ins_valid_o,
    output insert_req_t                      ins_o,
    input  logic                             ins_ready_i,
    input  logic                             ins_rsp_valid_i,
    input  insert_rsp_t                      ins_rsp_i,
    output logic                             ret_valid_o,
    output chain_t                           ret_chain_o,
    input  logic                             ret_ready_i,
    output logic                             class_valid_o,
    output stream_t                          class_stream_o,
    output arrival_class_e                   class_o,
    output logic           [NUM_STREAMS-1:0] busy_o
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int unsigned BUSY_W = 4;
  localparam int unsigned END_W = INDEX_W + 1;
  localparam int unsigned LOW_W = TIME_W / 2;
  localparam int unsigned HIGH_W = TIME_W - LOW_W;

  // Descriptor with the facts gathered while its air time is computed
  typedef struct packed {
    msg_desc_t          desc;
    rate_e              rate;
    logic [LIMIT_W-1:0] early_limit;
    logic [LIMIT_W-1:0] late_limit;
    period_t            period;
    time_t              early_bound;
    time_t              late_bound;
    logic               early_carry;
    logic               late_carry;
    logic [END_W-1:0]   sample_end;
    logic [INDEX_W-1:0] samples_in_frame;
    logic               misplaced;
  } side_t;

  typedef struct packed {
    stream_t        stream;
    seq_t           seq;
    msg_body_t      body;
    logic           on_time;
    arrival_class_e kind;
  } classed_t;

  // Port merge
  logic merge_turn_q;
  logic [QUEUE_COUNT_W-1:0] reserved_q;
  logic room;
  logic [NUM_PORTS-1:0] grant;
  logic accept;
  msg_desc_t accepted;

  assign room = (reserved_q < QUEUE_COUNT_W'(QUEUE_DEPTH));

  always_comb begin
    grant = '0;
    if (room) begin
      if (desc_valid_i[0] && (!desc_valid_i[1] || !merge_turn_q)) begin
        grant[0] = 1'b1;
      end else if (desc_valid_i[1]) begin
        grant[1] = 1'b1;
      end
    end
  end

  assign desc_ready_o = grant;
  assign accept = |grant;
  assign accepted = grant[1] ? desc_i[1] : desc_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_turn_q <= 1'b0;
    end else if (accept) begin
      merge_turn_q <= grant[0];
    end
  end

  // Epoch from the crossing
  //
  // We register the epoch on entry, as playout does, because its wires from
  // the crossing fan out to both units and would otherwise start the rate
  // choice and the frame distance. The window then takes a new epoch in the
  // same cycle as playout. Only the rate's boundary flags, which end in
  // flops, read the frame from these wires directly.
  epoch_t epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch_i;
    end
  end

  // Stage 0: descriptor and its stream's configuration
  logic t0_valid_q;
  msg_desc_t t0_desc_q;
  logic [TA_W-1:0] t0_timing_advance_q;
  logic [LIMIT_W-1:0] t0_early_limit_q;
  logic [LIMIT_W-1:0] t0_late_limit_q;
  side_t t0_side;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t0_valid_q <= 1'b0;
      t0_desc_q <= '0;
      t0_timing_advance_q <= '0;
      t0_early_limit_q <= '0;
      t0_late_limit_q <= '0;
    end else begin
      t0_valid_q <= accept;
      if (accept) begin
        t0_desc_q <= accepted;
        t0_timing_advance_q <= stream_cfg_i[accepted.stream].timing_advance;
        t0_early_limit_q <= stream_cfg_i[accepted.stream].early_limit;
        t0_late_limit_q <= stream_cfg_i[accepted.stream].late_limit;
      end
    end
  end

  // Rate of the descriptor's own frame
  rate_e t0_rate;

  bby_window_rate u_rate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stream_cfg_i   (stream_cfg_i),
      .stream_active_i(stream_active_i),
      .switch_armed_i (switch_armed_i),
      .switch_cfg_i   (switch_cfg_i),
      .switch_frame_i (switch_frame_i),
      .switch_taken_i (switch_taken_i),
      .frame_now_i    (epoch_q.frame),
      .frame_next_i   (epoch_i.frame),
      .pick_i         (accept),
      .pick_stream_i  (accepted.stream),
      .frame_i        (t0_desc_q.body.frame),
      .rate_o         (t0_rate)
  );

  always_comb begin
    t0_side             = '0;
    t0_side.desc        = t0_desc_q;
    t0_side.rate        = t0_rate;
    t0_side.early_limit = t0_early_limit_q;
    t0_side.late_limit  = t0_late_limit_q;
    t0_side.period      = epoch_q.period;
  end

  // Air time of the first sample
  logic  air_valid;
  time_t air_time;

  bby_airtime u_airtime (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (t0_valid_q),
      .frame_i   (t0_desc_q.body.frame),
      .index_i   (t0_desc_q.body.index),
      .rate_i    (t0_rate),
      .offset_i  ($signed({2'b00, t0_timing_advance_q})),
      .epoch_i   (epoch_q),
      .valid_o   (air_valid),
      .air_time_o(air_time)
  );

  // Side pipeline beside the air time unit
  side_t side_q[AIRTIME_LATENCY:1];
  side_t side_1;
  side_t side_2;

  // Bounds are added in two halves, low half first
  logic [LOW_W:0] early_low;
  logic [LOW_W:0] late_low;

  assign early_low = {1'b0, side_q[1].desc.arrival[LOW_W-1:0]} +
      {1'b0, side_q[1].early_limit[LOW_W-1:0]};
  assign late_low = {1'b0, side_q[1].desc.arrival[LOW_W-1:0]} +
      {1'b0, side_q[1].late_limit[LOW_W-1:0]};

  always_comb begin
    side_1 = side_q[1];
    side_1.early_bound = {side_q[1].desc.arrival[TIME_W-1:LOW_W], early_low[LOW_W-1:0]};
    side_1.late_bound = {side_q[1].desc.arrival[TIME_W-1:LOW_W], late_low[LOW_W-1:0]};
    side_1.early_carry = early_low[LOW_W];
    side_1.late_carry = late_low[LOW_W];
    side_1.sample_end = END_W'(side_q[1].desc.body.index) + END_W'(side_q[1].desc.body.count);
    side_1.samples_in_frame = INDEX_W'(side_q[1].period >> rate_shift(side_q[1].rate));
  end

  always_comb begin
    side_2 = side_q[2];
    side_2.misplaced = side_q[2].sample_end > END_W'(side_q[2].samples_in_frame);
    side_2.early_bound[TIME_W-1:LOW_W] = side_q[2].early_bound[TIME_W-1:LOW_W]
        + HIGH_W'(side_q[2].early_limit[LIMIT_W-1:LOW_W]) + HIGH_W'(side_q[2].early_carry);
    side_2.late_bound[TIME_W-1:LOW_W] = side_q[2].late_bound[TIME_W-1:LOW_W]
        + HIGH_W'(side_q[2].late_limit[LIMIT_W-1:LOW_W]) + HIGH_W'(side_q[2].late_carry);
  end

  always_ff @(posedge clk_i) begin
    side_q[1] <= t0_side;
    side_q[2] <= side_1;
    side_q[3] <= side_2;
    for (int k = 4; k <= AIRTIME_LATENCY; k++) begin
      side_q[k] <= side_q[k-1];
    end
  end

  // Lead against both limits, as signs of the air time minus each bound.
  // The subtractions are split in two halves to keep the carry chains short.
  logic margin_valid_q;
  stream_t margin_stream_q;
  seq_t margin_seq_q;
  msg_body_t margin_body_q;
  logic margin_misplaced_q;
  logic [HIGH_W-1:0] air_high_q;
  logic [HIGH_W-1:0] early_bound_high_q;
  logic [HIGH_W-1:0] late_bound_high_q;
  logic [LOW_W:0] early_low_q;
  logic [LOW_W:0] late_low_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_valid_q <= 1'b0;
    end else begin
      margin_valid_q <= air_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (air_valid) begin
      margin_stream_q <= side_q[AIRTIME_LATENCY].desc.stream;
      margin_seq_q <= side_q[AIRTIME_LATENCY].desc.seq;
      margin_body_q <= side_q[AIRTIME_LATENCY].desc.body;
      margin_misplaced_q <= side_q[AIRTIME_LATENCY].misplaced;
      air_high_q <= air_time[TIME_W-1:LOW_W];
      early_bound_high_q <= side_q[AIRTIME_LATENCY].early_bound[TIME_W-1:LOW_W];
      late_bound_high_q <= side_q[AIRTIME_LATENCY].late_bound[TIME_W-1:LOW_W];
      early_low_q <= {1'b0, air_time[LOW_W-1:0]}
                   - {1'b0, side_q[AIRTIME_LATENCY].early_bound[LOW_W-1:0]};
      late_low_q <= {1'b0, air_time[LOW_W-1:0]}
                  - {1'b0, side_q[AIRTIME_LATENCY].late_bound[LOW_W-1:0]};
    end
  end

  stream_t lead_stream_q;
  seq_t lead_seq_q;
  msg_body_t lead_body_q;
  logic lead_misplaced_q;
  logic lead_valid_q;
  time_t early_margin_q;
  time_t late_margin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_valid_q <= 1'b0;
    end else begin
      lead_valid_q <= margin_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (margin_valid_q) begin
      lead_stream_q <= margin_stream_q;
      lead_seq_q <= margin_seq_q;
      lead_body_q <= margin_body_q;
      lead_misplaced_q <= margin_misplaced_q;
      early_margin_q <= {
        air_high_q - early_bound_high_q - HIGH_W'(early_low_q[LOW_W]), early_low_q[LOW_W-1:0]
      };
      late_margin_q <= {
        air_high_q - late_bound_high_q - HIGH_W'(late_low_q[LOW_W]), late_low_q[LOW_W-1:0]
      };
    end
  end

  // Class by time
  classed_t timed;
  logic early;
  logic late;

  assign early = !early_margin_q[TIME_W-1] && (early_margin_q != '0);
  assign late  = late_margin_q[TIME_W-1];

  always_comb begin
    timed.stream  = lead_stream_q;
    timed.seq     = lead_seq_q;
    timed.body    = lead_body_q;
    timed.on_time = 1'b0;
    if (!stream_active_i[lead_stream_q]) begin
      timed.kind = CLASS_DISABLED;
    end else if (lead_misplaced_q) begin
      timed.kind = CLASS_MISPLACED;
    end else if (early) begin
      timed.kind = CLASS_EARLY;
    end else if (late) begin
      timed.kind = CLASS_LATE;
    end else begin
      timed.kind = CLASS_ON_TIME;
      timed.on_time = 1'b1;
    end
  end

  // Queue of classed descriptors
  classed_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_write_q;
  logic [QUEUE_PTR_W-1:0] queue_read_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  classed_t queue_head;
  logic queue_pop;

  assign queue_head = queue_q[queue_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
      reserved_q    <= '0;
    end else begin
      if (lead_valid_q) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(lead_valid_q) - QUEUE_COUNT_W'(queue_pop);
      reserved_q <= reserved_q + QUEUE_COUNT_W'(accept) - QUEUE_COUNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (lead_valid_q) begin
      queue_q[queue_write_q] <= timed;
    end
  end

  // Inserts, with room kept for every response
  //
  // An accepted insert leaves the queue a cycle later, so reorder's ready
  // never reaches the queue pointers. Inserts go at most every other cycle.
  // The pending count takes an insert in that later cycle as well, which is
  // safe because no insert can be offered while it lags.
  logic [QUEUE_COUNT_W-1:0] pending_q;
  logic ins_fire;
  logic insert_sent_q;

  assign ins_valid_o = (queue_count_q != '0) && queue_head.on_time && !insert_sent_q
                     && (pending_q < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign ins_o.stream = queue_head.stream;
  assign ins_o.seq = queue_head.seq;
  assign ins_o.body = queue_head.body;
  assign ins_fire = ins_valid_o && ins_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_sent_q <= 1'b0;
    end else begin
      insert_sent_q <= ins_fire;
    end
  end

  // Insert responses
  insert_rsp_t response_q[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] response_write_q;
  logic [QUEUE_PTR_W-1:0] response_read_q;
  logic [QUEUE_COUNT_W-1:0] response_count_q;
  insert_rsp_t response_head;
  logic response_pop;

  assign response_head = response_q[response_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_write_q <= '0;
      response_read_q  <= '0;
      response_count_q <= '0;
      pending_q        <= '0;
    end else begin
      if (ins_rsp_valid_i) begin
        response_write_q <= response_write_q + 1'b1;
      end
      if (response_pop) begin
        response_read_q <= response_read_q + 1'b1;
      end
      response_count_q <= response_count_q + QUEUE_COUNT_W'(ins_rsp_valid_i)
                        - QUEUE_COUNT_W'(response_pop);
      pending_q <= pending_q + QUEUE_COUNT_W'(insert_sent_q) - QUEUE_COUNT_W'(response_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_rsp_valid_i) begin
      response_q[response_write_q] <= ins_rsp_i;
    end
  end

  // Class events and chain returns, responses first
  logic ret_valid_q;
  chain_t ret_chain_q;
  logic ret_free;
  logic response_ready;
  logic timed_ready;
  logic emit;
  stream_t emit_stream;
  arrival_class_e emit_class;
  logic emit_return;
  chain_t emit_chain;

  assign ret_free = !ret_valid_q || ret_ready_i;
  assign response_ready = (response_count_q != '0);
  assign timed_ready = (queue_count_q != '0) && !queue_head.on_time;

  always_comb begin
    emit_stream = response_head.stream;
    emit_chain  = response_head.chain;
    emit_return = (response_head.verdict != VERDICT_INSERTED);
    case (response_head.verdict)
      VERDICT_DUPLICATE: emit_class = CLASS_DUPLICATE;
      VERDICT_OUTSIDE:   emit_class = CLASS_OUTSIDE;
      default:           emit_class = CLASS_ON_TIME;
    endcase
    if (!response_ready) begin
      emit_stream = queue_head.stream;
      emit_chain  = queue_head.body.chain;
      emit_return = 1'b1;
      emit_class  = queue_head.kind;
    end
  end

  assign emit = (response_ready || timed_ready) && (ret_free || !emit_return);
  assign response_pop = emit && response_ready;
  assign queue_pop = insert_sent_q || (emit && !response_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q    <= 1'b0;
      ret_chain_q    <= '0;
      class_valid_o  <= 1'b0;
      class_stream_o <= '0;
      class_o        <= CLASS_ON_TIME;
    end else begin
      if (emit && emit_return) begin
        ret_valid_q <= 1'b1;
        ret_chain_q <= emit_chain;
      end else if (ret_ready_i) begin
        ret_valid_q <= 1'b0;
      end
      class_valid_o <= emit;
      if (emit) begin
        class_stream_o <= emit_stream;
        class_o        <= emit_class;
      end
    end
  end

  assign ret_valid_o = ret_valid_q;
  assign ret_chain_o = ret_chain_q;

  // Descriptors of each stream inside the window
  logic [NUM_STREAMS-1:0][BUSY_W-1:0] inside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        inside_q[s] <= inside_q[s] + BUSY_W'(accept && accepted.stream == stream_t'(s))
                     - BUSY_W'(emit && emit_stream == stream_t'(s));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      busy_o[s] = (inside_q[s] != '0);
    end
  end

  // Assertions
  // verilog_format: off
  `BBY_ASSERT_INIT(a_airtime_latency, AIRTIME_LATENCY >= 3,
      "bby_window: the side pipeline needs an air time latency of at least 3")

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    `BBY_ASSERT(a_desc_held,
        desc_valid_i[p] && !desc_ready_o[p] |=> desc_valid_i[p] && $stable(desc_i[p]))
  end
`endif

  `BBY_ASSERT(a_ins_held, ins_valid_o && !ins_ready_i |=> ins_valid_o && $stable(ins_o))

  `BBY_ASSERT(a_ret_held, ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(ret_chain_o))

  `BBY_ASSERT(a_response_expected, ins_rsp_valid_i |-> pending_q > response_count_q)

  `BBY_ASSERT(a_one_pop, !(insert_sent_q && emit && !response_ready))

  `BBY_ASSERT(a_response_queue_room, response_count_q <= QUEUE_COUNT_W'(QUEUE_DEPTH))

  `BBY_ASSERT(a_queue_room,
      queue_count_q <= reserved_q && reserved_q <= QUEUE_COUNT_W'(QUEUE_DEPTH))

`ifndef SYNTHESIS
  logic [AIRTIME_LATENCY-1:0] air_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_expected_q <= '0;
    end else begin
      air_expected_q <= {air_expected_q[AIRTIME_LATENCY-2:0], t0_valid_q};
    end
  end
`endif

  `BBY_ASSERT(a_air_time_in_step, air_valid == air_expected_q[AIRTIME_LATENCY-1])

  `BBY_ASSERT(a_inserted_stays,
      emit && response_ready && response_head.verdict == VERDICT_INSERTED |-> !emit_return)

  // One class event per accepted descriptor
`ifndef SYNTHESIS
  int unsigned accepted_count;
  int unsigned classed_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_count <= 0;
      classed_count  <= 0;
    end else begin
      accepted_count <= accepted_count + int'(accept);
      classed_count  <= classed_count + int'(class_valid_o);
    end
  end
`endif

  `BBY_ASSERT(a_class_once, classed_count <= accepted_count)

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_checks
    `BBY_ASSERT(a_busy_bounded, inside_q[s] <= BUSY_W'(2 * QUEUE_DEPTH))
  end
`endif

  // Arrival classes
  `BBY_COVER(c_class_on_time, class_valid_o && class_o == CLASS_ON_TIME)
  `BBY_COVER(c_class_early, class_valid_o && class_o == CLASS_EARLY)
  `BBY_COVER(c_class_late, class_valid_o && class_o == CLASS_LATE)
  `BBY_COVER(c_class_duplicate, class_valid_o && class_o == CLASS_DUPLICATE)
  `BBY_COVER(c_class_outside, class_valid_o && class_o == CLASS_OUTSIDE)
  `BBY_COVER(c_class_disabled, class_valid_o && class_o == CLASS_DISABLED)
  `BBY_COVER(c_class_misplaced, class_valid_o && class_o == CLASS_MISPLACED)
  // verilog_format: on

endmodule
