// CTRL written in the tick cycle of a frame and in the cycle before it, with the frames counted

// Writes CTRL so that its access phase ends offset cycles after the tick of frame f, the cycle
// that accepts sample 128 f + 255. The lock is taken before the wait, so that the BUSY poll
// cannot move the transfer.
task automatic write_at_tick(longint frame, longint offset, logic [31:0] data);
  longint tick_sample = FrameStep * frame + 2 * FrameStep - 1;
  logic [31:0] unused;
  bit err;
  bit aborted;

  if (sample_count >= tick_sample)
    tb_error($sformatf(
             "sample %0d already accepted before the write to frame %0d", tick_sample, frame));
  apb_lock();
  wait_samples(tick_sample);

  // The transfer ends three edges after the falling edge it starts on
  wait_cycles(longint'(source_spacing) - 3 + offset);
  apb_transfer(1'b1, RegCtrl, data, 4'hF, unused, err, aborted);
  apb_unlock();

  wait_samples(tick_sample + 1);
  if (aborted || err || longint'(apb_complete_cycle) - longint'(last_sample_cycle) != offset)
    tb_error($sformatf(
             "CTRL write for frame %0d ended on edge %0d, sample %0d accepted on edge %0d, pslverr %b",
             frame,
             apb_complete_cycle,
             tick_sample,
             last_sample_cycle,
             err
             ));
endtask

task automatic test_write_tick(string seed_name);
  localparam longint SettleSamples = 3 * FrameStep;

  expect_records = 1'b0;
  set_spacing(ScannerSpacing);
  begin_test(seed_name, 100.0, 32 * FrameStep * ScannerSpacing + 4_000_000);

  // Set in the tick cycle of frame 4 and cleared a cycle before the tick of frame 9, so the
  // scanner runs frames 5 to 8
  write_at_tick(4, 0, 32'h1);
  write_at_tick(9, -1, 32'h0);
  wait_samples(sample_count + SettleSamples);
  read_check(RegCntFrames, 32'd4, "CNT_FRAMES, scanner set in the tick of frame 4");

  // Set a cycle before the tick of frame 14 and cleared in the tick cycle of frame 19, so the
  // scanner runs frames 14 to 19
  reg_write(RegCntClear, 32'h1);
  write_at_tick(14, -1, 32'h1);
  write_at_tick(19, 0, 32'h0);
  wait_samples(sample_count + SettleSamples);
  read_check(RegCntFrames, 32'd6, "CNT_FRAMES, scanner cleared in the tick of frame 19");
endtask
