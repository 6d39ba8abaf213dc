// Chains waiting for the cell manager

`include "bby_assert.svh"

module bby_unpack_return
  import bby_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   push_i,
    input  chain_t push_chain_i,
    output logic   full_o,
    output logic   empty_o,
    output logic   ret_valid_o,
    output chain_t ret_chain_o,
    input  logic   ret_ready_i
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned FILL_W = 2;

  chain_t [DEPTH-1:0] entry_q;
  logic head_q, tail_q;
  logic [FILL_W-1:0] filled_q;
  logic pop;

  assign pop = filled_q != '0 && ret_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      head_q   <= 1'b0;
      tail_q   <= 1'b0;
      filled_q <= '0;
    end else begin
      if (push_i) begin
        entry_q[tail_q] <= push_chain_i;
        tail_q <= !tail_q;
      end
      if (pop) begin
        head_q <= !head_q;
      end
      filled_q <= filled_q + FILL_W'(push_i) - FILL_W'(pop);
    end
  end

  assign full_o      = filled_q == FILL_W'(DEPTH);
  assign empty_o     = filled_q == '0;
  assign ret_valid_o = !empty_o;
  assign ret_chain_o = entry_q[head_q];

  `BBY_ASSERT(a_no_overflow, push_i |-> !full_o || pop)
  `BBY_ASSERT(a_stable, ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(ret_chain_o))

endmodule
