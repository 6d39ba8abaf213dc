// Record blocks of the reassembly table and the engine that frees them
//
// Each table slot owns two blocks of 32 fragment records and fills one of
// them, so a dropped entry keeps its records while its slot takes the next
// message. A dropped block waits here with its mask until the engine takes it,
// counts the entry drop, waits for the joins already owed and then reads its
// records one by one and returns each fragment's chain. Claims, drops and
// checks from the table are registered before they reach the block states.
`include "bby_assert.svh"

module bby_reassembly_free
  import bby_pkg::*;
#(
    localparam int unsigned SLOTS = REASM_ENTRIES,
    localparam int unsigned BLOCKS = 2 * REASM_ENTRIES,
    localparam int unsigned BLOCK_W = REASM_ENTRY_W + 1,
    localparam int unsigned ROW_W = BLOCK_W + SUBSEQ_W,
    localparam int unsigned FRAG_CELLS_W = $clog2(MAX_FRAME_CELLS + 1),
    localparam int unsigned RECORD_W = 2 * CELL_W + FRAG_CELLS_W + LINK_BYTES_W,
    localparam int unsigned JOIN_COUNT_W = 5
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Block ownership
    input  logic                                           claim_valid_i,
    input  logic    [      BLOCK_W-1:0]                    claim_block_i,
    input  logic    [        SLOTS-1:0]                    drop_i,
    input  logic    [        SLOTS-1:0]                    drop_half_i,
    input  logic    [        SLOTS-1:0][MAX_FRAGMENTS-1:0] drop_mask_i,
    input  stream_t [        SLOTS-1:0]                    drop_stream_i,
    input  logic                                           check_valid_i,
    input  logic    [      BLOCK_W-1:0]                    check_block_i,
    input  logic    [MAX_FRAGMENTS-1:0]                    check_mask_i,
    input  stream_t                                        check_stream_i,
    input  logic                                           checked_valid_i,
    input  logic    [      BLOCK_W-1:0]                    checked_block_i,
    input  logic                                           checked_pass_i,
    output logic    [       BLOCKS-1:0]                    idle_o,
    output logic    [  NUM_STREAMS-1:0]                    busy_o,
    // Joins still owed by the table
    input  logic    [ JOIN_COUNT_W-1:0]                    join_owed_i,
    input  logic                                           join_accept_i,
    // Record reads on either copy
    input  logic    [              1:0]                    copy_idle_i,
    output logic    [              1:0]                    read_o,
    output logic    [        ROW_W-1:0]                    read_row_o,
    input  logic    [              1:0][     RECORD_W-1:0] rdata_i,
    // Entry drop count, held off by the table's own events
    input  logic                                           event_busy_i,
    output logic                                           event_valid_o,
    output stream_t                                        event_stream_o,
    // Chains going back
    output logic                                           ret_valid_o,
    output chain_t                                         ret_chain_o,
    input  logic                                           ret_ready_i
);

  localparam int unsigned RET_DEPTH = 4;
  localparam int unsigned RET_COUNT_W = $clog2(RET_DEPTH + 1);

  typedef enum logic [1:0] {
    BLOCK_IDLE    = 2'd0,
    BLOCK_OWNED   = 2'd1,
    BLOCK_CHECK   = 2'd2,
    BLOCK_FREEING = 2'd3
  } block_state_e;

  typedef enum logic [1:0] {
    ENGINE_IDLE = 2'd0,
    ENGINE_WAIT = 2'd1,
    ENGINE_WALK = 2'd2,
    ENGINE_LAND = 2'd3
  } engine_state_e;

  typedef struct packed {
    cell_t                   head;
    cell_t                   tail;
    logic [FRAG_CELLS_W-1:0] cells;
    logic [LINK_BYTES_W-1:0] tail_bytes;
  } record_t;

  function automatic logic [BLOCK_W-1:0] block_of(logic [REASM_ENTRY_W-1:0] slot, logic half);
    return {slot, half};
  endfunction

  block_state_e [BLOCKS-1:0] state_q, state_d;
  logic [BLOCKS-1:0][MAX_FRAGMENTS-1:0] mask_q, mask_d;
  stream_t [BLOCKS-1:0] stream_q, stream_d;

  engine_state_e engine_q, engine_d;
  logic [BLOCK_W-1:0] current_q, current_d;
  logic [MAX_FRAGMENTS-1:0] walk_q, walk_d;
  logic [JOIN_COUNT_W-1:0] wait_q, wait_d;

  // Table requests, a cycle late
  logic claim_q;
  logic [BLOCK_W-1:0] claim_block_q;
  logic [SLOTS-1:0] drop_q;
  logic [SLOTS-1:0] drop_half_q;
  logic [SLOTS-1:0][MAX_FRAGMENTS-1:0] drop_mask_q;
  stream_t [SLOTS-1:0] drop_stream_q;
  logic check_q;
  logic [BLOCK_W-1:0] check_block_q;
  logic [MAX_FRAGMENTS-1:0] check_mask_q;
  stream_t check_stream_q;
  logic [BLOCKS-1:0] check_hot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
      claim_block_q <= '0;
      drop_q <= '0;
      drop_half_q <= '0;
      drop_mask_q <= '0;
      drop_stream_q <= '0;
      check_q <= 1'b0;
      check_block_q <= '0;
      check_mask_q <= '0;
      check_stream_q <= '0;
      check_hot_q <= '0;
    end else begin
      claim_q <= claim_valid_i;
      claim_block_q <= claim_block_i;
      drop_q <= drop_i;
      drop_half_q <= drop_half_i;
      drop_mask_q <= drop_mask_i;
      drop_stream_q <= drop_stream_i;
      check_q <= check_valid_i;
      check_block_q <= check_block_i;
      check_mask_q <= check_mask_i;
      check_stream_q <= check_stream_i;
      check_hot_q <= check_valid_i ? BLOCKS'(1) << check_block_i : '0;
    end
  end

  // Lowest freeing block, a cycle ahead of the engine
  logic pick_any_q;
  logic [BLOCK_W-1:0] pick_q;
  logic pick_any;
  logic [BLOCK_W-1:0] pick;

  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    for (int b = BLOCKS - 1; b >= 0; b--) begin
      if (state_q[b] == BLOCK_FREEING && !(engine_q != ENGINE_IDLE && current_q == BLOCK_W'(b))) begin
        pick_any = 1'b1;
        pick = BLOCK_W'(b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_any_q <= 1'b0;
      pick_q <= '0;
    end else begin
      pick_any_q <= pick_any;
      pick_q <= pick;
    end
  end

  // Next record to read
  logic walk_any;
  logic [SUBSEQ_W-1:0] walk_next;

  always_comb begin
    walk_any  = 1'b0;
    walk_next = '0;
    for (int k = MAX_FRAGMENTS - 1; k >= 0; k--) begin
      if (walk_q[k]) begin
        walk_any  = 1'b1;
        walk_next = SUBSEQ_W'(k);
      end
    end
  end

  // Return queue, reserved at the read
  logic [RET_COUNT_W-1:0] ret_reserved_q, ret_reserved_d;
  logic ret_push;
  chain_t ret_push_chain;
  logic ret_pop;
  logic ret_empty;
  logic issue;
  logic [1:0] issue_copy;
  logic [1:0][1:0] landing_q;

  always_comb begin
    issue_copy = '0;
    if (copy_idle_i[0]) begin
      issue_copy[0] = 1'b1;
    end else if (copy_idle_i[1]) begin
      issue_copy[1] = 1'b1;
    end
  end

  assign issue = engine_q == ENGINE_WALK && walk_any && |copy_idle_i &&
      ret_reserved_q < RET_COUNT_W'(RET_DEPTH);

  assign read_o = issue ? issue_copy : 2'b00;
  assign read_row_o = {current_q, walk_next};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landing_q <= '0;
    end else begin
      landing_q[0] <= read_o;
      landing_q[1] <= landing_q[0];
    end
  end

  // A returned chain has no use for the tail's byte count
  // verilator lint_off UNUSEDSIGNAL
  record_t landed;
  // verilator lint_on UNUSEDSIGNAL

  assign landed = landing_q[1][0] ? record_t'(rdata_i[0]) : record_t'(rdata_i[1]);
  assign ret_push = |landing_q[1];
  assign ret_push_chain = '{
          head: landed.head,
          tail: landed.tail,
          length: CHAIN_LEN_W'(landed.cells)
      };

  always_comb begin
    ret_reserved_d = ret_reserved_q;
    if (issue && !ret_pop) begin
      ret_reserved_d = ret_reserved_q + 1'b1;
    end else if (!issue && ret_pop) begin
      ret_reserved_d = ret_reserved_q - 1'b1;
    end
  end

  bby_fifo #(
      .WIDTH($bits(chain_t)),
      .DEPTH(RET_DEPTH)
  ) u_ret_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (ret_push),
      .push_data_i (ret_push_chain),
      .pop_i       (ret_pop),
      .head_o      (ret_chain_o),
      .empty_o     (ret_empty),
      .full_o      (),
      .level_o     (),
      .entry_o     (),
      .read_index_o()
  );

  assign ret_valid_o = !ret_empty;
  assign ret_pop = ret_valid_o && ret_ready_i;

  // Engine
  logic finished;

  assign finished = engine_q == ENGINE_LAND && landing_q == '0;

  always_comb begin
    engine_d = engine_q;
    current_d = current_q;
    walk_d = walk_q;
    wait_d = wait_q;
    event_valid_o = 1'b0;
    event_stream_o = stream_q[pick_q];

    if (join_accept_i && wait_q != '0) begin
      wait_d = wait_q - 1'b1;
    end

    case (engine_q)
      ENGINE_IDLE: begin
        if (pick_any_q && !event_busy_i) begin
          engine_d = ENGINE_WAIT;
          current_d = pick_q;
          walk_d = mask_q[pick_q];
          wait_d = join_owed_i - JOIN_COUNT_W'(join_accept_i);
          event_valid_o = 1'b1;
        end
      end
      ENGINE_WAIT: begin
        if (wait_q == '0) begin
          engine_d = ENGINE_WALK;
        end
      end
      ENGINE_WALK: begin
        if (issue) begin
          walk_d[walk_next] = 1'b0;
        end
        if (!walk_any || (issue && walk_d == '0)) begin
          engine_d = ENGINE_LAND;
        end
      end
      default: begin
        if (finished) begin
          engine_d = ENGINE_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= ENGINE_IDLE;
      current_q <= '0;
      walk_q <= '0;
      wait_q <= '0;
      ret_reserved_q <= '0;
    end else begin
      engine_q <= engine_d;
      current_q <= current_d;
      walk_q <= walk_d;
      wait_q <= wait_d;
      ret_reserved_q <= ret_reserved_d;
    end
  end

  // Block states
  always_comb begin
    state_d  = state_q;
    mask_d   = mask_q;
    stream_d = stream_q;

    for (int s = 0; s < SLOTS; s++) begin
      if (drop_q[s]) begin
        state_d[block_of(REASM_ENTRY_W'(s), drop_half_q[s])]  = BLOCK_FREEING;
        mask_d[block_of(REASM_ENTRY_W'(s), drop_half_q[s])]   = drop_mask_q[s];
        stream_d[block_of(REASM_ENTRY_W'(s), drop_half_q[s])] = drop_stream_q[s];
      end
    end

    if (claim_q) begin
      state_d[claim_block_q] = BLOCK_OWNED;
    end

    // Each block takes the check from its own one-hot flop, to keep the
    // check's fan-out to every block off the write
    for (int b = 0; b < BLOCKS; b++) begin
      if (check_hot_q[b]) begin
        state_d[b]  = BLOCK_CHECK;
        mask_d[b]   = check_mask_q;
        stream_d[b] = check_stream_q;
      end
    end

    if (checked_valid_i) begin
      state_d[checked_block_i] = checked_pass_i ? BLOCK_IDLE : BLOCK_FREEING;
    end

    if (finished) begin
      state_d[current_q] = BLOCK_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= {BLOCKS{BLOCK_IDLE}};
      mask_q   <= '0;
      stream_q <= '0;
    end else begin
      state_q  <= state_d;
      mask_q   <= mask_d;
      stream_q <= stream_d;
    end
  end

  // A claim still in its register already counts, so that the next lookup
  // never finds the block idle.
  always_comb begin
    busy_o = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      idle_o[b] = state_q[b] == BLOCK_IDLE && !(claim_q && claim_block_q == BLOCK_W'(b));
      if (state_q[b] == BLOCK_CHECK || state_q[b] == BLOCK_FREEING) begin
        busy_o[stream_q[b]] = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (drop_q[s]) begin
        busy_o[drop_stream_q[s]] = 1'b1;
      end
    end
    if (check_q) begin
      busy_o[check_stream_q] = 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [BLOCKS-1:0] dropped_not_owned;

  always_comb begin
    dropped_not_owned = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (drop_q[s] && state_q[block_of(REASM_ENTRY_W'(s), drop_half_q[s])] != BLOCK_OWNED) begin
        dropped_not_owned[block_of(REASM_ENTRY_W'(s), drop_half_q[s])] = 1'b1;
      end
    end
  end
`endif

  `BBY_ASSERT(a_drop_owned_block, dropped_not_owned == '0)

  `BBY_ASSERT(a_claim_idle_block, claim_valid_i |-> idle_o[claim_block_i])

  `BBY_ASSERT(a_claim_idle_state, claim_q |-> state_q[claim_block_q] == BLOCK_IDLE)

  `BBY_ASSERT(a_check_hot, check_hot_q == (check_q ? BLOCKS'(1) << check_block_q : '0))
  `BBY_ASSERT(a_check_owned_block, check_q |-> state_q[check_block_q] == BLOCK_OWNED)

  `BBY_ASSERT(a_checked_block, checked_valid_i |-> state_q[checked_block_i] == BLOCK_CHECK)

  `BBY_ASSERT(a_record_read_once, issue |-> walk_q[walk_next])

  `BBY_ASSERT(a_engine_block_freeing,
              engine_q != ENGINE_IDLE |-> state_q[current_q] == BLOCK_FREEING)

  `BBY_ASSERT(a_ret_room, ret_push |-> ret_reserved_q != '0)

  `BBY_ASSERT(a_ret_held, ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(ret_chain_o))

endmodule
