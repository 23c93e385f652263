function automatic real hz_distance(real a, real b);
  return a > b ? a - b : b - a;
endfunction

// Thirty-two overlapping 4,800-baud bursts at the nominal spacing, starting within the given
// number of frames: every one is demodulated without overrun and catches up within 40 ms. With
// fast_learning the noise before the first burst comes at the scanner rate. The power flow reads
// that noise at the nominal spacing from the run with six frames, so that run keeps it.
task automatic test_capacity(string seed_name, int unsigned spread_frames, bit fast_learning = 1'b0);
  localparam int Bursts = 32;
  localparam int Payload = 256;
  localparam real LowHz = -14000.0;
  localparam real HighHz = 14000.0;
  localparam real MinSpacingHz = 900.0;
  localparam real SegmentLowHz = -14500.0;
  localparam real SegmentHz = 7250.0;
  localparam longint FirstStart = 3000;
  int mode[4] = '{0, 1, 2, 0};
  real grid = (HighHz - LowHz) / (Bursts - 1);
  real frequency[Bursts];
  int slot[Bursts];
  int burst[Bursts];
  int record_count[Bursts];
  logic [31:0] value;

  set_spacing(fast_learning ? ScannerSpacing : NominalSpacing);
  begin_test(seed_name, 40.0, 16_000 * longint'(NominalSpacing) + 8_000_000);
  for (int n = 0; n < 4; n++) begin
    set_segment(n, SegmentLowHz + SegmentHz * n, SegmentLowHz + SegmentHz * (n + 1) - 1.0, mode[n],
                4800, Payload);
  end
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  // Carriers on a grid across the band, moved by less than the slack over 900 Hz
  for (int k = 0; k < Bursts; k++) begin
    frequency[k] = LowHz + grid * k +
        random_real(-(grid - MinSpacingHz) / 2, (grid - MinSpacingHz) / 2);
    slot[k] = k;
  end
  for (int k = Bursts - 1; k > 0; k--) begin
    int other = test_random.range(k);
    int swap = slot[k];
    slot[k] = slot[other];
    slot[other] = swap;
  end

  // Starts in random order
  for (int k = 0; k < Bursts; k++) begin
    real f = frequency[slot[k]];
    int  segment = int'($floor((f - SegmentLowHz) / SegmentHz));
    burst[slot[k]] = add_burst(
        mode[segment],
        4800,
        FirstStart + longint'(test_random.range(
            32'(spread_frames * FrameStep)
        )),
        f,
        Payload,
        10.0,
        random_real(
            0.0, 16.0
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    );
  end
  wait_samples(FirstStart);
  set_spacing(NominalSpacing);
  wait_samples(latest_burst_end() + 1500);
  quiesce();

  // One record per carrier, by the nearest frequency
  foreach (record_count[k]) record_count[k] = 0;
  foreach (dut_records[r]) begin
    real record_hz = hz_of_word(dut_records[r].frequency());
    int  nearest = 0;
    for (int k = 1; k < Bursts; k++) begin
      if (hz_distance(frequency[k], record_hz) < hz_distance(frequency[nearest], record_hz))
        nearest = k;
    end
    if (hz_distance(frequency[nearest], record_hz) > MinSpacingHz / 2)
      tb_error($sformatf(
               "record %0d is %.0f Hz from the nearest carrier: %s",
               r,
               record_hz - frequency[nearest],
               dut_records[r].describe()
               ));
    else record_count[nearest]++;
    if (dut_records[r].status() == RecordOverrun)
      tb_error($sformatf("record %0d overran: %s", r, dut_records[r].describe()));

    // An OK record ends more than 3,072 samples after its allocation, so its context must have
    // reached the live edge and reported a catch-up above zero
    if (dut_records[r].status() == RecordOk && dut_records[r].catchup() == 0)
      tb_error($sformatf("record %0d never reached the live edge: %s", r, dut_records[r].describe()
               ));
  end
  for (int k = 0; k < Bursts; k++) begin
    if (record_count[k] != 1)
      tb_error(
          $sformatf(
          "carrier at %.0f Hz (burst %0d) has %0d records", frequency[k], burst[k], record_count[k]
          ));
  end

  reg_read(RegCntDrop, value);
  if (value != 0) tb_error($sformatf("CNT_DROP is %0d, expected 0", value));
  reg_read(RegCntRecOvr, value);
  if (value != 0) tb_error($sformatf("CNT_REC_OVR is %0d, expected 0", value));
  if (records_matched != Bursts)
    tb_error($sformatf("%0d records matched with the model, expected %0d", records_matched, Bursts
             ));
  tb_info($sformatf(
          "%0d OK, %0d LOST, %0d NO_UW records, worst catch-up %0d samples",
          count_status(
              RecordOk
          ),
          count_status(
              RecordLost
          ),
          count_status(
              RecordNoUw
          ),
          worst_catchup
          ));
endtask
