// Self-checking testbench for the restoring divider in the two shapes the design uses.

module tb_cbd_divider;

  timeunit 1ns; timeprecision 1ps;

  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned RandomDivisions = 20000;
  localparam int unsigned WatchdogCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = !clk;

  // Interpolation in the scanner: floor(|N| * 256 / D) with |N| at most D / 2
  localparam int unsigned ScanDividendW = 42;
  localparam int unsigned ScanDivisorW = 36;
  localparam int unsigned ScanQuotientW = 9;

  // Gain in the back stage: floor(3536390726 / A), saturating in 24 bits, A from the CORDIC
  localparam int unsigned GainDividendW = 32;
  localparam int unsigned GainDivisorW = 27;
  localparam int unsigned GainQuotientW = 24;
  localparam longint unsigned GainNumerator = 64'd3536390726;

  logic                     scan_start;
  logic [ScanDividendW-1:0] scan_dividend;
  logic [ ScanDivisorW-1:0] scan_divisor;
  logic                     scan_busy;
  logic                     scan_done;
  logic [ScanQuotientW-1:0] scan_quotient;

  logic                     gain_start;
  logic [GainDividendW-1:0] gain_dividend;
  logic [ GainDivisorW-1:0] gain_divisor;
  logic                     gain_busy;
  logic                     gain_done;
  logic [GainQuotientW-1:0] gain_quotient;

  cbd_divider #(
      .DividendW(ScanDividendW),
      .DivisorW (ScanDivisorW),
      .QuotientW(ScanQuotientW)
  ) u_scan (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (scan_start),
      .dividend_i(scan_dividend),
      .divisor_i (scan_divisor),
      .busy_o    (scan_busy),
      .done_o    (scan_done),
      .quotient_o(scan_quotient)
  );

  cbd_divider #(
      .DividendW(GainDividendW),
      .DivisorW (GainDivisorW),
      .QuotientW(GainQuotientW)
  ) u_gain (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (gain_start),
      .dividend_i(gain_dividend),
      .divisor_i (gain_divisor),
      .busy_o    (gain_busy),
      .done_o    (gain_done),
      .quotient_o(gain_quotient)
  );

  int errors = 0;
  longint checked = 0;

  // Saturating reference quotient, a zero divisor counting as an overflow
  function automatic longint unsigned reference(longint unsigned dividend, longint unsigned divisor,
                                                int quotient_width);
    longint unsigned limit;
    limit = (longint'(1) << quotient_width) - 1;
    if (divisor == 0) return limit;
    return (dividend / divisor > limit) ? limit : dividend / divisor;
  endfunction

  // One division with a random gap before it. Busy must rise at once and stay up for exactly
  // one cycle per quotient bit, and the quotient must hold after done.
  task automatic run_scan(longint unsigned dividend, longint unsigned divisor);
    longint unsigned expected;
    int cycles;
    expected = reference(dividend, divisor, ScanQuotientW);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    scan_start = 1'b1;
    scan_dividend = ScanDividendW'(dividend);
    scan_divisor = ScanDivisorW'(divisor);
    @(negedge clk);
    scan_start = 1'b0;
    scan_dividend = 'x;
    scan_divisor = 'x;
    cycles = 0;
    while (!scan_done) begin
      if (!scan_busy) begin
        errors++;
        $error("tb_cbd_divider: scanner divider idle before done");
        break;
      end
      cycles++;
      @(negedge clk);
    end
    if (cycles != ScanQuotientW) begin
      errors++;
      $error("tb_cbd_divider: scanner division took %0d cycles", cycles);
    end
    if (scan_quotient !== ScanQuotientW'(expected)) begin
      errors++;
      $error("tb_cbd_divider: %0d / %0d gave %0d, expected %0d", dividend, divisor, scan_quotient,
             expected);
    end
    @(negedge clk);
    if (scan_quotient !== ScanQuotientW'(expected)) begin
      errors++;
      $error("tb_cbd_divider: scanner quotient not held after done");
    end
    checked++;
  endtask

  task automatic run_gain(longint unsigned divisor);
    longint unsigned expected;
    expected = reference(GainNumerator, divisor, GainQuotientW);
    gain_start = 1'b1;
    gain_dividend = GainDividendW'(GainNumerator);
    gain_divisor = GainDivisorW'(divisor);
    @(negedge clk);
    gain_start = 1'b0;
    while (!gain_done) @(negedge clk);
    if (gain_quotient !== GainQuotientW'(expected)) begin
      errors++;
      $error("tb_cbd_divider: 3536390726 / %0d gave %0d, expected %0d", divisor, gain_quotient,
             expected);
    end
    checked++;
  endtask

  initial begin
    longint unsigned d;
    longint unsigned n;
    scan_start = 1'b0;
    gain_start = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);

    // Interpolation corners: zero slope, half the curvature, smallest and largest divisors
    run_scan(0, 1);
    run_scan(256 * 1, 2);
    run_scan(256 * 5, 10);
    run_scan(256 * 3, 7);
    run_scan(256 * ((longint'(1) << 34) - 1), (longint'(1) << 36) - 4);
    run_scan(256 * ((longint'(1) << 33) - 1), (longint'(1) << 34) - 2);
    run_scan(256 * 17, 35);

    // Random interpolation operands inside the rule |N| <= D / 2, and some past it that saturate
    for (int r = 0; r < RandomDivisions; r++) begin
      int bits;
      bits = $urandom_range(1, 36);
      d = ({$urandom, $urandom} & ((longint'(1) << bits) - 1)) | 1;
      if (r % 8 == 7) begin
        n = {$urandom, $urandom} & ((longint'(1) << 34) - 1);
      end else begin
        // |N| is a difference of two 34-bit sums
        n = ({$urandom, $urandom} % (d / 2 + 1)) & ((longint'(1) << 34) - 1);
      end
      run_scan(n * 256, d);
    end

    // Gain: saturating small amplitudes, the overflow edge, zero, and large ones
    run_gain(0);
    run_gain(1);
    run_gain(210);
    run_gain(211);
    run_gain(212);
    run_gain((1 << 24) - 1);
    run_gain((1 << 27) - 1);
    run_gain(4096 * 16468 / 10000);
    for (int a = 1; a < 2000; a++) run_gain(a);
    for (int r = 0; r < 4000; r++) run_gain($urandom_range(1, (1 << GainDivisorW) - 1));

    $display("tb_cbd_divider: %0d divisions checked, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "tb_cbd_divider: failed");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_cbd_divider: watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
