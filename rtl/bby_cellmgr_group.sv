// One bank group of the cell buffer. Its four banks side by side hold the even
// or the odd cells, so a whole cell is written or read in one cycle. A
// round-robin arbiter picks one of the two port writers or the unpack reader
// each cycle. The grant is registered as a select, one copy per bank, and the
// select then steers the registered port writes into each bank's command
// register, so no handshake input reaches the wide data path. Bank b holds
// word b of every cell as a 137-bit code word.
`include "bby_assert.svh"

module bby_cellmgr_group
  import bby_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Arbitration
    input  logic [  NUM_PORTS-1:0]                              write_valid_i,
    output logic [  NUM_PORTS-1:0]                              write_grant_o,
    input  logic                                                read_valid_i,
    input  logic [BANK_ADDR_W-1:0]                              read_row_i,
    output logic                                                read_grant_o,
    // Port writes, registered one cycle after their grant
    input  logic [  NUM_PORTS-1:0][BANK_ADDR_W-1:0]             port_row_i,
    input  logic [  NUM_PORTS-1:0][ CELL_WORDS-1:0][CODE_W-1:0] port_code_i,
    // Read code words, four cycles after the grant
    output logic [ CELL_WORDS-1:0][     CODE_W-1:0]             read_code_o
);

  localparam int unsigned BANKS_PER_GROUP = BANK_COUNT / BANK_GROUPS;
  localparam int unsigned REQUESTERS = NUM_PORTS + 1;
  localparam int unsigned READER = NUM_PORTS;

  logic [REQUESTERS-1:0] request;
  logic [REQUESTERS-1:0] grant;

  assign request = {read_valid_i, write_valid_i};

  bby_arbiter #(
      .REQUESTERS(REQUESTERS)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request),
      .advance_i    (1'b1),
      .grant_o      (grant),
      .grant_valid_o(),
      .grant_index_o()
  );

  assign write_grant_o = grant[NUM_PORTS-1:0];
  assign read_grant_o  = grant[READER];

  // Registered select
  logic [BANKS_PER_GROUP-1:0][REQUESTERS-1:0] select_q;
  logic [BANK_ADDR_W-1:0] read_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else begin
      select_q <= {BANKS_PER_GROUP{grant}};
    end
  end

  always_ff @(posedge clk_i) begin
    read_row_q <= read_row_i;
  end

  // Bank command registers and banks
  for (genvar bank = 0; bank < BANKS_PER_GROUP; bank++) begin : g_bank
    logic enable_q;
    logic write_q;
    logic [BANK_ADDR_W-1:0] row_q, row_d;
    logic [CODE_W-1:0] code_q, code_d;

    always_comb begin
      row_d  = read_row_q;
      code_d = port_code_i[0][bank];
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (select_q[bank][port]) begin
          row_d  = port_row_i[port];
          code_d = port_code_i[port][bank];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_q <= 1'b0;
        write_q  <= 1'b0;
      end else begin
        enable_q <= |select_q[bank];
        write_q  <= |select_q[bank][NUM_PORTS-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      row_q  <= row_d;
      code_q <= code_d;
    end

    bby_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CODE_W),
        .MACRO("fakeram7_2048x39")
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (enable_q),
        .we_i   (write_q),
        .addr_i (row_q),
        .wdata_i(code_q),
        .rdata_o(read_code_o[bank])
    );
  end

  // Assertions
  // verilog_format: off
  `BBY_ASSERT_INIT(a_banks_hold_cell, BANKS_PER_GROUP == CELL_WORDS,
      "bby_cellmgr_group: the banks of a group must hold one word of a cell each")
  `BBY_ASSERT_INIT(a_bank_depth, BANK_DEPTH * BANK_GROUPS == CELL_COUNT,
      "bby_cellmgr_group: bank depth does not match the cell count")

  `BBY_ASSERT(a_one_access, $onehot0(grant))

  `BBY_ASSERT(a_select_copies_agree, select_q == {BANKS_PER_GROUP{select_q[0]}})
  // verilog_format: on

endmodule
