module tb_cbd_back_model;
  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;

  localparam int Contexts = 32;
  localparam int JobSamples = 64;
  localparam int JobDecimated = 16;
  localparam real ToneHz = 300.0 / 256.0;
  localparam int ErrorLimit = 30;
  localparam int WatchdogCycles = 50000;

`ifdef CBD_NO_QPSK
  localparam bit BuildQpsk = 1'b0;
`else
  localparam bit BuildQpsk = 1'b1;
`endif

  // CHANNEL GENERATOR
  import "DPI-C" function int cbd_chan_new(
    string seed_name,
    real   noise_sigma
  );
  import "DPI-C" function void cbd_chan_free(int h);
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
  import "DPI-C" function int cbd_chan_add_phase_step(
    int  h,
    int  burst,
    int  symbol,
    real step_deg
  );
  import "DPI-C" function int cbd_chan_next(
    int h,
    output int i,
    output int q
  );
  import "DPI-C" function int cbd_chan_burst_data_sym(
    int h,
    int burst,
    int d
  );

  // DEMODULATION MODEL OF ONE CONTEXT
  typedef struct {
    int mode;
    int rate;
    int segment;
    int payload_len;
    int unsigned uw;
    int unsigned pilot;
    int uw_thr;
    int pilot_thr;
    int loss_thr;
    int uw_limit;
    int car_acq_kp;
    int car_acq_ki;
    int car_trk_kp;
    int car_trk_ki;
    int tim_kp;
    int tim_ki;
    int enable_qpsk;
    int enable_esn0;
  } model_cfg_t;

  import "DPI-C" function chandle cbd_demod_new();
  import "DPI-C" function void cbd_demod_free(chandle d);
  import "DPI-C" function void cbd_demod_init(
    chandle d,
    int ctx,
    longint start,
    int unsigned coarse_word,
    input model_cfg_t cfg
  );
  import "DPI-C" function int cbd_demod_front_job(
    chandle d,
    input int iq[2*JobSamples],
    output int z[2*JobDecimated]
  );
  import "DPI-C" function int cbd_demod_job_decimated(
    chandle d,
    input int z[2*JobDecimated]
  );
  import "DPI-C" function int cbd_demod_obs_count(
    chandle d,
    int kind
  );
  import "DPI-C" function longint cbd_demod_obs(
    chandle d,
    int kind,
    int n,
    int field
  );
  import "DPI-C" function int cbd_demod_status(chandle d);
  import "DPI-C" function int cbd_demod_symbols(chandle d);
  import "DPI-C" function int cbd_demod_slips(chandle d);
  import "DPI-C" function void cbd_demod_header(
    chandle d,
    output int unsigned words[8]
  );

  // Kinds and fields of cbd_model_demod.h
  localparam int ObsSymbol = 2;
  localparam int ObsCorrection = 4;
  localparam int ObsLock = 6;
  localparam int ObsI = 0;
  localparam int ObsQ = 1;
  localparam int ObsIndex = 2;
  localparam int ObsTau = 3;
  localparam int ObsWord = 6;
  localparam int ObsTimed = 14;

  // DEFAULT REGISTER SETTINGS
  localparam logic [31:0] UwReset = 32'h1ACF_FC1D;
  localparam logic [15:0] PilotReset = 16'h396C;
  localparam logic [31:0] SyncThrReset = 32'h0018_3050;
  localparam logic [11:0] UwLimitReset = 12'd288;
  localparam logic [31:0] CarAcqReset = 32'h0201_0322;
  localparam logic [31:0] CarTrk4800Reset = 32'h003B_0112;
  localparam logic [31:0] CarTrk2400Reset = 32'h00E7_021E;
  localparam logic [31:0] TimReset = 32'h0074_010F;

  typedef struct {
    int mode;
    bit fast;  // 4,800 baud
    real freq_hz;  // carrier
    real residual_hz;  // carrier minus the coarse word
    real ramp_hz_s;
    real phase_deg;
    real ebn0_db;
    real timing;  // samples, 0 to one symbol
    real ppm;
    int payload;
    int step_data;  // data symbol of a phase step, -1 for none
    real step_deg;
    int lag;  // carrier symbols before the first sighting
    int uw;  // unique word sent, 0 for the register's
  } burst_spec_t;

  typedef struct {
    bit          active;
    bit          finished;
    bit          job_open;
    bit          lock_due;
    int          chan;
    chandle      model;
    longint      start;
    longint      job;
    token_t      init;
    burst_spec_t spec;
    int          symbols_checked;
    int          updates_checked;
    int          locks;
  } context_t;

  typedef struct {
    back_kind_e  kind;
    logic [4:0]  ctx;
    token_t      tok;
    longint      index;
    longint      value_i;
    longint      value_q;
    longint      tau;
    bit          timed;
    logic [31:0] freq;
    bit          update;
    logic [31:0] delta;
    bit          lock;
    longint      job;
  } beat_expect_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #8 clk = ~clk;

  // DUT
  logic in_valid = 1'b0;
  logic in_ready;
  front_beat_t in_beat;
  logic out_valid;
  logic out_ready = 1'b1;
  back_beat_t out_beat;
  logic update_valid;
  freq_update_t update;
  logic lock = 1'b0;
  logic [CtxW-1:0] lock_ctx = '0;
  logic busy;

  cbd_back i_back (
      .clk_i             (clk),
      .free_clk_i        (clk),
      .test_en_i         (1'b0),
      .rst_ni            (rst_n),
      .beat_valid_i      (in_valid),
      .beat_ready_o      (in_ready),
      .beat_i            (in_beat),
      .beat_valid_o      (out_valid),
      .beat_ready_i      (out_ready),
      .beat_o            (out_beat),
      .freq_update_o     (update_valid),
      .freq_update_data_o(update),
      .lock_i            (lock),
      .lock_ctx_i        (lock_ctx),
      .busy_o            (busy),
      .active_o          ()
  );

  // TESTBENCH STATE
  string case_name;
  int errors;
  int field_errors[string];
  context_t contexts[Contexts];
  beat_expect_t expected[$];
  logic [31:0] updates_seen[Contexts][$];
  int lock_queue[$];
  int ready_percent = 85;
  int gap_percent = 10;
  longint idle_cycles;
  longint symbols_total;
  longint updates_total;
  longint jobs_total;

  function automatic void fail(string text);
    errors++;
    if (errors <= ErrorLimit) $error("%s: %s", case_name, text);
  endfunction

  // Counts mismatches per field and shows the first few of each
  function automatic void compare(string field, string where, longint seen, longint want);
    if (seen == want) return;
    if (!field_errors.exists(field)) field_errors[field] = 0;
    field_errors[field]++;
    if (field_errors[field] <= 3)
      fail($sformatf("%s: %s %0d, model %0d", where, field, seen, want));
    else errors++;
  endfunction

  // OUTPUT CHECKS
  function automatic void check_beat();
    beat_expect_t want;
    string where;
    int ctx = int'(out_beat.tok.ctx);

    if (expected.size() == 0) begin
      fail($sformatf("beat of kind %0d for context %0d with none expected", out_beat.kind, ctx));
      return;
    end
    want  = expected.pop_front();
    where = $sformatf("context %0d job %0d", want.ctx, want.job);
    if (out_beat.kind != want.kind || out_beat.tok.ctx != want.ctx) begin
      fail($sformatf(
           "%s: beat of kind %0d for context %0d, expected kind %0d",
           where,
           out_beat.kind,
           ctx,
           want.kind
           ));
      return;
    end

    case (want.kind)
      BackToken: begin
        compare("token kind", where, longint'(out_beat.tok.kind), longint'(want.tok.kind));
        compare("token start", where, longint'(out_beat.tok.start), longint'(want.tok.start));
        compare("token freq", where, longint'(out_beat.tok.freq), longint'(want.tok.freq));
        compare("token void", where, longint'(out_beat.tok.void_job), longint'(want.tok.void_job));
        if (want.tok.kind == TokInit)
          compare("token cfg", where, longint'(out_beat.tok.cfg == want.tok.cfg), 1);
      end
      BackSymbol: begin
        where = $sformatf("%s symbol %0d", where, want.index);
        compare("index", where, longint'(out_beat.index), want.index);
        compare("I", where, longint'(out_beat.value.i), want.value_i);
        compare("Q", where, longint'(out_beat.value.q), want.value_q);
        compare("tau", where, longint'(out_beat.tau), want.tau);
        compare("timed", where, longint'(out_beat.timed), longint'(want.timed));
        contexts[want.ctx].symbols_checked++;
        symbols_total++;
      end
      BackJobEnd: begin
        compare("job-end DDS word", where, longint'(out_beat.freq), longint'(want.freq));
        if (want.update) begin
          if (updates_seen[want.ctx].size() == 0) begin
            fail($sformatf(
                 "%s: no frequency update before the job end, model %0d", where, $signed(want.delta)
                 ));
          end else begin
            compare("update delta", where, longint'($signed(updates_seen[want.ctx].pop_front())),
                    longint'($signed(want.delta)));
            contexts[want.ctx].updates_checked++;
            updates_total++;
          end
        end
        if (updates_seen[want.ctx].size() != 0) begin
          fail($sformatf(
               "%s: %0d frequency updates the model did not make",
               where,
               updates_seen[want.ctx].size()
               ));
          updates_seen[want.ctx].delete();
        end
        contexts[want.ctx].job_open = 1'b0;
        if (want.lock) begin
          contexts[want.ctx].lock_due = 1'b1;
          lock_queue.push_back(int'(want.ctx));
        end
      end
      default: fail($sformatf("%s: beat of kind %0d", where, want.kind));
    endcase
  endfunction

  // The update is taken before a beat of the same cycle, because it must come before its job end
  always @(posedge clk) begin
    if (rst_n) begin
      if (update_valid) updates_seen[update.ctx].push_back(update.delta);
      if (out_valid && out_ready) begin
        check_beat();
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
    end
  end

  always @(posedge clk) out_ready <= ($urandom_range(99) < ready_percent);

  // Lock pulses follow the job end of the job that found the UW after a few cycles, while other
  // contexts' jobs may be passing
  initial begin
    forever begin
      @(posedge clk);
      if (lock_queue.size() != 0) begin
        automatic int ctx = lock_queue.pop_front();
        repeat ($urandom_range(12)) @(posedge clk);
        lock <= 1'b1;
        lock_ctx <= CtxW'(ctx);
        @(posedge clk);
        lock <= 1'b0;
        contexts[ctx].lock_due = 1'b0;
        contexts[ctx].locks++;
      end
    end
  end

  function automatic beat_expect_t new_expect(back_kind_e kind, int ctx, longint job);
    beat_expect_t beat;
    beat.kind = kind;
    beat.ctx = CtxW'(ctx);
    beat.tok = '0;
    beat.index = 0;
    beat.value_i = 0;
    beat.value_q = 0;
    beat.tau = 0;
    beat.freq = '0;
    beat.update = 1'b0;
    beat.delta = '0;
    beat.lock = 1'b0;
    beat.job = job;
    return beat;
  endfunction

  // INPUT BEATS
  task automatic send_beat(front_beat_t beat);
    while ($urandom_range(99) < gap_percent) @(posedge clk);
    in_beat  <= beat;
    in_valid <= 1'b1;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    in_valid <= 1'b0;
  endtask

  function automatic burst_cfg_t burst_settings(burst_spec_t spec);
    burst_cfg_t cfg;
    logic [31:0] tracking = spec.fast ? CarTrk4800Reset : CarTrk2400Reset;
    cfg.mode = mode_e'(spec.mode);
    cfg.rate = spec.fast ? Rate4800 : Rate2400;
    cfg.segment = 2'(spec.mode);
    cfg.payload_len = PayloadW'(spec.payload);
    cfg.uw = UwReset;
    cfg.pilot = PilotReset;
    cfg.uw_thr = SyncThrReset[7:0];
    cfg.pilot_thr = SyncThrReset[15:8];
    cfg.loss_thr = SyncThrReset[23:16];
    cfg.uw_limit = UwLimitReset;
    cfg.loops.carrier_acq = '{kp: CarAcqReset[15:0], ki: CarAcqReset[31:16]};
    cfg.loops.carrier_trk = '{kp: tracking[15:0], ki: tracking[31:16]};
    cfg.loops.timing = '{kp: TimReset[15:0], ki: TimReset[31:16]};
    return cfg;
  endfunction

  function automatic model_cfg_t model_settings(burst_cfg_t cfg);
    model_cfg_t m;
    m.mode = int'(cfg.mode);
    m.rate = int'(cfg.rate);
    m.segment = int'(cfg.segment);
    m.payload_len = int'(cfg.payload_len);
    m.uw = cfg.uw;
    m.pilot = int'(cfg.pilot);
    m.uw_thr = int'(cfg.uw_thr);
    m.pilot_thr = int'(cfg.pilot_thr);
    m.loss_thr = int'(cfg.loss_thr);
    m.uw_limit = int'(cfg.uw_limit);
    m.car_acq_kp = int'(cfg.loops.carrier_acq.kp);
    m.car_acq_ki = int'(cfg.loops.carrier_acq.ki);
    m.car_trk_kp = int'(cfg.loops.carrier_trk.kp);
    m.car_trk_ki = int'(cfg.loops.carrier_trk.ki);
    m.tim_kp = int'(cfg.loops.timing.kp);
    m.tim_ki = int'(cfg.loops.timing.ki);
    m.enable_qpsk = int'(BuildQpsk);
    m.enable_esn0 = 1;
    return m;
  endfunction

  // Start sample of a burst first seen after lag carrier symbols, as the allocator sets it with
  // the default guard
  function automatic longint start_sample(longint burst_start, burst_spec_t spec);
    longint sps = spec.fast ? 16 : 32;
    longint seen = burst_start + longint'(spec.lag) * sps;
    longint frame = (seen - 255 + 127) / 128;
    return 128 * (frame - 3) - 256;
  endfunction

  // CONTEXT START
  task automatic open_context(int ctx, burst_spec_t spec);
    context_t c;
    longint burst_start = 6000 + longint'($urandom_range(127));
    int burst;
    int tone;
    int i;
    int q;

    c.spec = spec;
    c.finished = 1'b0;
    c.job_open = 1'b0;
    c.lock_due = 1'b0;
    c.job = 0;
    c.symbols_checked = 0;
    c.updates_checked = 0;
    c.locks = 0;
    c.chan = cbd_chan_new($sformatf("back_model_%s_%0d_%0d", case_name, ctx, $urandom), 200.0);
    burst = cbd_chan_add_burst(
        c.chan,
        spec.mode,
        spec.fast ? 4800 : 2400,
        burst_start,
        spec.timing,
        spec.ppm,
        spec.freq_hz,
        spec.ramp_hz_s,
        spec.phase_deg,
        spec.ebn0_db,
        spec.payload,
        spec.uw,
        0,
        -1
    );
    if (spec.step_data >= 0)
      void'(cbd_chan_add_phase_step(
          c.chan, burst, cbd_chan_burst_data_sym(c.chan, burst, spec.step_data), spec.step_deg
      ));
    c.start = start_sample(burst_start, spec);
    for (longint n = 0; n < c.start; n++) void'(cbd_chan_next(c.chan, i, q));

    tone = int'((spec.freq_hz - spec.residual_hz) / ToneHz);
    c.init = '0;
    c.init.kind = TokInit;
    c.init.ctx = CtxW'(ctx);
    c.init.start = CountW'(c.start);
    c.init.freq = PhaseW'(tone) << 16;
    c.init.cfg = burst_settings(spec);
    c.model = cbd_demod_new();
    cbd_demod_init(c.model, ctx, c.start, c.init.freq, model_settings(c.init.cfg));
    c.active = 1'b1;
    contexts[ctx] = c;

    begin
      beat_expect_t init_beat = new_expect(BackToken, ctx, -1);
      init_beat.tok = c.init;
      expected.push_back(init_beat);
    end
    send_beat('{is_data: 1'b0, tok: c.init, value: '0});
  endtask

  // One job: the model's front and back on the generator's samples, then the same decimated
  // samples to the DUT
  task automatic send_job(int ctx);
    int iq[2*JobSamples];
    int z[2*JobDecimated];
    int unsigned words[8];
    int done;
    token_t tok;
    chandle model = contexts[ctx].model;
    beat_expect_t end_beat;

    for (int n = 0; n < JobSamples; n++)
      void'(cbd_chan_next(contexts[ctx].chan, iq[2*n], iq[2*n+1]));
    void'(cbd_demod_front_job(model, iq, z));
    done = cbd_demod_job_decimated(model, z);
    cbd_demod_header(model, words);

    for (int n = 0; n < cbd_demod_obs_count(model, ObsSymbol); n++) begin
      beat_expect_t symbol = new_expect(BackSymbol, ctx, contexts[ctx].job);
      symbol.index = cbd_demod_obs(model, ObsSymbol, n, ObsIndex);
      symbol.value_i = cbd_demod_obs(model, ObsSymbol, n, ObsI);
      symbol.value_q = cbd_demod_obs(model, ObsSymbol, n, ObsQ);
      symbol.tau = cbd_demod_obs(model, ObsSymbol, n, ObsTau);
      symbol.timed = cbd_demod_obs(model, ObsSymbol, n, ObsTimed) != 0;
      expected.push_back(symbol);
    end
    end_beat = new_expect(BackJobEnd, ctx, contexts[ctx].job);
    end_beat.freq = words[5];
    if (cbd_demod_obs_count(model, ObsCorrection) != 0) begin
      end_beat.update = 1'b1;
      end_beat.delta  = 32'(cbd_demod_obs(model, ObsCorrection, 0, ObsWord));
    end
    end_beat.lock = cbd_demod_obs_count(model, ObsLock) != 0;
    expected.push_back(end_beat);

    tok = contexts[ctx].init;
    tok.kind = TokJob;
    tok.start = CountW'(contexts[ctx].start + JobSamples * contexts[ctx].job);
    contexts[ctx].job_open = 1'b1;
    contexts[ctx].job++;
    jobs_total++;
    send_beat('{is_data: 1'b0, tok: tok, value: '0});
    for (int m = 0; m < JobDecimated; m++)
      send_beat('{is_data: 1'b1, tok: tok, value: '{q: MfW'(z[2*m+1]), i: MfW'(z[2*m])}});
    if (done != 0) contexts[ctx].finished = 1'b1;
  endtask

  // The burst has finished in the model. An abort or a void job then passes the back as a token.
  task automatic close_context(int ctx);
    token_t tok = contexts[ctx].init;
    burst_spec_t spec = contexts[ctx].spec;
    beat_expect_t end_beat;
    if ($urandom_range(1) == 0) begin
      tok.kind = TokAbort;
    end else begin
      tok.kind = TokJob;
      tok.void_job = 1'b1;
      tok.start = CountW'(contexts[ctx].start + JobSamples * contexts[ctx].job);
    end
    end_beat = new_expect(BackToken, ctx, contexts[ctx].job);
    end_beat.tok = tok;
    expected.push_back(end_beat);
    send_beat('{is_data: 1'b0, tok: tok, value: '0});
    $display(
        "%s: context %2d: mode %0d at %0d baud, %0.1f dB, %0.1f Hz with %0.1f Hz residual and %0.0f Hz/s, %0.1f deg, timing %0.2f, %0.0f ppm",
        case_name, ctx, spec.mode, spec.fast ? 4800 : 2400, spec.ebn0_db, spec.freq_hz,
        spec.residual_hz, spec.ramp_hz_s, spec.phase_deg, spec.timing, spec.ppm);
    $display(
        "%s: context %2d: status %0d, %0d data symbols, %0d slips, %0d symbol beats, %0d updates, %0d locks",
        case_name, ctx, cbd_demod_status(contexts[ctx].model), cbd_demod_symbols(
        contexts[ctx].model), cbd_demod_slips(contexts[ctx].model), contexts[ctx].symbols_checked,
        contexts[ctx].updates_checked, contexts[ctx].locks);
    cbd_chan_free(contexts[ctx].chan);
    cbd_demod_free(contexts[ctx].model);
    contexts[ctx].active = 1'b0;
  endtask

  // Runs bursts side by side, one job at a time round-robin. A context's next job waits for
  // the job end of its last one and for any lock pulse that job called for.
  task automatic run_bursts(burst_spec_t specs[$]);
    int order[Contexts];
    int live = specs.size();
    int turn = 0;

    foreach (order[n]) order[n] = n;
    order.shuffle();
    foreach (specs[n]) open_context(order[n], specs[n]);

    while (live > 0) begin
      bit sent = 1'b0;
      for (int tries = 0; tries < Contexts && !sent; tries++) begin
        int ctx = (turn + tries) % Contexts;
        if (contexts[ctx].active && !contexts[ctx].job_open && !contexts[ctx].lock_due) begin
          if (contexts[ctx].finished) begin
            close_context(ctx);
            live--;
          end else begin
            send_job(ctx);
          end
          turn = ctx + 1;
          sent = 1'b1;
        end
      end
      if (!sent) @(posedge clk);
      if (idle_cycles > WatchdogCycles) begin
        fail($sformatf(
             "watchdog: no output beat for %0d cycles, %0d expected", idle_cycles, expected.size()
             ));
        return;
      end
    end
    while (expected.size() != 0 && idle_cycles <= WatchdogCycles) @(posedge clk);
    if (expected.size() != 0)
      fail($sformatf("watchdog: %0d beats never came out", expected.size()));
  endtask

  // BURSTS
  function automatic real range_hz(bit fast);
    return fast ? 282.0 : 141.0;
  endfunction

  function automatic burst_spec_t random_burst(int mode, bit fast);
    burst_spec_t spec;
    spec.mode = mode;
    spec.fast = fast;
    spec.freq_hz = real'($urandom_range(28000)) - 14000.0 + real'($urandom_range(999)) / 1000.0;
    spec.residual_hz = (real'($urandom_range(2000)) / 1000.0 - 1.0) * 0.2 * range_hz(fast);
    spec.ramp_hz_s = 0.0;
    spec.phase_deg = real'($urandom_range(3599)) / 10.0;
    spec.ebn0_db = 8.0 + real'($urandom_range(120)) / 10.0;
    spec.timing = real'($urandom_range(999)) / 1000.0 * (fast ? 16.0 : 32.0);
    spec.ppm = 0.0;
    spec.payload = $urandom_range(200, 600);
    spec.step_data = -1;
    spec.step_deg = 0.0;
    spec.lag = $urandom_range(48);
    spec.uw = 0;
    return spec;
  endfunction

  task automatic case_modes();
    burst_spec_t specs[$];
    for (int copy = 0; copy < 2; copy++)
      for (int mode = 0; mode < 3; mode++)
        for (int fast = 0; fast < 2; fast++) specs.push_back(random_burst(mode, fast));
    run_bursts(specs);
  endtask

  // Low Eb/N0, where bursts can end as LOST, and a foreign unique word, which ends as NO_UW
  task automatic case_low_snr();
    burst_spec_t specs[$];
    for (int n = 0; n < 12; n++) begin
      burst_spec_t spec = random_burst(n % 3, (n % 2) != 0);
      spec.ebn0_db = real'($urandom_range(10, 60)) / 10.0;
      specs.push_back(spec);
    end
    for (int fast = 0; fast < 2; fast++) begin
      burst_spec_t spec = random_burst($urandom_range(2), fast);
      spec.uw = 32'h5A5A_33CC;
      specs.push_back(spec);
    end
    run_bursts(specs);
  endtask

  // Residuals out to 0.9 of the estimator's range, and frequency ramps of 100 Hz/s
  task automatic case_offsets();
    burst_spec_t specs[$];
    for (int n = 0; n < 6; n++) begin
      burst_spec_t spec = random_burst(n % 3, n >= 3);
      spec.residual_hz = ((n % 2) != 0 ? 0.9 : -0.9) * range_hz(spec.fast) *
          (0.5 + real'($urandom_range(500)) / 1000.0);
      spec.ramp_hz_s = (n % 2) != 0 ? -100.0 : 100.0;
      specs.push_back(spec);
    end
    run_bursts(specs);
  endtask

  // Symbol-rate offsets to 100 ppm, and OQPSK near half a symbol of timing offset, where the
  // loops can settle in either alignment
  task automatic case_timing();
    burst_spec_t specs[$];
    for (int n = 0; n < 6; n++) begin
      burst_spec_t spec = random_burst(n % 3, n >= 3);
      spec.ppm = real'($urandom_range(200)) - 100.0;
      specs.push_back(spec);
    end
    for (int n = 0; n < 4; n++) begin
      burst_spec_t spec = random_burst(2, n % 2);
      spec.timing = (0.4 + 0.05 * n) * (spec.fast ? 16.0 : 32.0);
      specs.push_back(spec);
    end
    run_bursts(specs);
  endtask

  // Carrier phase in steps of 45 degrees over every mode, and OQPSK at 45 degrees at both rates
  task automatic case_phase();
    burst_spec_t specs[$];
    for (int n = 0; n < 8; n++) begin
      burst_spec_t spec = random_burst(n % 3, (n % 2) != 0);
      spec.phase_deg = 45.0 * n;
      specs.push_back(spec);
    end
    for (int fast = 0; fast < 2; fast++) begin
      burst_spec_t spec = random_burst(2, fast);
      spec.phase_deg = 45.0;
      specs.push_back(spec);
    end
    run_bursts(specs);
  endtask

  // Phase steps in the payload, before and after its first pilot block
  task automatic case_step();
    burst_spec_t specs[$];
    real steps[6] = '{20.0, -45.0, 90.0, 180.0, -90.0, 30.0};
    for (int n = 0; n < 6; n++) begin
      burst_spec_t spec = random_burst(n % 3, n < 3);
      spec.step_data = (n % 2) != 0 ? 120 : 200;
      spec.step_deg  = steps[n];
      specs.push_back(spec);
    end
    run_bursts(specs);
  endtask

  // Mixes the case name into the seed, so the cases of one seed draw different bursts
  task automatic reseed(string name);
    int unsigned mixed = $urandom;
    for (int n = 0; n < name.len(); n++) mixed = mixed * 16777619 ^ int'(name[n]);
    void'($urandom(mixed));
  endtask

  // RUN
  initial begin
    errors = 0;
    idle_cycles = 0;
    symbols_total = 0;
    updates_total = 0;
    jobs_total = 0;
    if (!$value$plusargs("case=%s", case_name)) case_name = "modes";
    reseed(case_name);
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("gap=%d", gap_percent));

    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    case (case_name)
      "modes": case_modes();
      "offsets": case_offsets();
      "timing": case_timing();
      "phase": case_phase();
      "step": case_step();
      "low-snr": case_low_snr();
      default: fail("unknown case");
    endcase

    if (symbols_total == 0) fail("no symbol compared");
    foreach (field_errors[field]) begin
      $display("%s: %0d beats differ in %s", case_name, field_errors[field], field);
    end
    $display("%s: %0d jobs, %0d symbols, %0d frequency updates, %0d errors", case_name, jobs_total,
             symbols_total, updates_total, errors);
    if (errors == 0) $display("PASS %s", case_name);
    else $display("FAIL %s", case_name);
    $finish;
  end

endmodule
