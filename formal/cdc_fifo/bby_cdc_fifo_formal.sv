// Sample FIFO harness: numbers every written word and checks that the read
// side takes the numbers back in order, one each, whether it reads or flushes.
// Both pointers are compared directly, which no real flop could do, to bound
// the true occupancy. The clocks are free inputs.
module bby_cdc_fifo_formal
  import bby_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned STAGES = 3,
    parameter int unsigned LATENCY = STAGES + 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W = ADDR_W + 1,
    localparam int unsigned NUMBER_W = PTR_W + 1
) (
    // Write side
    input  logic                clk_wr_i,
    input  logic                rst_wr_ni,
    input  logic                wr_valid_i,
    output logic [    ADDR_W:0] free_o,
    // Read side
    input  logic                clk_rd_i,
    input  logic                rst_rd_ni,
    input  logic                flush_i,
    input  logic                rd_ready_i,
    output logic                rd_valid_o,
    output logic [NUMBER_W-1:0] rd_number_o
);

  // Writer numbering
  logic [NUMBER_W-1:0] written_q;
  logic write;
  sample_word_t word_in;
  // Only the numbered lane is read back
  // verilator lint_off UNUSEDSIGNAL
  sample_word_t word_out;
  // verilator lint_on UNUSEDSIGNAL

  assign write = wr_valid_i;

  always_comb begin
    word_in = '0;
    word_in.i_sample[0] = SAMPLE_W'(written_q);
  end

  always_ff @(posedge clk_wr_i or negedge rst_wr_ni) begin
    if (!rst_wr_ni) begin
      written_q <= '0;
    end else if (write) begin
      written_q <= written_q + 1'b1;
    end
  end

  bby_cdc_fifo #(
      .DEPTH (DEPTH),
      .STAGES(STAGES)
  ) u_fifo (
      .clk_wr_i  (clk_wr_i),
      .rst_wr_ni (rst_wr_ni),
      .wr_block_i(1'b0),
      .wr_valid_i(write),
      .wr_word_i (word_in),
      .free_o    (free_o),
      .clk_rd_i  (clk_rd_i),
      .rst_rd_ni (rst_rd_ni),
      .rd_block_i(1'b0),
      .flush_i   (flush_i),
      .rd_valid_o(rd_valid_o),
      .rd_word_o (word_out),
      .rd_ready_i(rd_ready_i)
  );

  assign rd_number_o = word_out.i_sample[0][NUMBER_W-1:0];

  // Reader numbering, counting reads and flushed words alike
  logic [NUMBER_W-1:0] taken_q;
  logic take;
  logic read;
  logic [PTR_W-1:0] write_pointer;
  logic [PTR_W-1:0] read_pointer;
  logic [PTR_W-1:0] occupancy;

  assign take = u_fifo.pop;
  assign read = rd_valid_o && rd_ready_i;
  assign write_pointer = u_fifo.wr_ptr_q;
  assign read_pointer = u_fifo.rd_ptr_q;
  assign occupancy = write_pointer - read_pointer;

  always_ff @(posedge clk_rd_i or negedge rst_rd_ni) begin
    if (!rst_rd_ni) begin
      taken_q <= '0;
    end else if (take) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  // Read cycles with a word stored but nothing shown
  logic [3:0] waiting_q;

  always_ff @(posedge clk_rd_i or negedge rst_rd_ni) begin
    if (!rst_rd_ni) begin
      waiting_q <= '0;
    end else if (occupancy != '0 && !rd_valid_o && !flush_i) begin
      waiting_q <= waiting_q + 1'b1;
    end else begin
      waiting_q <= '0;
    end
  end

`ifdef FORMAL
  // Both sides reset together at the start
  logic started_q = 1'b0;

  always_ff @(posedge clk_wr_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_wr_ni && !rst_rd_ni);
    end else begin
      assume (rst_wr_ni && rst_rd_ni);
    end
  end

  // The writer keeps to the free count
  always_comb begin
    if (started_q) begin
      assume (!wr_valid_i || free_o != '0);
    end
  end

  // Checked relations, one expression each
  logic take_right;
  logic order_right;
  logic occupancy_right;
  logic free_right;
  logic underflow_right;
  logic count_right;
  logic progress_right;

  assign take_right = (!read || take) && (!take || read || flush_i);
  assign order_right = !take || rd_number_o == taken_q;
  assign occupancy_right = occupancy <= PTR_W'(DEPTH);
  assign free_right = PTR_W'(free_o) <= PTR_W'(DEPTH) - occupancy;
  assign underflow_right = !take || occupancy != '0;
  assign count_right = written_q - taken_q == NUMBER_W'(occupancy);
  assign progress_right = waiting_q < 4'(LATENCY);

  // Properties, checked on every step of either clock
  always_comb begin
    if (started_q) begin
      p_take : assert (take_right);
      p_order : assert (order_right);
      p_occupancy : assert (occupancy_right);
      p_free : assert (free_right);
      p_underflow : assert (underflow_right);
      p_count : assert (count_right);
      p_progress : assert (progress_right);
    end
  end

  // Reachability
  always_comb begin
    if (started_q) begin
      c_full : cover (occupancy == PTR_W'(DEPTH) && rd_valid_o);
      c_flush : cover (take && flush_i);
      c_wrap : cover (take && !flush_i && taken_q == NUMBER_W'(DEPTH + 1));
    end
  end
`else
  // The writer keeps to the free count
  m_writer :
  assume property (@(posedge clk_wr_i) disable iff (!rst_wr_ni) wr_valid_i |-> free_o != '0);

  // Properties
  p_take_sva :
  assert property (@(posedge clk_rd_i) disable iff (!rst_rd_ni)
      (read |-> take) and (take |-> read || flush_i));

  p_order_sva :
  assert property (@(posedge clk_rd_i) disable iff (!rst_rd_ni) take |-> rd_number_o == taken_q);

  p_occupancy_sva :
  assert property (@(posedge clk_wr_i) disable iff (!rst_wr_ni) occupancy <= PTR_W'(DEPTH));

  p_occupancy_read_sva :
  assert property (@(posedge clk_rd_i) disable iff (!rst_rd_ni) occupancy <= PTR_W'(DEPTH));

  p_free_sva :
  assert property (@(posedge clk_wr_i) disable iff (!rst_wr_ni)
      PTR_W'(free_o) <= PTR_W'(DEPTH) - occupancy);

  p_underflow_sva :
  assert property (@(posedge clk_rd_i) disable iff (!rst_rd_ni) take |-> occupancy != '0);

  p_count_sva :
  assert property (@(posedge clk_rd_i) disable iff (!rst_rd_ni)
      written_q - taken_q == NUMBER_W'(occupancy));

  p_progress_sva :
  assert property (@(posedge clk_rd_i) disable iff (!rst_rd_ni)
      occupancy != '0 && !flush_i |-> ##[0:LATENCY-1] (rd_valid_o || flush_i));
`endif

endmodule
