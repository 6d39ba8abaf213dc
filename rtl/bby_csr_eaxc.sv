// eAxC lookup tables of both ports

`include "bby_assert.svh"

module bby_csr_eaxc
  import bby_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Access
    input  logic        [      PORT_W-1:0]                         port_i,
    input  logic        [EAXC_INDEX_W-1:0]                         index_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [  APB_DATA_W-1:0]                         data_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                   capture_i,
    input  logic                                                   write_i,
    output logic        [  APB_DATA_W-1:0]                         read_word_o,
    // Tables
    output eaxc_entry_t [   NUM_PORTS-1:0][EAXC_TABLE_ENTRIES-1:0] table_o
);

  localparam int unsigned STREAM_LSB = 16;
  localparam int unsigned VALID_BIT = 31;

  eaxc_entry_t [NUM_PORTS-1:0][EAXC_TABLE_ENTRIES-1:0] table_q;
  eaxc_entry_t pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else if (write_i) begin
      table_q[port_i][index_i] <= '{
          valid: data_i[VALID_BIT],
          eaxc: data_i[EAXC_W-1:0],
          stream: data_i[STREAM_LSB+:STREAM_W]
      };
    end
  end

  // Read, picked in the decode cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else if (capture_i) begin
      pick_q <= table_q[port_i][index_i];
    end
  end

  always_comb begin
    read_word_o                       = '0;
    read_word_o[EAXC_W-1:0]           = pick_q.eaxc;
    read_word_o[STREAM_LSB+:STREAM_W] = pick_q.stream;
    read_word_o[VALID_BIT]            = pick_q.valid;
  end

  assign table_o = table_q;

  // verilog_format: off
  `BBY_ASSERT(a_write_known, !$isunknown(write_i) && (write_i -> !$isunknown({port_i, index_i})))
  // verilog_format: on

endmodule
