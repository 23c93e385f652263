// OQPSK at high SNR with fixed symbol timing offsets at both rates
task automatic test_oqpsk_timing(string seed_name);
  int rate[4] = '{4800, 4800, 2400, 2400};
  real timing[4] = '{11.67, 3.0, 8.0, 4.0};
  real frequency[4] = '{-25000.0, -8000.0, 8000.0, 25000.0};
  int burst[4];

  begin_test(seed_name, 100.0, 24_000 * ScannerSpacing * 2 + 8_000_000);
  truth_check_on = 1'b1;
  for (int n = 0; n < 4; n++) begin
    set_segment(n, frequency[n] - 4000.0, frequency[n] + 4000.0, 2, rate[n], 128);
  end
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  for (int n = 0; n < 4; n++) begin
    burst[n] = add_burst(2, rate[n], n < 2 ? 6000 : 6016, frequency[n], 128, 25.0, timing[n], 0.0,
                         0.0, 72.7);
  end
  wait_samples(latest_burst_end() + 2000);
  quiesce();

  for (int n = 0; n < 4; n++) begin
    if (records_of_burst(burst[n], RecordOk) != 1)
      tb_error($sformatf(
               "OQPSK burst %0d at %0d baud, timing %.2f: %0d OK records, expected 1",
               burst[n],
               rate[n],
               timing[n],
               records_of_burst(
                   burst[n], RecordOk
               )
               ));
  end
endtask
