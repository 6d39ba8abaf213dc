// Timeout scan of the reassembly table, one slot a cycle
//
// The age of a slot is taken over two stages in three subtracts, so that no
// long carry chain fills a cycle. The lower half of the timeout's width is
// subtracted as the slot is read, and the rest of the timeout's width and the
// bits above it in the next stage. A slot created while its age is in flight
// is skipped until the next round, 16 cycles later.
`include "bby_assert.svh"

module bby_reassembly_scan
  import bby_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic  [REASM_TIMEOUT_W-1:0] timeout_i,
    input  time_t                       time_now_i,
    input  logic  [  REASM_ENTRIES-1:0] live_i,
    input  time_t [  REASM_ENTRIES-1:0] arrival_i,
    input  logic                        create_valid_i,
    input  logic  [  REASM_ENTRY_W-1:0] create_index_i,
    output logic                        expired_o,
    output logic  [  REASM_ENTRY_W-1:0] expired_index_o
);

  localparam int unsigned LOWER_W = REASM_TIMEOUT_W / 2;

  logic [REASM_ENTRY_W-1:0] index_q;
  logic [REASM_ENTRIES-1:0] index_hot_q;
  logic first_valid_q;
  logic [REASM_ENTRY_W-1:0] first_index_q;
  logic [LOWER_W-1:0] first_lower_q;
  logic first_lower_borrow_q;
  logic [TIME_W-1:LOWER_W] first_arrival_q;
  logic [TIME_W-1:LOWER_W] first_now_q;
  logic age_valid_q;
  logic [REASM_ENTRY_W-1:0] age_index_q;
  logic [REASM_TIMEOUT_W-1:0] age_low_q;
  logic borrow_q;
  logic [TIME_W-REASM_TIMEOUT_W-1:0] age_high_q;
  time_t arrival;
  logic [LOWER_W:0] lower_difference;
  logic [REASM_TIMEOUT_W-LOWER_W:0] upper_difference;

  // Slots are read through a one-hot copy of the index, which keeps the
  // encoded index's fan-out into the 40-bit select off the subtract
  always_comb begin
    arrival = '0;
    for (int i = 0; i < REASM_ENTRIES; i++) begin
      arrival = arrival | (arrival_i[i] & {TIME_W{index_hot_q[i]}});
    end
  end

  assign lower_difference = {1'b0, time_now_i[LOWER_W-1:0]} - {1'b0, arrival[LOWER_W-1:0]};
  assign upper_difference = {1'b0, first_now_q[REASM_TIMEOUT_W-1:LOWER_W]} -
      {1'b0, first_arrival_q[REASM_TIMEOUT_W-1:LOWER_W]} - first_lower_borrow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      index_hot_q <= REASM_ENTRIES'(1);
      first_valid_q <= 1'b0;
      first_index_q <= '0;
      first_lower_q <= '0;
      first_lower_borrow_q <= 1'b0;
      first_arrival_q <= '0;
      first_now_q <= '0;
      age_valid_q <= 1'b0;
      age_index_q <= '0;
      age_low_q <= '0;
      borrow_q <= 1'b0;
      age_high_q <= '0;
    end else begin
      index_q <= index_q + 1'b1;
      index_hot_q <= {index_hot_q[REASM_ENTRIES-2:0], index_hot_q[REASM_ENTRIES-1]};
      first_valid_q <= (live_i & index_hot_q) != '0 && !(create_valid_i && create_index_i == index_q);
      first_index_q <= index_q;
      first_lower_q <= lower_difference[LOWER_W-1:0];
      first_lower_borrow_q <= lower_difference[LOWER_W];
      first_arrival_q <= arrival[TIME_W-1:LOWER_W];
      first_now_q <= time_now_i[TIME_W-1:LOWER_W];
      age_valid_q <= first_valid_q && !(create_valid_i && create_index_i == first_index_q);
      age_index_q <= first_index_q;
      age_low_q <= {upper_difference[REASM_TIMEOUT_W-LOWER_W-1:0], first_lower_q};
      borrow_q <= upper_difference[REASM_TIMEOUT_W-LOWER_W];
      age_high_q <= first_now_q[TIME_W-1:REASM_TIMEOUT_W] - first_arrival_q[TIME_W-1:REASM_TIMEOUT_W];
    end
  end

  // The upper part of the age is age_high_q minus the borrow
  assign expired_o = age_valid_q && (age_high_q != (TIME_W - REASM_TIMEOUT_W)'(borrow_q) ||
      age_low_q > timeout_i);
  assign expired_index_o = age_index_q;

  // Assertions
  `BBY_ASSERT(a_index_hot, index_hot_q == REASM_ENTRIES'(1) << index_q)
  `BBY_ASSERT(a_time_known, !$isunknown({timeout_i, time_now_i}))

endmodule
