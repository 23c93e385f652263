// Short bursts whose records leave under random back-pressure and one long stall
task automatic test_backpressure(string seed_name);
  int mode[4] = '{0, 1, 2, 0};
  int rate[4] = '{4800, 4800, 4800, 2400};
  int payload[4] = '{64, 100, 128, 64};
  real low[4] = '{-14000.0, -6000.0, 1000.0, 8000.0};
  int burst[8];
  longint unsigned stall_start;

  begin_test(seed_name, 100.0, 30_000 * ScannerSpacing * 2 + 12_000_000);
  truth_check_on = 1'b1;
  sink_ready_permille = 300;
  for (int n = 0; n < 4; n++) set_segment(n, low[n], low[n] + 6000.0, mode[n], rate[n], payload[n]);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  // Bursts of one segment never overlap in time
  for (int k = 0; k < 8; k++) begin
    int  n = k % 4;
    real sps = real'(SampleRate) / real'(rate[n]);
    burst[k] = add_burst(
        mode[n],
        rate[n],
        3000 + 1500 * n + (k >= 4 ? 10000 : 0),
        low[n] + (k >= 4 ? 4500.0 : 1500.0) + random_real(
            -300.0, 300.0
        ),
        payload[n],
        25.0,
        random_real(
            0.0, sps
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    );
  end

  // The sink stops for a while once the first record starts, so later finishes queue up
  source_on = 1'b1;
  while (current == null) @(negedge clk);
  stall_start = cycle;
  sink_stall  = 1'b1;
  wait_cycles(150_000);
  sink_stall = 1'b0;
  tb_info($sformatf("sink stalled for %0d cycles", cycle - stall_start));

  wait_samples(latest_burst_end() + 2500);
  quiesce();

  for (int k = 0; k < 8; k++) begin
    if (records_of_burst(burst[k], RecordOk) != 1)
      tb_error(
          $sformatf(
          "burst %0d has %0d OK records, expected 1", burst[k], records_of_burst(burst[k], RecordOk)
          ));
  end
endtask
