// Self-checking testbench of the allocator against a frame-level model of the tone table.

module tb_cbd_allocator;

  timeunit 1ns; timeprecision 1ps;
  localparam int unsigned MaxErrors = 20;  // ahead of the simulator's own limit of 200

  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned CyclesPerSample = 4;
  localparam int unsigned MaxFrames = 1024;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned NumContexts = cbd_pkg::DefaultCfg.num_contexts;
  localparam int unsigned NumEntries = NumContexts + cbd_pkg::DefaultCfg.num_untracked;
  localparam int unsigned NumSegments = cbd_pkg::DefaultCfg.num_segments;
  localparam int unsigned ExpiredW = $clog2(NumEntries + 1);
  localparam int ConfirmSightings4800 = 10;  // C
  localparam int ConfirmSightingsNear2400 = 14;  // 4,800 baud within line reach of a 2,400-baud segment
  localparam int ConfirmSightings2400 = 16;
  localparam int LineReach = 1024;  // 1,200 Hz
  localparam int ConfirmWindow = 24;  // frames from the first sighting
  localparam int SightingMax = 31;
  localparam int ScreenReach4800 = 2816;  // 3,300 Hz
  localparam int ScreenReach2400 = 1408;
  localparam int BurstHead = 192;  // carrier, preamble and UW symbols
  localparam int ScreenTail = 6;  // frames past the burst's last symbol
  localparam int LongestPayload = 2048;
  localparam int NumScreens = 48;
  localparam int AgeTracked = 6;  // frames without a sighting that a tracked entry outlives
  localparam int AgeOther = 2;

  // SETTINGS AS SOFTWARE WROTE THEM

  typedef struct {
    bit enable;
    int low;
    int high;
    int mode;
    int rate;
    int payload;
  } segment_s;

  typedef struct {
    bit       alloc_enable;
    int       radius;
    int       guard;
    segment_s segment[NumSegments];
    int       uw;
    int       pilot;
    int       sync_thr;
    int       uw_limit;
    int       loop_kp[2][3];         // rate, then carrier acquisition, carrier tracking, timing
    int       loop_ki[2][3];
  } settings_s;

  typedef struct {
    int     ctx;
    longint start;
    int     tone;
    int     segment;
    int     mode;
    int     rate;
    int     payload;
    int     frame;    // confirmation frame, relative
  } token_s;

  typedef struct {
    int peaks;
    int detections;
    int merges;
    int out_of_band;
    int drops;
    int ignored;
    int expired;
    int tone_full;
  } counts_s;

  // MODEL

  // The tone table and the screen table as the spec states them, with whole frame numbers and
  // stamps
  class alloc_model;
    typedef enum int {
      Free,
      Pending,
      Tracked,
      Dropped,
      Ignored
    } state_e;

    state_e    state        [  NumEntries];
    int        tone         [  NumEntries];
    longint    power        [  NumEntries];
    int        sightings    [  NumEntries];
    bit        near_slow    [  NumEntries];
    longint    first        [  NumEntries];
    longint    last         [  NumEntries];
    longint    estimate     [  NumEntries];
    int        rate         [  NumEntries];
    int        owner        [  NumEntries];  // context of a tracked entry
    bit        loaded       [  NumEntries];  // has reached C sightings
    bit        screen_used  [  NumScreens];
    int        screen_tone  [  NumScreens];
    longint    screen_power [  NumScreens];
    int        screen_rate  [  NumScreens];
    longint    screen_end   [  NumScreens];  // E
    bit        busy         [ NumContexts];
    int        screened_peaks;  // not a counter of the block
    int        screens_loaded;  // not a counter of the block
    int        screens_missed;  // sighted C times with no free screen, not a counter of the block
    int        release_ctx  [           $];
    longint    release_stamp[           $];
    settings_s now;
    longint    frame;
    counts_s   counts;
    token_s    tokens       [           $];
    longint    frame_base;

    function void reset(longint base);
      foreach (state[e]) state[e] = Free;
      foreach (screen_used[k]) screen_used[k] = 1'b0;
      foreach (busy[c]) busy[c] = 1'b0;
      screened_peaks = 0;
      screens_loaded = 0;
      screens_missed = 0;
      release_ctx.delete();
      release_stamp.delete();
      tokens.delete();
      counts = '{default: 0};
      now = '{default: 0};
      frame = 0;
      frame_base = base;
    endfunction

    // Frames from the first sighting to the burst's last symbol, pilot blocks included
    function longint burst_frames(int rate_value, int payload);
      longint symbols;
      longint samples;
      symbols = BurstHead + payload + 16 * ((payload - 1) >>> 8);
      samples = symbols * ((rate_value == 0) ? 32 : 16);
      return (samples + 127) / 128;
    endfunction

    function int lookup(int tone_value);
      for (int s = 0; s < NumSegments; s++) begin
        if (now.segment[s].enable && tone_value >= now.segment[s].low &&
            tone_value <= now.segment[s].high) begin
          return s;
        end
      end
      return -1;
    endfunction

    function int screens_in_use();
      int n = 0;
      foreach (screen_used[k]) n += screen_used[k];
      return n;
    endfunction

    // Lowest free screen, to the end of the burst its segment describes, or of the longest burst
    // at the entry's own rate when the tone has left every segment. With none free, no screen.
    function void load_screen(int e, int band_now);
      int payload;
      int slot;
      int screen_rate_value;
      // The C-th sighting marks the entry whether or not a screen is free
      loaded[e] = 1'b1;
      slot = -1;
      for (int k = NumScreens - 1; k >= 0; k--) if (!screen_used[k]) slot = k;
      if (slot < 0) begin
        screens_missed++;
        return;
      end
      payload = LongestPayload;
      screen_rate_value = rate[e];
      if (band_now >= 0) begin
        payload = now.segment[band_now].payload;
        screen_rate_value = now.segment[band_now].rate;
      end
      loaded[e] = 1'b1;
      screens_loaded++;
      screen_used[slot] = 1'b1;
      screen_tone[slot] = tone[e];
      screen_power[slot] = power[e];
      screen_rate[slot] = screen_rate_value;
      screen_end[slot] = first[e] + burst_frames(screen_rate_value, payload) + ScreenTail;
    endfunction

    // Lowest-numbered entry within the radius
    function int merge_pick(int tone_value);
      for (int e = 0; e < NumEntries; e++) begin
        int distance;
        if (state[e] == Free) continue;
        distance = (tone_value > tone[e]) ? tone_value - tone[e] : tone[e] - tone_value;
        if (distance <= now.radius) return e;
      end
      return -1;
    endfunction

    function bit screened(int tone_value, longint power_value);
      for (int k = 0; k < NumScreens; k++) begin
        int reach;
        int distance;
        if (!screen_used[k]) continue;
        reach = (screen_rate[k] == 0) ? ScreenReach2400 : ScreenReach4800;
        distance = (tone_value > screen_tone[k]) ? tone_value - screen_tone[k] :
            screen_tone[k] - tone_value;
        if (distance <= reach && 4 * power_value < screen_power[k]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void release_context(int ctx, longint stamp);
      release_ctx.push_back(ctx);
      release_stamp.push_back(stamp);
    endfunction

    function void marker(longint f, settings_s settings);
      int keep_ctx[$];
      longint keep_stamp[$];
      foreach (release_ctx[i]) begin
        if (release_stamp[i] < 128 * f + 256) begin
          busy[release_ctx[i]] = 1'b0;
          for (int e = 0; e < NumEntries; e++) begin
            if (state[e] == Tracked && owner[e] == release_ctx[i]) state[e] = Dropped;
          end
        end else begin
          keep_ctx.push_back(release_ctx[i]);
          keep_stamp.push_back(release_stamp[i]);
        end
      end
      release_ctx   = keep_ctx;
      release_stamp = keep_stamp;
      for (int e = 0; e < NumEntries; e++) begin
        if (state[e] == Free) continue;
        if (f - last[e] > ((state[e] == Tracked) ? AgeTracked : AgeOther)) begin
          if (state[e] == Pending) counts.expired++;
          state[e] = Free;
        end
      end
      for (int k = 0; k < NumScreens; k++) if (screen_used[k] && f > screen_end[k]) screen_used[k] = 1'b0;
      now   = settings;
      frame = f;
    endfunction

    function void peak(int tone_value, longint power_value);
      int band;
      int hit;
      counts.peaks++;
      band = lookup(tone_value);
      if (band < 0) begin
        counts.out_of_band++;
        return;
      end
      hit = merge_pick(tone_value);
      // A screened peak only refreshes the last sighting of the entry the merge would pick
      if (screened(tone_value, power_value)) begin
        screened_peaks++;
        if (hit >= 0) last[hit] = frame;
        return;
      end
      if (hit >= 0) begin
        int needed;
        bit counting;
        counts.merges++;
        // An IGNORED entry below C sightings counts them as a PENDING one does
        counting = state[hit] == Pending || (state[hit] == Ignored && !loaded[hit]);
        // One sighting a frame, however many peaks merge
        if (counting && last[hit] != frame && sightings[hit] < SightingMax) begin
          sightings[hit]++;
        end
        last[hit] = frame;
        if (counting && power_value > power[hit]) begin
          tone[hit]  = tone_value;
          power[hit] = power_value;
        end
        if (!counting) return;
        needed = (rate[hit] == 0) ? ConfirmSightings2400 :
            near_slow[hit] ? ConfirmSightingsNear2400 : ConfirmSightings4800;
        if (sightings[hit] == needed && frame - first[hit] < ConfirmWindow) begin
          int band_now;
          band_now = lookup(tone[hit]);
          load_screen(hit, band_now);
          if (state[hit] == Ignored) return;
          if (!now.alloc_enable || band_now < 0) begin
            state[hit] = Ignored;
            counts.ignored++;
          end else begin
            int ctx;
            counts.detections++;
            ctx = -1;
            for (int c = NumContexts - 1; c >= 0; c--) if (!busy[c]) ctx = c;
            if (ctx < 0) begin
              state[hit] = Dropped;
              counts.drops++;
            end else begin
              token_s token;
              longint start;
              state[hit] = Tracked;
              owner[hit] = ctx;
              busy[ctx] = 1'b1;
              start = estimate[hit];
              if (128 * frame - 7424 > start) start = 128 * frame - 7424;
              if (start < 0) start = 0;
              token.ctx = ctx;
              token.start = start;
              token.tone = tone[hit];
              token.segment = band_now;
              token.mode = now.segment[band_now].mode;
              token.rate = now.segment[band_now].rate;
              token.payload = now.segment[band_now].payload;
              token.frame = int'(frame - frame_base);
              tokens.push_back(token);
            end
          end
        end
        return;
      end
      for (int e = 0; e < NumEntries; e++) begin
        if (state[e] == Free) begin
          state[e] = now.alloc_enable ? Pending : Ignored;
          if (!now.alloc_enable) counts.ignored++;
          tone[e] = tone_value;
          power[e] = power_value;
          sightings[e] = 1;
          loaded[e] = 1'b0;
          owner[e] = -1;
          near_slow[e] = 1'b0;
          for (int s = 0; s < NumSegments; s++) begin
            if (now.segment[s].enable && now.segment[s].rate == 0 &&
                tone_value >= now.segment[s].low - LineReach - now.radius &&
                tone_value <= now.segment[s].high + LineReach + now.radius) begin
              near_slow[e] = 1'b1;
            end
          end
          first[e] = frame;
          last[e] = frame;
          estimate[e] = 128 * (frame - 3) - now.guard;
          rate[e] = now.segment[band].rate;
          return;
        end
      end
      counts.tone_full++;
    endfunction

    function int busy_count();
      int n = 0;
      foreach (busy[c]) n += busy[c];
      return n;
    endfunction
  endclass

  // DUT

  logic                                         clk = 1'b0;
  logic                                         rst_n;  // X until the first reset, whose edge resets every bank
  logic                   [cbd_pkg::CountW-1:0] write_count;
  logic                                         peak_valid;
  logic                                         peak_ready;
  cbd_pkg::peak_t                               peak;
  logic                                         release_valid;
  logic                   [  cbd_pkg::CtxW-1:0] release_ctx;
  logic                                         alloc_enable;
  logic                   [                9:0] merge_radius;
  logic                   [               12:0] guard;
  cbd_pkg::segment_t      [    NumSegments-1:0] segments;
  cbd_pkg::burst_cfg_t    [                1:0] burst_cfg;
  logic                                         token_valid;
  logic                                         token_ready;
  cbd_pkg::token_t                              token;
  logic                   [    NumContexts-1:0] busy;
  cbd_pkg::front_events_t                       events;
  logic                   [       ExpiredW-1:0] expired_count;
  logic                                         quiescent;

  cbd_allocator u_dut (
      .clk_i          (clk),
      .free_clk_i     (clk),
      .test_en_i      (1'b0),
      .rst_ni         (rst_n),
      .write_count_i  (write_count),
      .peak_valid_i   (peak_valid),
      .peak_ready_o   (peak_ready),
      .peak_i         (peak),
      .release_valid_i(release_valid),
      .release_ctx_i  (release_ctx),
      .last_word_i    (release_valid),
      .alloc_enable_i (alloc_enable),
      .merge_radius_i (merge_radius),
      .guard_i        (guard),
      .segments_i     (segments),
      .burst_cfg_i    (burst_cfg),
      .token_valid_o  (token_valid),
      .token_ready_i  (token_ready),
      .token_o        (token),
      .busy_o         (busy),
      .events_o       (events),
      .expired_count_o(expired_count),
      .quiescent_o    (quiescent),
      .enable_o       ()
  );

  always #(ClockPeriod / 2) clk = ~clk;

  assign write_count = count;

  // TESTBENCH STATE

  alloc_model model;
  settings_s  written;  // registers as software left them
  settings_s  snapshot;  // taken at the latest tick
  settings_s  history                                     [MaxFrames];
  typedef struct {
    int     tone;
    longint power;
  } sighting_s;

  sighting_s frame_peaks                              [MaxFrames] [$];
  bit        frame_skipped                            [MaxFrames];
  longint    frame_base;
  longint    count;
  int        phase;
  longint    cycle;
  int        ticked;  // relative frames ticked so far
  int        errors;
  int        max_errors;  // MaxErrors unless +MAX_ERRORS gives more
  int        checks;
  string     test_name;

  typedef struct {
    bit     marker;
    longint frame;
    int     tone;
    longint power;
  } item_s;

  item_s   scan_queue                                                      [          $];
  int      peak_gap_percent;
  int      token_ready_percent;
  longint  token_block_until;  // no token is taken before this count

  // Record unit: releases after a delay, or at a given count
  bit      auto_release;
  int      release_delay_min;
  int      release_delay_max;
  int      manual_ctx                                                      [          $];
  longint  manual_count                                                    [          $];
  int      pending_ctx                                                     [          $];
  longint  pending_cycle                                                   [          $];
  longint  release_stamps                                                  [NumContexts];

  counts_s seen;
  int      frame_busy;  // cycles the allocator worked in the current frame
  int      frame_busy_max;
  token_s  taken                                                           [          $];
  int      expiry_pulses                                                   [          $];

  // SETTINGS TO PORTS

  always_comb begin
    alloc_enable = snapshot.alloc_enable;
    merge_radius = 10'(snapshot.radius);
    guard = 13'(snapshot.guard);
    for (int s = 0; s < NumSegments; s++) begin
      segments[s].low = 16'(snapshot.segment[s].low);
      segments[s].high = 16'(snapshot.segment[s].high);
      segments[s].mode = cbd_pkg::mode_e'(snapshot.segment[s].mode);
      segments[s].rate = cbd_pkg::rate_e'(snapshot.segment[s].rate);
      segments[s].payload_len = 12'(snapshot.segment[s].payload);
      segments[s].enable = snapshot.segment[s].enable;
    end
    for (int r = 0; r < 2; r++) begin
      burst_cfg[r] = '0;
      burst_cfg[r].rate = cbd_pkg::rate_e'(r);
      burst_cfg[r].uw = 32'(snapshot.uw);
      burst_cfg[r].pilot = 16'(snapshot.pilot);
      burst_cfg[r].uw_thr = 8'(snapshot.sync_thr);
      burst_cfg[r].pilot_thr = 8'(snapshot.sync_thr >> 8);
      burst_cfg[r].loss_thr = 8'(snapshot.sync_thr >> 16);
      burst_cfg[r].uw_limit = 12'(snapshot.uw_limit);
      burst_cfg[r].loops.carrier_acq.kp = 16'(snapshot.loop_kp[r][0]);
      burst_cfg[r].loops.carrier_acq.ki = 16'(snapshot.loop_ki[r][0]);
      burst_cfg[r].loops.carrier_trk.kp = 16'(snapshot.loop_kp[r][1]);
      burst_cfg[r].loops.carrier_trk.ki = 16'(snapshot.loop_ki[r][1]);
      burst_cfg[r].loops.timing.kp = 16'(snapshot.loop_kp[r][2]);
      burst_cfg[r].loops.timing.ki = 16'(snapshot.loop_ki[r][2]);
    end
  end

  function automatic settings_s default_settings();
    settings_s s;
    s = '{default: 0};
    s.alloc_enable = 1'b1;
    s.radius = 384;
    s.guard = 256;
    for (int i = 0; i < NumSegments; i++) begin
      s.segment[i] = '{enable: 1'b0, low: 0, high: 0, mode: 0, rate: 0, payload: 2048};
    end
    s.segment[0] = '{enable: 1'b1, low: -30000, high: 30000, mode: 1, rate: 1, payload: 1000};
    s.uw = 32'h1ACF_FC1D;
    s.pilot = 16'h396C;
    s.sync_thr = 32'h0018_3060;
    s.uw_limit = 288;
    s.loop_kp = '{'{'h322, 'h21E, 'h10F}, '{'h322, 'h112, 'h10F}};
    s.loop_ki = '{'{'h201, 'hE7, 'h74}, '{'h201, 'h3B, 'h74}};
    return s;
  endfunction

  // CHECKS

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", test_name, message);
    if (errors >= max_errors) $fatal(1, "tb_cbd_allocator: too many failed checks");
  endfunction

  function automatic void check_token(token_s expected);
    settings_s s;
    int r;
    checks++;
    s = history[expected.frame];
    r = expected.rate;
    if (token.kind != cbd_pkg::TokInit || token.ctx != 5'(expected.ctx) ||
        token.start != 64'(expected.start) || token.freq != {16'(expected.tone), 16'd0} ||
        token.void_job != 1'b0 || token.cfg.mode != cbd_pkg::mode_e'(expected.mode) ||
        token.cfg.rate != cbd_pkg::rate_e'(r) || token.cfg.segment != 2'(expected.segment) ||
        token.cfg.payload_len != 12'(expected.payload) || token.cfg.uw != 32'(s.uw) ||
        token.cfg.pilot != 16'(s.pilot) || token.cfg.uw_thr != 8'(s.sync_thr) ||
        token.cfg.pilot_thr != 8'(s.sync_thr >> 8) || token.cfg.loss_thr != 8'(s.sync_thr >> 16) ||
        token.cfg.uw_limit != 12'(s.uw_limit) ||
        token.cfg.loops.carrier_acq.kp != 16'(s.loop_kp[r][0]) ||
        token.cfg.loops.carrier_acq.ki != 16'(s.loop_ki[r][0]) ||
        token.cfg.loops.carrier_trk.kp != 16'(s.loop_kp[r][1]) ||
        token.cfg.loops.carrier_trk.ki != 16'(s.loop_ki[r][1]) ||
        token.cfg.loops.timing.kp != 16'(s.loop_kp[r][2]) ||
        token.cfg.loops.timing.ki != 16'(s.loop_ki[r][2])) begin
      fail($sformatf(
           "token ctx %0d start %0d freq %h seg %0d mode %0d rate %0d len %0d, expected ctx %0d start %0d tone %0d seg %0d mode %0d rate %0d len %0d",
           token.ctx,
           token.start,
           token.freq,
           token.cfg.segment,
           token.cfg.mode,
           token.cfg.rate,
           token.cfg.payload_len,
           expected.ctx,
           expected.start,
           expected.tone,
           expected.segment,
           expected.mode,
           expected.rate,
           expected.payload
           ));
    end
  endfunction

  function automatic string counts_text(counts_s c);
    return $sformatf(
        "peak %0d det %0d merge %0d oob %0d drop %0d ign %0d exp %0d full %0d",
        c.peaks,
        c.detections,
        c.merges,
        c.out_of_band,
        c.drops,
        c.ignored,
        c.expired,
        c.tone_full
        );
  endfunction

  function automatic void check_state(string where);
    logic [NumContexts-1:0] expected_busy;
    checks++;
    for (int c = 0; c < NumContexts; c++) expected_busy[c] = model.busy[c];
    if (busy !== expected_busy) begin
      fail($sformatf("%s: busy %h, expected %h", where, busy, expected_busy));
    end
    if (seen != model.counts) begin
      fail($sformatf("%s: events %s, expected %s", where, counts_text(seen),
                     counts_text(model.counts)));
    end
  endfunction

  // CLOCKED DRIVERS AND MONITORS

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "%s: watchdog after %0d cycles", test_name, cycle);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_valid    <= 1'b0;
      peak          <= '0;
      release_valid <= 1'b0;
      release_ctx   <= '0;
      token_ready   <= 1'b0;
    end else begin
      // Monitors see the values of the cycle that ends at this edge
      if (release_valid) begin
        model.release_context(int'(release_ctx), count);
        release_stamps[release_ctx] = count;
      end
      if (peak_valid && peak_ready) begin
        item_s item;
        item = scan_queue.pop_front();
        if (item.marker) begin
          model.marker(item.frame, history[item.frame-frame_base]);
        end else begin
          model.peak(item.tone, item.power);
        end
      end
      if (token_valid && token_ready) begin
        token_s expected;
        if (model.tokens.size() == 0) begin
          fail($sformatf("unexpected token for context %0d", token.ctx));
        end else begin
          expected = model.tokens.pop_front();
          check_token(expected);
          taken.push_back(expected);
          if (auto_release) begin
            pending_ctx.push_back(expected.ctx);
            pending_cycle.push_back(cycle + $urandom_range(release_delay_max, release_delay_min));
          end
        end
      end
      seen.peaks += events.peak;
      seen.detections += events.detection;
      seen.merges += events.merge;
      seen.out_of_band += events.out_of_band;
      seen.drops += events.drop;
      seen.ignored += events.ignored;
      seen.tone_full += events.tone_full;
      if (events.expired) begin
        seen.expired += int'(expired_count);
        expiry_pulses.push_back(int'(expired_count));
      end
      if (!events.expired && expired_count != '0) begin
        fail("expired count without its event");
      end

      if (!quiescent) frame_busy++;

      // Sample count and frame tick
      if (phase == CyclesPerSample - 1) begin
        phase <= 0;
        count <= count + 1;
        if (count % 128 == 127 && count >= 255 + frame_base * 128) begin
          longint f;
          f = (count - 255) / 128;
          snapshot = written;
          history[f-frame_base] = written;
          ticked = int'(f - frame_base) + 1;
          if (frame_busy > frame_busy_max) frame_busy_max = frame_busy;
          frame_busy = 0;
          if (quiescent && scan_queue.size() == 0 && !peak_valid) begin
            check_state($sformatf("frame %0d", f - frame_base));
          end
          if (!frame_skipped[f-frame_base]) begin
            sighting_s sightings[$];
            scan_queue.push_back('{marker: 1'b1, frame: f, tone: 0, power: 0});
            sightings = frame_peaks[f-frame_base];
            sightings.sort() with (((item.tone + 128) >>> 8) & 255);
            foreach (sightings[i]) begin
              scan_queue.push_back('{marker: 1'b0, frame: f, tone: sightings[i].tone,
                                   power: sightings[i].power});
            end
          end
        end
      end else begin
        phase <= phase + 1;
      end

      // Scanner
      // The item on the port stays at the head of the queue until it is taken
      if (!peak_valid || peak_ready) begin
        if (scan_queue.size() != 0 && $urandom_range(99) >= peak_gap_percent) begin
          item_s next;
          next = scan_queue[0];
          peak_valid  <= 1'b1;
          peak.marker <= next.marker;
          peak.frame  <= 32'(next.frame);
          peak.tone   <= 16'(next.tone);
          peak.power  <= 34'(next.power);
        end else begin
          peak_valid <= 1'b0;
          peak <= 'x;
        end
      end

      token_ready   <= (count >= token_block_until) && ($urandom_range(99) < token_ready_percent);

      // Record unit, one release a cycle
      release_valid <= 1'b0;
      if (manual_ctx.size() != 0 && count >= manual_count[0]) begin
        release_valid <= 1'b1;
        release_ctx   <= 5'(manual_ctx.pop_front());
        void'(manual_count.pop_front());
      end else if (pending_ctx.size() != 0 && cycle >= pending_cycle[0]) begin
        release_valid <= 1'b1;
        release_ctx   <= 5'(pending_ctx.pop_front());
        void'(pending_cycle.pop_front());
      end
    end
  end

  // TEST HELPERS

  task automatic start_test(string name, longint first_count = 0);
    test_name = name;
    rst_n = 1'b0;
    frame_base = first_count / 128;
    count = first_count;
    phase = 0;
    ticked = 0;
    written = default_settings();
    snapshot = default_settings();
    foreach (frame_peaks[f]) frame_peaks[f].delete();
    foreach (frame_skipped[f]) frame_skipped[f] = 1'b0;
    foreach (history[f]) history[f] = default_settings();
    scan_queue.delete();
    manual_ctx.delete();
    manual_count.delete();
    pending_ctx.delete();
    pending_cycle.delete();
    taken.delete();
    expiry_pulses.delete();
    seen = '{default: 0};
    frame_busy = 0;
    frame_busy_max = 0;
    auto_release = 1'b0;
    release_delay_min = 200;
    release_delay_max = 3000;
    peak_gap_percent = 20;
    token_ready_percent = 80;
    token_block_until = 0;
    model.reset(frame_base);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  localparam longint DefaultPower = 1000;

  function automatic void add_peak(int f, int tone, longint power = DefaultPower);
    frame_peaks[f].push_back('{tone: tone, power: power});
  endfunction

  function automatic void add_carrier(int tone, int first, int last, int step = 1,
                                      longint power = DefaultPower);
    for (int f = first; f <= last; f += step) add_peak(f, tone, power);
  endfunction

  task automatic wait_frame(int f);
    while (ticked <= f) @(posedge clk);
  endtask

  // Runs until every frame up to `last` is processed, then checks busy set and events
  task automatic finish_test(int last);
    wait_frame(last + 1);
    repeat (20) @(posedge clk);
    while (!(quiescent && scan_queue.size() == 0 && !peak_valid)) @(posedge clk);
    repeat (4) @(posedge clk);
    check_state("end");
    if (model.tokens.size() != 0) begin
      fail($sformatf("%0d expected tokens never sent", model.tokens.size()));
    end
    $display(
        "%s: %0d tokens, %0d detections, %0d drops, %0d expired, busy %0d, at most %0d cycles a frame, %0d peaks screened and %0d screens loaded by the model",
        test_name, taken.size(), seen.detections, seen.drops, seen.expired, $countones(busy),
        frame_busy_max, model.screened_peaks, model.screens_loaded);
  endtask

  function automatic void expect_equal(string what, longint value, longint expected);
    checks++;
    if (value != expected) fail($sformatf("%s is %0d, expected %0d", what, value, expected));
  endfunction

  // Block events and model counts, both against the expected outcome
  function automatic void expect_events(counts_s expected);
    checks += 2;
    if (seen != expected) begin
      fail($sformatf("events %s, expected %s", counts_text(seen), counts_text(expected)));
    end
    if (model.counts != expected) begin
      fail($sformatf("model counts %s, expected %s", counts_text(model.counts),
                     counts_text(expected)));
    end
  endfunction

  function automatic int tone_of_bin(int bin);
    return bin * 256;
  endfunction

  // TESTS

  // Thirty-two tones three bins apart start together and all take a context
  task automatic test_thirty_two_tones();
    int order[$];
    start_test("thirty_two_tones");
    // Peaks back to back and every token taken at once, for the cycle count
    peak_gap_percent = 0;
    token_ready_percent = 100;
    for (int i = 0; i < 32; i++) add_carrier(tone_of_bin(-48 + 3 * i), 10, 30);
    finish_test(40);
    expect_equal("detections", seen.detections, 32);
    expect_equal("tokens", taken.size(), 32);
    expect_equal("drops", seen.drops, 0);
    expect_equal("busy contexts", $countones(busy), 32);
    // Contexts go out in bin order of the confirmation frame: positive bins first
    for (int i = 16; i < 32; i++) order.push_back(tone_of_bin(-48 + 3 * i));
    for (int i = 0; i < 16; i++) order.push_back(tone_of_bin(-48 + 3 * i));
    foreach (taken[i]) begin
      expect_equal($sformatf("context of token %0d", i), taken[i].ctx, i);
      expect_equal($sformatf("tone of token %0d", i), taken[i].tone, order[i]);
      expect_equal($sformatf("frame of token %0d", i), taken[i].frame, 10 + ConfirmSightings4800 - 1);
    end
  endtask

  // A 33rd burst finds every context busy: one drop, no token, and its lines expire quietly
  task automatic test_drop_thirty_third();
    int dropped_tone;
    start_test("drop_thirty_third");
    for (int i = 0; i < 33; i++) add_carrier(tone_of_bin(-48 + 3 * i), 10, 30);
    dropped_tone = tone_of_bin(-3);  // last in bin order
    finish_test(45);
    expect_equal("detections", seen.detections, 33);
    expect_equal("drops", seen.drops, 1);
    expect_equal("tokens", taken.size(), 32);
    foreach (taken[i]) begin
      if (taken[i].tone == dropped_tone) fail("the dropped tone got a token");
    end
    expect_equal("expired", seen.expired, 0);
    expect_equal("balance", seen.detections, 0 + seen.drops + $countones(busy));
  endtask

  // Preamble lines at f +- Rs/2 seen in fewer than C frames are never confirmed
  task automatic test_preamble_lines();
    start_test("preamble_lines");
    written.segment[1] = '{
        enable: 1'b1,
        low: -30000,
        high: -12000,
        mode: 0,
        rate: 0,
        payload: 500
    };
    written.segment[0] = '{
        enable: 1'b1,
        low: -11999,
        high: 30000,
        mode: 1,
        rate: 1,
        payload: 1000
    };
    // 4,800 baud: carrier for 16 frames, then lines 8 bins away for C - 1 frames
    add_carrier(2000, 10, 25);
    add_carrier(2000 - 2048, 26, 25 + ConfirmSightings4800 - 1);
    add_carrier(2000 + 2048, 26, 25 + ConfirmSightings4800 - 1);
    // 2,400 baud: carrier for 32 frames, then lines 4 bins away for C - 1 frames
    add_carrier(-20000, 10, 41);
    add_carrier(-20000 - 1024, 42, 41 + ConfirmSightings2400 - 1);
    add_carrier(-20000 + 1024, 42, 41 + ConfirmSightings2400 - 1);
    // Boundary: a tone seen in C - 1 frames stays pending, one seen in C frames is confirmed
    add_carrier(9000, 60, 60 + ConfirmSightings4800 - 2);
    add_carrier(12000, 60, 60 + ConfirmSightings4800 - 1);
    add_carrier(-15000, 60, 60 + ConfirmSightings2400 - 2);
    add_carrier(-18000, 60, 60 + ConfirmSightings2400 - 1);
    finish_test(85);
    expect_equal("detections", seen.detections, 4);
    expect_equal("expired", seen.expired, 6);
    foreach (taken[i]) begin
      if (taken[i].tone != 2000 && taken[i].tone != -20000 && taken[i].tone != 12000 &&
          taken[i].tone != -18000)
        fail($sformatf("tone %0d confirmed", taken[i].tone));
    end
  endtask

  // At 2,400 baud the C-th sighting must come within 24 frames of the first. A tone that misses
  // the window stays pending, keeps merging and expires.
  task automatic test_confirm_window();
    int late_merges;
    start_test("confirm_window");
    written.segment[0].rate = 0;
    // C-th sighting at f - first = 23
    add_carrier(1000, 10, 17);
    add_carrier(1000, 19, 10 + ConfirmWindow - 1, 2);
    // C-th sighting at f - first = 24, then every second frame until frame 50
    add_carrier(5000, 10, 16);
    add_carrier(5000, 18, 50, 2);
    late_merges = (50 - 18) / 2 + 1 + (16 - 10);
    finish_test(60);
    expect_equal("detections", seen.detections, 1);
    expect_equal("expired", seen.expired, 1);
    expect_equal("merges", seen.merges, (ConfirmSightings2400 - 1) + late_merges);
    expect_equal("tokens", taken.size(), 1);
    if (taken.size() == 1) begin
      expect_equal("tone", taken[0].tone, 1000);
      expect_equal("frame", taken[0].frame, 10 + ConfirmWindow - 1);
    end
  endtask

  // Two peaks of one frame merge into one entry and count as one sighting
  task automatic test_two_peaks_a_frame();
    start_test("two_peaks_a_frame");
    add_peak(10, tone_of_bin(21));
    for (int f = 11; f <= 25; f++) begin
      add_peak(f, tone_of_bin(20));
      add_peak(f, tone_of_bin(22));
    end
    finish_test(35);
    expect_equal("detections", seen.detections, 1);
    expect_equal("merges", seen.merges, 2 * 15);
    if (taken.size() == 1) begin
      expect_equal("tone", taken[0].tone, tone_of_bin(21));
      expect_equal("frame", taken[0].frame, 10 + ConfirmSightings4800 - 1);
    end
  endtask

  // A 4,800-baud entry within 1,200 Hz and the radius of an enabled 2,400-baud segment needs more
  // sightings than a 2,400-baud preamble line can give
  task automatic test_near_slow_segment();
    int reach;
    start_test("near_slow_segment");
    written.segment[0] = '{enable: 1'b1, low: -30000, high: -1, mode: 0, rate: 1, payload: 500};
    written.segment[1] = '{enable: 1'b1, low: 0, high: 30000, mode: 0, rate: 0, payload: 500};
    reach = LineReach + written.radius;
    add_carrier(-reach, 10, 10 + ConfirmSightingsNear2400 - 2);
    add_carrier(-reach - 1, 40, 40 + ConfirmSightings4800 - 1);
    // The entry confirmed at frame 49 screens to E = 135, and the tone in reach comes after it
    add_carrier(-reach, 140, 140 + ConfirmSightingsNear2400 - 1);
    // A disabled 2,400-baud segment does not count
    add_carrier(-20000, 90, 90 + ConfirmSightings4800 - 1);
    wait_frame(80);
    written.segment[2] = '{enable: 1'b0, low: -19000, high: -18000, mode: 0, rate: 0, payload: 500};
    finish_test(160);
    expect_equal("detections", seen.detections, 3);
    expect_equal("expired", seen.expired, 1);
    foreach (taken[i]) begin
      case (taken[i].tone)
        -reach - 1: expect_equal("frame, out of reach", taken[i].frame, 40 + ConfirmSightings4800 - 1);
        -reach: expect_equal("frame, in reach", taken[i].frame, 140 + ConfirmSightingsNear2400 - 1);
        -20000: expect_equal("frame, disabled segment", taken[i].frame, 90 + ConfirmSightings4800 - 1);
        default: fail($sformatf("tone %0d confirmed", taken[i].tone));
      endcase
    end
  endtask

  // Allocation enable set while a tone is seen leaves that tone unallocated
  task automatic test_enable_mid_carrier();
    start_test("enable_mid_carrier");
    written.alloc_enable = 1'b0;
    add_carrier(5000, 10, 25);
    wait_frame(13);
    written.alloc_enable = 1'b1;  // seen from frame 14
    // A later burst on the same frequency is a new tone
    add_carrier(5000, 50, 65);
    // Confirmed while disabled, then enabled again: never allocated
    add_carrier(-7000, 60, 75);
    wait_frame(60 + ConfirmSightings4800 - 7);
    written.alloc_enable = 1'b0;
    wait_frame(60 + ConfirmSightings4800 + 3);
    written.alloc_enable = 1'b1;
    finish_test(95);
    expect_equal("detections", seen.detections, 1);
    expect_equal("tokens", taken.size(), 1);
    expect_equal("ignored", seen.ignored, 2);
    expect_equal("expired", seen.expired, 0);
    if (taken.size() == 1) begin
      expect_equal("confirmation frame", taken[0].frame, 50 + ConfirmSightings4800 - 1);
    end
  endtask

  // Peaks outside the enabled segments, edges, overlaps and the rate of each segment
  task automatic test_out_of_band();
    int in_band[$];
    start_test("out_of_band");
    written.segment[0] = '{
        enable: 1'b1,
        low: -2000,
        high: -1000,
        mode: 0,
        rate: 0,
        payload: 100
    };
    written.segment[1] = '{
        enable: 1'b1,
        low: -1500,
        high: 3000,
        mode: 1,
        rate: 1,
        payload: 200
    };
    written.segment[2] = '{
        enable: 1'b0,
        low: 5000,
        high: 6000,
        mode: 2,
        rate: 1,
        payload: 300
    };
    written.segment[3] = '{
        enable: 1'b1,
        low: 7000,
        high: 7000,
        mode: 2,
        rate: 1,
        payload: 400
    };
    in_band = '{-2000, -1200, 0, 3000, 7000};
    foreach (in_band[i]) add_carrier(in_band[i], 10, 30);
    add_carrier(-2001, 10, 30);
    add_carrier(3001, 10, 30);  // next to an in-band tone, dropped before the merge
    add_carrier(5500, 10, 30);
    add_carrier(7001, 10, 30);
    add_carrier(-32768, 10, 30);
    add_carrier(32767, 10, 30);
    finish_test(40);
    expect_equal("out of band", seen.out_of_band, 6 * 21);
    expect_equal("detections", seen.detections, 5);
    foreach (taken[i]) begin
      case (taken[i].tone)
        -2000, -1200: begin
          expect_equal("segment", taken[i].segment, 0);
          expect_equal("frame", taken[i].frame, 10 + ConfirmSightings2400 - 1);
        end
        0: begin
          // within 1,200 Hz and the radius of the 2,400-baud segment 0
          expect_equal("segment", taken[i].segment, 1);
          expect_equal("frame", taken[i].frame, 10 + ConfirmSightingsNear2400 - 1);
        end
        3000: begin
          expect_equal("segment", taken[i].segment, 1);
          expect_equal("frame", taken[i].frame, 10 + ConfirmSightings4800 - 1);
        end
        7000: expect_equal("segment", taken[i].segment, 3);
        default: fail($sformatf("tone %0d confirmed", taken[i].tone));
      endcase
    end
  endtask

  // Segment table changes between detections: each uses the table of its frame's tick
  task automatic test_segment_commit();
    start_test("segment_commit");
    written.segment[0] = '{
        enable: 1'b1,
        low: -10000,
        high: 10000,
        mode: 0,
        rate: 1,
        payload: 500
    };
    add_carrier(1000, 10, 30);  // confirmed under the first table
    add_carrier(4000, 20, 40);  // first seen at 4,800 baud, confirmed under the second
    add_carrier(-4000, 25, 50);  // first seen at 2,400 baud
    wait_frame(10 + ConfirmSightings4800 + 1);
    written.segment[0] = '{
        enable: 1'b1,
        low: -10000,
        high: 10000,
        mode: 1,
        rate: 0,
        payload: 1200
    };
    written.uw = 32'h1234_5678;
    // A tone moved out of band before its confirmation is ignored. Its later peaks are in band
    // and merge with it.
    add_carrier(14600, 45, 50);
    add_carrier(14400, 51, 60);
    written.segment[1] = '{
        enable: 1'b1,
        low: 14000,
        high: 16000,
        mode: 2,
        rate: 1,
        payload: 700
    };
    wait_frame(50);
    written.segment[1].enable = 1'b0;
    written.segment[2] = '{
        enable: 1'b1,
        low: 14000,
        high: 14500,
        mode: 0,
        rate: 1,
        payload: 700
    };
    finish_test(80);
    expect_equal("detections", seen.detections, 3);
    expect_equal("ignored", seen.ignored, 1);
    foreach (taken[i]) begin
      case (taken[i].tone)
        1000: begin
          expect_equal("first mode", taken[i].mode, 0);
          expect_equal("first rate", taken[i].rate, 1);
          expect_equal("first frame", taken[i].frame, 10 + ConfirmSightings4800 - 1);
        end
        4000: begin
          expect_equal("second mode", taken[i].mode, 1);
          expect_equal("second rate", taken[i].rate, 0);
          expect_equal("second payload", taken[i].payload, 1200);
          expect_equal("second frame", taken[i].frame, 20 + ConfirmSightings4800 - 1);
        end
        -4000:   expect_equal("third frame", taken[i].frame, 25 + ConfirmSightings2400 - 1);
        default: fail($sformatf("tone %0d confirmed", taken[i].tone));
      endcase
    end
  endtask

  // The settings of frame f hold for all its peaks, even when they are taken after tick f + 1
  task automatic test_late_peaks();
    int confirm;
    start_test("late_peaks");
    written.segment[0] = '{
        enable: 1'b1,
        low: -10000,
        high: 10000,
        mode: 0,
        rate: 1,
        payload: 500
    };
    confirm = 10 + ConfirmSightings4800 - 1;
    add_carrier(100, 10, 30);  // first in bin order
    add_carrier(-512, 10, 30);  // last in bin order
    // The first token of the confirmation frame is held past the next tick, which brings new
    // settings
    token_block_until = 128 * (frame_base + confirm + 3) + 20;
    wait_frame(confirm);
    written.segment[0].mode = 2;
    written.segment[0].payload = 900;
    written.alloc_enable = 1'b0;
    wait_frame(confirm + 1);
    if (taken.size() != 0) begin
      fail("the first token of the confirmation frame was not held");
    end
    finish_test(40);
    expect_equal("detections", seen.detections, 2);
    foreach (taken[i]) begin
      expect_equal("mode", taken[i].mode, 0);
      expect_equal("payload", taken[i].payload, 500);
    end
  endtask

  // Merge at the radius, into the lowest-numbered entry, with the entry's tone kept
  task automatic test_merge_rule();
    start_test("merge_rule");
    add_peak(10, 1000);  // entry 0
    add_peak(11, 615);  // 385 away: entry 1
    add_peak(11, 1384);  // 384 away: merges into entry 0
    // Closer to entry 1, but entry 0 is within the radius and takes it. Entry 1 expires.
    add_carrier(800, 12, 25);
    finish_test(30);
    expect_equal("detections", seen.detections, 1);
    expect_equal("expired", seen.expired, 1);
    expect_equal("merges", seen.merges, 1 + 14);
    if (taken.size() == 1) begin
      expect_equal("tone", taken[0].tone, 1000);
      expect_equal("frame", taken[0].frame, 10 + ConfirmSightings4800 - 1);
    end
  endtask

  // While pending, a stronger sighting moves the tone, and the confirmation looks at the new one
  task automatic test_strongest_sighting();
    int confirm;
    start_test("strongest_sighting");
    written.segment[0] = '{enable: 1'b1, low: -30000, high: 1999, mode: 1, rate: 1, payload: 1000};
    written.segment[1] = '{enable: 1'b1, low: 2000, high: 30000, mode: 2, rate: 1, payload: 700};
    add_peak(10, 1900, 100);
    add_peak(11, 2100, 500);  // stronger: the tone becomes 2100, in segment 1
    add_peak(12, 1950, 500);  // as strong: no change
    confirm = 10 + ConfirmSightings4800 - 1;
    add_carrier(2100, 13, confirm, 1, 200);
    // Tracked: a stronger peak no longer moves the tone, so 2860 is a new tone
    add_carrier(2480, confirm + 1, confirm + 3, 1, 9000);
    add_peak(confirm + 4, 2860);
    // The confirming peak itself is the strongest
    add_carrier(-5000, 40, 40 + ConfirmSightings4800 - 2, 1, 100);
    add_peak(40 + ConfirmSightings4800 - 1, -5100, 800);
    finish_test(60);
    expect_equal("detections", seen.detections, 2);
    expect_equal("expired", seen.expired, 1);
    expect_equal("merges", seen.merges, 2 + (ConfirmSightings4800 - 3) + 3 + (ConfirmSightings4800 - 1));
    foreach (taken[i]) begin
      if (taken[i].frame == confirm) begin
        expect_equal("moved tone", taken[i].tone, 2100);
        expect_equal("segment of the moved tone", taken[i].segment, 1);
        expect_equal("mode of the moved tone", taken[i].mode, 2);
      end else begin
        expect_equal("tone of the confirming peak", taken[i].tone, -5100);
        expect_equal("frame", taken[i].frame, 40 + ConfirmSightings4800 - 1);
      end
    end
  endtask

  // A burst that starts on the preamble line of a busy context is confirmed like any other
  task automatic test_busy_line();
    start_test("busy_line");
    add_carrier(4000, 10, 25);  // context 0, then its lines at 4,800 baud
    add_carrier(4000 - 2048, 26, 25 + ConfirmSightings4800 - 1);
    add_carrier(4000 + 2048, 26, 25 + ConfirmSightings4800 - 1);
    // A new burst on the upper line
    add_carrier(4000 + 2048, 25 + ConfirmSightings4800, 48);
    finish_test(60);
    expect_equal("detections", seen.detections, 2);
    expect_equal("expired", seen.expired, 1);
    expect_equal("tokens", taken.size(), 2);
    if (taken.size() == 2) begin
      expect_equal("second tone", taken[1].tone, 4000 + 2048);
      expect_equal("second frame", taken[1].frame, 26 + ConfirmSightings4800 - 1);
      expect_equal("second context", taken[1].ctx, 1);
    end
  endtask

  // Release rule at the frame boundary and the order of releases
  task automatic test_release_rule();
    int f;
    start_test("release_rule");
    for (int i = 0; i < 32; i++) add_carrier(tone_of_bin(-48 + 3 * i), 10, 30);
    // Tones that confirm in frames 50, 51 and 62
    add_carrier(tone_of_bin(100), 50 - ConfirmSightings4800 + 1, 55);
    add_carrier(tone_of_bin(110), 51 - ConfirmSightings4800 + 1, 55);
    add_carrier(tone_of_bin(-100), 62 - ConfirmSightings4800 + 1, 65);
    add_carrier(tone_of_bin(-110), 62 - ConfirmSightings4800 + 1, 65);
    f = 50;
    // Stamp 128 f + 255 (the tick cycle of frame f) frees ctx 5 for frame f,
    // stamp 128 f + 256 frees ctx 3 only for frame f + 1
    manual_ctx.push_back(5);
    manual_count.push_back(128 * (frame_base + f) + 255);
    manual_ctx.push_back(3);
    manual_count.push_back(128 * (frame_base + f) + 256);
    // Two releases in one frame, in reverse order of their contexts
    manual_ctx.push_back(20);
    manual_count.push_back(128 * (frame_base + 60));
    manual_ctx.push_back(9);
    manual_count.push_back(128 * (frame_base + 60) + 2);
    wait_frame(f);
    wait_frame(f + 1);
    repeat (2) @(posedge clk);
    expect_equal("stamp of ctx 5", release_stamps[5], 128 * (frame_base + f) + 255);
    expect_equal("stamp of ctx 3", release_stamps[3], 128 * (frame_base + f) + 256);
    finish_test(70);
    expect_equal("tokens", taken.size(), 36);
    foreach (taken[i]) begin
      if (taken[i].tone == tone_of_bin(100)) begin
        expect_equal("frame of the tone at bin 100", taken[i].frame, 50);
        expect_equal("context at frame 50", taken[i].ctx, 5);
      end
      if (taken[i].tone == tone_of_bin(110)) begin
        expect_equal("frame of the tone at bin 110", taken[i].frame, 51);
        expect_equal("context at frame 51", taken[i].ctx, 3);
      end
      if (taken[i].tone == tone_of_bin(-110)) expect_equal("context of bin -110", taken[i].ctx, 9);
      if (taken[i].tone == tone_of_bin(-100)) expect_equal("context of bin -100", taken[i].ctx, 20);
    end
  endtask

  // A release in the same cycle as a marker goes to the next frame
  task automatic test_release_with_marker();
    longint marker_count;
    start_test("release_with_marker");
    add_carrier(tone_of_bin(10), 10, 30);
    peak_gap_percent = 0;
    wait_frame(25);
    // Release ctx 0 in the cycle the marker of frame 27 is taken
    while (!(peak_valid && peak_ready && peak.marker && peak.frame == 32'(frame_base + 27))) begin
      @(negedge clk);
      if (peak_valid && peak_ready && peak.marker && peak.frame == 32'(frame_base + 27)) begin
        force release_valid = 1'b1;
        force release_ctx = 5'd0;
        marker_count = count;
      end
    end
    @(posedge clk);
    #1;
    release release_valid;
    release release_ctx;
    release_valid = 1'b0;
    repeat (40) @(posedge clk);
    expect_equal("busy after marker 27", busy[0], 1);
    wait_frame(28);
    repeat (40) @(posedge clk);
    expect_equal("busy after marker 28", busy[0], 0);
    expect_equal("stamp", release_stamps[0], marker_count);
    finish_test(35);
  endtask

  // Pending tones that vanish together are counted in one pulse
  task automatic test_expiry();
    start_test("expiry");
    for (int i = 0; i < 5; i++) add_carrier(tone_of_bin(-20 + 8 * i), 10, 14);
    // Seen every second frame: never older than two frames, so confirmed
    add_carrier(tone_of_bin(60), 10, 30, 2);
    // Seen every third frame: expires each time
    add_carrier(tone_of_bin(70), 10, 30, 3);
    // A tracked entry is freed without counting, and the tone is then new
    add_carrier(tone_of_bin(80), 40, 52);
    add_peak(202, tone_of_bin(80));
    // Skipped frames age entries by the frame numbers of the markers
    add_carrier(tone_of_bin(90), 60, 61);
    for (int f = 62; f <= 63; f++) frame_skipped[f] = 1'b1;
    finish_test(205);
    expect_equal("pulses of five", expiry_pulses.find(x) with (x == 5).size(), 1);
    expect_equal("expired", seen.expired, 5 + 7 + 1 + 1);
    expect_equal("detections", seen.detections, 2);
  endtask

  // More new tones than entries
  task automatic test_tone_full();
    start_test("tone_full");
    for (int i = 0; i < 52; i++) add_carrier(tone_of_bin(-104 + 4 * i), 10, 12);
    finish_test(20);
    expect_equal("tone full", seen.tone_full, 4 * 3);
    expect_equal("expired", seen.expired, 48);
  endtask

  // Start sample near zero, with a large guard and in steady state
  task automatic test_start_sample();
    start_test("start_sample");
    add_carrier(tone_of_bin(5), 2, 20);  // estimate below zero
    add_carrier(tone_of_bin(15), 97, 115);  // estimate above the backlog limit
    add_carrier(tone_of_bin(25), 130, 150);
    wait_frame(120);
    written.guard = 8191;  // backlog limit above the estimate
    finish_test(155);
    foreach (taken[i]) begin
      case (taken[i].tone)
        tone_of_bin(5): expect_equal("start near zero", taken[i].start, 0);
        tone_of_bin(15): expect_equal("start from estimate", taken[i].start, 128 * 94 - 256);
        tone_of_bin(25): begin
          expect_equal("start at limit", taken[i].start, 128 * (130 + ConfirmSightings4800 - 1) - 7424);
        end
        default: fail("unexpected tone");
      endcase
    end
  endtask

  // The 32-bit frame index of the markers wraps during the run
  task automatic test_frame_wrap();
    start_test("frame_wrap", (longint'(1) << 39) - 128 * 40);
    auto_release = 1'b1;
    for (int i = 0; i < 6; i++) add_carrier(tone_of_bin(-30 + 11 * i), 20 + 5 * i, 35 + 5 * i);
    finish_test(100);
    expect_equal("detections", seen.detections, 6);
  endtask

  // SCREEN TESTS

  localparam longint WeakPower = 10;  // below a quarter of DefaultPower

  function automatic counts_s no_events();
    counts_s c;
    c = '{default: 0};
    return c;
  endfunction

  function automatic void expect_token(int index, int tone, int frame, int ctx);
    if (taken.size() <= index) begin
      fail($sformatf("no token %0d", index));
      return;
    end
    expect_equal($sformatf("tone of token %0d", index), taken[index].tone, tone);
    expect_equal($sformatf("frame of token %0d", index), taken[index].frame, frame);
    expect_equal($sformatf("context of token %0d", index), taken[index].ctx, ctx);
  endfunction

  // Reach of a 4,800-baud entry on both sides, in frames after its carrier has ended
  task automatic test_screen_reach_4800();
    counts_s expected;
    start_test("screen_reach_4800");
    add_carrier(0, 10, 19);
    add_peak(24, ScreenReach4800, WeakPower);
    add_peak(28, ScreenReach4800 + 1, WeakPower);  // new entry, expires
    add_peak(32, -ScreenReach4800, WeakPower);
    add_peak(36, -ScreenReach4800 - 1, WeakPower);  // new entry, expires
    finish_test(45);
    expected = no_events();
    expected.peaks = 10 + 4;
    expected.detections = 1;
    expected.merges = 9;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2);
    expect_equal("tokens", taken.size(), 1);
    expect_token(0, 0, 10 + ConfirmSightings4800 - 1, 0);
  endtask

  // Reach of a 2,400-baud entry, which is half that of a 4,800-baud one
  task automatic test_screen_reach_2400();
    counts_s expected;
    int tone;
    start_test("screen_reach_2400");
    written.segment[0].rate = 0;
    tone = -10000;
    add_carrier(tone, 10, 25);
    add_peak(30, tone + ScreenReach2400, WeakPower);
    add_peak(34, tone + ScreenReach2400 + 1, WeakPower);  // expires
    add_peak(38, tone - ScreenReach2400, WeakPower);
    add_peak(42, tone - ScreenReach2400 - 1, WeakPower);  // expires
    add_peak(46, tone + ScreenReach4800, WeakPower);  // expires
    finish_test(55);
    expected = no_events();
    expected.peaks = 16 + 5;
    expected.detections = 1;
    expected.merges = 15;
    expected.expired = 3;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2);
    expect_equal("tokens", taken.size(), 1);
    expect_token(0, tone, 10 + ConfirmSightings2400 - 1, 0);
  endtask

  // 4 S = S_e is not screened, 4 S = S_e - 1 is. The entry at 15000 has S = 1001, the one at
  // -15000 S = 1000.
  task automatic test_screen_power();
    counts_s expected;
    start_test("screen_power");
    add_carrier(15000, 10, 19, 1, 1001);
    add_carrier(-15000, 10, 19, 1, 1000);
    add_peak(24, 17000, 250);
    add_peak(28, -13000, 250);  // expires
    add_peak(32, -13000, 249);
    finish_test(40);
    expected = no_events();
    expected.peaks = 20 + 3;
    expected.detections = 2;
    expected.merges = 18;
    expected.expired = 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2);
    expect_token(0, 15000, 19, 0);
    expect_token(1, -15000, 19, 1);
  endtask

  // S at the top of its 34 bits, where 4 S needs 36, and tones compared without wrap
  task automatic test_screen_wide();
    counts_s expected;
    longint strongest;
    start_test("screen_wide");
    written.segment[0].low = -32768;
    written.segment[0].high = 32767;
    strongest = (longint'(1) << cbd_pkg::PowerW) - 1;
    add_carrier(32000, 10, 19, 1, strongest);
    add_peak(24, 30000, longint'(1) << (cbd_pkg::PowerW - 2));  // 4 S = S_c + 1, expires
    add_peak(28, 30000, (longint'(1) << (cbd_pkg::PowerW - 2)) - 1);
    add_peak(32, -32000, WeakPower);  // 1,536 away only across the wrap, expires
    finish_test(40);
    expected = no_events();
    expected.peaks = 10 + 3;
    expected.detections = 1;
    expected.merges = 9;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 1);
    expect_token(0, 32000, 19, 0);
  endtask

  // Screened peaks that would have merged into the confirmed entry, kept a pending entry alive
  // and confirmed it, or started an entry of their own
  task automatic test_screen_entries();
    counts_s expected;
    start_test("screen_entries");
    // The confirmed entry takes none of the weak peaks, but they keep it from ageing, so the
    // strong peak at frame 41 merges
    add_carrier(0, 10, 30);
    add_carrier(100, 31, 40, 1, WeakPower);
    add_peak(41, 0);
    // Nine strong sightings, then the weak peaks would give the tenth
    add_carrier(2048, 46, 54);
    add_carrier(2048 + 100, 55, 57, 1, WeakPower);  // the entry expires at frame 57
    // Sixteen frames of a tone that would be confirmed
    add_carrier(-2500, 60, 75, 1, WeakPower);
    finish_test(85);
    expected = no_events();
    expected.peaks = 21 + 10 + 1 + 9 + 3 + 16;
    expected.detections = 1;
    expected.merges = 20 + 1 + 8;
    expected.expired = 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 10 + 3 + 16);
    expect_equal("tokens", taken.size(), 1);
  endtask

  // The entry screens from its confirming peak on, so the later bins of that frame are screened
  // and the earlier ones are not
  task automatic test_screen_same_frame();
    counts_s expected;
    int confirm;
    start_test("screen_same_frame");
    confirm = 10 + ConfirmSightings4800 - 1;
    add_carrier(4000, 10, confirm);  // bin 16
    add_peak(confirm, 2000, WeakPower);  // bin 8, expires
    add_peak(confirm, 6000, WeakPower);  // bin 23
    finish_test(30);
    expected = no_events();
    expected.peaks = 10 + 2;
    expected.detections = 1;
    expected.merges = 9;
    expected.expired = 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 1);
    expect_token(0, 4000, confirm, 0);
  endtask

  // Releases stamped at the tick of frame 30 and one sample later free contexts 0 and 1 for
  // frames 30 and 31, and their screens hold on to E = 42 (payload 16). The weak tones are new
  // from frame 43 and are confirmed on the released contexts.
  task automatic test_screen_release();
    counts_s expected;
    longint stamp;
    start_test("screen_release");
    written.segment[0].payload = 16;
    add_carrier(8000, 10, 19);  // context 0
    add_carrier(-8000, 10, 19);  // context 1
    add_carrier(10000, 22, 60, 1, WeakPower);
    add_carrier(-10000, 22, 60, 1, WeakPower);
    stamp = 128 * (frame_base + 30) + 255;
    manual_ctx.push_back(0);
    manual_count.push_back(stamp);
    manual_ctx.push_back(1);
    manual_count.push_back(stamp + 1);
    // Within the ended screen of the tone at 8000 but outside the new one at 10000
    add_peak(55, 6000, 100);  // expires
    add_peak(56, 12500, 2);  // within the new one
    wait_frame(30);
    repeat (40) @(posedge clk);
    expect_equal("context 0 busy after marker 30", busy[0], 0);
    expect_equal("context 1 busy after marker 30", busy[1], 1);
    finish_test(70);
    expect_equal("stamp of context 0", release_stamps[0], stamp);
    expect_equal("stamp of context 1", release_stamps[1], stamp + 1);
    expected = no_events();
    expected.peaks = 20 + 2 * 39 + 2;
    expected.detections = 4;
    expected.merges = 18 + 2 * 17;
    expected.expired = 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2 * 21 + 1);
    expect_equal("tokens", taken.size(), 4);
    expect_token(2, 10000, 43 + ConfirmSightings4800 - 1, 0);
    expect_token(3, -10000, 43 + ConfirmSightings4800 - 1, 1);
  endtask

  // Two entries whose reaches overlap. A peak is screened by an entry only when it lies in that
  // entry's reach and below a quarter of that entry's S.
  task automatic test_screen_two_contexts();
    counts_s expected;
    start_test("screen_two_contexts");
    add_carrier(2000, 10, 19, 1, 1200);  // context 0
    add_carrier(-2000, 10, 19, 1, 4000);  // context 1
    add_peak(24, 0, 300);  // in both reaches, screened by the entry at -2000
    add_peak(28, 4500, 500);  // in the reach of the entry at 2000 only, expires
    add_peak(32, 4500, 299);
    add_peak(36, -4500, 500);  // in the reach of the entry at -2000 only
    add_peak(40, 0, 1000);  // expires
    finish_test(50);
    expected = no_events();
    expected.peaks = 20 + 5;
    expected.detections = 2;
    expected.merges = 18;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 3);
    expect_token(0, 2000, 19, 0);
    expect_token(1, -2000, 19, 1);
  endtask

  // The reach follows the entry's rate, whatever the rate of the peak's segment
  task automatic test_screen_mixed_rates();
    counts_s expected;
    start_test("screen_mixed_rates");
    written.segment[0] = '{enable: 1'b1, low: -30000, high: -1, mode: 0, rate: 1, payload: 500};
    written.segment[1] = '{enable: 1'b1, low: 0, high: 9999, mode: 0, rate: 0, payload: 500};
    written.segment[2] = '{enable: 1'b1, low: 10000, high: 30000, mode: 0, rate: 1, payload: 500};
    add_carrier(1000, 10, 25);  // 2,400 baud, context 1
    add_carrier(12000, 10, 19);  // 4,800 baud, context 0
    add_peak(28, 1000 - ScreenReach2400, WeakPower);  // in the 4,800-baud segment
    add_peak(32, 1000 - ScreenReach2400 - 1, WeakPower);  // expires
    add_peak(36, 12000 - ScreenReach4800, WeakPower);  // in the 2,400-baud segment
    add_peak(40, 12000 - ScreenReach4800 - 1, WeakPower);  // expires
    finish_test(50);
    expected = no_events();
    expected.peaks = 16 + 10 + 4;
    expected.detections = 2;
    expected.merges = 15 + 9;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2);
    expect_token(0, 12000, 10 + ConfirmSightings4800 - 1, 0);
    expect_token(1, 1000, 10 + ConfirmSightings2400 - 1, 1);
  endtask

  // An entry first seen at 4,800 baud and confirmed after its segment became 2,400 baud screens
  // with the 2,400-baud reach
  task automatic test_screen_rate_commit();
    counts_s expected;
    start_test("screen_rate_commit");
    add_carrier(4000, 10, 19);
    wait_frame(14);
    written.segment[0].rate = 0;  // from frame 15
    add_peak(24, 4000 + ScreenReach2400, WeakPower);
    add_peak(28, 4000 + ScreenReach2400 + 1, WeakPower);  // expires
    add_peak(32, 4000 + 2000, WeakPower);  // in a 4,800-baud reach, expires
    finish_test(40);
    expected = no_events();
    expected.peaks = 10 + 3;
    expected.detections = 1;
    expected.merges = 9;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 1);
    expect_token(0, 4000, 10 + ConfirmSightings4800 - 1, 0);
    if (taken.size() != 0) expect_equal("rate", taken[0].rate, 0);
  endtask

  // Weak preamble lines are screened. A burst that starts on the upper line with exactly a
  // quarter of the confirmed entry's S is confirmed, and one just below a quarter on the lower line
  // is screened for as long as it lasts.
  task automatic test_screen_line_burst();
    counts_s expected;
    int line_end;
    start_test("screen_line_burst");
    line_end = 25 + ConfirmSightings4800 - 1;
    add_carrier(4000, 10, 25);
    add_carrier(4000 - 2048, 26, line_end, 1, 200);
    add_carrier(4000 + 2048, 26, line_end, 1, 200);
    add_carrier(4000 + 2048, line_end + 1, line_end + 20, 1, 250);
    add_carrier(4000 - 2048, line_end + 1, line_end + 20, 1, 249);
    finish_test(line_end + 30);
    expected = no_events();
    expected.peaks = 16 + 2 * 9 + 2 * 20;
    expected.detections = 2;
    expected.merges = 15 + 19;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2 * 9 + 20);
    expect_equal("tokens", taken.size(), 2);
    expect_token(1, 4000 + 2048, line_end + ConfirmSightings4800, 1);
  endtask

  // A screened peak moves no counter but the peak counter: not the tone-full counter with the
  // table full, nor the ignored counter with allocation disabled. The segment lookup comes
  // first, so an out-of-band peak within reach is counted as out of band.
  task automatic test_screen_counters();
    counts_s expected;
    start_test("screen_counters");
    add_carrier(28000, 10, 19);
    // The confirmed entry and 47 new ones fill the table in frames 24 and 25, before the tracked
    // entry ages out at frame 26
    for (int i = 0; i < NumEntries - 1; i++) add_carrier(tone_of_bin(-96 + 4 * i), 23, 25);
    add_peak(24, 26000, WeakPower);
    add_peak(25, 26000);  // tone full
    add_peak(36, 26000, WeakPower);
    add_peak(38, 26000);  // ignored
    add_peak(40, 30500, WeakPower);  // out of band
    wait_frame(33);
    written.alloc_enable = 1'b0;  // from frame 34
    finish_test(50);
    expected = no_events();
    expected.peaks = 10 + 3 * (NumEntries - 1) + 5;
    expected.detections = 1;
    expected.merges = 9 + 2 * (NumEntries - 1);
    expected.out_of_band = 1;
    expected.ignored = 1;
    expected.expired = NumEntries - 1;
    expected.tone_full = 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2);
  endtask

  // A detection that finds no free context loads a screen to its end frame like any other. With
  // payload 16, E = first + 32: 42 for the tracked entries and 52 for the dropped one. The dropped
  // entry still ages out three frames after its last sighting.
  task automatic test_screen_dropped();
    counts_s expected;
    start_test("screen_dropped");
    written.segment[0].payload = 16;
    for (int i = 0; i < NumContexts; i++) add_carrier(tone_of_bin(-48 + 3 * i), 10, 19, 1, 100);
    add_carrier(20000, 20, 29, 1, 10000);  // dropped
    add_carrier(22000, 30, 39, 1, 100);
    add_peak(31, 20000, 10000);
    add_peak(34, 20000, 10000);  // expires
    add_peak(52, 22000, 100);
    add_peak(53, 22000, 100);  // expires
    finish_test(60);
    expected = no_events();
    expected.peaks = 10 * NumContexts + 10 + 10 + 4;
    expected.detections = NumContexts + 1;
    expected.merges = 9 * NumContexts + 9 + 1;
    expected.drops = 1;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 10 + 1);
    expect_equal("tokens", taken.size(), NumContexts);
  endtask

  // The screen outlives the release and its entry and ends exactly at E, at 4,800 baud. Payload 256 has no
  // pilot block, E = first + 16 * 448 / 128 + 6 = first + 62. Payload 513 has two,
  // E = first + ceil(16 * 737 / 128) + 6 = first + 99.
  task automatic test_screen_end_4800();
    counts_s expected;
    start_test("screen_end_4800");
    written.segment[0] = '{enable: 1'b1, low: -30000, high: -1, mode: 0, rate: 1, payload: 256};
    written.segment[1] = '{enable: 1'b1, low: 0, high: 30000, mode: 1, rate: 1, payload: 513};
    add_carrier(10000, 10, 19);  // context 0, E = 109
    add_carrier(-10000, 10, 19);  // context 1, E = 72
    manual_ctx.push_back(0);
    manual_count.push_back(128 * (frame_base + 24) + 10);
    manual_ctx.push_back(1);
    manual_count.push_back(128 * (frame_base + 24) + 20);
    add_peak(30, 8000, WeakPower);
    add_peak(109, 8000, WeakPower);
    add_peak(110, 8000, WeakPower);  // expires
    add_peak(30, -8000, WeakPower);
    add_peak(72, -8000, WeakPower);
    add_peak(73, -8000, WeakPower);  // expires
    finish_test(120);
    expected = no_events();
    expected.peaks = 20 + 6;
    expected.detections = 2;
    expected.merges = 18;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 4);
    expect_equal("busy contexts", $countones(busy), 0);
    expect_token(0, 10000, 10 + ConfirmSightings4800 - 1, 0);
    expect_token(1, -10000, 10 + ConfirmSightings4800 - 1, 1);
  endtask

  // The same at 2,400 baud. Payload 257 has one pilot block,
  // E = first + ceil(32 * 465 / 128) + 6 = first + 123. Payload 1 gives
  // E = first + ceil(32 * 193 / 128) + 6 = first + 55.
  task automatic test_screen_end_2400();
    counts_s expected;
    start_test("screen_end_2400");
    written.segment[0] = '{enable: 1'b1, low: -30000, high: -1, mode: 0, rate: 0, payload: 1};
    written.segment[1] = '{enable: 1'b1, low: 0, high: 30000, mode: 2, rate: 0, payload: 257};
    add_carrier(10000, 10, 25);  // context 0, E = 133
    add_carrier(-10000, 10, 25);  // context 1, E = 65
    manual_ctx.push_back(0);
    manual_count.push_back(128 * (frame_base + 30));
    manual_ctx.push_back(1);
    manual_count.push_back(128 * (frame_base + 30) + 1);
    add_peak(35, 9000, WeakPower);
    add_peak(133, 9000, WeakPower);
    add_peak(134, 9000, WeakPower);  // expires
    add_peak(35, -9000, WeakPower);
    add_peak(65, -9000, WeakPower);
    add_peak(66, -9000, WeakPower);  // expires
    finish_test(145);
    expected = no_events();
    expected.peaks = 32 + 6;
    expected.detections = 2;
    expected.merges = 30;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 4);
    expect_equal("busy contexts", $countones(busy), 0);
    expect_token(0, 10000, 10 + ConfirmSightings2400 - 1, 0);
    expect_token(1, -10000, 10 + ConfirmSightings2400 - 1, 1);
  endtask

  // E and the reach come from the segment at the confirmation. First seen at 4,800 baud with
  // payload 1000 (E would be first + 161), the entry is confirmed at 2,400 baud with payload 16:
  // E = first + 32 * 208 / 128 + 6 = first + 58.
  task automatic test_screen_end_commit();
    counts_s expected;
    start_test("screen_end_commit");
    add_carrier(4000, 10, 19);  // E = 68
    add_peak(30, 4000 + ScreenReach2400, WeakPower);
    add_peak(32, 4000 + ScreenReach2400 + 1, WeakPower);  // expires
    add_peak(68, 4000 - ScreenReach2400, WeakPower);
    add_peak(69, 4000 - ScreenReach2400, WeakPower);  // expires
    wait_frame(14);
    written.segment[0].rate = 0;  // from frame 15
    written.segment[0].payload = 16;
    finish_test(80);
    expected = no_events();
    expected.peaks = 10 + 4;
    expected.detections = 1;
    expected.merges = 9;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2);
    expect_token(0, 4000, 10 + ConfirmSightings4800 - 1, 0);
    if (taken.size() != 0) begin
      expect_equal("rate", taken[0].rate, 0);
      expect_equal("payload", taken[0].payload, 16);
    end
  endtask

  // A tone confirmed while allocation is disabled screens to E = 42 (payload 16) and stays
  // ignored while its carrier is seen, also after allocation is enabled again at frame 30. After
  // E the frequency is a new tone. A tone first seen while disabled has no screen before its tenth
  // sighting and has one from it.
  task automatic test_screen_ignored();
    counts_s expected;
    start_test("screen_ignored");
    written.segment[0].payload = 16;
    add_carrier(10000, 10, 40);  // confirmed while disabled
    add_carrier(-10000, 20, 29);  // first seen while disabled, E = 52
    add_peak(25, 12000, WeakPower);
    add_peak(27, -12000, WeakPower);  // ignored
    add_peak(30, -12000, WeakPower);
    add_peak(42, 12000, WeakPower);
    add_peak(43, 12000, WeakPower);  // expires
    wait_frame(14);
    written.alloc_enable = 1'b0;  // from frame 15
    wait_frame(29);
    written.alloc_enable = 1'b1;  // from frame 30
    finish_test(50);
    expected = no_events();
    expected.peaks = 31 + 10 + 3 + 2;
    expected.merges = 30 + 9;
    expected.ignored = 3;
    expected.expired = 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 3);
    expect_equal("tokens", taken.size(), 0);
  endtask

  // Tones that have left every segment by their confirmation are ignored, and screen with the
  // rate of their first sighting and a payload of 2,048 symbols (L = 2,352). At 4,800 baud
  // E = first + 294 + 6, at 2,400 baud E = first + 588 + 6. E counts frames by their index across
  // the skipped frames before it. The ignored entries age out three frames after their last
  // sighting.
  task automatic test_screen_out_of_band();
    counts_s expected;
    start_test("screen_out_of_band");
    written.segment[0] = '{enable: 1'b1, low: -12000, high: 12000, mode: 0, rate: 1, payload: 16};
    written.segment[1] = '{enable: 1'b1, low: 14000, high: 16000, mode: 2, rate: 1, payload: 16};
    written.segment[2] = '{enable: 1'b1, low: -16000, high: -12001, mode: 1, rate: 0, payload: 16};
    // 4,800 baud: E = 310
    add_carrier(14600, 10, 14);
    add_carrier(14400, 15, 19);  // merges, and the entry's tone stays 14600
    add_peak(21, 14000, WeakPower);
    add_peak(21, 14450);
    add_peak(24, 14600 - ScreenReach4800, WeakPower);
    add_peak(24, 14450);  // expires
    add_peak(26, 14600 - ScreenReach4800 - 1, WeakPower);  // expires
    add_peak(310, 14000, WeakPower);
    add_peak(311, 14000, WeakPower);  // expires
    // 2,400 baud: E = 604
    add_carrier(-14600, 10, 14);
    add_carrier(-14400, 15, 25);
    add_peak(27, -14450);
    add_peak(30, -14600 + ScreenReach2400, WeakPower);
    add_peak(30, -14450);  // expires
    add_peak(34, -14600 + ScreenReach2400 + 1, WeakPower);  // expires
    add_peak(604, -14000, WeakPower);
    add_peak(605, -14000, WeakPower);  // expires
    for (int f = 305; f <= 309; f++) frame_skipped[f] = 1'b1;
    for (int f = 595; f <= 603; f++) frame_skipped[f] = 1'b1;
    wait_frame(14);
    written.segment[1].high = 14500;  // from frame 15
    written.segment[2].low = -14500;
    finish_test(615);
    expected = no_events();
    expected.peaks = 10 + 7 + 16 + 6;
    expected.merges = 9 + 1 + 15 + 1;
    expected.ignored = 2;
    expected.expired = 6;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 3 + 2);
  endtask

  // A tracked entry outlives six frames without a sighting and is freed at the seventh. The
  // screen (E = 42, payload 16) does not screen the tone's own carrier, so after the second gap
  // it is a new tone, confirmed on context 1.
  task automatic test_screen_gap();
    counts_s expected;
    start_test("screen_gap");
    written.segment[0].payload = 16;
    add_carrier(5000, 10, 19);
    add_peak(25, 5100);
    add_carrier(5000, 32, 41);
    finish_test(50);
    expected = no_events();
    expected.peaks = 10 + 1 + 10;
    expected.detections = 2;
    expected.merges = 9 + 1 + 9;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 0);
    expect_token(0, 5000, 10 + ConfirmSightings4800 - 1, 0);
    expect_token(1, 5000, 32 + ConfirmSightings4800 - 1, 1);
  endtask

  // Every screen in use. 48 tones confirmed in frame 19 (32 tracked, 16 dropped) load screens 0 to
  // 47 in bin order. Screen 27 holds a tone in a segment with payload 16 (E = 42), the others a
  // payload of 256 (E = 72). The tone confirmed in frame 42 finds no free screen, and in frame 43
  // the first of two confirmations loads screen 27 and the second none. The lines of the two tones
  // without a screen are then confirmed, and the screens at both ends of the table still hold.
  task automatic test_screen_table_full();
    counts_s expected;
    int slot_tone;
    start_test("screen_table_full");
    written.segment[0] = '{enable: 1'b1, low: -30000, high: -11801, mode: 0, rate: 1, payload: 256};
    written.segment[1] = '{enable: 1'b1, low: -11800, high: -11700, mode: 0, rate: 1, payload: 16};
    written.segment[2] = '{enable: 1'b1, low: -11699, high: 32000, mode: 0, rate: 1, payload: 256};
    for (int i = 0; i < NumScreens; i++) add_carrier(-25600 + 512 * i, 10, 19);
    slot_tone = -25600 + 512 * 27;
    add_carrier(16000, 33, 42);  // no screen
    add_carrier(20000, 34, 43);  // screen 27
    add_carrier(28000, 34, 43);  // no screen
    add_carrier(16000 - 2048, 43, 52, 1, WeakPower);
    add_carrier(28000 - 2048, 44, 53, 1, WeakPower);
    add_peak(45, 20000 + ScreenReach4800, WeakPower);
    add_peak(45, -25600 - ScreenReach4800, WeakPower);  // screen 0 only
    add_peak(45, -25600 + 512 * 47 + ScreenReach4800, WeakPower);  // screen 47 only
    wait_frame(46);
    expect_equal("model screens in use", model.screens_in_use(), NumScreens);
    expect_equal("model tone of screen 27", model.screen_tone[27], 20000);
    expect_equal("model end of screen 27", model.screen_end[27], 34 + 56 + ScreenTail);
    expect_equal("model confirmations with no free screen", model.screens_missed, 2);
    finish_test(60);
    expected = no_events();
    expected.peaks = 10 * NumScreens + 3 * 10 + 2 * 10 + 3;
    expected.detections = NumScreens + 3 + 2;
    expected.merges = 9 * NumScreens + 3 * 9 + 2 * 9;
    expected.drops = NumScreens - NumContexts + 3 + 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 3);
    expect_equal("tokens", taken.size(), NumContexts);
  endtask

  // Ageing and E across the wrap of the 32-bit frame index, which reaches 2^32 at relative frame
  // 40. The entry is confirmed at frame 29, seen last at frame 35 and freed at frame 42, and its
  // screen holds to E = 52 (payload 16).
  task automatic test_screen_wrap();
    counts_s expected;
    start_test("screen_wrap", (longint'(1) << 39) - 128 * 40);
    written.segment[0].payload = 16;
    add_carrier(3000, 20, 29);
    add_peak(35, 3000);
    add_peak(42, 3000);  // expires
    add_peak(50, 5000, WeakPower);
    add_peak(52, 1000, WeakPower);
    add_peak(53, 1000, WeakPower);  // expires
    finish_test(60);
    expected = no_events();
    expected.peaks = 10 + 5;
    expected.detections = 1;
    expected.merges = 9 + 1;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2);
    expect_token(0, 3000, 20 + ConfirmSightings4800 - 1, 0);
  endtask

  // Random carriers, noise peaks, releases, setting changes and skipped frames
  task automatic test_random(int frames);
    start_test("random");
    auto_release = 1'b1;
    release_delay_min = 100;
    release_delay_max = 60 * 128 * CyclesPerSample;
    token_ready_percent = 40;
    written.segment[1] = '{
        enable: 1'b1,
        low: -30000,
        high: -10000,
        mode: 0,
        rate: 0,
        payload: 300
    };
    written.segment[0] = '{
        enable: 1'b1,
        low: -12000,
        high: 25000,
        mode: 1,
        rate: 1,
        payload: 900
    };
    for (int n = 0; n < 90; n++) begin
      int first;
      int length;
      int tone;
      first  = $urandom_range(frames - 20, 5);
      length = $urandom_range(40, 3);
      tone   = $urandom_range(64000) - 32000;
      // Each sighting of a carrier wanders within the radius, with a power of its own
      for (int f = first; f <= first + length; f += $urandom_range(2, 1)) begin
        add_peak(f, tone + $urandom_range(200) - 100, longint'($urandom) << $urandom_range(2));
      end
    end
    // A storm of more bursts than contexts, at the largest S, which no screen holds back. Earlier
    // carriers still seen take some of the storm's tones, so it has 48 of them.
    for (int n = 0; n < 48; n++) begin
      int first;
      first = frames / 2 + $urandom_range(4);
      add_carrier(tone_of_bin(-120 + 5 * n) + $urandom_range(100), first, first + 20, 1,
                  (longint'(1) << cbd_pkg::PowerW) - 1);
    end
    for (int f = 5; f < frames; f++) begin
      repeat ($urandom_range(3)) add_peak(f, $urandom_range(65535) - 32768, $urandom_range(5000));
      if ($urandom_range(99) < 3) frame_skipped[f] = 1'b1;
    end
    for (int f = 20; f < frames; f += 20) begin
      wait_frame(f);
      written.radius = $urandom_range(700, 100);
      written.guard = $urandom_range(8191);
      written.alloc_enable = (f != 40) &&
          (($urandom_range(9) != 0) || (f >= frames / 2 - 20 && f < frames / 2 + 20));
      written.segment[2] = '{
          enable: $urandom_range(1),
          low: 25001,
          high: 32767,
          mode: $urandom_range(2),
          rate: $urandom_range(1),
          payload: $urandom_range(2048, 1)
      };
      written.sync_thr = $urandom;
      written.loop_kp[1][1] = $urandom_range(65535);
    end
    finish_test(frames + 60);
    if (seen.detections < 40 || seen.drops == 0 || seen.ignored == 0 || seen.out_of_band == 0) begin
      fail("the run did not reach detections, drops, ignored and out-of-band peaks");
    end
    if (model.counts.detections < 40 || model.counts.drops == 0 || model.counts.ignored == 0 ||
        model.counts.out_of_band == 0 || model.screened_peaks == 0) begin
      fail("the model did not reach detections, drops, ignored, out-of-band and screened peaks");
    end
  endtask

  // Screened peaks keep the pending entry the merge would pick from ageing, and give it no
  // sighting. Tone 2000 is sighted in frames 30 to 36, screened in 37 to 40 and sighted again from
  // 41, so it reaches ten sightings in frame 43. In frame 59 a screened peak in a lower bin comes
  // before the sighting of tone -2000, which then gives no sighting, so that tone is confirmed in
  // frame 60 and not 59.
  task automatic test_screen_refresh();
    counts_s expected;
    start_test("screen_refresh");
    written.segment[0].payload = 2048;
    add_carrier(0, 10, 19);  // screens to far past frame 60
    add_carrier(2000, 30, 36);
    add_carrier(2000, 37, 40, 1, WeakPower);
    add_carrier(2000, 41, 43);
    add_carrier(-2000, 50, 60);
    add_peak(59, -2200, WeakPower);
    finish_test(70);
    expected = no_events();
    expected.peaks = 10 + 14 + 12;
    expected.detections = 3;
    expected.merges = 9 + 9 + 10;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 4 + 1);
    expect_token(0, 0, 19, 0);
    expect_token(1, 2000, 43, 1);
    expect_token(2, -2000, 60, 2);
  endtask

  // Ageing of confirmed entries, from the confirmation frame L. The tracked entry at 8000 merges a
  // peak six frames after its last sighting and is freed at the seventh. Context 1 is released for
  // frame L + 1, so its entry at -8000 is dropped there, merges a peak at L + 2 and is freed three
  // frames later. A third burst, confirmed at K on context 1, has a pending neighbour 700 away.
  // Weak peaks between them keep the tracked entry, the lower-numbered one, and the pending one
  // ages out.
  task automatic test_entry_ageing(int rate_value);
    counts_s expected;
    int confirm_after;
    int confirm;
    int third;
    start_test(rate_value == 0 ? "entry_ageing_2400" : "entry_ageing_4800");
    written.segment[0].rate = rate_value;
    confirm_after = (rate_value == 0) ? ConfirmSightings2400 : ConfirmSightings4800;
    confirm = 10 + confirm_after - 1;
    add_carrier(8000, 10, confirm);  // context 0
    add_carrier(-8000, 10, confirm);  // context 1
    manual_ctx.push_back(1);
    manual_count.push_back(128 * (frame_base + confirm + 1) + 200);

    add_peak(confirm + 6, 8300);
    add_peak(confirm + 13, 8300);  // expires

    add_peak(confirm + 2, -8300);
    add_peak(confirm + 5, -8300);  // expires

    add_carrier(-2000, confirm + 20, confirm + 19 + confirm_after);  // context 1
    third = confirm + 19 + confirm_after;
    add_carrier(-2700, third + 1, third + 3);  // expires
    add_carrier(-2350, third + 4, third + 6, 1, WeakPower);
    add_peak(third + 7, -2700);  // expires
    finish_test(third + 15);

    expected = no_events();
    expected.peaks = 3 * confirm_after + 2 + 2 + 7;
    expected.detections = 3;
    expected.merges = 3 * (confirm_after - 1) + 1 + 1 + 2;
    expected.expired = 4;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 3);
    expect_token(0, 8000, confirm, 0);
    expect_token(1, -8000, confirm, 1);
    expect_token(2, -2000, third, 1);
  endtask

  // A burst on the tone of a confirmed one after that one's entry has aged out is confirmed on its
  // own when its S is a quarter of the first burst's, and is screened when it is just below a
  // quarter
  task automatic test_screen_same_tone();
    counts_s expected;
    start_test("screen_same_tone");
    add_carrier(5000, 10, 28);  // carrier and the tail of the sum
    add_carrier(-5000, 10, 28);
    add_carrier(5000, 35, 50, 1, 250);
    add_carrier(-5000, 35, 50, 1, 249);
    finish_test(55);
    expected = no_events();
    expected.peaks = 19 + 19 + 16 + 16;
    expected.detections = 3;
    expected.merges = 18 + 18 + 15;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 16);
    expect_token(0, 5000, 19, 0);
    expect_token(1, -5000, 19, 1);
    expect_token(2, 5000, 35 + ConfirmSightings4800 - 1, 2);
  endtask

  // Tones first seen while allocation is disabled count their sightings and take a screen at the
  // C-th one within 24 frames, with the tone and S of their strongest sighting. Payload 16.
  // - 10000, moved to 10100 with four times the S at frame 15: screened from frame 19 to E = 42
  // - 5000: nine sightings, ages out with no screen
  // - 25000 at 2,400 baud, every second frame: the 16th sighting at f - first = 30 gives none
  // - 28000 at 2,400 baud: screened from frame 25 with R = 1,408
  // - -14600, out of band at its tenth sighting: screened with P = 2,048 (E = 310)
  task automatic test_screen_ignored_sightings();
    counts_s expected;
    start_test("screen_ignored_sightings");
    written.alloc_enable = 1'b0;
    written.segment[0] = '{enable: 1'b1, low: -12000, high: 13999, mode: 0, rate: 1, payload: 16};
    written.segment[1] = '{enable: 1'b1, low: 20000, high: 30000, mode: 1, rate: 0, payload: 16};
    written.segment[2] = '{enable: 1'b1, low: -16000, high: -14000, mode: 2, rate: 1, payload: 16};

    add_carrier(10000, 10, 14);
    add_carrier(10100, 15, 19, 1, 4 * DefaultPower);  // the strongest sighting
    add_peak(18, 12000, WeakPower);  // before the tenth sighting
    // Screened only from 10100 with S 4000
    add_peak(25, 10100 + ScreenReach4800, DefaultPower - 1);
    add_peak(26, 10100 + ScreenReach4800 + 1, WeakPower);
    add_peak(42, 12000, WeakPower);
    add_peak(43, 12000, WeakPower);

    add_carrier(5000, 10, 18);
    add_peak(19, 7000, WeakPower);
    add_peak(22, 5000);

    add_carrier(25000, 10, 40, 2);
    add_peak(41, 26000, WeakPower);

    add_carrier(28000, 10, 25);
    add_peak(30, 28000 - ScreenReach2400, WeakPower);

    add_carrier(-14600, 10, 14);
    add_carrier(-14400, 15, 19);
    add_peak(45, -14000, WeakPower);
    wait_frame(14);
    written.segment[2].low = -14500;  // from frame 15
    finish_test(50);

    expected = no_events();
    expected.peaks = 15 + 11 + 17 + 17 + 11;
    expected.merges = 9 + 8 + 15 + 15 + 9;
    expected.ignored = 4 + 3 + 2 + 1 + 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2 + 1 + 1);
    expect_equal("tokens", taken.size(), 0);
  endtask

  // Allocation enabled while a tone first seen disabled is on air. The tone loads a screen at
  // its tenth sighting, so its carrier is never allocated and the lines and data spectrum that
  // follow it are screened, although ten sightings of a line would be confirmed.
  task automatic test_screen_enable_mid_carrier();
    counts_s expected;
    start_test("screen_enable_mid_carrier");
    written.alloc_enable = 1'b0;
    add_carrier(5000, 10, 25);
    add_carrier(5000 - 2048, 26, 35, 1, 200);
    add_carrier(5000 + 2048, 26, 35, 1, 200);
    add_carrier(5000 + 700, 36, 50, 1, 100);
    wait_frame(12);
    written.alloc_enable = 1'b1;  // from frame 13
    finish_test(55);
    expected = no_events();
    expected.peaks = 16 + 20 + 15;
    expected.merges = 15;
    expected.ignored = 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 20 + 15);
    expect_equal("tokens", taken.size(), 0);
  endtask

  // A tone seen with gaps of up to six frames stays tracked past its screen's end (E = 42,
  // payload 16) and is never allocated again. A weak peak beside it is screened before E and not
  // after.
  task automatic test_steady_tone();
    counts_s expected;
    start_test("steady_tone");
    written.segment[0].payload = 16;
    add_carrier(5000, 10, 49);
    add_carrier(5000, 55, 90);
    add_peak(30, 7000, WeakPower);
    add_peak(60, 7000, WeakPower);  // expires
    finish_test(100);
    expected = no_events();
    expected.peaks = 40 + 36 + 2;
    expected.detections = 1;
    expected.merges = 39 + 36;
    expected.expired = 1;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 1);
    expect_equal("tokens", taken.size(), 1);
    expect_token(0, 5000, 10 + ConfirmSightings4800 - 1, 0);
  endtask

  // The screen outlives its entry. The tracked entry ages out at frame 26, so the tone's frequency
  // at full S is a new tone from then on, while weak peaks are screened to E = 72 (payload 256).
  task automatic test_screen_outlives_entry();
    counts_s expected;
    start_test("screen_outlives_entry");
    written.segment[0].payload = 256;
    add_carrier(4000, 10, 19);
    add_peak(26, 4000);  // expires
    add_peak(40, 5000, WeakPower);
    add_peak(72, 4000, WeakPower);
    add_peak(73, 4000, WeakPower);  // expires
    finish_test(80);
    expected = no_events();
    expected.peaks = 10 + 4;
    expected.detections = 1;
    expected.merges = 9;
    expected.expired = 2;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 2);
    expect_token(0, 4000, 10 + ConfirmSightings4800 - 1, 0);
  endtask

  // 52 steady tones with allocation disabled: 48 take ignored entries, which load every screen at
  // their tenth sighting (E = 48, payload 64), and 4 count tone full in every frame. The tones stop
  // after frame 24 and their entries age out at frame 27. With allocation enabled, bursts on the
  // frequency of a former entry and of a tone that found the table full each get an entry and a
  // context, with no screen free for them.
  task automatic test_ignored_tones_stop();
    counts_s expected;
    start_test("ignored_tones_stop");
    written.alloc_enable = 1'b0;
    written.segment[0].payload = 64;
    for (int i = 0; i < 52; i++) add_carrier(tone_of_bin(-104 + 4 * i), 10, 24);
    add_carrier(tone_of_bin(100), 30, 39);
    add_carrier(tone_of_bin(-8), 30, 39);
    wait_frame(25);
    expect_equal("model screens in use", model.screens_in_use(), NumScreens);
    wait_frame(27);
    written.alloc_enable = 1'b1;  // from frame 28
    finish_test(50);
    expected = no_events();
    expected.peaks = 52 * 15 + 2 * 10;
    expected.detections = 2;
    expected.merges = NumEntries * 14 + 2 * 9;
    expected.ignored = NumEntries;
    expected.tone_full = 4 * 15;
    expect_events(expected);
    expect_equal("model screened", model.screened_peaks, 0);
    expect_equal("model confirmations with no free screen", model.screens_missed, 2);
    expect_token(0, tone_of_bin(100), 39, 0);
    expect_token(1, tone_of_bin(-8), 39, 1);
  endtask

  // TEST LIST

  const string AllTests[] = '{
      "thirty_two_tones",
      "drop_thirty_third",
      "preamble_lines",
      "confirm_window",
      "two_peaks_a_frame",
      "near_slow_segment",
      "enable_mid_carrier",
      "out_of_band",
      "merge_rule",
      "strongest_sighting",
      "busy_line",
      "segment_commit",
      "late_peaks",
      "release_rule",
      "release_with_marker",
      "expiry",
      "tone_full",
      "start_sample",
      "frame_wrap",
      "screen_reach_4800",
      "screen_reach_2400",
      "screen_power",
      "screen_wide",
      "screen_entries",
      "screen_same_frame",
      "screen_release",
      "screen_two_contexts",
      "screen_mixed_rates",
      "screen_rate_commit",
      "screen_line_burst",
      "screen_counters",
      "screen_dropped",
      "screen_end_4800",
      "screen_end_2400",
      "screen_end_commit",
      "screen_ignored",
      "screen_out_of_band",
      "screen_gap",
      "screen_table_full",
      "screen_wrap",
      "screen_refresh",
      "entry_ageing_4800",
      "entry_ageing_2400",
      "screen_same_tone",
      "screen_ignored_sightings",
      "screen_enable_mid_carrier",
      "steady_tone",
      "screen_outlives_entry",
      "ignored_tones_stop",
      "random"
  };

  task automatic run_test(string name);
    case (name)
      "thirty_two_tones":    test_thirty_two_tones();
      "drop_thirty_third":   test_drop_thirty_third();
      "preamble_lines":      test_preamble_lines();
      "confirm_window":      test_confirm_window();
      "two_peaks_a_frame":   test_two_peaks_a_frame();
      "near_slow_segment":   test_near_slow_segment();
      "enable_mid_carrier":  test_enable_mid_carrier();
      "out_of_band":         test_out_of_band();
      "merge_rule":          test_merge_rule();
      "strongest_sighting":  test_strongest_sighting();
      "busy_line":           test_busy_line();
      "segment_commit":      test_segment_commit();
      "late_peaks":          test_late_peaks();
      "release_rule":        test_release_rule();
      "release_with_marker": test_release_with_marker();
      "expiry":              test_expiry();
      "tone_full":           test_tone_full();
      "start_sample":        test_start_sample();
      "frame_wrap":          test_frame_wrap();
      "screen_reach_4800":   test_screen_reach_4800();
      "screen_reach_2400":   test_screen_reach_2400();
      "screen_power":        test_screen_power();
      "screen_wide":         test_screen_wide();
      "screen_entries":      test_screen_entries();
      "screen_same_frame":   test_screen_same_frame();
      "screen_release":      test_screen_release();
      "screen_two_contexts": test_screen_two_contexts();
      "screen_mixed_rates":  test_screen_mixed_rates();
      "screen_rate_commit":  test_screen_rate_commit();
      "screen_line_burst":   test_screen_line_burst();
      "screen_counters":     test_screen_counters();
      "screen_dropped":      test_screen_dropped();
      "screen_end_4800":     test_screen_end_4800();
      "screen_end_2400":     test_screen_end_2400();
      "screen_end_commit":   test_screen_end_commit();
      "screen_ignored":      test_screen_ignored();
      "screen_out_of_band":  test_screen_out_of_band();
      "screen_gap":          test_screen_gap();
      "screen_table_full":   test_screen_table_full();
      "screen_refresh":      test_screen_refresh();
      "screen_wrap":         test_screen_wrap();
      "entry_ageing_4800":   test_entry_ageing(1);
      "entry_ageing_2400":   test_entry_ageing(0);
      "screen_same_tone":    test_screen_same_tone();
      "screen_ignored_sightings": test_screen_ignored_sightings();
      "screen_enable_mid_carrier": test_screen_enable_mid_carrier();
      "steady_tone":         test_steady_tone();
      "screen_outlives_entry": test_screen_outlives_entry();
      "ignored_tones_stop":  test_ignored_tones_stop();
      "random":              test_random(400);
      default:               $fatal(1, "tb_cbd_allocator: no test named %s", name);
    endcase
  endtask

  // +TESTS=a,b,c runs those tests in that order, and every test runs without it
  function automatic void select_tests(output string names[$]);
    string list;
    string name;
    names.delete();
    if (!$value$plusargs("TESTS=%s", list)) begin
      foreach (AllTests[i]) names.push_back(AllTests[i]);
      return;
    end
    name = "";
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (name != "") names.push_back(name);
        name = "";
      end else begin
        name = {name, list.substr(i, i)};
      end
    end
    if (names.size() == 0) $fatal(1, "tb_cbd_allocator: +TESTS names no test");
  endfunction

  initial begin
    string names[$];
    errors = 0;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = MaxErrors;
    checks = 0;
    cycle = 0;
    model = new();
    peak_valid = 1'b0;
    release_valid = 1'b0;
    token_ready = 1'b0;

    select_tests(names);
    foreach (names[i]) run_test(names[i]);

    if (errors != 0) begin
      $fatal(1, "tb_cbd_allocator: %0d errors in %0d checks", errors, checks);
    end
    $display("tb_cbd_allocator: PASS, %0d tests, %0d checks in %0d cycles", names.size(), checks,
             cycle);
    $finish;
  end

endmodule
