// Sequence windows of every stream and the stored message descriptors
//
// Inserts from the window and decides from playout share one pipeline that
// takes one operation per cycle. Each stream keeps its head, anchored flag and
// occupancy map in flops and its descriptors in one RAM, and a stream with an
// operation in flight is locked out of admission until that operation has
// written its state back, so every operation reads the state its predecessor
// left. Decides find the first message from the head by rotate and priority
// encode, read its body and compare it with the cursor.
`include "bby_assert.svh"

module bby_reorder
  import bby_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        ins_valid_i,
    input  insert_req_t ins_i,
    output logic        ins_ready_o,
    output logic        ins_rsp_valid_o,
    output insert_rsp_t ins_rsp_o,
    input  logic        dec_valid_i,
    input  decide_req_t dec_i,
    output logic        dec_ready_o,
    output logic        dec_rsp_valid_o,
    output decide_rsp_t dec_rsp_o
);

  localparam int unsigned RAM_DEPTH = NUM_STREAMS * WINDOW_SLOTS;
  localparam int unsigned RAM_ADDR_W = STREAM_W + SLOT_W;
  localparam int unsigned RAM_WIDTH = 128;
  localparam int unsigned BODY_W = $bits(msg_body_t);

  typedef logic [WINDOW_SLOTS-1:0] map_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;

  // Decide request without its stream
  typedef struct packed {
    frame_t             frame;
    index_t             index;
    logic [INDEX_W-1:0] ready_count;
    logic               stopping;
  } cursor_t;

  // Stream state
  seq_t [NUM_STREAMS-1:0] head_q, head_d;
  logic [NUM_STREAMS-1:0] anchored_q, anchored_d;
  map_t [NUM_STREAMS-1:0] occupancy_q, occupancy_d;
  logic [NUM_STREAMS-1:0] lock_q, lock_d;
  logic decide_turn_q;

  // Admission
  logic ins_eligible;
  logic dec_eligible;
  logic take_insert;
  logic take_decide;

  assign ins_eligible = ins_valid_i && !lock_q[ins_i.stream];
  assign dec_eligible = dec_valid_i && !lock_q[dec_i.stream];
  assign take_insert  = ins_eligible && (!dec_eligible || !decide_turn_q);
  assign take_decide  = dec_eligible && (!ins_eligible || decide_turn_q);
  assign ins_ready_o  = take_insert;
  assign dec_ready_o  = take_decide;

  // State of both requested streams. No operation of an admitted stream is in
  // flight, so its state cannot change before stage 1 uses the copy.
  seq_t ins_head;
  seq_t dec_head;
  logic ins_anchored;
  logic dec_anchored;
  map_t ins_map;
  map_t dec_map;

  assign ins_head     = head_q[ins_i.stream];
  assign dec_head     = head_q[dec_i.stream];
  assign ins_anchored = anchored_q[ins_i.stream];
  assign dec_anchored = anchored_q[dec_i.stream];
  assign ins_map      = occupancy_q[ins_i.stream];
  assign dec_map      = occupancy_q[dec_i.stream];

  // Stage 1: request
  logic      s1_valid_q;
  logic      s1_decide_q;
  stream_t   s1_stream_q;
  seq_t      s1_seq_q;
  msg_body_t s1_body_q;
  cursor_t   s1_dec_q;
  seq_t      s1_ins_head_q;
  logic      s1_ins_anchored_q;
  map_t      s1_ins_map_q;
  seq_t      s1_dec_head_q;
  logic      s1_dec_anchored_q;
  map_t      s1_dec_map_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_decide_q   <= 1'b0;
      s1_stream_q   <= '0;
      decide_turn_q <= 1'b0;
    end else begin
      s1_valid_q  <= take_insert || take_decide;
      s1_decide_q <= take_decide;
      s1_stream_q <= take_decide ? dec_i.stream : ins_i.stream;
      if (take_insert || take_decide) begin
        decide_turn_q <= take_insert;
      end
    end
  end

  // Both requests and their streams' state are copied every cycle, and stage 1
  // uses the side that was admitted. Enables would put the admission choice,
  // with its lock lookups, in front of every one of these flops.
  always_ff @(posedge clk_i) begin
    s1_seq_q             <= ins_i.seq;
    s1_body_q            <= ins_i.body;
    s1_ins_head_q        <= ins_head;
    s1_ins_anchored_q    <= ins_anchored;
    s1_ins_map_q         <= ins_map;
    s1_dec_q.frame       <= dec_i.frame;
    s1_dec_q.index       <= dec_i.index;
    s1_dec_q.ready_count <= dec_i.ready_count;
    s1_dec_q.stopping    <= dec_i.stopping;
    s1_dec_head_q        <= dec_head;
    s1_dec_anchored_q    <= dec_anchored;
    s1_dec_map_q         <= dec_map;
  end

  // Stage 1: insert verdict, map rotated to the head
  seq_t s1_offset;
  logic s1_in_window;
  logic s1_occupied;
  logic s1_anchored;
  verdict_e s1_verdict;
  map_t s1_rotated;

  assign s1_offset    = s1_seq_q - s1_ins_head_q;
  assign s1_in_window = (s1_offset < seq_t'(WINDOW_SLOTS));
  assign s1_occupied  = s1_ins_map_q[s1_seq_q[SLOT_W-1:0]];
  assign s1_anchored  = s1_decide_q ? s1_dec_anchored_q : s1_ins_anchored_q;
  assign s1_rotated   = map_t'({s1_dec_map_q, s1_dec_map_q} >> s1_dec_head_q[SLOT_W-1:0]);

  always_comb begin
    if (!s1_ins_anchored_q) begin
      s1_verdict = VERDICT_INSERTED;
    end else if (!s1_in_window) begin
      s1_verdict = VERDICT_OUTSIDE;
    end else if (s1_occupied) begin
      s1_verdict = VERDICT_DUPLICATE;
    end else begin
      s1_verdict = VERDICT_INSERTED;
    end
  end

  // Stage 2 registers
  logic      s2_valid_q;
  logic      s2_decide_q;
  stream_t   s2_stream_q;
  seq_t      s2_ins_seq_q;
  msg_body_t s2_body_q;
  cursor_t   s2_dec_q;
  verdict_e  s2_verdict_q;
  logic      s2_anchored_q;
  seq_t      s2_head_q;
  map_t      s2_rotated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_decide_q <= 1'b0;
      s2_stream_q <= '0;
    end else begin
      s2_valid_q  <= s1_valid_q;
      s2_decide_q <= s1_decide_q;
      s2_stream_q <= s1_stream_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ins_seq_q  <= s1_seq_q;
      s2_body_q     <= s1_body_q;
      s2_dec_q      <= s1_dec_q;
      s2_verdict_q  <= s1_verdict;
      s2_anchored_q <= s1_anchored;
      s2_head_q     <= s1_dec_head_q;
      s2_rotated_q  <= s1_rotated;
    end
  end

  // Stage 2: first message from the head, insert commit
  logic  s2_found;
  slot_t s2_first;
  logic  s2_insert_commit;
  logic  s2_inserted;
  seq_t  s2_seq;

  always_comb begin
    s2_first = '0;
    for (int i = WINDOW_SLOTS - 1; i >= 0; i--) begin
      if (s2_rotated_q[i]) begin
        s2_first = slot_t'(i);
      end
    end
  end

  assign s2_found = s2_anchored_q && (s2_rotated_q != '0);
  assign s2_seq = s2_head_q + seq_t'(s2_first);
  assign s2_insert_commit = s2_valid_q && !s2_decide_q;
  assign s2_inserted = s2_insert_commit && (s2_verdict_q == VERDICT_INSERTED);

  // Stage 3: the one RAM access, insert write or decide read
  logic      s3_valid_q;
  stream_t   s3_stream_q;
  logic      s3_ram_en_q;
  logic      s3_ram_we_q;
  ram_addr_t s3_addr_q;
  msg_body_t s3_body_q;
  cursor_t   s3_dec_q;
  logic      s3_found_q;
  seq_t      s3_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_stream_q <= '0;
      s3_ram_en_q <= 1'b0;
      s3_ram_we_q <= 1'b0;
      s3_addr_q   <= '0;
      s3_found_q  <= 1'b0;
    end else begin
      s3_valid_q  <= s2_valid_q && s2_decide_q;
      s3_stream_q <= s2_stream_q;
      s3_ram_en_q <= s2_inserted || (s2_valid_q && s2_decide_q && s2_found);
      s3_ram_we_q <= s2_inserted;
      s3_found_q  <= s2_found;
      if (s2_decide_q) begin
        s3_addr_q <= {s2_stream_q, s2_seq[SLOT_W-1:0]};
      end else begin
        s3_addr_q <= {s2_stream_q, s2_ins_seq_q[SLOT_W-1:0]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_body_q <= s2_body_q;
      s3_dec_q  <= s2_dec_q;
      s3_seq_q  <= s2_seq;
    end
  end

  // Insert response
  logic        ins_rsp_valid_q;
  insert_rsp_t ins_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_rsp_valid_q <= 1'b0;
    end else begin
      ins_rsp_valid_q <= s2_insert_commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_insert_commit) begin
      ins_rsp_q.stream  <= s2_stream_q;
      ins_rsp_q.verdict <= s2_verdict_q;
      ins_rsp_q.chain   <= s2_body_q.chain;
    end
  end

  assign ins_rsp_valid_o = ins_rsp_valid_q;
  assign ins_rsp_o       = ins_rsp_q;

  // Descriptor RAM, the body fills the low bits of the word
  // verilator lint_off UNUSEDSIGNAL
  logic [RAM_WIDTH-1:0] ram_rdata;
  // verilator lint_on UNUSEDSIGNAL

  bby_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH),
      .MACRO("fakeram_256x128")
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (s3_ram_en_q),
      .we_i   (s3_ram_we_q),
      .addr_i (s3_addr_q),
      .wdata_i(RAM_WIDTH'(s3_body_q)),
      .rdata_o(ram_rdata)
  );

  // Stage 3: is the message the last one of its stream
  logic s3_others;
  map_t s3_slot_mask;

  assign s3_slot_mask = map_t'(1) << s3_addr_q[SLOT_W-1:0];
  assign s3_others = (occupancy_q[s3_stream_q] & ~s3_slot_mask) != '0;

  // Stages 4 and 5 wait for read data
  logic s4_valid_q, s5_valid_q;
  stream_t s4_stream_q, s5_stream_q;
  logic s4_found_q, s5_found_q;
  logic s4_others_q, s5_others_q;
  slot_t s4_slot_q, s5_slot_q;
  seq_t s4_seq_q, s5_seq_q;
  cursor_t s4_dec_q, s5_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q  <= 1'b0;
      s5_valid_q  <= 1'b0;
      s4_stream_q <= '0;
      s5_stream_q <= '0;
    end else begin
      s4_valid_q  <= s3_valid_q;
      s5_valid_q  <= s4_valid_q;
      s4_stream_q <= s3_stream_q;
      s5_stream_q <= s4_stream_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_found_q  <= s3_found_q;
      s4_others_q <= s3_others;
      s4_slot_q   <= s3_addr_q[SLOT_W-1:0];
      s4_seq_q    <= s3_seq_q;
      s4_dec_q    <= s3_dec_q;
    end
    if (s4_valid_q) begin
      s5_found_q  <= s4_found_q;
      s5_others_q <= s4_others_q;
      s5_slot_q   <= s4_slot_q;
      s5_seq_q    <= s4_seq_q;
      s5_dec_q    <= s4_dec_q;
    end
  end

  // Stage 5: body against the cursor
  msg_body_t s5_read_body;
  msg_body_t s5_body;
  logic [FRAME_W-1:0] s5_frame_distance;
  index_t s5_gap;

  // The comparisons take the read word even when nothing was read, which
  // keeps the found select out of the subtractions. The outcome ignores
  // them for a decide that found nothing.
  assign s5_read_body = msg_body_t'(ram_rdata[BODY_W-1:0]);
  assign s5_body = s5_found_q ? s5_read_body : '0;
  assign s5_frame_distance = s5_read_body.frame - s5_dec_q.frame;
  assign s5_gap = s5_read_body.index - s5_dec_q.index;

  logic      s6_valid_q;
  stream_t   s6_stream_q;
  logic      s6_found_q;
  logic      s6_others_q;
  slot_t     s6_slot_q;
  seq_t      s6_seq_q;
  index_t    s6_ready_count_q;
  logic      s6_stopping_q;
  msg_body_t s6_body_q;
  logic      s6_same_frame_q;
  logic      s6_frame_before_q;
  logic      s6_index_equal_q;
  logic      s6_index_before_q;
  index_t    s6_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q  <= 1'b0;
      s6_stream_q <= '0;
    end else begin
      s6_valid_q  <= s5_valid_q;
      s6_stream_q <= s5_stream_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_found_q        <= s5_found_q;
      s6_others_q       <= s5_others_q;
      s6_slot_q         <= s5_slot_q;
      s6_seq_q          <= s5_seq_q;
      s6_ready_count_q  <= s5_dec_q.ready_count;
      s6_stopping_q     <= s5_dec_q.stopping;
      s6_body_q         <= s5_body;
      s6_same_frame_q   <= (s5_frame_distance == '0);
      s6_frame_before_q <= s5_frame_distance[FRAME_W-1];
      s6_index_equal_q  <= (s5_read_body.index == s5_dec_q.index);
      s6_index_before_q <= (s5_read_body.index < s5_dec_q.index);
      s6_gap_q          <= s5_gap;
    end
  end

  // Stage 6: outcome and decide commit
  decide_e s6_outcome;
  index_t s6_zero_count;
  logic s6_frees;

  always_comb begin
    s6_zero_count = '0;
    if (!s6_found_q) begin
      s6_outcome = s6_stopping_q ? DECIDE_NONE : DECIDE_ZERO;
      s6_zero_count = s6_stopping_q ? '0 : s6_ready_count_q;
    end else if (s6_stopping_q) begin
      s6_outcome = DECIDE_DISCARD;
    end else if (s6_frame_before_q || (s6_same_frame_q && s6_index_before_q)) begin
      s6_outcome = DECIDE_DISCARD;
    end else if (s6_same_frame_q && s6_index_equal_q) begin
      s6_outcome = DECIDE_RELEASE;
    end else begin
      s6_outcome = DECIDE_ZERO;
      if (s6_same_frame_q && (s6_gap_q < s6_ready_count_q)) begin
        s6_zero_count = s6_gap_q;
      end else begin
        s6_zero_count = s6_ready_count_q;
      end
    end
  end

  assign s6_frees = s6_valid_q && (s6_outcome == DECIDE_RELEASE || s6_outcome == DECIDE_DISCARD);

  // Decide response
  logic        dec_rsp_valid_q;
  decide_rsp_t dec_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_rsp_valid_q <= 1'b0;
    end else begin
      dec_rsp_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      dec_rsp_q.stream     <= s6_stream_q;
      dec_rsp_q.outcome    <= s6_outcome;
      dec_rsp_q.zero_count <= s6_zero_count;
      dec_rsp_q.body       <= s6_frees ? s6_body_q : '0;
      dec_rsp_q.empty      <= !s6_found_q || (s6_frees && !s6_others_q);
    end
  end

  assign dec_rsp_valid_o = dec_rsp_valid_q;
  assign dec_rsp_o       = dec_rsp_q;

  // State update
  always_comb begin
    head_d      = head_q;
    anchored_d  = anchored_q;
    occupancy_d = occupancy_q;
    lock_d      = lock_q;

    if (take_insert) begin
      lock_d[ins_i.stream] = 1'b1;
    end
    if (take_decide) begin
      lock_d[dec_i.stream] = 1'b1;
    end

    if (s2_insert_commit) begin
      lock_d[s2_stream_q] = 1'b0;
      if (s2_verdict_q == VERDICT_INSERTED) begin
        occupancy_d[s2_stream_q][s2_ins_seq_q[SLOT_W-1:0]] = 1'b1;
        if (!s2_anchored_q) begin
          anchored_d[s2_stream_q] = 1'b1;
          head_d[s2_stream_q] = s2_ins_seq_q - seq_t'(ANCHOR_BEHIND);
        end
      end
    end

    if (s6_valid_q) begin
      lock_d[s6_stream_q] = 1'b0;
      if (s6_frees) begin
        occupancy_d[s6_stream_q][s6_slot_q] = 1'b0;
        head_d[s6_stream_q] = s6_seq_q + seq_t'(1);
        if (!s6_others_q) begin
          anchored_d[s6_stream_q] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      anchored_q  <= '0;
      occupancy_q <= '0;
      lock_q      <= '0;
    end else begin
      head_q      <= head_d;
      anchored_q  <= anchored_d;
      occupancy_q <= occupancy_d;
      lock_q      <= lock_d;
    end
  end

  // verilog_format: off
  `BBY_ASSERT_INIT(a_body_fits, BODY_W <= RAM_WIDTH,
      "bby_reorder: message body does not fit the RAM word")

  // Operations of each stream in the pipeline
