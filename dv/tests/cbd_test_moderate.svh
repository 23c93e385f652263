// Moderate Eb/N0, random offsets within +-14 kHz, ramp, timing, rate offset and phase
task automatic test_moderate(string seed_name);
  int  mode [4] = '{0, 1, 2, 0};
  int  rate [4] = '{4800, 2400, 4800, 2400};
  real low  [4] = '{-14000.0, -7000.0, 0.0, 7000.0};
  int  order[4] = '{0, 1, 2, 3};
  int  burst[4];

  begin_test(seed_name, 100.0, 40_000 * ScannerSpacing * 2 + 8_000_000);

  // Shuffled modes and rates over four 7 kHz segments
  for (int n = 3; n > 0; n--) begin
    int other = test_random.range(n);
    int swap_mode = mode[n];
    int swap_rate = rate[n];
    int swap_order = order[n];
    mode[n] = mode[other];
    rate[n] = rate[other];
    mode[other] = swap_mode;
    rate[other] = swap_rate;
    order[n] = order[other];
    order[other] = swap_order;
  end
  for (int n = 0; n < 4; n++) set_segment(n, low[n], low[n] + 6999.0, mode[n], rate[n], 300);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  for (int k = 0; k < 4; k++) begin
    int  n = order[k];
    real sps = real'(SampleRate) / real'(rate[n]);
    burst[k] = add_burst(
        BuildQpsk ? mode[n] : 0,
        rate[n],
        3000 + 3500 * k,
        random_real(
            low[n] + 1200.0, low[n] + 5800.0
        ),
        300,
        8.0,
        random_real(
            0.0, sps
        ),
        random_real(
            -30.0, 30.0
        ),
        random_real(
            -100.0, 100.0
        ),
        random_real(
            0.0, 360.0)
    );
  end
  wait_samples(latest_burst_end() + 2500);
  quiesce();

  for (int k = 0; k < 4; k++) begin
    tb_info($sformatf(
            "burst %0d: %0d OK records, %0d records in all",
            burst[k],
            records_of_burst(
                burst[k], RecordOk
            ),
            records_of_burst(
                burst[k]
            )
            ));
  end
  if (records_matched < 4)
    tb_error($sformatf("%0d records matched, expected one per burst at least", records_matched));
endtask
