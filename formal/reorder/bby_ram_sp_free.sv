// Descriptor RAM stand-in for proofs: reads return whatever the harness input holds
module bby_ram_sp #(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WIDTH = 128,
    parameter string MACRO = "fakeram7_2048x39",
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  assign rdata_o = WIDTH'(bby_reorder_formal.ram_rdata_i);

endmodule
