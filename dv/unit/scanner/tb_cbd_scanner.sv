// Self-checking testbench for the band scanner behind a sample ring, one scenario per +test= name.

module tb_cbd_scanner;

  timeunit 1ns; timeprecision 1ps;
  localparam int unsigned MaxErrors = 20;  // ahead of the simulator's own limit of 200

  import cbd_pkg::*;
  import cbd_tables_pkg::*;

  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned Points = 256;
  localparam int unsigned FrameStep = 128;
  localparam int unsigned MaxTones = 8;
  localparam real TwoPi = 6.283185307179586;
  longint watchdog_cycles = 500_000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = !clk;

  // DUT AND RING

  logic                     s_valid;
  logic                     s_ready;
  logic        [      31:0] s_data;
  logic        [CountW-1:0] count;
  logic                     tick;
  logic        [FrameW-1:0] tick_frame;
  logic                     scan_req_valid;
  logic                     scan_req_ready;
  ring_req_t                scan_req;
  logic                     scan_rsp_valid;
  ring_rsp_t                scan_rsp;
  logic                     fetch_req_valid;
  logic                     fetch_req_ready;
  ring_req_t                fetch_req;
  logic                     fetch_rsp_valid;
  ring_rsp_t                fetch_rsp;
  logic                     enable;
  scan_cfg_t                cfg;
  logic                     snap_enable;
  scan_cfg_t                snap_cfg;
  logic                     peak_valid;
  logic                     peak_ready;
  peak_t                    peak;
  logic                     learning;
  logic                     peak_event;
  logic                     frame_event;
  logic                     late_event;
  logic                     obs_valid;
  logic        [FrameW-1:0] obs_frame;
  logic        [       7:0] obs_learn;
  logic        [       7:0] obs_bin;
  logic signed [      15:0] obs_xr;
  logic signed [      15:0] obs_xi;
  logic        [      31:0] obs_power;
  logic        [PowerW-1:0] obs_sum;
  logic        [PowerW-1:0] obs_floor;
  logic        [       5:0] obs_hot;
  logic                     obs_alpha;
  logic                     obs_near;
  logic                     obs_peak;
  logic signed [ ToneW-1:0] obs_tone;

  cbd_sample_ring u_ring (
      .clk_i            (clk),
      .test_en_i        (1'b0),
      .rst_ni           (rst_n),
      .s_axis_tvalid_i  (s_valid),
      .s_axis_tready_o  (s_ready),
      .s_axis_tdata_i   (s_data),
      .count_o          (count),
      .tick_o           (tick),
      .frame_o          (tick_frame),
      .scan_req_valid_i (scan_req_valid),
      .scan_req_ready_o (scan_req_ready),
      .scan_req_i       (scan_req),
      .scan_rsp_valid_o (scan_rsp_valid),
      .scan_rsp_o       (scan_rsp),
      .fetch_req_valid_i(fetch_req_valid),
      .fetch_req_ready_o(fetch_req_ready),
      .fetch_req_i      (fetch_req),
      .fetch_rsp_valid_o(fetch_rsp_valid),
      .fetch_rsp_o      (fetch_rsp)
  );

  cbd_scanner u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .test_en_i       (1'b0),
      .count_i         (count),
      .tick_i          (tick),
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

  // STIMULUS

  typedef struct {
    real bin;  // signed bin, fractions allowed
    real amplitude;
    longint unsigned first;  // first and last sample of the tone
    longint unsigned last;
  } tone_t;

  tone_t tones[$];
  real noise_sigma = 80.0;
  int sample_gap = 64;  // cycles from one sample to the next
  bit input_on = 1'b0;
  longint hold_before = -1;  // the input stops before this sample until cleared
  sample_t samples[$];
  longint unsigned sent = 0;
  int errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(string message);
    errors++;
    $error("tb_cbd_scanner: cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) $fatal(1, "tb_cbd_scanner: too many failed checks");
  endtask

  function automatic int clamp12(real value);
    int rounded;
    rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (rounded > 2047) rounded = 2047;
    if (rounded < -2048) rounded = -2048;
    return rounded;
  endfunction

  // Sum of four uniform draws, close enough to a Gaussian for the floor
  function automatic real noise();
    real total;
    total = 0.0;
    for (int n = 0; n < 4; n++) total += (real'($urandom_range(0, 65535)) / 65535.0 - 0.5);
    return total * noise_sigma * 1.7320508;
  endfunction

  function automatic sample_t make_sample(longint unsigned n);
    real re;
    real im;
    sample_t s;
    re = noise();
    im = noise();
    foreach (tones[t]) begin
      if (n >= tones[t].first && n <= tones[t].last) begin
        re += tones[t].amplitude * $cos(TwoPi * tones[t].bin * real'(n) / real'(Points));
        im += tones[t].amplitude * $sin(TwoPi * tones[t].bin * real'(n) / real'(Points));
      end
    end
    s.i = SampleW'(clamp12(re));
    s.q = SampleW'(clamp12(im));
    return s;
  endfunction

  initial begin
    int idle;
    idle = 0;
    s_valid = 1'b0;
    s_data = '0;
    forever begin
      @(negedge clk);
      if (input_on && rst_n && idle == 0 && sent != hold_before) begin
        sample_t s;
        if (samples.size() == sent) samples.push_back(make_sample(sent));
        s = samples[sent];
        s_valid = 1'b1;
        s_data = {4'($urandom), s.q, 4'($urandom), s.i};
        idle = sample_gap - 1;
      end else begin
        s_valid = 1'b0;
        if (idle > 0) idle--;
      end
    end
  end

  // Light job fetch traffic on the shared read port
  bit fetch_accepted = 1'b0;

  always @(posedge clk) begin
    if (fetch_req_valid && fetch_req_ready) fetch_accepted = 1'b1;
  end

  initial begin
    fetch_req_valid = 1'b0;
    fetch_req = '0;
    forever begin
      @(negedge clk);
      if (fetch_accepted) begin
        fetch_req_valid = 1'b0;
        fetch_accepted  = 1'b0;
      end else if (!fetch_req_valid && sent > 16 && $urandom_range(0, 99) < 3) begin
        fetch_req_valid = 1'b1;
        fetch_req.index = sent - 1 - $urandom_range(0, 15);
      end
    end
  end

  // Allocator side of the peak FIFO
  int ready_percent = 70;
  bit hold_ready_low = 1'b0;

  initial begin
    peak_ready = 1'b0;
    forever begin
      @(negedge clk);
      peak_ready = !hold_ready_low && ($urandom_range(0, 99) < ready_percent);
    end
  end

  // REFERENCE MODEL

  typedef struct {
    int xr;
    int xi;
    longint power;
    longint sum;
    longint floor;  // before the update, zero before the floor exists
    int hot;  // after the update
    bit alpha;
    bit near;
    bit peak;
    int tone;
  } model_bin_t;

  typedef struct {
    int learn;
    model_bin_t bin_values[Points];
    int peak_bins[$];
  } model_frame_t;

  typedef struct {
    bit enable;
    scan_cfg_t cfg;
  } snapshot_t;

  snapshot_t snapshot[longint];  // by frame, as the registers stood at its tick
  longint restart_frames[$];  // first frame of each learning period after a late or disabled tick
  model_frame_t model[longint];
  longint model_last_frame = -1;
  longint model_epoch = -1;
  int model_learn = 0;
  typedef longint power_row_t[Points];
  power_row_t model_history[$];  // powers of the processed frames of this period, newest last
  longint model_floor[Points];
  int model_hot[Points];

  function automatic int rnd_shift(longint value, int shift);
    return int'((value + (longint'(1) <<< (shift - 1))) >>> shift);
  endfunction

  // Far shoulder E(a, b, c) of bin k: bin a, less 3/16 of bin b when b is a local maximum above
  // bin k, and never below a quarter of bin a
  function automatic longint far_shoulder(longint s_k, longint s_a, longint s_b, longint s_c);
    longint discounted;
    if (s_b <= s_k || s_b < s_a || s_b < s_c) return s_a;
    discounted = s_a - (s_b >>> 3) - (s_b >>> 4);
    return (discounted > (s_a >>> 2)) ? discounted : s_a >>> 2;
  endfunction

  function automatic void check16(int value, string what);
    if (value > 32767 || value < -32768)
      fail($sformatf("model %s %0d leaves 16 bits", what, value));
  endfunction

  function automatic longint epoch_of(longint f);
    longint e;
    e = 0;
    foreach (restart_frames[r])
    if (restart_frames[r] <= f && restart_frames[r] > e) e = restart_frames[r];
    return e;
  endfunction

  function automatic void model_run(longint f);
    int xr[Points];
    int xi[Points];
    longint s[Points];
    bit alpha[Points];
    scan_cfg_t c;
    model_frame_t m;
    longint e;
    if (model.exists(f)) return;
    if (f <= model_last_frame)
      fail($sformatf("frame %0d processed after frame %0d", f, model_last_frame));
    if (!snapshot.exists(f) || !snapshot[f].enable)
      fail($sformatf("frame %0d processed without an enabled tick", f));
    c = snapshot[f].cfg;
    e = epoch_of(f);
    if (e != model_epoch) begin
      model_epoch = e;
      model_learn = 0;
      model_history.delete();
    end
    model_last_frame = f;

    // Window, bit-reversed load
    for (int n = 0; n < Points; n++) begin
      int r;
      sample_t x;
      x = samples[f*FrameStep+n];
      r = 0;
      for (int b = 0; b < 8; b++) if (n & (1 << b)) r |= 1 << (7 - b);
      xr[r] = rnd_shift(longint'(x.i) * longint'(HANN[n]), 13);
      xi[r] = rnd_shift(longint'(x.q) * longint'(HANN[n]), 13);
      check16(xr[r], "window");
      check16(xi[r], "window");
    end

    // Radix-2 decimation in time, in place
    for (int stage = 0; stage < 8; stage++) begin
      int h;
      h = 1 << stage;
      for (int a = 0; a < Points; a++) begin
        if ((a & h) == 0) begin
          int b;
          int m_index;
          longint cs;
          longint sn;
          int tr;
          int ti;
          int ar;
          int ai;
          b = a + h;
          m_index = (a % h) << (7 - stage);
          cs = TWIDDLE_COS[m_index];
          sn = TWIDDLE_SIN[m_index];
          tr = rnd_shift(longint'(xr[b]) * cs + longint'(xi[b]) * sn, 15);
          ti = rnd_shift(longint'(xi[b]) * cs - longint'(xr[b]) * sn, 15);
          ar = xr[a];
          ai = xi[a];
          xr[a] = (ar + tr) >>> 1;
          xi[a] = (ai + ti) >>> 1;
          xr[b] = (ar - tr) >>> 1;
          xi[b] = (ai - ti) >>> 1;
          check16(xr[a], "butterfly");
          check16(xi[a], "butterfly");
          check16(xr[b], "butterfly");
          check16(xi[b], "butterfly");
        end
      end
    end

    // Power and the sum over the last four processed frames of this learning period
    m.learn = model_learn;
    for (int k = 0; k < Points; k++) begin
      m.bin_values[k].xr = xr[k];
      m.bin_values[k].xi = xi[k];
      m.bin_values[k].power = longint'(xr[k]) * xr[k] + longint'(xi[k]) * xi[k];
      s[k] = m.bin_values[k].power;
      for (int back = 1; back <= 3; back++) begin
        if (model_history.size() >= back) s[k] += model_history[model_history.size()-back][k];
      end
      m.bin_values[k].sum = s[k];
      m.bin_values[k].floor = (model_learn >= 4) ? model_floor[k] : 0;
      alpha[k] = (model_learn >= 4) && (16 * s[k] > longint'(c.alpha) * model_floor[k]);
      m.bin_values[k].alpha = alpha[k];
    end

    // Peak tests and interpolation, all on the floor before its update
    for (int k = 0; k < Points; k++) begin
      longint s_m1;
      longint s_m2;
      longint s_p1;
      longint s_p2;
      longint far_before;
      longint far_after;
      longint lo_before;
      longint lo_after;
      bit largest;
      bit shoulders;
      s_m1 = s[(k+255)%256];
      s_m2 = s[(k+254)%256];
      s_p1 = s[(k+1)%256];
      s_p2 = s[(k+2)%256];
      far_before = far_shoulder(s[k], s_m2, s[(k+253)%256], s[(k+252)%256]);
      far_after = far_shoulder(s[k], s_p2, s[(k+3)%256], s[(k+4)%256]);
      lo_before = (s_m1 < far_before) ? s_m1 : far_before;
      lo_after = (s_p1 < far_after) ? s_p1 : far_after;
      largest = (s[k] > s_m1) && (s[k] >= s_p1);
      shoulders = (16 * s[k] > longint'(c.beta) * lo_before) && (16 * s[k] > longint'(c.beta) * lo_after);
      m.bin_values[k].near = 1'b0;
      for (int d = -2; d <= 2; d++) if (alpha[(k+d+256)%256]) m.bin_values[k].near = 1'b1;
      m.bin_values[k].peak = (model_learn >= 4) && (model_learn >= c.learn_frames) && alpha[k] && largest && shoulders;
      m.bin_values[k].tone = 0;
      if (m.bin_values[k].peak) begin
        longint num;
        longint den;
        longint q;
        int ks;
        num = s_p1 - s_m1;
        den = 2 * (2 * s[k] - s_m1 - s_p1);
        q   = ((num < 0 ? -num : num) * 256) / den;
        if (q > 511) fail("model quotient past 9 bits");
        ks = (k >= 128) ? k - 256 : k;
        m.bin_values[k].tone = 16'(ks * 256 + int'(num < 0 ? -q : q));
        m.peak_bins.push_back(k);
      end
    end

    // Hot count and floor update, towards the five-bin sum held to 2 S until the peak tests start
    for (int k = 0; k < Points; k++) begin
      int hot;
      longint target;
      hot = m.bin_values[k].near ? ((model_hot[k] + 1 > 63) ? 63 : model_hot[k] + 1) : 0;
      m.bin_values[k].hot = hot;
      target = s[k];
      if (model_learn < 4 || model_learn < c.learn_frames) begin
        target = (s[(k+254)%256] + 2 * s[(k+255)%256] + 2 * s[k] + 2 * s[(k+1)%256] +
                  s[(k+2)%256]) >>> 3;
        if (target > 2 * s[k]) target = 2 * s[k];
      end
      if (model_learn == 3) begin
        model_floor[k] = target;
      end else if (model_learn >= 4) begin
        if (!(m.bin_values[k].near && hot <= c.freeze_max)) begin
          model_floor[k] = model_floor[k] + ((target - model_floor[k]) >>> c.floor_shift);
        end
      end
      model_hot[k] = hot;
    end

    begin
      power_row_t row;
      for (int k = 0; k < Points; k++) row[k] = m.bin_values[k].power;
      model_history.push_back(row);
      if (model_history.size() > 3) void'(model_history.pop_front());
    end
    model_learn = (model_learn == 255) ? 255 : model_learn + 1;
    model[f] = m;
  endfunction

  // MONITORS

  longint enabled_ticks = 0;
  bit late_at_tick[longint];
  longint tick_cycle[longint];
  longint frame_event_cycle = -1;
  longint hot_saturated = 0;
  longint lates = 0;
  longint markers = 0;
  longint peaks_out = 0;
  longint peak_events = 0;
  longint frame_events = 0;
  longint obs_frame_current = -1;
  int obs_next_bin = 0;
  longint marker_frame = -1;
  int marker_peak_index = 0;
  int found_peaks[longint][$];  // reported peak bins per frame
  int found_tones[longint][$];
  bit check_learning_status = 1'b1;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Ticks and the settings they take
      if (s_valid && s_ready) begin
        if (sent >= 255 && sent % FrameStep == FrameStep - 1) begin
          longint f;
          f = (sent - 255) / FrameStep;
          if (!tick) fail("ring tick missing");
          snapshot[f] = '{enable, cfg};
          if (enable) enabled_ticks++;
          if (!enable) restart_frames.push_back(f);
          late_at_tick[f] = late_event;
          tick_cycle[f]   = cycle;
          if (late_event) begin
            lates++;
            restart_frames.push_back(f);
          end
        end else if (late_event) begin
          fail("late event away from a tick");
        end
        sent++;
      end else if (late_event) begin
        fail("late event without a tick");
      end

      // Observation beats, in bin order, against the model
      if (obs_valid) begin
        model_bin_t b;
        if (obs_next_bin == 0) begin
          obs_frame_current = obs_frame;
          model_run(obs_frame_current);
        end
        if (obs_frame !== FrameW'(obs_frame_current)) fail("observed frame changed within a pass");
        if (obs_bin !== 8'(obs_next_bin))
          fail($sformatf("observed bin %0d, expected %0d", obs_bin, obs_next_bin));
        b = model[obs_frame_current].bin_values[obs_next_bin];
        if (obs_learn !== 8'(model[obs_frame_current].learn)) begin
          fail($sformatf(
               "frame %0d learning count %0d, expected %0d",
               obs_frame_current,
               obs_learn,
               model[obs_frame_current].learn
               ));
        end
        if (obs_xr !== 16'(b.xr) || obs_xi !== 16'(b.xi) || obs_power !== 32'(b.power) ||
            obs_sum !== PowerW'(b.sum) || obs_floor !== PowerW'(b.floor) || obs_hot !== 6'(b.hot) ||
            obs_alpha !== b.alpha || obs_near !== b.near || obs_peak !== b.peak ||
            obs_tone !== 16'(b.tone)) begin
          fail($sformatf(
               {
                 "frame %0d bin %0d: X %0d %0d P %0d S %0d F %0d H %0d a%b n%b p%b tone %0d, ",
                 "model X %0d %0d P %0d S %0d F %0d H %0d a%b n%b p%b tone %0d"
               },
               obs_frame_current,
               obs_next_bin,
               obs_xr,
               obs_xi,
               obs_power,
               obs_sum,
               obs_floor,
               obs_hot,
               obs_alpha,
               obs_near,
               obs_peak,
               obs_tone,
               b.xr,
               b.xi,
               b.power,
               b.sum,
               b.floor,
               b.hot,
               b.alpha,
               b.near,
               b.peak,
               b.tone
               ));
        end
        if (obs_hot == 6'd63) hot_saturated++;
        obs_next_bin = (obs_next_bin + 1) % Points;
      end

      // Peaks and markers leaving the FIFO
      if (peak_valid && peak_ready) begin
        if (peak.marker) begin
          if (marker_frame >= 0 && marker_peak_index != model[marker_frame].peak_bins.size()) begin
            fail($sformatf(
                 "frame %0d gave %0d peaks, expected %0d",
                 marker_frame,
                 marker_peak_index,
                 model[marker_frame].peak_bins.size()
                 ));
          end
          marker_frame = peak.frame;
          marker_peak_index = 0;
          markers++;
          if (!model.exists(marker_frame)) model_run(marker_frame);
        end else if (marker_frame < 0) begin
          fail("peak before the first frame marker");
        end else begin
          model_bin_t b;
          int k;
          peaks_out++;
          if (marker_peak_index >= model[marker_frame].peak_bins.size()) begin
            fail($sformatf("frame %0d: unexpected peak tone %0d", marker_frame, peak.tone));
          end else begin
            k = model[marker_frame].peak_bins[marker_peak_index];
            b = model[marker_frame].bin_values[k];
            if (peak.frame !== FrameW'(marker_frame) || peak.tone !== 16'(b.tone) || peak.power !== PowerW'(b.sum)) begin
              fail($sformatf(
                   "frame %0d peak %0d: frame %0d tone %0d power %0d, expected bin %0d tone %0d power %0d",
                   marker_frame,
                   marker_peak_index,
                   peak.frame,
                   peak.tone,
                   peak.power,
                   k,
                   b.tone,
                   b.sum
                   ));
            end
            found_peaks[marker_frame].push_back(k);
            found_tones[marker_frame].push_back(b.tone);
          end
          marker_peak_index++;
        end
      end

      if (peak_event) peak_events++;
      if (frame_event) begin
        frame_events++;
        frame_event_cycle = cycle;
        if (obs_next_bin != 0) fail("frame ended within a bin pass");
        if (check_learning_status) begin
          int next_learn;
          int needed;
          next_learn = model[obs_frame_current].learn + 1;
          if (next_learn > 255) next_learn = 255;
          needed = snapshot[obs_frame_current].cfg.learn_frames;
          if (needed < 4) needed = 4;
          if (learning !== (next_learn < needed))
            fail($sformatf("learning status %b after frame %0d", learning, obs_frame_current));
        end
      end
    end
  end

  // CYCLE MEASUREMENT

  // Taken from the engine state for the report only. The checks above use the ports alone.
  longint load_start = -1;
  localparam longint Unset = 64'h7fff_ffff_ffff_ffff;
  longint fft_cycles_min = Unset, fft_cycles_max = 0;
  longint bins_cycles_min = Unset, bins_cycles_max = 0;
  longint frame_cycles_min = Unset, frame_cycles_max = 0;
  longint phase_start = 0;
  logic [1:0] engine_last = '0;

  longint full_stalls = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      logic [1:0] engine_now;
      if (u_dut.push_valid && !u_dut.push_ready) full_stalls++;
      engine_now = u_dut.engine_q;
      if (engine_now != engine_last) begin
        if (engine_now == 2'd1) load_start = cycle;
        if (engine_now == 2'd2) begin
          longint d;
          d = cycle - load_start;
          if (d < fft_cycles_min) fft_cycles_min = d;
          if (d > fft_cycles_max) fft_cycles_max = d;
          phase_start = cycle;
        end
        if (engine_now == 2'd0 && engine_last == 2'd2) begin
          longint d;
          d = cycle - phase_start;
          if (d < bins_cycles_min) bins_cycles_min = d;
          if (d > bins_cycles_max) bins_cycles_max = d;
          d = cycle - load_start;
          if (d < frame_cycles_min) frame_cycles_min = d;
          if (d > frame_cycles_max) frame_cycles_max = d;
        end
      end
      engine_last = engine_now;
    end
  end

  // HELPERS

  function automatic scan_cfg_t default_cfg();
    scan_cfg_t c;
    c.alpha = 8'h50;
    c.beta = 8'h30;
    c.floor_shift = 4'd4;
    c.learn_frames = 8'h10;
    c.freeze_max = 8'd48;
    return c;
  endfunction

  task automatic wait_frames(longint frames);
    longint target;
    target = frame_events + frames;
    while (frame_events < target) @(posedge clk);
  endtask

  // Returns inside the tick cycle of frame f, after the input has offered its last sample
  task automatic wait_tick_cycle(longint f);
    forever begin
      @(negedge clk);
      #1;
      if (tick && tick_frame == FrameW'(f)) break;
    end
  endtask

  task automatic finish_test(string name);
    // Idle input, so no frame stays pending
    input_on = 1'b0;
    repeat (12000) @(posedge clk);
    hold_ready_low = 1'b0;
    ready_percent  = 100;
    repeat (20) @(posedge clk);
    if (peak_valid) fail("peaks left in the FIFO");
    if (markers + lates != enabled_ticks) begin
      fail($sformatf(
           "%0d enabled ticks but %0d frames processed and %0d late", enabled_ticks, markers, lates
           ));
    end
    if (frame_events != markers)
      fail($sformatf("%0d frame events, %0d markers", frame_events, markers));
    if (peak_events != peaks_out)
      fail($sformatf("%0d peak events, %0d peaks", peak_events, peaks_out));
    if (marker_frame >= 0 && marker_peak_index != model[marker_frame].peak_bins.size()) begin
      fail($sformatf(
           "last frame gave %0d peaks, expected %0d",
           marker_peak_index,
           model[marker_frame].peak_bins.size()
           ));
    end
    if (markers == 0) fail("no frame was processed");
    $display("tb_cbd_scanner: test %s, %0d samples, %0d frames, %0d late, %0d peaks, %0d errors",
             name, sent, markers, lates, peaks_out, errors);
    $display(
        "tb_cbd_scanner: cycles per frame %0d to %0d: load and FFT %0d to %0d, bin pass %0d to %0d, %0d full FIFO",
        frame_cycles_min, frame_cycles_max, fft_cycles_min, fft_cycles_max, bins_cycles_min,
        bins_cycles_max, full_stalls);
    if (errors != 0) $fatal(1, "tb_cbd_scanner: test %s failed", name);
    $finish;
  endtask

  // Peaks reported within three bins of a tone, split by whether they sit on the expected bins
  function automatic int count_peaks(int centre, int bin_low, int bin_high, output int others);
    int hits;
    hits   = 0;
    others = 0;
    foreach (found_peaks[f]) begin
      foreach (found_peaks[f][n]) begin
        int k;
        int distance;
        k = found_peaks[f][n];
        distance = (k - centre + 256) % 256;
        if (distance > 128) distance = 256 - distance;
        if (k >= bin_low && k <= bin_high) hits++;
        else if (distance <= 3) others++;
      end
    end
    return hits;
  endfunction

  function automatic int total_peaks(longint first_frame);
    int total;
    total = 0;
    foreach (found_peaks[f]) if (f >= first_frame) total += found_peaks[f].size();
    return total;
  endfunction

  // TESTS

  // One tone switched on after the floor is learned, checked for its bin and its offset. Noise
  // peaks elsewhere are left to the model comparison, because the peak tests allow them.
  task automatic test_tone(real bin, int peak_low, int peak_high, int tolerance);
    int hits;
    int others;
    int expected_tone;
    int centre;
    cfg = default_cfg();
    cfg.learn_frames = 8'd8;
    tones.push_back('{bin, 400.0, 12 * FrameStep, 64'd1 << 40});
    input_on = 1'b1;
    wait_frames(30);
    centre = peak_low;
    hits   = count_peaks(centre, peak_low, peak_high, others);
    if (hits < 15) fail($sformatf("tone at bin %f found in %0d frames", bin, hits));
    if (others != 0) fail($sformatf("%0d peaks beside the tone bin", others));
    expected_tone = $rtoi(bin * 256.0 + ((bin >= 0.0) ? 0.5 : -0.5));
    foreach (found_peaks[f]) begin
      foreach (found_peaks[f][n]) begin
        int error;
        if (found_peaks[f][n] >= peak_low && found_peaks[f][n] <= peak_high) begin
          error = int'(shortint'(found_tones[f][n] - expected_tone));
          if (error > tolerance || error < -tolerance) begin
            fail($sformatf(
                 "frame %0d tone %0d, true tone %0d", f, shortint'(found_tones[f][n]), expected_tone
                 ));
          end
        end
      end
    end
  endtask

  task automatic test_noise();
    cfg = default_cfg();
    input_on = 1'b1;
    wait_frames(34);
    if (total_peaks(0) != 0) fail($sformatf("%0d peaks in noise after learning", total_peaks(0)));
  endtask

  // A tone comes on during learning. Peaks appear exactly from L = learning frames. The setting
  // is changed inside a tick cycle (seen by that frame) and just after one (not seen), then the
  // scanner is restarted.
  task automatic test_learning();
    int others;
    longint first_peak;
    cfg = default_cfg();
    cfg.learn_frames = 8'd12;
    tones.push_back('{37.0, 400.0, 5 * FrameStep, 64'd1 << 40});
    input_on = 1'b1;
    wait_tick_cycle(9);
    cfg.learn_frames = 8'd10;
    wait_tick_cycle(10);
    @(posedge clk);
    #1 cfg.learn_frames = 8'd200;
    wait_tick_cycle(13);
    cfg.learn_frames = 8'd10;
    wait_frames(4);
    first_peak = -1;
    foreach (found_peaks[f]) begin
      if (found_peaks[f].size() > 0 && f < 10)
        fail($sformatf("peak in frame %0d during learning", f));
      if (found_peaks[f].size() > 0 && (f == 11 || f == 12))
        fail($sformatf("peak in frame %0d", f));
      foreach (found_peaks[f][n]) if (first_peak < 0 && found_peaks[f][n] == 37) first_peak = f;
    end
    if (first_peak != 10)
      fail($sformatf("tone first found in frame %0d, expected frame 10", first_peak));
    if (count_peaks(37, 37, 37, others) < 4 || others != 0) fail("tone not found at bin 37 alone");
    // Restart: disabled ticks, then learning from L = 0 with the tone already on
    enable = 1'b0;
    repeat (2 * FrameStep * sample_gap) @(posedge clk);
    enable = 1'b1;
    wait_frames(14);
  endtask

  // Input far above the scanner rate makes frames late, then the rate returns to normal
  task automatic test_late();
    cfg = default_cfg();
    cfg.learn_frames = 8'd6;
    tones.push_back('{-60.0, 300.0, 0, 64'd1 << 40});
    input_on = 1'b1;
    wait_frames(6);
    sample_gap = 8;
    repeat (40 * FrameStep * 8) @(posedge clk);
    sample_gap = 64;
    wait_frames(12);
    if (lates == 0) fail("no late frame at eight cycles a sample");
  endtask

  // Many tones and a slow allocator, so the bin pass waits on a full FIFO
  task automatic test_tones();
    real tone_bins[6] = '{-100.0, -41.5, -3.0, 20.25, 64.5, 110.0};
    cfg = default_cfg();
    cfg.learn_frames = 8'd6;
    foreach (tone_bins[n]) tones.push_back('{tone_bins[n], 350.0, 8 * FrameStep, 64'd1 << 40});
    input_on = 1'b1;
    ready_percent = 20;
    // In every other frame the allocator stops at the marker for longer than a bin pass
    fork
      forever begin
        @(posedge clk);
        if (peak_valid && peak.marker && peak.frame[0]) begin
          hold_ready_low = 1'b1;
          repeat (1500) @(posedge clk);
          hold_ready_low = 1'b0;
          while (peak_valid && peak.marker) @(posedge clk);
        end
      end
    join_none
    wait_frames(26);
    disable fork;
    hold_ready_low = 1'b0;
    if (total_peaks(0) < 60) fail($sformatf("%0d peaks for six tones", total_peaks(0)));
    if (full_stalls < 100)
      fail($sformatf("bin pass waited on a full FIFO for only %0d cycles", full_stalls));
  endtask

  // No noise at all, so floors of silent bins are zero and sums tie
  task automatic test_silence();
    int hits;
    int others;
    noise_sigma = 0.0;
    cfg = default_cfg();
    cfg.learn_frames = 8'd6;
    tones.push_back('{37.0, 400.0, 10 * FrameStep, 64'd1 << 40});
    tones.push_back('{-70.5, 300.0, 14 * FrameStep, 64'd1 << 40});
    input_on = 1'b1;
    wait_frames(24);
    hits = count_peaks(37, 37, 37, others);
    if (hits < 10) fail($sformatf("tone at bin 37 found in %0d frames", hits));
  endtask

  // A steady tone sinks into its floor once the freeze runs out. Then with the freeze at its
  // largest a second tone holds its floor, and its hot count saturates.
  task automatic test_freeze();
    int early;
    int late_hits;
    watchdog_cycles = 1_200_000;
    cfg = default_cfg();
    cfg.learn_frames = 8'd6;
    cfg.freeze_max = 8'd5;
    tones.push_back('{37.0, 400.0, 10 * FrameStep, 64'd1 << 40});
    input_on = 1'b1;
    wait_tick_cycle(40);
    cfg.freeze_max = 8'd255;
    tones.push_back('{-90.0, 400.0, 42 * FrameStep, 64'd1 << 40});
    wait_frames(76);
    early = 0;
    late_hits = 0;
    foreach (found_peaks[f]) begin
      foreach (found_peaks[f][n]) begin
        if (found_peaks[f][n] == 37 && f < 20) early++;
        if (found_peaks[f][n] == 37 && f >= 30)
          fail($sformatf("tone at bin 37 still a peak in frame %0d", f));
        if (found_peaks[f][n] == 166 && f >= 100) late_hits++;
      end
    end
    if (early < 3) fail($sformatf("tone at bin 37 found in %0d early frames", early));
    if (late_hits < 15)
      fail($sformatf("frozen tone at bin 166 found in %0d of the last frames", late_hits));
    if (hot_saturated == 0) fail("no hot count reached 63");
  endtask

  // The tick of frame T falls in the very cycle in which the pending frame T - 1 starts, which
  // is not late
  task automatic test_late_edge();
    longint target;
    cfg = default_cfg();
    cfg.learn_frames = 8'd6;
    tones.push_back('{50.0, 300.0, 0, 64'd1 << 40});
    input_on = 1'b1;
    wait_frames(3);
    sample_gap = 8;
    for (int round = 0; round < 3; round++) begin
      longint done_cycle;
      wait_frames(1);
      // The engine has just started a frame and takes longer than several frames of input
      target = (sent - 255) / FrameStep + 3;
      hold_before = target * FrameStep + 255;
      // The event is read at the edge that ends its cycle, before the monitor counts it
      do @(posedge clk); while (!frame_event);
      hold_before = -1;
      #1 done_cycle = frame_event_cycle;
      // Released in the cycle after the last bin, so the tick meets the start
      repeat (4) @(posedge clk);
      if (!late_at_tick.exists(target)) begin
        fail($sformatf("no tick for frame %0d", target));
      end else begin
        if (tick_cycle[target] != done_cycle + 1)
          fail($sformatf(
               "tick of frame %0d in cycle %0d, frame event in %0d",
               target,
               tick_cycle[target],
               done_cycle
               ));
        if (late_at_tick[target])
          fail($sformatf(
               "tick of frame %0d counted late at the start of frame %0d", target, target - 1));
      end
    end
    sample_gap = 64;
    wait_frames(6);
    if (!model.exists(target - 1)) fail($sformatf("frame %0d not processed", target - 1));
  endtask

  // MAIN

  initial begin
    string test;
    longint unsigned watchdog;
    if (!$value$plusargs("test=%s", test)) test = "tone-centre";
    enable = 1'b1;
    cfg = default_cfg();
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    case (test)
      "tone-centre": test_tone(37.0, 37, 37, 32);
      "tone-between": test_tone(-20.5, 235, 236, 48);
      "noise": test_noise();
      "learning": test_learning();
      "late": begin
        check_learning_status = 1'b0;
        test_late();
      end
      "silence": test_silence();
      "freeze": test_freeze();
      "late-edge": begin
        check_learning_status = 1'b0;
        test_late_edge();
      end
      "tones": begin
        check_learning_status = 1'b0;
        test_tones();
      end
      default: $fatal(1, "tb_cbd_scanner: unknown test %s", test);
    endcase
    finish_test(test);
  end

  initial begin
    do @(posedge clk); while (cycle < watchdog_cycles);
    $fatal(1, "tb_cbd_scanner: watchdog after %0d cycles", watchdog_cycles);
  end

  // The register unit's snapshot, taken at the tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_enable <= 1'b0;
      snap_cfg    <= '0;
    end else if (tick) begin
      snap_enable <= enable;
      snap_cfg    <= cfg;
    end
  end

  // BIN PASS, READ FROM INSIDE THE SCANNER

  `define CBD_SCANNER_INST u_dut
  `include "dv/unit/scanner/cbd_scanner_bin_pass.svh"
  `undef CBD_SCANNER_INST

endmodule
