// Clock gate for the proofs, open on every edge as a gate with test_en_i high.

// The proofs step every flop on every clock, so a gated clock is taken as the clock itself. The
// banks keep their hold multiplexers, so the proofs still see every write exactly.
module cbd_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  assign clk_o = clk_i;

  logic unused_inputs;
  assign unused_inputs = ^{en_i, test_en_i};

endmodule
