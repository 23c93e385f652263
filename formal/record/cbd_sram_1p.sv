// Record RAM bank for the record unit's proof, reading zero because no control path reads it.

module cbd_sram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     free_clk_i,
    input  logic                     test_en_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  assign rdata_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, free_clk_i, test_en_i, en_i, we_i, addr_i, wdata_i};

endmodule
