// Link-write queue of one port. Besides the usual FIFO ports it answers a
// lookup by cell, so a cell read can take a link that is still queued instead
// of waiting for the queue to drain. A cell is in the queue at most once,
// because its chain is only returned after its link has been written.
`include "bby_assert.svh"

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

  typedef struct packed {
    cell_t id;
    cell_t next;
  } link_entry_t;

  link_entry_t push_entry;
  link_entry_t head_entry;
  link_entry_t [DEPTH-1:0] entry;
  logic [POINTER_W-1:0] read_index;

  assign push_entry.id   = push_id_i;
  assign push_entry.next = push_next_i;

  bby_fifo #(
      .WIDTH($bits(link_entry_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_data_i (push_entry),
      .pop_i       (pop_i),
      .head_o      (head_entry),
      .empty_o     (empty_o),
      .full_o      (full_o),
      .level_o     (level_o),
      .entry_o     (entry),
      .read_index_o(read_index)
  );

  assign head_id_o   = head_entry.id;
  assign head_next_o = head_entry.next;

  // Entries in use, counted from the read index
  logic [DEPTH-1:0] entry_valid;

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (slot >= 32'(read_index)) begin
        entry_valid[slot] = slot - 32'(read_index) < 32'(level_o);
      end else begin
        entry_valid[slot] = slot + DEPTH - 32'(read_index) < 32'(level_o);
      end
    end
  end

  // Lookup
  always_comb begin
    lookup_hit_o  = 1'b0;
    lookup_next_o = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (entry_valid[slot] && entry[slot].id == lookup_id_i) begin
        lookup_hit_o  = 1'b1;
        lookup_next_o = entry[slot].next;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic push_queued;

  always_comb begin
    push_queued = 1'b0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (entry_valid[slot] && entry[slot].id == push_id_i &&
          !(pop_i && 32'(read_index) == slot)) begin
        push_queued = 1'b1;
      end
    end
  end
`endif

  `BBY_ASSERT(a_cell_queued_once, push_i |-> !push_queued)

endmodule
