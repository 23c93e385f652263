// Thirty-two short 4,800-baud bursts 900 Hz apart whose first symbols lie within two frames

task automatic test_capacity_two_frames(string seed_name);
  localparam int Bursts = 32;
  localparam real FirstHz = -13842.4;
  localparam real StepHz = 900.0;
  localparam real SegmentLowHz = -15300.0;
  localparam real SegmentHz = 7650.0;
  localparam real FirstSymbolLow = 650.0;  // centre of the first symbol, in samples
  localparam real FirstSymbolHigh = 906.0;
  localparam real EbN0 = 15.0;
  localparam int unsigned BusyContexts = 4;  // the spacing widens once more are busy
  localparam int unsigned LoadedSpacing = 416;
  localparam logic [31:0] ScanCfg = 32'h0404_3050;  // learning period of 4 frames
  int mode[4] = '{0, 1, 2, 0};
  int payload[4];
  real frequency[Bursts];
  int burst[Bursts];
  int record_count[Bursts];
  int context_records[32];
  int token_context[32];
  logic [31:0] busy;
  logic [31:0] status;
  logic [31:0] detections;
  logic [31:0] drops;
  logic [31:0] expired;
  longint widened_at = -1;

  // 40 LSB rms per component is a complex rms of 40 sqrt(2)
  set_spacing(ScannerSpacing);
  begin_test(seed_name, 40.0 * $sqrt(2.0), 8_000 * longint'(LoadedSpacing) + 12_000_000);
  reg_write(RegScanCfg, ScanCfg);
  reg_write(RegGuard, 32'h0);
  reg_write(RegIrqMask, 32'hF);
  payload = '{4, 2, 3, 1 + int'(test_random.range(3))};
  for (int n = 0; n < 4; n++)
    set_segment(n, SegmentLowHz + SegmentHz * n, SegmentLowHz + SegmentHz * (n + 1), mode[n], 4800,
                payload[n]);
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  tb_info($sformatf("payloads %0d, %0d, %0d and %0d data symbols", payload[0], payload[1],
                    payload[2], payload[3]));

  // Carrier i at -13,842.4 + 900 i Hz in the mode of its segment, first symbol centred at a drawn
  // point: the start sample is its whole part and the timing offset its fraction
  for (int k = 0; k < Bursts; k++) begin
    real centre = random_real(FirstSymbolLow, FirstSymbolHigh);
    longint start = longint'($floor(centre));
    int segment = int'($floor((FirstHz + StepHz * k - SegmentLowHz) / SegmentHz));
    frequency[k] = FirstHz + StepHz * k;
    burst[k] = add_burst(mode[segment], 4800, start, frequency[k], payload[segment], EbN0,
                         centre - real'(start), 0.0, 0.0, random_real(0.0, 360.0));
  end

  // A sample every 64 cycles until more than four contexts are busy, then every 416
  source_on = 1'b1;
  while (widened_at < 0 && sample_count < latest_burst_end()) begin
    wait_samples(sample_count + 16);
    reg_read(RegBusy, busy);
    if ($countones(busy) > BusyContexts) begin
      set_spacing(LoadedSpacing);
      widened_at = sample_count;
      tb_info($sformatf("%0d contexts busy at sample %0d: %0d cycles per sample from here",
                        $countones(busy), sample_count, LoadedSpacing));
    end
  end
  if (widened_at < 0) tb_error("never more than four contexts busy");
  wait_samples(latest_burst_end() + 1500);

  // BUSY drops a released context only at the next frame marker, so the stream runs on until the
  // pipeline is idle and then for two more frames
  reg_read(RegStatus, status);
  while (!status[0] && sample_count < latest_burst_end() + 20_000) begin
    wait_samples(sample_count + FrameStep);
    reg_read(RegStatus, status);
  end
  if (!status[0]) tb_error($sformatf("pipeline still busy at sample %0d", sample_count));
  wait_samples(sample_count + 2 * FrameStep);
  quiesce();

  // One record per carrier, by the nearest frequency
  foreach (record_count[k]) record_count[k] = 0;
  foreach (context_records[c]) context_records[c] = 0;
  foreach (dut_records[r]) begin
    real record_hz = hz_of_word(dut_records[r].frequency());
    int  nearest = int'($floor((record_hz - FirstHz) / StepHz + 0.5));
    if (nearest < 0) nearest = 0;
    if (nearest >= Bursts) nearest = Bursts - 1;
    context_records[dut_records[r].ctx()]++;
    if (hz_distance(frequency[nearest], record_hz) > StepHz / 2)
      tb_error($sformatf("record %0d is %.0f Hz from the nearest carrier: %s", r,
                         record_hz - frequency[nearest], dut_records[r].describe()));
    else record_count[nearest]++;
    if (dut_records[r].status() == RecordOverrun)
      tb_error($sformatf("record %0d overran: %s", r, dut_records[r].describe()));
  end
  for (int k = 0; k < Bursts; k++) begin
    if (record_count[k] != 1)
      tb_error($sformatf("carrier at %.1f Hz (burst %0d, first symbol at sample %.1f) has %0d records",
                         frequency[k], burst[k],
                         cbd_chan_burst_sym_pos(chan, burst[k], 0) - real'(chan_offset),
                         record_count[k]));
  end

  // Every burst owned a context of its own: all 32 are allocated before the first release
  for (int c = 0; c < 32; c++) begin
    if (context_records[c] > 1)
      tb_error($sformatf("context %0d has %0d records", c, context_records[c]));
  end
  foreach (token_context[c]) token_context[c] = 0;
  for (int t = 0; t < cbd_model_token_count(); t++) begin
    int c = int'(cbd_model_token(t, TokenCtx));
    token_context[c]++;
    tb_info($sformatf("model allocation %0d: context %0d in frame %0d at %.1f Hz", t, c,
                      cbd_model_token(t, TokenFrame),
                      hz_of_word(32'(cbd_model_token(t, TokenFreq)))));
  end
  foreach (token_context[c]) begin
    if (token_context[c] > 1)
      tb_error($sformatf("the model allocated context %0d %0d times", c, token_context[c]));
  end

  reg_read(RegCntDetect, detections);
  reg_read(RegCntDrop, drops);
  reg_read(RegCntExpired, expired);
  tb_info($sformatf("CNT_DETECT %0d, CNT_DROP %0d, CNT_EXPIRED %0d, %0d records, %0d model allocations",
                    detections, drops, expired, dut_records.size(), cbd_model_token_count()));
  if (detections != Bursts) tb_error($sformatf("CNT_DETECT is %0d, expected %0d", detections, Bursts));
  if (drops != 0) tb_error($sformatf("CNT_DROP is %0d, expected 0", drops));
  if (detections != dut_records.size() + drops)
    tb_error($sformatf("CNT_DETECT %0d is not records %0d + CNT_DROP %0d", detections,
                       dut_records.size(), drops));
  if (dut_records.size() != Bursts)
    tb_error($sformatf("%0d records, expected %0d", dut_records.size(), Bursts));
  if (records_matched != Bursts)
    tb_error($sformatf("%0d records matched with the model, expected %0d", records_matched, Bursts));
  tb_info($sformatf("%0d OK, %0d LOST, %0d NO_UW records, worst catch-up %0d samples",
                    count_status(RecordOk), count_status(RecordLost), count_status(RecordNoUw),
                    worst_catchup));
endtask
