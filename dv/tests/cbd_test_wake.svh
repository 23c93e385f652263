// A short burst whose record ends as the next burst is allocated: the init token meets the
// scheduler in the cycle after the last busy context is released
task automatic test_wake(string seed_name);
  begin_test(seed_name, 100.0, 16_000 * ScannerSpacing * 2 + 8_000_000);
  set_segment(0, -14000.0, 14000.0, 0, 4800, 64);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  // The second burst starts after the first has ended, so its allocation comes while the first
  // record waits on its last word
  void'(add_burst(
      0,
      4800,
      3000,
      random_real(
          -9000.0, -7000.0
      ),
      64,
      20.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  ));
  void'(add_burst(
      0,
      4800,
      7400,
      random_real(
          7000.0, 9000.0
      ),
      64,
      20.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  ));
  sink_hold_last = 1'b1;
  while (wakes == 0 && sample_count < 12_000) wait_samples(sample_count + 1);
  sink_hold_last = 1'b0;
  wait_samples(latest_burst_end() + 1500);
  quiesce();
  if (wakes == 0) tb_error("no init token came in the cycle after the last release");
  if (dut_records.size() != 2) tb_error($sformatf("%0d records, expected 2", dut_records.size()));
endtask
