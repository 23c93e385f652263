// Directed tests of the back stage against the behavioural model and the transmitted symbols.

module tb_cbd_back;

  timeunit 1ns; timeprecision 1ps;
  localparam int unsigned MaxErrors = 20;  // ahead of the simulator's own limit of 200

  import cbd_pkg::*;
  import cbd_back_model_pkg::*;

  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam real Pi = 3.14159265358979323846;
  localparam int CarrierSymbols = 120;
  localparam int PreambleSymbols = 32;
  localparam int UwSymbols = 32;
  localparam int DataSymbols = 64;
  localparam int BurstSymbols = CarrierSymbols + PreambleSymbols + UwSymbols + DataSymbols;
  localparam int MaxLead = 16;  // carrier symbols added before the preamble
  localparam logic [31:0] UniqueWord = 32'h1ACF_FC1D;
  localparam int UwThreshold = 96;  // above the SYNC_THR reset value of 80
  localparam bit EnableQpsk = DefaultCfg.enable_qpsk;

  // Register defaults of the loop gains
  localparam gains_t CarrierAcq = '{kp: 16'd802, ki: 16'd513};
  localparam gains_t CarrierTrk4800 = '{kp: 16'd274, ki: 16'd59};
  localparam gains_t CarrierTrk2400 = '{kp: 16'd542, ki: 16'd231};
  localparam gains_t Timing = '{kp: 16'd271, ki: 16'd116};

  // CLOCK, RESET, DUT

  logic clk = 1'b0;
  logic rst_n;

  // The falling edge at time zero resets every bank before the first clock edge
  initial rst_n = 1'b0;

  always #(ClockPeriod / 2) clk = !clk;

  logic                    in_valid;
  logic                    in_ready;
  front_beat_t             in_beat;
  logic                    out_valid;
  logic                    out_ready;
  back_beat_t              out_beat;
  logic                    update_valid;
  freq_update_t            update;
  logic                    lock;
  logic         [CtxW-1:0] lock_ctx;
  logic                    busy;

  cbd_back u_dut (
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

  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_cbd_back: watchdog after %0d cycles", cycle);
    end
  end

  // BOOKKEEPING

  bit  fast_rate;
  bit  freq_truth;
  real oqpsk_timing;
  int  errors = 0;
  int  checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_cbd_back: %s", what);
      if (errors >= MaxErrors) $fatal(1, "tb_cbd_back: too many failed checks");
    end
  endfunction

  // Expected beats and frequency updates in the order they must leave
  back_beat_t expected[$];
  freq_update_t expected_updates[$];
  int update_ends[$];  // job ends of the context before the estimate job
  back_beat_t seen[32][$];  // symbol beats per context, for the replay checks
  int job_ends[32];
  int job_symbols[32];
  int ready_percent = 100;

  always @(negedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        check(0, $sformatf(
              "unexpected beat kind %0d of context %0d", out_beat.kind, out_beat.tok.ctx));
      end else begin
        back_beat_t want;
        want = expected.pop_front();
        check(out_beat === want, $sformatf(
              "beat mismatch ctx %0d: got kind %0d index %0d value (%0d, %0d) tau %h freq %h, expected kind %0d index %0d value (%0d, %0d) tau %h freq %h",
              want.tok.ctx,
              out_beat.kind,
              out_beat.index,
              out_beat.value.i,
              out_beat.value.q,
              out_beat.tau,
              out_beat.freq,
              want.kind,
              want.index,
              want.value.i,
              want.value.q,
              want.tau,
              want.freq
              ));
      end
      if (out_beat.kind == BackSymbol) begin
        seen[out_beat.tok.ctx].push_back(out_beat);
        job_symbols[out_beat.tok.ctx]++;
      end
      if (out_beat.kind == BackJobEnd) begin
        check(job_symbols[out_beat.tok.ctx] <= 8, $sformatf(
              "context %0d: %0d symbols in one job", out_beat.tok.ctx, job_symbols[out_beat.tok.ctx]
              ));
        job_symbols[out_beat.tok.ctx] = 0;
        job_ends[out_beat.tok.ctx]++;
      end
    end
    if (rst_n && update_valid) begin
      if (expected_updates.size() == 0) begin
        check(0, $sformatf("unexpected frequency update of context %0d", update.ctx));
      end else begin
        check(update === expected_updates.pop_front(), $sformatf(
              "frequency update of context %0d delta %0d differs", update.ctx, $signed(update.delta)
              ));
        check(job_ends[update.ctx] == update_ends.pop_front(), $sformatf(
              "frequency update of context %0d not inside its estimate job", update.ctx));
      end
    end
  end

  // Cycles per job, token to token, for the budget figures
  typedef struct {
    int ctx;
    longint start;
    longint cycles;
  } interval_t;

  longint unsigned last_token_cycle = 0;
  token_t last_token;
  bit measure = 0;
  interval_t intervals[$];

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready && !in_beat.is_data && in_beat.tok.kind == TokJob) begin
      if (measure && last_token_cycle != 0) begin
        intervals.push_back('{last_token.ctx, last_token.start, cycle - last_token_cycle});
      end
      last_token_cycle = cycle;
      last_token = in_beat.tok;
    end
  end

  // INPUT DRIVER

  int gap_percent = 0;

  task automatic send(front_beat_t beat);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      in_valid <= 1'b0;
      in_beat  <= front_beat_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      @(posedge clk);
    end
    in_valid <= 1'b1;
    in_beat  <= beat;
    do @(posedge clk); while (!in_ready);
    in_valid <= 1'b0;
  endtask

  // BURST SYNTHESIS

  function automatic real rrc(real t);
    real beta;
    beta = 0.35;
    if (t < 1e-9 && t > -1e-9) return 1.0 - beta + 4.0 * beta / Pi;
    if ((t - 1.0 / (4.0 * beta)) < 1e-9 && (t - 1.0 / (4.0 * beta)) > -1e-9 ||
        (t + 1.0 / (4.0 * beta)) < 1e-9 && (t + 1.0 / (4.0 * beta)) > -1e-9) begin
      return (beta / $sqrt(2.0)) *
          ((1.0 + 2.0 / Pi) * $sin(Pi / (4.0 * beta)) + (1.0 - 2.0 / Pi) * $cos(Pi / (4.0 * beta)));
    end
    return ($sin(
        Pi * t * (1.0 - beta)
    ) + 4.0 * beta * t * $cos(
        Pi * t * (1.0 + beta)
    )) / (Pi * t * (1.0 - (4.0 * beta * t) ** 2));
  endfunction

  class burst_t;
    int ctx;
    mode_e mode;
    bit fast;
    longint start;
    longint coarse;
    real freq_hz;
    real phase;
    real timing;  // symbols
    real amplitude;
    int lead;
    int total;  // symbols of the burst
    bit preamble;  // clear for a burst of carrier only
    real phase_step;  // radians added from the preamble on
    gains_t timing_gains;
    int lock_job;
    int jobs;
    int symbol_i[BurstSymbols+MaxLead];
    int symbol_q[BurstSymbols+MaxLead];
    back_context model;
    longint correction;  // DDS word added by the front
    int correction_from;  // first decimated sample that sees it

    function new(int ctx_in, mode_e mode_in, bit fast_in, longint start_in, real freq_in,
                 real phase_in, real timing_in, int seed, int lead_in = 0, bit preamble_in = 1,
                 real phase_step_in = 0.0);
      int unsigned state;
      int first;
      ctx = ctx_in;
      mode = mode_in;
      fast = fast_in;
      start = start_in;
      freq_hz = freq_in;
      phase = phase_in;
      timing = timing_in;
      amplitude = 6000.0;
      timing_gains = Timing;
      lead = lead_in;
      total = BurstSymbols + lead;
      preamble = preamble_in;
      phase_step = phase_step_in;
      first = CarrierSymbols + lead;
      coarse = 32'h0123_4567 + seed;
      jobs = ((4 * total + 3) + (fast ? 15 : 7)) / (fast ? 16 : 8);
      lock_job = fast ? 48 : 96;
      correction = 0;
      correction_from = 1 << 30;
      state = seed * 32'd2654435761 + 1;
      for (int k = 0; k < total; k++) begin
        state = state * 1103515245 + 12345;
        if (k < first || !preamble) begin
          symbol_i[k] = 1;
          symbol_q[k] = 1;
        end else if (k < first + PreambleSymbols) begin
          // Only I alternates for OQPSK, to keep timing information in the preamble
          symbol_i[k] = ((k - first) % 2 == 0) ? -1 : 1;
          symbol_q[k] = (mode == ModeOqpsk) ? 1 : symbol_i[k];
        end else if (k < first + PreambleSymbols + UwSymbols) begin
          symbol_i[k] = UniqueWord[31-(k-first-PreambleSymbols)] ? -1 : 1;
          symbol_q[k] = symbol_i[k];
        end else begin
          symbol_i[k] = state[16] ? -1 : 1;
          symbol_q[k] = state[20] ? -1 : 1;
        end
      end
    endfunction

    function token_t init_token();
      token_t tok;
      tok = '0;
      tok.kind = TokInit;
      tok.ctx = CtxW'(ctx);
      tok.start = start;
      tok.freq = coarse[31:0];
      tok.cfg.mode = mode;
      tok.cfg.rate = fast ? Rate4800 : Rate2400;
      tok.cfg.uw = UniqueWord;
      tok.cfg.loops.carrier_acq = CarrierAcq;
      tok.cfg.loops.carrier_trk = fast ? CarrierTrk4800 : CarrierTrk2400;
      tok.cfg.loops.timing = timing_gains;
      return tok;
    endfunction

    function token_t job_token(int n);
      token_t tok;
      tok = '0;
      tok.kind = TokJob;
      tok.ctx = CtxW'(ctx);
      tok.start = start + 64 * n;
      return tok;
    endfunction

    // Decimated sample m: the symbols through the RRC pulse, on the carrier offset, less the
    // front's correction
    function cplx_t sample (int m);
      real sps;
      real centre;
      real re;
      real im;
      real angle;
      real out_re;
      real out_im;
      real scale;
      cplx_t z;
      int first;
      int last;
      mode_e sent_mode;
      // A build without QPSK demodulates every burst as BPSK, so it is sent as BPSK
      sent_mode = EnableQpsk ? mode : ModeBpsk;
      sps = fast ? 4.0 : 8.0;
      re = 0.0;
      im = 0.0;
      scale = (sent_mode == ModeBpsk) ? 1.0 : 1.0 / $sqrt(2.0);
      first = int'($floor(m / sps)) - 12;
      last = first + 26;
      for (int k = first; k <= last; k++) begin
        if (k >= 0 && k < total) begin
          centre = sps * (k + timing) - (fast ? 16.0 : 31.0);
          re += symbol_i[k] * rrc((m - centre) / sps);
          if (sent_mode != ModeBpsk) begin
            if (sent_mode == ModeOqpsk) centre += sps / 2.0;
            im += symbol_q[k] * rrc((m - centre) / sps);
          end
        end
      end
      re *= amplitude * scale;
      im *= amplitude * scale;
      angle = 2.0 * Pi * freq_hz * m / 19200.0 + phase;
      if (m >= sps * (CarrierSymbols + lead + timing) - (fast ? 16.0 : 31.0)) angle += phase_step;
      if (m >= correction_from) begin
        angle -= 2.0 * Pi * real'(correction) / 4294967296.0 * 4.0 * (m - correction_from);
      end
      out_re = re * $cos(angle) - im * $sin(angle);
      out_im = re * $sin(angle) + im * $cos(angle);
      z.i = longint'(out_re);
      z.q = longint'(out_im);
      return z;
    endfunction
  endclass

  // RUNNING BURSTS

  bit locked[32];

  task automatic send_init(burst_t burst);
    front_beat_t beat;
    back_beat_t  want;
    burst.model = new(burst.init_token(), EnableQpsk);
    locked[burst.ctx] = 0;
    seen[burst.ctx].delete();
    beat = '0;
    beat.tok = burst.init_token();
    want = '0;
    want.kind = BackToken;
    want.tok = beat.tok;
    expected.push_back(want);
    send(beat);
  endtask

  task automatic send_plain_token(token_t tok);
    front_beat_t beat;
    back_beat_t  want;
    beat = '0;
    beat.tok = tok;
    want = '0;
    want.kind = BackToken;
    want.tok = tok;
    expected.push_back(want);
    send(beat);
  endtask

  // Job n of the burst; waits for the previous job of the context to leave, as the scheduler does
  task automatic send_job(burst_t burst, int n, int ends_before);
    front_beat_t beat;
    cplx_t samples[16];
    bit update_due;
    longint delta;
    freq_update_t upd;

    while (job_ends[burst.ctx] < ends_before) @(posedge clk);
    if (n == burst.lock_job + 1 && !locked[burst.ctx]) begin
      @(negedge clk);
      lock <= 1'b1;
      lock_ctx <= CtxW'(burst.ctx);
      @(negedge clk);
      lock <= 1'b0;
      locked[burst.ctx] = 1;
    end

    for (int m = 0; m < 16; m++) samples[m] = burst.sample(16 * n + m);
    burst.model.job(burst.job_token(n), samples, locked[burst.ctx], expected, update_due, delta);
    if (update_due) begin
      upd.ctx   = CtxW'(burst.ctx);
      upd.delta = delta[31:0];
      expected_updates.push_back(upd);
      update_ends.push_back(ends_before);
      burst.correction = delta;
      burst.correction_from = 16 * (n + 1);
    end

    beat = '0;
    beat.tok = burst.job_token(n);
    send(beat);
    for (int m = 0; m < 16; m++) begin
      beat = '0;
      beat.is_data = 1'b1;
      beat.tok = burst.job_token(n);
      beat.value.i = MfW'(samples[m].i);
      beat.value.q = MfW'(samples[m].q);
      send(beat);
    end
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while ((expected.size() != 0 || busy) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    check(expected.size() == 0, $sformatf("%0d beats never left", expected.size()));
    check(expected_updates.size() == 0, "a frequency update never came");
  endtask

  task automatic run_alone(burst_t burst);
    int base;
    send_init(burst);
    base = job_ends[burst.ctx];
    for (int n = 0; n < burst.jobs; n++) begin
      send_job(burst, n, base + n);
    end
    drain();
  endtask

  // Rotation r of a pair: (I, Q), (Q, -I), (-I, -Q), (-Q, I)
  function automatic void rotate(int r, int i_in, int q_in, output int i_out, output int q_out);
    case (r)
      0: begin
        i_out = i_in;
        q_out = q_in;
      end
      1: begin
        i_out = q_in;
        q_out = -i_in;
      end
      2: begin
        i_out = -i_in;
        q_out = -q_in;
      end
      default: begin
        i_out = -q_in;
        q_out = i_in;
      end
    endcase
  endfunction

  // OQPSK pair of symbol j in alignment 0, (a(n), b(n)), or alignment 1, (b(n-1), -a(n)). The I value
  // of a pair was taken at tau(k-1) or tau(k-1) - 2, and that position names the symbol, so a timing
  // slip shows up as missing or wrong pairs. The negation is -1 - a, as frame sync takes it on soft
  // values, so a value of zero turns negative.
  function automatic bit pair_of(burst_t burst, int alignment, int j, output int pair_i,
                                 output int pair_q);
    pair_i = 0;
    pair_q = 0;
    for (int idx = 1; idx < seen[burst.ctx].size(); idx++) begin
      back_beat_t prev;
      back_beat_t cur;
      real position;
      prev = seen[burst.ctx][idx-1];
      cur = seen[burst.ctx][idx];
      position = real'(prev.tau) / 65536.0 - ((alignment == 0) ? 0.0 : 2.0);
      position = position / 4.0 - burst.timing;
      if (position - j <= 0.25 && j - position <= 0.25) begin
        pair_i = (alignment == 0) ? cur.value.i : prev.value.q;
        pair_q = (alignment == 0) ? cur.value.q : -1 - cur.value.i;
        return 1;
      end
    end
    return 0;
  endfunction

  // Decision errors of symbols first to last, two for a missing pair
  function automatic int pair_errors(burst_t burst, int first, int last, int alignment, int r);
    int wrong;
    wrong = 0;
    for (int j = first; j <= last; j++) begin
      int pair_i;
      int pair_q;
      int rot_i;
      int rot_q;
      if (!pair_of(burst, alignment, j, pair_i, pair_q)) begin
        wrong += 2;
      end else begin
        rotate(r, pair_i, pair_q, rot_i, rot_q);
        if ((rot_i >= 0 ? 1 : -1) != burst.symbol_i[j]) wrong++;
        if ((rot_q >= 0 ? 1 : -1) != burst.symbol_q[j]) wrong++;
      end
    end
    return wrong;
  endfunction

  // Mid-rise quantizer of frame sync, s stands for s + 1/2
  function automatic int soft_value(int value);
    int level;
    level = value >>> 10;
    return (level > 7) ? 7 : (level < -8) ? -8 : level;
  endfunction

  // UW correlation of frame sync over the pairs of the UW symbols, I + Q projection
  function automatic int uw_correlation(burst_t burst, int alignment, int r);
    int c;
    c = 0;
    for (int idx = 0; idx < UwSymbols; idx++) begin
      int pair_i;
      int pair_q;
      int rot_i;
      int rot_q;
      int u;
      if (pair_of(
              burst, alignment, CarrierSymbols + burst.lead + PreambleSymbols + idx, pair_i, pair_q
          )) begin
        rotate(r, soft_value(pair_i), soft_value(pair_q), rot_i, rot_q);
        u = UniqueWord[31-idx] ? -1 : 1;
        c += u * (rot_i + rot_q);
      end
    end
    return c;
  endfunction

  // A half-symbol lock is allowed for OQPSK. One alignment and rotation must give the whole payload,
  // and the UW search must pick that alignment and rotation above its threshold.
  task automatic check_oqpsk_pairs(burst_t burst, string name);
    int payload_first;
    int fit_wrong;
    int fit_alignment;
    int fit_r;
    int best_c;
    int best_alignment;
    int best_r;
    int best_wrong;
    payload_first = CarrierSymbols + burst.lead + PreambleSymbols + UwSymbols;
    fit_wrong = 1 << 30;
    fit_alignment = 0;
    fit_r = 0;
    best_c = -(1 << 30);
    best_alignment = 0;
    best_r = 0;
    for (int alignment = 0; alignment < 2; alignment++) begin
      for (int r = 0; r < 4; r++) begin
        int wrong;
        int c;
        wrong = pair_errors(burst, payload_first, burst.total - 1, alignment, r);
        if (wrong < fit_wrong) begin
          fit_wrong = wrong;
          fit_alignment = alignment;
          fit_r = r;
        end
        c = uw_correlation(burst, alignment, r);
        if (c > best_c) begin
          best_c = c;
          best_alignment = alignment;
          best_r = r;
        end
      end
    end
    best_wrong = pair_errors(burst, payload_first, burst.total - 1, best_alignment, best_r);
    $display("tb_cbd_back: %s: payload fits alignment %0d rotation %0d with %0d wrong decisions",
             name, fit_alignment, fit_r, fit_wrong);
    $display("tb_cbd_back: %s: UW search picks alignment %0d rotation %0d, c = %0d, threshold %0d",
             name, best_alignment, best_r, best_c, UwThreshold + (UwThreshold >> 1));
    check(fit_wrong == 0, $sformatf(
          "%s: no alignment and rotation fit the payload, best has %0d wrong decisions",
          name,
          fit_wrong
          ));
    check(best_c >= UwThreshold + (UwThreshold >> 1) && best_wrong == 0, $sformatf(
          "%s: UW search picks alignment %0d rotation %0d (c = %0d), %0d wrong decisions there",
          name,
          best_alignment,
          best_r,
          best_c,
          best_wrong
          ));
  endtask

  // Properties against the transmitted burst
  task automatic check_burst(burst_t burst, string name);
    real delta_hz;
    real truth_hz;
    int  wrong;
    int  symbols;
    real magnitude;
    int  first_check;
    bit  qpsk;

    qpsk = EnableQpsk && burst.mode != ModeBpsk;
    delta_hz = real'(burst.model.last_delta) * 76800.0 / 4294967296.0;
    truth_hz = burst.freq_hz;
    $display("tb_cbd_back: %s: frequency estimate %0.2f Hz for %0.2f Hz (ratio %0.4f), gain %0d",
             name, delta_hz, truth_hz, delta_hz / truth_hz, burst.model.gain);
    if (freq_truth) begin
      check(delta_hz - truth_hz < 2.0 && truth_hz - delta_hz < 2.0, $sformatf(
            "%s: frequency estimate %0.2f Hz, truth %0.2f Hz", name, delta_hz, truth_hz));
    end
    check(burst.model.zero_reads == 0, $sformatf(
          "%s: %0d reads outside the kept samples", name, burst.model.zero_reads));

    wrong = 0;
    symbols = 0;
    magnitude = 0.0;
    first_check = burst.fast ? 120 : 90;
    for (int idx = 0; idx < seen[burst.ctx].size(); idx++) begin
      back_beat_t beat;
      int k;
      beat = seen[burst.ctx][idx];
      k = beat.index;
      if (k >= first_check && k < burst.total) begin
        symbols++;
        if ((beat.value.i >= 0 ? 1 : -1) != burst.symbol_i[k]) wrong++;
        if (qpsk && (beat.value.q >= 0 ? 1 : -1) != burst.symbol_q[k]) wrong++;
        magnitude += (beat.value.i >= 0) ? beat.value.i : -beat.value.i;
        if (qpsk) magnitude += (beat.value.q >= 0) ? beat.value.q : -beat.value.q;
      end
    end
    magnitude = magnitude / (qpsk ? 2 * symbols : symbols);
    if (qpsk) magnitude = magnitude * $sqrt(2.0);
    $display("tb_cbd_back: %s: %0d symbols checked, amplitude %0.0f", name, symbols, magnitude);
    check(symbols >= burst.total - first_check - 2, $sformatf("%s: only %0d symbols", name, symbols
          ));
    if (qpsk && burst.mode == ModeOqpsk) begin
      check_oqpsk_pairs(burst, name);
    end else begin
      $display("tb_cbd_back: %s: %0d wrong decisions", name, wrong);
      check(wrong == 0, $sformatf("%s: %0d wrong decisions", name, wrong));
    end
    check(magnitude > 3600.0 && magnitude < 4600.0, $sformatf(
          "%s: amplitude %0.0f is not near 4096", name, magnitude));
  endtask

  // Decisions of the UW and payload against the burst, allowing the whole-symbol shift that a
  // correction of two MF samples may give, and a rotation for QPSK
  task automatic check_shifted(burst_t burst, string name);
    int best_wrong;
    int best_shift;
    int best_r;
    bit qpsk;
    qpsk = EnableQpsk && burst.mode == ModeQpsk;
    best_wrong = 1 << 30;
    best_shift = 0;
    best_r = 0;
    for (int shift = -1; shift <= 1; shift++) begin
      for (int r = 0; r < (qpsk ? 4 : 2); r++) begin
        int wrong;
        wrong = 0;
        foreach (seen[burst.ctx][idx]) begin
          back_beat_t beat;
          int k;
          int rot_i;
          int rot_q;
          beat = seen[burst.ctx][idx];
          k = int'(beat.index) + shift;
          if (k >= CarrierSymbols + burst.lead + PreambleSymbols && k < burst.total) begin
            if (qpsk) begin
              rotate(r, beat.value.i, beat.value.q, rot_i, rot_q);
            end else begin
              rot_i = (r == 0) ? beat.value.i : -beat.value.i;
              rot_q = 0;
            end
            if ((rot_i >= 0 ? 1 : -1) != burst.symbol_i[k]) wrong++;
            if (qpsk && (rot_q >= 0 ? 1 : -1) != burst.symbol_q[k]) wrong++;
          end
        end
        if (wrong < best_wrong) begin
          best_wrong = wrong;
          best_shift = shift;
          best_r = r;
        end
      end
    end
    $display("tb_cbd_back: %s: UW and payload fit shift %0d rotation %0d with %0d wrong decisions",
             name, best_shift, best_r, best_wrong);
    check(best_wrong == 0, $sformatf("%s: %0d wrong decisions at best", name, best_wrong));
  endtask

  // A start error of e MF samples (on-time value late for e > 0) is a burst timing of -e / 4
  // symbols, and the correction is taken modulo a symbol
  function automatic bit burst_tau_step_fits(burst_t burst, real offset);
    real step;
    real error;
    step  = real'(burst.model.set_tau_step) / 65536.0;
    error = step + 4.0 * offset;
    if (error > 2.0) error -= 4.0;
    if (error < -2.0) error += 4.0;
    return error < 0.5 && error > -0.5;
  endfunction

  // Window that holds the first preamble step
  function automatic int preamble_window(burst_t burst);
    return (CarrierSymbols + burst.lead - (burst.fast ? 120 : 90)) / 16;
  endfunction

  // Timed flags and tau of the beats seen, the set and the steps of the job after it
  task automatic check_acquisition(burst_t burst, string name, bit want_set);
    int timed_beats;
    int untimed_after;
    int set_jobs;
    int next_steps;
    int per_job;
    longint next_start;
    bit flat_tau;
    timed_beats = 0;
    untimed_after = 0;
    flat_tau = 1;
    per_job = burst.fast ? 4 : 2;
    foreach (seen[burst.ctx][idx]) begin
      if (seen[burst.ctx][idx].timed) timed_beats++;
      else if (timed_beats != 0) untimed_after++;
      if (idx > 0 && !seen[burst.ctx][idx].timed &&
          seen[burst.ctx][idx].tau - seen[burst.ctx][idx-1].tau != 32'h0004_0000) begin
        flat_tau = 0;
      end
    end
    $display(
        "tb_cbd_back: %s: %0d closes, set in job %0d, m1 + m2 = %0d, tau step %0.3f MF samples, phi %0.4f turn, nu change %0d, %0d timed beats",
        name, burst.model.closes, burst.model.set_job, burst.model.set_magnitude,
        real'(burst.model.set_tau_step) / 65536.0, real'(burst.model.set_phi) / 1048576.0,
        burst.model.set_nu_change, timed_beats);
    check(burst.model.closes > 0, $sformatf("%s: no timing window closed", name));
    check(untimed_after == 0, $sformatf(
          "%s: %0d beats without timed after a timed one", name, untimed_after));
    check(flat_tau, $sformatf("%s: tau moved by other than a symbol before the set", name));
    if (!want_set) begin
      check(burst.model.set_job < 0 && timed_beats == 0, $sformatf(
            "%s: timing set from a window without preamble", name));
      return;
    end
    check(burst.model.set_job >= 0 && timed_beats > 0, $sformatf("%s: timing never set", name));
    // Steps of the job after the set, counted on the beats of the RTL
    next_start = burst.start + 64 * (burst.model.set_job + 1);
    next_steps = 0;
    set_jobs   = 0;
    foreach (seen[burst.ctx][idx]) begin
      if (seen[burst.ctx][idx].tok.start == next_start) begin
        next_steps++;
        if (seen[burst.ctx][idx].timed) set_jobs++;
      end
    end
    $display("tb_cbd_back: %s: %0d steps in the job after the set, %0d in the model", name,
             next_steps, burst.model.job_steps[burst.model.set_job+1]);
    check(next_steps == burst.model.job_steps[burst.model.set_job+1] && set_jobs == next_steps,
          $sformatf("%s: job after the set gives %0d beats, %0d timed", name, next_steps, set_jobs
          ));
    check(next_steps >= per_job - 1 && next_steps <= per_job + 1, $sformatf(
          "%s: %0d steps in the job after the set", name, next_steps));
  endtask

  function automatic bit same_symbols(back_beat_t a[$], back_beat_t b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[idx]) begin
      if (a[idx].index != b[idx].index || a[idx].value != b[idx].value ||
          a[idx].tau != b[idx].tau) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Job classes: the estimate jobs, the jobs with loop steps and the others
  task automatic report_cycles(burst_t pair[2], string rate_name);
    string names[4];
    longint total[4];
    longint worst[4];
    int count[4];
    names = '{"plain", "estimate", "loop", "timing estimate"};
    total = '{0, 0, 0, 0};
    worst = '{0, 0, 0, 0};
    count = '{0, 0, 0, 0};
    foreach (intervals[idx]) begin
      int n;
      int j_first;
      int j_last;
      int cls;
      burst_t burst;
      burst = (intervals[idx].ctx == pair[0].ctx) ? pair[0] : pair[1];
      n = int'((intervals[idx].start - burst.start) / 64);
      j_first = n * (burst.fast ? 16 : 8);
      j_last = j_first + (burst.fast ? 15 : 7);
      cls = 0;
      if (j_last >= 4 * (burst.fast ? 66 : 38) && j_first <= 4 * (burst.fast ? 118 : 87)) cls = 1;
      if (j_last >= 4 * (burst.fast ? 120 : 90) + 2) cls = 2;
      if (burst.model.close_jobs.exists(n)) cls = 3;
      total[cls] += intervals[idx].cycles;
      count[cls]++;
      if (intervals[idx].cycles > worst[cls]) worst[cls] = intervals[idx].cycles;
    end
    for (int cls = 0; cls < 4; cls++) begin
      if (count[cls] != 0) begin
        $display("tb_cbd_back: %s baud, %s jobs: %0d jobs, %0.1f cycles on average, worst %0d",
                 rate_name, names[cls], count[cls], real'(total[cls]) / count[cls], worst[cls]);
      end
    end
  endtask

  // TESTS

  initial begin
    burst_t bursts[3];
    burst_t again;
    burst_t other;
    burst_t pair[2];
    back_beat_t alone[2][$];
    back_beat_t first_run[$];
    string rate_name;
    mode_e modes[3];
    real timings[3];
    token_t stray;
    int base[2];
    int first_close;
    int lead;

    in_valid = 1'b0;
    in_beat = '0;
    lock = 1'b0;
    lock_ctx = '0;
    fast_rate = !$test$plusargs("rate2400");
    freq_truth = $test$plusargs("freq_truth");
    if (!freq_truth) begin
      $display("tb_cbd_back: frequency estimate against the truth not checked in this run");
    end

    // An OQPSK burst alone at the given timing offset, for the half-symbol case
    if ($value$plusargs("oqpsk_timing=%f", oqpsk_timing)) begin
      repeat (4) @(posedge clk);
      rst_n = 1'b1;
      repeat (2) @(posedge clk);
      bursts[0] =
          new(2, ModeOqpsk, fast_rate, 64'd3000, fast_rate ? 12.0 : 6.0, 0.9, oqpsk_timing, 7);
      run_alone(bursts[0]);
      check_burst(bursts[0], $sformatf(
                  "OQPSK %s timing %0.2f", fast_rate ? "4800" : "2400", oqpsk_timing));
      $display("tb_cbd_back: %0d checks, %0d errors", checks, errors);
      if (errors != 0) $fatal(1, "tb_cbd_back: FAILED");
      $finish;
    end
    // Timing gains far above the register values throw tau both ways, so steps read outside the
    // kept samples and jobs stop at the step limit
    if ($test$plusargs("timing_stress")) begin
      int zero_reads;
      int capped_jobs;
      int symbols;
      repeat (4) @(posedge clk);
      rst_n = 1'b1;
      repeat (2) @(posedge clk);
      gap_percent = 10;
      ready_percent = 80;
      zero_reads = 0;
      capped_jobs = 0;
      symbols = 0;
      for (int idx = 0; idx < 3; idx++) begin
        bursts[idx] = new(
            5 + idx,
            idx == 0 ? ModeBpsk : idx == 1 ? ModeQpsk : ModeOqpsk,
            fast_rate,
            64'd2000 + 100 * idx,
            fast_rate ? 40.0 - 30.0 * idx : 20.0 - 15.0 * idx,
            1.5 * idx,
            0.2 + 0.1 * idx,
            31 + idx
        );
        bursts[idx].timing_gains = '{kp: 16'hffff, ki: 16'hffff};
        run_alone(bursts[idx]);
        zero_reads += bursts[idx].model.zero_reads;
        capped_jobs += bursts[idx].model.capped_jobs;
        symbols += seen[5+idx].size();
      end
      $display(
          "tb_cbd_back: timing stress: %0d symbols, %0d zero reads, %0d jobs at the step limit",
          symbols, zero_reads, capped_jobs);
      check(symbols > 0, "timing stress: no symbols");
      check(zero_reads > 0, "timing stress: no read outside the kept samples");
      check(capped_jobs > 0, "timing stress: no job reached the step limit");
      $display("tb_cbd_back: %0d checks, %0d errors", checks, errors);
      if (errors != 0) $fatal(1, "tb_cbd_back: FAILED");
      $finish;
    end

    rate_name = fast_rate ? "4800" : "2400";
    modes = '{ModeBpsk, ModeQpsk, ModeOqpsk};
    timings = '{-0.3, 0.45, 0.3};

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Each mode alone, with input gaps, output back-pressure, a stray abort and a void job
    gap_percent   = 20;
    ready_percent = 70;
    foreach (modes[idx]) begin
      bursts[idx] = new(
          idx,
          modes[idx],
          fast_rate,
          64'd1000 + 777 * idx,
          fast_rate ? 35.0 - 40.0 * idx : 18.0 - 20.0 * idx,
          0.7 + 2.1 * idx,
          timings[idx],
          idx + 1
      );
      send_init(bursts[idx]);
      base[0] = job_ends[idx];
      for (int n = 0; n < bursts[idx].jobs; n++) begin
        if (n == 20) begin
          stray = '0;
          stray.kind = TokAbort;
          stray.ctx = CtxW'(9);
          send_plain_token(stray);
          stray = bursts[idx].job_token(n);
          stray.void_job = 1'b1;
          while (job_ends[idx] < base[0] + n) @(posedge clk);
          send_plain_token(stray);
        end
        send_job(bursts[idx], n, base[0] + n);
      end
      drain();
      check_burst(bursts[idx], $sformatf("%s %s", modes[idx].name(), rate_name));
    end

    // Init clears the state: a burst, another burst on the same context, the first again
    other = new(1, ModeBpsk, fast_rate, 64'hf_ffc0 + 5, fast_rate ? -60.0 : -30.0, 4.0, 0.4, 11);
    again = new(
        1,
        EnableQpsk ? ModeQpsk : ModeBpsk,
        fast_rate,
        64'd4242,
        fast_rate ? 20.0 : 10.0,
        2.5,
        0.3,
        12
    );
    run_alone(again);
    first_run = seen[1];
    run_alone(other);
    check_burst(other, $sformatf("start across 2^20 %s", rate_name));
    again = new(
        1,
        EnableQpsk ? ModeQpsk : ModeBpsk,
        fast_rate,
        64'd4242,
        fast_rate ? 20.0 : 10.0,
        2.5,
        0.3,
        12
    );
    run_alone(again);
    check(same_symbols(first_run, seen[1]), "a burst after another on its context differs");

    // Two contexts interleaved job by job give what each gives alone
    gap_percent   = 0;
    ready_percent = 100;
    for (int idx = 0; idx < 2; idx++) begin
      pair[idx] = new(
          3 + idx,
          (idx != 0) ? ModeOqpsk : ModeBpsk,
          fast_rate,
          64'd9000 + 300 * idx,
          fast_rate ? 50.0 - 90.0 * idx : 25.0 - 45.0 * idx,
          1.0 + 3.0 * idx,
          0.25,
          21 + idx
      );
      run_alone(pair[idx]);
      alone[idx] = seen[3+idx];
    end
    for (int idx = 0; idx < 2; idx++) begin
      pair[idx] = new(
          3 + idx,
          (idx != 0) ? ModeOqpsk : ModeBpsk,
          fast_rate,
          64'd9000 + 300 * idx,
          fast_rate ? 50.0 - 90.0 * idx : 25.0 - 45.0 * idx,
          1.0 + 3.0 * idx,
          0.25,
          21 + idx
      );
      send_init(pair[idx]);
      base[idx] = job_ends[3+idx];
    end
    measure = 1;
    last_token_cycle = 0;
    for (int n = 0; n < pair[0].jobs; n++) begin
      for (int idx = 0; idx < 2; idx++) begin
        send_job(pair[idx], n, base[idx] + n);
      end
    end
    drain();
    measure = 0;
    for (int idx = 0; idx < 2; idx++) begin
      check(same_symbols(alone[idx], seen[3+idx]), $sformatf(
            "context %0d interleaved differs from alone", 3 + idx));
    end
    report_cycles(pair, rate_name);

    // Timing acquisition: windows without preamble, half a symbol either way, the carrier a
    // quarter turn off, and a set from the second window with nu restored from the first close
    bursts[0] = new(6, ModeBpsk, fast_rate, 64'd5000, fast_rate ? 15.0 : 8.0, 0.4, 0.3, 41, 0, 0);
    run_alone(bursts[0]);
    check_acquisition(bursts[0], $sformatf("carrier only %s", rate_name), 0);
    for (int idx = 0; idx < 4; idx++) begin
      real   offset;
      string name;
      offset = (idx == 0) ? 0.45 : (idx == 1) ? -0.45 : (idx == 2) ? 0.5 : -0.5;
      bursts[0] = new(
          7,
          (idx % 2 == 0) ? ModeBpsk : ModeQpsk,
          fast_rate,
          64'd6000 + 64 * idx,
          fast_rate ? -25.0 : -12.0,
          1.1 + idx,
          offset,
          51 + idx
      );
      name = $sformatf("%s timing %0.2f %s", bursts[0].mode.name(), offset, rate_name);
      run_alone(bursts[0]);
      check_acquisition(bursts[0], name, 1);
      check_shifted(bursts[0], name);
      check(burst_tau_step_fits(bursts[0], offset), $sformatf(
            "%s: tau step %0d is not the start error", name, bursts[0].model.set_tau_step));
    end
    for (int idx = 0; idx < 2; idx++) begin
      string name;
      bursts[0] = new(
          8,
          (idx == 0) ? ModeQpsk : ModeOqpsk,
          fast_rate,
          64'd7000 + 64 * idx,
          fast_rate ? 20.0 : 10.0,
          0.3,
          0.1,
          61 + idx,
          0,
          1,
          Pi / 2.0
      );
      name = $sformatf("%s quarter turn %s", bursts[0].mode.name(), rate_name);
      run_alone(bursts[0]);
      check_acquisition(bursts[0], name, 1);
      if (EnableQpsk && idx == 1) check_oqpsk_pairs(bursts[0], name);
      else check_shifted(bursts[0], name);
      if (EnableQpsk) begin
        check(bursts[0].model.set_phi > (1 << 17) || bursts[0].model.set_phi < -(1 << 17),
              $sformatf(
              "%s: carrier correction %0d is not near a quarter turn", name, bursts[0].model.set_phi
              ));
      end
    end
    bursts[0] = new(
        9,
        EnableQpsk ? ModeOqpsk : ModeBpsk,
        fast_rate,
        64'd8000,
        fast_rate ? 30.0 : 15.0,
        2.0,
        -0.4,
        71,
        MaxLead
    );
    run_alone(bursts[0]);
    check_acquisition(bursts[0], $sformatf("set from the second window %s", rate_name), 1);
    void'(bursts[0].model.close_jobs.first(first_close));
    check(bursts[0].model.set_job > first_close, $sformatf(
          "set from the second window %s: set at the first close", rate_name));
    check(bursts[0].model.set_nu_change != 0 && bursts[0].model.set_phi != 0, $sformatf(
          "set from the second window %s: nu or theta left unchanged by the set", rate_name));
    if (EnableQpsk)
      check_oqpsk_pairs(bursts[0], $sformatf("set from the second window %s", rate_name));
    else check_shifted(bursts[0], $sformatf("set from the second window %s", rate_name));

    // Windows partly preamble, between the two thresholds: 10 OQPSK preamble steps reach the
    // OQPSK Tt, 4 BPSK preamble steps stay below the BPSK Tt. The preamble starts at step 0 at
    // 4,800 baud and at step 30 at 2,400.
    lead = fast_rate ? 6 : 8;
    bursts[0] = new(
        10,
        EnableQpsk ? ModeOqpsk : ModeBpsk,
        fast_rate,
        64'd9000,
        fast_rate ? -10.0 : -5.0,
        0.6,
        0.2,
        81,
        lead
    );
    run_alone(bursts[0]);
    check_acquisition(bursts[0], $sformatf("partial window %s", rate_name), 1);
    check(bursts[0].model.closes == preamble_window(bursts[0]) + 1, $sformatf(
          "partial window %s: set at close %0d", rate_name, bursts[0].model.closes));
    if (EnableQpsk) begin
      check(bursts[0].model.set_magnitude < 107921, $sformatf(
            "partial window %s: m1 + m2 = %0d does not lie below the BPSK threshold",
            rate_name,
            bursts[0].model.set_magnitude
            ));
    end
    lead = fast_rate ? 12 : 14;
    bursts[0] = new(11, ModeBpsk, fast_rate, 64'd9500, fast_rate ? 10.0 : 5.0, 1.6, -0.2, 91, lead);
    run_alone(bursts[0]);
    check_acquisition(bursts[0], $sformatf("short partial window %s", rate_name), 1);
    check(bursts[0].model.closes == preamble_window(bursts[0]) + 2, $sformatf(
          "short partial window %s: set at close %0d", rate_name, bursts[0].model.closes));

    $display("tb_cbd_back: %s baud: %0d checks, %0d errors", rate_name, checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_cbd_back: FAILED");
    end
    $finish;
  end

endmodule
