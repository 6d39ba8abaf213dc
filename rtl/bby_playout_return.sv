// Discarded chains waiting for the cell manager

`include "bby_assert.svh"

module bby_playout_return
  import bby_pkg::*;
#(
    parameter int unsigned DEPTH  = NUM_STREAMS,
    parameter int unsigned FILL_W = $clog2(DEPTH) + 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                push_i,
    input  chain_t              push_chain_i,
    output logic                pop_o,
    output logic   [FILL_W-1:0] count_o,
    output logic                ret_valid_o,
    output chain_t              ret_chain_o,
    input  logic                ret_ready_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  chain_t [DEPTH-1:0] entry_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [FILL_W-1:0] count_q;
  logic pop;

  assign pop = count_q != '0 && ret_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        entry_q[tail_q] <= push_chain_i;
        tail_q <= tail_q + PTR_W'(1);
      end
      if (pop) begin
        head_q <= head_q + PTR_W'(1);
      end
      count_q <= count_q + FILL_W'(push_i) - FILL_W'(pop);
    end
  end

  assign pop_o       = pop;
  assign count_o     = count_q;
  assign ret_valid_o = count_q != '0;
  assign ret_chain_o = entry_q[head_q];

  `BBY_ASSERT(a_no_overflow, push_i |-> count_q < FILL_W'(DEPTH) || pop)
  `BBY_ASSERT(a_ret_stable, ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(ret_chain_o))

endmodule
