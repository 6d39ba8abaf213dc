// Link-write queue of one port. Besides the usual FIFO ports it answers a
// lookup by cell, so a cell read can take a link that is still queued instead
// of waiting for the queue to drain. A cell is in the queue at most once,
// because its chain is only returned after its link has been written.
module bby_cellmgr_link
  import bby_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                push_i,
    input  cell_t               push_id_i,
    input  cell_t               push_next_i,
    input  logic                pop_i,
    output cell_t               head_id_o,
    output cell_t               head_next_o,
    output logic                empty_o,
    output logic                full_o,
    output logic  [LEVEL_W-1:0] level_o,
    input  cell_t               lookup_id_i,
    output logic                lookup_hit_o,
    output cell_t               lookup_next_o
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  cell_t [DEPTH-1:0] id_q;
  cell_t [DEPTH-1:0] next_q;
  logic [DEPTH-1:0] valid_q, valid_d;
  logic [POINTER_W-1:0] read_index_q, read_index_d;
  logic [POINTER_W-1:0] write_index_q, write_index_d;
  logic [LEVEL_W-1:0] level_q, level_d;

  function automatic logic [POINTER_W-1:0] next_index(logic [POINTER_W-1:0] index);
    return (32'(index) == DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  always_comb begin
    read_index_d = read_index_q;
    write_index_d = write_index_q;
    level_d = level_q;
    valid_d = valid_q;
    if (pop_i) begin
      read_index_d = next_index(read_index_q);
      valid_d[read_index_q] = 1'b0;
    end
    if (push_i) begin
      write_index_d = next_index(write_index_q);
      valid_d[write_index_q] = 1'b1;
    end
    if (push_i && !pop_i) begin
      level_d = level_q + 1'b1;
    end else if (pop_i && !push_i) begin
      level_d = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
      write_index_q <= '0;
      level_q <= '0;
      valid_q <= '0;
    end else begin
      read_index_q <= read_index_d;
      write_index_q <= write_index_d;
      level_q <= level_d;
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      id_q[write_index_q]   <= push_id_i;
      next_q[write_index_q] <= push_next_i;
    end
  end

  assign head_id_o   = id_q[read_index_q];
  assign head_next_o = next_q[read_index_q];
  assign empty_o     = level_q == '0;
  assign full_o      = 32'(level_q) == DEPTH;
  assign level_o     = level_q;

  // Lookup
  always_comb begin
    lookup_hit_o  = 1'b0;
    lookup_next_o = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (valid_q[entry] && id_q[entry] == lookup_id_i) begin
        lookup_hit_o  = 1'b1;
        lookup_next_o = next_q[entry];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [LEVEL_W-1:0] valid_count;
  logic push_queued;

  always_comb begin
    valid_count = '0;
    push_queued = 1'b0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      valid_count = valid_count + LEVEL_W'(valid_q[entry]);
      if (valid_q[entry] && id_q[entry] == push_id_i &&
          !(pop_i && 32'(read_index_q) == entry)) begin
        push_queued = 1'b1;
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || pop_i);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);

  a_valid_matches_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_count == level_q);

  a_cell_queued_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !push_queued);
`endif

endmodule
