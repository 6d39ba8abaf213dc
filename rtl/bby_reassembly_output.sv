// Descriptor queues of one port of the reassembly unit
//
// Whole messages and reassembled messages queue apart, so a reassembled one
// that waits for its joins never delays the whole messages behind it. A
// reassembled message becomes ready once every join owed when it was queued
// has been written. The descriptor shown to the window sits in a register of
// its own, loaded with the oldest whole message or else a ready reassembled
// one, and a whole message goes straight there when nothing is queued.
`include "bby_assert.svh"

module bby_reassembly_output
  import bby_pkg::*;
#(
    localparam int unsigned WHOLE_DEPTH = 4,
    localparam int unsigned DONE_DEPTH = 4,
    localparam int unsigned LEVEL_W = 3,
    localparam int unsigned JOIN_COUNT_W = 5
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         whole_push_i,
    input  msg_desc_t                    whole_i,
    input  logic                         done_push_i,
    input  msg_desc_t                    done_i,
    input  logic      [JOIN_COUNT_W-1:0] done_wait_i,
    input  logic                         join_accept_i,
    output logic      [     LEVEL_W-1:0] whole_level_o,
    output logic      [     LEVEL_W-1:0] done_level_o,
    output logic                         desc_valid_o,
    output msg_desc_t                    desc_o,
    input  logic                         desc_ready_i,
    output logic      [ NUM_STREAMS-1:0] busy_o
);

  localparam int unsigned DONE_INDEX_W = $clog2(DONE_DEPTH);
  localparam int unsigned WHOLE_INDEX_W = $clog2(WHOLE_DEPTH);

  // Whole messages
  logic whole_push;
  logic whole_pop;
  logic whole_empty;
  msg_desc_t whole_head;
  msg_desc_t [WHOLE_DEPTH-1:0] whole_entry;
  logic [WHOLE_INDEX_W-1:0] whole_read_index;
  logic [LEVEL_W-1:0] whole_stored;

  bby_fifo #(
      .WIDTH($bits(msg_desc_t)),
      .DEPTH(WHOLE_DEPTH)
  ) u_whole_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (whole_push),
      .push_data_i (whole_i),
      .pop_i       (whole_pop),
      .head_o      (whole_head),
      .empty_o     (whole_empty),
      .full_o      (),
      .level_o     (whole_stored),
      .entry_o     (whole_entry),
      .read_index_o(whole_read_index)
  );

  // Reassembled messages, each with the joins it still waits for
  msg_desc_t [DONE_DEPTH-1:0] done_q;
  logic [DONE_DEPTH-1:0][JOIN_COUNT_W-1:0] wait_q, wait_d;
  logic [DONE_DEPTH-1:0] valid_q, valid_d;
  logic [DONE_INDEX_W-1:0] done_read_q, done_write_q;
  logic done_pop;
  logic done_ready;
  logic [LEVEL_W-1:0] done_stored;
  logic [LEVEL_W-1:0] done_count_q;

  assign done_ready = valid_q[done_read_q] && wait_q[done_read_q] == '0;

  always_comb begin
    valid_d = valid_q;
    for (int e = 0; e < DONE_DEPTH; e++) begin
      wait_d[e] = wait_q[e];
      if (join_accept_i && wait_q[e] != '0) begin
        wait_d[e] = wait_q[e] - 1'b1;
      end
    end
    if (done_pop) begin
      valid_d[done_read_q] = 1'b0;
    end
    if (done_push_i) begin
      valid_d[done_write_q] = 1'b1;
      wait_d[done_write_q]  = done_wait_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      wait_q <= '0;
      done_read_q <= '0;
      done_write_q <= '0;
    end else begin
      valid_q <= valid_d;
      wait_q  <= wait_d;
      if (done_pop) begin
        done_read_q <= done_read_q + 1'b1;
      end
      if (done_push_i) begin
        done_write_q <= done_write_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_push_i) begin
      done_q[done_write_q] <= done_i;
    end
  end

  // Stored count kept in a counter, because the intake's room check and the
  // parsers' ready follow it in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= '0;
    end else begin
      done_count_q <= done_count_q + LEVEL_W'(done_push_i) - LEVEL_W'(done_pop);
    end
  end

  assign done_stored = done_count_q;

  // Shown descriptor. It leaves a flop because the window's checks behind it
  // fill the cycle.
  logic shown_valid_q;
  logic shown_done_q;
  msg_desc_t shown_q;
  logic load;
  logic load_stored;
  logic load_push;

  assign load = !shown_valid_q || desc_ready_i;
  assign load_stored = load && !whole_empty;
  assign load_push = load && whole_empty && whole_push_i;
  assign whole_pop = load_stored;
  assign whole_push = whole_push_i && !load_push;
  assign done_pop = load && whole_empty && !whole_push_i && done_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_valid_q <= 1'b0;
      shown_done_q <= 1'b0;
      shown_q <= '0;
    end else if (load) begin
      shown_valid_q <= load_stored || load_push || done_pop;
      shown_done_q  <= done_pop;
      if (load_stored) begin
        shown_q <= whole_head;
      end else if (load_push) begin
        shown_q <= whole_i;
      end else if (done_pop) begin
        shown_q <= done_q[done_read_q];
      end
    end
  end

  assign desc_valid_o = shown_valid_q;
  assign desc_o = shown_q;
  assign whole_level_o = whole_stored + LEVEL_W'(shown_valid_q && !shown_done_q);
  assign done_level_o = done_stored + LEVEL_W'(shown_valid_q && shown_done_q);

  // Streams with a descriptor here
  always_comb begin
    busy_o = '0;
    if (shown_valid_q) begin
      busy_o[shown_q.stream] = 1'b1;
    end
    for (int e = 0; e < DONE_DEPTH; e++) begin
      if (valid_q[e]) begin
        busy_o[done_q[e].stream] = 1'b1;
      end
    end
    for (int e = 0; e < WHOLE_DEPTH; e++) begin
      if ({1'b0, WHOLE_INDEX_W'(e) - whole_read_index} < whole_stored) begin
        busy_o[whole_entry[e].stream] = 1'b1;
      end
    end
  end

  // Assertions
  `BBY_ASSERT(a_done_no_overflow, done_push_i |-> !valid_q[done_write_q])

  `BBY_ASSERT(a_whole_no_overflow, whole_push |-> whole_stored < LEVEL_W'(WHOLE_DEPTH))

  `BBY_ASSERT(a_done_after_joins, done_pop |-> wait_q[done_read_q] == '0)

  `BBY_ASSERT(a_done_count, done_count_q == LEVEL_W'($countones(valid_q)))
  `BBY_ASSERT(a_desc_held, desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(desc_o))

  `BBY_ASSERT(a_desc_chain_bounded,
              desc_valid_o |-> desc_o.body.chain.length inside {[1 : MAX_MSG_CELLS]})

endmodule