`ifndef SYNTHESIS
  logic [NUM_STREAMS-1:0][2:0] stream_ops;

  always_comb begin
    stream_ops = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_ops[s] = 3'(s1_valid_q && s1_stream_q == stream_t'(s))
                    + 3'(s2_valid_q && s2_stream_q == stream_t'(s))
                    + 3'(s3_valid_q && s3_stream_q == stream_t'(s))
                    + 3'(s4_valid_q && s4_stream_q == stream_t'(s))
                    + 3'(s5_valid_q && s5_stream_q == stream_t'(s))
                    + 3'(s6_valid_q && s6_stream_q == stream_t'(s));
    end
  end

  // Two copies on both ports, or a decide that meets its stream again, would
  // need two operations of one stream in the pipeline at once.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_checks
    `BBY_ASSERT(a_one_operation_per_stream, stream_ops[s] <= 3'd1)

    `BBY_ASSERT(a_lock_matches_pipeline, lock_q[s] == (stream_ops[s] == 3'd1))

    `BBY_ASSERT(a_anchored_iff_stored, anchored_q[s] == (occupancy_q[s] != '0))
  end
`endif

  // The copy taken at admission is still the stream's state
  `BBY_ASSERT(a_ins_state_copy,
      s1_valid_q && !s1_decide_q |-> s1_ins_head_q == head_q[s1_stream_q]
                     && s1_ins_anchored_q == anchored_q[s1_stream_q]
                     && s1_ins_map_q == occupancy_q[s1_stream_q])

  `BBY_ASSERT(a_dec_state_copy,
      s1_valid_q && s1_decide_q |-> s1_dec_head_q == head_q[s1_stream_q]
                     && s1_dec_anchored_q == anchored_q[s1_stream_q]
                     && s1_dec_map_q == occupancy_q[s1_stream_q])

  // Handshakes
  `BBY_ASSERT(a_ins_held, ins_valid_i && !ins_ready_o |=> ins_valid_i && $stable(ins_i))

  `BBY_ASSERT(a_dec_held, dec_valid_i && !dec_ready_o |=> dec_valid_i && $stable(dec_i))

  `BBY_ASSERT(a_dec_ready_count, dec_valid_i |-> dec_i.ready_count != '0 || dec_i.stopping)

  `BBY_ASSERT(a_one_admission, !(ins_ready_o && dec_ready_o))

  // Map consistency
  `BBY_ASSERT(a_insert_into_free_slot,
      s2_inserted |-> !occupancy_q[s2_stream_q][s2_ins_seq_q[SLOT_W-1:0]])

  `BBY_ASSERT(a_free_a_held_slot, s6_frees |-> occupancy_q[s6_stream_q][s6_slot_q])

  // No message lies between the head and the one a decide frees
`ifndef SYNTHESIS
  map_t  commit_map;
  map_t  commit_rotated;
  slot_t commit_offset;
  logic  first_from_head;

  always_comb begin
    commit_map = occupancy_q[s6_stream_q];
    commit_rotated = map_t'({commit_map, commit_map} >> head_q[s6_stream_q][SLOT_W-1:0]);
    commit_offset = s6_slot_q - head_q[s6_stream_q][SLOT_W-1:0];
    first_from_head = (commit_rotated & ((map_t'(1) << commit_offset) - map_t'(1))) == '0;
  end
`endif

  `BBY_ASSERT(a_first_from_head,
      s6_frees |-> first_from_head && s6_seq_q[SLOT_W-1:0] == s6_slot_q
                   && s6_seq_q - head_q[s6_stream_q] < seq_t'(WINDOW_SLOTS))

  // One response per request, in order, at a fixed latency
`ifndef SYNTHESIS
  localparam int unsigned INSERT_LATENCY = 3;
  localparam int unsigned DECIDE_LATENCY = 7;

  logic [INSERT_LATENCY-1:0] ins_sent_q;
  logic [DECIDE_LATENCY-1:0] dec_sent_q;
  stream_t ins_sent_stream_q[INSERT_LATENCY];
  stream_t dec_sent_stream_q[DECIDE_LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_sent_q <= '0;
      dec_sent_q <= '0;
    end else begin
      ins_sent_q <= {ins_sent_q[INSERT_LATENCY-2:0], ins_valid_i && ins_ready_o};
      dec_sent_q <= {dec_sent_q[DECIDE_LATENCY-2:0], dec_valid_i && dec_ready_o};
    end
  end

  always_ff @(posedge clk_i) begin
    ins_sent_stream_q[0] <= ins_i.stream;
    dec_sent_stream_q[0] <= dec_i.stream;
    for (int k = 1; k < INSERT_LATENCY; k++) begin
      ins_sent_stream_q[k] <= ins_sent_stream_q[k-1];
    end
    for (int k = 1; k < DECIDE_LATENCY; k++) begin
      dec_sent_stream_q[k] <= dec_sent_stream_q[k-1];
    end
  end
`endif

  `BBY_ASSERT(a_ins_rsp_once,
      ins_rsp_valid_o == ins_sent_q[INSERT_LATENCY-1]
      && (!ins_rsp_valid_o || ins_rsp_o.stream == ins_sent_stream_q[INSERT_LATENCY-1]))

  `BBY_ASSERT(a_dec_rsp_once,
      dec_rsp_valid_o == dec_sent_q[DECIDE_LATENCY-1]
      && (!dec_rsp_valid_o || dec_rsp_o.stream == dec_sent_stream_q[DECIDE_LATENCY-1]))

  // RAM consistency against a shadow of every write
`ifndef SYNTHESIS
  msg_body_t shadow_body[RAM_DEPTH];
  ram_addr_t read_addr_q[2];
  logic [1:0] read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[0], s3_ram_en_q && !s3_ram_we_q};
      read_addr_q[0] <= s3_addr_q;
      read_addr_q[1] <= read_addr_q[0];
      if (s3_ram_en_q && s3_ram_we_q) begin
        shadow_body[s3_addr_q] <= s3_body_q;
      end
    end
  end
`endif

  `BBY_ASSERT(a_ram_read_back,
      read_q[1] |-> s5_valid_q && s5_found_q
                    && msg_body_t'(ram_rdata[BODY_W-1:0]) == shadow_body[read_addr_q[1]])

  `BBY_ASSERT(a_ram_read_held_slot,
      s3_ram_en_q && !s3_ram_we_q |->
      occupancy_q[s3_addr_q[RAM_ADDR_W-1:SLOT_W]][s3_addr_q[SLOT_W-1:0]])

  // Insert verdicts and anchoring
  `BBY_COVER(c_verdict_duplicate, s2_insert_commit && s2_verdict_q == VERDICT_DUPLICATE)
  `BBY_COVER(c_verdict_outside, s2_insert_commit && s2_verdict_q == VERDICT_OUTSIDE)
  `BBY_COVER(c_outside_on_reused_slot,
      s1_valid_q && !s1_decide_q && s1_verdict == VERDICT_OUTSIDE && s1_occupied)
  `BBY_COVER(c_anchor, s2_inserted && !s2_anchored_q)

  // Decides
  `BBY_COVER(c_gap_across_wrap,
      s2_valid_q && s2_decide_q && s2_found && s2_first != '0 && s2_seq < s2_head_q)
  `BBY_COVER(c_head_wrap, s6_frees && seq_t'(s6_seq_q + seq_t'(1)) < head_q[s6_stream_q])
  `BBY_COVER(c_decide_stopping, s6_valid_q && s6_stopping_q && s6_found_q)
  // verilog_format: on

endmodule
