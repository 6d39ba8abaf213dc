// Fragment reassembly between the parsers and the window
//
// Descriptors of both ports are taken one at a time. A lookup stage compares
// stream and sequence number with all 16 slots of a table in flops, and the
// next stage applies the rules and writes the table. Whole messages only move
// the stream's newest sequence number and pass on at a fixed latency.
// Fragments are recorded in a RAM by slot and subsequence and joined to their
// neighbours as they arrive, so a completed entry leaves as one descriptor
// once its last joins are written.
`include "bby_assert.svh"

module bby_reassembly
  import bby_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic         [REASM_TIMEOUT_W-1:0] timeout_i,
    input  time_t                              time_now_i,
    input  logic         [    NUM_STREAMS-1:0] stream_active_i,
    // From the parsers
    input  logic         [      NUM_PORTS-1:0] frag_valid_i,
    input  frag_desc_t   [      NUM_PORTS-1:0] frag_i,
    output logic         [      NUM_PORTS-1:0] frag_ready_o,
    // To the window
    output logic         [      NUM_PORTS-1:0] desc_valid_o,
    output msg_desc_t    [      NUM_PORTS-1:0] desc_o,
    input  logic         [      NUM_PORTS-1:0] desc_ready_i,
    // Joins to the cell manager
    output logic                               join_valid_o,
    output link_write_t                        join_o,
    input  logic                               join_ready_i,
    // Chain returns
    output logic                               ret_valid_o,
    output chain_t                             ret_chain_o,
    input  logic                               ret_ready_i,
    // Counter events
    output logic                               event_valid_o,
    output stream_t                            event_stream_o,
    output reasm_event_e                       event_o,
    output logic         [    NUM_STREAMS-1:0] busy_o
);

  localparam int unsigned SLOTS = REASM_ENTRIES;
  localparam int unsigned BLOCKS = 2 * SLOTS;
  localparam int unsigned BLOCK_W = REASM_ENTRY_W + 1;
  localparam int unsigned ROW_W = BLOCK_W + SUBSEQ_W;
  localparam int unsigned FRAG_CELLS_W = $clog2(MAX_FRAME_CELLS + 1);
  localparam int unsigned HELD_W = SUBSEQ_W + 1;
  localparam int unsigned JOIN_DEPTH = 8;
  localparam int unsigned JOIN_COUNT_W = 5;
  localparam int unsigned ALONE_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned LENGTH_W = MSG_BYTES_W + 4;

  typedef logic [MAX_FRAGMENTS-1:0] mask_t;

  localparam int unsigned RECORD_W = 2 * CELL_W + FRAG_CELLS_W + LINK_BYTES_W;
  // A message in progress
  typedef struct packed {
    stream_t                stream;
    seq_t                   seq;
    logic                   half;
    mask_t                  mask;
    logic [HELD_W-1:0]      held;
    logic                   last_known;
    logic [SUBSEQ_W-1:0]    last;
    cell_t                  first_head;
    cell_t                  last_tail;
    logic [MSG_BYTES_W-1:0] bytes;
    logic [CHAIN_LEN_W-1:0] cells;
    frame_t                 frame;
    index_t                 index;
    count_t                 count;
    packing_e               packing;
    time_t                  arrival;
  } slot_t;

  typedef enum logic [2:0] {
    OP_NONE      = 3'd0,
    OP_WHOLE     = 3'd1,
    OP_ALONE     = 3'd2,
    OP_MALFORMED = 3'd3,
    OP_ADD       = 3'd4,
    OP_CREATE    = 3'd5
  } op_e;

  // Table state
  slot_t [SLOTS-1:0] slot_q;
  logic [SLOTS-1:0] live_q;
  logic [SLOTS-1:0][SLOTS-1:0] older_q;
  logic [NUM_STREAMS-1:0] newest_valid_q;
  seq_t [NUM_STREAMS-1:0] newest_q;
  logic [BLOCKS-1:0] block_idle;

  // Shared counts
  logic [JOIN_COUNT_W-1:0] owed_q;
  logic join_pop;
  logic [LEVEL_W-1:0] alone_level;
  logic [NUM_PORTS-1:0][LEVEL_W-1:0] whole_level;
  logic [NUM_PORTS-1:0][LEVEL_W-1:0] done_level;

  // Stages, declared here for the intake
  logic s1_valid_q;
  frag_desc_t s1_q;
  logic [PORT_W-1:0] s1_port_q;
  logic [NUM_STREAMS-1:0] s1_stream_q;
  mask_t s1_bit_q;
  mask_t s1_above_q;
  mask_t s1_below_q;
  logic s2_valid_q;
  frag_desc_t s2_q;
  logic [PORT_W-1:0] s2_port_q;
  logic [1:0] checking;
  logic [1:0][PORT_W-1:0] checking_port;

  // Intake
  bby_reassembly_intake #(
      .JOIN_DEPTH  (JOIN_DEPTH),
      .ALONE_DEPTH (ALONE_DEPTH),
      .OUT_DEPTH   (OUT_DEPTH),
      .LEVEL_W     (LEVEL_W),
      .JOIN_COUNT_W(JOIN_COUNT_W)
  ) u_intake (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frag_valid_i      (frag_valid_i),
      .frag_i            (frag_i),
      .frag_ready_o      (frag_ready_o),
      .owed_i            (owed_q),
      .alone_level_i     (alone_level),
      .whole_level_i     (whole_level),
      .done_level_i      (done_level),
      .pending_fragment_i(s2_valid_q && s2_q.fragment),
      .pending_port_i    (s2_port_q),
      .complete_i        (checking),
      .complete_port_i   (checking_port),
      .valid_o           (s1_valid_q),
      .desc_o            (s1_q),
      .port_o            (s1_port_q),
      .stream_o          (s1_stream_q),
      .bit_o             (s1_bit_q),
      .above_o           (s1_above_q),
      .below_o           (s1_below_q)
  );

  // Stage 1: lookup
  logic [SLOTS-1:0] hit;
  stream_t [SLOTS-1:0] slot_stream;
  seq_t [SLOTS-1:0] slot_seq;
  logic [SLOTS-1:0] slot_half;
  logic s2_first_q;
  logic [LENGTH_W-1:0] s2_five_count_q;
  mask_t s2_bit_q;
  mask_t s2_above_q;
  logic s2_stale_q;
  logic s2_running_q;
  logic s2_newer_q;
  logic s2_duplicate_q;
  logic s2_malformed_q;
  logic s2_complete_q;
  mask_t [SLOTS-1:0] slot_mask;
  logic [SLOTS-1:0] slot_last_known;
  logic [SLOTS-1:0][SUBSEQ_W-1:0] slot_last;
  logic [SLOTS-1:0][HELD_W-1:0] slot_held;
  logic [SLOTS-1:0] s2_hit_q;
  logic [REASM_ENTRY_W-1:0] s2_hit_index_q;
  slot_t s2_slot_q;
  logic s2_free_any_q;
  logic [SLOTS-1:0] s2_free_q;
  logic [REASM_ENTRY_W-1:0] s2_free_index_q;
  logic s2_free_half_q;
  logic s2_victim_any_q;
  logic [SLOTS-1:0] s2_victim_q;
  logic [REASM_ENTRY_W-1:0] s2_victim_index_q;
  logic s2_victim_half_q;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_stream[i] = slot_q[i].stream;
      slot_seq[i] = slot_q[i].seq;
      slot_half[i] = slot_q[i].half;
      slot_mask[i] = slot_q[i].mask;
      slot_last_known[i] = slot_q[i].last_known;
      slot_last[i] = slot_q[i].last;
      slot_held[i] = slot_q[i].held;
    end
  end

  bby_reassembly_lookup #(
      .SLOT_BITS($bits(slot_t)),
      .LENGTH_W (LENGTH_W)
  ) u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stream_active_i  (stream_active_i),
      .valid_i          (s1_valid_q),
      .desc_i           (s1_q),
      .port_i           (s1_port_q),
      .stream_i         (s1_stream_q),
      .bit_i            (s1_bit_q),
      .above_i          (s1_above_q),
      .below_i          (s1_below_q),
      .live_i           (live_q),
      .slot_i           (slot_q),
      .slot_stream_i    (slot_stream),
      .slot_seq_i       (slot_seq),
      .slot_half_i      (slot_half),
      .slot_mask_i      (slot_mask),
      .slot_last_known_i(slot_last_known),
      .slot_last_i      (slot_last),
      .slot_held_i      (slot_held),
      .older_i          (older_q),
      .block_idle_i     (block_idle),
      .newest_valid_i   (newest_valid_q),
      .newest_i         (newest_q),
      .look_hit_o       (hit),
      .valid_o          (s2_valid_q),
      .desc_o           (s2_q),
      .port_o           (s2_port_q),
      .first_o          (s2_first_q),
      .five_count_o     (s2_five_count_q),
      .bit_o            (s2_bit_q),
      .above_o          (s2_above_q),
      .stale_o          (s2_stale_q),
      .running_o        (s2_running_q),
      .newer_o          (s2_newer_q),
      .duplicate_o      (s2_duplicate_q),
      .malformed_o      (s2_malformed_q),
      .complete_o       (s2_complete_q),
      .hit_o            (s2_hit_q),
      .hit_index_o      (s2_hit_index_q),
      .slot_o           (s2_slot_q),
      .free_any_o       (s2_free_any_q),
      .free_o           (s2_free_q),
      .free_index_o     (s2_free_index_q),
      .free_half_o      (s2_free_half_q),
      .victim_any_o     (s2_victim_any_q),
      .victim_o         (s2_victim_q),
      .victim_index_o   (s2_victim_index_q),
      .victim_half_o    (s2_victim_half_q)
  );

  // Stage 2: decision
  stream_t op_stream;
  seq_t op_seq;
  logic [SUBSEQ_W-1:0] op_subseq;
  logic hit_live;
  logic victim_live;

  assign op_stream = s2_q.msg.stream;
  assign op_seq = s2_q.msg.seq;
  assign op_subseq = s2_q.subseq;

  // A stop or a timeout may have dropped the matched slot or the victim
  // after the lookup. A matched slot that is gone counts as no match, and a
  // victim that is gone is a free slot with its other block idle.
  assign hit_live = (s2_hit_q & live_q) != '0;
  assign victim_live = (s2_victim_q & live_q) != '0;

  // Outcome
  op_e op;
  logic duplicate;
  logic malformed;
  logic [SLOTS-1:0] new_slot;
  logic [REASM_ENTRY_W-1:0] new_index;
  logic new_half;
  logic evict;

  assign duplicate = hit_live && s2_duplicate_q;
  assign malformed = hit_live && s2_malformed_q;

  always_comb begin
    op = OP_NONE;
    new_slot = s2_free_q;
    new_index = s2_free_index_q;
    new_half = s2_free_half_q;
    evict = 1'b0;
    if (s2_valid_q) begin
      if (!s2_q.fragment) begin
        op = OP_WHOLE;
      end else if (!s2_running_q || s2_stale_q || duplicate) begin
        op = OP_ALONE;
      end else if (malformed) begin
        op = OP_MALFORMED;
      end else if (hit_live) begin
        op = OP_ADD;
      end else if (s2_free_any_q) begin
        op = OP_CREATE;
      end else if (s2_victim_any_q) begin
        op = OP_CREATE;
        new_slot = s2_victim_q;
        new_index = s2_victim_index_q;
        new_half = s2_victim_half_q;
        evict = victim_live;
      end else begin
        op = OP_ALONE;
      end
    end
  end

  // Entry after the fragment is added
  slot_t added;
  logic  complete;
  logic  read_low;
  logic  read_high;

  always_comb begin
    added = s2_slot_q;
    added.mask = s2_slot_q.mask | s2_bit_q;
    added.held = s2_slot_q.held + 1'b1;
    added.bytes = s2_slot_q.bytes + MSG_BYTES_W'(s2_q.bytes);
    added.cells = s2_slot_q.cells + s2_q.msg.body.chain.length;
    if (s2_q.last) begin
      added.last_known = 1'b1;
      added.last = op_subseq;
      added.last_tail = s2_q.msg.body.chain.tail;
    end
    if (s2_first_q) begin
      added.first_head = s2_q.msg.body.chain.head;
      added.frame = s2_q.msg.body.frame;
      added.index = s2_q.msg.body.index;
      added.count = s2_q.msg.body.count;
      added.packing = s2_q.msg.body.packing;
    end
  end

  assign complete  = s2_complete_q;
  assign read_low  = (s2_slot_q.mask & (s2_bit_q >> 1)) != '0;
  assign read_high = (s2_slot_q.mask & (s2_bit_q << 1)) != '0;

  slot_t created;

  always_comb begin
    created = '0;
    created.stream = op_stream;
    created.seq = op_seq;
    created.half = new_half;
    created.mask = s2_bit_q;
    created.held = HELD_W'(1);
    created.last_known = s2_q.last;
    created.last = op_subseq;
    created.first_head = s2_q.msg.body.chain.head;
    created.last_tail = s2_q.msg.body.chain.tail;
    created.bytes = MSG_BYTES_W'(s2_q.bytes);
    created.cells = s2_q.msg.body.chain.length;
    created.frame = s2_q.msg.body.frame;
    created.index = s2_q.msg.body.index;
    created.count = s2_q.msg.body.count;
    created.packing = s2_q.msg.body.packing;
    created.arrival = s2_q.msg.arrival;
  end

  // Timeout scan
  logic creating;
  logic expired;
  logic [REASM_ENTRY_W-1:0] expired_index;
  time_t [SLOTS-1:0] arrival;

  assign creating = op == OP_CREATE;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      arrival[i] = slot_q[i].arrival;
    end
  end

  bby_reassembly_scan u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .timeout_i      (timeout_i),
      .time_now_i     (time_now_i),
      .live_i         (live_q),
      .arrival_i      (arrival),
      .create_valid_i (creating),
      .create_index_i (new_index),
      .expired_o      (expired),
      .expired_index_o(expired_index)
  );

  // Drops and updates
  logic [SLOTS-1:0] add_slot;
  logic [SLOTS-1:0] create_slot;
  logic [SLOTS-1:0] drop;
  logic [SLOTS-1:0] drop_stale;
  logic [SLOTS-1:0] drop_expired;
  logic [SLOTS-1:0] drop_half;
  mask_t [SLOTS-1:0] drop_mask;
  stream_t [SLOTS-1:0] drop_stream;
  logic check;

  assign add_slot = op == OP_ADD ? s2_hit_q : '0;
  assign create_slot = creating ? new_slot : '0;
  assign check = op == OP_ADD && complete;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      drop_half[i]   = slot_q[i].half;
      drop_mask[i]   = slot_q[i].mask;
      drop_stream[i] = slot_q[i].stream;
    end
  end

  bby_reassembly_table #(
      .SLOT_BITS($bits(slot_t))
  ) u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stream_active_i (stream_active_i),
      .decision_valid_i(s2_valid_q),
      .newer_i         (s2_newer_q),
      .stream_i        (op_stream),
      .seq_i           (op_seq),
      .add_i           (add_slot),
      .create_i        (create_slot),
      .complete_i      (complete),
      .added_i         (added),
      .created_i       (created),
      .malformed_i     (op == OP_MALFORMED ? s2_hit_q : '0),
      .evict_i         (evict ? s2_victim_q : '0),
      .expired_i       (expired),
      .expired_index_i (expired_index),
      .spare_i         (s1_valid_q ? hit : '0),
      .slot_stream_i   (slot_stream),
      .slot_seq_i      (slot_seq),
      .slot_o          (slot_q),
      .live_o          (live_q),
      .older_o         (older_q),
      .newest_valid_o  (newest_valid_q),
      .newest_o        (newest_q),
      .drop_o          (drop),
      .drop_stale_o    (drop_stale),
      .drop_expired_o  (drop_expired)
  );

  // Stages 3 and 4, the length check. Five times the count is registered by
  // the lookup for the descriptor and added here from flops for the entry,
  // so the select on subsequence 0 comes after both adds.
  logic [LENGTH_W-1:0] five_count;
  msg_desc_t completed;
  logic s4_alone;
  stream_t s4_stream;
  logic [BLOCK_W-1:0] s4_block;
  msg_desc_t s4_desc;
  logic s4_length_ok;
  logic s4_pass;

  assign five_count = s2_first_q ? s2_five_count_q :
      (LENGTH_W'(s2_slot_q.count) << 2) + LENGTH_W'(s2_slot_q.count);

  always_comb begin
    completed.stream = op_stream;
    completed.seq = op_seq;
    completed.arrival = s2_q.msg.arrival;
    completed.body.frame = added.frame;
    completed.body.index = added.index;
    completed.body.count = added.count;
    completed.body.packing = added.packing;
    completed.body.chain = '{head: added.first_head, tail: added.last_tail, length: added.cells};
  end

  bby_reassembly_length #(
      .BLOCK_W (BLOCK_W),
      .LENGTH_W(LENGTH_W)
  ) u_length (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .check_i     (check),
      .alone_i     (op == OP_ALONE),
      .stream_i    (op_stream),
      .port_i      (s2_port_q),
      .block_i     ({s2_hit_index_q, s2_slot_q.half}),
      .desc_i      (completed),
      .bytes_i     (added.bytes),
      .five_count_i(five_count),
      .complete_o  (checking),
      .port_o      (checking_port),
      .alone_o     (s4_alone),
      .stream_o    (s4_stream),
      .block_o     (s4_block),
      .desc_o      (s4_desc),
      .length_ok_o (s4_length_ok),
      .pass_o      (s4_pass)
  );

  // Records and joins
  logic [1:0] free_read;
  logic [ROW_W-1:0] free_row;
  logic [1:0] copy_idle;
  logic [1:0][RECORD_W-1:0] ram_rdata;

  bby_reassembly_records #(
      .JOIN_DEPTH(JOIN_DEPTH)
  ) u_records (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_valid_i(op == OP_ADD || creating),
      .row_i({
        (creating ? new_index : s2_hit_index_q), (creating ? new_half : s2_slot_q.half), op_subseq
      }),
      .chain_i(s2_q.msg.body.chain),
      .bytes_low_i(s2_q.bytes[5:0]),
      .low_i(op == OP_ADD && read_low),
      .high_i(op == OP_ADD && read_high),
      .free_read_i(free_read),
      .free_row_i(free_row),
      .copy_idle_o(copy_idle),
      .rdata_o(ram_rdata),
      .join_valid_o(join_valid_o),
      .join_o(join_o),
      .join_ready_i(join_ready_i),
      .owed_o(owed_q),
      .join_accept_o(join_pop)
  );

  // Fragments dropped alone go straight back
  logic   alone_push;
  logic   alone_pop;
  logic   alone_empty;
  chain_t alone_head;

  assign alone_push = op == OP_ALONE || op == OP_MALFORMED;

  bby_fifo #(
      .WIDTH($bits(chain_t)),
      .DEPTH(ALONE_DEPTH)
  ) u_alone_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (alone_push),
      .push_data_i (s2_q.msg.body.chain),
      .pop_i       (alone_pop),
      .head_o      (alone_head),
      .empty_o     (alone_empty),
      .full_o      (),
      .level_o     (alone_level),
      .entry_o     (),
      .read_index_o()
  );

  // Dropped entries
  logic free_ret_valid;
  chain_t free_ret_chain;
  logic free_ret_ready;
  logic [NUM_STREAMS-1:0] free_busy;
  logic op_event;
  logic free_event_valid;
  stream_t free_event_stream;

  assign op_event = s4_alone || s4_pass;

  bby_reassembly_free u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .claim_valid_i  (creating),
      .claim_block_i  ({new_index, new_half}),
      .drop_i         (drop),
      .drop_half_i    (drop_half),
      .drop_mask_i    (drop_mask),
      .drop_stream_i  (drop_stream),
      .check_valid_i  (check),
      .check_block_i  ({s2_hit_index_q, s2_slot_q.half}),
      .check_mask_i   (added.mask),
      .check_stream_i (op_stream),
      .checked_valid_i(checking[1]),
      .checked_block_i(s4_block),
      .checked_pass_i (s4_length_ok),
      .idle_o         (block_idle),
      .busy_o         (free_busy),
      .join_owed_i    (owed_q),
      .join_accept_i  (join_pop),
      .copy_idle_i    (copy_idle),
      .read_o         (free_read),
      .read_row_o     (free_row),
      .rdata_i        (ram_rdata),
      .event_busy_i   (op_event),
      .event_valid_o  (free_event_valid),
      .event_stream_o (free_event_stream),
      .ret_valid_o    (free_ret_valid),
      .ret_chain_o    (free_ret_chain),
      .ret_ready_i    (free_ret_ready)
  );

  // Return merge. Fragments dropped alone go first because the intake waits
  // on their queue, while a dropped entry can take its time.
  logic ret_hold_q;
  logic ret_hold_free_q;
  logic show_free;

  assign show_free = ret_hold_q ? ret_hold_free_q : alone_empty;
  assign ret_valid_o = show_free ? free_ret_valid : !alone_empty;
  assign ret_chain_o = show_free ? free_ret_chain : alone_head;
  assign alone_pop = ret_valid_o && ret_ready_i && !show_free;
  assign free_ret_ready = ret_ready_i && show_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_hold_q <= 1'b0;
      ret_hold_free_q <= 1'b0;
    end else begin
      ret_hold_q <= ret_valid_o && !ret_ready_i;
      ret_hold_free_q <= show_free;
    end
  end

  // Counter events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
      event_stream_o <= '0;
      event_o <= REASM_NONE;
    end else begin
      event_valid_o <= op_event || free_event_valid;
      if (op_event) begin
        event_stream_o <= s4_stream;
        event_o <= s4_pass ? REASM_DONE : REASM_FRAGMENT_DROP;
      end else if (free_event_valid) begin
        event_stream_o <= free_event_stream;
        event_o <= REASM_ENTRY_DROP;
      end else begin
        event_o <= REASM_NONE;
      end
    end
  end

  // Descriptors out, per port
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] out_busy;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bby_reassembly_output u_output (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .whole_push_i (s1_valid_q && !s1_q.fragment && s1_port_q == PORT_W'(p)),
        .whole_i      (s1_q.msg),
        .done_push_i  (s4_pass && checking_port[1] == PORT_W'(p)),
        .done_i       (s4_desc),
        .done_wait_i  (owed_q - JOIN_COUNT_W'(join_pop)),
        .join_accept_i(join_pop),
        .whole_level_o(whole_level[p]),
        .done_level_o (done_level[p]),
        .desc_valid_o (desc_valid_o[p]),
        .desc_o       (desc_o[p]),
        .desc_ready_i (desc_ready_i[p]),
        .busy_o       (out_busy[p])
    );
  end

  // Streams with anything here
  always_comb begin
    busy_o = free_busy | out_busy[0] | out_busy[1];
    for (int i = 0; i < SLOTS; i++) begin
      if (live_q[i]) begin
        busy_o[slot_q[i].stream] = 1'b1;
      end
    end
    if (s1_valid_q) begin
      busy_o[s1_q.msg.stream] = 1'b1;
    end
    if (s2_valid_q) begin
      busy_o[op_stream] = 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic one_entry_per_message;

  always_comb begin
    one_entry_per_message = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = i + 1; j < SLOTS; j++) begin
        if (live_q[i] && live_q[j] && slot_q[i].stream == slot_q[j].stream &&
            slot_q[i].seq == slot_q[j].seq) begin
          one_entry_per_message = 1'b0;
        end
      end
    end
  end
`endif

  // verilog_format: off
  `BBY_ASSERT(a_one_entry_per_message, one_entry_per_message)

  `BBY_ASSERT(a_lookup_alone, s1_valid_q && s1_q.fragment |-> !s2_valid_q)

  `BBY_ASSERT(a_ret_held, ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(ret_chain_o))

  `BBY_ASSERT(a_alone_no_overflow, alone_push |-> alone_level < LEVEL_W'(ALONE_DEPTH))

  // Coverage
  `BBY_COVER(c_eviction, evict)

  `BBY_COVER(c_stale_entry_drop, |drop_stale)

  `BBY_COVER(c_stale_fragment_drop, op == OP_ALONE && s2_running_q && s2_stale_q)

  `BBY_COVER(c_timeout_drop, |drop_expired)

  `BBY_COVER(c_duplicate, op == OP_ALONE && s2_running_q && !s2_stale_q && duplicate)

  `BBY_COVER(c_malformed_second_last, op == OP_MALFORMED && s2_q.last && s2_slot_q.last_known)

  `BBY_COVER(c_malformed_above_last,
             op == OP_MALFORMED && s2_slot_q.last_known && s2_slot_q.last < op_subseq)

  `BBY_COVER(c_malformed_last_below_held,
             op == OP_MALFORMED && s2_q.last && (s2_slot_q.mask & s2_above_q) != '0)

  `BBY_COVER(c_malformed_length, checking[1] && !s4_length_ok)

  `BBY_COVER(c_completion_owes_two_joins, check && read_low && read_high)

  `BBY_COVER(c_alone_without_place,
             op == OP_ALONE && s2_running_q && !s2_stale_q && !duplicate && !hit_live &&
             !s2_free_any_q && !s2_victim_any_q)

  `BBY_COVER(c_desc_held, |(desc_valid_o & ~desc_ready_i))

  // verilog_format: on

endmodule
