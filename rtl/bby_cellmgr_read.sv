// Cell reads for unpack, completed in order. A request waits in one of a few
// slots, reads its link (next cell and byte count) and then its cell, so the link is always back when the
// cell data leaves the banks and the response needs no data buffer. A link
// that is still queued for writing is taken from the queue in the cycle of the
// link read. The four code words of a cell are decoded on their way out, and
// the slot is freed as they enter the decoders.
`include "bby_assert.svh"

module bby_cellmgr_read
  import bby_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    parameter int unsigned LINK_LATENCY = 3,
    parameter int unsigned BANK_LATENCY = 4
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // Unpack side
    input  logic                                                          rd_req_valid_i,
    input  cell_t                                                         rd_req_cell_i,
    output logic                                                          rd_req_ready_o,
    output logic                                                          rd_rsp_valid_o,
    output cell_read_rsp_t                                                rd_rsp_o,
    // Decode outcome of the response
    output logic           [ ECC_COUNT_W-1:0]                             ecc_corrected_o,
    output logic           [ ECC_COUNT_W-1:0]                             ecc_uncorrectable_o,
    output logic                                                          ecc_log_valid_o,
    output ecc_log_t                                                      ecc_log_o,
    // Link port
    output logic                                                          link_request_o,
    output cell_t                                                         link_cell_o,
    input  logic                                                          link_grant_i,
    input  logic                                                          link_sure_i,
    input  logic                                                          forward_hit_i,
    input  cell_t                                                         forward_next_i,
    input  cell_t                                                         link_rdata_i,
    input  logic           [LINK_BYTES_W-1:0]                             link_bytes_i,
    // Bank groups
    output logic           [ BANK_GROUPS-1:0]                             bank_request_o,
    output logic           [ BANK_ADDR_W-1:0]                             bank_row_o,
    input  logic           [ BANK_GROUPS-1:0]                             bank_grant_i,
    input  logic           [ BANK_GROUPS-1:0][CELL_WORDS-1:0][CODE_W-1:0] bank_code_i
);

  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned DECODE_LATENCY = 2;

  typedef logic [SLOT_INDEX_W:0] pointer_t;

  // Slots, filled and emptied in request order
  cell_t [SLOTS-1:0] slot_cell_q;
  cell_t [SLOTS-1:0] slot_next_q;
  logic [SLOTS-1:0][LINK_BYTES_W-1:0] slot_bytes_q;
  pointer_t accept_q;
  pointer_t link_issue_q;
  pointer_t bank_issue_q;
  pointer_t done_q;
  logic [SLOT_INDEX_W-1:0] accept_slot;
  logic [SLOT_INDEX_W-1:0] link_slot;
  logic [SLOT_INDEX_W-1:0] bank_slot;
  logic [SLOT_INDEX_W-1:0] done_slot;
  logic accept;
  logic bank_fire;
  logic decode_start;
  logic link_waiting;
  logic bank_waiting;

  assign accept_slot = accept_q[SLOT_INDEX_W-1:0];
  assign link_slot = link_issue_q[SLOT_INDEX_W-1:0];
  assign bank_slot = bank_issue_q[SLOT_INDEX_W-1:0];
  assign done_slot = done_q[SLOT_INDEX_W-1:0];

  assign rd_req_ready_o = (accept_q - done_q) != pointer_t'(SLOTS);
  assign accept = rd_req_valid_i && rd_req_ready_o;

  // Link read of the oldest slot without one
  assign link_waiting = link_issue_q != accept_q;
  assign link_request_o = link_waiting;
  assign link_cell_o = slot_cell_q[link_slot];

  // Cell read once the link read has been issued, or in the same cycle when
  // the link read is sure of its grant. The bank pipeline is one stage longer
  // than the link pipeline, so the link is still back before the cell data.
  cell_t bank_cell;

  assign bank_waiting = bank_issue_q != link_issue_q || (link_request_o && link_sure_i);
  assign bank_cell = slot_cell_q[bank_slot];
  assign bank_row_o = bank_cell[CELL_W-1:1];

  always_comb begin
    bank_request_o = '0;
    bank_request_o[bank_cell[0]] = bank_waiting;
  end

  assign bank_fire = |(bank_request_o & bank_grant_i);

  // Reads in flight
  logic [LINK_LATENCY-1:0] link_flight_valid_q;
  logic [LINK_LATENCY-1:0][SLOT_INDEX_W-1:0] link_flight_slot_q;
  logic [LINK_LATENCY-1:0] link_flight_forward_q;
  cell_t [LINK_LATENCY-1:0] link_flight_next_q;
  logic [BANK_LATENCY-1:0] bank_flight_valid_q;
  logic [BANK_LATENCY-1:0] bank_flight_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_flight_valid_q <= '0;
      link_flight_slot_q  <= '0;
      bank_flight_valid_q <= '0;
      bank_flight_group_q <= '0;
    end else begin
      link_flight_valid_q <= {link_flight_valid_q[LINK_LATENCY-2:0], link_grant_i};
      link_flight_slot_q  <= {link_flight_slot_q[LINK_LATENCY-2:0], link_slot};
      bank_flight_valid_q <= {bank_flight_valid_q[BANK_LATENCY-2:0], bank_fire};
      bank_flight_group_q <= {bank_flight_group_q[BANK_LATENCY-2:0], bank_cell[0]};
    end
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= '0;
      link_issue_q <= '0;
      bank_issue_q <= '0;
      done_q <= '0;
    end else begin
      if (accept) begin
        accept_q <= accept_q + 1'b1;
      end
      if (link_grant_i) begin
        link_issue_q <= link_issue_q + 1'b1;
      end
      if (bank_fire) begin
        bank_issue_q <= bank_issue_q + 1'b1;
      end
      if (decode_start) begin
        done_q <= done_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    link_flight_forward_q <= {link_flight_forward_q[LINK_LATENCY-2:0], forward_hit_i};
    link_flight_next_q    <= {link_flight_next_q[LINK_LATENCY-2:0], forward_next_i};
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      slot_cell_q[accept_slot] <= rd_req_cell_i;
    end
    if (link_flight_valid_q[LINK_LATENCY-1]) begin
      slot_next_q[link_flight_slot_q[LINK_LATENCY-1]] <= link_flight_forward_q[LINK_LATENCY-1]
          ? link_flight_next_q[LINK_LATENCY-1] : link_rdata_i;
      slot_bytes_q[link_flight_slot_q[LINK_LATENCY-1]] <= link_flight_forward_q[LINK_LATENCY-1]
          ? LINK_BYTES_W'(CELL_BYTES) : link_bytes_i;
    end
  end

  // Decode
  logic [CELL_WORDS-1:0][CODE_W-1:0] decode_code;
  logic [CELL_WORDS-1:0] decode_valid;
  logic [CELL_WORDS-1:0] word_corrected;
  logic [CELL_WORDS-1:0] word_uncorrectable;
  logic [CELL_WORDS-1:0][CHECK_W-1:0] word_syndrome;

  assign decode_start = bank_flight_valid_q[BANK_LATENCY-1];
  assign decode_code  = bank_code_i[bank_flight_group_q[BANK_LATENCY-1]];

  for (genvar word = 0; word < CELL_WORDS; word++) begin : g_decode
    bby_ecc_decode u_decode (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .valid_i        (decode_start),
        .code_i         (decode_code[word]),
        .valid_o        (decode_valid[word]),
        .data_o         (rd_rsp_o.data[word*BANK_DATA_W+:BANK_DATA_W]),
        .corrected_o    (word_corrected[word]),
        .uncorrectable_o(word_uncorrectable[word]),
        .syndrome_o     (word_syndrome[word])
    );
  end

  // Cell and link of each read, in step with the decoders
  logic [DECODE_LATENCY-1:0] response_valid_q;
  cell_t [DECODE_LATENCY-1:0] response_cell_q;
  cell_t [DECODE_LATENCY-1:0] response_next_q;
  logic [DECODE_LATENCY-1:0][LINK_BYTES_W-1:0] response_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q <= '0;
    end else begin
      response_valid_q <= {response_valid_q[DECODE_LATENCY-2:0], decode_start};
    end
  end

  always_ff @(posedge clk_i) begin
    response_cell_q  <= {response_cell_q[DECODE_LATENCY-2:0], slot_cell_q[done_slot]};
    response_next_q  <= {response_next_q[DECODE_LATENCY-2:0], slot_next_q[done_slot]};
    response_bytes_q <= {response_bytes_q[DECODE_LATENCY-2:0], slot_bytes_q[done_slot]};
  end

  // Response
  cell_t response_cell;
  logic [CELL_WORDS-1:0] response_corrected;
  logic [CELL_WORDS-1:0] response_uncorrectable;

  assign rd_rsp_valid_o = response_valid_q[DECODE_LATENCY-1];
  assign rd_rsp_o.next = response_next_q[DECODE_LATENCY-1];
  assign rd_rsp_o.bytes = response_bytes_q[DECODE_LATENCY-1];
  assign rd_rsp_o.poison = word_uncorrectable;
  assign response_cell = response_cell_q[DECODE_LATENCY-1];
  assign response_corrected = word_corrected & {CELL_WORDS{rd_rsp_valid_o}};
  assign response_uncorrectable = word_uncorrectable & {CELL_WORDS{rd_rsp_valid_o}};

  // Counts and the lowest uncorrectable word
  always_comb begin
    ecc_corrected_o = '0;
    ecc_uncorrectable_o = '0;
    for (int unsigned word = 0; word < CELL_WORDS; word++) begin
      ecc_corrected_o = ecc_corrected_o + ECC_COUNT_W'(response_corrected[word]);
      ecc_uncorrectable_o = ecc_uncorrectable_o + ECC_COUNT_W'(response_uncorrectable[word]);
    end
  end

  always_comb begin
    ecc_log_valid_o = |response_uncorrectable;
    ecc_log_o.group = response_cell[0];
    ecc_log_o.row = response_cell[CELL_W-1:1];
    ecc_log_o.word = '0;
    ecc_log_o.syndrome = word_syndrome[0];
    for (int word = CELL_WORDS - 1; word >= 0; word--) begin
      if (response_uncorrectable[word]) begin
        ecc_log_o.word = WORD_INDEX_W'(word);
        ecc_log_o.syndrome = word_syndrome[word];
      end
    end
  end

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  localparam int unsigned MAX_LATENCY = 18;

  // Request number and cycle of every read, carried with it to the response
  int unsigned cycle_q;
  int unsigned accepted_q;
  int unsigned answered_q;
  int unsigned slot_stamp_q[SLOTS];
  int unsigned slot_number_q[SLOTS];
  int unsigned response_stamp_q[DECODE_LATENCY];
  int unsigned response_number_q[DECODE_LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      accepted_q <= 0;
      answered_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (accept) begin
        accepted_q <= accepted_q + 1;
      end
      if (rd_rsp_valid_o) begin
        answered_q <= answered_q + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      slot_stamp_q[accept_slot] <= cycle_q;
      slot_number_q[accept_slot] <= accepted_q;
    end
    response_stamp_q[0] <= slot_stamp_q[done_slot];
    response_number_q[0] <= slot_number_q[done_slot];
    for (int unsigned stage = 1; stage < DECODE_LATENCY; stage++) begin
      response_stamp_q[stage] <= response_stamp_q[stage-1];
      response_number_q[stage] <= response_number_q[stage-1];
    end
  end

  logic [ECC_COUNT_W:0] outcome_count;

  assign outcome_count = ecc_corrected_o + ecc_uncorrectable_o;
`endif

  `BBY_ASSERT_INIT(a_slots_power_of_two, SLOTS == 2 ** SLOT_INDEX_W,
      "bby_cellmgr_read: the slot count must be a power of two")
  `BBY_ASSERT_INIT(a_link_before_data, LINK_LATENCY < BANK_LATENCY,
      "bby_cellmgr_read: the link must arrive before the cell data")

  `BBY_ASSERT(a_link_before_bank, bank_fire |-> bank_waiting)

  `BBY_ASSERT(a_grant_requested, link_grant_i |-> link_request_o)

  `BBY_ASSERT(a_sure_granted, link_request_o && link_sure_i |-> link_grant_i)

  `BBY_ASSERT_INIT(a_words_counted, CELL_WORDS < 2 ** ECC_COUNT_W,
      "bby_cellmgr_read: the outcome counts are too narrow for a cell")

  `BBY_ASSERT(a_response_in_time,
      rd_rsp_valid_o |-> cycle_q - response_stamp_q[DECODE_LATENCY-1] <= MAX_LATENCY)

  `BBY_ASSERT(a_response_in_order,
      rd_rsp_valid_o |-> response_number_q[DECODE_LATENCY-1] == answered_q)

  `BBY_ASSERT(a_response_expected, decode_start |-> done_q != bank_issue_q)

  `BBY_ASSERT(a_decoders_in_step, decode_valid == {CELL_WORDS{rd_rsp_valid_o}})

  `BBY_ASSERT(a_outcome_counts,
      outcome_count <= (ECC_COUNT_W+1)'(CELL_WORDS) && (rd_rsp_valid_o || outcome_count == '0))

  `BBY_ASSERT(a_log_with_uncorrectable, ecc_log_valid_o |-> ecc_uncorrectable_o != '0)

  `BBY_ASSERT(a_request_held,
      rd_req_valid_i && !rd_req_ready_o |=> rd_req_valid_i && $stable(rd_req_cell_i))
  // verilog_format: on

endmodule
