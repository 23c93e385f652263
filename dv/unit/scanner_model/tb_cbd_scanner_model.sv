module tb_cbd_scanner_model;
  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;

  localparam int Bins = 256;
  localparam int FrameStep = 128;
  localparam int SampleCycles = 64;
  localparam int HistoryDepth = 1024;
  localparam real BinHz = 300.0;
  localparam int ErrorLimit = 20;
  localparam int WatchdogCycles = 40000;

  // DEFAULT REGISTER SETTINGS
  localparam logic [31:0] ScanCfgReset = 32'h1004_3050;
  localparam logic [7:0] FreezeReset = 8'd48;

  // CHANNEL GENERATOR AND MODEL
  import "DPI-C" function int cbd_chan_new(
    string seed_name,
    real   noise_sigma
  );
  import "DPI-C" function void cbd_chan_free(int h);
  import "DPI-C" function int cbd_chan_add_cw(
    int h,
    real freq_hz,
    real amplitude,
    longint start,
    longint stop
  );
  import "DPI-C" function int cbd_chan_add_burst(
    int h,
    int mode,
    int rate,
    longint start_sample,
    real timing_frac,
    real rate_ppm,
    real freq_hz,
    real ramp_hz_s,
    real phase_deg,
    real ebn0_db,
    int payload_len,
    int uw,
    int pilot,
    int stop_symbol
  );
  import "DPI-C" function int cbd_chan_next(
    int h,
    output int i,
    output int q
  );

  import "DPI-C" function void cbd_model_scan_reset();
  import "DPI-C" function int cbd_model_scan_frame(
    input int iq[2*Bins],
    input int scan_cfg,
    input int scan_freeze
  );
  import "DPI-C" function longint cbd_model_scan_bin(
    int k,
    int field
  );
  import "DPI-C" function int cbd_model_scan_learn_count();
  import "DPI-C" function int cbd_model_scan_peak_count();
  import "DPI-C" function longint cbd_model_scan_peak(
    int n,
    int field
  );

  // Field numbers of cbd_model.h
  localparam int BinXr = 0;
  localparam int BinXi = 1;
  localparam int BinPower = 2;
  localparam int BinSum = 3;
  localparam int BinFloor = 4;
  localparam int BinHot = 6;
  localparam int BinAlpha = 7;
  localparam int BinNear = 8;
  localparam int BinPeak = 9;
  localparam int BinTone = 10;
  localparam int PeakBin = 0;
  localparam int PeakTone = 1;
  localparam int PeakPower = 2;

  typedef struct {
    longint xr;
    longint xi;
    longint power;
    longint sum;
    longint floor_value;
    longint hot;
    bit     alpha;
    bit     near;
    bit     peak;
    longint tone;
  } bin_t;

  typedef struct {
    bit     marker;
    longint frame;
    int     bin;
    longint tone;
    longint power;
  } peak_expect_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #8 clk = ~clk;

  // DUT SIGNALS
  logic s_valid = 1'b0;
  logic s_ready;
  logic [31:0] s_data = '0;
  logic [CountW-1:0] count;
  logic ring_tick;
  logic scan_tick;
  logic [FrameW-1:0] ring_frame;

  logic scan_req_valid;
  logic scan_req_ready;
  ring_req_t scan_req;
  logic scan_rsp_valid;
  ring_rsp_t scan_rsp;
  logic fetch_req_ready;
  logic fetch_rsp_valid;
  ring_rsp_t fetch_rsp;

  logic enable = 1'b0;
  scan_cfg_t cfg;
  logic snap_enable;
  scan_cfg_t snap_cfg;

  logic peak_valid;
  logic peak_ready = 1'b1;
  peak_t peak;
  logic learning;
  logic peak_event;
  logic frame_event;
  logic late_event;

  logic obs_valid;
  logic [FrameW-1:0] obs_frame;
  logic [7:0] obs_learn;
  logic [7:0] obs_bin;
  logic signed [15:0] obs_xr;
  logic signed [15:0] obs_xi;
  logic [31:0] obs_power;
  logic [PowerW-1:0] obs_sum;
  logic [PowerW-1:0] obs_floor;
  logic [5:0] obs_hot;
  logic obs_alpha;
  logic obs_near;
  logic obs_peak;
  logic signed [ToneW-1:0] obs_tone;

  // DUT
  cbd_sample_ring i_ring (
      .clk_i            (clk),
      .test_en_i        (1'b0),
      .rst_ni           (rst_n),
      .s_axis_tvalid_i  (s_valid),
      .s_axis_tready_o  (s_ready),
      .s_axis_tdata_i   (s_data),
      .count_o          (count),
      .tick_o           (ring_tick),
      .frame_o          (ring_frame),
      .scan_req_valid_i (scan_req_valid),
      .scan_req_ready_o (scan_req_ready),
      .scan_req_i       (scan_req),
      .scan_rsp_valid_o (scan_rsp_valid),
      .scan_rsp_o       (scan_rsp),
      .fetch_req_valid_i(1'b0),
      .fetch_req_ready_o(fetch_req_ready),
      .fetch_req_i      ('0),
      .fetch_rsp_valid_o(fetch_rsp_valid),
      .fetch_rsp_o      (fetch_rsp)
  );

  cbd_scanner i_scanner (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .test_en_i       (1'b0),
      .count_i         (count),
      .tick_i          (ring_tick),
      .enable_i        (snap_enable),
      .cfg_i           (snap_cfg),
      .ring_req_valid_o(scan_req_valid),
      .ring_req_ready_i(scan_req_ready),
      .ring_req_o      (scan_req),
      .ring_rsp_valid_i(scan_rsp_valid),
      .ring_rsp_i      (scan_rsp),
      .peak_valid_o    (peak_valid),
      .peak_ready_i    (peak_ready),
      .peak_o          (peak),
      .learning_o      (learning),
      .peak_event_o    (peak_event),
      .frame_event_o   (frame_event),
      .late_event_o    (late_event),
      .scan_enable_o   (),
      .engine_enable_o ()
  );

  // TESTBENCH STATE
  string case_name;
  int chan = -1;
  int history_i[HistoryDepth];
  int history_q[HistoryDepth];
  longint pushed;
  int errors;
  int ready_percent = 80;

  bin_t expect_bins[4][Bins];
  longint expect_frame[4];
  int expect_learn[4];
  bit bin_seen[4][Bins];
  int bins_left[4];
  peak_expect_t expect_peaks[$];
  longint frames_processed;
  longint frames_observed;
  longint peaks_expected;
  longint peak_events;
  longint frame_events;
  longint late_events;

  // Peaks of the current case as they left the peak port, for the property checks
  peak_expect_t seen_peaks[$];

  function automatic void fail(string text);
    errors++;
    if (errors <= ErrorLimit) $error("%s: %s", case_name, text);
  endfunction

  // MODEL FRAME AT THE SCANNER TICK
  function automatic void model_frame(longint frame, scan_cfg_t frame_cfg);
    int iq[2*Bins];
    int scan_cfg_word;
    int slot = int'(frame % 4);

    if (bins_left[slot] != 0 && expect_frame[slot] >= 0)
      fail($sformatf("frame %0d: %0d bins not observed", expect_frame[slot], bins_left[slot]));

    for (int n = 0; n < Bins; n++) begin
      longint index = frame * FrameStep + n;
      iq[2*n]   = history_i[index%HistoryDepth];
      iq[2*n+1] = history_q[index%HistoryDepth];
    end
    scan_cfg_word = {
      frame_cfg.learn_frames, 4'd0, frame_cfg.floor_shift, frame_cfg.beta, frame_cfg.alpha
    };
    void'(cbd_model_scan_frame(iq, scan_cfg_word, int'(frame_cfg.freeze_max)));

    expect_frame[slot] = frame;
    expect_learn[slot] = cbd_model_scan_learn_count();
    bins_left[slot] = Bins;
    for (int k = 0; k < Bins; k++) begin
      bin_seen[slot][k] = 1'b0;
      expect_bins[slot][k] = '{
          xr: cbd_model_scan_bin(k, BinXr),
          xi: cbd_model_scan_bin(k, BinXi),
          power: cbd_model_scan_bin(k, BinPower),
          sum: cbd_model_scan_bin(k, BinSum),
          floor_value: cbd_model_scan_bin(k, BinFloor),
          hot: cbd_model_scan_bin(k, BinHot),
          alpha: cbd_model_scan_bin(k, BinAlpha) != 0,
          near: cbd_model_scan_bin(k, BinNear) != 0,
          peak: cbd_model_scan_bin(k, BinPeak) != 0,
          tone: cbd_model_scan_bin(k, BinTone)
      };
    end

    expect_peaks.push_back('{marker: 1'b1, frame: frame, bin: -1, tone: 0, power: 0});
    for (int p = 0; p < cbd_model_scan_peak_count(); p++) begin
      expect_peaks.push_back(
          '{marker: 1'b0, frame: frame, bin: int'(cbd_model_scan_peak(p, PeakBin)),
          tone: cbd_model_scan_peak(p, PeakTone), power: cbd_model_scan_peak(p, PeakPower)});
      peaks_expected++;
    end
    frames_processed++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && scan_tick) begin
      if (pushed < Bins || (pushed - Bins) % FrameStep != 0)
        fail($sformatf("tick after %0d samples", pushed));
      else if (snap_enable) model_frame((pushed - Bins) / FrameStep, snap_cfg);
    end
  end

  // BIN PASS OBSERVATION
  int field_errors[string];

  // Counts mismatches per field and shows the first few of each
  function automatic void compare(string field, string where, longint seen, longint want);
    if (seen == want) return;
    if (!field_errors.exists(field)) field_errors[field] = 0;
    field_errors[field]++;
    if (field_errors[field] <= 3)
      fail($sformatf("%s: %s %0d, model %0d", where, field, seen, want));
    else errors++;
  endfunction

  function automatic void check_bin();
    int k = int'(obs_bin);
    int slot = int'(obs_frame % 4);
    bin_t want;
    string where;

    where = $sformatf("frame %0d bin %0d", obs_frame, k);
    if (expect_frame[slot] != longint'(obs_frame)) begin
      fail($sformatf("%s: no processed frame of that index", where));
      return;
    end
    if (bin_seen[slot][k]) fail($sformatf("%s: observed twice", where));
    bin_seen[slot][k] = 1'b1;
    bins_left[slot]--;
    if (bins_left[slot] == 0) frames_observed++;

    want = expect_bins[slot][k];
    compare("L", where, longint'(obs_learn), longint'(expect_learn[slot]));
    compare("Xr", where, longint'(obs_xr), want.xr);
    compare("Xi", where, longint'(obs_xi), want.xi);
    compare("P", where, longint'(obs_power), want.power);
    compare("S", where, longint'(obs_sum), want.sum);
    compare("F", where, longint'(obs_floor), want.floor_value);
    compare("H", where, longint'(obs_hot), want.hot);
    compare("alpha", where, longint'(obs_alpha), longint'(want.alpha));
    compare("near", where, longint'(obs_near), longint'(want.near));
    compare("peak", where, longint'(obs_peak), longint'(want.peak));
    if (want.peak) compare("tone", where, longint'(obs_tone), want.tone);
  endfunction

  always @(posedge clk) begin
    if (rst_n && obs_valid) check_bin();
  end

  // PEAK PORT
  function automatic void check_peak();
    peak_expect_t want;
    string seen;

    seen = peak.marker ? $sformatf("marker of frame %0d", peak.frame) :
        $sformatf("peak of frame %0d tone %0d S %0d", peak.frame, peak.tone, peak.power);
    if (expect_peaks.size() == 0) begin
      fail($sformatf("%s with none expected", seen));
      return;
    end
    want = expect_peaks.pop_front();
    if (want.marker) begin
      if (!peak.marker || longint'(peak.frame) != want.frame)
        fail($sformatf("%s, expected the marker of frame %0d", seen, want.frame));
    end else begin
      if (peak.marker || longint'(peak.frame) != want.frame || longint'(peak.tone) != want.tone ||
          longint'(peak.power) != want.power)
        fail($sformatf(
             "%s, expected bin %0d of frame %0d tone %0d S %0d",
             seen,
             want.bin,
             want.frame,
             want.tone,
             want.power
             ));
      seen_peaks.push_back('{marker: 1'b0, frame: longint'(peak.frame), bin: want.bin,
                           tone: longint'(peak.tone), power: longint'(peak.power)});
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && peak_valid && peak_ready) check_peak();
  end

  always @(posedge clk) begin
    if (!rst_n) peak_ready <= 1'b1;
    else peak_ready <= ($urandom_range(99) < ready_percent);
  end

  // EVENTS
  always @(posedge clk) begin
    if (rst_n) begin
      peak_events += longint'(peak_event);
      frame_events += longint'(frame_event);
      late_events += longint'(late_event);
    end
  end

  // STIMULUS
  task automatic push_sample();
    int i;
    int q;
    void'(cbd_chan_next(chan, i, q));
    history_i[pushed%HistoryDepth] = i;
    history_q[pushed%HistoryDepth] = q;
    s_data  <= {4'd0, q[11:0], 4'd0, i[11:0]};
    s_valid <= 1'b1;
    @(posedge clk);
    while (!s_ready) @(posedge clk);
    pushed++;
    s_valid <= 1'b0;
    repeat (SampleCycles - 1) @(posedge clk);
  endtask

  task automatic run_frames(longint frames);
    longint total = frames * FrameStep + Bins;
    while (pushed < total) push_sample();
  endtask

  task automatic start_case(string seed_name, real sigma, logic [31:0] scan_cfg,
                            logic [7:0] freeze);
    if (chan >= 0) cbd_chan_free(chan);
    chan = cbd_chan_new($sformatf("scanner_model_%s_%0d", seed_name, $urandom), sigma);
    cfg.alpha = scan_cfg[7:0];
    cfg.beta = scan_cfg[15:8];
    cfg.floor_shift = scan_cfg[19:16];
    cfg.learn_frames = scan_cfg[31:24];
    cfg.freeze_max = freeze;
    enable = 1'b1;

    #1 rst_n = 1'b0;
    s_valid = 1'b0;
    pushed  = 0;
    expect_peaks.delete();
    seen_peaks.delete();
    for (int slot = 0; slot < 4; slot++) begin
      expect_frame[slot] = -1;
      bins_left[slot] = 0;
    end
    cbd_model_scan_reset();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Lets the last frame finish and the peak port drain
  task automatic end_case();
    int waited = 0;
    while ((expect_peaks.size() != 0 || bins_left[int'((pushed - Bins) / FrameStep % 4)] != 0) &&
           waited < WatchdogCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= WatchdogCycles)
      fail($sformatf("watchdog: %0d peaks and markers still expected", expect_peaks.size()));
    // The frame event follows the last bin by a few cycles
    repeat (64) @(posedge clk);
    for (int slot = 0; slot < 4; slot++)
      if (expect_frame[slot] >= 0 && bins_left[slot] != 0)
        fail($sformatf("frame %0d: %0d bins not observed", expect_frame[slot], bins_left[slot]));
  endtask

  // PROPERTY CHECKS ON THE PEAKS SEEN
  function automatic real tone_bins(longint tone);
    return real'(tone) / 256.0;
  endfunction

  // Circular distance in bins
  function automatic real bin_distance(real a, real b);
    real d = a - b;
    while (d > 128.0) d -= 256.0;
    while (d < -128.0) d += 256.0;
    return d < 0.0 ? -d : d;
  endfunction

  function automatic int peaks_near(longint frame, real truth, real radius);
    int found = 0;
    foreach (seen_peaks[p]) begin
      real distance = bin_distance(tone_bins(seen_peaks[p].tone), truth);
      if (seen_peaks[p].frame == frame && distance <= radius) found++;
    end
    return found;
  endfunction

  // CASES
  // A tone starts after the learning period and must give one peak within 0.2 bin of its
  // frequency in every frame from the one whose moving sum holds it whole
  task automatic single_tone(real freq_hz);
    longint first = 18;
    longint last = 26;
    real truth = freq_hz / BinHz;
    int missing = 0;

    start_case("tone", 30.0, ScanCfgReset, FreezeReset);
    void'(cbd_chan_add_cw(chan, freq_hz, 300.0, first * FrameStep, -1));
    run_frames(last);
    end_case();
    for (longint frame = first + 3; frame <= last; frame++)
      if (peaks_near(frame, truth, 0.2) != 1) missing++;
    $display(
        "%s: tone at %0.1f Hz (bin %0.3f): %0d peaks, %0d of %0d frames without one close peak",
        case_name, freq_hz, truth, seen_peaks.size(), missing, last - first - 2);
    if (missing != 0) fail($sformatf("tone at %0.1f Hz missed in %0d frames", freq_hz, missing));
  endtask

  task automatic case_tones();
    for (int n = 0; n < 3; n++) single_tone(real'($urandom_range(76000)) - 38000.0 + 0.37);
    single_tone(38250.0);
    single_tone(-38400.0);
  endtask

  task automatic case_noise();
    start_case("noise", 200.0, ScanCfgReset, FreezeReset);
    run_frames(40);
    end_case();
    $display("%s: %0d peaks in 40 frames of noise", case_name, seen_peaks.size());
  endtask

  // Two tones one bin apart, starting in the same frame
  task automatic case_adjacent();
    real low_hz = 300.0 * real'($urandom_range(20, 100)) + 40.0;
    longint first = 18;
    longint last = 28;
    int both = 0;

    start_case("adjacent", 30.0, ScanCfgReset, FreezeReset);
    void'(cbd_chan_add_cw(chan, low_hz, 300.0, first * FrameStep, -1));
    void'(cbd_chan_add_cw(chan, low_hz + BinHz, 300.0, first * FrameStep, -1));
    run_frames(last);
    end_case();
    for (longint frame = first + 3; frame <= last; frame++)
      if (peaks_near(
              frame, low_hz / BinHz, 0.5
          ) == 1 && peaks_near(
              frame, low_hz / BinHz + 1.0, 0.5
          ) == 1)
        both++;
    $display("%s: tones at %0.1f and %0.1f Hz: %0d peaks, both tones resolved in %0d of %0d frames",
             case_name, low_hz, low_hz + BinHz, seen_peaks.size(), both, last - first - 2);
  endtask

  // 32 carriers 900 Hz apart, once on bins and once midway between bins. Every carrier must be a
  // peak in every frame from the one whose moving sum holds all of them
  task automatic carriers(real offset_hz);
    longint first = 18;
    longint last = 26;
    int missing = 0;
    real low_hz = -14100.0 + offset_hz;

    start_case("carriers", 20.0, ScanCfgReset, FreezeReset);
    for (int c = 0; c < 32; c++)
      void'(cbd_chan_add_cw(chan, low_hz + 900.0 * c, 40.0, first * FrameStep, -1));
    run_frames(last);
    end_case();
    for (longint frame = first + 3; frame <= last; frame++)
      for (int c = 0; c < 32; c++)
        if (peaks_near(frame, (low_hz + 900.0 * c) / BinHz, 0.5) != 1) missing++;
    $display("%s: 32 carriers from %0.1f Hz: %0d peaks, %0d carrier frames without a peak",
             case_name, low_hz, seen_peaks.size(), missing);
    if (missing != 0) fail($sformatf("carriers from %0.1f Hz: %0d misses", low_hz, missing));
  endtask

  task automatic case_carriers();
    carriers(0.0);
    carriers(150.0);
  endtask

  // BPSK burst at 4,800 baud and 30 dB Eb/N0. The peaks are sorted by their distance from the
  // carrier and printed, because the spec lets data frames pass the tests now and then.
  task automatic case_burst();
    real freq_hz = real'($urandom_range(30000)) - 15000.0 + 0.5;
    real carrier = freq_hz / BinHz;
    longint start = 18 * FrameStep + 37;
    longint last = 60;
    int on_carrier = 0;
    int on_lines = 0;
    int in_band = 0;
    int outside = 0;

    start_case("burst", 30.0, ScanCfgReset, FreezeReset);
    void'(cbd_chan_add_burst(
        chan, 0, 4800, start, 0.3, 0.0, freq_hz, 0.0, 40.0, 30.0, 256, 0, 0, -1
    ));
    run_frames(last);
    end_case();
    foreach (seen_peaks[p]) begin
      real tone = tone_bins(seen_peaks[p].tone);
      if (bin_distance(tone, carrier) <= 1.0) on_carrier++;
      else if (bin_distance(tone, carrier + 8.0) <= 1.0 || bin_distance(tone, carrier - 8.0) <= 1.0)
        on_lines++;
      else if (bin_distance(tone, carrier) <= 10.8) in_band++;
      else outside++;
    end
    $display(
        "%s: burst at %0.1f Hz: %0d peaks on the carrier, %0d on the preamble lines, %0d elsewhere in the burst's band, %0d outside it",
        case_name, freq_hz, on_carrier, on_lines, in_band, outside);
    foreach (seen_peaks[p]) begin
      $display("%s:   frame %0d bin %0d tone %0.3f bins from the carrier", case_name,
               seen_peaks[p].frame, seen_peaks[p].bin, tone_bins(seen_peaks[p].tone) - carrier);
    end
    if (on_carrier == 0) fail("no peak on the burst's carrier");
  endtask

  // A steady tone sinks into its own floor once the freeze runs out
  task automatic case_cw();
    real freq_hz = real'($urandom_range(60000)) - 30000.0 + 0.25;
    real truth = freq_hz / BinHz;
    longint first = 18;
    longint last = 90;
    longint last_seen = -1;
    int late_frames = 10;

    start_case("cw", 30.0, ScanCfgReset, FreezeReset);
    void'(cbd_chan_add_cw(chan, freq_hz, 300.0, first * FrameStep, -1));
    run_frames(last);
    end_case();
    for (longint frame = first; frame <= last; frame++)
      if (peaks_near(frame, truth, 2.0) != 0) last_seen = frame;
    $display(
        "%s: CW at %0.1f Hz from frame %0d: last peak near it in frame %0d, run ends at frame %0d",
        case_name, freq_hz, first, last_seen, last);
    if (last_seen < first + 3) fail("CW never reported");
    if (last_seen > last - late_frames)
      fail($sformatf("CW still reported in frame %0d after its floor should have adapted", last_seen
           ));
  endtask

  // A carrier 0.12 bin below its bin centre with a neighbour of twice its power 900 Hz below, and
  // the mirror image of the pair in the negative half of the band. The neighbour's skirt fills the
  // carrier's far shoulder bin. Each carrier must be a peak in at least three quarters of the
  // frames from the one whose moving sum holds it whole.
  task automatic case_shoulder();
    longint first = 18;
    longint last = 38;
    real carrier_hz = (26.0 - 0.12) * BinHz;
    real amplitude = 300.0;
    real carriers_hz[2];
    int frames = int'(last - first - 2);
    int needed = (3 * frames + 3) / 4;

    carriers_hz = '{carrier_hz, -carrier_hz};
    start_case("shoulder", 30.0, ScanCfgReset, FreezeReset);
    void'(cbd_chan_add_cw(chan, carrier_hz, amplitude, first * FrameStep, -1));
    void'(cbd_chan_add_cw(chan, carrier_hz - 900.0, amplitude * $sqrt(2.0), first * FrameStep, -1));
    void'(cbd_chan_add_cw(chan, -carrier_hz, amplitude, first * FrameStep, -1));
    void'(cbd_chan_add_cw(
        chan, -carrier_hz + 900.0, amplitude * $sqrt(2.0), first * FrameStep, -1
    ));
    run_frames(last);
    end_case();
    foreach (carriers_hz[c]) begin
      int hits = 0;
      for (longint frame = first + 3; frame <= last; frame++) begin
        if (peaks_near(frame, carriers_hz[c] / BinHz, 0.5) == 1) hits++;
      end
      $display(
          "%s: carrier at %0.1f Hz beside a neighbour of twice its power: a peak in %0d of %0d frames",
          case_name, carriers_hz[c], hits, frames);
      if (hits < needed)
        fail($sformatf(
             "carrier at %0.1f Hz a peak in %0d of %0d frames, at least %0d needed",
             carriers_hz[c],
             hits,
             frames,
             needed
             ));
    end
  endtask

  // Settings changed every frame or two, at the edge that starts the tick cycle, at
  // the edge that ends it, or between ticks, with tones coming and going
  function automatic scan_cfg_t random_settings();
    scan_cfg_t next;
    next.alpha = 8'($urandom_range(24, 128));
    next.beta = 8'($urandom_range(16, 96));
    next.floor_shift = 4'($urandom_range(0, 10));
    next.learn_frames = 8'($urandom_range(0, 12));
    next.freeze_max = 8'($urandom_range(0, 40));
    return next;
  endfunction

  task automatic change_settings();
    forever begin
      @(posedge clk);
      if (ring_tick && $urandom_range(2) == 0) begin
        cfg <= random_settings();
      end else if (scan_tick && $urandom_range(2) == 0) begin
        cfg <= random_settings();
      end else if ($urandom_range(8191) == 0) begin
        cfg <= random_settings();
      end
    end
  endtask

  task automatic case_settings();
    longint last = 80;

    start_case("settings", 60.0, ScanCfgReset, FreezeReset);
    for (int n = 0; n < 6; n++) begin
      longint first = longint'($urandom_range(4, 60)) * FrameStep + longint'($urandom_range(127));
      longint stop = first + longint'($urandom_range(2, 30)) * FrameStep;
      void'(cbd_chan_add_cw(
          chan,
          real'($urandom_range(
              76000
          )) - 38000.0,
          real'($urandom_range(
              40, 600
          )),
          first,
          n == 0 ? -1 : stop
      ));
    end
    fork
      run_frames(last);
      change_settings();
    join_any
    disable fork;
    end_case();
    $display("%s: %0d peaks in %0d frames with changing settings", case_name, seen_peaks.size(),
             last + 1);
  endtask

  // RUN
  initial begin
    errors = 0;
    frames_processed = 0;
    frames_observed = 0;
    peaks_expected = 0;
    peak_events = 0;
    frame_events = 0;
    late_events = 0;
    if (!$value$plusargs("case=%s", case_name)) case_name = "tones";
    void'($value$plusargs("ready=%d", ready_percent));

    case (case_name)
      "tones": case_tones();
      "noise": case_noise();
      "adjacent": case_adjacent();
      "carriers": case_carriers();
      "burst": case_burst();
      "cw": case_cw();
      "settings": case_settings();
      "shoulder": case_shoulder();
      default: fail("unknown case");
    endcase

    if (frames_observed != frames_processed)
      fail($sformatf("%0d frames observed whole of %0d processed", frames_observed, frames_processed
           ));
    if (frame_events != frames_processed)
      fail($sformatf("%0d frame events for %0d frames", frame_events, frames_processed));
    if (peak_events != peaks_expected)
      fail($sformatf("%0d peak events for %0d model peaks", peak_events, peaks_expected));
    if (late_events != 0) fail($sformatf("%0d late frames at 64 cycles per sample", late_events));
    if (frames_processed == 0) fail("no frame processed");

    foreach (field_errors[field]) begin
      $display("%s: %0d bins differ in %s", case_name, field_errors[field], field);
    end
    $display("%s: %0d frames, %0d peaks, %0d errors", case_name, frames_processed, peaks_expected,
             errors);
    if (errors == 0) $display("PASS %s", case_name);
    else $display("FAIL %s", case_name);
    $finish;
  end

  // The scanner takes the register unit's snapshot of the tick. The model runs a frame one cycle
  // after its tick, once the tick's sample is counted in pushed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_tick   <= 1'b0;
      snap_enable <= 1'b0;
      snap_cfg    <= '0;
    end else begin
      scan_tick <= ring_tick;
      if (ring_tick) begin
        snap_enable <= enable;
        snap_cfg    <= cfg;
      end
    end
  end

  // BIN PASS, READ FROM INSIDE THE SCANNER

  `define CBD_SCANNER_INST i_scanner
  `include "dv/unit/scanner/cbd_scanner_bin_pass.svh"
  `undef CBD_SCANNER_INST

endmodule
