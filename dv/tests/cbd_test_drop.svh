// Thirty-three carriers: the last to be confirmed finds no free context
task automatic test_drop(string seed_name);
  real frequency[33];
  logic [31:0] value;
  int late;

  set_spacing(ScannerSpacing);
  begin_test(seed_name, 60.0, 26_000 * 416 * 2 + 12_000_000);
  set_segment(0, -37000.0, 37000.0, 0, 2400, 256);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  // Carriers 2 kHz apart, low enough that their sum stays clear of the input range. The
  // thirty-third starts 3,000 samples after the others.
  for (int k = 0; k < 33; k++) begin
    frequency[k] = -32000.0 + 2000.0 * k + random_real(-200.0, 200.0);
  end
  for (int k = 0; k < 33; k++) begin
    int slot = (k * 17) % 33;  // the late carrier sits mid-band
    int b = add_burst(
        0,
        2400,
        k == 32 ? 6000 : 3000 + 40 * k,
        frequency[slot],
        256,
        20.0,
        random_real(
            0.0, 32.0
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    );
    if (k == 32) late = b;
  end

  // Learning at the scanner rate, then the spacing of 32 busy contexts from the first burst on
  wait_samples(3000);
  set_spacing(416);
  wait_samples(latest_burst_end() + 1500);
  quiesce(8_000_000);

  reg_read(RegCntDrop, value);
  if (value != 1) tb_error($sformatf("CNT_DROP is %0d, expected 1", value));
  if (dut_records.size() != 32) tb_error($sformatf("%0d records, expected 32", dut_records.size()));
  if (record_near(frequency[(32*17)%33], 500.0) != null)
    tb_error($sformatf("the late carrier at %.0f Hz has a record", frequency[(32*17)%33]));

  // The late carrier outlasts the first release, so a context was free while it was still seen
  reg_read(RegCntDetect, value);
  if (value != 33) tb_error($sformatf("CNT_DETECT is %0d, expected 33", value));
  reg_read(RegIrqStatus, value);
  if (!value[IrqDrop]) tb_error($sformatf("IRQ_STATUS %08h without the drop bit", value));
  if (dut_records.size() > 0 &&
      cbd_chan_burst_end(chan, late) - chan_offset <= dut_records[0].stamp + 4 * FrameStep)
    tb_error($sformatf(
             "the late carrier ends at sample %0d, before the first release at %0d",
             cbd_chan_burst_end(
                 chan, late
             ) - chan_offset,
             dut_records[0].stamp
             ));
  else if (dut_records.size() > 0)
    tb_info($sformatf(
            "first release at sample %0d, late carrier seen until sample %0d",
            dut_records[0].stamp,
            cbd_chan_burst_end(
                chan, late
            ) - chan_offset
            ));
endtask
