// Bursts at the nominal sample spacing, where catch-up is held to 40 ms
task automatic test_nominal(string seed_name);
  localparam longint FirstStart = 3000;

  set_spacing(ScannerSpacing);
  begin_test(seed_name, 100.0, 14_000 * NominalSpacing * 2 + 8_000_000);
  truth_check_on = 1'b1;
  set_segment(0, -14000.0, -2000.0, 0, 2400, 64);
  set_segment(1, 2000.0, 14000.0, 1, 4800, 64);
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  void'(add_burst(
      0,
      2400,
      FirstStart,
      random_real(
          -9000.0, -7000.0
      ),
      64,
      25.0,
      random_real(
          0.0, 32.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  ));
  void'(add_burst(
      1,
      4800,
      3300,
      random_real(
          7000.0, 9000.0
      ),
      64,
      25.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  ));

  // The scanner learns its floor at its own rate, and every burst sample comes at the nominal one
  wait_samples(FirstStart);
  set_spacing(NominalSpacing);
  wait_samples(latest_burst_end() + 1500);
  quiesce();
  if (count_status(RecordOk) != 2)
    tb_error($sformatf("%0d OK records, expected 2", count_status(RecordOk)));
endtask
