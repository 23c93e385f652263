// Base-2 logarithm in steps of 1/256 from the leading one and the fraction table.

module cbd_log2 #(
    parameter  int unsigned InW   = 44,
    localparam int unsigned ExpW  = $clog2(InW),
    localparam int unsigned FracW = 8,
    localparam int unsigned OutW  = ExpW + FracW
) (
    input  logic [ InW-1:0] x_i,
    output logic [OutW-1:0] log_o  // 256 e + LOG2_FRAC[m], zero for zero
);

  if (InW < FracW + 2) begin : g_width_error
    $error("cbd_log2: InW must be at least %0d", FracW + 2);
  end

  // LEADING ONE

  logic [ExpW-1:0] exponent;
  logic            nonzero;

  always_comb begin
    exponent = '0;
    nonzero  = 1'b0;
    for (int unsigned bit_index = 0; bit_index < InW; bit_index++) begin
      if (x_i[bit_index]) begin
        exponent = ExpW'(bit_index);
        nonzero  = 1'b1;
      end
    end
  end

  // FRACTION

  // Eight zeros below x fill the fraction of a small x
  logic [FracW-1:0] mantissa;

  assign mantissa = FracW'({x_i, FracW'(0)} >> exponent);

  assign log_o    = nonzero ? {exponent, cbd_tables_pkg::LOG2_FRAC[mantissa]} : '0;

  // ASSERTIONS

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(x_i)) begin
      leading_one_a :
      assert final ((x_i >> exponent) == InW'(nonzero))
      else $error("cbd_log2: leading one of %0h not at bit %0d", x_i, exponent);
    end
  end
`endif

endmodule
