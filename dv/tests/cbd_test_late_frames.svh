// Samples back to back for a stretch: late frames, their interrupt and a new learning period

// Frame ticks among the samples of index first to last
function automatic int unsigned ticks_between(longint first, longint last);
  int unsigned count = 0;
  for (longint n = first; n <= last; n++) begin
    if (n >= 2 * FrameStep - 1 && n % FrameStep == FrameStep - 1) count++;
  end
  return count;
endfunction

// Frame whose tick is the newest at or before sample index n
function automatic longint newest_tick(longint n);
  return (n - (2 * FrameStep - 1)) / FrameStep;
endfunction

task automatic test_late_frames(string seed_name);
  localparam longint StretchSamples = 20 * FrameStep;
  localparam longint LearnFrames = 16;
  logic [31:0] value;
  logic [31:0] status;
  longint stretch_first;
  longint stretch_last;
  longint last_tick;
  longint learnt_tick;
  int unsigned fewest;
  int unsigned most;
  real frequency;

  set_spacing(ScannerSpacing);
  begin_test(seed_name, 100.0, 20_000_000);
  truth_check_on = 1'b1;
  set_segment(0, -14000.0, 14000.0, 0, 4800, 64);
  commit_segments();
  reg_write(RegIrqMask, 32'(1) << IrqLate);
  set_ctrl(1'b1, 1'b1);

  // FLOOR LEARNT AT THE SCANNER RATE
  wait_samples(24 * FrameStep);
  reg_read(RegStatus, status);
  reg_read(RegCntScanLate, value);
  if (status[2] || value != 0 || irq)
    tb_error($sformatf("before the stretch: STATUS %08h, CNT_SCAN_LATE %0d, irq_o %b", status,
                       value, irq));

  // ONE SAMPLE PER CYCLE
  // The ring write takes every cycle, so the scanner cannot read. Each tick in the stretch finds
  // the frame before it not started, except the first two, which can find a frame in progress.
  stretch_first = sample_count;
  set_spacing(1);
  wait_samples(stretch_first + StretchSamples);
  set_spacing(NominalSpacing);
  stretch_last = sample_count - 1;
  wait_samples(sample_count + 2);
  fewest = ticks_between(stretch_first + 2, stretch_last - 1) - 2;
  most = ticks_between(stretch_first, stretch_last + 1);
  last_tick = newest_tick(stretch_last);
  tb_info($sformatf("samples %0d to %0d back to back, last tick frame %0d", stretch_first,
                    stretch_last, last_tick));

  reg_read(RegCntScanLate, value);
  if (value < fewest || value > most)
    tb_error($sformatf("CNT_SCAN_LATE is %0d after the stretch, expected %0d to %0d", value,
                       fewest, most));
  else tb_info($sformatf("%0d late frames, bound %0d to %0d", value, fewest, most));
  reg_read(RegIrqStatus, value);
  if (value != 32'(1) << IrqLate || !irq)
    tb_error($sformatf("after the stretch IRQ_STATUS is %08h and irq_o %b", value, irq));
  reg_read(RegStatus, status);
  if (!status[2]) tb_error($sformatf("STATUS %08h: no new learning period after the late frames",
                                      status));

  // LEARNING AGAIN AT THE NOMINAL RATE
  // The last late event restarts learning on the frame of the last tick, so the learning bit
  // falls once the sixteenth frame from there has been processed. A sample at the edge of the
  // stretch can move that tick one frame later.
  learnt_tick = -1;
  while (learnt_tick < 0 && sample_count < stretch_last + (LearnFrames + 4) * FrameStep) begin
    wait_samples(sample_count + 1);
    reg_read(RegStatus, status);
    if (!status[2]) learnt_tick = newest_tick(sample_count - 1);
  end
  if (learnt_tick < 0)
    tb_error($sformatf("still learning %0d frames after the stretch", LearnFrames + 4));
  else if (learnt_tick - last_tick < LearnFrames - 1 || learnt_tick - last_tick > LearnFrames)
    tb_error($sformatf("learning ended at the tick of frame %0d, %0d frames after the stretch",
                       learnt_tick, learnt_tick - last_tick));
  else tb_info($sformatf("learning ended at the tick of frame %0d, %0d frames after the stretch",
                         learnt_tick, learnt_tick - last_tick));
  reg_read(RegCntScanLate, value);
  if (value < fewest || value > most)
    tb_error($sformatf("CNT_SCAN_LATE moved to %0d at the nominal rate", value));

  // SCANNER RESTARTED WITH THE MODEL
  // The model does not skip late frames, so the scanner is stopped and started again on both.
  // Tone entries of the stretch expire in the first frames of learning, before the clear. The
  // rest runs at the scanner rate to keep the test short.
  set_spacing(ScannerSpacing);
  set_ctrl(1'b0, 1'b1);
  wait_samples(sample_count + 2 * FrameStep);
  set_ctrl(1'b1, 1'b1);
  wait_samples(sample_count + 6 * FrameStep);
  reg_write(RegIrqStatus, 32'hF);
  if (irq) tb_error("irq_o high after the late-frame bit was cleared");
  reg_write(RegCntClear, 32'h1);

  frequency = random_real(-9000.0, 9000.0);
  void'(add_burst(
      0,
      4800,
      cbd_chan_index(chan) + (LearnFrames + 2) * FrameStep,
      frequency,
      64,
      20.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  ));
  wait_samples(latest_burst_end() + 1500);
  quiesce();
  if (count_status(RecordOk) != 1 || record_near(frequency) == null)
    tb_error($sformatf("%0d OK records after the restart, expected one at %.0f Hz",
                       count_status(RecordOk), frequency));
endtask
