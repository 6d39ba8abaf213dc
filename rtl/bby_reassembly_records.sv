// Fragment records of the reassembly table and the joins made from them
//
// Every record is written to two RAM copies, so a fragment can read the tail
// of the fragment before it from one copy and the head of the fragment after
// it from the other in the same cycle. Two cycles later each neighbour found
// gives one link write, and the joins queue for the cell manager in the order
// they were decided.
`include "bby_assert.svh"

module bby_reassembly_records
  import bby_pkg::*;
#(
    parameter int unsigned JOIN_DEPTH = 8,
    localparam int unsigned BLOCK_W = REASM_ENTRY_W + 1,
    localparam int unsigned ROW_W = BLOCK_W + SUBSEQ_W,
    localparam int unsigned FRAG_CELLS_W = $clog2(MAX_FRAME_CELLS + 1),
    localparam int unsigned RECORD_W = 2 * CELL_W + FRAG_CELLS_W + LINK_BYTES_W,
    localparam int unsigned JOIN_COUNT_W = 5
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // A fragment added to the table
    input  logic                                         write_valid_i,
    input  logic        [       ROW_W-1:0]               row_i,
    input  chain_t                                       chain_i,
    input  logic        [             5:0]               bytes_low_i,
    input  logic                                         low_i,
    input  logic                                         high_i,
    // Reads of the freeing engine
    input  logic        [             1:0]               free_read_i,
    input  logic        [       ROW_W-1:0]               free_row_i,
    output logic        [             1:0]               copy_idle_o,
    output logic        [             1:0][RECORD_W-1:0] rdata_o,
    // Joins
    output logic                                         join_valid_o,
    output link_write_t                                  join_o,
    input  logic                                         join_ready_i,
    output logic        [JOIN_COUNT_W-1:0]               owed_o,
    output logic                                         join_accept_o
);

  localparam int unsigned ROWS = 2 * REASM_ENTRIES * MAX_FRAGMENTS;

  typedef struct packed {
    cell_t                   head;
    cell_t                   tail;
    logic [FRAG_CELLS_W-1:0] cells;
    logic [LINK_BYTES_W-1:0] tail_bytes;
  } record_t;

  // Bytes in a fragment's last cell, 1 to 64
  function automatic record_t record_of(chain_t chain, logic [5:0] bytes_low);
    record_t record;
    record.head = chain.head;
    record.tail = chain.tail;
    record.cells = FRAG_CELLS_W'(chain.length);
    record.tail_bytes = (bytes_low == '0) ? LINK_BYTES_W'(CELL_BYTES) : LINK_BYTES_W'(bytes_low);
    return record;
  endfunction

  // Neighbour reads
  logic s2_record_q;
  logic s2_low_q;
  logic s2_high_q;
  logic [ROW_W-1:0] s2_row_q;
  record_t s2_own_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_record_q <= 1'b0;
      s2_low_q <= 1'b0;
      s2_high_q <= 1'b0;
      s2_row_q <= '0;
      s2_own_q <= '0;
    end else begin
      s2_record_q <= write_valid_i;
      s2_low_q <= write_valid_i && low_i;
      s2_high_q <= write_valid_i && high_i;
      if (write_valid_i) begin
        s2_row_q <= row_i;
        s2_own_q <= record_of(chain_i, bytes_low_i);
      end
    end
  end

  // Record write
  logic s3_record_q;
  logic s3_low_q;
  logic s3_high_q;
  logic [ROW_W-1:0] s3_row_q;
  record_t s3_own_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_record_q <= 1'b0;
      s3_low_q <= 1'b0;
      s3_high_q <= 1'b0;
      s3_row_q <= '0;
      s3_own_q <= '0;
    end else begin
      s3_record_q <= s2_record_q;
      s3_low_q <= s2_low_q;
      s3_high_q <= s2_high_q;
      s3_row_q <= s2_row_q;
      s3_own_q <= s2_own_q;
    end
  end

  // Two copies, one per neighbour
  logic [1:0] ram_enable;
  logic [1:0][ROW_W-1:0] ram_address;
  logic [ROW_W-1:0] low_row;
  logic [ROW_W-1:0] high_row;

  assign low_row = s2_row_q - 1'b1;
  assign high_row = s2_row_q + 1'b1;
  assign copy_idle_o[0] = !s2_low_q && !s3_record_q;
  assign copy_idle_o[1] = !s2_high_q && !s3_record_q;

  always_comb begin
    ram_enable[0]  = s2_low_q || s3_record_q || free_read_i[0];
    ram_enable[1]  = s2_high_q || s3_record_q || free_read_i[1];
    ram_address[0] = s3_record_q ? s3_row_q : (s2_low_q ? low_row : free_row_i);
    ram_address[1] = s3_record_q ? s3_row_q : (s2_high_q ? high_row : free_row_i);
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    bby_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(RECORD_W),
        .MACRO("fakeram7_2048x39")
    ) u_records (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (ram_enable[c]),
        .we_i   (s3_record_q),
        .addr_i (ram_address[c]),
        .wdata_i(s3_own_q),
        .rdata_o(rdata_o[c])
    );
  end

  // Joins from the neighbour records
  logic s4_low_q;
  logic s4_high_q;
  // Each join uses only some fields of the records it pairs
  // verilator lint_off UNUSEDSIGNAL
  record_t s4_own_q;
  record_t low_record;
  record_t high_record;
  // verilator lint_on UNUSEDSIGNAL
  logic held_join_q;
  link_write_t held_q;
  link_write_t join_low;
  link_write_t join_high;
  logic join_push;
  link_write_t join_push_data;
  logic join_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_low_q <= 1'b0;
      s4_high_q <= 1'b0;
      s4_own_q <= '0;
      held_join_q <= 1'b0;
      held_q <= '0;
    end else begin
      s4_low_q <= s3_low_q;
      s4_high_q <= s3_high_q;
      s4_own_q <= s3_own_q;
      held_join_q <= s4_low_q && s4_high_q;
      held_q <= join_high;
    end
  end

  assign low_record = record_t'(rdata_o[0]);
  assign high_record = record_t'(rdata_o[1]);
  assign join_low = '{
          cell_id: low_record.tail,
          next: s4_own_q.head,
          bytes: low_record.tail_bytes
      };
  assign join_high = '{
          cell_id: s4_own_q.tail,
          next: high_record.head,
          bytes: s4_own_q.tail_bytes
      };

  // A fragment with both neighbours pushes its second join a cycle later
  always_comb begin
    join_push = 1'b1;
    join_push_data = held_q;
    if (s4_low_q) begin
      join_push_data = join_low;
    end else if (s4_high_q) begin
      join_push_data = join_high;
    end else if (!held_join_q) begin
      join_push = 1'b0;
    end
  end

  bby_fifo #(
      .WIDTH($bits(link_write_t)),
      .DEPTH(JOIN_DEPTH)
  ) u_join_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (join_push),
      .push_data_i (join_push_data),
      .pop_i       (join_accept_o),
      .head_o      (join_o),
      .empty_o     (join_empty),
      .full_o      (),
      .level_o     (),
      .entry_o     (),
      .read_index_o()
  );

  assign join_valid_o  = !join_empty;
  assign join_accept_o = join_valid_o && join_ready_i;

  // Joins decided and not yet written
  //
  // The link port's ready comes late from the cell manager, so the count is
  // formed with and without a written join and the ready only picks one.
  logic [JOIN_COUNT_W-1:0] owed_q;
  logic [JOIN_COUNT_W-1:0] owed_added;

  assign owed_added = owed_q + JOIN_COUNT_W'(write_valid_i && low_i) +
      JOIN_COUNT_W'(write_valid_i && high_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= join_accept_o ? owed_added - 1'b1 : owed_added;
    end
  end

  assign owed_o = owed_q;

  // Assertions
  `BBY_ASSERT(a_writes_apart, write_valid_i |=> !write_valid_i)

  `BBY_ASSERT(a_ram_reads_apart, !((s2_low_q || s2_high_q) && s3_record_q))

  `BBY_ASSERT(a_engine_on_idle_copy, (free_read_i & ~copy_idle_o) == '0)

  `BBY_ASSERT(a_joins_apart, !(held_join_q && (s4_low_q || s4_high_q)))

  `BBY_ASSERT(a_joins_owed, owed_q <= JOIN_COUNT_W'(JOIN_DEPTH))

  `BBY_ASSERT(a_join_held, join_valid_o && !join_ready_i |=> join_valid_o && $stable(join_o))

endmodule
