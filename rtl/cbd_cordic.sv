// Iterative vectoring CORDIC giving the angle and scaled magnitude of a complex value.

module cbd_cordic #(
    parameter int unsigned InW = 24,  // signed input components
    parameter int unsigned WorkW = 27,  // internal x and y
    parameter int unsigned AngleW = 20,  // angle in turns, wraps
    parameter int unsigned Iterations = 16
) (
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,   // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    input  logic                     start_i,
    input  logic signed [   InW-1:0] x_i,
    input  logic signed [   InW-1:0] y_i,
    output logic                     busy_o,
    output logic                     done_o,   // one cycle, results valid until the next start
    output logic        [AngleW-1:0] angle_o,
    output logic signed [ WorkW-1:0] mag_o     // magnitude times 1.6468
);

  localparam int unsigned StepW = $clog2(Iterations);
  localparam logic [AngleW-1:0] HalfTurn = AngleW'(1) << (AngleW - 1);

  logic                     busy_q;
  logic        [ StepW-1:0] step_q;
  logic signed [ WorkW-1:0] x_q;
  logic signed [ WorkW-1:0] y_q;
  logic        [AngleW-1:0] angle_q;
  logic                     done_q;

  logic signed [ WorkW-1:0] x_in;
  logic signed [ WorkW-1:0] y_in;
  logic signed [ WorkW-1:0] x_shift;
  logic signed [ WorkW-1:0] y_shift;
  logic        [AngleW-1:0] atan;

  assign x_in = WorkW'(x_i);
  assign y_in = WorkW'(y_i);
  assign x_shift = x_q >>> step_q;
  assign y_shift = y_q >>> step_q;
  assign atan = cbd_tables_pkg::CORDIC_ATAN[step_q];

  // ITERATIONS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      step_q  <= '0;
      x_q     <= '0;
      y_q     <= '0;
      angle_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
        if (x_in < 0) begin
          x_q     <= -x_in;
          y_q     <= -y_in;
          angle_q <= HalfTurn;
        end else begin
          x_q     <= x_in;
          y_q     <= y_in;
          angle_q <= '0;
        end
      end else if (busy_q) begin
        if (y_q >= 0) begin
          x_q     <= x_q + y_shift;
          y_q     <= y_q - x_shift;
          angle_q <= angle_q + atan;
        end else begin
          x_q     <= x_q - y_shift;
          y_q     <= y_q + x_shift;
          angle_q <= angle_q - atan;
        end
        step_q <= step_q + 1'b1;
        if (step_q == StepW'(Iterations - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o  = busy_q;
  assign done_o  = done_q;
  assign angle_o = angle_q;
  assign mag_o   = x_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q)
  else $error("cbd_cordic: start while busy");

  iterations_fit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> int'(step_q) < Iterations)
  else $error("cbd_cordic: step counter past the last iteration");

  if (Iterations > 16 || InW >= WorkW) begin : g_shape_error
    $error("cbd_cordic: at most 16 iterations and headroom above the input width");
  end
`endif

endmodule
