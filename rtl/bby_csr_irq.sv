// Interrupt status and enable registers and the level interrupt

`include "bby_assert.svh"

module bby_csr_irq
  import bby_pkg::*;
#(
    parameter int unsigned IRQ_W = 10
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Events
    input  logic                           radio_reset_i,
    input  logic                           align_error_i,
    input  logic                           arm_missed_i,
    input  radio_event_t [NUM_STREAMS-1:0] radio_event_i,
    input  logic         [  NUM_PORTS-1:0] rx_outcome_valid_i,
    input  rx_outcome_e  [  NUM_PORTS-1:0] rx_outcome_i,
    input  logic                           uncorrectable_i,
    input  logic                           corrected_i,
    input  logic                           switch_done_i,
    input  logic                           reassembly_drop_i,
    // Register writes
    input  logic                           status_write_i,
    input  logic                           enable_write_i,
    input  logic         [      IRQ_W-1:0] data_i,
    output logic         [      IRQ_W-1:0] status_o,
    output logic         [      IRQ_W-1:0] enable_o,
    output logic                           irq_o
);

  localparam int unsigned IRQ_RADIO_RESET = 0;
  localparam int unsigned IRQ_ALIGN_ERROR = 1;
  localparam int unsigned IRQ_ARM_MISSED = 2;
  localparam int unsigned IRQ_NO_CELL = 3;
  localparam int unsigned IRQ_SATURATION = 4;
  localparam int unsigned IRQ_LAST_GUARD = 5;
  localparam int unsigned IRQ_UNCORRECTABLE = 6;
  localparam int unsigned IRQ_CORRECTED = 7;
  localparam int unsigned IRQ_SWITCH_DONE = 8;
  localparam int unsigned IRQ_REASSEMBLY_DROP = 9;

  // Events from the parsers, the cell buffer and the radio side
  logic saturation_event_q;
  logic last_guard_event_q;
  logic no_cell_event_q;
  logic uncorrectable_event_q;
  logic corrected_event_q;
  logic reassembly_drop_event_q;
  logic saturation_any;
  logic last_guard_any;
  logic no_cell_any;

  always_comb begin
    saturation_any = 1'b0;
    last_guard_any = 1'b0;
    no_cell_any = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      saturation_any |= radio_event_i[s].saturated;
      last_guard_any |= radio_event_i[s].last_guard;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      no_cell_any |= rx_outcome_valid_i[p] && (rx_outcome_i[p] == RX_NO_CELL);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturation_event_q      <= 1'b0;
      last_guard_event_q      <= 1'b0;
      no_cell_event_q         <= 1'b0;
      uncorrectable_event_q   <= 1'b0;
      corrected_event_q       <= 1'b0;
      reassembly_drop_event_q <= 1'b0;
    end else begin
      saturation_event_q      <= saturation_any;
      last_guard_event_q      <= last_guard_any;
      no_cell_event_q         <= no_cell_any;
      uncorrectable_event_q   <= uncorrectable_i;
      corrected_event_q       <= corrected_i;
      reassembly_drop_event_q <= reassembly_drop_i;
    end
  end

  // Status, an event wins over a clear in the same cycle
  logic [IRQ_W-1:0] status_q;
  logic [IRQ_W-1:0] enable_q;
  logic irq_q;
  logic [IRQ_W-1:0] set;
  logic [IRQ_W-1:0] clear;

  always_comb begin
    set = '0;
    set[IRQ_RADIO_RESET] = radio_reset_i;
    set[IRQ_ALIGN_ERROR] = align_error_i;
    set[IRQ_ARM_MISSED] = arm_missed_i;
    set[IRQ_NO_CELL] = no_cell_event_q;
    set[IRQ_SATURATION] = saturation_event_q;
    set[IRQ_LAST_GUARD] = last_guard_event_q;
    set[IRQ_UNCORRECTABLE] = uncorrectable_event_q;
    set[IRQ_CORRECTED] = corrected_event_q;
    set[IRQ_SWITCH_DONE] = switch_done_i;
    set[IRQ_REASSEMBLY_DROP] = reassembly_drop_event_q;
    clear = status_write_i ? data_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~clear) | set;
      if (enable_write_i) begin
        enable_q <= data_i;
      end
      irq_q <= |(status_q & enable_q);
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign irq_o    = irq_q;

  // verilog_format: off
  `BBY_ASSERT(a_event_kept, set != '0 |=> (status_q & $past(set)) == $past(set))
  `BBY_ASSERT_INIT(a_irq_bits, IRQ_W == IRQ_REASSEMBLY_DROP + 1,
      "bby_csr_irq: every interrupt bit of the map is placed")
  `BBY_ASSERT(a_one_write, !(status_write_i && enable_write_i))
  `BBY_ASSERT(a_irq_level, irq_o == |($past(status_q) & $past(enable_q)))
  // verilog_format: on

endmodule
