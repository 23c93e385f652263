// Self-checking testbench of the frame synchronizer on synthesized symbol streams.

module tb_cbd_frame_sync;

  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned WatchdogCycles = 600000;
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
  logic                  slip;
  logic                  busy;

  cbd_frame_sync #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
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
      .slip_o          (slip),
      .busy_o          (busy)
  );

  // BOOKKEEPING

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_cbd_frame_sync: %s", what);
    end
  endfunction

  // FIXED-POINT ARITHMETIC

  function automatic int rnd(int x, int n);
    return (x + (1 << (n - 1))) >>> n;
  endfunction

  function automatic int soft_of(int d);
    int s;
    s = rnd(d, 10);
    if (s > 7) s = 7;
    if (s < -7) s = -7;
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
    int window_i[$];
    int window_q[$];
    int value_i[$];
    int value_q[$];
    int pilot_i[$];
    int pilot_q[$];
    bit locked;
    bit finished;
    bit ending;
    status_e status;
    int rotation;
    int lock_rotation;
    int data_count;
    bit in_pilot;
    int slips;
    logic [71:0] timestamp;
    int esn0;

    function new(token_t tok);
      cfg = tok.cfg;
      start = tok.start;
      freq = tok.freq;
      timestamp = '0;
    endfunction

    function bit two_components();
      return Cfg.enable_qpsk && cfg.mode != ModeBpsk;
    endfunction

    function int threshold(logic [7:0] thr);
      return two_components() ? thr + (thr >> 1) : thr;
    endfunction

    // c(r) over pairs with pattern bits, pattern bit len-1-i for pair i
    function int correlate(int r, int si[$], int sq[$], logic [31:0] pattern, int len);
      int c;
      int ri;
      int rq;
      c = 0;
      for (int i = 0; i < len; i++) begin
        int u;
        rot(r, si[si.size()-len+i], sq[sq.size()-len+i], ri, rq);
        u = pattern[len-1-i] ? -1 : 1;
        c += u * (two_components() ? ri + rq : ri);
      end
      return c;
    endfunction

    function int estimate_esn0();
      longint sa;
      longint energy;
      longint num;
      longint den;
      longint diff;
      sa = 0;
      energy = 0;
      for (int i = 0; i < 32; i++) begin
        int ri;
        int rq;
        int u;
        longint p;
        rot(rotation, value_i[i], value_q[i], ri, rq);
        u = cfg.uw[31-i] ? -1 : 1;
        if (two_components()) begin
          p = (longint'(u) * (ri + rq) * 181) >>> 8;
        end else begin
          p = u * ri;
        end
        sa += p;
        energy += longint'(value_i[i]) * value_i[i] + longint'(value_q[i]) * value_q[i];
      end
      num = sa * sa;
      den = 32 * energy - num;
      if (den <= 0) den = 1;
      diff = log2_fixed(num) - log2_fixed(den);
      return saturate16((diff * 771 + 2048) >>> 12);
    endfunction
  endclass

  context_model models[NumContextsMax];

  rec_write_t exp_writes[$];
  header_t exp_finishes[$];
  int exp_locks[$];
  int exp_retires[$];
  int exp_finishing[$];
  int exp_inits[$];
  int exp_slips = 0;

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
  endfunction

  function automatic void model_symbol(int ctx, back_beat_t b);
    context_model m;
    int si;
    int sq;
    m = models[ctx];
    if (m.finished) return;
    si = soft_of(b.value.i);
    sq = soft_of(b.value.q);

    if (!m.locked) begin
      if (b.index >= m.cfg.uw_limit) begin
        model_finish(ctx, StatusNoUw);
        m.ending = 1'b1;
        return;
      end
      m.window_i.push_back(si);
      m.window_q.push_back(sq);
      m.value_i.push_back(b.value.i);
      m.value_q.push_back(b.value.q);
      if (m.window_i.size() > 32) begin
        void'(m.window_i.pop_front());
        void'(m.window_q.pop_front());
        void'(m.value_i.pop_front());
        void'(m.value_q.pop_front());
      end
      if (m.window_i.size() == 32) begin
        int best;
        int best_c;
        best   = 0;
        best_c = m.correlate(0, m.window_i, m.window_q, m.cfg.uw, 32);
        for (int r = 1; r < 4; r++) begin
          int c;
          c = m.correlate(r, m.window_i, m.window_q, m.cfg.uw, 32);
          if (c > best_c) begin
            best   = r;
            best_c = c;
          end
        end
        if (best_c >= m.threshold(m.cfg.uw_thr)) begin
          logic [31:0] tau_uw;
          m.locked = 1'b1;
          m.rotation = best;
          m.lock_rotation = best;
          tau_uw = b.tau - ((m.cfg.mode == ModeOqpsk && Cfg.enable_qpsk) ? 32'(128 << 16) :
              32'(124 << 16));
          if (m.cfg.rate == Rate4800) begin
            m.timestamp = {m.start, 8'd0} + 72'(tau_uw >> 6) - 72'd19584;
          end else begin
            m.timestamp = {m.start, 8'd0} + 72'(tau_uw >> 5) - 72'd34944;
          end
          m.esn0 = Cfg.enable_esn0 ? m.estimate_esn0() : 0;
          exp_locks.push_back(ctx);
        end
      end
    end else if (m.in_pilot) begin
      m.pilot_i.push_back(si);
      m.pilot_q.push_back(sq);
      if (m.pilot_i.size() == 16) begin
        int best;
        int best_c;
        int pi[$];
        int pq[$];
        for (int k = 0; k < 16; k++) begin
          int ri;
          int rq;
          rot(m.rotation, m.pilot_i[k], m.pilot_q[k], ri, rq);
          pi.push_back(ri);
          pq.push_back(rq);
        end
        best   = 0;
        best_c = m.correlate(0, pi, pq, 32'(m.cfg.pilot), 16);
        for (int r = 1; r < 4; r++) begin
          int c;
          c = m.correlate(r, pi, pq, 32'(m.cfg.pilot), 16);
          if (c > best_c) begin
            best   = r;
            best_c = c;
          end
        end
        m.in_pilot = 1'b0;
        m.pilot_i.delete();
        m.pilot_q.delete();
        if (best_c < m.threshold(m.cfg.loss_thr)) begin
          model_finish(ctx, StatusLost);
          m.ending = 1'b1;
        end else if (best != 0 && best_c >= m.cfg.pilot_thr) begin
          m.rotation = (m.rotation + best) & 3;
          if (m.slips < 255) m.slips++;
          exp_slips++;
        end
      end
    end else begin
      rec_write_t w;
      int ri;
      int rq;
      rot(m.rotation, si, sq, ri, rq);
      w.ctx  = CtxW'(ctx);
      w.addr = PayloadW'(m.data_count);
      w.data = m.two_components() ? {4'(rq), 4'(ri)} : {4'd0, 4'(ri)};
      exp_writes.push_back(w);
      m.data_count++;
      if (m.data_count == m.cfg.payload_len) begin
        model_finish(ctx, StatusOk);
        m.ending = 1'b1;
      end else if (m.data_count % 256 == 0) begin
        m.in_pilot = 1'b1;
      end
    end
  endfunction

  function automatic void model_beat(back_beat_t b);
    int ctx;
    ctx = b.tok.ctx;
    case (b.kind)
      BackToken: begin
        if (b.tok.kind == TokInit) begin
          models[ctx] = new(b.tok);
          exp_retires.push_back(ctx);
          exp_inits.push_back(ctx);
        end else if (b.tok.kind == TokAbort || b.tok.void_job) begin
          if (!models[ctx].finished) begin
            model_finish(ctx, StatusOverrun);
            exp_finishes.push_back(model_header(ctx));
            exp_finishing.push_back(ctx);
          end
          exp_retires.push_back(ctx);
        end
      end
      BackSymbol: model_symbol(ctx, b);
      default: begin
        models[ctx].freq = b.freq;
        if (models[ctx].ending) begin
          models[ctx].ending = 1'b0;
          exp_finishes.push_back(model_header(ctx));
          exp_finishing.push_back(ctx);
        end
        exp_retires.push_back(ctx);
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
    bit send_uw;
    int preamble;  // symbols ahead of the UW
    int slip_block;  // pilot block from which the channel turns further, -1 for none
    int slip_turn;
    int lost_block;  // pilot block sent without signal, -1 for none
    int noise;  // peak of the uniform noise per component
    int amplitude;  // per component, zero for the nominal 4096 or 2896
    bit q_only;  // every symbol on Q alone, so that c(0) and c(1) tie
    int pilot_amplitude;  // of the lost block, zero for no signal
    bit check_bits;
    int q_offset;  // constant added to Q, for a known Es/N0
    int extra;  // symbols after the burst's end
    int uw_limit;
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
    int want_slips;
    int want_esn0;  // -1 when only the model decides
    bit want_finish;
    bit check_timestamp;
    logic [31:0] want_freq;  // DDS word of the job in which the burst ends
  } burst_t;

  typedef struct {back_beat_t beats[$];} job_t;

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
    t.cfg.uw = DefaultUw;
    t.cfg.pilot = DefaultPilot;
    t.cfg.uw_thr = 8'h60;
    t.cfg.pilot_thr = 8'h30;
    t.cfg.loss_thr = 8'h18;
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
    token_t tok;
    job_t job;
    int symbol;
    int symbol_jobs;
    bit cut;

    int amp;
    int end_position;

    b = bursts[id];
    two = (b.mode != ModeBpsk);
    first = (b.rate == Rate4800) ? 120 : 90;
    per_job = (b.rate == Rate4800) ? 4 : 2;
    r = b.channel_rotation;
    amp = (b.amplitude != 0) ? b.amplitude : (two ? Diagonal : Amplitude);
    end_position = -1;

    // Preamble, alternating
    for (int k = 0; k < b.preamble; k++) begin
      int u;
      u = (k % 2 == 0) ? 1 : -1;
      xi.push_back(b.q_only ? 0 : u * amp);
      xq.push_back(two ? u * amp : 0);
      rotations.push_back(r);
      silent.push_back(1'b0);
    end

    // Unique word, or data when the burst has none
    uw_first_index[id] = first + xi.size();
    for (int k = 0; k < 32; k++) begin
      int u;
      u = (b.send_uw ? DefaultUw[31-k] : $urandom_range(1)) ? -1 : 1;
      xi.push_back(b.q_only ? 0 : u * amp);
      xq.push_back(two ? (b.send_uw ? u : ($urandom_range(1) ? -1 : 1)) * amp : 0);
      rotations.push_back(r);
      silent.push_back(1'b0);
    end

    // Payload with a pilot block after every 256 data symbols when more are due
    data  = 0;
    block = 0;
    while (data < b.payload) begin
      bit bi;
      bit bq;
      bi = $urandom_range(1);
      bq = two ? $urandom_range(1) : 1'b0;
      payload_i[id].push_back(bi);
      payload_q[id].push_back(bq);
      xi.push_back(b.q_only ? 0 : (bi ? -1 : 1) * amp);
      xq.push_back(two ? (bq ? -1 : 1) * amp : 0);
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
          pilot_amp = (block == b.lost_block) ? b.pilot_amplitude : amp;
          xi.push_back(b.q_only ? 0 : u * pilot_amp);
          xq.push_back(two ? u * pilot_amp : 0);
          rotations.push_back(r);
          silent.push_back(block == b.lost_block && b.pilot_amplitude == 0);
        end
        if (block == b.lost_block && end_position < 0) end_position = xi.size() - 1;
        block++;
      end
    end

    // Symbols past the end, and past the UW limit for bursts without a UW
    count = xi.size() + b.extra;
    if (!b.send_uw) begin
      count = b.uw_limit - first + b.extra;
    end
    while (xi.size() < count) begin
      xi.push_back(($urandom_range(1) ? -1 : 1) * amp);
      xq.push_back(two ? ($urandom_range(1) ? -1 : 1) * amp : 0);
      rotations.push_back(r);
      silent.push_back(1'b0);
    end

    // DDS word of the job in which the burst ends, one step per symbol job
    if (!b.send_uw || b.want_status == StatusNoUw) end_position = b.uw_limit - first;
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
    symbol = 0;
    symbol_jobs = 0;
    cut = 1'b0;
    while (symbol < count && !cut) begin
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
      for (int k = 0; k < per_job && symbol < count; k++) begin
        back_beat_t s;
        int index;
        s = '0;
        s.kind = BackSymbol;
        s.tok = make_token(TokJob, b.ctx, b);
        index = first + symbol;
        s.index = SymbolW'(index);
        s.tau = 32'(4 * index) << 16;
        if (b.mode == ModeOqpsk) begin
          s.tau = 32'(4 * (index + 1)) << 16;
        end
        if (silent[symbol]) begin
          s.value = make_value(0, 0, 0, b.noise, 0);
        end else begin
          s.value = make_value(xi[symbol], xq[symbol], rotations[symbol], b.noise, b.q_offset);
        end
        job.beats.push_back(s);
        symbol++;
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
            model_beat(job.beats[k]);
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
    b.send_uw = 1'b1;
    b.preamble = 32;
    b.slip_block = -1;
    b.slip_turn = 0;
    b.lost_block = -1;
    b.noise = 300;
    b.amplitude = 0;
    b.q_only = 1'b0;
    b.pilot_amplitude = 0;
    b.check_bits = 1'b1;
    b.q_offset = 0;
    b.extra = 6;
    b.uw_limit = 288;
    b.ending = EndNatural;
    b.cut_job = 0;
    b.abort_after = 1'b0;
    b.job_tokens = 1'b0;
    b.start = 64'h0000_0001_2345_0000 + 64'(ctx * 4096);
    b.freq = 32'h0100_0000 * 32'(ctx + 1);
    b.want_status = StatusOk;
    b.want_symbols = 100;
    b.want_rotation = 0;
    b.want_slips = 0;
    b.want_esn0 = -1;
    b.want_finish = 1'b1;
    b.check_timestamp = 1'b0;
    return b;
  endfunction

  // SCENARIOS

  task automatic add_scenarios();
    burst_t b;

    // UW at each rotation: QPSK 4,800 and 2,400 baud, OQPSK, BPSK at 0 and 180 degrees
    if (Cfg.enable_qpsk) begin
      for (int r = 0; r < 4; r++) begin
        b = default_burst($sformatf("qpsk rotation %0d", r), r, ModeQpsk,
                          r[0] ? Rate2400 : Rate4800);
        b.channel_rotation = r;
        b.want_rotation = r;
        bursts.push_back(b);
      end
      b = default_burst("oqpsk rotation 3", 4, ModeOqpsk, Rate4800);
      b.channel_rotation = 3;
      b.want_rotation = 3;
      bursts.push_back(b);
    end
    b = default_burst("bpsk rotation 0", 5, ModeBpsk, Rate4800);
    b.noise = 0;
    b.check_timestamp = 1'b1;
    bursts.push_back(b);
    b = default_burst("bpsk rotation 2", 6, ModeBpsk, Rate2400);
    b.channel_rotation = 2;
    b.want_rotation = 2;
    bursts.push_back(b);

    // No UW before the default limit and before a lower one
    b = default_burst("no uw, limit 287", 7, Cfg.enable_qpsk ? ModeQpsk : ModeBpsk, Rate4800);
    b.send_uw = 1'b0;
    b.uw_limit = 287;  // last symbol of a job, so a late end shows in the DDS word
    b.want_status = StatusNoUw;
    b.want_symbols = 0;
    bursts.push_back(b);
    b = default_burst("no uw, limit 201", 8, ModeBpsk, Rate2400);
    b.send_uw = 1'b0;
    b.uw_limit = 201;
    b.want_status = StatusNoUw;
    b.want_symbols = 0;
    bursts.push_back(b);

    // Pilot blocks: a quarter-turn slip re-resolved, a half-turn slip, and a collapse
    if (Cfg.enable_qpsk) begin
      b = default_burst("qpsk slip at block 0", 9, ModeQpsk, Rate4800);
      b.payload = 700;
      b.want_symbols = 700;
      b.channel_rotation = 1;
      b.want_rotation = 1;
      b.slip_block = 0;
      b.slip_turn = 1;
      b.want_slips = 1;
      bursts.push_back(b);
      b = default_burst("qpsk lost at block 1", 10, ModeQpsk, Rate2400);
      b.payload = 800;
      b.lost_block = 1;
      b.want_status = StatusLost;
      b.want_symbols = 512;
      bursts.push_back(b);
    end
    b = default_burst("bpsk slip at block 1", 11, ModeBpsk, Rate4800);
    b.payload = 600;
    b.want_symbols = 600;
    b.slip_block = 1;
    b.slip_turn = 2;
    b.want_slips = 1;
    bursts.push_back(b);
    b = default_burst("bpsk lost at block 0", 12, ModeBpsk, Rate4800);
    b.payload = 300;
    b.lost_block = 0;
    b.want_status = StatusLost;
    b.want_symbols = 256;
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
    b.ending = EndAbort;
    b.cut_job = 20;  // symbols 200 to 203, after the UW ends at 183
    b.want_status = StatusOverrun;
    b.want_symbols = 200 - 184;
    bursts.push_back(b);
    b = default_burst("void job before lock", 16, ModeBpsk, Rate2400);
    b.ending = EndVoid;
    b.cut_job = 10;
    b.want_status = StatusOverrun;
    b.want_symbols = 0;
    bursts.push_back(b);
    b = default_burst("abort after void", 16, ModeBpsk, Rate2400);
    b.ending = EndVoid;
    b.cut_job = 40;
    b.abort_after = 1'b1;
    b.want_status = StatusOverrun;
    b.want_symbols = 2 * 40 - 64;
    b.start = 64'h10_0000;
    bursts.push_back(b);

    // Known Es/N0: BPSK at 4096 with Q held at 1024 gives Sa^2 = 2^34 and 32 E - Sa^2 = 2^30,
    // so (L(Num) - L(Den)) * 771 / 4096 = 1024 * 771 / 4096 = 192.75, read as 193.
    b = default_burst("bpsk known es/n0", 17, ModeBpsk, Rate4800);
    b.noise = 0;
    b.q_offset = 1024;
    b.want_esn0 = Cfg.enable_esn0 ? 193 : 0;
    bursts.push_back(b);
    if (Cfg.enable_qpsk) begin
      b = default_burst("qpsk noisy es/n0", 18, ModeQpsk, Rate4800);
      b.noise = 1500;
      b.channel_rotation = 2;
      b.want_rotation = 2;
      bursts.push_back(b);
    end

    // Thresholds: a QPSK UW at soft 2 stays below 1.5 T, a BPSK UW at soft 3 meets T exactly,
    // and a QPSK pilot block at soft 1 falls between the loss threshold and 1.5 times it
    if (Cfg.enable_qpsk) begin
      b = default_burst("qpsk uw below scaled threshold", 20, ModeQpsk, Rate4800);
      b.amplitude = 2048;
      b.noise = 0;
      b.want_status = StatusNoUw;
      b.want_symbols = 0;
      bursts.push_back(b);
      b = default_burst("qpsk weak pilot block", 21, ModeQpsk, Rate4800);
      b.payload = 300;
      b.lost_block = 0;
      b.pilot_amplitude = 1024;
      b.noise = 0;
      b.want_status = StatusLost;
      b.want_symbols = 256;
      bursts.push_back(b);
      b = default_burst("qpsk tie of rotations 0 and 1", 22, ModeQpsk, Rate2400);
      b.q_only = 1'b1;
      b.amplitude = 7168;
      b.noise = 0;
      b.check_bits = 1'b0;
      bursts.push_back(b);
    end
    b = default_burst("bpsk uw at threshold", 23, ModeBpsk, Rate4800);
    b.amplitude = 3072;
    b.noise = 0;
    bursts.push_back(b);

    // Soft values on a rounding half (3.5 and -3.5) and past the clamp
    b = default_burst("bpsk rounding half", 24, ModeBpsk, Rate4800);
    b.amplitude = 3584;
    b.noise = 0;
    bursts.push_back(b);
    b = default_burst("bpsk clamp", 25, ModeBpsk, Rate2400);
    b.amplitude = 30000;
    b.noise = 2000;
    bursts.push_back(b);
    if (Cfg.enable_qpsk) begin
      b = default_burst("qpsk full scale", 26, ModeQpsk, Rate4800);
      b.amplitude = 32767;
      b.noise = 0;
      b.channel_rotation = 1;
      b.want_rotation = 1;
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

  // Cycles per job from its first beat to its retire, for jobs of four symbols
  int unsigned job_symbols = 0;

  always @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      if (!job_timing && beat.kind != BackToken) begin
        job_timing <= 1'b1;
        job_start_cycle <= cycle;
        job_symbols <= 0;
      end
      if (beat.kind == BackSymbol) begin
        job_symbols <= job_timing ? job_symbols + 1 : 1;
      end
    end
    if (retire && job_timing) begin
      job_timing <= 1'b0;
      if (job_symbols == 4) begin
        int unsigned spent;
        spent = cycle - job_start_cycle;
        jobs_timed++;
        job_cycles_sum += spent;
        if (spent > job_cycles_max) job_cycles_max = spent;
      end
    end
  end

  always @(posedge clk) begin
    finish_ready <= ($urandom_range(3) != 0);
  end

  // MONITORS

  int unsigned seen_slips = 0;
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
      if (finish_valid && finish_ready) begin
        header_t want;
        if (exp_finishes.size() == 0) begin
          check(1'b0, $sformatf("unexpected finish %p", finish));
        end else begin
          want = exp_finishes.pop_front();
          check(finish == want, $sformatf("finish\n  got   %p\n  model %p", finish, want));
        end
        check(!got_finish.exists(live_burst[finish.ctx]), $sformatf(
              "second finish of context %0d", finish.ctx));
        got_finish[live_burst[finish.ctx]] = finish;
      end
      if (lock) begin
        check(exp_locks.size() != 0 && exp_locks.pop_front() == int'(lock_ctx), $sformatf(
              "lock of context %0d", lock_ctx));
      end
      if (retire) begin
        check(exp_retires.size() != 0 && exp_retires.pop_front() == int'(retire_ctx), $sformatf(
              "retire of context %0d", retire_ctx));
      end
      if (finishing) begin
        check(exp_finishing.size() != 0 && exp_finishing.pop_front() == int'(finishing_ctx),
              $sformatf("finishing of context %0d", finishing_ctx));
      end
      if (init) begin
        check(exp_inits.size() != 0 && exp_inits.pop_front() == int'(init_ctx), $sformatf(
              "init of context %0d", init_ctx));
      end
      if (slip) seen_slips++;
    end
  end

  // The burst a context serves changes when its init token is taken
  always @(posedge clk) begin
    if (beat_valid && beat_ready && beat.kind == BackToken && beat.tok.kind == TokInit) begin
      live_burst[beat.tok.ctx] <= beat_burst;
    end
  end

  // SCENARIO CHECKS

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
      if (h.status != StatusNoUw && !(h.status == StatusOverrun && b.want_symbols == 0)) begin
        check(int'(h.rotation) == b.want_rotation, $sformatf(
              "%s: rotation %0d, want %0d", b.name, h.rotation, b.want_rotation));
      end else begin
        check(h.timestamp == '0 && h.fraction == '0 && h.rotation == '0 && h.esn0 == '0, $sformatf(
              "%s: lock fields set without lock", b.name));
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
      if (b.check_timestamp) begin
        // Sample S0 + 16 k0 - 76.5 for first UW symbol k0 at 16 samples per symbol
        check(
            h.timestamp == b.start + 64'(16 * uw_first_index[id]) - 64'd77 && h.fraction == 8'd128,
            $sformatf("%s: timestamp %0d + %0d/256", b.name, h.timestamp, h.fraction));
      end

      // Decoded bits against the transmitted payload
      if (!got_writes.exists(id)) begin
        check(h.symbols == '0, $sformatf("%s: no soft values for %0d symbols", b.name, h.symbols));
        continue;
      end
      if (!b.check_bits) continue;
      check(got_writes[id].size() == int'(h.symbols), $sformatf(
            "%s: %0d soft values for %0d symbols", b.name, got_writes[id].size(), h.symbols));
      for (int n = 0; n < got_writes[id].size(); n++) begin
        logic signed [3:0] si;
        logic signed [3:0] sq;
        si = got_writes[id][n].data[3:0];
        sq = got_writes[id][n].data[7:4];
        check(int'(got_writes[id][n].addr) == n, $sformatf(
              "%s: soft value %0d at address %0d", b.name, n, got_writes[id][n].addr));
        check((si < 0) == payload_i[id][n] && si != 0, $sformatf(
              "%s: symbol %0d I soft %0d for bit %0d", b.name, n, si, payload_i[id][n]));
        if (b.mode == ModeBpsk) begin
          check(sq == 0, $sformatf("%s: symbol %0d Q soft %0d in BPSK", b.name, n, sq));
        end else begin
          check((sq < 0) == payload_q[id][n] && sq != 0, $sformatf(
                "%s: symbol %0d Q soft %0d for bit %0d", b.name, n, sq, payload_q[id][n]));
        end
      end
    end
  endtask

  // MAIN

  initial begin
    rst_n = 1'b0;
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
    check(exp_slips >= (Cfg.enable_qpsk ? 2 : 1), "too few slips exercised");
    check_scenarios();

    check(jobs_timed > 0, "no four-symbol job timed");
    check(job_cycles_max < JobBudget, $sformatf(
          "%0d cycles for a job, budget %0d", job_cycles_max, JobBudget));
    $display("tb_cbd_frame_sync: four-symbol jobs: %0d timed, mean %0d cycles, max %0d cycles",
             jobs_timed, job_cycles_sum / jobs_timed, job_cycles_max);

    if (errors != 0) begin
      $fatal(1, "tb_cbd_frame_sync: %0d of %0d checks failed", errors, checks);
    end
    $display("tb_cbd_frame_sync: %0d checks passed", checks);
    $finish;
  end

endmodule
