// A 2,048-symbol burst with seven pilot blocks is detected once
task automatic test_long_burst(string seed_name);
  int burst;
  logic [31:0] detections;

  begin_test(seed_name, 100.0, 45_000 * ScannerSpacing * 2 + 8_000_000);
  truth_check_on = 1'b1;
  set_segment(0, -14000.0, 14000.0, 0, 4800, 2048);
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  burst = add_burst(
      0,
      4800,
      3000,
      random_real(
          -10000.0, 10000.0
      ),
      2048,
      25.0,
      random_real(
          0.0, 16.0
      ),
      random_real(
          -20.0, 20.0
      ),
      random_real(
          -100.0, 100.0
      ),
      random_real(
          0.0, 360.0)
  );
  wait_samples(latest_burst_end() + 2000);
  quiesce();

  reg_read(RegCntDetect, detections);
  if (detections != 1) tb_error($sformatf("CNT_DETECT is %0d, expected 1", detections));
  if (dut_records.size() != 1 || records_of_burst(burst, RecordOk) != 1)
    tb_error($sformatf(
             "%0d records, %0d OK for the burst, expected exactly one",
             dut_records.size(),
             records_of_burst(
                 burst, RecordOk
             )
             ));
endtask
