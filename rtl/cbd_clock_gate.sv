// Latch-based clock gate, the IHP SG13G2 cell in macro and cell builds.

`ifdef CBD_SRAM_MACROS
`define CBD_CLOCK_GATE_CELL
`elsif CBD_IHP_CELLS
`define CBD_CLOCK_GATE_CELL
`endif

module cbd_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef CBD_CLOCK_GATE_CELL
  sg13g2_slgcp_1 u_cell (
      .CLK (clk_i),
      .GATE(en_i),
      .SCE (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;
`endif

  // ASSERTIONS

`ifndef SYNTHESIS
  enables_known_a :
  assert property (@(posedge clk_i) !$isunknown({en_i, test_en_i}))
  else $error("cbd_clock_gate: en_i or test_en_i is unknown");
`endif

endmodule

`undef CBD_CLOCK_GATE_CELL
