// Frame-end queue that holds each entry until the writes ahead of it are done
//
// An entry is pushed with the number of cell writes still queued ahead of it.
// Every write that transfers counts down each waiting entry, and the head is
// offered only when its count has reached zero. Writes leave in order, so the
// count of an entry never exceeds that of a later one. The offer and the head
// entry are worked out a cycle ahead and leave from registers, because the
// window and the cell manager decode them in the cycle they arrive.

`include "bby_assert.svh"

module bby_rx_parse_release #(
    parameter int unsigned DEPTH  = 2,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned WAIT_W = 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ WIDTH-1:0] push_data_i,
    input  logic [WAIT_W-1:0] push_wait_i,
    input  logic              write_done_i,
    output logic              full_o,
    output logic              valid_o,
    output logic [ WIDTH-1:0] data_o,
    input  logic              ready_i
);

  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0][WIDTH-1:0] data_q;
  logic [DEPTH-1:0][WAIT_W-1:0] wait_q, wait_d;
  logic [PTR_W-1:0] read_q, read_d;
  logic [PTR_W-1:0] write_q, write_d;
  logic [COUNT_W-1:0] count_q, count_d;
  logic valid_q, valid_d;
  logic [WIDTH-1:0] head_q, head_d;
  logic [WIDTH-1:0] head_kept, head_next;
  logic [PTR_W-1:0] read_next;
  logic pop;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] pointer);
    return (pointer == PTR_W'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign full_o  = count_q == COUNT_W'(DEPTH);
  assign valid_o = valid_q;
  assign data_o  = head_q;
  assign pop     = valid_q && ready_i;

  // Next state
  always_comb begin
    wait_d = wait_q;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (write_done_i && wait_q[entry] != '0) begin
        wait_d[entry] = wait_q[entry] - 1'b1;
      end
    end
    if (push_i) begin
      wait_d[write_q] = push_wait_i;
    end
    write_d = push_i ? advance(write_q) : write_q;
    read_next = advance(read_q);
    read_d  = pop ? read_next : read_q;
    count_d = count_q + COUNT_W'(push_i) - COUNT_W'(pop);
    valid_d = count_d != '0 && wait_d[read_d] == '0;

    // The ready comes late from the next unit, so both heads are formed
    // without it and it only picks one.
    head_kept = (push_i && write_q == read_q) ? push_data_i : data_q[read_q];
    head_next = (push_i && write_q == read_next) ? push_data_i : data_q[read_next];
    head_d    = pop ? head_next : head_kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
      wait_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      read_q  <= read_d;
      write_q <= write_d;
      count_q <= count_d;
      wait_q  <= wait_d;
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      data_q[write_q] <= push_data_i;
    end
    head_q <= head_d;
  end

  // verilog_format: off
  `BBY_ASSERT(a_no_overflow, push_i |-> !full_o)
  `BBY_ASSERT(a_stable, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `BBY_ASSERT(a_valid_ahead, valid_q == (count_q != '0 && wait_q[read_q] == '0))
  `BBY_ASSERT(a_head_ahead, count_q != '0 |-> head_q == data_q[read_q])
  // verilog_format: on

endmodule
