// Handshake that carries the latest value of a register into another clock
//
// The source keeps the newest loaded value and sends it when the previous
// transfer has been acknowledged, so loads that come quicker than the
// handshake collapse into the last one. Request and acknowledge are toggles.
// Each side's clear input returns its half to idle on the clock, while the
// peer is in reset.

`include "bby_assert.svh"

module bby_cdc_hold #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_DATA = '0,
    parameter int unsigned STAGES = 3
) (
    // Source side
    input  logic             clk_src_i,
    input  logic             rst_src_ni,
    input  logic             src_clear_i,
    input  logic             load_i,
    input  logic [WIDTH-1:0] data_i,
    output logic             busy_o,
    // Destination side
    input  logic             clk_dst_i,
    input  logic             rst_dst_ni,
    input  logic             dst_clear_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o
);

  // Source
  logic [WIDTH-1:0] latest_d, latest_q;
  logic [WIDTH-1:0] send_d, send_q;
  logic pending_d, pending_q;
  logic req_d, req_q;
  logic ack_sync;
  logic idle;

  assign idle = (req_q == ack_sync);

  always_comb begin
    latest_d  = latest_q;
    pending_d = pending_q;
    send_d    = send_q;
    req_d     = req_q;

    if (load_i) begin
      latest_d  = data_i;
      pending_d = 1'b1;
    end

    if (idle && pending_d) begin
      send_d    = latest_d;
      req_d     = !req_q;
      pending_d = 1'b0;
    end

    if (src_clear_i) begin
      req_d     = 1'b0;
      pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_src_i or negedge rst_src_ni) begin
    if (!rst_src_ni) begin
      latest_q  <= RESET_DATA;
      send_q    <= RESET_DATA;
      pending_q <= 1'b0;
      req_q     <= 1'b0;
    end else begin
      latest_q  <= latest_d;
      send_q    <= send_d;
      pending_q <= pending_d;
      req_q     <= req_d;
    end
  end

  assign busy_o = pending_q || !idle;

  // Destination
  logic req_sync;
  logic ack_q;
  logic valid_q;
  logic [WIDTH-1:0] data_q;
  logic take;

  bby_sync_bit #(
      .STAGES(STAGES)
  ) u_sync_req (
      .clk_i  (clk_dst_i),
      .rst_ni (rst_dst_ni),
      .async_i(req_q),
      .sync_o (req_sync)
  );

  bby_sync_bit #(
      .STAGES(STAGES)
  ) u_sync_ack (
      .clk_i  (clk_src_i),
      .rst_ni (rst_src_ni),
      .async_i(ack_q),
      .sync_o (ack_sync)
  );

  assign take = (req_sync != ack_q) && !dst_clear_i;

  always_ff @(posedge clk_dst_i or negedge rst_dst_ni) begin
    if (!rst_dst_ni) begin
      ack_q   <= 1'b0;
      valid_q <= 1'b0;
      data_q  <= RESET_DATA;
    end else begin
      valid_q <= take;
      if (dst_clear_i) begin
        ack_q <= 1'b0;
      end else if (take) begin
        ack_q  <= req_sync;
        data_q <= send_q;
      end
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_send_held, !idle && !src_clear_i |=> $stable(send_q),
      "cdc_hold: value changed while a transfer was open", clk_src_i, rst_src_ni)

  `BBY_ASSERT_MESSAGE(a_load_known, !$isunknown(load_i),
      "cdc_hold: load unknown", clk_src_i, rst_src_ni)

  `BBY_ASSERT_MESSAGE(a_valid_pulse, valid_q |=> !valid_q,
      "cdc_hold: two transfers on back-to-back cycles", clk_dst_i, rst_dst_ni)
  // verilog_format: on

endmodule
