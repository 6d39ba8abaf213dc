// Step sizes and plans of the unpack engine
package bby_unpack_pkg;

  import bby_pkg::*;

  // Byte window of one step: the carry, then one cell
  localparam int unsigned CARRY_BYTES = 36;
  localparam int unsigned WINDOW_BYTES = CARRY_BYTES + CELL_BYTES;
  localparam int unsigned WINDOW_W = WINDOW_BYTES * 8;
  localparam int unsigned OFFSET_W = $clog2(WINDOW_BYTES);

  // Packings
  localparam int unsigned GROUP_SAMPLES = 12;
  localparam int unsigned BFP9_GROUP = 28;
  localparam int unsigned BFP12_GROUP = 37;
  localparam int unsigned BFP9_CHUNK = 9;
  localparam int unsigned BFP12_CHUNK = 12;
  localparam int unsigned PLAIN_CHUNK = 16;
  localparam int unsigned PLAIN_SAMPLE_BYTES = 4;
  localparam int unsigned EXPONENT_W = 4;

  // Step bounds
  localparam int unsigned RESIDUAL_LANES = LANES - 1;
  localparam int unsigned FREE_W = $clog2(CDC_FIFO_WORDS) + 1;
  localparam int unsigned ZERO_STEP = 32;
  localparam int unsigned PLAIN_STEP = CELL_BYTES / PLAIN_SAMPLE_BYTES;
  localparam int unsigned BFP9_STEP_GROUPS = 3;
  localparam int unsigned BFP12_STEP_GROUPS = 2;
  localparam int unsigned STEP_GROUPS = BFP9_STEP_GROUPS;
  localparam int unsigned STEP_SAMPLES_MAX = ZERO_STEP > STEP_GROUPS * GROUP_SAMPLES ? ZERO_STEP :
      STEP_GROUPS * GROUP_SAMPLES;
  localparam int unsigned STEP_SAMPLES_W = $clog2(STEP_SAMPLES_MAX + 1);
  localparam int unsigned GROUPS_W = $clog2(STEP_GROUPS + 1);
  localparam int unsigned GROUP_CHUNKS = GROUP_SAMPLES / LANES;
  localparam int unsigned CHUNK_INDEX_W = $clog2(GROUP_CHUNKS);
  localparam int unsigned CHUNK_COUNT_W = LANE_W + 1;

  typedef logic [OFFSET_W-1:0] offset_t;

  // What a step can be sized from before its cell arrives. A step of one
  // short cell may send no sample, so the frame tag waits for the first step
  // that does (first_sample). A BFP step holds
  // group k once the cell brings reach[k] bytes, and the message ends in the
  // step when it is final and the cell brings enough for every group needed.
  typedef struct packed {
    logic                               started;
    logic                               first_sample;
    count_t                             left;
    offset_t                            carry_length;
    logic                               last_cell;
    logic                               final_step;
    logic [GROUPS_W-1:0]                needed;
    logic [STEP_GROUPS:1][OFFSET_W-1:0] reach;
  } plan_t;

  typedef struct packed {
    stream_t stream;
    logic    read;
    plan_t   plan;
  } step_t;

  function automatic offset_t group_bytes(packing_e packing);
    return packing == PACK_BFP12 ? offset_t'(BFP12_GROUP) : offset_t'(BFP9_GROUP);
  endfunction

  // FIFO words one step can write, residual included
  function automatic logic [FREE_W-1:0] step_words(run_kind_e kind, packing_e packing);
    if (kind == RUN_ZERO) begin
      return FREE_W'((RESIDUAL_LANES + ZERO_STEP) / LANES);
    end
    unique case (packing)
      PACK_BFP9:  return FREE_W'((RESIDUAL_LANES + BFP9_STEP_GROUPS * GROUP_SAMPLES) / LANES);
      PACK_BFP12: return FREE_W'((RESIDUAL_LANES + BFP12_STEP_GROUPS * GROUP_SAMPLES) / LANES);
      default:    return FREE_W'((RESIDUAL_LANES + PLAIN_STEP) / LANES);
    endcase
  endfunction

  function automatic plan_t plan_of(run_kind_e kind, packing_e packing, count_t count,
                                    logic started, logic sent, count_t left, offset_t carry_stored,
                                    logic last_cell);
    plan_t plan;
    logic [GROUPS_W-1:0] most;

    // A zero run may carry any packing, so its plan is made without it
    if (kind == RUN_ZERO) begin
      packing = PACK_16BIT;
    end

    plan.started = started;
    plan.first_sample = !(started && sent);
    plan.left = started ? left : count;
    plan.carry_length = started ? carry_stored : '0;
    plan.last_cell = last_cell;

    most = packing == PACK_BFP12 ? GROUPS_W'(BFP12_STEP_GROUPS) : GROUPS_W'(BFP9_STEP_GROUPS);
    if (plan.left > count_t'(2 * GROUP_SAMPLES)) begin
      plan.needed = most;
    end else if (plan.left > count_t'(GROUP_SAMPLES)) begin
      plan.needed = GROUPS_W'(2);
    end else begin
      plan.needed = GROUPS_W'(1);
    end

    if (kind == RUN_ZERO) begin
      plan.final_step = plan.left <= count_t'(ZERO_STEP);
    end else if (packing == PACK_BFP12) begin
      plan.final_step = plan.left <= count_t'(BFP12_STEP_GROUPS * GROUP_SAMPLES);
    end else if (packing == PACK_BFP9) begin
      plan.final_step = plan.left <= count_t'(BFP9_STEP_GROUPS * GROUP_SAMPLES);
    end else begin
      plan.final_step = plan.left <= count_t'(PLAIN_STEP);
    end

    for (int k = 1; k <= STEP_GROUPS; k++) begin
      plan.reach[k] = offset_t'(k * group_bytes(packing)) - plan.carry_length;
    end
    return plan;
  endfunction

endpackage
