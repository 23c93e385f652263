// Resets in traffic, each followed by a write set up in the first cycle after it and by bursts
// whose records must match the model
function automatic void three_bursts(longint start, int unsigned payload, output int burst[3]);
  real frequency[3] = '{-10000.0, 1000.0, 10000.0};
  for (int m = 0; m < 3; m++) begin
    burst[m] = add_burst(
        m,
        4800,
        start + 300 * m,
        frequency[m] + random_real(
            -300.0, 300.0
        ),
        int'(payload),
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
endfunction

// Timestamps restart at each reset, so only the records since the round began are counted
function automatic void check_round(int burst[3], int unsigned first, string what);
  for (int m = 0; m < 3; m++) begin
    int unsigned count = 0;
    for (int unsigned r = first; r < dut_records.size(); r++) begin
      if (burst_of_record(dut_records[r]) == burst[m] && dut_records[r].status() == RecordOk)
        count++;
    end
    if (count != 1)
      tb_error($sformatf("%s: burst %0d has %0d OK records, expected 1", what, burst[m], count));
  end
endfunction

task automatic test_reset_traffic(string seed_name);
  localparam int unsigned Payload = 200;
  localparam logic [31:0] FirstCycleGuard = 32'd320;
  int burst[3];
  int unsigned first;
  logic [11:0] skip[$];

  begin_test(seed_name, 100.0, 90_000 * ScannerSpacing * 2 + 16_000_000);
  truth_check_on = 1'b1;
  three_mode_segments(4800, Payload);
  three_bursts(cbd_chan_index(chan) + 3000, Payload, burst);

  // Reset while the first record waits on a stalled sink and a GUARD write is in its access phase.
  // The write must not complete, and GUARD must read its reset value afterwards.
  source_on = 1'b1;
  while (current == null || current.words.size() < 2) @(negedge clk);
  sink_stall = 1'b1;
  wait_cycles(4);
  if (!m_axis_tvalid) tb_error("no record word held on the stalled sink");
  tb_info($sformatf("reset in a stalled record and an APB write at sample %0d", sample_count));
  apb_lock();
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = RegGuard;
  pwdata = 32'd700;
  pstrb = 4'hF;
  fork
    begin
      @(negedge clk);
      penable = 1'b1;
    end
    reset_block(3, ClockPeriod * 0.3);
  join
  sink_stall = 1'b0;
  source_on  = 1'b1;
  first_cycle_write(RegGuard, FirstCycleGuard, "reset in a stalled record");
  skip.push_back(RegGuard);
  check_reset_values("after the reset in a stalled record", skip);

  // Bursts after the first reset, which use the GUARD value written in the first cycle
  first = dut_records.size();
  three_mode_segments(4800, Payload);
  three_bursts(cbd_chan_index(chan) + 3000, Payload, burst);
  wait_samples(latest_burst_end() + 2000);
  quiesce();
  check_round(burst, first, "after the reset in a stalled record");

  // Reset while three bursts are between their preamble and UW. The first-cycle write enables the
  // scanner and allocation, so every later record depends on it.
  three_mode_segments(4800, Payload);
  three_bursts(cbd_chan_index(chan) + 3000, Payload, burst);
  wait_samples(sample_count + 3000 + 2800);
  tb_info($sformatf("reset in demodulation at sample %0d", sample_count));
  apb_lock();
  reset_block(2, ClockPeriod * 0.6);
  source_on = 1'b1;
  first_cycle_write(RegCtrl, 32'h3, "reset in demodulation");
  first = dut_records.size();

  set_segment(0, -14000.0, -6000.0, 0, 4800, Payload);
  set_segment(1, -5000.0, 5000.0, 1, 4800, Payload);
  set_segment(2, 6000.0, 14000.0, 2, 4800, Payload);
  commit_segments();
  three_bursts(cbd_chan_index(chan) + 3500, Payload, burst);
  wait_samples(latest_burst_end() + 2000);
  quiesce();
  check_round(burst, first, "after the reset in demodulation");

  // A pulse of a quarter cycle between two rising edges while a record is sent under back-pressure
  three_bursts(cbd_chan_index(chan) + 3000, Payload, burst);
  sink_ready_permille = 500;
  source_on = 1'b1;
  while (current == null || current.words.size() < 2) @(negedge clk);
  tb_info($sformatf("reset pulse in a record at sample %0d", sample_count));
  apb_lock();
  @(negedge clk);
  #(ClockPeriod / 8);
  collect_model_records();
  cut_by_reset();
  rst_n = 1'b0;
  cbd_model_reset(int'(BuildQpsk), int'(BuildEsn0));
  #(ClockPeriod / 4);
  rst_n = 1'b1;
  sink_ready_permille = 1000;
  source_on = 1'b1;
  first_cycle_write(RegIrqMask, 32'hF, "reset pulse in a record");
  first = dut_records.size();

  three_mode_segments(4800, Payload);
  three_bursts(cbd_chan_index(chan) + 3000, Payload, burst);
  wait_samples(latest_burst_end() + 2000);
  quiesce();
  check_round(burst, first, "after the reset pulse in a record");
endtask
