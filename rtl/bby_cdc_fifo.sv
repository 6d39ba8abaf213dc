// Asynchronous sample FIFO of one stream with Gray pointers
//
// The write side counts free words from its own pointer and the synchronized
// read pointer, which covers every earlier write. The read side shows the
// oldest word without a request, and a flush walks its pointer up to the
// synchronized write pointer one word per cycle, so every pointer change stays
// a single Gray step. While a side's block input is high, that side refuses
// access and returns its pointer to zero.

`include "bby_assert.svh"

module bby_cdc_fifo
  import bby_pkg::*;
#(
    parameter  int unsigned DEPTH  = CDC_FIFO_WORDS,
    parameter  int unsigned STAGES = 3,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    // Write side
    input  logic                    clk_wr_i,
    input  logic                    rst_wr_ni,
    input  logic                    wr_block_i,
    input  logic                    wr_valid_i,
    input  sample_word_t            wr_word_i,
    output logic         [ADDR_W:0] free_o,
    // Read side
    input  logic                    clk_rd_i,
    input  logic                    rst_rd_ni,
    input  logic                    rd_block_i,
    input  logic                    flush_i,
    output logic                    rd_valid_o,
    output sample_word_t            rd_word_o,
    input  logic                    rd_ready_i
);

  sample_word_t [DEPTH-1:0] mem_q;
  logic [PTR_W-1:0] rd_ptr_d, rd_ptr_q;
  logic [PTR_W-1:0] rd_gray_q;

  // Write pointer
  logic [PTR_W-1:0] wr_ptr_d, wr_ptr_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_ptr_sync;
  logic [ADDR_W:0] free_d, free_q;
  logic write;

  assign write = wr_valid_i && !wr_block_i;

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (wr_block_i) begin
      wr_ptr_d = '0;
    end else if (write) begin
      wr_ptr_d = wr_ptr_q + PTR_W'(1);
    end
    free_d = wr_block_i ? '0 : (ADDR_W + 1)'(DEPTH) - (wr_ptr_d - rd_ptr_sync);
  end

  always_ff @(posedge clk_wr_i or negedge rst_wr_ni) begin
    if (!rst_wr_ni) begin
      wr_ptr_q  <= '0;
      wr_gray_q <= '0;
      free_q    <= '0;
    end else begin
      wr_ptr_q  <= wr_ptr_d;
      wr_gray_q <= wr_ptr_d ^ (wr_ptr_d >> 1);
      free_q    <= free_d;
    end
  end

  // Storage, data only
  always_ff @(posedge clk_wr_i) begin
    if (write) begin
      mem_q[wr_ptr_q[ADDR_W-1:0]] <= wr_word_i;
    end
  end

  bby_cdc_gray #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_sync_rd_ptr (
      .clk_i (clk_wr_i),
      .rst_ni(rst_wr_ni),
      .gray_i(rd_gray_q),
      .bin_o (rd_ptr_sync)
  );

  assign free_o = free_q;

  // Read pointer
  logic [PTR_W-1:0] wr_ptr_sync;
  logic filled;
  logic pop;

  bby_cdc_gray #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_sync_wr_ptr (
      .clk_i (clk_rd_i),
      .rst_ni(rst_rd_ni),
      .gray_i(wr_gray_q),
      .bin_o (wr_ptr_sync)
  );

  assign filled = (rd_ptr_q != wr_ptr_sync) && !rd_block_i;
  assign rd_valid_o = filled && !flush_i;
  assign pop = filled && (flush_i || rd_ready_i);

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (rd_block_i) begin
      rd_ptr_d = '0;
    end else if (pop) begin
      rd_ptr_d = rd_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk_rd_i or negedge rst_rd_ni) begin
    if (!rst_rd_ni) begin
      rd_ptr_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_ptr_q  <= rd_ptr_d;
      rd_gray_q <= rd_ptr_d ^ (rd_ptr_d >> 1);
    end
  end

  assign rd_word_o = mem_q[rd_ptr_q[ADDR_W-1:0]];

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_no_overflow, wr_valid_i && !wr_block_i |-> free_q != '0,
      "cdc_fifo: write to a full FIFO", clk_wr_i, rst_wr_ni)

  `BBY_ASSERT_MESSAGE(a_free_bound, free_q <= (ADDR_W + 1)'(DEPTH),
      "cdc_fifo: free count above depth", clk_wr_i, rst_wr_ni)

  `BBY_ASSERT_MESSAGE(a_read_bound, rd_block_i || (wr_ptr_sync - rd_ptr_q) <= PTR_W'(DEPTH),
      "cdc_fifo: read pointer passed the write pointer or lags by more than the depth",
      clk_rd_i, rst_rd_ni)

  `BBY_ASSERT_MESSAGE(a_write_bound, wr_block_i || (wr_ptr_q - rd_ptr_sync) <= PTR_W'(DEPTH),
      "cdc_fifo: write pointer ahead of the read pointer by more than the depth",
      clk_wr_i, rst_wr_ni)

  `BBY_ASSERT_MESSAGE(a_read_step,
      !rd_block_i |=> rd_ptr_q - $past(rd_ptr_q) <= PTR_W'(1) || $past(rd_block_i),
      "cdc_fifo: read pointer moved by more than one word", clk_rd_i, rst_rd_ni)

  `BBY_ASSERT_MESSAGE(a_write_gray_step,
      !wr_block_i && !$past(wr_block_i) |-> $countones(wr_gray_q ^ $past(wr_gray_q)) <= 1,
      "cdc_fifo: write pointer Gray code moved by more than one bit", clk_wr_i, rst_wr_ni)

  `BBY_ASSERT_MESSAGE(a_read_gray_step,
      !rd_block_i && !$past(rd_block_i) |-> $countones(rd_gray_q ^ $past(rd_gray_q)) <= 1,
      "cdc_fifo: read pointer Gray code moved by more than one bit", clk_rd_i, rst_rd_ni)

  `BBY_ASSERT_MESSAGE(a_write_step,
      !wr_block_i |=> wr_ptr_q - $past(wr_ptr_q) <= PTR_W'(1) || $past(wr_block_i),
      "cdc_fifo: write pointer moved by more than one word", clk_wr_i, rst_wr_ni)

  // Flush
  `BBY_COVER(c_flush, flush_i && pop, clk_rd_i, rst_rd_ni)
  // verilog_format: on

endmodule
