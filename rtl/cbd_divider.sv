// Sequential restoring divider with one quotient bit per cycle and a saturating quotient.

module cbd_divider #(
    parameter int unsigned DividendW = 32,
    parameter int unsigned DivisorW  = 24,
    parameter int unsigned QuotientW = 24
) (
    input  logic                 clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                 rst_ni,      // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    input  logic                 start_i,
    input  logic [DividendW-1:0] dividend_i,
    input  logic [ DivisorW-1:0] divisor_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic [QuotientW-1:0] quotient_o
);

  // The dividend bits above the quotient bits must stay below the divisor, otherwise the
  // quotient does not fit and saturates
  localparam int unsigned HighW = DividendW - QuotientW;
  localparam int unsigned StepW = $clog2(QuotientW + 1);

  logic [    HighW-1:0] dividend_high;
  logic                 overflow;

  logic                 busy_q;
  logic                 done_q;
  logic                 saturate_q;
  logic [    StepW-1:0] steps_q;
  logic [ DivisorW-1:0] divisor_q;
  logic [ DivisorW-1:0] remainder_q;
  logic [QuotientW-1:0] shift_q;  // dividend bits still to enter, quotient bits behind them

  logic [   DivisorW:0] partial;
  logic [   DivisorW:0] trial;
  logic                 fits;

  if (QuotientW < 2 || HighW < 1 || HighW > DivisorW) begin : g_width_error
    $error("cbd_divider: widths need 2 <= QuotientW < DividendW <= QuotientW + DivisorW");
  end

  // OVERFLOW CHECK

  assign dividend_high = dividend_i[DividendW-1:QuotientW];
  assign overflow = DivisorW'(dividend_high) >= divisor_i;

  // RESTORING STEP

  assign partial = {remainder_q, shift_q[QuotientW-1]};
  assign trial = partial - {1'b0, divisor_q};
  assign fits = !trial[DivisorW];  // no borrow, because the partial remainder is below twice the divisor

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      steps_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q  <= 1'b1;
        steps_q <= StepW'(QuotientW);
      end else if (busy_q) begin
        steps_q <= steps_q - 1'b1;
        if (steps_q == StepW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      divisor_q   <= divisor_i;
      saturate_q  <= overflow;
      // On overflow the remainder is a don't-care, and zero keeps it in range
      remainder_q <= overflow ? '0 : DivisorW'(dividend_high);
      shift_q     <= dividend_i[QuotientW-1:0];
    end else if (busy_q) begin
      remainder_q <= fits ? trial[DivisorW-1:0] : partial[DivisorW-1:0];
      shift_q     <= {shift_q[QuotientW-2:0], fits};
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = saturate_q ? '1 : shift_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q)
  else $error("cbd_divider: start while busy");

  start_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(start_i))
  else $error("cbd_divider: start_i is unknown");

  operands_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !$isunknown(
      {dividend_i, divisor_i}
  ))
  else $error("cbd_divider: operands unknown at start");

  remainder_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   busy_q && !saturate_q |-> remainder_q < divisor_q)
  else $error("cbd_divider: remainder not below the divisor");

  done_after_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> $past(busy_q) && !busy_q)
  else $error("cbd_divider: done without a division");
`endif

endmodule
