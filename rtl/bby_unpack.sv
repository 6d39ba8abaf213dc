// Cells to samples
//
// Each stream runs its run commands in order from a two-entry queue. A step
// takes one stream that has work and FIFO room, reads one cell of its message
// (or takes up to 32 zeros), and the engine turns it into 4-sample chunks at
// one chunk per cycle. Bytes that do not complete a sample or BFP group wait in
// the stream's carry, and the 0 to 3 samples that do not fill a FIFO word wait
// in its residual, so cells of any byte count and runs of any length pack
// without a slip.

`include "bby_assert.svh"

module bby_unpack
  import bby_pkg::*;
  import bby_unpack_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       cmd_valid_i,
    input  stream_t                                                    cmd_stream_i,
    input  run_cmd_t                                                   cmd_i,
    output logic           [NUM_STREAMS-1:0]                           cmd_room_o,
    input  logic           [NUM_STREAMS-1:0]                           drop_i,
    output logic           [NUM_STREAMS-1:0]                           idle_o,
    output logic                                                       rd_req_valid_o,
    output cell_t                                                      rd_req_cell_o,
    input  logic                                                       rd_req_ready_i,
    input  logic                                                       rd_rsp_valid_i,
    input  cell_read_rsp_t                                             rd_rsp_i,
    output logic                                                       ret_valid_o,
    output chain_t                                                     ret_chain_o,
    input  logic                                                       ret_ready_i,
    output logic                                                       fifo_wr_valid_o,
    output stream_t                                                    fifo_wr_stream_o,
    output sample_word_t                                               fifo_wr_word_o,
    input  logic           [NUM_STREAMS-1:0][$clog2(CDC_FIFO_WORDS):0] fifo_free_i,
    output logic                                                       ecc_zeroed_valid_o,
    output stream_t                                                    ecc_zeroed_stream_o,
    output logic           [       LANE_W:0]                           ecc_zeroed_count_o
);

  localparam int unsigned STEP_DEPTH = 4;
  localparam int unsigned STEP_COUNT_W = $clog2(STEP_DEPTH + 1);
  localparam int unsigned RETURN_DEPTH = 2;
  localparam int unsigned FLIGHT_W = 2;
  localparam int unsigned ROOM_W = FREE_W + 1;

  // Command queues
  run_cmd_t [NUM_STREAMS-1:0] head_cmd;
  run_kind_e [NUM_STREAMS-1:0] head_kind;
  packing_e [NUM_STREAMS-1:0] head_packing;
  logic [NUM_STREAMS-1:0] queue_filled;
  logic [NUM_STREAMS-1:0] queue_pop;

  bby_unpack_queue u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (cmd_valid_i),
      .push_stream_i (cmd_stream_i),
      .push_cmd_i    (cmd_i),
      .pop_i         (queue_pop),
      .head_o        (head_cmd),
      .head_kind_o   (head_kind),
      .head_packing_o(head_packing),
      .filled_o      (queue_filled),
      .room_o        (cmd_room_o)
  );

  // Stream context
  logic   [NUM_STREAMS-1:0] busy_q;
  logic   [NUM_STREAMS-1:0] in_flight;
  logic   [NUM_STREAMS-1:0] started_q;
  logic   [NUM_STREAMS-1:0] sent_q;
  count_t [NUM_STREAMS-1:0] left_q;
  cell_t  [NUM_STREAMS-1:0] cell_q;
  logic   [NUM_STREAMS-1:0] clear;
  logic   [NUM_STREAMS-1:0] residual_empty;

  assign clear = drop_i & ~in_flight;

  // Step queue, read requests and read data
  step_t step_push_entry;
  step_t take_step;
  logic [STEP_COUNT_W-1:0] step_count;
  logic step_empty;
  logic step_full;
  logic step_push;
  logic step_pop;

  logic read_room;
  logic data_valid;
  cell_read_rsp_t data_head;
  logic data_pop;

  // Return queue
  logic return_push;
  chain_t return_push_chain;
  logic return_pop;
  logic return_full;
  logic return_empty;

  // Scheduler
  //
  // A stream is busy from its pick until its step is built, one cycle after
  // its cell is in, and can then be picked again while the step's chunks are
  // still on their way. The words those chunks will write are owed, and a
  // stream is picked only when its FIFO can take the owed words and every
  // word the new step might write, so FIFO writes never wait.
  //
  // The pick is registered, and the step is queued and its read issued in
  // the next cycle. The picked stream is busy by then, so its queue head and
  // context cannot change in between. No read is picked in the cycle after a
  // pick, so the request register is sure to be free when the read issues.
  logic [NUM_STREAMS-1:0] pick_request;
  logic pick_fire;
  stream_t pick_stream;
  logic pick_valid_q;
  stream_t pick_stream_q;
  logic pick_read;
  cell_t pick_cell;
  logic steps_full;

  assign steps_full = step_full || (pick_valid_q && step_count == STEP_COUNT_W'(STEP_DEPTH - 1));

  logic [NUM_STREAMS-1:0][FREE_W-1:0] owed_q;

  always_comb begin
    logic fifo_room;
    logic read_ready;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      fifo_room = ROOM_W'(fifo_free_i[s]) >=
          ROOM_W'(owed_q[s]) + ROOM_W'(step_words(head_kind[s], head_packing[s]));
      read_ready = head_kind[s] == RUN_ZERO || (read_room && !pick_valid_q);
      pick_request[s] = queue_filled[s] && !busy_q[s] && !drop_i[s] && fifo_room && read_ready;
    end
    if (steps_full) begin
      pick_request = '0;
    end
  end

  // A pick is never refused, so the arbiter advances on every grant
  bby_arbiter #(
      .REQUESTERS(NUM_STREAMS)
  ) u_pick_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pick_request),
      .advance_i    (1'b1),
      .grant_o      (),
      .grant_valid_o(pick_fire),
      .grant_index_o(pick_stream)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      pick_stream_q <= '0;
    end else begin
      pick_valid_q <= pick_fire;
      if (pick_fire) begin
        pick_stream_q <= pick_stream;
      end
    end
  end

  // Step queue entry and read of the registered pick
  assign pick_read = head_kind[pick_stream_q] == RUN_DATA;
  assign pick_cell = started_q[pick_stream_q] ? cell_q[pick_stream_q] :
      head_cmd[pick_stream_q].chain.head;
  assign step_push = pick_valid_q;

  bby_unpack_read u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (pick_valid_q && pick_read),
      .issue_cell_i  (pick_cell),
      .issue_room_o  (read_room),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_cell_o (rd_req_cell_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .head_valid_o  (data_valid),
      .head_o        (data_head),
      .pop_i         (data_pop)
  );

  // The step is planned when it is queued, as far as it can be without its
  // cell's byte count, which keeps the plan off the take. Each stream's plan
  // is registered every cycle from its own head and context, so the push only
  // selects one. A stream's head and context do not change in the cycle of its
  // pick, and it stays busy from then until the step is built, so the plan
  // holds from the pick to the take.
  offset_t [NUM_STREAMS-1:0] carry_lengths;
  logic [NUM_STREAMS-1:0] at_tail;
  plan_t [NUM_STREAMS-1:0] plan_q;
  plan_t pick_plan;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      at_tail[s] = head_cmd[s].kind == RUN_DATA &&
          (started_q[s] ? cell_q[s] : head_cmd[s].chain.head) == head_cmd[s].chain.tail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        plan_q[s] <= plan_of(
            head_cmd[s].kind,
            head_cmd[s].packing,
            head_cmd[s].count,
            started_q[s],
            sent_q[s],
            left_q[s],
            carry_lengths[s],
            at_tail[s]
        );
      end
    end
  end

  assign pick_plan = plan_q[pick_stream_q];
  assign step_push_entry = '{stream: pick_stream_q, read: pick_read, plan: pick_plan};

  bby_fifo #(
      .WIDTH($bits(step_t)),
      .DEPTH(STEP_DEPTH)
  ) u_step_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (step_push),
      .push_data_i (step_push_entry),
      .pop_i       (step_pop),
      .head_o      (take_step),
      .empty_o     (step_empty),
      .full_o      (step_full),
      .level_o     (step_count),
      .entry_o     (),
      .read_index_o()
  );

  // Engine
  run_cmd_t take_cmd;
  logic [CARRY_BYTES*8-1:0] take_carry;
  logic [CARRY_BYTES-1:0] take_carry_poison;
  offset_t take_carry_stored;
  logic engine_return;
  chain_t engine_chain;
  logic chunk_valid;
  stream_t chunk_stream;
  logic [CHUNK_COUNT_W-1:0] chunk_count;
  logic chunk_zero;
  logic chunk_sof;
  logic chunk_switch;
  logic chunk_last;
  packing_e chunk_packing;
  offset_t chunk_offset;
  logic [EXPONENT_W-1:0] chunk_exponent;
  logic chunk_exponent_poison;
  logic [WINDOW_W-1:0] window;
  logic [WINDOW_BYTES-1:0] window_poison;
  logic engine_step_built;
  stream_t engine_stream;
  logic engine_read;
  logic engine_empty;
  logic message_end;
  count_t new_left;
  logic [STEP_SAMPLES_W-1:0] step_samples_built;
  cell_t next_cell;
  offset_t carry_shift;
  offset_t new_carry_length;

  assign take_cmd = head_cmd[take_step.stream];

  bby_unpack_engine u_engine (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .step_valid_i           (!step_empty),
      .step_i                 (take_step),
      .step_kind_i            (take_cmd.kind),
      .step_packing_i         (take_cmd.packing),
      .step_sof_i             (take_cmd.start_of_frame),
      .step_switch_i          (take_cmd.switch_flag),
      .step_chain_i           (take_cmd.chain),
      .step_carry_i           (take_carry),
      .step_carry_poison_i    (take_carry_poison),
      .take_o                 (step_pop),
      .data_valid_i           (data_valid),
      .data_i                 (data_head),
      .data_pop_o             (data_pop),
      .return_full_i          (return_full),
      .return_o               (engine_return),
      .return_chain_o         (engine_chain),
      .chunk_valid_o          (chunk_valid),
      .chunk_stream_o         (chunk_stream),
      .chunk_count_o          (chunk_count),
      .chunk_zero_o           (chunk_zero),
      .chunk_sof_o            (chunk_sof),
      .chunk_switch_o         (chunk_switch),
      .chunk_last_o           (chunk_last),
      .chunk_packing_o        (chunk_packing),
      .chunk_offset_o         (chunk_offset),
      .chunk_exponent_o       (chunk_exponent),
      .chunk_exponent_poison_o(chunk_exponent_poison),
      .window_o               (window),
      .window_poison_o        (window_poison),
      .step_built_o           (engine_step_built),
      .step_stream_o          (engine_stream),
      .step_read_o            (engine_read),
      .step_empty_o           (engine_empty),
      .message_end_o          (message_end),
      .new_left_o             (new_left),
      .step_samples_o         (step_samples_built),
      .next_cell_o            (next_cell),
      .carry_shift_o          (carry_shift),
      .carry_length_o         (new_carry_length)
  );

  // Chunk decode, two stages, with the chunk's tags alongside
  logic decoded_valid;
  stream_t decoded_stream;
  logic [CHUNK_COUNT_W-1:0] decoded_count;
  logic decoded_sof;
  logic decoded_switch;
  logic decoded_last;
  sample_t [LANES-1:0] decoded_i;
  sample_t [LANES-1:0] decoded_q;
  logic [LANES-1:0] decoded_poison;
  logic ahead_valid;
  stream_t ahead_stream;
  logic [CHUNK_COUNT_W-1:0] ahead_count;
  logic ahead_zero;

  bby_unpack_decode #(
      .WINDOW_BYTES(WINDOW_BYTES),
      .OFFSET_W    (OFFSET_W),
      .EXPONENT_W  (EXPONENT_W)
  ) u_decode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (chunk_valid),
      .stream_i         (chunk_stream),
      .count_i          (chunk_count),
      .zero_i           (chunk_zero),
      .sof_i            (chunk_sof),
      .switch_i         (chunk_switch),
      .last_i           (chunk_last),
      .window_i         (window),
      .window_poison_i  (window_poison),
      .packing_i        (chunk_packing),
      .offset_i         (chunk_offset),
      .exponent_i       (chunk_exponent),
      .exponent_poison_i(chunk_exponent_poison),
      .valid_o          (decoded_valid),
      .stream_o         (decoded_stream),
      .count_o          (decoded_count),
      .sof_o            (decoded_sof),
      .switch_o         (decoded_switch),
      .last_o           (decoded_last),
      .ahead_valid_o    (ahead_valid),
      .ahead_stream_o   (ahead_stream),
      .ahead_count_o    (ahead_count),
      .ahead_zero_o     (ahead_zero),
      .i_sample_o       (decoded_i),
      .q_sample_o       (decoded_q),
      .poison_o         (decoded_poison)
  );

  // Merge with the residual into FIFO words
  logic step_done;
  stream_t step_done_stream;
  logic word_formed;

  bby_unpack_merge u_merge (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .chunk_valid_i     (decoded_valid),
      .chunk_stream_i    (decoded_stream),
      .chunk_count_i     (decoded_count),
      .chunk_sof_i       (decoded_sof),
      .chunk_switch_i    (decoded_switch),
      .chunk_last_i      (decoded_last),
      .chunk_i_sample_i  (decoded_i),
      .chunk_q_sample_i  (decoded_q),
      .chunk_poison_i    (decoded_poison),
      .ahead_valid_i     (ahead_valid),
      .ahead_stream_i    (ahead_stream),
      .ahead_count_i     (ahead_count),
      .ahead_zero_i      (ahead_zero),
      .drop_i            (drop_i),
      .clear_i           (clear),
      .residual_empty_o  (residual_empty),
      .word_formed_o     (word_formed),
      .fifo_wr_valid_o   (fifo_wr_valid_o),
      .fifo_wr_stream_o  (fifo_wr_stream_o),
      .fifo_wr_word_o    (fifo_wr_word_o),
      .zeroed_valid_o    (ecc_zeroed_valid_o),
      .zeroed_count_o    (ecc_zeroed_count_o),
      .step_done_o       (step_done),
      .step_done_stream_o(step_done_stream)
  );

  assign ecc_zeroed_stream_o = fifo_wr_stream_o;

  // Stop: drop the queue of one stream per cycle, returning its chains
  //
  // A dropped chain waits in a register of its own and goes to the return
  // queue in a cycle in which the engine returns none. This keeps the pick of
  // the dropped stream, which starts from the steps in flight, out of the
  // return queue's write, where it missed the clock.
  logic [NUM_STREAMS-1:0] drop_request;
  logic drop_fire;
  stream_t drop_stream;
  logic drop_valid_q;
  chain_t drop_chain_q;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      drop_request[s] = drop_i[s] && !in_flight[s] && queue_filled[s];
    end
    drop_fire   = 1'b0;
    drop_stream = '0;
    for (int s = NUM_STREAMS - 1; s >= 0; s--) begin
      if (drop_request[s]) begin
        drop_fire   = 1'b1;
        drop_stream = stream_t'(s);
      end
    end
    if (drop_valid_q) begin
      drop_fire = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
      drop_chain_q <= '0;
    end else begin
      if (drop_fire) begin
        drop_valid_q <= head_kind[drop_stream] == RUN_DATA;
        drop_chain_q <= head_cmd[drop_stream].chain;
      end else if (!engine_return && !return_full) begin
        drop_valid_q <= 1'b0;
      end
    end
  end

  // Return queue
  assign return_push = !return_full && (engine_return || drop_valid_q);
  assign return_push_chain = engine_return ? engine_chain : drop_chain_q;

  assign return_pop = !return_empty && ret_ready_i;

  bby_fifo #(
      .WIDTH($bits(chain_t)),
      .DEPTH(RETURN_DEPTH)
  ) u_return_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (return_push),
      .push_data_i (return_push_chain),
      .pop_i       (return_pop),
      .head_o      (ret_chain_o),
      .empty_o     (return_empty),
      .full_o      (return_full),
      .level_o     (),
      .entry_o     (),
      .read_index_o()
  );

  assign ret_valid_o = !return_empty;

  // Queue and context updates
  always_comb begin
    queue_pop = '0;
    if (engine_step_built && message_end) begin
      queue_pop[engine_stream] = 1'b1;
    end
    if (drop_fire) begin
      queue_pop[drop_stream] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      started_q <= '0;
      sent_q    <= '0;
      left_q    <= '0;
      cell_q    <= '0;
    end else begin
      if (pick_fire) begin
        busy_q[pick_stream] <= 1'b1;
      end
      if (engine_step_built) begin
        busy_q[engine_stream] <= 1'b0;
      end

      if (engine_step_built) begin
        started_q[engine_stream] <= !message_end;
        sent_q[engine_stream]    <= !message_end && (sent_q[engine_stream] || !engine_empty);
        left_q[engine_stream]    <= new_left;
        // The link of a message's last cell was never written for this
        // message, so it is not kept. It would otherwise feed the next zero
        // run's plan with an unknown cell.
        if (engine_read && !message_end) begin
          cell_q[engine_stream] <= next_cell;
        end
      end

      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (clear[s]) begin
          started_q[s] <= 1'b0;
          sent_q[s]    <= 1'b0;
        end
      end
    end
  end

  bby_unpack_carry #(
      .CARRY_BYTES (CARRY_BYTES),
      .WINDOW_BYTES(WINDOW_BYTES),
      .OFFSET_W    (OFFSET_W)
  ) u_carry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_stream_i  (take_step.stream),
      .read_bytes_o   (take_carry),
      .read_poison_o  (take_carry_poison),
      .read_length_o  (take_carry_stored),
      .lengths_o      (carry_lengths),
      .write_i        (engine_step_built),
      .write_stream_i (engine_stream),
      .window_i       (window),
      .window_poison_i(window_poison),
      .shift_i        (carry_shift),
      .length_i       (new_carry_length),
      .clear_i        (clear)
  );

  // Steps in flight and words owed
  //
  // A step is in flight from its pick until its last chunk leaves the merge,
  // or until it is built if it sends no chunk. A stop waits for none in
  // flight. The merge packs a step of n samples behind a residual of r into
  // (r + n) / 4 words, so the words owed and the residual are followed here
  // from each built step, and the words the merge forms, written or dropped,
  // pay them off.
  logic [NUM_STREAMS-1:0][FLIGHT_W-1:0] flight_q;
  logic [NUM_STREAMS-1:0][LANE_W-1:0] residual_q;
  logic [LANE_W+STEP_SAMPLES_W-1:0] built_total;
  logic [FREE_W-1:0] built_words;

  assign built_total = (LANE_W + STEP_SAMPLES_W)'(residual_q[engine_stream]) +
      (LANE_W + STEP_SAMPLES_W)'(step_samples_built);
  assign built_words = FREE_W'(built_total >> LANE_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q   <= '0;
      owed_q     <= '0;
      residual_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        flight_q[s] <= flight_q[s]
            + FLIGHT_W'(pick_fire && pick_stream == stream_t'(s))
            - FLIGHT_W'(step_done && step_done_stream == stream_t'(s))
            - FLIGHT_W'(engine_step_built && engine_empty && engine_stream == stream_t'(s));
        owed_q[s] <= owed_q[s]
            + (engine_step_built && engine_stream == stream_t'(s) ? built_words : '0)
            - FREE_W'(word_formed && fifo_wr_stream_o == stream_t'(s));
        if (engine_step_built && engine_stream == stream_t'(s)) begin
          residual_q[s] <= built_total[LANE_W-1:0];
        end
        if (clear[s]) begin
          owed_q[s]     <= '0;
          residual_q[s] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      in_flight[s] = flight_q[s] != '0;
      idle_o[s] = !queue_filled[s] && !in_flight[s] && !started_q[s] && residual_empty[s] &&
          !drop_valid_q && return_empty;
    end
  end

  // verilog_format: off
  // Words written per step never exceed the room seen when it was picked
`ifndef SYNTHESIS
  logic [NUM_STREAMS-1:0][FREE_W-1:0] room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (pick_fire && pick_stream == stream_t'(s)) begin
          room_q[s] <= fifo_free_i[s];
        end else if (fifo_wr_valid_o && fifo_wr_stream_o == stream_t'(s)) begin
          room_q[s] <= room_q[s] - FREE_W'(1);
        end
      end
    end
  end

  // Chains held per stream from command to return
  // verilator lint_off BLKSEQ
  // The scoreboards are simulation only and count with blocking updates.
  int chain_stream[cell_t];
  int chains_held[NUM_STREAMS];
  logic chain_unknown_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_stream.delete();
      chains_held = '{default: 0};
      chain_unknown_q <= 1'b0;
    end else begin
      if (return_push) begin
        if (!chain_stream.exists(return_push_chain.head)) begin
          chain_unknown_q <= 1'b1;
        end else begin
          chains_held[chain_stream[return_push_chain.head]]--;
          chain_stream.delete(return_push_chain.head);
        end
      end
      if (cmd_valid_i && cmd_i.kind == RUN_DATA) begin
        if (chain_stream.exists(cmd_i.chain.head)) begin
          chain_unknown_q <= 1'b1;
        end
        chain_stream[cmd_i.chain.head] = int'(cmd_stream_i);
        chains_held[cmd_stream_i]++;
      end
    end
  end
  // verilator lint_on BLKSEQ

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    `BBY_ASSERT(a_flight_bound, flight_q[s] != '1 && (!busy_q[s] || in_flight[s]))
    // The residual and the words owed agree with the merge once it is quiet
    `BBY_ASSERT(a_owed_settled,
        !in_flight[s] |-> owed_q[s] == '0 && (residual_q[s] == '0) == residual_empty[s])
    `BBY_ASSERT(a_owed_paid,
        word_formed && fifo_wr_stream_o == stream_t'(s) |-> owed_q[s] != '0)
    `BBY_ASSERT(a_queue_room, cmd_valid_i && cmd_stream_i == stream_t'(s) |-> cmd_room_o[s])
    `BBY_ASSERT(a_idle_holds_nothing, idle_o[s] |-> chains_held[s] == 0)
    `BBY_ASSERT(a_fifo_room,
        fifo_wr_valid_o && fifo_wr_stream_o == stream_t'(s) |-> room_q[s] != '0)
  end
`endif

  // The plan made at the push still holds at the take
  `BBY_ASSERT(a_plan_holds,
      step_pop |-> take_step.plan == plan_of(take_cmd.kind, take_cmd.packing, take_cmd.count,
                                             started_q[take_step.stream],
                                             sent_q[take_step.stream], left_q[take_step.stream],
                                             take_carry_stored,
                                             at_tail[take_step.stream]))

  `BBY_ASSERT(a_return_stable,
      ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(ret_chain_o))

  `BBY_ASSERT(a_chain_once, !chain_unknown_q)

  `BBY_ASSERT(a_drop_held,
      drop_valid_q && (engine_return || return_full) |=> drop_valid_q && $stable(drop_chain_q))

  // A switch starts a frame, so its run always carries the frame tag
  `BBY_ASSERT(a_switch_on_frame_start, cmd_valid_i && cmd_i.switch_flag |-> cmd_i.start_of_frame)

  // Residuals and frame tags
  `BBY_COVER(c_zeroed_word, ecc_zeroed_valid_o && ecc_zeroed_count_o == 3'(LANES))
  `BBY_COVER(c_residual_between_commands, |(~started_q & ~busy_q & ~residual_empty))
  `BBY_COVER(c_sof_lane0, fifo_wr_valid_o && fifo_wr_word_o.start_of_frame[0])
  `BBY_COVER(c_sof_lane1, fifo_wr_valid_o && fifo_wr_word_o.start_of_frame[1])
  `BBY_COVER(c_sof_lane2, fifo_wr_valid_o && fifo_wr_word_o.start_of_frame[2])
  `BBY_COVER(c_sof_lane3, fifo_wr_valid_o && fifo_wr_word_o.start_of_frame[3])
  `BBY_COVER(c_switch_lane0, fifo_wr_valid_o && fifo_wr_word_o.switch_flag[0])
  `BBY_COVER(c_switch_lane1, fifo_wr_valid_o && fifo_wr_word_o.switch_flag[1])
  `BBY_COVER(c_switch_lane2, fifo_wr_valid_o && fifo_wr_word_o.switch_flag[2])
  `BBY_COVER(c_switch_lane3, fifo_wr_valid_o && fifo_wr_word_o.switch_flag[3])
  `BBY_COVER(c_pick_while_owed, pick_fire && owed_q[pick_stream] != '0)
  `BBY_COVER(c_two_steps_in_flight, flight_q[pick_stream] == FLIGHT_W'(2))
  `BBY_COVER(c_drop_behind_engine, drop_valid_q && engine_return)
  `BBY_COVER(c_switch_zero_run, step_pop && take_cmd.kind == RUN_ZERO && take_cmd.switch_flag)
  // verilog_format: on

endmodule
