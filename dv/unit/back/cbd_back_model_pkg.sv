// Behavioural model of the back stage, written from the arithmetic of the architecture note.

package cbd_back_model_pkg;

  import cbd_pkg::*;

  // ARITHMETIC

  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat(longint value, int width);
    longint high;
    longint low;
    high = (longint'(1) <<< (width - 1)) - 1;
    low  = -(longint'(1) <<< (width - 1));
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  function automatic longint wrap32(longint value);
    return value & 64'hffff_ffff;
  endfunction

  function automatic longint signed32(longint value);
    value = wrap32(value);
    return (value >= 64'h8000_0000) ? value - 64'h1_0000_0000 : value;
  endfunction

  // value mod 2^width as a signed number
  function automatic longint wrap_signed(longint value, int width);
    longint span;
    span  = longint'(1) <<< width;
    value = value & (span - 1);
    return (value >= (span >>> 1)) ? value - span : value;
  endfunction

  function automatic longint sinq(int phase);
    int quadrant;
    int index;
    quadrant = (phase >> 8) & 3;
    index = phase & 255;
    case (quadrant)
      0: return cbd_tables_pkg::SINE_QUARTER[index];
      1: return cbd_tables_pkg::SINE_QUARTER[255-index];
      2: return -cbd_tables_pkg::SINE_QUARTER[index];
      default: return -cbd_tables_pkg::SINE_QUARTER[255-index];
    endcase
  endfunction

  function automatic longint cosq(int phase);
    return sinq((phase + 256) & 1023);
  endfunction

  // Vectoring CORDIC: angle in 1/2^20 turn, magnitude times 1.6468
  function automatic void cordic(longint x_in, longint y_in, output longint angle,
                                 output longint magnitude);
    longint x;
    longint y;
    longint next_x;
    x = x_in;
    y = y_in;
    angle = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      angle = longint'(1) <<< 19;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        next_x = x + (y >>> i);
        y = y - (x >>> i);
        angle = angle + cbd_tables_pkg::CORDIC_ATAN[i];
      end else begin
        next_x = x - (y >>> i);
        y = y + (x >>> i);
        angle = angle - cbd_tables_pkg::CORDIC_ATAN[i];
      end
      x = next_x;
    end
    angle = angle & ((longint'(1) <<< 20) - 1);
    magnitude = x;
  endfunction

  function automatic longint farrow(longint xm1, longint x0, longint xp1, longint xp2, longint mu);
    longint c3;
    longint c2;
    longint c1;
    longint t;
    c3 = -xm1 + 3 * x0 - 3 * xp1 + xp2;
    c2 = 3 * xm1 - 6 * x0 + 3 * xp1;
    c1 = -2 * xm1 - 3 * x0 + 6 * xp1 - xp2;
    t  = (c3 * mu) >>> 16;
    t  = ((t + c2) * mu) >>> 16;
    t  = ((t + c1) * mu) >>> 16;
    return sat(rnd((t + 6 * x0) * 10923, 16), 16);
  endfunction

  // Hard decision: +1 for zero or more
  function automatic int decide(longint value);
    return (value >= 0) ? 1 : -1;
  endfunction

  // Mean of an OQPSK rail half a symbol from its own strobe, c_trans
  localparam longint OqpskTransition = 1830;

  // Timing acquisition: window length in steps, Tt by mode, u0 of QPSK
  localparam int TimingWindow = 16;
  localparam longint TimingThreshold = 107921;
  localparam longint TimingThresholdOqpsk = 76314;
  localparam longint QpskDirection = longint'(1) <<< 17;

  // PER-CONTEXT MODEL

  typedef struct {
    longint i;
    longint q;
  } cplx_t;

  class back_context;
    // Settings
    token_t init_tok;
    mode_e mode;
    bit fast;
    longint freq;

    // Samples from the start sample on
    cplx_t z[$];
    cplx_t w[$];
    cplx_t v[$];  // frequency window
    cplx_t phase_v[$];

    // Loop state
    bit loop_on;
    longint tau, iota, theta, nu, gain;
    int step;
    int ui_prev, uq_prev;
    longint dq_prev, di_prev;

    // Timing acquisition
    bit timed;
    bit close;
    longint ci, cq, si, sq;
    longint nu_saved;

    // Results kept for the checks
    longint last_delta;
    longint last_angle;
    longint last_magnitude;
    int zero_reads;  // samples read outside the kept and the job's own samples
    int capped_jobs;  // jobs that stopped at the step limit with a step still due
    int closes;
    int set_job;  // job that set the timing, -1 before
    longint set_magnitude;  // m1 + m2 of the last close
    longint set_tau_step;  // da >>> 2 of the set
    longint set_phi;  // phi of the set
    longint set_nu_change;  // nu0 - nu at the set
    int job_steps[int];  // loop steps by job index
    bit close_jobs[int];  // jobs that closed a timing window

    function new(token_t tok, bit enable_qpsk);
      init_tok = tok;
      fast = (tok.cfg.rate == Rate4800);
      mode = ModeBpsk;
      if (enable_qpsk && (tok.cfg.mode == ModeQpsk || tok.cfg.mode == ModeOqpsk)) begin
        mode = tok.cfg.mode;
      end
      freq = tok.freq;
      loop_on = 0;
      zero_reads = 0;
      capped_jobs = 0;
      timed = 0;
      close = 0;
      closes = 0;
      set_job = -1;
      set_magnitude = 0;
      set_tau_step = 0;
      set_phi = 0;
      set_nu_change = 0;
    endfunction

    function int freq_first();
      return fast ? 66 : 38;
    endfunction

    function int phase_first();
      return fast ? 111 : 80;
    endfunction

    function int loop_symbol();
      return fast ? 120 : 90;
    endfunction

    function cplx_t z_at(int m);
      cplx_t zero;
      zero.i = 0;
      zero.q = 0;
      return (m < 0) ? zero : z[m];
    endfunction

    function cplx_t mf_output(int j);
      cplx_t  out;
      longint acc_i;
      longint acc_q;
      acc_i = 0;
      acc_q = 0;
      if (fast) begin
        for (int i = 0; i <= 32; i++) begin
          acc_i += longint'(cbd_tables_pkg::RRC4[i]) * z_at(j - i).i;
          acc_q += longint'(cbd_tables_pkg::RRC4[i]) * z_at(j - i).q;
        end
      end else begin
        for (int i = 0; i <= 64; i++) begin
          acc_i += longint'(cbd_tables_pkg::RRC8[i]) * z_at(2 * j + 1 - i).i;
          acc_q += longint'(cbd_tables_pkg::RRC8[i]) * z_at(2 * j + 1 - i).q;
        end
      end
      out.i = sat(rnd(acc_i, 15), 16);
      out.q = sat(rnd(acc_q, 15), 16);
      return out;
    endfunction

    // Frequency estimate over the 32 symbols, DDS correction
    function longint frequency_estimate();
      longint r_re;
      longint r_im;
      longint x;
      longint y;
      longint angle;
      longint magnitude;
      longint a;
      longint k;
      int s;
      r_re = 0;
      r_im = 0;
      for (int m = 1; m <= 16; m++) begin
        for (int kk = 16; kk <= 31; kk++) begin
          r_re += v[kk].i * v[kk-m].i + v[kk].q * v[kk-m].q;
          r_im += v[kk].q * v[kk-m].i - v[kk].i * v[kk-m].q;
        end
      end
      s = 0;
      while (((r_re >>> s) > 4194303) || ((r_re >>> s) < -4194304) ||
             ((r_im >>> s) > 4194303) || ((r_im >>> s) < -4194304)) begin
        s++;
      end
      x = r_re >>> s;
      y = r_im >>> s;
      cordic(x, y, angle, magnitude);
      last_angle = angle;
      a = (angle >= (1 << 19)) ? angle - (1 << 20) : angle;
      k = fast ? 7710 : 3855;
      return rnd(a * k, 8);
    endfunction

    function void phase_estimate();
      longint p_re;
      longint p_im;
      longint angle;
      longint magnitude;
      p_re = 0;
      p_im = 0;
      foreach (phase_v[idx]) begin
        p_re += phase_v[idx].i;
        p_im += phase_v[idx].q;
      end
      cordic(p_re, p_im, angle, magnitude);
      last_magnitude = magnitude;
      theta = wrap32(angle <<< 12);
      if (mode != ModeBpsk) begin
        theta = wrap32(theta - (longint'(1) <<< 29));
      end
      gain = 64'd3536390726 / ((magnitude > 1) ? magnitude : 1);
      if (gain > 16777215) gain = 16777215;
      tau = longint'(4 * loop_symbol()) <<< 16;
      iota = 0;
      nu = 0;
      step = 0;
      ci = 0;
      cq = 0;
      si = 0;
      sq = 0;
      nu_saved = 0;
      loop_on = 1;
    endfunction

    // Window close: the CORDIC of C + jS and C - jS, and the set when their magnitudes reach Tt
    function void timing_estimate(int job_index);
      longint alpha, beta, m1, m2;
      longint da, sa, phi;
      cordic(wrap_signed(ci - sq, 24), wrap_signed(cq + si, 24), alpha, m1);
      cordic(wrap_signed(ci + sq, 24), wrap_signed(cq - si, 24), beta, m2);
      closes++;
      set_magnitude = m1 + m2;
      if (m1 + m2 >= ((mode == ModeOqpsk) ? TimingThresholdOqpsk : TimingThreshold)) begin
        da = wrap_signed(alpha - beta, 20);
        sa = wrap_signed(alpha + beta, 20);
        phi = wrap_signed((sa >>> 1) - ((mode == ModeQpsk) ? QpskDirection : 0), 19);
        tau = wrap32(tau - (da >>> 2));
        theta = wrap32(theta + (phi <<< 12));
        set_tau_step = da >>> 2;
        set_phi = phi;
        set_nu_change = nu_saved - nu;
        set_job = job_index;
        nu = nu_saved;
        timed = 1;
      end
      nu_saved = nu;
      ci = 0;
      cq = 0;
      si = 0;
      sq = 0;
    endfunction

    function cplx_t normalize_derotate(cplx_t sample, longint phase32);
      cplx_t a;
      cplx_t d;
      int p;
      a.i = sat(rnd(sample.i * gain, 16), 16);
      a.q = sat(rnd(sample.q * gain, 16), 16);
      p   = int'(wrap32(phase32) >> 22);
      d.i = sat(rnd(a.i * cosq(p) + a.q * sinq(p), 15), 16);
      d.q = sat(rnd(a.q * cosq(p) - a.i * sinq(p), 15), 16);
      return d;
    endfunction

    // Only the 8 MF samples before the job and the job's own samples can be read, others are zero
    function cplx_t w_read(int j, int j_first, int j_last);
      cplx_t zero;
      zero.i = 0;
      zero.q = 0;
      if (j < 0 || j < j_first - 8 || j > j_last) begin
        zero_reads++;
        return zero;
      end
      return w[j];
    endfunction

    function cplx_t interpolate(int n, longint mu, int j_first, int j_last);
      cplx_t x [4];
      cplx_t y;
      for (int tap = 0; tap < 4; tap++) x[tap] = w_read(n - 1 + tap, j_first, j_last);
      y.i = farrow(x[0].i, x[1].i, x[2].i, x[3].i, mu);
      y.q = farrow(x[0].q, x[1].q, x[2].q, x[3].q, mu);
      return y;
    endfunction

    // One loop step; returns 1 with a symbol beat when the step gives one
    function bit run_step(token_t tok, bit tracking, int j_first, int j_last,
                          output back_beat_t beat);
      int n;
      longint mu;
      cplx_t on;
      cplx_t mid;
      cplx_t d;
      cplx_t md;
      int ui, uq, uq_cur;
      longint et, ec, e;
      longint kp, ki, kpt, kit;
      longint step_tau;
      bit gives;

      n = int'(tau >>> 16);
      mu = tau & 16'hffff;
      step_tau = tau;
      on = interpolate(n, mu, j_first, j_last);
      mid = interpolate(n - 2, mu, j_first, j_last);
      d = normalize_derotate(on, theta);
      md = normalize_derotate(mid, theta - (nu >>> 1));

      ui = decide(d.i);
      et = 0;
      ec = 0;
      case (mode)
        ModeQpsk: begin
          uq_cur = decide(d.q);
          et = md.i * ((ui_prev - ui) / 2) + md.q * ((uq_prev - uq_cur) / 2);
          e = d.q * ui - d.i * uq_cur;
          ec = (e * 181) >>> 8;
        end
        ModeOqpsk: begin
          uq_cur = decide(md.q);  // uQ(k-1)
          et = md.i * ((ui_prev - ui) / 2) + dq_prev * ((uq_prev - uq_cur) / 2);
          if (step > 0) begin
            e = (dq_prev - OqpskTransition * (uq_prev + uq_cur)) * ui_prev -
                (md.i - OqpskTransition * (ui_prev + ui)) * uq_cur;
            ec = (e * 181) >>> 8;
          end
        end
        default: begin
          uq_cur = 1;
          et = md.i * ((ui_prev - ui) / 2);
          ec = d.q * ui;
        end
      endcase
      // The detector is not applied until the timing is set
      if (step == 0 || (mode == ModeOqpsk && step == 1) || !timed) et = 0;
      et = sat(et, 16);
      ec = sat(ec, 16);

      kp = tracking ? init_tok.cfg.loops.carrier_trk.kp : init_tok.cfg.loops.carrier_acq.kp;
      ki = tracking ? init_tok.cfg.loops.carrier_trk.ki : init_tok.cfg.loops.carrier_acq.ki;
      kpt = init_tok.cfg.loops.timing.kp;
      kit = init_tok.cfg.loops.timing.ki;

      // Symbol
      beat = '0;
      beat.kind = BackSymbol;
      beat.tok = tok;
      beat.tau = step_tau[31:0];
      beat.timed = timed;
      gives = 1;
      if (mode == ModeOqpsk) begin
        gives = (step >= 1);
        beat.index = SymbolW'(loop_symbol() + step - 1);
        beat.value.i = MfW'(di_prev);
        beat.value.q = MfW'(md.q);
      end else begin
        beat.index   = SymbolW'(loop_symbol() + step);
        beat.value.i = MfW'(d.i);
        beat.value.q = MfW'(d.q);
      end

      // Loop update in order
      nu = sat(nu + ec * ki, 32);
      theta = wrap32(theta + nu + ((ec * kp) <<< 4));
      if (!timed) begin
        longint sign;
        sign = (step % 2 == 1) ? -1 : 1;
        ci   = wrap_signed(ci + sign * d.i, 24);
        cq   = wrap_signed(cq + sign * d.q, 24);
        si   = wrap_signed(si + sign * md.i, 24);
        sq   = wrap_signed(sq + sign * md.q, 24);
        if (step % TimingWindow == TimingWindow - 1) close = 1;
      end

      if (tracking) iota = sat(iota + rnd(et * kit, 16), 24);
      if (timed) tau = wrap32(tau + (4 <<< 16) + ((et * kpt) >>> (tracking ? 10 : 8)) + iota);
      else tau = wrap32(tau + (4 <<< 16));

      ui_prev = ui;
      uq_prev = uq_cur;
      dq_prev = d.q;
      di_prev = d.i;
      step++;
      return gives;
    endfunction

    // One job of 16 decimated samples; appends the expected beats
    function void job(token_t tok, cplx_t samples[16], bit tracking, ref back_beat_t beats[$],
                      output bit update, output longint delta);
      int job_index;
      int j_first;
      int per_job;
      int j_last;
      int steps;
      back_beat_t beat;
      back_beat_t end_beat;

      update = 0;
      delta = 0;
      job_index = int'(((tok.start - init_tok.start) & 64'hf_ffff) >> 6);
      per_job = fast ? 16 : 8;
      j_first = job_index * per_job;
      j_last = j_first + per_job - 1;
      if (z.size() != job_index * 16 || w.size() != j_first) begin
        $fatal(1, "cbd_back_model: job %0d out of order (%0d samples held)", job_index, z.size());
      end
      foreach (samples[idx]) z.push_back(samples[idx]);

      for (int j = j_first; j <= j_last; j++) begin
        w.push_back(mf_output(j));
        if (j % 4 == 0) begin
          int k;
          k = j / 4;
          if (k >= freq_first() && k < freq_first() + 32) begin
            v.push_back(w[j]);
            if (k == freq_first() + 31) begin
              delta = frequency_estimate();
              last_delta = delta;
              update = 1;
              freq = wrap32(freq + delta);
            end
          end
          if (k >= phase_first() && k < phase_first() + 8) begin
            phase_v.push_back(w[j]);
            if (k == phase_first() + 7) phase_estimate();
          end
        end
      end

      steps = 0;
      while (loop_on && steps < 8 && (tau >>> 16) + 2 <= j_last) begin
        if (run_step(tok, tracking, j_first, j_last, beat)) beats.push_back(beat);
        steps++;
      end
      if (loop_on && steps == 8 && (tau >>> 16) + 2 <= j_last) capped_jobs++;
      job_steps[job_index] = steps;
      if (close) begin
        close_jobs[job_index] = 1;
        timing_estimate(job_index);
        close = 0;
      end

      end_beat = '0;
      end_beat.kind = BackJobEnd;
      end_beat.tok = tok;
      end_beat.freq = freq[31:0];
      beats.push_back(end_beat);
    endfunction
  endclass

endpackage
