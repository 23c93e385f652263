// More steady tones than the tone table holds, with allocation disabled and enabled

localparam int ToneTableEntries = 48;
localparam real ToneAmplitude = 30.0;

// Tones four bins apart across the band, each moved by up to a third of a bin
function automatic void add_tones(int count, longint start, longint stop, ref real frequency[$]);
  frequency.delete();
  for (int k = 0; k < count; k++) begin
    real hz = -31200.0 + 1200.0 * k + random_real(-100.0, 100.0);
    frequency.push_back(hz);
    void'(cbd_chan_add_cw(chan, hz, ToneAmplitude, chan_offset + start, chan_offset + stop));
  end
  tb_info($sformatf("%0d tones from %.0f Hz to %.0f Hz, samples %0d to %0d", count, frequency[0],
                    frequency[count-1], start, stop));
endfunction

// One enabled segment over the band, the scanner on and allocation off
task automatic tone_settings();
  set_segment(0, -37000.0, 37000.0, 0, 4800, 64);
  commit_segments();
  reg_write(RegIrqMask, 32'hF);
  set_ctrl(1'b1, 1'b0);
endtask

// Entries, tone-full count and interrupt after a stretch of tones with allocation off
task automatic check_tone_counts(string what, int unsigned tones);
  logic [31:0] ignored;
  logic [31:0] full;
  logic [31:0] detections;
  logic [31:0] status;
  reg_read(RegCntIgnored, ignored);
  reg_read(RegCntToneFull, full);
  reg_read(RegCntDetect, detections);
  reg_read(RegIrqStatus, status);
  tb_info($sformatf("%s: CNT_IGNORED %0d, CNT_TONE_FULL %0d, CNT_DETECT %0d, IRQ_STATUS %08h",
                    what, ignored, full, detections, status));
  if (tones > ToneTableEntries) begin
    if (ignored < ToneTableEntries || full == 0)
      tb_error($sformatf("%s: %0d tones gave %0d ignored tones and %0d tone-full events", what,
                         tones, ignored, full));
  end else if (ignored < tones || full != 0) begin
    tb_error($sformatf("%s: %0d tones gave %0d ignored tones and %0d tone-full events", what,
                       tones, ignored, full));
  end
  if (detections != 0 || status != 0 || irq)
    tb_error($sformatf("%s: CNT_DETECT %0d, IRQ_STATUS %08h, irq_o %b with allocation off", what,
                       detections, status, irq));
endtask

// A burst on the frequency of a former tone, allocated once the tone entries have aged out
task automatic burst_after_tones(real frequency);
  logic [31:0] full;
  logic [31:0] full_after;
  int unsigned ok_records = count_status(RecordOk);
  set_ctrl(1'b1, 1'b1);
  reg_read(RegCntToneFull, full);
  void'(add_burst(
      0,
      4800,
      cbd_chan_index(chan) + 4 * FrameStep,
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
  reg_read(RegCntToneFull, full_after);
  if (full_after != full)
    tb_error($sformatf("CNT_TONE_FULL moved from %0d to %0d with one burst", full, full_after));
  if (count_status(RecordOk) != ok_records + 1 || record_near(frequency) == null)
    tb_error($sformatf("%0d new OK records, expected one at %.0f Hz",
                       count_status(RecordOk) - ok_records, frequency));
endtask

task automatic test_tone_full(string seed_name);
  localparam int Tones = 52;
  localparam longint ToneStart = 22 * FrameStep;
  localparam longint ToneStop = ToneStart + 12 * FrameStep;
  real frequency[$];

  begin_test(seed_name, 30.0, 4_000_000);
  truth_check_on = 1'b1;
  tone_settings();
  add_tones(Tones, ToneStart, ToneStop, frequency);

  // The tones outlast the moving sum by three frames and their entries by three more
  wait_samples(ToneStop + 8 * FrameStep);
  check_tone_counts("52 tones", Tones);
  burst_after_tones(frequency[Tones-1]);
endtask

// The same tones with allocation on: every entry is confirmed, 32 take the contexts, the other
// 16 are dropped, and the contexts end as NO_UW. The spacing is the one at which 32 contexts keep
// up.
task automatic test_tone_full_alloc(string seed_name);
  localparam int Tones = 52;
  localparam longint ToneStart = 22 * FrameStep;
  localparam longint ToneStop = ToneStart + 16 * FrameStep;
  real frequency[$];
  logic [31:0] counts[Counters+4];
  int unsigned detections;
  int unsigned drops;

  set_spacing(416);
  begin_test(seed_name, 30.0, 12_000_000);
  truth_check_on = 1'b1;
  tone_settings();
  set_ctrl(1'b1, 1'b1);
  add_tones(Tones, ToneStart, ToneStop, frequency);
  wait_samples(ToneStop + 4800);
  quiesce();

  read_timed(counts);
  detections = counts[1];
  drops = counts[4];
  tb_info($sformatf("52 tones with allocation on: %0d detections, %0d drops, %0d tone-full events",
                    detections, drops, counts[12]));
  if (detections - drops != 32 || drops == 0 || counts[12] == 0)
    tb_error($sformatf("52 tones with allocation on gave %0d detections, %0d drops and %0d tone-full events",
                       detections, drops, counts[12]));
  if (dut_records.size() != 32 || count_status(RecordNoUw) != 32)
    tb_error($sformatf("52 tones gave %0d records, %0d of them NO_UW, expected 32 NO_UW",
                       dut_records.size(), count_status(RecordNoUw)));
  if (!counts[Counters+2][IrqDrop] || !irq)
    tb_error($sformatf("IRQ_STATUS %08h and irq_o %b after the drops", counts[Counters+2], irq));

  // The block takes a burst again once the tone entries have aged out
  wait_samples(sample_count + 6 * FrameStep);
  burst_after_tones(random_real(-9000.0, 9000.0));
endtask

// Reset while the table is full, with a sample, a register write and a ready record sink in the
// first cycle after it
task automatic test_reset_tone_full(string seed_name);
  localparam int Tones = 52;
  localparam int FewerTones = 44;
  localparam longint ToneStart = 22 * FrameStep;
  localparam longint ToneStop = ToneStart + 10 * FrameStep;
  real frequency[$];
  real fewer[$];
  logic [31:0] full;
  bit first_ready;
  bit first_valid;
  longint restart;

  begin_test(seed_name, 30.0, 4_000_000);
  truth_check_on = 1'b1;
  tone_settings();
  add_tones(Tones, ToneStart, ToneStop, frequency);

  // Entries live two frames past their last sighting, so the table is still full here
  wait_samples(ToneStop + FrameStep);
  reg_read(RegCntToneFull, full);
  if (full == 0) tb_error("no tone-full event before the reset");

  apb_lock();
  reset_block(3);
  source_on = 1'b1;
  fork
    first_cycle_write(RegIrqMask, 32'hF, "reset with a full tone table");
    begin
      @(posedge clk iff out_of_reset);
      first_ready = m_axis_tready;
      first_valid = s_axis_tvalid;
    end
  join
  if (!first_ready || !first_valid)
    tb_error($sformatf("first cycle after reset: m_axis_tready %b, s_axis_tvalid %b", first_ready,
                       first_valid));
  read_check(RegCntToneFull, 32'h0, "CNT_TONE_FULL after reset");
  read_check(RegCntIgnored, 32'h0, "CNT_IGNORED after reset");

  // A table left full would refuse some of these tones
  restart = sample_count;
  tone_settings();
  add_tones(FewerTones, restart + 22 * FrameStep, restart + 32 * FrameStep, fewer);
  wait_samples(restart + 40 * FrameStep);
  check_tone_counts("44 tones after the reset", FewerTones);
  burst_after_tones(frequency[Tones-1]);
endtask
