module tb_cbd_front_model;
  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;

  localparam int Contexts = 32;
  localparam int JobSamples = 64;
  localparam int JobDecimated = 16;
  localparam int RingDepth = 8192;
  localparam int HistoryDepth = 16384;
  localparam int ErrorLimit = 30;
  localparam int WatchdogCycles = 50000;
  localparam int UpdateBeat = 4;

  // CHANNEL GENERATOR
  import "DPI-C" function int cbd_chan_new(
    string seed_name,
    real   noise_sigma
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
  import "DPI-C" function int cbd_chan_add_cw(
    int h,
    real freq_hz,
    real amplitude,
    longint start,
    longint stop
  );
  import "DPI-C" function int cbd_chan_next(
    int h,
    output int i,
    output int q
  );

  // FRONT OF THE DEMODULATION MODEL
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
  import "DPI-C" function void cbd_demod_front_correct(
    chandle d,
    int delta
  );

  typedef struct {
    bit     active;
    bit     job_open;    // token issued, last beat not yet out
    bit     update_due;  // update to send before the next job
    chandle model;
    longint start;
    longint job;
    longint jobs_left;
    token_t init;
    int     updates;
    int     void_at;     // job that is issued late enough to be void, -1 for none
  } context_t;

  typedef struct {
    bit     is_data;
    token_t tok;
    longint value_i;
    longint value_q;
    longint job;
    int     beat;
  } beat_expect_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #8 clk = ~clk;

  // DUT
  logic s_valid = 1'b0;
  logic s_ready;
  logic [31:0] s_data = '0;
  logic [CountW-1:0] count;
  logic ring_tick;
  logic [FrameW-1:0] ring_frame;
  logic scan_req_ready;
  logic scan_rsp_valid;
  ring_rsp_t scan_rsp;
  logic fetch_req_valid;
  logic fetch_req_ready;
  ring_req_t fetch_req;
  logic fetch_rsp_valid;
  ring_rsp_t fetch_rsp;

  logic token_valid = 1'b0;
  logic token_ready;
  token_t token;
  logic update_valid = 1'b0;
  freq_update_t update = '0;
  logic beat_valid;
  logic beat_ready = 1'b1;
  front_beat_t beat;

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
      .scan_req_valid_i (1'b0),
      .scan_req_ready_o (scan_req_ready),
      .scan_req_i       ('0),
      .scan_rsp_valid_o (scan_rsp_valid),
      .scan_rsp_o       (scan_rsp),
      .fetch_req_valid_i(fetch_req_valid),
      .fetch_req_ready_o(fetch_req_ready),
      .fetch_req_i      (fetch_req),
      .fetch_rsp_valid_o(fetch_rsp_valid),
      .fetch_rsp_o      (fetch_rsp)
  );

  cbd_front i_front (
      .clk_i             (clk),
      .free_clk_i        (clk),
      .test_en_i         (1'b0),
      .rst_ni            (rst_n),
      .token_valid_i     (token_valid),
      .token_ready_o     (token_ready),
      .token_i           (token),
      .ring_req_valid_o  (fetch_req_valid),
      .ring_req_ready_i  (fetch_req_ready),
      .ring_req_o        (fetch_req),
      .ring_rsp_valid_i  (fetch_rsp_valid),
      .ring_rsp_i        (fetch_rsp),
      .freq_update_i     (update_valid),
      .freq_update_data_i(update),
      .beat_valid_o      (beat_valid),
      .beat_ready_i      (beat_ready),
      .beat_o            (beat),
      .active_o          ()
  );

  // TESTBENCH STATE
  string case_name;
  int errors;
  int field_errors[string];
  int chan = -1;
  int history_i[HistoryDepth];
  int history_q[HistoryDepth];
  longint written;
  longint write_limit;
  int sample_gap = 8;
  int ready_percent = 85;
  context_t contexts[Contexts];
  beat_expect_t expected[$];
  int update_queue[$];
  longint idle_cycles;
  longint jobs_total;
  longint beats_total;
  longint updates_total;
  longint voids_total;

  function automatic void fail(string text);
    errors++;
    if (errors <= ErrorLimit) $error("%s: %s", case_name, text);
  endfunction

  function automatic void compare(string field, string where, longint seen, longint want);
    if (seen == want) return;
    if (!field_errors.exists(field)) field_errors[field] = 0;
    field_errors[field]++;
    if (field_errors[field] <= 3)
      fail($sformatf("%s: %s %0d, model %0d", where, field, seen, want));
    else errors++;
  endfunction

  // SAMPLE STREAM
  // The writer stops short of lapping the oldest unread sample of any active context, except
  // that of a job meant to be void
  function automatic longint oldest_unread();
    longint oldest = -1;
    foreach (contexts[ctx]) begin
      if (contexts[ctx].active && contexts[ctx].job != contexts[ctx].void_at) begin
        longint next = contexts[ctx].start + JobSamples * contexts[ctx].job;
        if (oldest < 0 || next < oldest) oldest = next;
      end
    end
    return oldest;
  endfunction

  initial begin
    int i;
    int q;
    forever begin
      @(posedge clk);
      if (rst_n && chan >= 0 && written < write_limit &&
          (oldest_unread() < 0 ||
           written < oldest_unread() + RingDepth - 4 * JobSamples)) begin
        void'(cbd_chan_next(chan, i, q));
        history_i[written%HistoryDepth] = i;
        history_q[written%HistoryDepth] = q;
        s_data  <= {4'd0, q[11:0], 4'd0, i[11:0]};
        s_valid <= 1'b1;
        @(posedge clk);
        while (!s_ready) @(posedge clk);
        written++;
        s_valid <= 1'b0;
        repeat ($urandom_range(sample_gap)) @(posedge clk);
      end
    end
  end

  // OUTPUT CHECKS
  function automatic void check_beat();
    beat_expect_t want;
    string where;

    if (expected.size() == 0) begin
      fail($sformatf("beat for context %0d with none expected", beat.tok.ctx));
      return;
    end
    want  = expected.pop_front();
    where = $sformatf("context %0d job %0d beat %0d", want.tok.ctx, want.job, want.beat);
    compare("is_data", where, longint'(beat.is_data), longint'(want.is_data));
    compare("ctx", where, longint'(beat.tok.ctx), longint'(want.tok.ctx));
    if (beat.is_data != want.is_data) return;
    if (want.is_data) begin
      compare("z I", where, longint'(beat.value.i), want.value_i);
      compare("z Q", where, longint'(beat.value.q), want.value_q);
      beats_total++;
      // The back finds its correction on the MF sample of the last window symbol, which needs
      // at least the fifth decimated sample of the job, so an update can come from then on
      if (want.beat == UpdateBeat && contexts[want.tok.ctx].update_due)
        update_queue.push_back(int'(want.tok.ctx));
      if (want.beat == JobDecimated - 1) contexts[want.tok.ctx].job_open = 1'b0;
    end else begin
      compare("token kind", where, longint'(beat.tok.kind), longint'(want.tok.kind));
      compare("token start", where, longint'(beat.tok.start), longint'(want.tok.start));
      compare("token void", where, longint'(beat.tok.void_job), longint'(want.tok.void_job));
      if (want.tok.kind == TokInit) begin
        compare("token freq", where, longint'(beat.tok.freq), longint'(want.tok.freq));
        compare("token cfg", where, longint'(beat.tok.cfg == want.tok.cfg), 1);
      end
      if (want.tok.kind != TokJob || want.tok.void_job) contexts[want.tok.ctx].job_open = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      check_beat();
      idle_cycles = 0;
    end else begin
      idle_cycles++;
    end
  end

  always @(posedge clk) beat_ready <= ($urandom_range(99) < ready_percent);

  // Frequency updates, each after a random delay that lands anywhere from the fifth data beat of
  // the job to well after its last. The context's next job waits for it.
  initial begin
    forever begin
      @(posedge clk);
      if (update_queue.size() != 0) begin
        automatic int ctx = update_queue.pop_front();
        automatic int delta = random_delta();
        repeat ($urandom_range(900)) @(posedge clk);
        cbd_demod_front_correct(contexts[ctx].model, delta);
        update_valid <= 1'b1;
        update <= '{ctx: CtxW'(ctx), delta: delta};
        @(posedge clk);
        update_valid <= 1'b0;
        contexts[ctx].update_due = 1'b0;
        contexts[ctx].updates++;
        updates_total++;
      end
    end
  end

  // Any word, zero, or a correction within the estimator's range at 4,800 baud
  function automatic int random_delta();
    int unsigned choice = $urandom_range(3);
    int range = 282 * 55924;
    if (choice == 0) return $urandom;
    if (choice == 1) return 0;
    return int'($urandom_range(2 * range)) - range;
  endfunction

  function automatic beat_expect_t new_expect(bit is_data, token_t tok, longint job, int index);
    beat_expect_t item;
    item.is_data = is_data;
    item.tok = tok;
    item.value_i = 0;
    item.value_q = 0;
    item.job = job;
    item.beat = index;
    return item;
  endfunction

  // TOKENS
  task automatic send_token(token_t tok);
    token <= tok;
    token_valid <= 1'b1;
    @(posedge clk);
    while (!token_ready) @(posedge clk);
    token_valid <= 1'b0;
  endtask

  function automatic model_cfg_t model_settings(token_t tok);
    model_cfg_t m;
    m = '{default: 0};
    m.mode = int'(tok.cfg.mode);
    m.rate = int'(tok.cfg.rate);
    m.payload_len = int'(tok.cfg.payload_len);
    m.enable_qpsk = 1;
    m.enable_esn0 = 1;
    return m;
  endfunction

  task automatic open_context(int ctx, longint start, longint jobs, int void_at);
    token_t tok;
    tok = '0;
    tok.kind = TokInit;
    tok.ctx = CtxW'(ctx);
    tok.start = CountW'(start);
    tok.freq = $urandom;
    tok.cfg.mode = mode_e'($urandom_range(2));
    tok.cfg.rate = rate_e'($urandom_range(1));
    tok.cfg.payload_len = PayloadW'($urandom_range(1, 2048));
    tok.cfg.uw = $urandom;
    if (contexts[ctx].model == null) contexts[ctx].model = cbd_demod_new();
    cbd_demod_init(contexts[ctx].model, ctx, start, tok.freq, model_settings(tok));
    contexts[ctx].active = 1'b1;
    contexts[ctx].job_open = 1'b1;
    contexts[ctx].update_due = 1'b0;
    contexts[ctx].start = start;
    contexts[ctx].job = 0;
    contexts[ctx].jobs_left = jobs;
    contexts[ctx].init = tok;
    contexts[ctx].void_at = void_at;
    expected.push_back(new_expect(1'b0, tok, -1, -1));
    send_token(tok);
  endtask

  // A job is issued once its samples are written. The model takes the same samples from the
  // history kept here.
  task automatic send_job(int ctx);
    int iq[2*JobSamples];
    int z[2*JobDecimated];
    token_t tok = contexts[ctx].init;
    longint first = contexts[ctx].start + JobSamples * contexts[ctx].job;
    bit void_job = contexts[ctx].job == contexts[ctx].void_at;

    tok.kind = TokJob;
    tok.start = CountW'(first);
    tok.void_job = 1'b0;
    if (void_job) begin
      tok.void_job = 1'b1;
      expected.push_back(new_expect(1'b0, tok, contexts[ctx].job, -1));
      voids_total++;
      contexts[ctx].jobs_left = 0;
    end else begin
      for (int n = 0; n < JobSamples; n++) begin
        iq[2*n]   = history_i[(first+n)%HistoryDepth];
        iq[2*n+1] = history_q[(first+n)%HistoryDepth];
      end
      void'(cbd_demod_front_job(contexts[ctx].model, iq, z));
      expected.push_back(new_expect(1'b0, tok, contexts[ctx].job, -1));
      for (int m = 0; m < JobDecimated; m++) begin
        beat_expect_t data = new_expect(1'b1, tok, contexts[ctx].job, m);
        data.value_i = z[2*m];
        data.value_q = z[2*m+1];
        expected.push_back(data);
      end
      contexts[ctx].update_due = $urandom_range(3) == 0;
      contexts[ctx].jobs_left--;
    end
    contexts[ctx].job_open = 1'b1;
    contexts[ctx].job++;
    jobs_total++;
    send_token(tok);
  endtask

  // An abort passes the front as a token beat alone
  task automatic send_abort(int ctx);
    token_t tok = contexts[ctx].init;
    tok.kind = TokAbort;
    expected.push_back(new_expect(1'b0, tok, contexts[ctx].job, -1));
    send_token(tok);
  endtask

  // A job is eligible once its samples are written, its last job has left the front, and any
  // update for it has been sent. The void job is held back until its samples are lapped.
  function automatic bit eligible(int ctx);
    longint first = contexts[ctx].start + JobSamples * contexts[ctx].job;
    if (!contexts[ctx].active || contexts[ctx].job_open || contexts[ctx].update_due) return 1'b0;
    if (contexts[ctx].job == contexts[ctx].void_at) return written > first + RingDepth + JobSamples;
    return written >= first + JobSamples;
  endfunction

  task automatic run_contexts(int count, longint jobs, bit with_void);
    int order[Contexts];
    int turn = 0;
    int live = count;
    int void_ctx = -1;

    foreach (order[n]) order[n] = n;
    order.shuffle();
    if (with_void) void_ctx = order[0];
    for (int n = 0; n < count; n++) begin
      longint start = written > 3000 ? written - longint'($urandom_range(3000)) : written;
      open_context(order[n], start, jobs, order[n] == void_ctx ? 3 : -1);
    end

    while (live > 0) begin
      bit sent = 1'b0;
      for (int tries = 0; tries < Contexts && !sent; tries++) begin
        int ctx = (turn + tries) % Contexts;
        if (contexts[ctx].active && contexts[ctx].jobs_left == 0 && !contexts[ctx].job_open &&
            !contexts[ctx].update_due) begin
          if ($urandom_range(1) == 0) begin
            send_abort(ctx);
            turn = ctx + 1;
            sent = 1'b1;
          end
          contexts[ctx].active = 1'b0;
          live--;
        end else if (eligible(ctx)) begin
          send_job(ctx);
          turn = ctx + 1;
          sent = 1'b1;
        end
      end
      if (!sent) @(posedge clk);
      if (idle_cycles > WatchdogCycles && expected.size() != 0) begin
        fail($sformatf(
             "watchdog: no beat for %0d cycles, %0d expected", idle_cycles, expected.size()));
        return;
      end
    end
    while (expected.size() != 0 && idle_cycles <= WatchdogCycles) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d beats never came out", expected.size()));
  endtask

  // CASES
  task automatic start_stream(real sigma);
    chan = cbd_chan_new($sformatf("front_model_%s_%0d", case_name, $urandom), sigma);
    for (int n = 0; n < 4; n++)
      void'(cbd_chan_add_burst(
          chan,
          n % 3,
          (n % 2) != 0 ? 4800 : 2400,
          1000 + 3000 * n,
          0.5,
          0.0,
          real'($urandom_range(
              60000
          )) - 30000.0,
          0.0,
          0.0,
          14.0,
          400,
          0,
          0,
          -1
      ));
    void'(cbd_chan_add_cw(chan, real'($urandom_range(70000)) - 35000.0, 300.0, 0, -1));
    write_limit = 1 << 40;
  endtask

  // Four contexts side by side, then every context once more from a fresh init
  task automatic case_jobs();
    start_stream(150.0);
    while (written < 4000) @(posedge clk);
    run_contexts(4, 40, 1'b0);
    run_contexts(Contexts, 6, 1'b0);
  endtask

  // Full-scale input, which saturates the quantizer and pushes the mixer and decimator to their
  // widest values
  task automatic case_full_scale();
    start_stream(2000.0);
    while (written < 4000) @(posedge clk);
    run_contexts(4, 30, 1'b0);
  endtask

  // A job issued after its samples were overwritten is void and carries no data
  task automatic case_void();
    start_stream(150.0);
    while (written < 4000) @(posedge clk);
    run_contexts(3, 8, 1'b1);
    run_contexts(3, 8, 1'b0);
  endtask

  // RUN
  initial begin
    errors = 0;
    written = 0;
    write_limit = 0;
    idle_cycles = 0;
    jobs_total = 0;
    beats_total = 0;
    updates_total = 0;
    voids_total = 0;
    foreach (contexts[ctx]) begin
      contexts[ctx].active = 1'b0;
      contexts[ctx].model  = null;
    end
    if (!$value$plusargs("case=%s", case_name)) case_name = "jobs";
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("gap=%d", sample_gap));

    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    case (case_name)
      "jobs": case_jobs();
      "full-scale": case_full_scale();
      "void": case_void();
      default: fail("unknown case");
    endcase

    if (beats_total == 0) fail("no decimated sample compared");
    if (case_name == "void" && voids_total == 0) fail("no void job issued");
    foreach (field_errors[field]) begin
      $display("%s: %0d beats differ in %s", case_name, field_errors[field], field);
    end
    $display(
        "%s: %0d jobs, %0d decimated samples, %0d frequency updates, %0d void jobs, %0d errors",
        case_name, jobs_total, beats_total, updates_total, voids_total, errors);
    if (errors == 0) $display("PASS %s", case_name);
    else $display("FAIL %s", case_name);
    $finish;
  end

endmodule
