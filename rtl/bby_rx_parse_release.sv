// Frame-end queue that holds each entry until the writes ahead of it are done
//
// An entry is pushed with the number of cell writes still queued ahead of it.
// Every write that transfers counts down each waiting entry, and the head is
// offered only when its count has reached zero. Writes leave in order, so the
// count of an entry never exceeds that of a later one.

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

  logic [DEPTH-1:0][ WIDTH-1:0] data_q;
  logic [DEPTH-1:0][WAIT_W-1:0] wait_q;
  logic [PTR_W-1:0] read_q, write_q;
  logic [COUNT_W-1:0] count_q;
  logic pop;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] pointer);
    return (pointer == PTR_W'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign full_o  = count_q == COUNT_W'(DEPTH);
  assign valid_o = count_q != '0 && wait_q[read_q] == '0;
  assign data_o  = data_q[read_q];
  assign pop     = valid_o && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
      wait_q  <= '0;
    end else begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (write_done_i && wait_q[entry] != '0) begin
          wait_q[entry] <= wait_q[entry] - 1'b1;
        end
      end
      if (push_i) begin
        wait_q[write_q] <= push_wait_i;
        write_q <= advance(write_q);
      end
      if (pop) begin
        read_q <= advance(read_q);
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      data_q[write_q] <= push_data_i;
    end
  end

  `BBY_ASSERT(a_no_overflow, push_i |-> !full_o)
  `BBY_ASSERT(a_stable, valid_o && !ready_i |=> valid_o && $stable(data_o))

endmodule
