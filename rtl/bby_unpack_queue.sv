// Two run commands per stream, in order, with a registered copy of the head's
// kind and packing for the scheduler

`include "bby_assert.svh"

module bby_unpack_queue
  import bby_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        push_i,
    input  stream_t                     push_stream_i,
    input  run_cmd_t                    push_cmd_i,
    input  logic      [NUM_STREAMS-1:0] pop_i,
    output run_cmd_t  [NUM_STREAMS-1:0] head_o,
    output run_kind_e [NUM_STREAMS-1:0] head_kind_o,
    output packing_e  [NUM_STREAMS-1:0] head_packing_o,
    output logic      [NUM_STREAMS-1:0] filled_o,
    output logic      [NUM_STREAMS-1:0] room_o
);

  localparam int unsigned DEPTH = 2;

  run_cmd_t [NUM_STREAMS-1:0][DEPTH-1:0] entry;
  logic [NUM_STREAMS-1:0] read_index;
  logic [NUM_STREAMS-1:0] empty;
  logic [NUM_STREAMS-1:0] full;
  run_kind_e [NUM_STREAMS-1:0] head_kind_q;
  packing_e [NUM_STREAMS-1:0] head_packing_q;
  logic [NUM_STREAMS-1:0] push;

  always_comb begin
    push = '0;
    push[push_stream_i] = push_i;
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    bby_fifo #(
        .WIDTH($bits(run_cmd_t)),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (push[s]),
        .push_data_i (push_cmd_i),
        .pop_i       (pop_i[s]),
        .head_o      (head_o[s]),
        .empty_o     (empty[s]),
        .full_o      (full[s]),
        .level_o     (),
        .entry_o     (entry[s]),
        .read_index_o(read_index[s])
    );

    assign head_kind_o[s]    = head_kind_q[s];
    assign head_packing_o[s] = head_packing_q[s];
    assign filled_o[s]       = !empty[s];
    assign room_o[s]         = !full[s];
  end

  // Registered head kind and packing
  //
  // A full queue takes no push, so the pop only enables the copy and never
  // selects its data. The entry behind the head is the other one of two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_kind_q    <= {NUM_STREAMS{RUN_DATA}};
      head_packing_q <= {NUM_STREAMS{PACK_16BIT}};
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (pop_i[s] || (push[s] && empty[s])) begin
          if (full[s]) begin
            head_kind_q[s]    <= entry[s][!read_index[s]].kind;
            head_packing_q[s] <= entry[s][!read_index[s]].packing;
          end else begin
            head_kind_q[s]    <= push_cmd_i.kind;
            head_packing_q[s] <= push_cmd_i.packing;
          end
        end
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    `BBY_ASSERT(a_push_room, push[s] |-> room_o[s])
    `BBY_ASSERT(a_pop_filled, pop_i[s] |-> filled_o[s])
    // The packing of a zero run is a don't-care
    `BBY_ASSERT(a_head_copy,
        filled_o[s] |-> head_kind_q[s] == head_o[s].kind
        && (head_o[s].kind == RUN_ZERO || head_packing_q[s] == head_o[s].packing))
  end
`endif

  `BBY_ASSERT(a_push_count, push_i |-> push_cmd_i.count != '0)
  // verilog_format: on

endmodule
