// Cells to samples
//
// Each stream runs its run commands in order from a two-entry queue. A step
// takes one stream that has work and FIFO room, reads one cell of its message
// (or takes up to 32 zeros) and turns it into 4-sample chunks at one chunk per
// cycle. BFP groups that straddle cells wait in the stream's carry, and the 0
// to 3 samples that do not fill a FIFO word wait in its residual, so any run
// length packs without a slip and a run's frame tag and switch flag stay on
// the lane of its first sample. Each byte keeps the poison mark of its word
// through the carry and the window, and a sample with a poisoned bit, or in a
// group with a poisoned shift byte, is written as zero and counted.

`include "bby_assert.svh"

module bby_unpack
  import bby_pkg::*;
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
  localparam int unsigned CARRY_BYTES = 36;
  localparam int unsigned CARRY_W = CARRY_BYTES * 8;
  localparam int unsigned WINDOW_BYTES = CARRY_BYTES + CELL_BYTES;
  localparam int unsigned WINDOW_W = WINDOW_BYTES * 8;
  localparam int unsigned WORD_BYTES = BANK_DATA_W / 8;
  localparam int unsigned OFFSET_W = $clog2(WINDOW_BYTES);
  localparam int unsigned FREE_W = $clog2(CDC_FIFO_WORDS) + 1;
  localparam int unsigned RESIDUAL_LANES = LANES - 1;
  localparam int unsigned ZERO_STEP = 32;
  localparam int unsigned PLAIN_STEP = CELL_BYTES / 4;
  localparam int unsigned GROUP_SAMPLES = 12;
  localparam int unsigned BFP9_GROUP = 28;
  localparam int unsigned BFP12_GROUP = 37;
  localparam int unsigned BFP9_CHUNK = 9;
  localparam int unsigned BFP12_CHUNK = 12;
  localparam int unsigned PLAIN_CHUNK = 16;
  localparam int unsigned EXPONENT_W = 4;
  localparam int unsigned STEP_GROUPS = 3;
  localparam int unsigned STEP_SAMPLES_MAX = ZERO_STEP > STEP_GROUPS * GROUP_SAMPLES ? ZERO_STEP :
      STEP_GROUPS * GROUP_SAMPLES;
  localparam int unsigned STEP_SAMPLES_W = $clog2(STEP_SAMPLES_MAX + 1);
  localparam int unsigned GROUPS_W = $clog2(STEP_GROUPS + 1);
  localparam int unsigned GROUP_CHUNKS = GROUP_SAMPLES / LANES;
  localparam int unsigned CHUNK_INDEX_W = $clog2(GROUP_CHUNKS);
  localparam int unsigned CHUNK_COUNT_W = LANE_W + 1;

  typedef struct packed {
    logic                      started;
    count_t                    left;
    logic [OFFSET_W-1:0]       carry_length;
    logic [OFFSET_W-1:0]       bytes_available;
    logic [OFFSET_W-1:0]       groups_bytes;
    logic [STEP_SAMPLES_W-1:0] step_limit;
  } plan_t;

  typedef struct packed {
    stream_t stream;
    logic    read;
    plan_t   plan;
  } step_t;

  typedef enum logic [1:0] {
    ENGINE_IDLE  = 2'd0,
    ENGINE_BUILD = 2'd1,
    ENGINE_RUN   = 2'd2
  } engine_state_e;

  // FIFO words one step can write, residual included
  function automatic logic [FREE_W-1:0] step_words(run_kind_e kind, packing_e packing);
    if (kind == RUN_ZERO) begin
      return FREE_W'((RESIDUAL_LANES + ZERO_STEP) / LANES);
    end
    unique case (packing)
      PACK_BFP9:  return FREE_W'((RESIDUAL_LANES + 3 * GROUP_SAMPLES) / LANES);
      PACK_BFP12: return FREE_W'((RESIDUAL_LANES + 2 * GROUP_SAMPLES) / LANES);
      default:    return FREE_W'((RESIDUAL_LANES + PLAIN_STEP) / LANES);
    endcase
  endfunction

  // Size of a step from its command and its stream's context
  function automatic plan_t plan_of(run_kind_e kind, packing_e packing, count_t count,
                                    logic started, count_t left, logic [OFFSET_W-1:0] carry_stored);
    plan_t plan;
    logic zero;
    logic bfp;
    logic [OFFSET_W-1:0] group_size;
    logic [GROUPS_W-1:0] groups_fit;
    logic [GROUPS_W-1:0] groups_needed;
    logic [GROUPS_W-1:0] groups;

    zero = kind == RUN_ZERO;
    bfp = !zero && packing != PACK_16BIT;
    plan.started = started;
    plan.left = started ? left : count;
    plan.carry_length = started ? carry_stored : '0;
    plan.bytes_available = plan.carry_length + OFFSET_W'(CELL_BYTES);
    group_size = packing == PACK_BFP12 ? OFFSET_W'(BFP12_GROUP) : OFFSET_W'(BFP9_GROUP);

    if (packing == PACK_BFP12) begin
      groups_fit = plan.bytes_available >= OFFSET_W'(2 * BFP12_GROUP) ? GROUPS_W'(2) : GROUPS_W'(1);
    end else begin
      groups_fit = plan.bytes_available >= OFFSET_W'(3 * BFP9_GROUP) ? GROUPS_W'(3) : GROUPS_W'(2);
    end
    if (plan.left > count_t'(2 * GROUP_SAMPLES)) begin
      groups_needed = GROUPS_W'(3);
    end else if (plan.left > count_t'(GROUP_SAMPLES)) begin
      groups_needed = GROUPS_W'(2);
    end else begin
      groups_needed = GROUPS_W'(1);
    end
    groups = groups_fit < groups_needed ? groups_fit : groups_needed;
    unique case (groups)
      GROUPS_W'(1): plan.groups_bytes = group_size;
      GROUPS_W'(2): plan.groups_bytes = OFFSET_W'(2 * group_size);
      default: plan.groups_bytes = OFFSET_W'(3 * group_size);
    endcase

    if (zero) begin
      plan.step_limit = STEP_SAMPLES_W'(ZERO_STEP);
    end else if (bfp) begin
      plan.step_limit = STEP_SAMPLES_W'(groups * GROUP_SAMPLES);
    end else begin
      plan.step_limit = STEP_SAMPLES_W'(PLAIN_STEP);
    end
    return plan;
  endfunction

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
  logic   [NUM_STREAMS-1:0] started_q;
  count_t [NUM_STREAMS-1:0] left_q;
  cell_t  [NUM_STREAMS-1:0] cell_q;
  logic   [NUM_STREAMS-1:0] clear;
  logic   [NUM_STREAMS-1:0] residual_empty;

  assign clear = drop_i & ~busy_q;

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
  // A stream is picked only when its FIFO can take every word the step might
  // write, so FIFO writes never wait. Busy holds from the pick until the step's
  // last word is on the write port, so the next pick of the stream already
  // sees that word in fifo_free_i.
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

  always_comb begin
    logic fifo_room;
    logic read_ready;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      fifo_room = fifo_free_i[s] >= step_words(head_kind[s], head_packing[s]);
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

  // The step is sized when it is queued, which keeps the plan off the take.
  // Each stream's plan is registered every cycle from its own head and
  // context, so the push only selects one. A stream's head and context do not
  // change in the cycle of its pick, and it stays busy from then until the
  // step's last word, so the plan holds from the pick to the take.
  logic [NUM_STREAMS-1:0][OFFSET_W-1:0] carry_lengths;
  plan_t [NUM_STREAMS-1:0] plan_q;
  plan_t pick_plan;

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
            left_q[s],
            carry_lengths[s]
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

  // Engine: take a step and snapshot its stream
  engine_state_e engine_state_q;
  run_cmd_t take_cmd;
  logic take;
  logic run_advance;
  logic last_chunk;

  stream_t engine_stream_q;
  logic engine_read_q;
  logic engine_zero_q;
  packing_e engine_packing_q;
  logic engine_sof_q;
  logic engine_switch_q;
  count_t engine_left_q;
  chain_t engine_chain_q;
  logic [CARRY_W-1:0] engine_carry_q;
  logic [CARRY_BYTES-1:0] engine_carry_poison_q;
  logic [OFFSET_W-1:0] engine_carry_length_q;
  logic [OFFSET_W-1:0] engine_bytes_available_q;
  logic [OFFSET_W-1:0] engine_groups_bytes_q;
  logic [STEP_SAMPLES_W-1:0] engine_step_limit_q;

  assign take_cmd = head_cmd[take_step.stream];
  assign take = !step_empty && (engine_state_q == ENGINE_IDLE ||
      (engine_state_q == ENGINE_RUN && last_chunk && run_advance));
  assign step_pop = take;

  // Engine: the planned step and the stream's carry
  logic [CARRY_W-1:0] take_carry;
  logic [CARRY_BYTES-1:0] take_carry_poison;
  logic [OFFSET_W-1:0] take_carry_stored;
  logic take_zero;
  plan_t take_plan;

  assign take_plan = take_step.plan;
  assign take_zero = take_cmd.kind == RUN_ZERO;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_stream_q          <= '0;
      engine_read_q            <= 1'b0;
      engine_zero_q            <= 1'b0;
      engine_packing_q         <= PACK_16BIT;
      engine_sof_q             <= 1'b0;
      engine_switch_q          <= 1'b0;
      engine_left_q            <= '0;
      engine_chain_q           <= '0;
      engine_carry_q           <= '0;
      engine_carry_poison_q    <= '0;
      engine_carry_length_q    <= '0;
      engine_bytes_available_q <= '0;
      engine_groups_bytes_q    <= '0;
      engine_step_limit_q      <= '0;
    end else if (take) begin
      engine_stream_q <= take_step.stream;
      engine_read_q <= take_step.read;
      engine_zero_q <= take_cmd.kind == RUN_ZERO;
      engine_packing_q <= take_cmd.packing;
      engine_sof_q <= take_cmd.start_of_frame && !take_plan.started;
      engine_switch_q <= take_cmd.switch_flag && !take_plan.started;
      engine_left_q <= take_plan.left;
      engine_chain_q <= take_cmd.chain;
      engine_carry_q <= take_plan.started ? take_carry : '0;
      engine_carry_poison_q <= take_plan.started ? take_carry_poison : '0;
      engine_carry_length_q <= take_plan.carry_length;
      engine_bytes_available_q <= take_plan.bytes_available;
      engine_groups_bytes_q <= take_plan.groups_bytes;
      engine_step_limit_q <= take_plan.step_limit;
    end
  end

  // Engine: size the step and build the window
  logic build;
  logic engine_bfp;
  logic [OFFSET_W-1:0] group_bytes;
  logic step_short;
  logic [STEP_SAMPLES_W-1:0] step_samples;
  count_t step_left;
  logic [WINDOW_W-1:0] window_d;
  logic [CELL_BYTES-1:0] cell_poison;
  logic [WINDOW_BYTES-1:0] window_poison_d;

  assign build = engine_state_q == ENGINE_BUILD && (!engine_read_q || data_valid);
  assign data_pop = build && engine_read_q;
  assign engine_bfp = !engine_zero_q && engine_packing_q != PACK_16BIT;
  assign group_bytes = engine_packing_q == PACK_BFP12 ? OFFSET_W'(BFP12_GROUP) :
      OFFSET_W'(BFP9_GROUP);

  assign step_short = engine_left_q <= count_t'(engine_step_limit_q);
  assign step_samples = step_short ? STEP_SAMPLES_W'(engine_left_q) : engine_step_limit_q;
  assign step_left = step_short ? '0 : engine_left_q - count_t'(engine_step_limit_q);

  // The carry holds the start of a group, so the new cell lands right behind
  // it and group g of the step starts at byte g times the group size.
  assign window_d = WINDOW_W'(engine_carry_q) |
      (WINDOW_W'(data_head.data) << (engine_carry_length_q * 8));

  // Poison mark of every byte, from its word
  always_comb begin
    for (int b = 0; b < CELL_BYTES; b++) begin
      cell_poison[b] = data_head.poison[b/WORD_BYTES];
    end
  end

  assign window_poison_d = WINDOW_BYTES'(engine_carry_poison_q) |
      (WINDOW_BYTES'(cell_poison) << engine_carry_length_q);

  // Engine: chunk per cycle
  logic [WINDOW_W-1:0] window_q;
  logic [WINDOW_BYTES-1:0] window_poison_q;
  cell_t next_cell_q;
  logic [STEP_SAMPLES_W-1:0] run_left_q;
  count_t new_left_q;
  logic message_end_q;
  logic [OFFSET_W-1:0] new_carry_length_q;
  logic [OFFSET_W-1:0] carry_shift_q;
  logic [OFFSET_W-1:0] run_offset_q;
  logic [OFFSET_W-1:0] run_exponent_q;
  logic [EXPONENT_W-1:0] exponent_q;
  logic exponent_poison_q;
  logic [CHUNK_INDEX_W-1:0] run_sub_q;
  logic first_chunk_q;
  logic [CHUNK_COUNT_W-1:0] chunk_samples;
  logic engine_return;
  logic [OFFSET_W-1:0] chunk_bytes;

  // The last-chunk flag is kept in a register beside the count, because it
  // enables the take and with it the wide snapshot.
  logic last_chunk_q;

  assign last_chunk = last_chunk_q;
  assign chunk_samples = last_chunk ? CHUNK_COUNT_W'(run_left_q) : CHUNK_COUNT_W'(LANES);
  assign engine_return = engine_state_q == ENGINE_RUN && last_chunk && message_end_q &&
      engine_read_q;
  assign run_advance = engine_state_q == ENGINE_RUN && !(engine_return && return_full);
  assign chunk_bytes = engine_packing_q == PACK_BFP12 ? OFFSET_W'(BFP12_CHUNK) :
      engine_packing_q == PACK_BFP9 ? OFFSET_W'(BFP9_CHUNK) : OFFSET_W'(PLAIN_CHUNK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_state_q     <= ENGINE_IDLE;
      window_q           <= '0;
      next_cell_q        <= '0;
      run_left_q         <= '0;
      new_left_q         <= '0;
      message_end_q      <= 1'b0;
      new_carry_length_q <= '0;
      carry_shift_q      <= '0;
      run_offset_q       <= '0;
      run_exponent_q     <= '0;
      exponent_q         <= '0;
      run_sub_q          <= '0;
      first_chunk_q      <= 1'b0;
    end else begin
      if (take) begin
        engine_state_q <= ENGINE_BUILD;
      end else if (build) begin
        engine_state_q <= ENGINE_RUN;
      end else if (run_advance && last_chunk) begin
        engine_state_q <= ENGINE_IDLE;
      end

      if (build) begin
        window_q       <= window_d;
        next_cell_q    <= data_head.next;
        run_left_q     <= step_samples;
        new_left_q     <= step_left;
        message_end_q  <= step_short;
        carry_shift_q  <= engine_groups_bytes_q;
        run_offset_q   <= engine_bfp ? OFFSET_W'(1) : '0;
        run_exponent_q <= '0;
        exponent_q     <= window_d[EXPONENT_W-1:0];
        run_sub_q      <= '0;
        first_chunk_q  <= 1'b1;
        if (engine_bfp && !step_short) begin
          new_carry_length_q <= engine_bytes_available_q - engine_groups_bytes_q;
        end else begin
          new_carry_length_q <= '0;
        end
      end else if (run_advance) begin
        run_left_q    <= run_left_q - STEP_SAMPLES_W'(chunk_samples);
        first_chunk_q <= 1'b0;
        if (engine_bfp && run_sub_q == CHUNK_INDEX_W'(GROUP_CHUNKS - 1)) begin
          run_sub_q      <= '0;
          run_exponent_q <= run_exponent_q + group_bytes;
          exponent_q     <= EXPONENT_W'(window_q >> ((run_exponent_q + group_bytes) * 8));
          run_offset_q   <= run_offset_q + chunk_bytes + OFFSET_W'(1);
        end else begin
          run_sub_q    <= run_sub_q + CHUNK_INDEX_W'(1);
          run_offset_q <= run_offset_q + chunk_bytes;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_chunk_q <= 1'b1;
    end else if (build) begin
      last_chunk_q <= (step_samples <= STEP_SAMPLES_W'(LANES));
    end else if (run_advance) begin
      last_chunk_q <= (run_left_q - STEP_SAMPLES_W'(chunk_samples) <= STEP_SAMPLES_W'(LANES));
    end
  end

  // Poison marks of the window and of the group's shift byte
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_poison_q   <= '0;
      exponent_poison_q <= 1'b0;
    end else if (build) begin
      window_poison_q   <= window_poison_d;
      exponent_poison_q <= window_poison_d[0];
    end else if (run_advance && engine_bfp && run_sub_q == CHUNK_INDEX_W'(GROUP_CHUNKS - 1)) begin
      exponent_poison_q <= 1'(window_poison_q >> (run_exponent_q + group_bytes));
    end
  end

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
      .valid_i          (run_advance),
      .stream_i         (engine_stream_q),
      .count_i          (chunk_samples),
      .zero_i           (engine_zero_q),
      .sof_i            (first_chunk_q && engine_sof_q),
      .switch_i         (first_chunk_q && engine_switch_q),
      .last_i           (last_chunk),
      .window_i         (window_q),
      .window_poison_i  (window_poison_q),
      .packing_i        (engine_packing_q),
      .offset_i         (run_offset_q),
      .exponent_i       (exponent_q),
      .exponent_poison_i(exponent_poison_q),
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
  logic [NUM_STREAMS-1:0] drop_request;
  logic drop_fire;
  stream_t drop_stream;
  logic drop_return;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      drop_request[s] = drop_i[s] && !busy_q[s] && queue_filled[s];
    end
    drop_fire   = 1'b0;
    drop_stream = '0;
    for (int s = NUM_STREAMS - 1; s >= 0; s--) begin
      if (drop_request[s]) begin
        drop_fire   = 1'b1;
        drop_stream = stream_t'(s);
      end
    end
    if (head_cmd[drop_stream].kind == RUN_DATA && (return_full || engine_return)) begin
      drop_fire = 1'b0;
    end
  end

  assign drop_return = drop_fire && head_cmd[drop_stream].kind == RUN_DATA;

  // Return queue
  assign return_push = (engine_return && run_advance) || drop_return;
  assign return_push_chain = engine_return ? engine_chain_q : head_cmd[drop_stream].chain;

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
  logic engine_step_end;

  assign engine_step_end = run_advance && last_chunk;

  always_comb begin
    queue_pop = '0;
    if (engine_step_end && message_end_q) begin
      queue_pop[engine_stream_q] = 1'b1;
    end
    if (drop_fire) begin
      queue_pop[drop_stream] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      started_q <= '0;
      left_q    <= '0;
      cell_q    <= '0;
    end else begin
      if (pick_fire) begin
        busy_q[pick_stream] <= 1'b1;
      end
      if (step_done) begin
        busy_q[step_done_stream] <= 1'b0;
      end

      if (engine_step_end) begin
        started_q[engine_stream_q] <= !message_end_q;
        left_q[engine_stream_q]    <= new_left_q;
        if (engine_read_q) begin
          cell_q[engine_stream_q] <= next_cell_q;
        end
      end

      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (clear[s]) begin
          started_q[s] <= 1'b0;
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
      .write_i        (engine_step_end),
      .write_stream_i (engine_stream_q),
      .window_i       (window_q),
      .window_poison_i(window_poison_q),
      .shift_i        (carry_shift_q),
      .length_i       (new_carry_length_q),
      .clear_i        (clear)
  );

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      idle_o[s] = !queue_filled[s] && !busy_q[s] && !started_q[s] && residual_empty[s] &&
          return_empty;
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
    `BBY_ASSERT(a_queue_room, cmd_valid_i && cmd_stream_i == stream_t'(s) |-> cmd_room_o[s])
    `BBY_ASSERT(a_idle_holds_nothing, idle_o[s] |-> chains_held[s] == 0)
    `BBY_ASSERT(a_fifo_room,
        fifo_wr_valid_o && fifo_wr_stream_o == stream_t'(s) |-> room_q[s] != '0)
  end
`endif

  // The plan made at the push still holds at the take
  `BBY_ASSERT(a_plan_holds,
      take |-> take_plan == plan_of(take_cmd.kind, take_cmd.packing, take_cmd.count,
                                    started_q[take_step.stream], left_q[take_step.stream],
                                    take_carry_stored))

  `BBY_ASSERT(a_last_chunk, last_chunk_q == (run_left_q <= STEP_SAMPLES_W'(LANES)))

  `BBY_ASSERT(a_return_stable,
      ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(ret_chain_o))

  `BBY_ASSERT(a_chain_once, !chain_unknown_q)

  // A switch starts a frame, so its run always carries the frame tag
  `BBY_ASSERT(a_switch_on_frame_start, cmd_valid_i && cmd_i.switch_flag |-> cmd_i.start_of_frame)

  // The exponent register holds the first byte of the group being decoded
  `BBY_ASSERT(a_exponent_of_group,
      engine_state_q == ENGINE_RUN && engine_bfp |->
      run_exponent_q < run_offset_q
      && exponent_q == EXPONENT_W'(window_q >> (run_exponent_q * 8))
      && exponent_poison_q == 1'(window_poison_q >> run_exponent_q))

  // Carries, residuals and frame tags
  `BBY_COVER(c_group_straddles_cell, build && engine_bfp && engine_carry_length_q != '0)
  `BBY_COVER(c_poison_in_carry, build && engine_bfp && engine_carry_poison_q != '0)
  `BBY_COVER(c_poison_behind_carry,
      build && engine_bfp && engine_carry_length_q != '0 && data_head.poison[0])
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
  `BBY_COVER(c_switch_zero_run, take && take_zero && take_cmd.switch_flag)
  // verilog_format: on

endmodule
