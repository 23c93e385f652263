// Self-checking testbench of the frame synchronizer on synthesized symbol streams.

module tb_cbd_frame_sync;

  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned MaxErrors = 20;  // ahead of the simulator's own limit of 200
  localparam int unsigned JobBudget = 688;  // pipeline cycles per job at 4,800 baud
  localparam int Amplitude = 4096;
  localparam int Diagonal = 2896;  // 4096 / sqrt(2)
  localparam logic [31:0] DefaultUw = 32'h1ACF_FC1D;
  localparam logic [15:0] DefaultPilot = 16'h396C;
  localparam int NumContextsMax = 2 ** CtxW;

  // CLOCK, RESET AND DUT

  logic clk = 1'b0;
  logic rst_n;

  always #(ClockPeriod / 2) clk = !clk;

  logic                  beat_valid;
  logic                  beat_ready;
  back_beat_t            beat;
  logic                  lock;
  logic       [CtxW-1:0] lock_ctx;
  logic                  retire;
  logic       [CtxW-1:0] retire_ctx;
  logic                  finishing;
  logic       [CtxW-1:0] finishing_ctx;
  logic                  init;
  logic       [CtxW-1:0] init_ctx;
  logic                  rec_write;
  rec_write_t            rec_write_data;
  logic                  finish_valid;
  logic                  finish_ready;
  header_t               finish;
  logic                  busy;

  cbd_frame_sync #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .free_clk_i      (clk),
      .test_en_i       (1'b0),
      .rst_ni          (rst_n),
      .beat_valid_i    (beat_valid),
      .beat_ready_o    (beat_ready),
      .beat_i          (beat),
      .lock_o          (lock),
      .lock_ctx_o      (lock_ctx),
      .retire_o        (retire),
      .retire_ctx_o    (retire_ctx),
      .finishing_o     (finishing),
      .finishing_ctx_o (finishing_ctx),
      .init_o          (init),
      .init_ctx_o      (init_ctx),
      .rec_write_o     (rec_write),
      .rec_write_data_o(rec_write_data),
      .finish_valid_o  (finish_valid),
      .finish_ready_i  (finish_ready),
      .finish_o        (finish),
      .busy_o          (busy),
      .active_o        ()
  );

  // BOOKKEEPING

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_cbd_frame_sync: %s", what);
      if (errors >= MaxErrors) $fatal(1, "tb_cbd_frame_sync: too many failed checks");
    end
  endfunction

  // FIXED-POINT ARITHMETIC

  function automatic int rnd(int x, int n);
    return (x + (1 << (n - 1))) >>> n;
  endfunction

  // Mid-rise quantizer, floor of d / 1024 clamped to -8..7
  function automatic int soft_of(int d);
    int s;
    s = int'($floor(real'(d) / 1024.0));
    if (s > 7) s = 7;
    if (s < -8) s = -8;
    return s;
  endfunction

  // rot(r) of (I, Q): (I, Q), (Q, -I), (-I, -Q), (-Q, I)
  function automatic void rot(int r, int i, int q, output int ri, output int rq);
    case (r & 3)
      0: begin
        ri = i;
        rq = q;
      end
      1: begin
        ri = q;
        rq = -i;
      end
      2: begin
        ri = -i;
        rq = -q;
      end
      default: begin
        ri = -q;
        rq = i;
      end
    endcase
  endfunction

  // A record value s stands for s + 1/2, so its negative is -s - 1
  function automatic void rot_soft(int r, int i, int q, output int ri, output int rq);
    case (r & 3)
      0: begin
        ri = i;
        rq = q;
      end
      1: begin
        ri = q;
        rq = -i - 1;
      end
      2: begin
        ri = -i - 1;
        rq = -q - 1;
      end
      default: begin
        ri = -q - 1;
        rq = i;
      end
    endcase
  endfunction

  // Multiply by j^r, the channel that rot(r) undoes
  function automatic void channel(int r, int i, int q, output int ci, output int cq);
    rot((4 - (r & 3)) & 3, i, q, ci, cq);
  endfunction

  function automatic longint log2_fixed(longint x);
    int e;
    longint m;
    if (x == 0) return 0;
    e = 0;
    while ((x >> (e + 1)) != 0) e++;
    m = ((x << 8) >> e) & 255;
    return 256 * e + cbd_tables_pkg::LOG2_FRAC[m];
  endfunction

  function automatic int saturate16(longint x);
    if (x > 32767) return 32767;
    if (x < -32768) return -32768;
    return int'(x);
  endfunction

  // REFERENCE MODEL

  class context_model;
    burst_cfg_t cfg;
    logic [63:0] start;
    logic [31:0] freq;
    // Every symbol beat since the init: soft values (a, b) and derotated values
    int soft_a[$];
    int soft_b[$];
    int dero_i[$];
    int dero_q[$];
    bit locked;
    bit finished;
    bit ending;
    bit lock_in_job;
    status_e status;
    int alignment;
    int rotation;
    int lock_rotation;
    int data_count;
    bit in_pilot;
    int pilot_beats;
    bit pilot_due;  // block complete, checked on the next symbol beat
    int slips;
    logic [71:0] timestamp;
    int esn0;
    // UW candidate waiting for the next symbol beat
    bit held;
    bit held_final;
    int held_c;
    int held_alignment;
    int held_rotation;
    logic [31:0] held_tau;
    logic [31:0] slip_reference;  // tau - 2^18 n at lock or the last passed pilot check

    function new(token_t tok);
      cfg = tok.cfg;
      start = tok.start;
      freq = tok.freq;
      timestamp = '0;
    endfunction

    function bit two_components();
      return Cfg.enable_qpsk && cfg.mode != ModeBpsk;
    endfunction

    // SLIP WATCH

    function void take_reference(back_beat_t b);
      slip_reference = b.tau - (32'(b.index) << 18);
    endfunction

    // Deviation as a signed 32-bit value, outside -98304 to 98304 ends the burst
    function bit slipped(back_beat_t b);
      int deviation;
      deviation = int'(b.tau - (32'(b.index) << 18) - slip_reference);
      return deviation > 98304 || deviation < -98304;
    endfunction

    function bit oqpsk();
      return Cfg.enable_qpsk && cfg.mode == ModeOqpsk;
    endfunction

    function int threshold(logic [7:0] thr);
      return two_components() ? thr + (thr >> 1) : thr;
    endfunction

    function int proj(int i, int q);
      return two_components() ? i + q : i;
    endfunction

    // Pair of beat m: (a(m), b(m)) in alignment 0, (b(m-1), -a(m)) in alignment 1, with a zero
    // standing in for the beat before the first. A soft value is negated as -1 - a.
    function void pair(int align, int m, output int si, output int sq, output int di,
                       output int dq);
      if (align == 0) begin
        si = soft_a[m];
        sq = soft_b[m];
        di = dero_i[m];
        dq = dero_q[m];
      end else begin
        si = (m > 0) ? soft_b[m-1] : 0;
        sq = -1 - soft_a[m];
        di = (m > 0) ? dero_q[m-1] : 0;
        dq = -dero_i[m];
      end
    endfunction

    // c(r) over the 32 pairs that end back beats before the newest, UW bit 31 for the oldest
    function int uw_corr(int align, int r, int back = 0);
      int c;
      c = 0;
      for (int i = 0; i < 32; i++) begin
        int si, sq, di, dq, ri, rq;
        pair(align, soft_a.size() - back - 32 + i, si, sq, di, dq);
        rot(r, si, sq, ri, rq);
        c += (cfg.uw[31-i] ? -1 : 1) * proj(ri, rq);
      end
      return c;
    endfunction

    // M over the 32 beats (a(n), b(n)) of the window, with m(s) = s or -1 - s
    function int window_magnitude();
      int sum;
      sum = 0;
      for (int n = soft_a.size() - 32; n < soft_a.size(); n++) begin
        sum += (soft_a[n] >= 0 ? soft_a[n] : -1 - soft_a[n]);
        sum += (soft_b[n] >= 0 ? soft_b[n] : -1 - soft_b[n]);
      end
      return sum;
    endfunction

    // c(a, o, r) of the pilot block whose first beat is p
    function int pilot_corr(int align, int p, int o, int r);
      int c;
      c = 0;
      for (int i = 0; i < 16; i++) begin
        int si, sq, di, dq, ri, rq;
        pair(align, p + o + i, si, sq, di, dq);
        rot(rotation + r, si, sq, ri, rq);
        c += (cfg.pilot[15-i] ? -1 : 1) * proj(ri, rq);
      end
      return c;
    endfunction

    // Pilot rules in their order: 0 passed, 1 off grid, 2 below the loss threshold, 3 at
    // another rotation
    function int pilot_rule(int p);
      int best;
      int c0;
      int c1;
      bit off_valid;
      best = 0;
      c0   = pilot_corr(alignment, p, 0, 0);
      for (int r = 1; r < 4; r++) begin
        int c;
        c = pilot_corr(alignment, p, 0, r);
        if (c > c0) begin
          best = r;
          c0   = c;
        end
      end
      off_valid = 1'b0;
      c1 = 0;
      for (int other = 0; other < (oqpsk() ? 2 : 1); other++) begin
        for (int o = -1; o <= 1; o++) begin
          if (other == 0 && o == 0) continue;
          for (int r = 0; r < 4; r++) begin
            int c;
            c = pilot_corr(alignment ^ other, p, o, r);
            if (!off_valid || c > c1) c1 = c;
            off_valid = 1'b1;
          end
        end
      end
      if (off_valid && c1 > c0 && c1 >= threshold(cfg.pilot_thr)) return 1;
      if (c0 < threshold(cfg.loss_thr)) return 2;
      if (best != 0) return 3;
      return 0;
    endfunction

    // Over the held window, which ends one beat before the newest
    function int estimate_esn0();
      longint sa;
      longint energy;
      longint num;
      longint den;
      longint diff;
      sa = 0;
      energy = 0;
      for (int i = 0; i < 32; i++) begin
        int si, sq, di, dq, ri, rq, u;
        longint p;
        pair(alignment, soft_a.size() - 33 + i, si, sq, di, dq);
        rot(rotation, di, dq, ri, rq);
        u = cfg.uw[31-i] ? -1 : 1;
        if (two_components()) begin
          p = (longint'(u) * (ri + rq) * 181) >>> 8;
        end else begin
          p = u * ri;
        end
        sa += p;
        energy += longint'(ri) * ri + longint'(rq) * rq;
      end
      num = sa * sa;
      den = 32 * energy - num;
      if (den <= 0) den = 1;
      diff = log2_fixed(num) - log2_fixed(den);
      return saturate16((diff * 771 + 2048) >>> 12);
    endfunction
  endclass

  context_model models[NumContextsMax];

  typedef struct {
    int ctx;
    bit after_lock;  // the job found the UW, so its lock pulse comes first
  } retire_t;

  typedef struct {
    header_t header;
    int retires;  // retires of the context due by the finish
  } finish_t;

  rec_write_t exp_writes[$];
  finish_t exp_finishes[$];
  int exp_retire_count[NumContextsMax];
  int exp_locks[$];
  retire_t exp_retires[$];
  int exp_finishing[$];
  int exp_inits[$];
  int exp_slips = 0;
  int lock_alignment[int];  // by burst, as the model found it
  int lock_corr[int][8];  // c of {alignment, r} at lock, by burst
  int failed_rule[int];  // pilot rule that ended the burst, by burst
  int held_index[int];  // symbol index of the last candidate held, by burst
  int replacements[int];  // held candidates replaced, by burst
  int watch_index[int];  // symbol index on which the slip watch ended the burst, by burst
  int no_uw_index[int];  // symbol index on which the search ended the burst as NO_UW, by burst

  function automatic header_t model_header(int ctx);
    header_t h;
    context_model m;
    m = models[ctx];
    h = '0;
    h.status = m.status;
    h.mode = m.cfg.mode;
    h.rate = m.cfg.rate;
    h.segment = m.cfg.segment;
    h.ctx = CtxW'(ctx);
    h.symbols = 13'(m.data_count);
    h.slips = 8'(m.slips);
    h.freq = m.freq;
    h.esn0 = 16'(m.esn0);
    if (m.locked) begin
      h.rotation  = 2'(m.lock_rotation);
      h.timestamp = m.timestamp[71:8];
      h.fraction  = m.timestamp[7:0];
    end
    return h;
  endfunction

  function automatic void model_finish(int ctx, status_e status);
    models[ctx].finished = 1'b1;
    models[ctx].status   = status;
    models[ctx].ending   = 1'b1;
  endfunction

  // Returns 1 when the held candidate is taken on this beat, which is then the first data symbol
  function automatic bit model_search(int ctx, int burst, back_beat_t b);
    context_model m;
    int best_align;
    int best;
    int best_c;
    bit found;
    int corr[8];
    m = models[ctx];
    if (m.soft_a.size() < 32) return 1'b0;

    // Largest c, on a tie the lower alignment and then the lower r
    best_align = 0;
    best = 0;
    best_c = m.uw_corr(0, 0);
    for (int align = 0; align < (m.oqpsk() ? 2 : 1); align++) begin
      for (int r = 0; r < 4; r++) begin
        int c;
        c = m.uw_corr(align, r);
        corr[4*align+r] = c;
        if (c > best_c) begin
          best_align = align;
          best = r;
          best_c = c;
        end
      end
    end
    found = best_c >= m.threshold(m.cfg.uw_thr) && 16 * best_c >= 10 * m.window_magnitude();

    if (m.held && (m.held_final || !(found && best_c > m.held_c))) begin
      logic [31:0] span;
      logic [31:0] tau_uw;
      m.held = 1'b0;
      m.locked = 1'b1;
      m.lock_in_job = 1'b1;
      m.alignment = m.held_alignment;
      m.rotation = m.held_rotation;
      m.lock_rotation = m.held_rotation;
      span = !m.oqpsk() ? 32'(124 << 16) : (m.held_alignment == 1) ? 32'(130 << 16) :
          32'(128 << 16);
      tau_uw = m.held_tau - span;
      if (m.cfg.rate == Rate4800) begin
        m.timestamp = {m.start, 8'd0} + 72'(tau_uw >> 6) - 72'd19584;
      end else begin
        m.timestamp = {m.start, 8'd0} + 72'(tau_uw >> 5) - 72'd34944;
      end
      m.esn0 = Cfg.enable_esn0 ? m.estimate_esn0() : 0;
      exp_locks.push_back(ctx);
      lock_alignment[burst] = m.held_alignment;
      return 1'b1;
    end
    if (found) begin
      if (m.held) replacements[burst]++;
      m.held = 1'b1;
      m.held_final = b.index >= m.cfg.uw_limit;
      m.held_c = best_c;
      m.held_alignment = best_align;
      m.held_rotation = best;
      m.held_tau = b.tau;
      lock_corr[burst] = corr;
      held_index[burst] = int'(b.index);
    end
    return 1'b0;
  endfunction

  function automatic void model_symbol(int ctx, int burst, back_beat_t b);
    context_model m;
    int si, sq, di, dq;
    m = models[ctx];
    if (m.finished) return;
    if (!m.locked && !m.held && b.index >= m.cfg.uw_limit) begin
      no_uw_index[burst] = int'(b.index);
      model_finish(ctx, StatusNoUw);
      return;
    end

    // BPSK takes only di for its soft values
    m.soft_a.push_back(soft_of(b.value.i));
    m.soft_b.push_back(m.two_components() ? soft_of(b.value.q) : 0);
    m.dero_i.push_back(b.value.i);
    m.dero_q.push_back(b.value.q);
    if (!m.locked) begin
      if (!b.timed || !model_search(ctx, burst, b)) return;
      m.take_reference(b);
    end else if (m.slipped(b)) begin
      watch_index[burst] = int'(b.index);
      model_finish(ctx, StatusLost);
      return;
    end

    // The check follows the watch on the beat after the block, and a failed block ends the burst
    // before that symbol is written
    if (m.pilot_due) begin
      int rule;
      m.pilot_due = 1'b0;
      rule = m.pilot_rule(m.soft_a.size() - 17);
      if (rule != 0) begin
        failed_rule[burst] = rule;
        if (rule == 3) begin
          m.slips = 1;
          exp_slips++;
        end
        model_finish(ctx, StatusLost);
        return;
      end
      m.take_reference(b);
    end

    m.pair(m.alignment, m.soft_a.size() - 1, si, sq, di, dq);
    if (m.in_pilot) begin
      m.pilot_beats++;
      if (m.pilot_beats == 16) begin
        m.in_pilot  = 1'b0;
        m.pilot_due = 1'b1;
      end
    end else begin
      rec_write_t w;
      int ri, rq;
      rot_soft(m.rotation, si, sq, ri, rq);
      w.ctx  = CtxW'(ctx);
      w.addr = PayloadW'(m.data_count);
      w.data = m.two_components() ? {4'(rq), 4'(ri)} : {4'd0, 4'(ri)};
      exp_writes.push_back(w);
      m.data_count++;
      if (m.data_count == m.cfg.payload_len) begin
        model_finish(ctx, StatusOk);
      end else if (m.data_count % 256 == 0) begin
        m.in_pilot = 1'b1;
        m.pilot_beats = 0;
      end
    end
  endfunction

  function automatic void model_beat(back_beat_t b, int burst);
    int ctx;
    ctx = b.tok.ctx;
    case (b.kind)
      BackToken: begin
        if (b.tok.kind == TokInit) begin
          models[ctx] = new(b.tok);
          exp_retires.push_back('{ctx, 1'b0});
          exp_retire_count[ctx]++;
          exp_inits.push_back(ctx);
        end else if (b.tok.kind == TokAbort || b.tok.void_job) begin
          exp_retires.push_back('{ctx, 1'b0});
          exp_retire_count[ctx]++;
          if (!models[ctx].finished) begin
            model_finish(ctx, StatusOverrun);
            models[ctx].ending = 1'b0;
            exp_finishes.push_back('{model_header(ctx), exp_retire_count[ctx]});
            exp_finishing.push_back(ctx);
          end
        end
      end
      BackSymbol: model_symbol(ctx, burst, b);
      default: begin
        models[ctx].freq = b.freq;
        exp_retires.push_back('{ctx, models[ctx].lock_in_job});
        exp_retire_count[ctx]++;
        models[ctx].lock_in_job = 1'b0;
        if (models[ctx].ending) begin
          models[ctx].ending = 1'b0;
          exp_finishes.push_back('{model_header(ctx), exp_retire_count[ctx]});
          exp_finishing.push_back(ctx);
        end
      end
    endcase
  endfunction

  // STIMULUS

  typedef enum int {
    EndNatural,
    EndAbort,
    EndVoid
  } ending_e;

  typedef struct {
    string name;
    int ctx;
    mode_e mode;
    rate_e rate;
    int payload;
    int channel_rotation;  // rotation of the channel at the UW
    bit skewed;  // OQPSK beats paired as in alignment 1
    bit send_uw;
    int preamble;  // symbols ahead of the UW
    int preamble_amplitude;  // zero for the amplitude of the burst
    bit preamble_constant;  // a carrier instead of the alternating preamble
    int slip_block;  // pilot block from which the channel turns further, -1 for none
    int slip_turn;
    int weak_block;  // pilot block sent at weak_amplitude, -1 for none
    int lost_block;  // pilot block whose check ends the burst as LOST, -1 for none
    int want_rule;  // rule of that check: 1 off grid, 2 below the loss threshold, 3 turned
    int shift_data;  // data symbol at which a beat is added or dropped, -1 for none
    int beat_shift;  // +1 for an added beat, -1 for a dropped data symbol
    int skew_data;  // data symbol from which OQPSK beats are paired as in alignment 1, -1 for none
    bit skew_keeps_tau;  // those beats keep the tau of alignment 0, as after a signal jump
    int slides;  // tau steps in use
    int slide_beat[3];  // payload beat from which the tau moves, 0 for the beat that takes the UW
    int slide_tau[3];  // tau offset from that beat on, replacing the one before
    int weak_amplitude;  // zero for no signal
    int noise;  // peak of the uniform noise per component
    int amplitude;  // per component, zero for the nominal 4096 or 2896
    bit q_only;  // every symbol on Q alone, so that c(0) and c(1) tie
    bit q_zero;  // Q held at zero, so that the OQPSK alignments tie
    int bpsk_q;  // BPSK Q amplitude, following the I bit
    bit sweep;  // payload amplitudes from the quantizer sweep table
    bit tie_window;  // UW beats set so that (0, 1) and (1, 0) tie
    bit check_bits;
    int unchecked_first;  // data symbols whose bits are not checked, -1 for none
    int unchecked_last;
    int q_offset;  // constant added to Q, for a known Es/N0
    int extra;  // symbols after the burst's end
    int end_shift;  // beats by which a lock off the UW moves the end
    int uw_limit;
    int untimed;  // leading symbol beats sent before the timing was set
    logic [31:0] uw;
    logic [7:0] uw_thr;
    logic [7:0] pilot_thr;
    logic [7:0] loss_thr;
    ending_e ending;
    int cut_job;  // symbol job replaced by the abort or void token
    bit abort_after;  // abort token after the last job
    bit job_tokens;  // a job token ahead of every symbol job
    logic [63:0] start;
    logic [31:0] freq;
    // Expectations of the scenario itself
    status_e want_status;
    int want_symbols;
    int want_rotation;
    int want_alignment;
    int want_slips;
    int want_esn0;  // -1 when only the model decides
    bit want_finish;
    bit check_timestamp;
    logic [31:0] want_freq;  // DDS word of the job in which the burst ends
    int want_held;  // index of the last UW candidate held, -1 when only the model decides
    int want_replacements;  // -1 when only the model decides
    int want_watch;  // payload beat on which the slip watch ends the burst, -1 for none
    int want_no_uw_index;  // beat index that ends the search as NO_UW, -1 when the model decides
  } burst_t;

  typedef struct {back_beat_t beats[$];} job_t;

  // Payload magnitudes across the quantizer steps and both clamps
  localparam int SweepTable[24] = '{
      1,
      1023,
      1024,
      1025,
      2047,
      2048,
      3071,
      3072,
      4095,
      4096,
      5119,
      5120,
      6143,
      6144,
      7167,
      7168,
      7169,
      8191,
      8192,
      8193,
      9000,
      20000,
      32767,
      32768
  };

  burst_t bursts[$];
  bit payload_i[int][$];  // transmitted data bits by burst
  bit payload_q[int][$];
  int uw_first_index[int];

  job_t context_jobs[NumContextsMax][$];
  int job_burst[NumContextsMax][$];  // burst of each job
  back_beat_t stream[$];
  int stream_burst[$];

  function automatic iq_t make_value(int i, int q, int r, int noise, int q_offset);
    int  ci;
    int  cq;
    iq_t v;
    channel(r, i, q, ci, cq);
    if (noise > 0) begin
      ci += $urandom_range(2 * noise) - noise;
      cq += $urandom_range(2 * noise) - noise;
    end
    cq += q_offset;
    v.i = 16'(saturate16(ci));
    v.q = 16'(saturate16(cq));
    return v;
  endfunction

  function automatic token_t make_token(token_kind_e kind, int ctx, burst_t b);
    token_t t;
    t = '0;
    t.kind = kind;
    t.ctx = CtxW'(ctx);
    t.start = b.start;
    t.freq = b.freq;
    t.cfg.mode = b.mode;
    t.cfg.rate = b.rate;
    t.cfg.segment = 2'(ctx);
    t.cfg.payload_len = PayloadW'(b.payload);
    t.cfg.uw = b.uw;
    t.cfg.pilot = DefaultPilot;
    t.cfg.uw_thr = b.uw_thr;
    t.cfg.pilot_thr = b.pilot_thr;
    t.cfg.loss_thr = b.loss_thr;
    t.cfg.uw_limit = 12'(b.uw_limit);
    return t;
  endfunction

  function automatic back_beat_t token_beat(token_t t);
    back_beat_t b;
    b = '0;
    b.kind = BackToken;
    b.tok = t;
    return b;
  endfunction

  // Build the jobs of one burst and append them to its context's job list
  function automatic void build_burst(int id);
    burst_t b;
    bit two;
    int first;
    int per_job;
    int count;
    int data;
    int block;
    int r;
    int xi[$];
    int xq[$];
    int rotations[$];
    bit silent[$];
    int skew_beat;
    iq_t symbols[$];
    token_t tok;
    job_t job;
    int beat;
    int symbol_jobs;
    bit cut;

    int amp;
    int end_position;
    int data_first;  // beat that takes the UW

    b = bursts[id];
    two = (b.mode != ModeBpsk);
    first = (b.rate == Rate4800) ? 120 : 90;
    per_job = (b.rate == Rate4800) ? 4 : 2;
    r = b.channel_rotation;
    amp = (b.amplitude != 0) ? b.amplitude : (two ? Diagonal : Amplitude);
    end_position = -1;

    // Preamble, alternating and ending on +1 next to the UW, on I alone for OQPSK
    for (int k = 0; k < b.preamble; k++) begin
      int u;
      int uq;
      int pa;
      u  = (b.preamble_constant || (b.preamble - 1 - k) % 2 == 0) ? 1 : -1;
      uq = (b.mode == ModeOqpsk) ? 1 : u;
      pa = (b.preamble_amplitude != 0) ? b.preamble_amplitude : amp;
      xi.push_back(b.q_only ? 0 : u * pa);
      xq.push_back(two ? (b.q_zero ? 0 : uq * pa) : u * b.bpsk_q);
      rotations.push_back(r);
      silent.push_back(1'b0);
    end

    // Unique word, or data when the burst has none
    uw_first_index[id] = first + xi.size();
    data_first = xi.size() + 32;
    for (int k = 0; k < 32; k++) begin
      int u;
      int uq;
      u  = (b.send_uw ? b.uw[31-k] : $urandom_range(1)) ? -1 : 1;
      uq = b.send_uw ? u : ($urandom_range(1) ? -1 : 1);
      xi.push_back(b.q_only ? 0 : u * amp);
      xq.push_back(two ? (b.q_zero ? 0 : uq * amp) : u * b.bpsk_q);
      rotations.push_back(r);
      silent.push_back(1'b0);
    end

    // Payload with a pilot block after every 256 data symbols when more are due
    data = 0;
    block = 0;
    skew_beat = -1;
    while (data < b.payload) begin
      bit bi;
      bit bq;
      int amp_i;
      int amp_q;
      if (data == b.skew_data && skew_beat < 0) skew_beat = xi.size();
      if (data == b.shift_data && b.beat_shift > 0) begin
        xi.push_back(amp);
        xq.push_back(two ? amp : 0);
        rotations.push_back(r);
        silent.push_back(1'b0);
      end
      bi = $urandom_range(1);
      bq = two ? $urandom_range(1) : 1'b0;
      amp_i = b.sweep ? SweepTable[data%24] : amp;
      amp_q = b.sweep ? SweepTable[(data+7)%24] : amp;
      payload_i[id].push_back(bi);
      payload_q[id].push_back(bq);
      if (data == b.shift_data && b.beat_shift < 0) begin
        data++;
        continue;
      end
      xi.push_back(b.q_only ? 0 : (bi ? -amp_i : amp_i));
      xq.push_back(two ? (b.q_zero ? 0 : (bq ? -amp_q : amp_q)) : (bi ? -1 : 1) * b.bpsk_q);
      rotations.push_back(r);
      silent.push_back(1'b0);
      data++;
      if (data == b.payload && end_position < 0) end_position = xi.size() - 1;
      if (data % 256 == 0 && data < b.payload) begin
        if (block == b.slip_block) begin
          r = (r + b.slip_turn) & 3;
        end
        for (int k = 0; k < 16; k++) begin
          int u;
          int pilot_amp;
          u = DefaultPilot[15-k] ? -1 : 1;
          pilot_amp = (block == b.weak_block) ? b.weak_amplitude : amp;
          xi.push_back(b.q_only ? 0 : u * pilot_amp);
          xq.push_back(two ? (b.q_zero ? 0 : u * pilot_amp) : u * b.bpsk_q);
          rotations.push_back(r);
          silent.push_back(block == b.weak_block && b.weak_amplitude == 0);
        end
        // The check of the block is made on the beat after it, which moves with the shift
        if (block == b.lost_block && end_position < 0) begin
          end_position = xi.size() - b.beat_shift;
        end
        block++;
      end
    end

    // Symbols past the end, and past the UW limit for bursts without a UW
    count = xi.size() + b.extra;
    if (!b.send_uw) begin
      count = ((b.uw_limit > first) ? b.uw_limit - first : 0) + b.extra;
    end
    while (xi.size() < count) begin
      xi.push_back(($urandom_range(1) ? -1 : 1) * amp);
      xq.push_back(two ? ($urandom_range(1) ? -1 : 1) * amp : 0);
      rotations.push_back(r);
      silent.push_back(1'b0);
    end

    // Channel and noise per symbol
    foreach (xi[k]) begin
      if (silent[k]) begin
        symbols.push_back(make_value(0, 0, 0, b.noise, 0));
      end else begin
        symbols.push_back(make_value(xi[k], xq[k], rotations[k], b.noise, b.q_offset));
      end
    end

    // Directed UW beats for the tie of (0, 1) and (1, 0). With a = -4 u on every UW beat both
    // take 128 from the I values. b = u on three UW beats whose next bit differs and on four whose
    // next bit is equal, and zero elsewhere, adds 7 to c(0, 1) and 4 - 3 = 1 to c(1, 0), which
    // also gains 6 from the -1 of the negated soft values for the UW's 19 ones. Both come to 135.
    if (b.tie_window) begin
      int same;
      int differ;
      int u0;
      same = 0;
      differ = 0;
      u0 = b.preamble;
      symbols[u0-1].q = 16'sd512;
      for (int i = 0; i < 32; i++) begin
        int u;
        int u_next;
        bit pick;
        u = b.uw[31-i] ? -1 : 1;
        u_next = (i < 31 && b.uw[30-i]) ? -1 : 1;
        pick = 1'b0;
        if (i < 31 && u_next == u && same < 4) begin
          same++;
          pick = 1'b1;
        end else if (i < 31 && u_next != u && differ < 3) begin
          differ++;
          pick = 1'b1;
        end
        symbols[u0+i].i = 16'(-u * 4096);
        symbols[u0+i].q = pick ? 16'(1024 * u + 512) : 16'sd512;
      end
    end

    // In alignment 1 a symbol's pair is complete one beat later, with its Q
    if (b.skewed) end_position++;
    end_position += b.end_shift;
    if (b.want_watch >= 0) end_position = data_first + b.want_watch;

    // DDS word of the job in which the burst ends, one step per symbol job
    // A limit at or below the loop start ends the burst on its first symbol beat
    if (!b.send_uw || b.want_status == StatusNoUw) begin
      end_position = (b.uw_limit > first) ? b.uw_limit - first : 0;
    end
    if (b.ending != EndNatural) begin
      bursts[id].want_freq = b.freq + ((b.cut_job > 0) ? 32'(b.cut_job - 1) : 32'd0);
    end else begin
      bursts[id].want_freq = b.freq + 32'(end_position / per_job);
    end

    // Init token and two jobs ahead of the loop start
    tok = make_token(TokInit, b.ctx, b);
    job.beats = {token_beat(tok)};
    context_jobs[b.ctx].push_back(job);
    job_burst[b.ctx].push_back(id);
    for (int k = 0; k < 2; k++) begin
      back_beat_t e;
      e = '0;
      e.kind = BackJobEnd;
      e.tok = make_token(TokJob, b.ctx, b);
      e.freq = b.freq;
      job.beats = {e};
      context_jobs[b.ctx].push_back(job);
      job_burst[b.ctx].push_back(id);
    end

    // Symbol jobs, with the DDS word moving by one per job
    beat = 0;
    symbol_jobs = 0;
    cut = 1'b0;
    while (beat < count && !cut) begin
      back_beat_t e;
      job.beats.delete();
      if (b.ending != EndNatural && symbol_jobs == b.cut_job) begin
        token_t cut_token;
        cut_token = make_token(b.ending == EndAbort ? TokAbort : TokJob, b.ctx, b);
        cut_token.void_job = (b.ending == EndVoid);
        job.beats.push_back(token_beat(cut_token));
        context_jobs[b.ctx].push_back(job);
        job_burst[b.ctx].push_back(id);
        cut = 1'b1;
        continue;
      end
      if (b.job_tokens) begin
        job.beats.push_back(token_beat(make_token(TokJob, b.ctx, b)));
      end
      for (int k = 0; k < per_job && beat < count; k++) begin
        back_beat_t s;
        int index;
        int slide;
        bit late;
        s = '0;
        s.kind = BackSymbol;
        s.tok = make_token(TokJob, b.ctx, b);
        index = first + beat;
        s.index = SymbolW'(index);
        s.timed = (beat >= b.untimed);
        slide = 0;
        for (int j = 0; j < b.slides; j++) begin
          if (beat - data_first >= b.slide_beat[j]) slide = b.slide_tau[j];
        end
        // The I of the symbol at index n is centred on MF sample 4 n, its OQPSK Q two later. Half
        // a symbol late, a beat carries the negated Q of one symbol and the I of the next.
        late = b.skewed || (skew_beat >= 0 && beat >= skew_beat);
        if (b.skewed || (late && !b.skew_keeps_tau)) begin
          s.tau = 32'(4 * index + 2) << 16;
        end else begin
          s.tau = 32'(4 * ((b.mode == ModeOqpsk) ? index + 1 : index)) << 16;
        end
        s.tau += 32'(slide);
        if (late) begin
          s.value.i = 16'(saturate16((beat > 0) ? -int'(symbols[beat-1].q) : -amp));
          s.value.q = symbols[beat].i;
        end else begin
          s.value = symbols[beat];
        end
        job.beats.push_back(s);
        beat++;
      end
      e = '0;
      e.kind = BackJobEnd;
      e.tok = make_token(TokJob, b.ctx, b);
      e.freq = b.freq + 32'(symbol_jobs);
      job.beats.push_back(e);
      context_jobs[b.ctx].push_back(job);
      job_burst[b.ctx].push_back(id);
      symbol_jobs++;
    end

    if (b.abort_after) begin
      job.beats = {token_beat(make_token(TokAbort, b.ctx, b))};
      context_jobs[b.ctx].push_back(job);
      job_burst[b.ctx].push_back(id);
    end
  endfunction

  // Round-robin over the contexts, one job at a time, as the scheduler issues them
  function automatic void interleave();
    bit pending;
    do begin
      pending = 1'b0;
      for (int ctx = 0; ctx < NumContextsMax; ctx++) begin
        if (context_jobs[ctx].size() != 0) begin
          job_t job;
          int   id;
          job = context_jobs[ctx].pop_front();
          id  = job_burst[ctx].pop_front();
          foreach (job.beats[k]) begin
            stream.push_back(job.beats[k]);
            stream_burst.push_back(id);
            model_beat(job.beats[k], id);
          end
          pending = 1'b1;
        end
      end
    end while (pending);
  endfunction

  function automatic burst_t default_burst(string name, int ctx, mode_e mode, rate_e rate);
    burst_t b;
    b.name = name;
    b.ctx = ctx;
    b.mode = mode;
    b.rate = rate;
    b.payload = 100;
    b.channel_rotation = 0;
    b.skewed = 1'b0;
    b.send_uw = 1'b1;
    b.preamble = 32;
    b.preamble_amplitude = 0;
    b.preamble_constant = 1'b0;
    b.slip_block = -1;
    b.slip_turn = 0;
    b.weak_block = -1;
    b.lost_block = -1;
    b.want_rule = 0;
    b.shift_data = -1;
    b.beat_shift = 0;
    b.skew_data = -1;
    b.skew_keeps_tau = 1'b0;
    b.slides = 0;
    b.want_watch = -1;
    b.want_no_uw_index = -1;
    b.weak_amplitude = 0;
    b.noise = 300;
    b.amplitude = 0;
    b.q_only = 1'b0;
    b.q_zero = 1'b0;
    b.bpsk_q = 0;
    b.sweep = 1'b0;
    b.tie_window = 1'b0;
    b.check_bits = 1'b1;
    b.unchecked_first = -1;
    b.unchecked_last = -1;
    b.q_offset = 0;
    b.extra = 6;
    b.end_shift = 0;
    b.uw_limit = 288;
    b.untimed = 0;
    b.uw = DefaultUw;
    b.uw_thr = 8'd80;
    b.pilot_thr = 8'd48;
    b.loss_thr = 8'd24;
    b.ending = EndNatural;
    b.cut_job = 0;
    b.abort_after = 1'b0;
    b.job_tokens = 1'b0;
    b.start = 64'h0000_0001_2345_0000 + 64'(ctx * 4096);
    b.freq = 32'h0100_0000 * 32'(ctx + 1);
    b.want_status = StatusOk;
    b.want_symbols = 100;
    b.want_rotation = 0;
    b.want_alignment = 0;
    b.want_slips = 0;
    b.want_esn0 = -1;
    b.want_finish = 1'b1;
    b.check_timestamp = 1'b0;
    b.want_held = -1;
    b.want_replacements = -1;
    return b;
  endfunction

  // Es/N0 field from Sa and E
  function automatic int esn0_of(longint sa, longint energy);
    longint num;
    longint den;
    num = sa * sa;
    den = 32 * energy - num;
    if (den <= 0) den = 1;
    return saturate16(((log2_fixed(num) - log2_fixed(den)) * 771 + 2048) >>> 12);
  endfunction

  // SCENARIOS

  // LOST by one pilot rule at a block, with the data symbols before it
  function automatic burst_t lost_at(burst_t b, int block, int rule);
    b.lost_block = block;
    b.want_rule = rule;
    b.want_status = StatusLost;
    b.want_symbols = 256 * (block + 1);
    b.want_slips = (rule == 3);
    return b;
  endfunction

  // The tau of every beat from a payload beat on stands this far from the slope of the lock
  function automatic burst_t slide(burst_t b, int beat, int tau);
    b.slide_beat[b.slides] = beat;
    b.slide_tau[b.slides]  = tau;
    b.slides++;
    return b;
  endfunction

  // LOST by the slip watch on a payload beat, with the data symbols written before it
  function automatic burst_t watch_lost(burst_t b, int beat, int symbols);
    b.want_status  = StatusLost;
    b.want_symbols = symbols;
    b.want_watch   = beat;
    return b;
  endfunction

  function automatic burst_t no_uw(burst_t b);
    b.want_status  = StatusNoUw;
    b.want_symbols = 0;
    return b;
  endfunction

  // LOST at a block sent too weak to pass
  function automatic burst_t collapse_at(burst_t b, int block);
    b.weak_block = block;
    return lost_at(b, block, 2);
  endfunction

  // LOST at a block from which the channel turns further
  function automatic burst_t slip_at(burst_t b, int block, int turn);
    b.slip_block = block;
    b.slip_turn  = turn;
    return lost_at(b, block, 3);
  endfunction

  // LOST at block 0, which a beat added or a data symbol dropped puts one beat off grid. The bits
  // from the shift to the block are not checked.
  function automatic burst_t off_grid(burst_t b, int data, int shift);
    b.shift_data = data;
    b.beat_shift = shift;
    b.unchecked_first = data;
    b.unchecked_last = 255;
    return lost_at(b, 0, 1);
  endfunction

  // OVERRUN by an abort or void token in place of a symbol job
  function automatic burst_t cut_at(burst_t b, ending_e ending, int job, int symbols);
    b.ending = ending;
    b.cut_job = job;
    b.want_status = StatusOverrun;
    b.want_symbols = symbols;
    return b;
  endfunction

  // Channel turned by r quarter turns, which the lock must find
  function automatic burst_t turned(burst_t b, int r);
    b.channel_rotation = r;
    b.want_rotation = r;
    return b;
  endfunction

  // OQPSK settled half a symbol off, which the lock must find as alignment 1
  function automatic burst_t half_symbol_off(burst_t b);
    b.skewed = 1'b1;
    b.want_alignment = 1;
    return b;
  endfunction

  function automatic burst_t noise_free(burst_t b, int amplitude);
    b.amplitude = amplitude;
    b.noise = 0;
    return b;
  endfunction

  // BPSK at 4096 with dq held at 1024 gives Sa^2 = 2^34 and 32 E - Sa^2 = 2^30, so
  // (L(Num) - L(Den)) * 771 / 4096 = 1024 * 771 / 4096 = 192.75, read as 193. Without dq in E
  // the estimate would saturate.
  function automatic burst_t known_esn0(burst_t b);
    b.noise = 0;
    b.q_offset = 1024;
    b.want_esn0 = Cfg.enable_esn0 ? 193 : 0;
    return b;
  endfunction

  // A carrier ahead of the UW. The windows that end inside the carrier or overlap the UW in part
  // fail the magnitude test, so the UW is found in its place.
  function automatic burst_t carrier_preamble(burst_t b);
    b.preamble_constant = 1'b1;
    b.noise = 0;
    return b;
  endfunction

  // A UW of two runs is matched one and two beats early, with c of 125, 140 and then 160 at the
  // full UW, so each symbol beat replaces the candidate. The threshold
  // 82, scaled to 123, turns away the preamble's best of 120.
  function automatic burst_t two_run_uw(burst_t b);
    b.uw = 32'hFFFF_0000;
    b.uw_thr = 8'd82;
    b.preamble = 33;
    b.noise = 0;
    return b;
  endfunction

  task automatic add_scenarios();
    burst_t b;

    // UW at each rotation: QPSK 4,800 and 2,400 baud, OQPSK, BPSK at 0 and 180 degrees
    if (Cfg.enable_qpsk) begin
      for (int r = 0; r < 4; r++) begin
        b = default_burst($sformatf("qpsk rotation %0d", r), r, ModeQpsk,
                          r[0] ? Rate2400 : Rate4800);
        b = turned(b, r);
        bursts.push_back(b);
      end
      b = default_burst("oqpsk rotation 3", 4, ModeOqpsk, Rate4800);
      b = turned(b, 3);
      b.check_timestamp = 1'b1;
      bursts.push_back(b);
    end
    b = default_burst("bpsk rotation 0", 5, ModeBpsk, Rate4800);
    b.noise = 0;
    b.check_timestamp = 1'b1;
    bursts.push_back(b);
    b = default_burst("bpsk rotation 2", 6, ModeBpsk, Rate2400);
    b = turned(b, 2);
    b.check_timestamp = 1'b1;
    bursts.push_back(b);

    // No UW before the default limit and before a lower one
    b = default_burst("no uw, limit 287", 7, Cfg.enable_qpsk ? ModeQpsk : ModeBpsk, Rate4800);
    b.send_uw = 1'b0;
    b.uw_limit = 287;  // last symbol of a job, so a late end shows in the DDS word
    b = no_uw(b);
    bursts.push_back(b);
    b = default_burst("no uw, limit 201", 8, ModeBpsk, Rate2400);
    b.send_uw = 1'b0;
    b.uw_limit = 201;
    b = no_uw(b);
    bursts.push_back(b);

    // Timing set late: beats before it fill the window but are not searched. Set within the UW,
    // the UW is still taken on its last beat. Set after it, the UW passes unseen and the burst
    // ends at the limit, here four beats after the UW because a window of random data can pass
    // both tests. Never set, it ends at the limit too.
    b = default_burst("timing set within the uw", 9, ModeBpsk, Rate4800);
    b.untimed = b.preamble + 31;
    bursts.push_back(b);
    b = default_burst("timing set after the uw", 10, Cfg.enable_qpsk ? ModeQpsk : ModeBpsk,
                      Rate4800);
    b.untimed = b.preamble + 32;
    b.uw_limit = 188;
    b = no_uw(b);
    bursts.push_back(b);
    b = default_burst("timing never set", 11, ModeBpsk, Rate2400);
    b.untimed = 1 << 20;
    b.uw_limit = 201;
    b = no_uw(b);
    bursts.push_back(b);

    // Pilot blocks: a quarter-turn and a half-turn slip, and a collapse. Each ends the burst as
    // LOST with the data symbols before the block, and the header keeps the rotation found at lock.
    if (Cfg.enable_qpsk) begin
      b = default_burst("qpsk slip at block 0", 9, ModeQpsk, Rate4800);
      b.payload = 700;
      b = turned(b, 1);
      b = slip_at(b, 0, 1);
      bursts.push_back(b);
      b = default_burst("qpsk lost at block 1", 10, ModeQpsk, Rate2400);
      b.payload = 800;
      b = collapse_at(b, 1);
      bursts.push_back(b);
    end
    b = default_burst("bpsk slip at block 1", 11, ModeBpsk, Rate4800);
    b.payload = 600;
    b = slip_at(b, 1, 2);
    bursts.push_back(b);
    b = default_burst("bpsk lost at block 0", 12, ModeBpsk, Rate4800);
    b.payload = 300;
    b = collapse_at(b, 0);
    bursts.push_back(b);

    // Longest payload, seven pilot blocks
    b = default_burst("bpsk 2048 symbols", 13, ModeBpsk, Rate4800);
    b.payload = 2048;
    b.want_symbols = 2048;
    b.extra = 0;
    bursts.push_back(b);

    // Abort after the finish, abort and void job before it
    b = default_burst("abort after finish", 14, ModeBpsk, Rate4800);
    b.abort_after = 1'b1;
    bursts.push_back(b);
    b = default_burst("abort after lock", 15, ModeBpsk, Rate4800);
    b = cut_at(b, EndAbort, 20, 200 - 184);  // symbols 200 to 203, after the UW ends at 183
    bursts.push_back(b);
    b = default_burst("void job before lock", 16, ModeBpsk, Rate2400);
    b = cut_at(b, EndVoid, 10, 0);
    bursts.push_back(b);
    b = default_burst("abort after void", 16, ModeBpsk, Rate2400);
    b = cut_at(b, EndVoid, 40, 2 * 40 - 64);
    b.abort_after = 1'b1;
    b.start = 64'h10_0000;
    bursts.push_back(b);

    // Known Es/N0
    b = default_burst("bpsk known es/n0", 17, ModeBpsk, Rate4800);
    b = known_esn0(b);
    bursts.push_back(b);
    if (Cfg.enable_qpsk) begin
      b = default_burst("qpsk noisy es/n0", 18, ModeQpsk, Rate4800);
      b.noise = 1500;
      b = turned(b, 2);
      bursts.push_back(b);
    end

    // BPSK Q on the UW pattern at 7168 would win rotation 1 if frame sync used it
    b = default_burst("bpsk q ignored", 27, ModeBpsk, Rate2400);
    b.bpsk_q = 7168;
    b.payload = 300;
    b.want_symbols = 300;
    bursts.push_back(b);

    // UW threshold 80 exactly: BPSK at 2560 gives 13 * 2 + 19 * 3 = 83 for the default UW
    b = default_burst("bpsk uw at threshold", 23, ModeBpsk, Rate4800);
    b = noise_free(b, 2560);
    b.uw_thr = 8'd83;
    bursts.push_back(b);
    b = default_burst("bpsk uw one below threshold", 23, ModeBpsk, Rate4800);
    b = noise_free(b, 2560);
    b.uw_thr = 8'd84;
    b = no_uw(b);
    b.start = 64'h20_0000;
    bursts.push_back(b);

    // Scaled thresholds. A QPSK UW at 1536 gives 2 * (13 + 19 * 2) = 102, which meets 80 but not
    // 120, and meets 68 scaled to 102. A QPSK pilot block at 1024 gives 32, between the loss
    // threshold 24 and 36. One at 1536 turned a quarter gives 48, between 48 and 72, so it is
    // not re-resolved, and the next block at full amplitude (80) is.
    if (Cfg.enable_qpsk) begin
      b = default_burst("qpsk uw below scaled threshold", 20, ModeQpsk, Rate4800);
      b = noise_free(b, 1536);
      b = no_uw(b);
      bursts.push_back(b);
      b = default_burst("qpsk uw at scaled threshold", 20, ModeQpsk, Rate4800);
      b = noise_free(b, 1536);
      b.uw_thr = 8'd68;
      b.check_bits = 1'b1;
      b.start = 64'h30_0000;
      bursts.push_back(b);
      b = default_burst("qpsk weak pilot block", 21, ModeQpsk, Rate4800);
      b.payload = 300;
      b.weak_amplitude = 1024;
      b.noise = 0;
      b = collapse_at(b, 0);
      bursts.push_back(b);
      // A block turned a quarter at 1536 gives c0 = 48 at r = 1, between 36 and 72, and still
      // ends the burst
      b = default_burst("qpsk pilot between thresholds", 28, ModeQpsk, Rate4800);
      b.payload = 700;
      b.noise = 0;
      b.weak_block = 0;
      b.weak_amplitude = 1536;
      b = slip_at(b, 0, 1);
      bursts.push_back(b);
      b = default_burst("qpsk tie of rotations 0 and 1", 22, ModeQpsk, Rate2400);
      b.q_only = 1'b1;
      b = noise_free(b, 7168);
      b.check_bits = 1'b0;
      bursts.push_back(b);
    end

    // OQPSK settled half a symbol off, at every rotation and both rates, with a pilot block
    if (Cfg.enable_qpsk) begin
      for (int r = 0; r < 4; r++) begin
        b = default_burst(
            $sformatf(
                "oqpsk alignment 1 rotation %0d", r
            ),
            29,
            ModeOqpsk,
            r[0] ? Rate2400 : Rate4800
        );
        b = half_symbol_off(b);
        b.payload = 300;
        b.want_symbols = 300;
        b = turned(b, r);
        b.check_timestamp = 1'b1;
        b.start = 64'h0000_0002_0000_0000 + 64'(r * 65536);
        bursts.push_back(b);
      end
      b = default_burst("oqpsk alignment 1 slip at block 0", 30, ModeOqpsk, Rate4800);
      b = half_symbol_off(b);
      b.payload = 600;
      b = turned(b, 2);
      b = slip_at(b, 0, 3);
      bursts.push_back(b);


      // Noise-free at 2896 every rotated pair is (2896 u, 2896 u), so
      // p(i) = (5792 * 181) >>> 8 = 4095 and E = 32 * 2 * 2896^2
      b = default_burst("oqpsk alignment 1 known es/n0", 31, ModeOqpsk, Rate4800);
      b = half_symbol_off(b);
      b.noise = 0;
      b = turned(b, 1);
      b.want_esn0 = Cfg.enable_esn0 ? esn0_of(32 * 4095, 64 * 2896 * 2896) : 0;
      bursts.push_back(b);

      // Alignment 1 at exactly 1.5 T. The UW 0x9ACF_FC1D has 20 ones and starts with 1, 0, so
      // its first pair depends on the Q of the beat that has just left the window. Noise-free at
      // 2896 the soft values are 2 and -3, and c = 2 * (12 * 2 + 20 * 3) = 168 = 112 + 56.
      b = default_burst("oqpsk alignment 1 uw at threshold", 31, ModeOqpsk, Rate4800);
      b = half_symbol_off(b);
      b.noise = 0;
      b.uw = 32'h9ACF_FC1D;
      b.uw_thr = 8'd112;
      b.check_timestamp = 1'b1;
      b.start = 64'h60_0000;
      bursts.push_back(b);

      // A tie of (0, 1) with (1, 0) goes to the lower alignment, not to the lower r
      b = default_burst("oqpsk tie of (0, 1) and (1, 0)", 30, ModeOqpsk, Rate4800);
      b.tie_window = 1'b1;
      b.noise = 0;
      b.uw_thr = 8'd90;  // scaled to 135
      b.want_rotation = 1;
      b.check_bits = 1'b0;
      b.check_timestamp = 1'b1;
      b.start = 64'h70_0000;
      bursts.push_back(b);

      // With Q at zero and a UW of 16 ones, whose u sum to zero, c of (0, 0), (0, 3), (1, 2) and
      // (1, 3) are equal and alignment 0 wins
      b = default_burst("oqpsk tie of alignments", 31, ModeOqpsk, Rate2400);
      b.q_zero = 1'b1;
      b.uw = 32'h1ACF_1C1D;
      b = noise_free(b, 4096);
      b.check_bits = 1'b0;
      b.check_timestamp = 1'b1;
      b.start = 64'h40_0000;
      bursts.push_back(b);
    end

    // Soft values across every quantizer step and the clamps, rotated by ~s in the record
    b = default_burst("bpsk quantizer sweep", 24, ModeBpsk, Rate4800);
    b.sweep = 1'b1;
    b.noise = 0;
    b = turned(b, 2);
    bursts.push_back(b);
    b = default_burst("bpsk clamp", 25, ModeBpsk, Rate2400);
    b.amplitude = 30000;
    b.noise = 2000;
    bursts.push_back(b);
    if (Cfg.enable_qpsk) begin
      // At full scale a UW shifted by one symbol passes 120, so the threshold is raised
      b = default_burst("qpsk full scale", 26, ModeQpsk, Rate4800);
      b = noise_free(b, 32767);
      b.uw_thr = 8'd255;
      b.check_timestamp = 1'b1;
      b = turned(b, 1);
      bursts.push_back(b);
      b = default_burst("qpsk quantizer sweep", 26, ModeQpsk, Rate2400);
      b.sweep = 1'b1;
      b.noise = 0;
      b = turned(b, 3);
      b.start = 64'h50_0000;
      bursts.push_back(b);
    end

    // Job tokens ahead of the symbols, and a context used by a second burst after its first
    b = default_burst("job tokens", 19, ModeBpsk, Rate4800);
    b.job_tokens = 1'b1;
    bursts.push_back(b);
    b = default_burst("second burst on context 7", 7, ModeBpsk, Rate4800);
    b.payload = 40;
    b.want_symbols = 40;
    b.start = 64'hFFFF_FFFF_0000_0000;
    bursts.push_back(b);

    // Pilot check cases, last so that the noise of the bursts above stays the same
    // The block ends in the middle of a job, so the check is made in the same job
    b = default_burst("bpsk lost at block 0 inside a job", 12, ModeBpsk, Rate4800);
    b.preamble = 33;
    b.payload = 300;
    b = collapse_at(b, 0);
    b.start = 64'h80_0000;
    bursts.push_back(b);

    // Payload 257: the trigger symbol is the last one. It is not written after a failed check,
    // and it ends the burst as OK after a passed one.
    b = default_burst("bpsk payload 257 lost at block 0", 1, ModeBpsk, Rate2400);
    b.payload = 257;
    b = collapse_at(b, 0);
    b.start = 64'h90_0000;
    bursts.push_back(b);
    b = default_burst("bpsk payload 257", 2, ModeBpsk, Rate4800);
    b.payload = 257;
    b.want_symbols = 257;
    b.start = 64'hA0_0000;
    bursts.push_back(b);

    // A beat added or a data symbol dropped before block 0
    b = default_burst("bpsk block one beat late", 3, ModeBpsk, Rate4800);
    b.payload = 300;
    b = off_grid(b, 100, 1);
    b.start = 64'hB0_0000;
    bursts.push_back(b);
    b = default_burst("bpsk block one beat early", 5, ModeBpsk, Rate2400);
    b.payload = 300;
    b = off_grid(b, 100, -1);
    b.start = 64'hC0_0000;
    bursts.push_back(b);

    // The burst ends as OVERRUN when the job that holds the trigger symbol is void, so the turned
    // block is never checked. Beats 320 to 335 of the block end job 83.
    b = default_burst("bpsk void job before the check", 6, ModeBpsk, Rate4800);
    b.payload = 300;
    b.slip_block = 0;
    b.slip_turn = 2;
    b = cut_at(b, EndVoid, 84, 256);
    b.start = 64'hD0_0000;
    bursts.push_back(b);
    if (Cfg.enable_qpsk) begin
      // The loops slip half a symbol before block 0, which moves tau by -131072 on data symbol
      // 200, so the slip watch ends the burst there
      b = default_burst("oqpsk half-symbol slip before block 0", 8, ModeOqpsk, Rate4800);
      b.payload = 300;
      b.skew_data = 200;
      b.want_status = StatusLost;
      b.want_symbols = 200;
      b.want_watch = 200;
      b.start = 64'hE0_0000;
      bursts.push_back(b);
    end

    // The UW completes on the last symbol of job 15, so the void job 16 meets a held candidate
    // and the burst ends without lock
    b = default_burst("bpsk void job while a candidate is held", 9, ModeBpsk, Rate4800);
    b = cut_at(b, EndVoid, 16, 0);
    b.want_held = 183;
    b.start = 64'hF0_0000;
    bursts.push_back(b);

    // Carrier in place of the preamble
    b = default_burst("bpsk carrier instead of the preamble", 14, ModeBpsk, Rate4800);
    b = carrier_preamble(b);
    b.start = 64'hF5_0000;
    bursts.push_back(b);
    if (Cfg.enable_qpsk) begin
      b = default_burst("qpsk carrier instead of the preamble", 16, ModeQpsk, Rate4800);
      b = carrier_preamble(b);
      b.start = 64'hF7_0000;
      bursts.push_back(b);
    end

    // Payload of one symbol, the beat that takes the UW, so the finish waits for the estimate
    b = default_burst("bpsk payload 1 known es/n0", 17, ModeBpsk, Rate4800);
    b.payload = 1;
    b.want_symbols = 1;
    b = known_esn0(b);
    b.start = 64'hF9_0000;
    bursts.push_back(b);

    // Candidate held on the last symbol below the limit and taken on the symbol at the limit, and
    // the same UW one symbol past the limit
    b = default_burst("bpsk uw taken at the limit", 10, ModeBpsk, Rate4800);
    b.uw_limit = 184;
    b.want_held = 183;
    b.start = 64'hF1_0000;
    bursts.push_back(b);
    b = default_burst("bpsk uw at the limit", 11, ModeBpsk, Rate4800);
    b.uw_limit = 183;
    b = no_uw(b);
    b.start = 64'hF2_0000;
    bursts.push_back(b);

    // Replaced candidates. With 33 preamble symbols the last two candidates straddle jobs 15 and
    // 16 and a job token.
    if (Cfg.enable_qpsk) begin
      b = default_burst("oqpsk candidates replaced across a job", 12, ModeOqpsk, Rate4800);
      b = two_run_uw(b);
      b.job_tokens = 1'b1;
      b.want_held = 184;
      b.want_replacements = 2;
      b.check_timestamp = 1'b1;
      b.start = 64'hF3_0000;
      bursts.push_back(b);

      // Inside the preamble this UW gives c = 85 at (0, 2) on symbol 165 and again at (1, 1) on
      // 166. An equal c does not replace the candidate, so the burst locks 18 symbols early.
      b = default_burst("oqpsk equal c on the next symbol", 14, ModeOqpsk, Rate4800);
      b.uw = 32'hCFFF_C000;
      b.uw_thr = 8'd57;  // scaled to 85
      b.noise = 0;
      b.want_rotation = 2;
      b.want_held = 165;
      b.want_replacements = 0;
      b.check_bits = 1'b0;
      b.end_shift = -18;
      b.start = 64'hF8_0000;
      bursts.push_back(b);

      // With the limit at 183 the candidate of 182 is replaced once at 183 and that one is taken
      // at 184, one symbol early, although 184 correlates higher
      b = default_burst("oqpsk one replacement at the limit", 13, ModeOqpsk, Rate4800);
      b = two_run_uw(b);
      b.uw_limit = 183;
      b.payload = 99;  // ends in the same job either way
      b.want_symbols = 99;
      b.want_held = 183;
      b.want_replacements = 1;
      b.check_bits = 1'b0;
      b.start = 64'hF4_0000;
      bursts.push_back(b);
    end

    // UW limit below the loop start L0 (120 at 4,800 baud, 90 at 2,400), which no register check
    // forbids: 0, L0 - 2 and L0 - 1 in BPSK, QPSK and OQPSK. The first symbol beat of the context
    // has index L0, at or above the limit with no candidate held, so it ends the burst as NO_UW
    // with no symbols, although a UW follows that would pass both tests.
    for (int k = 0; k < 6; k++) begin
      rate_e rate;
      mode_e mode;
      int loop_start;
      rate = (k < 3) ? Rate4800 : Rate2400;
      loop_start = (rate == Rate4800) ? 120 : 90;
      mode = !Cfg.enable_qpsk ? ModeBpsk : (k % 3 == 1) ? ModeQpsk : (k % 3 == 2) ? ModeOqpsk :
          ModeBpsk;
      b = default_burst("", 28 + k % 3, mode, rate);
      b.uw_limit = (k % 3 == 0) ? 0 : loop_start - 3 + k % 3;  // 0, L0 - 2 and L0 - 1
      b.name = $sformatf("uw limit %0d below the loop start %0d", b.uw_limit, loop_start);
      b = no_uw(b);
      b.want_no_uw_index = loop_start;
      b.start = 64'h1A0_0000 + 64'(k) * 64'h1_0000;
      bursts.push_back(b);
    end

    // SLIP WATCH

    // One past the bound either way ends the burst on that beat, with the data symbols before it
    b = default_burst("slip watch, slide to +98305", 18, ModeBpsk, Rate4800);
    b = slide(b, 50, 98305);
    b = watch_lost(b, 50, 50);
    b.start = 64'h100_0000;
    bursts.push_back(b);
    b = default_burst("slip watch, slide to -98305", 19, Cfg.enable_qpsk ? ModeQpsk : ModeBpsk,
                      Rate2400);
    b = slide(b, 71, -98305);
    b = watch_lost(b, 71, 71);
    b.start = 64'h110_0000;
    bursts.push_back(b);

    // Exactly at the bound on both sides
    b = default_burst("slip watch, slides to +98304 and -98304", 20, ModeBpsk, Rate2400);
    b = slide(b, 30, 98304);
    b = slide(b, 60, -98304);
    b.start = 64'h120_0000;
    bursts.push_back(b);

    // Slides on the trigger beat (payload beat 272) and inside block 0. The trigger beat is
    // tested against the reference from lock, so its pilot check is never made and the trigger
    // symbol is not written.
    b = default_burst("slip watch, slide on the trigger beat", 21, ModeBpsk, Rate4800);
    b.payload = 300;
    b = slide(b, 272, 98305);
    b = watch_lost(b, 272, 256);
    b.start = 64'h130_0000;
    bursts.push_back(b);
    b = default_burst("slip watch, slide inside block 0", 22, ModeBpsk, Rate2400);
    b.payload = 300;
    b = slide(b, 261, -100000);
    b = watch_lost(b, 261, 256);
    b.start = 64'h140_0000;
    bursts.push_back(b);

    // A passed check takes the reference from its trigger beat. Here the tau stands 120000 from
    // the lock after the trigger beat but only 60000 from the trigger beat, so the burst ends as OK.
    b = default_burst("slip watch, passed check re-references", 23, ModeBpsk, Rate4800);
    b.payload = 400;
    b.want_symbols = 400;
    b = slide(b, 100, 60000);
    b = slide(b, 273, 120000);
    b.start = 64'h150_0000;
    bursts.push_back(b);

    // The trigger beat alone stands at +70000, and the beats after it at -40000, which is
    // within the bound from the lock but 110000 from the new reference
    b = default_burst("slip watch, slide after a passed check", 24, ModeBpsk, Rate2400);
    b.payload = 400;
    b = slide(b, 272, 70000);
    b = slide(b, 273, -40000);
    b = watch_lost(b, 273, 257);
    b.start = 64'h160_0000;
    bursts.push_back(b);

    // The beat that takes the UW is not tested and sets the reference. Its tau is far from the
    // preamble's and from zero, and wraps past 2^32 at symbol 234.
    b = default_burst("slip watch, beat that takes the UW", 25, ModeBpsk, Rate4800);
    b = slide(b, -40, 300000);
    b = slide(b, 0, -(234 << 18));
    b.start = 64'h170_0000;
    bursts.push_back(b);
    b = default_burst("slip watch, payload of one symbol", 26, ModeBpsk, Rate2400);
    b.payload = 1;
    b.want_symbols = 1;
    b = slide(b, 0, 1000000);
    b = slide(b, 1, -1000000);
    b.start = 64'h180_0000;
    bursts.push_back(b);

    // A jump of the signal by half a symbol leaves tau in place. The watch cannot see it, and
    // block 0 is found in the other alignment.
    if (Cfg.enable_qpsk) begin
      b = default_burst("oqpsk half-symbol signal jump before block 0", 27, ModeOqpsk, Rate4800);
      b.payload = 300;
      b.skew_data = 200;
      b.skew_keeps_tau = 1'b1;
      b = lost_at(b, 0, 1);
      b.unchecked_first = 199;
      b.unchecked_last = 255;
      b.start = 64'h190_0000;
      bursts.push_back(b);
    end
  endtask

  // DRIVER

  int unsigned cycle = 0;
  int unsigned job_cycles_max = 0;
  longint unsigned job_cycles_sum = 0;
  int unsigned jobs_timed = 0;
  int unsigned job_start_cycle = 0;
  bit job_timing = 1'b0;
  int unsigned stream_pos = 0;

  always @(posedge clk) cycle <= cycle + 1;

  int beat_burst;

  initial begin
    beat_valid = 1'b0;
    beat = '0;
    beat_burst = 0;
    wait (rst_n);
    @(posedge clk);
    while (stream_pos < stream.size()) begin
      int gap;
      gap = $urandom_range(3) == 0 ? $urandom_range(4) : 0;
      repeat (gap) @(posedge clk);
      beat_valid <= 1'b1;
      beat <= stream[stream_pos];
      beat_burst <= stream_burst[stream_pos];
      @(posedge clk);
      while (!beat_ready) @(posedge clk);
      stream_pos++;
      beat_valid <= 1'b0;
    end
  end

  // Cycles per job from its first beat to its retire, for jobs of four symbols and for jobs that
  // found the UW
  int unsigned job_symbols = 0;
  bit job_locked = 1'b0;
  int unsigned lock_jobs = 0;
  int unsigned lock_cycles_max = 0;
  longint unsigned lock_cycles_sum = 0;

  // The next job's first beat can be taken in the cycle of the retire. Cycles in which frame sync
  // waits for a beat the driver holds back are counted apart.
  int unsigned job_waits = 0;
  int unsigned lock_own_max = 0;
  longint unsigned lock_own_sum = 0;

  always @(posedge clk) begin
    bit timing;
    timing = job_timing;
    if (retire && timing) begin
      int unsigned spent;
      spent  = cycle - job_start_cycle;
      timing = 1'b0;
      if (job_symbols == 4) begin
        jobs_timed++;
        job_cycles_sum += spent;
        if (spent > job_cycles_max) job_cycles_max = spent;
      end
      if (job_locked || lock) begin
        lock_jobs++;
        lock_cycles_sum += spent;
        lock_own_sum += spent - job_waits;
        if (spent > lock_cycles_max) lock_cycles_max = spent;
        if (spent - job_waits > lock_own_max) lock_own_max = spent - job_waits;
      end
    end
    if (lock) job_locked <= 1'b1;
    if (timing && beat_ready && !beat_valid) job_waits <= job_waits + 1;
    if (beat_valid && beat_ready) begin
      if (!timing && beat.kind != BackToken) begin
        timing = 1'b1;
        job_start_cycle <= cycle;
        job_locked <= 1'b0;
        job_waits <= 0;
        job_symbols <= (beat.kind == BackSymbol) ? 1 : 0;
      end else if (beat.kind == BackSymbol) begin
        job_symbols <= job_symbols + 1;
      end
    end
    job_timing <= timing;
  end

  always @(posedge clk) begin
    finish_ready <= ($urandom_range(3) != 0);
  end

  // MONITORS

  int unsigned seen_slips = 0;
  int unsigned locks_ordered = 0;
  int unsigned finishes_ordered = 0;
  int retires_seen[NumContextsMax];
  bit lock_seen[NumContextsMax];
  header_t got_finish[int];  // by burst
  rec_write_t got_writes[int][$];
  int live_burst[NumContextsMax];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rec_write) begin
        rec_write_t want;
        if (exp_writes.size() == 0) begin
          check(1'b0, $sformatf("unexpected soft value %p", rec_write_data));
        end else begin
          want = exp_writes.pop_front();
          check(rec_write_data == want, $sformatf("soft value %p, model %p", rec_write_data, want));
        end
        got_writes[live_burst[rec_write_data.ctx]].push_back(rec_write_data);
      end
      // The token of the finishing job is retired in the cycle of the finish or before it
      if (retire) retires_seen[retire_ctx]++;
      if (finish_valid && finish_ready) begin
        finish_t want;
        if (exp_finishes.size() == 0) begin
          check(1'b0, $sformatf("unexpected finish %p", finish));
        end else begin
          want = exp_finishes.pop_front();
          check(finish == want.header, $sformatf(
                "finish\n  got   %p\n  model %p", finish, want.header));
          check(retires_seen[finish.ctx] >= want.retires, $sformatf(
                "finish of context %0d after %0d retires, want %0d",
                finish.ctx,
                retires_seen[finish.ctx],
                want.retires
                ));
          finishes_ordered++;
        end
        check(!got_finish.exists(live_burst[finish.ctx]), $sformatf(
              "second finish of context %0d", finish.ctx));
        got_finish[live_burst[finish.ctx]] = finish;
        if (finish.slips != '0) seen_slips++;
      end
      // A retire is checked ahead of a lock in the same cycle, which therefore fails
      if (retire) begin
        retire_t want;
        if (exp_retires.size() == 0) begin
          check(1'b0, $sformatf("unexpected retire of context %0d", retire_ctx));
        end else begin
          want = exp_retires.pop_front();
          check(want.ctx == int'(retire_ctx), $sformatf(
                "retire of context %0d, model %0d", retire_ctx, want.ctx));
          if (want.after_lock) begin
            check(lock_seen[retire_ctx], $sformatf(
                  "job of context %0d retired before its lock pulse", retire_ctx));
            locks_ordered++;
          end
          lock_seen[retire_ctx] = 1'b0;
        end
      end
      if (lock) begin
        check(exp_locks.size() != 0 && exp_locks.pop_front() == int'(lock_ctx), $sformatf(
              "lock of context %0d", lock_ctx));
        lock_seen[lock_ctx] = 1'b1;
      end
      if (finishing) begin
        check(exp_finishing.size() != 0 && exp_finishing.pop_front() == int'(finishing_ctx),
              $sformatf("finishing of context %0d", finishing_ctx));
      end
      if (init) begin
        check(exp_inits.size() != 0 && exp_inits.pop_front() == int'(init_ctx), $sformatf(
              "init of context %0d", init_ctx));
      end
    end
  end

  // The burst a context serves changes when its init token is taken
  always @(posedge clk) begin
    if (beat_valid && beat_ready && beat.kind == BackToken && beat.tok.kind == TokInit) begin
      live_burst[beat.tok.ctx] <= beat_burst;
    end
  end

  // SCENARIO CHECKS

  int unsigned bits_checked = 0;

  task automatic check_scenarios();
    foreach (bursts[id]) begin
      burst_t  b;
      header_t h;
      b = bursts[id];
      if (!got_finish.exists(id)) begin
        check(!b.want_finish, $sformatf("%s: no finish", b.name));
        continue;
      end
      h = got_finish[id];
      check(h.status == b.want_status, $sformatf(
            "%s: status %0d, want %0d", b.name, h.status, b.want_status));
      check(int'(h.symbols) == b.want_symbols, $sformatf(
            "%s: %0d symbols, want %0d", b.name, h.symbols, b.want_symbols));
      check(int'(h.slips) == b.want_slips, $sformatf(
            "%s: %0d slips, want %0d", b.name, h.slips, b.want_slips));
      if (b.lost_block >= 0) begin
        check(failed_rule.exists(id) && failed_rule[id] == b.want_rule, $sformatf(
              "%s: model ended the burst by pilot rule %0d, want %0d",
              b.name,
              failed_rule.exists(
                  id
              ) ? failed_rule[id] : 0,
              b.want_rule
              ));
      end
      if (h.status != StatusNoUw && !(h.status == StatusOverrun && b.want_symbols == 0)) begin
        check(int'(h.rotation) == b.want_rotation, $sformatf(
              "%s: rotation %0d, want %0d", b.name, h.rotation, b.want_rotation));
      end else begin
        check(h.timestamp == '0 && h.fraction == '0 && h.rotation == '0 && h.esn0 == '0, $sformatf(
              "%s: lock fields set without lock", b.name));
      end
      if (b.want_watch >= 0) begin
        check(watch_index.exists(id) && watch_index[id] == uw_first_index[id] + 32 + b.want_watch,
              $sformatf(
              "%s: model's slip watch ended the burst at symbol %0d, want %0d",
              b.name,
              watch_index.exists(
                  id
              ) ? watch_index[id] : -1,
              uw_first_index[id] + 32 + b.want_watch
              ));
        check(!failed_rule.exists(id), $sformatf("%s: model made the pilot check", b.name));
      end else begin
        check(!watch_index.exists(id), $sformatf(
              "%s: model's slip watch ended the burst at symbol %0d",
              b.name,
              watch_index.exists(
                  id
              ) ? watch_index[id] : -1
              ));
      end
      if (b.want_no_uw_index >= 0) begin
        check(no_uw_index.exists(id) && no_uw_index[id] == b.want_no_uw_index, $sformatf(
              "%s: model ended the search as NO_UW at symbol %0d, want %0d",
              b.name,
              no_uw_index.exists(
                  id
              ) ? no_uw_index[id] : -1,
              b.want_no_uw_index
              ));
      end
      if (b.want_held >= 0) begin
        check(held_index.exists(id) && held_index[id] == b.want_held, $sformatf(
              "%s: model held its last UW candidate at %0d, want %0d",
              b.name,
              held_index.exists(
                  id
              ) ? held_index[id] : -1,
              b.want_held
              ));
      end
      if (b.want_replacements >= 0) begin
        check(replacements[id] == b.want_replacements, $sformatf(
              "%s: %0d UW candidates replaced, want %0d",
              b.name,
              replacements[id],
              b.want_replacements
              ));
      end
      if (b.want_esn0 >= 0) begin
        check(int'(h.esn0) == b.want_esn0, $sformatf(
              "%s: Es/N0 %0d, want %0d", b.name, h.esn0, b.want_esn0));
      end
      if (!Cfg.enable_esn0) begin
        check(h.esn0 == '0, $sformatf("%s: Es/N0 %0d in a build without it", b.name, h.esn0));
      end
      check(h.freq == b.want_freq, $sformatf("%s: DDS word %h, want %h", b.name, h.freq, b.want_freq
            ));
      if (h.status != StatusNoUw && b.want_symbols != 0) begin
        check(lock_alignment.exists(id) && lock_alignment[id] == b.want_alignment, $sformatf(
              "%s: model locked in alignment %0d, want %0d",
              b.name,
              lock_alignment.exists(
                  id
              ) ? lock_alignment[id] : -1,
              b.want_alignment
              ));
      end
      if (b.tie_window && lock_corr.exists(id)) begin
        int top;
        top = lock_corr[id][0];
        for (int k = 1; k < 8; k++) if (lock_corr[id][k] > top) top = lock_corr[id][k];
        check(lock_corr[id][1] == 135 && lock_corr[id][4] == 135 && top == 135, $sformatf(
              "%s: model c at lock %p, want 135 at (0, 1) and (1, 0) and none above",
              b.name,
              lock_corr[id]
              ));
        for (int k = 0; k < 8; k++) begin
          if (k != 1 && k != 4) begin
            check(lock_corr[id][k] < 135, $sformatf(
                  "%s: c(%0d, %0d) = %0d ties", b.name, k / 4, k % 4, lock_corr[id][k]));
          end
        end
      end
      if (b.check_timestamp) begin
        // First UW symbol k0 at 16 or 32 samples per symbol, less 76.5 or 136.5 samples
        logic [63:0] want_ts;
        if (b.rate == Rate4800) begin
          want_ts = b.start + 64'(16 * uw_first_index[id]) - 64'd77;
        end else begin
          want_ts = b.start + 64'(32 * uw_first_index[id]) - 64'd137;
        end
        check(h.timestamp == want_ts && h.fraction == 8'd128, $sformatf(
              "%s: timestamp %0d + %0d/256, want %0d + 128/256",
              b.name,
              h.timestamp,
              h.fraction,
              want_ts
              ));
      end

      // Decoded bits against the transmitted payload, by the sign bit
      if (!got_writes.exists(id)) begin
        check(h.symbols == '0, $sformatf("%s: no soft values for %0d symbols", b.name, h.symbols));
        continue;
      end
      check(got_writes[id].size() == int'(h.symbols), $sformatf(
            "%s: %0d soft values for %0d symbols", b.name, got_writes[id].size(), h.symbols));
      for (int n = 0; n < got_writes[id].size(); n++) begin
        logic signed [3:0] si;
        logic signed [3:0] sq;
        si = got_writes[id][n].data[3:0];
        sq = got_writes[id][n].data[7:4];
        check(int'(got_writes[id][n].addr) == n, $sformatf(
              "%s: soft value %0d at address %0d", b.name, n, got_writes[id][n].addr));
        if (b.mode == ModeBpsk || !Cfg.enable_qpsk) begin
          check(sq == 0, $sformatf("%s: symbol %0d Q soft %0d in BPSK", b.name, n, sq));
        end
        if (!b.check_bits || (n >= b.unchecked_first && n <= b.unchecked_last)) continue;
        bits_checked++;
        check((si < 0) == payload_i[id][n], $sformatf(
              "%s: symbol %0d I soft %0d for bit %0d", b.name, n, si, payload_i[id][n]));
        if (b.mode != ModeBpsk) begin
          check((sq < 0) == payload_q[id][n], $sformatf(
                "%s: symbol %0d Q soft %0d for bit %0d", b.name, n, sq, payload_q[id][n]));
        end
      end
    end
  endtask

  // Quantizer at the nominal and QPSK levels, the step edges and the clamps
  task automatic check_quantizer();
    int d[] = '{
        4096,
        -4096,
        2896,
        -2896,
        0,
        -1,
        1023,
        1024,
        -1024,
        -1025,
        7168,
        32767,
        -8192,
        -8193,
        -32768
    };
    int want[] = '{4, -4, 2, -3, 0, -1, 0, 1, -1, -2, 7, 7, -8, -8, -8};
    foreach (d[k]) begin
      check(soft_of(d[k]) == want[k], $sformatf(
            "testbench quantizer gives %0d for %0d, want %0d", soft_of(d[k]), d[k], want[k]));
    end
  endtask

  // MAIN

  initial begin
    rst_n = 1'b0;
    check_quantizer();
    add_scenarios();
    foreach (bursts[id]) build_burst(id);
    interleave();
    $display("tb_cbd_frame_sync: %0d bursts, %0d beats, %0d finishes expected", bursts.size(),
             stream.size(), exp_finishes.size());

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (stream_pos < stream.size() || busy || beat_valid) begin
      @(posedge clk);
      if (cycle > WatchdogCycles) begin
        $fatal(1, "tb_cbd_frame_sync: watchdog expired after %0d cycles", cycle);
      end
    end
    repeat (10) @(posedge clk);

    check(exp_writes.size() == 0, $sformatf("%0d soft values missing", exp_writes.size()));
    check(exp_finishes.size() == 0, $sformatf("%0d finishes missing", exp_finishes.size()));
    check(exp_locks.size() == 0, $sformatf("%0d locks missing", exp_locks.size()));
    check(exp_retires.size() == 0, $sformatf("%0d retires missing", exp_retires.size()));
    check(exp_finishing.size() == 0, $sformatf("%0d finishing pulses missing", exp_finishing.size()
          ));
    check(exp_inits.size() == 0, $sformatf("%0d init pulses missing", exp_inits.size()));
    check(seen_slips == exp_slips, $sformatf("%0d slips, model %0d", seen_slips, exp_slips));
    check(exp_slips >= (Cfg.enable_qpsk ? 4 : 1), "too few slips exercised");
    check(finishes_ordered == bursts.size(), $sformatf(
          "%0d finishes checked for order, %0d bursts", finishes_ordered, bursts.size()));
    check(locks_ordered == lock_jobs && lock_jobs > 0, $sformatf(
          "%0d lock jobs checked for order, %0d timed", locks_ordered, lock_jobs));
    check_scenarios();
    check(bits_checked > 1000, $sformatf("only %0d symbols checked against their bits", bits_checked
          ));

    check(jobs_timed > 0, "no four-symbol job timed");
    check(job_cycles_max < JobBudget, $sformatf(
          "%0d cycles for a job, budget %0d", job_cycles_max, JobBudget));
    check(lock_cycles_max < JobBudget, $sformatf(
          "%0d cycles for a job at lock, budget %0d", lock_cycles_max, JobBudget));
    $display("tb_cbd_frame_sync: four-symbol jobs: %0d timed, mean %0d cycles, max %0d cycles",
             jobs_timed, job_cycles_sum / jobs_timed, job_cycles_max);
    $display("tb_cbd_frame_sync: jobs at lock: %0d timed, mean %0d cycles, max %0d cycles",
             lock_jobs, lock_cycles_sum / lock_jobs, lock_cycles_max);
    $display("tb_cbd_frame_sync: jobs at lock less driver gaps: mean %0d cycles, max %0d cycles",
             lock_own_sum / lock_jobs, lock_own_max);

    if (errors != 0) begin
      $fatal(1, "tb_cbd_frame_sync: %0d of %0d checks failed", errors, checks);
    end
    $display("tb_cbd_frame_sync: %0d checks passed", checks);
    $finish;
  end

endmodule
