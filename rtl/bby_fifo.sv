// Small register FIFO
`include "bby_assert.svh"

module bby_fifo #(
    parameter  int unsigned WIDTH   = 13,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          push_i,
    input  logic [  WIDTH-1:0]            push_data_i,
    input  logic                          pop_i,
    output logic [  WIDTH-1:0]            head_o,
    output logic                          empty_o,
    output logic                          full_o,
    output logic [LEVEL_W-1:0]            level_o,
    // Storage, for a user that searches beside the queue
    output logic [  DEPTH-1:0][WIDTH-1:0] entry_o,
    output logic [INDEX_W-1:0]            read_index_o
);

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [INDEX_W-1:0] read_index_q, read_index_d;
  logic [INDEX_W-1:0] write_index_q, write_index_d;
  logic [LEVEL_W-1:0] level_q, level_d;

  function automatic logic [INDEX_W-1:0] next_index(logic [INDEX_W-1:0] index);
    return (32'(index) == DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  always_comb begin
    read_index_d = read_index_q;
    write_index_d = write_index_q;
    level_d = level_q;
    if (push_i) begin
      write_index_d = next_index(write_index_q);
    end
    if (pop_i) begin
      read_index_d = next_index(read_index_q);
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
    end else begin
      read_index_q <= read_index_d;
      write_index_q <= write_index_d;
      level_q <= level_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_index_q] <= push_data_i;
    end
  end

  assign head_o = entry_q[read_index_q];
  assign empty_o = level_q == '0;
  assign full_o = 32'(level_q) == DEPTH;
  assign level_o = level_q;
  assign entry_o = entry_q;
  assign read_index_o = read_index_q;

  // Assertions
  `BBY_ASSERT(a_no_overflow, push_i |-> !full_o || pop_i)

  `BBY_ASSERT(a_no_underflow, pop_i |-> !empty_o)

endmodule
