// Noise, CW tones and several bursts at an uneven sample spacing: detections and allocations
// follow the model
task automatic test_noise(string seed_name);
  int mode[4] = '{0, 1, 2, 1};
  int rate[4] = '{2400, 4800, 4800, 2400};
  real low[4] = '{-30000.0, -14000.0, 0.0, 14000.0};
  logic [31:0] detections;

  set_spacing(ScannerSpacing, 40);
  begin_test(seed_name, 150.0, 40_000 * (longint'(ScannerSpacing) + 20) * 2 + 12_000_000);
  for (int n = 0; n < 4; n++) set_segment(n, low[n], low[n] + 13000.0, mode[n], rate[n], 200);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  // A CW tone in band for 90 frames, and one out of band for the whole run
  void'(cbd_chan_add_cw(chan, random_real(-27000.0, -20000.0), 60.0, 6000, 6000 + 90 * 128));
  void'(cbd_chan_add_cw(chan, 35000.0, 80.0, 0, -1));
  for (int k = 0; k < 6; k++) begin
    int  n = k % 4;
    real sps = real'(SampleRate) / real'(rate[n]);
    void'(add_burst(
        mode[n],
        rate[n],
        3000 + 2500 * k,
        random_real(
            low[n] + 1500.0, low[n] + 11500.0
        ),
        200,
        random_real(
            8.0, 14.0
        ),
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
    ));
  end

  // No context is busy before the first burst, so only the scanner and the allocator may open
  wait_samples(256);
  clear_domain_counts();
  wait_samples(2900);
  check_domains_idle("before the first burst");

  wait_samples(latest_burst_end() + 3000);
  quiesce();

  reg_read(RegCntDetect, detections);
  if (detections < 6) tb_error($sformatf("CNT_DETECT is %0d with six bursts sent", detections));
endtask
