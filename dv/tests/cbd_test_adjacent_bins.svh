// Two carriers one bin apart, then two carriers two bins apart, each pair starting in the same
// 128-sample hop of the scanner
task automatic test_adjacent_bins(string seed_name);
  localparam int Payload = 128;
  real spacing[2] = '{300.0, 600.0};
  logic [31:0] opening[Counters+4];
  logic [31:0] closing[Counters+4];

  begin_test(seed_name, 100.0, 60_000 * ScannerSpacing * 2 + 12_000_000);
  set_segment(0, -14000.0, 14000.0, 0, 4800, Payload);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  for (int pair = 0; pair < 2; pair++) begin
    longint hop = (cbd_chan_index(chan) - chan_offset) / FrameStep + 24;
    real low = random_real(-9000.0, 9000.0);
    int first_record = dut_records.size();
    int burst[2];
    int detections;
    int drops;
    int records;

    read_timed(opening);
    for (int k = 0; k < 2; k++) begin
      longint offset = k == 0 ? longint'(test_random.range(40)) :
          longint'(test_random.range(120, 60));
      burst[k] = add_burst(
          0,
          4800,
          chan_offset + FrameStep * hop + offset,
          low + spacing[pair] * k,
          Payload,
          25.0,
          random_real(
              0.0, 16.0
          ),
          0.0,
          0.0,
          random_real(
              0.0, 360.0)
      );
    end
    wait_samples(latest_burst_end() + 3000);
    quiesce();
    read_timed(closing);

    // Counter deltas of this pair, and the records it gave
    detections = closing[1] - opening[1];
    drops = closing[4] - opening[4];
    records = (closing[5] + closing[6] + closing[7] + closing[8]) -
        (opening[5] + opening[6] + opening[7] + opening[8]);
    tb_info($sformatf(
            "carriers %.0f Hz apart at %.1f and %.1f Hz: %0d detections, %0d records, %0d drops, %0d peaks, %0d merged",
            spacing[pair],
            low,
            low + spacing[pair],
            detections,
            records,
            drops,
            closing[0] - opening[0],
            closing[2] - opening[2]
            ));
    for (int r = first_record; r < dut_records.size(); r++) begin
      real hz = hz_of_word(dut_records[r].frequency());
      int b = hz - low > spacing[pair] / 2 ? burst[1] : burst[0];
      int unsigned length = dut_records[r].symbols();
      tb_info($sformatf(
              "  record %0d: %.1f Hz from the lower carrier, nearest burst %0d, timestamp %.2f samples from its UW centre, %0d of %0d payload bits wrong: %s",
              r,
              hz - low,
              b,
              dut_records[r].timestamp() - (cbd_chan_burst_uw_pos(
                  chan, b
              ) - real'(chan_offset)),
              payload_errors(
                  dut_records[r], b, 0, length
              ),
              length,
              dut_records[r].describe()
              ));
    end
    if (detections != records + drops)
      tb_error($sformatf(
               "carriers %.0f Hz apart: %0d detections, %0d records and %0d drops",
               spacing[pair],
               detections,
               records,
               drops
               ));
    if (records != dut_records.size() - first_record)
      tb_error($sformatf(
               "carriers %.0f Hz apart: record counters grew by %0d, %0d records sent",
               spacing[pair],
               records,
               dut_records.size() - first_record
               ));
    if (detections == 0)
      tb_error($sformatf("carriers %.0f Hz apart: no detection", spacing[pair]));
  end
endtask
