// Reorder harness: admission, responses and one tracked window slot.
// Every admitted request is carried down a delay line of the response
// latency, so a response that is missing, extra, late or for another stream
// shows at the output. One slot of one stream, chosen freely, is shadowed
// from its insert to its release. In a proof the descriptor RAM returns any
// data, so nothing here depends on what the RAM holds.
module bby_reorder_formal
  import bby_pkg::*;
#(
    parameter int unsigned INSERT_LATENCY = 3,
    parameter int unsigned DECIDE_LATENCY = 7
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  stream_t                  tracked_stream_i,
    input  logic        [SLOT_W-1:0] tracked_slot_i,
    input  logic                     ins_valid_i,
    input  insert_req_t              ins_i,
    output logic                     ins_ready_o,
    output logic                     ins_rsp_valid_o,
    output insert_rsp_t              ins_rsp_o,
    input  logic                     dec_valid_i,
    input  decide_req_t              dec_i,
    output logic                     dec_ready_o,
    output logic                     dec_rsp_valid_o,
    output decide_rsp_t              dec_rsp_o,
    // Read data of the descriptor RAM stand-in, unused in simulation
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [     127:0] ram_rdata_i
    // verilator lint_on UNUSEDSIGNAL
);

  typedef logic [WINDOW_SLOTS-1:0] map_t;

  bby_reorder u_reorder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ins_valid_i    (ins_valid_i),
      .ins_i          (ins_i),
      .ins_ready_o    (ins_ready_o),
      .ins_rsp_valid_o(ins_rsp_valid_o),
      .ins_rsp_o      (ins_rsp_o),
      .dec_valid_i    (dec_valid_i),
      .dec_i          (dec_i),
      .dec_ready_o    (dec_ready_o),
      .dec_rsp_valid_o(dec_rsp_valid_o),
      .dec_rsp_o      (dec_rsp_o)
  );

  // Unit state seen by the checks
  map_t [NUM_STREAMS-1:0] occupancy;
  logic [NUM_STREAMS-1:0] anchored;
  logic [NUM_STREAMS-1:0] lock;
  logic inserted;
  stream_t insert_stream;
  logic [SLOT_W-1:0] insert_slot;
  logic frees;
  stream_t free_stream;
  logic [SLOT_W-1:0] free_slot;

  assign occupancy = u_reorder.occupancy_q;
  assign anchored = u_reorder.anchored_q;
  assign lock = u_reorder.lock_q;
  assign inserted = u_reorder.s2_inserted;
  assign insert_stream = u_reorder.s2_stream_q;
  assign insert_slot = u_reorder.s2_ins_seq_q[SLOT_W-1:0];
  assign frees = u_reorder.s6_frees;
  assign free_stream = u_reorder.s6_stream_q;
  assign free_slot = u_reorder.s6_slot_q;

  // Tracked slot, fixed from reset on
  stream_t tracked_stream;
  logic [SLOT_W-1:0] tracked_slot;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked_stream <= tracked_stream_i;
      tracked_slot   <= tracked_slot_i;
    end
  end

  // Admissions
  logic admit_insert;
  logic admit_decide;

  assign admit_insert = ins_valid_i && ins_ready_o;
  assign admit_decide = dec_valid_i && dec_ready_o;

  // Requests on their way to a response
  logic [INSERT_LATENCY-1:0] insert_line_q;
  stream_t [INSERT_LATENCY-1:0] insert_stream_q;
  chain_t [INSERT_LATENCY-1:0] insert_chain_q;
  logic [DECIDE_LATENCY-1:0] decide_line_q;
  stream_t [DECIDE_LATENCY-1:0] decide_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_line_q <= '0;
      decide_line_q <= '0;
    end else begin
      insert_line_q <= {insert_line_q[INSERT_LATENCY-2:0], admit_insert};
      decide_line_q <= {decide_line_q[DECIDE_LATENCY-2:0], admit_decide};
    end
  end

  always_ff @(posedge clk_i) begin
    insert_stream_q <= {insert_stream_q[INSERT_LATENCY-2:0], ins_i.stream};
    insert_chain_q  <= {insert_chain_q[INSERT_LATENCY-2:0], ins_i.body.chain};
    decide_stream_q <= {decide_stream_q[DECIDE_LATENCY-2:0], dec_i.stream};
  end

  // Operations of each stream between admission and response
  logic [NUM_STREAMS-1:0][3:0] open_ops;

  always_comb begin
    open_ops = '0;
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int unsigned stage = 0; stage < INSERT_LATENCY; stage++) begin
        if (insert_line_q[stage] && insert_stream_q[stage] == stream_t'(stream)) begin
          open_ops[stream] = open_ops[stream] + 1'b1;
        end
      end
      for (int unsigned stage = 0; stage < DECIDE_LATENCY; stage++) begin
        if (decide_line_q[stage] && decide_stream_q[stage] == stream_t'(stream)) begin
          open_ops[stream] = open_ops[stream] + 1'b1;
        end
      end
    end
  end

  // Tracked slot shadow
  logic held_q;
  logic insert_tracked;
  logic free_tracked;

  assign insert_tracked = inserted && insert_stream == tracked_stream &&
      insert_slot == tracked_slot;
  assign free_tracked = frees && free_stream == tracked_stream && free_slot == tracked_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (insert_tracked) begin
      held_q <= 1'b1;
    end else if (free_tracked) begin
      held_q <= 1'b0;
    end
  end

  // Checked relations
  logic [NUM_STREAMS-1:0] one_open;
  logic [NUM_STREAMS-1:0] lock_right;
  logic [NUM_STREAMS-1:0] anchor_right;
  logic insert_response_right;
  logic decide_response_right;
  logic slot_insert_right;
  logic slot_free_right;
  logic slot_shadow_right;

  always_comb begin
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      one_open[stream] = open_ops[stream] <= 4'd1;
      lock_right[stream] = lock[stream] == (open_ops[stream] != '0) ||
          (open_ops[stream] == 4'd1 && ((insert_line_q[INSERT_LATENCY-1] &&
            insert_stream_q[INSERT_LATENCY-1] == stream_t'(stream)) ||
           (decide_line_q[DECIDE_LATENCY-1] &&
            decide_stream_q[DECIDE_LATENCY-1] == stream_t'(stream))) && !lock[stream]);
      anchor_right[stream] = anchored[stream] == (occupancy[stream] != '0);
    end
  end

  assign insert_response_right = ins_rsp_valid_o == insert_line_q[INSERT_LATENCY-1] &&
      (!ins_rsp_valid_o || (ins_rsp_o.stream == insert_stream_q[INSERT_LATENCY-1] &&
       ins_rsp_o.chain == insert_chain_q[INSERT_LATENCY-1]));
  assign decide_response_right = dec_rsp_valid_o == decide_line_q[DECIDE_LATENCY-1] &&
      (!dec_rsp_valid_o || dec_rsp_o.stream == decide_stream_q[DECIDE_LATENCY-1]);
  assign slot_insert_right = !insert_tracked || !held_q;
  assign slot_free_right = !free_tracked || held_q;
  assign slot_shadow_right = held_q == occupancy[tracked_stream][tracked_slot];

  // Proved properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_one_open : assert (one_open == '1);
      p_lock : assert (lock_right == '1);
      p_insert_response : assert (insert_response_right);
      p_decide_response : assert (decide_response_right);
      p_slot_insert : assert (slot_insert_right);
      p_slot_free : assert (slot_free_right);
      p_slot_shadow : assert (slot_shadow_right);
      p_anchor : assert (anchor_right == '1);
    end
  end

`ifdef FORMAL
  // Reset at the start
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Requester rules
  logic requests_right;
  logic insert_held_q;
  logic decide_held_q;
  insert_req_t insert_last_q;
  decide_req_t decide_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_held_q <= 1'b0;
      decide_held_q <= 1'b0;
    end else begin
      insert_held_q <= ins_valid_i && !ins_ready_o;
      decide_held_q <= dec_valid_i && !dec_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    insert_last_q <= ins_i;
    decide_last_q <= dec_i;
  end

  assign requests_right = (!insert_held_q || (ins_valid_i && ins_i == insert_last_q)) &&
      (!decide_held_q || (dec_valid_i && dec_i == decide_last_q)) &&
      (!dec_valid_i || dec_i.ready_count != '0 || dec_i.stopping);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (requests_right);
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      c_slot_freed : cover (free_tracked);
      c_duplicate : cover (ins_rsp_valid_o && ins_rsp_o.verdict == VERDICT_DUPLICATE);
      c_back_to_back :
      cover (admit_insert && insert_line_q[INSERT_LATENCY-1] &&
                              insert_stream_q[INSERT_LATENCY-1] == ins_i.stream);
    end
  end
`else
  // Requester rules
  m_insert_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      ins_valid_i && !ins_ready_o |=> ins_valid_i && $stable(
      ins_i
  ));

  m_decide_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_i && !dec_ready_o |=> dec_valid_i && $stable(
      dec_i
  ));

  m_ready_count :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_i |-> dec_i.ready_count != '0 || dec_i.stopping);

  // Properties
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    p_one_open_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (admit_insert && ins_i.stream == stream) || (admit_decide && dec_i.stream == stream) |->
        open_ops[stream] == '0 || (open_ops[stream] == 4'd1 && (
        (insert_line_q[INSERT_LATENCY-1] && insert_stream_q[INSERT_LATENCY-1] == stream) ||
        (decide_line_q[DECIDE_LATENCY-1] && decide_stream_q[DECIDE_LATENCY-1] == stream))));

    p_anchor_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        anchored[stream] == (occupancy[stream] != '0));
  end

  p_insert_response_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_insert |-> ##INSERT_LATENCY ins_rsp_valid_o &&
      ins_rsp_o.stream == $past(
      ins_i.stream, INSERT_LATENCY
  ) && ins_rsp_o.chain == $past(
      ins_i.body.chain, INSERT_LATENCY
  ));

  p_insert_requested_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_rsp_valid_o |-> $past(
      admit_insert, INSERT_LATENCY
  ));

  p_decide_response_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_decide |-> ##DECIDE_LATENCY dec_rsp_valid_o &&
      dec_rsp_o.stream == $past(
      dec_i.stream, DECIDE_LATENCY
  ));

  p_decide_requested_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_rsp_valid_o |-> $past(
      admit_decide, DECIDE_LATENCY
  ));

  p_slot_insert_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_tracked |-> !held_q);

  p_slot_free_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_tracked |-> held_q);

  p_slot_shadow_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q == occupancy[tracked_stream][tracked_slot]);
`endif

endmodule
