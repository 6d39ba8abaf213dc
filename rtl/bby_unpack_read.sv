// Cell read requests and the buffer of their responses

`include "bby_assert.svh"

module bby_unpack_read
  import bby_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           issue_i,
    input  cell_t          issue_cell_i,
    output logic           issue_room_o,
    output logic           rd_req_valid_o,
    output cell_t          rd_req_cell_o,
    input  logic           rd_req_ready_i,
    input  logic           rd_rsp_valid_i,
    input  cell_read_rsp_t rd_rsp_i,
    output logic           head_valid_o,
    output cell_read_rsp_t head_o,
    input  logic           pop_i
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  // Request
  logic  rd_req_valid_q;
  cell_t rd_req_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
      rd_req_cell_q  <= '0;
    end else begin
      if (issue_i) begin
        rd_req_valid_q <= 1'b1;
        rd_req_cell_q  <= issue_cell_i;
      end else if (rd_req_ready_i) begin
        rd_req_valid_q <= 1'b0;
      end
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_cell_o  = rd_req_cell_q;

  // Responses come without backpressure, so every request reserves its entry
  logic [FILL_W-1:0] filled;
  logic [FILL_W-1:0] reserved_q;
  logic empty;
  cell_read_rsp_t queue_head;
  cell_read_rsp_t [DEPTH-1:0] queue_entry;
  logic [$clog2(DEPTH)-1:0] queue_read_index;

  bby_fifo #(
      .WIDTH($bits(cell_read_rsp_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (rd_rsp_valid_i),
      .push_data_i (rd_rsp_i),
      .pop_i       (pop_i),
      .head_o      (queue_head),
      .empty_o     (empty),
      .full_o      (),
      .level_o     (filled),
      .entry_o     (queue_entry),
      .read_index_o(queue_read_index)
  );

  // Head byte count from a register of its own
  //
  // The engine's step size hangs on the count, and the queue's read select
  // in front of it made the longest path of the unit. The copy loads the
  // entry behind the head on a pop, or the response when that becomes the
  // head.
  logic [LINK_BYTES_W-1:0] head_bytes_q;
  logic [$clog2(DEPTH)-1:0] behind_index;
  logic head_from_queue;
  logic head_from_push;

  assign behind_index = queue_read_index + 1'b1;

  assign head_from_queue = pop_i && filled > FILL_W'(1);
  assign head_from_push = rd_rsp_valid_i && (empty || (pop_i && filled == FILL_W'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_bytes_q <= '0;
    end else if (head_from_queue) begin
      head_bytes_q <= queue_entry[behind_index].bytes;
    end else if (head_from_push) begin
      head_bytes_q <= rd_rsp_i.bytes;
    end
  end

  always_comb begin
    head_o = queue_head;
    head_o.bytes = head_bytes_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + FILL_W'(issue_i) - FILL_W'(pop_i);
    end
  end

  assign issue_room_o = (!rd_req_valid_q || rd_req_ready_i) && reserved_q < FILL_W'(DEPTH);
  assign head_valid_o = !empty;

  // verilog_format: off
  `BBY_ASSERT(a_issue_room, issue_i |-> issue_room_o)
  `BBY_ASSERT(a_response_expected, rd_rsp_valid_i |-> reserved_q > filled)
  `BBY_ASSERT(a_pop_filled, pop_i |-> head_valid_o)
  // The last cell's count can be unknown in simulation, as its link entry may
  // never have been written, so the copy is compared with the case equality
  `BBY_ASSERT(a_head_bytes, head_valid_o |-> head_bytes_q === queue_head.bytes)
  `BBY_ASSERT(a_request_stable,
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_cell_o))
  // verilog_format: on

endmodule
