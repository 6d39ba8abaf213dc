// Coefficient sets and tap counts with a two-stage read port
//
// The sets are plain registers because the resampler reads every tap of a
// set at once. A read picks the tap in each set first and the set second.
`include "bby_assert.svh"

module bby_csr_coef
  import bby_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Write port
    input  logic                                 coef_write_i,
    input  logic                                 taps_write_i,
    input  logic  [COEF_SET_W-1:0]               write_set_i,
    input  logic  [     TAP_W-1:0]               write_tap_i,
    input  logic  [    COEF_W-1:0]               write_data_i,
    // Read port, value two cycles after the select
    input  logic  [COEF_SET_W-1:0]               read_set_i,
    input  logic  [     TAP_W-1:0]               read_tap_i,
    output logic  [    COEF_W-1:0]               read_coef_o,
    output logic  [     TAP_W-1:0]               read_taps_o,
    // Configuration
    output coef_t [ COEF_SETS-1:0][TAPS_MAX-1:0] coef_o,
    output logic  [ COEF_SETS-1:0][   TAP_W-1:0] tap_count_o
);

  coef_t [COEF_SETS-1:0][TAPS_MAX-1:0] coef_q;
  logic [COEF_SETS-1:0][TAP_W-1:0] tap_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (coef_write_i) begin
      coef_q[write_set_i][write_tap_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_count_q <= '0;
    end else if (taps_write_i) begin
      tap_count_q[write_set_i] <= write_data_i[TAP_W-1:0];
    end
  end

  // Read stage 1, one tap of every set
  coef_t [COEF_SETS-1:0] tap_pick_q;
  logic [COEF_SET_W-1:0] read_set_q;
  logic [TAP_W-1:0] taps_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_pick_q  <= '0;
      read_set_q  <= '0;
      taps_pick_q <= '0;
    end else begin
      for (int c = 0; c < COEF_SETS; c++) begin
        tap_pick_q[c] <= (read_tap_i < TAP_W'(TAPS_MAX)) ? coef_q[c][read_tap_i] : '0;
      end
      read_set_q  <= read_set_i;
      taps_pick_q <= tap_count_q[read_set_i];
    end
  end

  // Read stage 2, the set
  logic [COEF_W-1:0] read_coef_q;
  logic [ TAP_W-1:0] read_taps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_coef_q <= '0;
      read_taps_q <= '0;
    end else begin
      read_coef_q <= tap_pick_q[read_set_q];
      read_taps_q <= taps_pick_q;
    end
  end

  assign read_coef_o = read_coef_q;
  assign read_taps_o = read_taps_q;
  assign coef_o      = coef_q;
  assign tap_count_o = tap_count_q;

  // verilog_format: off
  `BBY_ASSERT(a_write_known, !$isunknown({coef_write_i, taps_write_i}))
  `BBY_ASSERT(a_one_write, !(coef_write_i && taps_write_i))
  `BBY_ASSERT(a_tap_in_range, coef_write_i |-> (write_tap_i < TAP_W'(TAPS_MAX)))
  // verilog_format: on

endmodule
