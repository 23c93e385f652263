// Checks every port in the first cycle after a reset: sample 0 is accepted on the first edge
// that sees the block out of reset, and an APB read set up in that cycle sees reset values.
task automatic first_cycle_accesses(string what);
  logic [31:0] value;
  bit err;
  bit aborted;

  // The reset task leaves rst_n rising at a falling edge, so the block's first cycle starts at the
  // second falling edge from here
  @(negedge clk);
  apb_transfer(1'b0, RegCtrl, 32'h0, 4'h0, value, err, aborted);
  apb_unlock();
  if (aborted || err || value !== 32'h0)
    tb_error($sformatf(
             "%s: CTRL read set up in the first cycle gave %08h, pslverr %b", what, value, err));
  if (first_sample_cycle != first_ready_cycle)
    tb_error($sformatf(
             "%s: sample 0 accepted on cycle %0d, first ready edge %0d",
             what,
             first_sample_cycle,
             first_ready_cycle
             ));
endtask

task automatic reset_in_traffic(int unsigned cycles, realtime offset, string what);
  tb_info($sformatf("%s: reset at sample %0d", what, sample_count));
  apb_lock();
  sink_ready_permille = 1000;
  reset_block(cycles, offset);
  source_on = 1'b1;
  first_cycle_accesses(what);
endtask

// Resets in the middle of a record and in the middle of demodulation
task automatic test_reset(string seed_name);
  real frequency[3] = '{-10000.0, 1000.0, 10000.0};
  longint restart;

  begin_test(seed_name, 100.0, 80_000 * ScannerSpacing * 2 + 16_000_000);
  truth_check_on = 1'b1;
  three_mode_segments(4800, 300);
  for (int m = 0; m < 3; m++) begin
    void'(add_burst(
        m,
        4800,
        3000 + 400 * m,
        frequency[m] + random_real(
            -300.0, 300.0
        ),
        300,
        25.0,
        random_real(
            0.0, 16.0
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    ));
  end

  // A record is cut after a few words by a reset in mid-cycle
  sink_ready_permille = 100;
  source_on = 1'b1;
  while (current == null || current.words.size() < 3) @(negedge clk);
  reset_in_traffic(5, ClockPeriod * 0.3, "reset in a record");

  // Bursts in flight when the second reset comes
  three_mode_segments(4800, 300);
  restart = cbd_chan_index(chan);
  for (int m = 0; m < 3; m++) begin
    void'(add_burst(
        m,
        4800,
        restart + 3000 + 300 * m,
        frequency[m] + random_real(
            -300.0, 300.0
        ),
        300,
        25.0,
        random_real(
            0.0, 16.0
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    ));
  end
  wait_samples(6500);
  reset_in_traffic(3, ClockPeriod * 0.7, "reset in demodulation");

  // Fresh bursts after the last reset are checked in full
  three_mode_segments(4800, 300);
  restart = cbd_chan_index(chan);
  for (int m = 0; m < 3; m++) begin
    void'(add_burst(
        m,
        4800,
        restart + 9000 + 300 * m,
        frequency[m] + random_real(
            -300.0, 300.0
        ),
        300,
        25.0,
        random_real(
            0.0, 16.0
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    ));
  end
  wait_samples(latest_burst_end() + 2000);
  quiesce();
  if (count_status(RecordOk) < 3)
    tb_error($sformatf(
             "%0d OK records after the last reset, expected 3 at least", count_status(RecordOk)));
endtask
