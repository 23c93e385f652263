// Two BPSK bursts, each 900 Hz from a QPSK or OQPSK burst of twice its carrier power, with the
// stronger neighbour below the first and above the second

task automatic test_shoulder_neighbour(string seed_name);
  localparam int Bursts = 4;
  localparam real BinHz = 300.0;
  localparam real NeighbourHz = 900.0;
  localparam real CentreOffset = 0.12;  // bins off the BPSK bin centre, towards the neighbour
  localparam real EbN0 = 15.0;
  localparam longint Start = 3000;
  localparam int Payload = 64;
  localparam real BandEdgeHz = 14400.0;
  localparam real InnerEdgeHz = 4800.0;
  // Burst order: BPSK and its QPSK neighbour at 2,400 baud, BPSK and its OQPSK neighbour at 4,800
  int mode[Bursts] = '{0, 1, 0, 2};
  int rate[Bursts] = '{2400, 2400, 4800, 4800};
  int segment[Bursts] = '{1, 0, 2, 3};
  real phase[Bursts] = '{30.0, 200.0, 110.0, 300.0};
  string role[Bursts] = '{"BPSK, neighbour below", "QPSK", "BPSK, neighbour above", "OQPSK"};
  real frequency[Bursts];
  int burst[Bursts];
  int record_count[Bursts];
  logic [31:0] status;
  logic [31:0] detections;
  logic [31:0] drops;
  logic [31:0] expired;

  // BPSK carriers at bins -30 and +30, each moved towards its neighbour
  frequency[0] = -30.0 * BinHz - CentreOffset * BinHz;
  frequency[1] = frequency[0] - NeighbourHz;
  frequency[2] = 30.0 * BinHz + CentreOffset * BinHz;
  frequency[3] = frequency[2] + NeighbourHz;

  // 40 LSB rms per component is a complex rms of 40 sqrt(2)
  set_spacing(ScannerSpacing);
  begin_test(seed_name, 40.0 * $sqrt(2.0), 20_000 * longint'(ScannerSpacing) + 4_000_000);

  // Segment edges lie midway between the carriers of a pair
  set_segment(0, -BandEdgeHz, frequency[0] - NeighbourHz / 2, mode[1], rate[1], Payload);
  set_segment(1, frequency[0] - NeighbourHz / 2, -InnerEdgeHz, mode[0], rate[0], Payload);
  set_segment(2, InnerEdgeHz, frequency[2] + NeighbourHz / 2, mode[2], rate[2], Payload);
  set_segment(3, frequency[2] + NeighbourHz / 2, BandEdgeHz, mode[3], rate[3], Payload);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  // The bursts of a pair start together, so the neighbour is on through the BPSK preamble
  for (int k = 0; k < Bursts; k++)
    burst[k] = add_burst(mode[k], rate[k], Start, frequency[k], Payload, EbN0, 0.0, 0.0, 0.0,
                         phase[k]);

  // BUSY drops a released context only at the next frame marker, so the stream runs on until the
  // pipeline is idle and then for two more frames
  wait_samples(latest_burst_end() + 1500);
  reg_read(RegStatus, status);
  while (!status[0] && sample_count < latest_burst_end() + 20_000) begin
    wait_samples(sample_count + FrameStep);
    reg_read(RegStatus, status);
  end
  if (!status[0]) tb_error($sformatf("pipeline still busy at sample %0d", sample_count));
  wait_samples(sample_count + 2 * FrameStep);
  quiesce();

  // One record per burst, by the nearest frequency
  foreach (record_count[k]) record_count[k] = 0;
  foreach (dut_records[r]) begin
    real record_hz = hz_of_word(dut_records[r].frequency());
    int  nearest = 0;
    for (int k = 1; k < Bursts; k++)
      if (hz_distance(frequency[k], record_hz) < hz_distance(frequency[nearest], record_hz))
        nearest = k;
    if (hz_distance(frequency[nearest], record_hz) > NeighbourHz / 2) begin
      tb_error($sformatf("record %0d is %.0f Hz from the nearest carrier: %s", r,
                         record_hz - frequency[nearest], dut_records[r].describe()));
      continue;
    end
    record_count[nearest]++;
    if (dut_records[r].mode() != mode[nearest] ||
        dut_records[r].rate() != 32'(rate[nearest] == 4800) ||
        dut_records[r].segment() != segment[nearest])
      tb_error($sformatf("record %0d of the carrier at %.1f Hz has the wrong segment settings: %s",
                         r, frequency[nearest], dut_records[r].describe()));
    if (dut_records[r].status() == RecordOverrun)
      tb_error($sformatf("record %0d overran: %s", r, dut_records[r].describe()));
  end
  for (int k = 0; k < Bursts; k++) begin
    if (record_count[k] != 1)
      tb_error($sformatf("carrier at %.1f Hz (burst %0d, %s, %0d baud) has %0d records",
                         frequency[k], burst[k], role[k], rate[k], record_count[k]));
  end

  for (int t = 0; t < cbd_model_token_count(); t++)
    tb_info($sformatf("model allocation %0d: context %0d in frame %0d at %.1f Hz", t,
                      cbd_model_token(t, TokenCtx), cbd_model_token(t, TokenFrame),
                      hz_of_word(32'(cbd_model_token(t, TokenFreq)))));

  reg_read(RegCntDetect, detections);
  reg_read(RegCntDrop, drops);
  reg_read(RegCntExpired, expired);
  tb_info($sformatf(
          "CNT_DETECT %0d, CNT_DROP %0d, CNT_EXPIRED %0d, %0d records, %0d model allocations",
          detections, drops, expired, dut_records.size(), cbd_model_token_count()));
  if (detections != Bursts)
    tb_error($sformatf("CNT_DETECT is %0d, expected %0d", detections, Bursts));
  if (drops != 0) tb_error($sformatf("CNT_DROP is %0d, expected 0", drops));
  if (detections != dut_records.size() + drops)
    tb_error($sformatf("CNT_DETECT %0d is not records %0d + CNT_DROP %0d", detections,
                       dut_records.size(), drops));
  if (dut_records.size() != Bursts)
    tb_error($sformatf("%0d records, expected %0d", dut_records.size(), Bursts));
  if (records_matched != dut_records.size())
    tb_error($sformatf("%0d of %0d records matched with the model", records_matched,
                       dut_records.size()));
endtask
