// Overruns: 32 bursts above the demodulation rate, then a stretch of back-to-back samples longer
// than the ring while eight contexts demodulate

// Every record since first must belong to exactly one of the carriers, and each carrier must
// have exactly one record
task automatic check_one_record_per_carrier(real frequency[], int unsigned first, real tolerance,
                                            string what);
  int count[] = new[frequency.size()];
  for (int unsigned r = first; r < dut_records.size(); r++) begin
    real hz = hz_of_word(dut_records[r].frequency());
    int nearest = 0;
    foreach (frequency[k])
      if (hz_distance(frequency[k], hz) < hz_distance(frequency[nearest], hz)) nearest = k;
    if (hz_distance(frequency[nearest], hz) > tolerance)
      tb_error($sformatf("%s: record %0d is %.0f Hz from the nearest carrier: %s", what, r,
                         hz - frequency[nearest], dut_records[r].describe()));
    else count[nearest]++;
  end
  foreach (count[k])
    if (count[k] != 1)
      tb_error($sformatf("%s: carrier at %.0f Hz has %0d records", what, frequency[k], count[k]));
endtask

task automatic check_overrun_counter(string what);
  logic [31:0] value;
  reg_read(RegCntRecOvr, value);
  if (value != count_status(RecordOverrun))
    tb_error($sformatf("%s: CNT_REC_OVR is %0d, %0d OVERRUN records were sent", what, value,
                       count_status(RecordOverrun)));
endtask

task automatic check_irq_overrun(bit status, bit line, string what);
  logic [31:0] value;
  reg_read(RegIrqStatus, value);
  wait_cycles(2);
  if (value[IrqOverrun] !== status || irq !== line)
    tb_error($sformatf("%s: IRQ_STATUS %08h and irq_o %b, expected overrun bit %b and irq_o %b",
                       what, value, irq, status, line));
endtask

// Eight bursts, two per segment of stretch_segments, placed so that when the stretch begins the
// first six are past their UW and the last two are still in their preamble. All of them end on
// air before the stretch does.
localparam int StretchBursts = 8;

function automatic bit stretch_locked(int k);
  return k < 6;
endfunction

function automatic void stretch_bursts(longint stretch, output int burst[StretchBursts],
                                       output real hz[StretchBursts]);
  int mode[StretchBursts] = '{0, 0, 1, 1, 2, 2, 0, 0};
  int rate[StretchBursts] = '{4800, 4800, 4800, 4800, 4800, 4800, 2400, 2400};
  int payload[StretchBursts] = '{512, 512, 512, 512, 256, 256, 64, 64};
  longint lead[StretchBursts] = '{6000, 5200, 4500, 4800, 3700, 4000, 4000, 3200};  // to the stretch
  real centre[StretchBursts] = '{
      -29000.0, -21000.0, -12000.0, -4000.0, 5000.0, 12000.0, 21000.0, 29000.0
  };
  for (int k = 0; k < StretchBursts; k++) begin
    hz[k] = centre[k] + random_real(-1000.0, 1000.0);
    burst[k] = add_burst(mode[k], rate[k], stretch - lead[k] + chan_offset, hz[k], payload[k], 25.0,
                         random_real(0.0, 16.0), 0.0, 0.0, random_real(0.0, 360.0));
  end
endfunction

task automatic stretch_segments();
  set_segment(0, -33000.0, -17000.0, 0, 4800, 512);
  set_segment(1, -16000.0, 0.0, 1, 4800, 512);
  set_segment(2, 1000.0, 16000.0, 2, 4800, 256);
  set_segment(3, 17000.0, 33000.0, 0, 2400, 64);
  commit_segments();
endtask

