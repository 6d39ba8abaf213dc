// First frame mark from the head of one stream's output buffer
//
// We search both the buffer within one lap and the wrapped buffer, and the
// wrap bits of the pointers only select at the end. Marks at or above the head
// index come first, then those that wrapped below it. The lowest set bit is
// found by a tree of halves rather than a priority chain. The entries at or
// above the head and those below the tail come in as masks.

`include "bby_assert.svh"

module bby_align_search
  import bby_pkg::*;
#(
    localparam int unsigned ADDR_W = $clog2(OBUF_DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input  logic   [OBUF_DEPTH-1:0] mark_i,
    input  logic   [OBUF_DEPTH-1:0] from_head_i,
    input  logic   [OBUF_DEPTH-1:0] below_tail_i,
    input  logic   [     PTR_W-1:0] head_i,
    input  logic   [     PTR_W-1:0] tail_i,
    input  logic   [     PTR_W-1:0] written_i,
    input  ratio_t                  skip_interp_i,
    output logic                    found_o,
    output logic   [     PTR_W-1:0] found_ptr_o,
    output logic   [     PTR_W-1:0] found_fill_o,
    output logic   [     PTR_W-1:0] found_pay_o
);

  localparam int unsigned SEARCH_W = ADDR_W + 1;

  function automatic logic [SEARCH_W-1:0] lowest_set(logic [2*OBUF_DEPTH-1:0] bits);
    logic [2*OBUF_DEPTH-1:0] any;
    logic [2*OBUF_DEPTH-1:0][SEARCH_W-1:0] index;
    any   = bits;
    index = '0;
    for (int level = 0; level < SEARCH_W; level++) begin
      for (int node = 0; node < (OBUF_DEPTH >> level); node++) begin
        index[node] = any[2*node] ? index[2*node] : (index[2*node+1] | SEARCH_W'(1 << level));
        any[node]   = any[2*node] || any[2*node+1];
      end
    end
    lowest_set = index[0];
  endfunction

  always_comb begin
    logic [OBUF_DEPTH-1:0] upper;
    logic [OBUF_DEPTH-1:0] lower;
    logic [SEARCH_W-1:0] lap_first;
    logic [SEARCH_W-1:0] wrap_first;
    logic [PTR_W-1:0] lap_ptr;
    logic [PTR_W-1:0] wrap_ptr;
    logic [PTR_W-1:0] fill_end;
    logic [PTR_W-1:0] pay_end;
    upper = mark_i & from_head_i;
    lower = mark_i & below_tail_i;
    lap_first = lowest_set({OBUF_DEPTH'(0), upper & below_tail_i});
    wrap_first = lowest_set({lower, upper});
    lap_ptr = {head_i[ADDR_W] ^ lap_first[ADDR_W], lap_first[ADDR_W-1:0]};
    wrap_ptr = {head_i[ADDR_W] ^ wrap_first[ADDR_W], wrap_first[ADDR_W-1:0]};
    fill_end = tail_i + written_i;
    pay_end = tail_i + written_i + PTR_W'(skip_interp_i);

    if (head_i[ADDR_W] != tail_i[ADDR_W]) begin
      found_o      = ((upper | lower) != '0);
      found_ptr_o  = wrap_ptr;
      found_fill_o = fill_end - wrap_ptr;
      found_pay_o  = pay_end - wrap_ptr;
    end else begin
      found_o      = ((upper & below_tail_i) != '0);
      found_ptr_o  = lap_ptr;
      found_fill_o = fill_end - lap_ptr;
      found_pay_o  = pay_end - lap_ptr;
    end
  end

  // verilog_format: off
  // Widths
  `BBY_ASSERT_INIT(a_depth_power_of_two, OBUF_DEPTH == (1 << ADDR_W),
      "align_search: buffer depth is not a power of two")
  // verilog_format: on

endmodule
