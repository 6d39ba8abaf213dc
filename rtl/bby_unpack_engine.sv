// Step engine of unpack
//
// The engine takes one planned step, waits for its cell, and lays the cell
// behind the stream's carry in a byte window. It then hands the window to the
// decoder as 4-sample chunks, one per cycle. The cell's byte count decides how
// many whole samples or BFP groups the step holds, and the bytes left over go
// back to the carry, so a sample or group can run across any number of short
// cells.

`include "bby_assert.svh"

module bby_unpack_engine
  import bby_pkg::*;
  import bby_unpack_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                step_valid_i,
    input  step_t                               step_i,
    input  run_kind_e                           step_kind_i,
    input  packing_e                            step_packing_i,
    input  logic                                step_sof_i,
    input  logic                                step_switch_i,
    input  chain_t                              step_chain_i,
    input  logic           [ CARRY_BYTES*8-1:0] step_carry_i,
    input  logic           [   CARRY_BYTES-1:0] step_carry_poison_i,
    output logic                                take_o,
    input  logic                                data_valid_i,
    input  cell_read_rsp_t                      data_i,
    output logic                                data_pop_o,
    input  logic                                return_full_i,
    output logic                                return_o,
    output chain_t                              return_chain_o,
    output logic                                chunk_valid_o,
    output stream_t                             chunk_stream_o,
    output logic           [ CHUNK_COUNT_W-1:0] chunk_count_o,
    output logic                                chunk_zero_o,
    output logic                                chunk_sof_o,
    output logic                                chunk_switch_o,
    output logic                                chunk_last_o,
    output packing_e                            chunk_packing_o,
    output offset_t                             chunk_offset_o,
    output logic           [    EXPONENT_W-1:0] chunk_exponent_o,
    output logic                                chunk_exponent_poison_o,
    output logic           [      WINDOW_W-1:0] window_o,
    output logic           [  WINDOW_BYTES-1:0] window_poison_o,
    output logic                                step_built_o,
    output stream_t                             step_stream_o,
    output logic                                step_read_o,
    output logic                                step_empty_o,
    output logic                                message_end_o,
    output count_t                              new_left_o,
    output logic           [STEP_SAMPLES_W-1:0] step_samples_o,
    output cell_t                               next_cell_o,
    output offset_t                             carry_shift_o,
    output offset_t                             carry_length_o
);

  localparam int unsigned CARRY_W = CARRY_BYTES * 8;
  localparam int unsigned WORD_BYTES = BANK_DATA_W / 8;
  localparam int unsigned DIFF_W = OFFSET_W + 1;

  typedef enum logic [1:0] {
    ENGINE_IDLE  = 2'd0,
    ENGINE_BUILD = 2'd1,
    ENGINE_RUN   = 2'd2
  } engine_state_e;

  engine_state_e engine_state_q;
  logic take;
  logic build;
  logic run_advance;
  logic last_chunk;

  // Snapshot of the step at the take
  stream_t engine_stream_q;
  logic engine_read_q;
  logic engine_zero_q;
  packing_e engine_packing_q;
  logic engine_sof_q;
  logic engine_switch_q;
  chain_t engine_chain_q;
  plan_t engine_plan_q;
  logic [CARRY_W-1:0] engine_carry_q;
  logic [CARRY_BYTES-1:0] engine_carry_poison_q;

  assign take = step_valid_i && (engine_state_q == ENGINE_IDLE ||
      (engine_state_q == ENGINE_RUN && last_chunk && run_advance));
  assign take_o = take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_stream_q       <= '0;
      engine_read_q         <= 1'b0;
      engine_zero_q         <= 1'b0;
      engine_packing_q      <= PACK_16BIT;
      engine_sof_q          <= 1'b0;
      engine_switch_q       <= 1'b0;
      engine_chain_q        <= '0;
      engine_plan_q         <= '0;
      engine_carry_q        <= '0;
      engine_carry_poison_q <= '0;
    end else if (take) begin
      engine_stream_q       <= step_i.stream;
      engine_read_q         <= step_i.read;
      engine_zero_q         <= step_kind_i == RUN_ZERO;
      engine_packing_q      <= step_packing_i;
      engine_sof_q          <= step_sof_i && step_i.plan.first_sample;
      engine_switch_q       <= step_switch_i && step_i.plan.first_sample;
      engine_chain_q        <= step_chain_i;
      engine_plan_q         <= step_i.plan;
      engine_carry_q        <= step_i.plan.started ? step_carry_i : '0;
      engine_carry_poison_q <= step_i.plan.started ? step_carry_poison_i : '0;
    end
  end

  // Step size from the cell's byte count
  logic engine_bfp;
  logic engine_plain;
  offset_t cell_bytes;
  offset_t available;
  logic [DIFF_W-1:0] reach_diff[STEP_GROUPS+1];
  logic [STEP_GROUPS:0] fits;
  logic enough;
  logic [GROUPS_W-1:0] groups;
  offset_t plain_room;
  logic step_end_message;
  logic [STEP_SAMPLES_W-1:0] step_samples;
  offset_t step_shift;
  offset_t step_carry;

  assign build = engine_state_q == ENGINE_BUILD && (!engine_read_q || data_valid_i);
  assign data_pop_o = build && engine_read_q;
  assign engine_bfp = !engine_zero_q && engine_packing_q != PACK_16BIT;
  assign engine_plain = !engine_zero_q && engine_packing_q == PACK_16BIT;

  // The link count of a message's last cell is stale, left by an earlier use
  // of the cell, so that cell counts as full and the samples left end the step
  assign cell_bytes = engine_plan_q.last_cell ? offset_t'(CELL_BYTES) : offset_t'(data_i.bytes);
  assign available = engine_plan_q.carry_length + cell_bytes;
  assign plain_room = available >> 2;

  always_comb begin
    reach_diff[0] = DIFF_W'(available);
    fits[0] = 1'b1;
    for (int k = 1; k <= STEP_GROUPS; k++) begin
      reach_diff[k] = DIFF_W'(cell_bytes) - DIFF_W'(engine_plan_q.reach[k]);
      fits[k] = !reach_diff[k][DIFF_W-1];
    end
    enough = fits[engine_plan_q.needed];

    groups = '0;
    for (int k = 1; k <= STEP_GROUPS; k++) begin
      if (fits[k] && GROUPS_W'(k) <= engine_plan_q.needed) begin
        groups = GROUPS_W'(k);
      end
    end
  end

  always_comb begin
    if (engine_zero_q) begin
      step_end_message = engine_plan_q.final_step;
      step_samples = STEP_SAMPLES_W'(ZERO_STEP);
      step_shift = '0;
      step_carry = '0;
    end else if (engine_bfp) begin
      step_end_message = engine_plan_q.final_step && enough;
      step_samples = STEP_SAMPLES_W'(groups * GROUP_SAMPLES);
      step_shift = offset_t'(groups * group_bytes(engine_packing_q));
      step_carry = offset_t'(reach_diff[groups]);
    end else begin
      step_end_message = engine_plan_q.final_step && engine_plan_q.left <= count_t'(plain_room);
      step_samples = STEP_SAMPLES_W'(plain_room);
      step_shift = offset_t'(plain_room << 2);
      step_carry = offset_t'(available[1:0]);
    end
    if (step_end_message) begin
      step_samples = STEP_SAMPLES_W'(engine_plan_q.left);
      step_carry   = '0;
    end
  end

  // Window: the new cell lands right behind the carry, so group g of a BFP
  // step starts at byte g times the group size
  logic [WINDOW_W-1:0] window_d;
  logic [CELL_BYTES-1:0] cell_poison;
  logic [WINDOW_BYTES-1:0] window_poison_d;

  assign window_d = WINDOW_W'(engine_carry_q) |
      (WINDOW_W'(data_i.data) << (engine_plan_q.carry_length * 8));

  always_comb begin
    for (int b = 0; b < CELL_BYTES; b++) begin
      cell_poison[b] = data_i.poison[b/WORD_BYTES];
    end
  end

  assign window_poison_d = WINDOW_BYTES'(engine_carry_poison_q) |
      (WINDOW_BYTES'(cell_poison) << engine_plan_q.carry_length);

  // Chunk per cycle
  logic [WINDOW_W-1:0] window_q;
  logic [WINDOW_BYTES-1:0] window_poison_q;
  cell_t next_cell_q;
  logic [STEP_SAMPLES_W-1:0] run_left_q;
  logic [STEP_SAMPLES_W-1:0] step_samples_q;
  logic message_end_q;
  logic step_empty_q;
  offset_t new_carry_length_q;
  offset_t carry_shift_q;
  offset_t run_offset_q;
  offset_t chunk_offset_q;
  offset_t run_exponent_q;
  logic [EXPONENT_W-1:0] exponent_q;
  logic exponent_poison_q;
  logic [CHUNK_INDEX_W-1:0] run_sub_q;
  logic first_chunk_q;
  logic [CHUNK_COUNT_W-1:0] chunk_samples;
  logic engine_return;
  offset_t chunk_bytes;
  offset_t engine_group_bytes;

  // The step's size, carry and next cell are all registered at the build, so
  // the context takes them one cycle later from these registers alone
  logic built_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q <= 1'b0;
    end else begin
      built_q <= build;
    end
  end

  // The last-chunk flag is kept in a register beside the count, because it
  // enables the take and with it the wide snapshot
  logic last_chunk_q;

  assign last_chunk = last_chunk_q;
  assign chunk_samples = last_chunk ? CHUNK_COUNT_W'(run_left_q) : CHUNK_COUNT_W'(LANES);
  assign engine_return = engine_state_q == ENGINE_RUN && last_chunk && message_end_q &&
      engine_read_q;
  assign run_advance = engine_state_q == ENGINE_RUN && !(engine_return && return_full_i);
  assign engine_group_bytes = group_bytes(engine_packing_q);
  assign chunk_bytes = engine_packing_q == PACK_BFP12 ? offset_t'(BFP12_CHUNK) :
      engine_packing_q == PACK_BFP9 ? offset_t'(BFP9_CHUNK) : offset_t'(PLAIN_CHUNK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_state_q     <= ENGINE_IDLE;
      window_q           <= '0;
      next_cell_q        <= '0;
      run_left_q         <= '0;
      step_samples_q     <= '0;
      message_end_q      <= 1'b0;
      step_empty_q       <= 1'b0;
      new_carry_length_q <= '0;
      carry_shift_q      <= '0;
      run_offset_q       <= '0;
      chunk_offset_q     <= '0;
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
        window_q           <= window_d;
        next_cell_q        <= data_i.next;
        run_left_q         <= step_samples;
        step_samples_q     <= step_samples;
        message_end_q      <= step_end_message;
        step_empty_q       <= step_samples == '0;
        new_carry_length_q <= step_carry;
        carry_shift_q      <= step_shift;
        run_offset_q       <= engine_bfp ? offset_t'(1) : '0;
        chunk_offset_q     <= engine_bfp ? offset_t'(1) : '0;
        run_exponent_q     <= '0;
        exponent_q         <= window_d[EXPONENT_W-1:0];
        run_sub_q          <= '0;
        first_chunk_q      <= 1'b1;
      end else if (run_advance) begin
        run_left_q    <= run_left_q - STEP_SAMPLES_W'(chunk_samples);
        first_chunk_q <= 1'b0;
        if (engine_bfp && run_sub_q == CHUNK_INDEX_W'(GROUP_CHUNKS - 1)) begin
          run_sub_q      <= '0;
          run_exponent_q <= run_exponent_q + engine_group_bytes;
          exponent_q     <= EXPONENT_W'(window_q >> ((run_exponent_q + engine_group_bytes) * 8));
          run_offset_q   <= run_offset_q + chunk_bytes + offset_t'(1);
          chunk_offset_q <= run_offset_q + chunk_bytes + offset_t'(1);
        end else begin
          run_sub_q    <= run_sub_q + CHUNK_INDEX_W'(1);
          run_offset_q   <= run_offset_q + chunk_bytes;
          chunk_offset_q <= run_offset_q + chunk_bytes;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_chunk_q <= 1'b1;
    end else if (build) begin
      last_chunk_q <= step_samples <= STEP_SAMPLES_W'(LANES);
    end else if (run_advance) begin
      last_chunk_q <= run_left_q - STEP_SAMPLES_W'(chunk_samples) <= STEP_SAMPLES_W'(LANES);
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
      exponent_poison_q <= 1'(window_poison_q >> (run_exponent_q + engine_group_bytes));
    end
  end

  // Chunk to the decoder. A step that only fills the carry sends none.
  assign chunk_valid_o           = run_advance && !step_empty_q;
  assign chunk_stream_o          = engine_stream_q;
  assign chunk_count_o           = chunk_samples;
  assign chunk_zero_o            = engine_zero_q;
  assign chunk_sof_o             = first_chunk_q && engine_sof_q;
  assign chunk_switch_o          = first_chunk_q && engine_switch_q;
  assign chunk_last_o            = last_chunk;
  assign chunk_packing_o         = engine_packing_q;
  // The decoder's byte select takes the offset from a copy of its own, so its
  // wide fan-out and the engine's adder do not share a net
  assign chunk_offset_o          = chunk_offset_q;
  assign chunk_exponent_o        = exponent_q;
  assign chunk_exponent_poison_o = exponent_poison_q;
  assign window_o                = window_q;
  assign window_poison_o         = window_poison_q;

  // Step result, for the context and carry
  assign step_built_o            = built_q;
  assign step_stream_o           = engine_stream_q;
  assign step_read_o             = engine_read_q;
  assign step_empty_o            = step_empty_q;
  assign message_end_o           = message_end_q;
  assign new_left_o              = engine_plan_q.left - count_t'(step_samples_q);
  assign step_samples_o          = step_samples_q;
  assign next_cell_o             = next_cell_q;
  assign carry_shift_o           = carry_shift_q;
  assign carry_length_o          = new_carry_length_q;
  assign return_o                = engine_return;
  assign return_chain_o          = engine_chain_q;

  // verilog_format: off
  // Nothing of the step is replaced until the cycle after its result is out
  `BBY_ASSERT(a_built_in_run, built_q |-> engine_state_q == ENGINE_RUN)

  // A zero run of unknown packing leaves both copies unknown in simulation
  `BBY_ASSERT(a_chunk_offset_copy, chunk_offset_q === run_offset_q)

  `BBY_ASSERT(a_last_chunk, last_chunk_q == (run_left_q <= STEP_SAMPLES_W'(LANES)))

  // Every link count but the last cell's is 1 to 64
  `BBY_ASSERT(a_link_bytes, build && engine_read_q && !engine_plan_q.last_cell |->
      data_i.bytes != '0 && data_i.bytes <= LINK_BYTES_W'(CELL_BYTES))

  // A message ends exactly in the step of its last cell
  `BBY_ASSERT(a_message_ends_on_tail,
      build && engine_read_q |-> step_end_message == engine_plan_q.last_cell)

  `BBY_ASSERT(a_carry_fits, build |-> step_carry <= offset_t'(CARRY_BYTES))
  `BBY_ASSERT(a_carry_of_started,
      build && !engine_plan_q.started |-> engine_plan_q.carry_length == '0)
  `BBY_ASSERT(a_fresh_message_tagged,
      build && !engine_plan_q.started |-> engine_plan_q.first_sample)

  // The exponent register holds the first byte of the group being decoded
  `BBY_ASSERT(a_exponent_of_group,
      engine_state_q == ENGINE_RUN && engine_bfp |->
      run_exponent_q < run_offset_q
      && exponent_q == EXPONENT_W'(window_q >> (run_exponent_q * 8))
      && exponent_poison_q == 1'(window_poison_q >> run_exponent_q))

  `BBY_COVER(c_group_straddles_cell, build && engine_bfp && engine_plan_q.carry_length != '0)
  `BBY_COVER(c_sample_straddles_cell, build && engine_plain && engine_plan_q.carry_length != '0)
  `BBY_COVER(c_carry_only_step, build && engine_read_q && step_samples == '0)
  `BBY_COVER(c_group_over_three_cells,
      build && engine_bfp && step_samples == '0 && engine_plan_q.carry_length != '0)
  `BBY_COVER(c_poison_in_carry, build && engine_bfp && engine_carry_poison_q != '0)
  `BBY_COVER(c_poison_in_sample_carry, build && engine_plain && engine_carry_poison_q != '0)
  `BBY_COVER(c_poison_behind_carry,
      build && engine_bfp && engine_plan_q.carry_length != '0 && data_i.poison[0])
  `BBY_COVER(c_stale_last_count,
      build && engine_read_q && engine_plan_q.last_cell
      && data_i.bytes != LINK_BYTES_W'(CELL_BYTES))
  // verilog_format: on

endmodule