// The scanner is stopped over the stretch, because a frame would be late at one sample per cycle
// and the model does not follow late frames. A cleared enable takes effect at the next tick.
task automatic back_to_back_stretch(longint unsigned samples, int unsigned spacing_after);
  set_ctrl(1'b0, 1'b1);
  wait_samples(sample_count + 2 * FrameStep);
  tb_info($sformatf("back-to-back samples from sample %0d for %0d samples", sample_count, samples));
  set_spacing(1);
  wait_samples(sample_count + longint'(samples));
  set_spacing(spacing_after);
endtask

// The stretch bursts after the stretch: the locked ones end as OVERRUN with their data symbols so
// far equal to the transmitted bits, and those in their preamble as OVERRUN without UW lock
task automatic check_stretch_records(int burst[StretchBursts], real hz[StretchBursts],
                                     int unsigned first, string what);
  for (int k = 0; k < StretchBursts; k++) begin
    cbd_record found = null;
    for (int unsigned r = first; r < dut_records.size(); r++) begin
      if (hz_distance(hz_of_word(dut_records[r].frequency()), hz[k]) < 300.0) begin
        if (found != null) tb_error($sformatf("%s: burst %0d has two records", what, burst[k]));
        found = dut_records[r];
      end
    end
    if (found == null) begin
      tb_error($sformatf("%s: burst %0d has no record", what, burst[k]));
    end else if (found.status() != RecordOverrun) begin
      tb_error($sformatf("%s: burst %0d did not overrun: %s", what, burst[k], found.describe()));
    end else if (stretch_locked(k)) begin
      int unsigned wrong;
      if (found.symbols() == 0 || burst_of_record(found) != burst[k]) begin
        tb_error($sformatf("%s: burst %0d was locked but its OVERRUN record is not: %s", what,
                           burst[k], found.describe()));
      end else begin
        wrong = payload_errors(found, burst[k], 0, found.symbols());
        tb_info($sformatf("%s: burst %0d OVERRUN after %0d data symbols, %0d bits wrong", what,
                          burst[k], found.symbols(), wrong));
        if (wrong != 0)
          tb_error($sformatf("%s: burst %0d: %0d bits wrong before the overrun: %s", what,
                             burst[k], wrong, found.describe()));
      end
    end else if (found.symbols() != 0 || found.timestamp_fine() != 0 || found.esn0() != 0) begin
      tb_error($sformatf("%s: burst %0d overran in its preamble but its record is locked: %s",
                         what, burst[k], found.describe()));
    end
  end
endtask

task automatic check_overrun_events(string what);
  tb_info($sformatf(
          "%s: %0d aborts issued, %0d passed by the front, %0d void jobs, %0d lapped reads, %0d OVERRUN records, %0d model records dropped",
          what, scheduler_aborts, front_aborts, void_jobs, lapped_reads, overrun_records,
          overrun_model_dropped));
  if (scheduler_aborts == 0 || void_jobs == 0 || lapped_reads == 0)
    tb_error($sformatf("%s: the overrun paths were not all reached", what));
  if (front_aborts != scheduler_aborts)
    tb_error($sformatf("%s: %0d aborts issued but %0d passed the front", what, scheduler_aborts,
                       front_aborts));
  if (overrun_records > scheduler_aborts + void_jobs)
    tb_error($sformatf("%s: %0d OVERRUN records from %0d aborts and %0d void jobs", what,
                       overrun_records, scheduler_aborts, void_jobs));
endtask

task automatic test_overrun(string seed_name);
  localparam int Bursts = 32;
  localparam int unsigned LoadSpacing = 200;
  localparam logic [31:0] LoadGuard = 32'd4000;
  localparam logic [31:0] LoadUwLimit = 32'd360;
  localparam longint unsigned StretchSamples = longint'(RingDepth) + 512;
  real frequency[] = new[Bursts];
  real stretch_hz[StretchBursts];
  int stretch_burst[StretchBursts];
  int recovery;
  int unsigned first;
  int unsigned survivors;
  longint stretch;
  logic [31:0] value;

  set_spacing(LoadSpacing);
  begin_test(seed_name, 60.0, 60_000 * LoadSpacing + 16_000_000);
  overrun_check_on = 1'b1;

  // LOAD ABOVE THE DEMODULATION RATE

  // 32 BPSK carriers 2 kHz apart at 2,400 baud. The long guard starts each context about 6,000
  // samples back, close to its abort point, so the contexts that the round-robin serves last
  // overrun first. The UW limit is raised because the guard puts the UW up to 314 symbols after
  // the context start.
  set_segment(0, -37000.0, 37000.0, 0, 2400, 128);
  commit_segments();
  reg_write(RegGuard, LoadGuard);
  reg_write(RegUwLimit, LoadUwLimit);
  set_ctrl(1'b1, 1'b1);
  for (int k = 0; k < Bursts; k++) frequency[k] = -32000.0 + 2000.0 * k + random_real(-200.0, 200.0);
  for (int k = 0; k < Bursts; k++) begin
    void'(add_burst(0, 2400, 3000 + 40 * k, frequency[(k * 13) % Bursts], 128, 20.0,
                    random_real(0.0, 32.0), 0.0, 0.0, random_real(0.0, 360.0)));
  end
  wait_samples(latest_burst_end() + 3000);
  while (dut_records.size() < Bursts && sample_count < latest_burst_end() + 12_000) @(negedge clk);

  // The allocator applies the last releases at the next frame marker
  wait_samples(sample_count + 3 * FrameStep);
  quiesce(8_000_000);

  survivors = dut_records.size() - count_status(RecordOverrun);
  tb_info($sformatf("load: %0d OVERRUN records, %0d others matched with the model",
                    count_status(RecordOverrun), survivors));
  check_one_record_per_carrier(frequency, 0, 900.0, "load");
  if (count_status(RecordOverrun) == 0 || survivors == 0)
    tb_error("load: the contexts did not split into overrun and finished ones");
  if (records_matched != survivors)
    tb_error($sformatf("load: %0d records matched with the model, expected %0d", records_matched,
                       survivors));
  reg_read(RegCntDetect, value);
  if (value != Bursts) tb_error($sformatf("load: CNT_DETECT is %0d, expected %0d", value, Bursts));
  check_overrun_counter("load");

  // Overrun interrupt set while masked, then raised, then cleared
  check_irq_overrun(1'b1, 1'b0, "load, masked");
  reg_write(RegIrqMask, 32'(1 << IrqOverrun));
  check_irq_overrun(1'b1, 1'b1, "load, unmasked");
  reg_write(RegIrqStatus, 32'(1 << IrqOverrun));
  check_irq_overrun(1'b0, 1'b0, "load, cleared");

  // BACK-TO-BACK STRETCH

  // Eight contexts demodulate when the stretch begins. Every read waits while a sample is written
  // in each cycle, so each context's next job is either void or aborted.
  truth_check_on = 1'b1;
  reg_write(RegGuard, 32'd256);
  reg_write(RegUwLimit, 32'd288);
  stretch_segments();
  first = dut_records.size();
  stretch = sample_count + 7000;
  stretch_bursts(stretch, stretch_burst, stretch_hz);
  wait_samples(stretch - 2 * FrameStep - 64);
  reg_read(RegBusy, value);
  if ($countones(value) != StretchBursts)
    tb_error($sformatf("BUSY is %08h before the stretch", value));
  back_to_back_stretch(StretchSamples, ScannerSpacing);
  set_ctrl(1'b1, 1'b1);
  wait_samples(sample_count + 4 * FrameStep);
  check_stretch_records(stretch_burst, stretch_hz, first, "stretch");
  check_irq_overrun(1'b1, 1'b1, "stretch");

  // A burst after the scanner has learned again is demodulated as usual
  first = dut_records.size();
  recovery = add_burst(2, 4800, cbd_chan_index(chan) + 3000, 8000.0 + random_real(-500.0, 500.0),
                       256, 25.0, random_real(0.0, 16.0), 0.0, 0.0, random_real(0.0, 360.0));
  wait_samples(latest_burst_end() + 2000);
  quiesce();
  if (records_of_burst(recovery, RecordOk) != 1 || dut_records.size() != first + 1)
    tb_error($sformatf("burst %0d after the stretch: %0d OK records of %0d", recovery,
                       records_of_burst(recovery, RecordOk), dut_records.size() - first));
  check_overrun_counter("end");
  check_overrun_events("end");
endtask

// A reset of an overrunning block, and a burst demodulated after it
task automatic reset_in_overrun(logic [11:0] addr, logic [31:0] data, string what);
  tb_info($sformatf(
          "%s at sample %0d: %0d aborts issued, %0d void jobs, %0d lapped reads, record word held %b",
          what, sample_count, scheduler_aborts, void_jobs, lapped_reads, m_axis_tvalid));
  apb_lock();
  fork
    reset_block(2, ClockPeriod * 0.6);
    begin
      wait (!rst_n);
      sink_stall = 1'b0;
    end
  join
  source_on = 1'b1;
  first_cycle_write(addr, data, what);
  if (first_ready_tready !== 1'b1)
    tb_error($sformatf("%s: m_axis_tready_i low in the first cycle after reset", what));
  set_spacing(ScannerSpacing);
endtask

task automatic burst_after_reset(string what);
  int unsigned first = dut_records.size();
  int b;
  stretch_segments();
  set_ctrl(1'b1, 1'b1);
  b = add_burst(1, 4800, cbd_chan_index(chan) + 3000, -8000.0 + random_real(-1000.0, 1000.0), 512,
                25.0, random_real(0.0, 16.0), 0.0, 0.0, random_real(0.0, 360.0));
  wait_samples(latest_burst_end() + 2000);
  quiesce();
  if (records_of_burst(b, RecordOk) != 1 || dut_records.size() != first + 1)
    tb_error($sformatf("%s: burst %0d has %0d OK records of %0d records", what, b,
                       records_of_burst(b, RecordOk), dut_records.size() - first));
endtask

task automatic test_reset_overrun(string seed_name);
  localparam int unsigned Spacing = 200;
  localparam logic [31:0] FirstCycleGuard = 32'd320;
  real hz[StretchBursts];
  int burst[StretchBursts];
  int unsigned first;
  longint stretch;
  logic [11:0] skip[$];

  set_spacing(Spacing);
  begin_test(seed_name, 100.0, 90_000 * Spacing + 16_000_000);
  overrun_check_on = 1'b1;
  truth_check_on = 1'b1;

  // Reset late in a stretch, with every context past its abort point and no record sent yet
  stretch_segments();
  set_ctrl(1'b1, 1'b1);
  stretch = sample_count + 9000;
  stretch_bursts(stretch, burst, hz);
  wait_samples(stretch - 2 * FrameStep - 64);
  set_ctrl(1'b0, 1'b1);
  wait_samples(sample_count + 2 * FrameStep);
  set_spacing(1);
  wait_samples(sample_count + longint'(RingDepth) + 256);
  reset_in_overrun(RegGuard, FirstCycleGuard, "reset in a stretch");
  skip.push_back(RegGuard);
  check_reset_values("after the reset in a stretch", skip);
  burst_after_reset("after the reset in a stretch");

  // Reset while an OVERRUN record waits on a stalled sink, after half of them have left and raised
  // the overrun interrupt
  first = dut_records.size();
  reg_write(RegIrqMask, 32'(1 << IrqOverrun));
  stretch = sample_count + 9000;
  stretch_bursts(stretch, burst, hz);
  set_spacing(Spacing);
  wait_samples(stretch - 2 * FrameStep - 64);
  back_to_back_stretch(longint'(RingDepth) + 512, Spacing);
  while (dut_records.size() < first + StretchBursts / 2 && sample_count < stretch + 12000)
    @(negedge clk);
  sink_stall = 1'b1;
  while (!m_axis_tvalid && sample_count < stretch + 12000) @(negedge clk);
  wait_cycles(4);
  if (dut_records.size() != first + StretchBursts / 2 ||
      count_status(RecordOverrun) != StretchBursts / 2 || !irq)
    tb_error($sformatf(
             "%0d records after the stretch, %0d OVERRUN in the test, irq_o %b, expected %0d OVERRUN records and the interrupt",
             dut_records.size() - first, count_status(RecordOverrun), irq, StretchBursts / 2));
  if (!m_axis_tvalid || (current == null ? m_axis_tdata[23:20] : 4'(current.status())) != 4'(RecordOverrun))
    tb_error("no OVERRUN record held on the stalled sink");
  reset_in_overrun(RegIrqMask, 32'(1 << IrqOverrun), "reset in an OVERRUN record");
  burst_after_reset("after the reset in an OVERRUN record");
  check_irq_overrun(1'b0, 1'b0, "after the reset in an OVERRUN record");
endtask
