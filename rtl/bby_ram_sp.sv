// Single-port RAM built from a grid of ASAP7 macros
//
// Rows split the address range and columns split the word. Each read goes
// through the macro's output register and then a registered row multiplexer,
// so read data appears on rdata_o two cycles after the request.
`include "bby_assert.svh"

module bby_ram_sp #(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WIDTH = 128,
    parameter string MACRO = "fakeram7_2048x39",
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned READ_LATENCY = bby_pkg::RAM_READ_LATENCY
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Macro geometry
  localparam bit IS_256X128 = (MACRO == "fakeram_256x128");
  localparam int unsigned MACRO_DEPTH = IS_256X128 ? 256 : 2048;
  localparam int unsigned MACRO_WIDTH = IS_256X128 ? 128 : 39;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row;
  logic [PADDED_W-1:0] wdata_padded;
  logic [ROWS-1:0] row_enable;
  logic [ROWS-1:0][PADDED_W-1:0] row_rdata;

  // Address split
  always_comb begin
    macro_addr = MACRO_ADDR_W'(addr_i);
    row = '0;
    if (ROWS > 1) begin
      row = ROW_W'(addr_i >> MACRO_ADDR_W);
    end
  end

  assign wdata_padded = PADDED_W'(wdata_i);

  // The macros get their own write enable, gated by the request, so the heavy
  // load of their pins stays off the nets that feed the row registers below.
  logic macro_write;

  assign macro_write = en_i && we_i;

  always_comb begin
    row_enable = '0;
    row_enable[row] = en_i;
  end

  // Macro grid
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (IS_256X128) begin : g_256x128
        fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (row_enable[r]),
            .we_in  (macro_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_enable[r]),
            .we_in  (macro_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // Row multiplexer
  logic read_q;
  logic [ROW_W-1:0] row_q;
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      row_q  <= '0;
    end else begin
      read_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        row_q <= row;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_q <= row_rdata[row_q][WIDTH-1:0];
    end
  end

  assign rdata_o = rdata_q;

  // Assertions
  // verilog_format: off
  `BBY_ASSERT_INIT(a_known_macro, MACRO == "fakeram7_2048x39" || MACRO == "fakeram_256x128",
      $sformatf("bby_ram_sp: unknown macro %s", MACRO))
  `BBY_ASSERT_INIT(a_whole_macros, DEPTH % MACRO_DEPTH == 0 || DEPTH < MACRO_DEPTH,
      $sformatf("bby_ram_sp: depth %0d is not a multiple of the macro depth", DEPTH))
  `BBY_ASSERT_INIT(a_two_read_stages, READ_LATENCY == 2,
      "bby_ram_sp: the pipeline has two read stages")

`ifndef SYNTHESIS
  logic request_known;
  logic address_in_range;
  assign request_known = !$isunknown(en_i) && (!en_i || !$isunknown({we_i, addr_i}));
  assign address_in_range = 32'(addr_i) < DEPTH;
`endif

  `BBY_ASSERT(a_request_known, request_known)

  `BBY_ASSERT(a_address_in_range, en_i |-> address_in_range)
  // verilog_format: on

endmodule
