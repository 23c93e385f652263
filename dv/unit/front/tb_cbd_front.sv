// Self-checking testbench of the front stage against a reference written from the arithmetic.

module tb_cbd_front;

  timeunit 1ns; timeprecision 1ps;
  localparam int unsigned MaxErrors = 20;  // ahead of the simulator's own limit of 200

  import cbd_pkg::*;
  import cbd_tables_pkg::DECIM;
  import cbd_tables_pkg::SINE_QUARTER;

  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned Contexts = DefaultCfg.num_contexts;
  localparam int unsigned RingDepth = DefaultCfg.ring_depth;
  localparam int unsigned Outputs = JobSamples / 4;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned StallLimit = 8000;  // cycles without an output beat while work is due
  localparam int unsigned RandomJobs = 170;
  localparam int unsigned RandomContexts = 6;
  localparam int unsigned BudgetCycles = 672;  // front cycles per job in the cycle budget
  localparam int unsigned TimedContexts = 4;
  localparam int unsigned TimedJobs = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = !clk;

  // DEVICE UNDER TEST

  logic token_valid;
  logic token_ready;
  token_t token;
  logic ring_req_valid;
  logic ring_req_ready;
  ring_req_t ring_req;
  logic ring_rsp_valid;
  ring_rsp_t ring_rsp;
  logic freq_update;
  freq_update_t freq_update_data;
  logic beat_valid;
  logic beat_ready;
  front_beat_t beat;

  cbd_front u_dut (
      .clk_i             (clk),
      .free_clk_i        (clk),
      .test_en_i         (1'b0),
      .rst_ni            (rst_n),
      .token_valid_i     (token_valid),
      .token_ready_o     (token_ready),
      .token_i           (token),
      .ring_req_valid_o  (ring_req_valid),
      .ring_req_ready_i  (ring_req_ready),
      .ring_req_o        (ring_req),
      .ring_rsp_valid_i  (ring_rsp_valid),
      .ring_rsp_i        (ring_rsp),
      .freq_update_i     (freq_update),
      .freq_update_data_i(freq_update_data),
      .beat_valid_o      (beat_valid),
      .beat_ready_i      (beat_ready),
      .beat_o            (beat),
      .active_o          ()
  );

  // BOOKKEEPING

  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned token_checks = 0;
  int unsigned data_checks = 0;
  int unsigned void_jobs = 0;
  int unsigned aborts = 0;
  int unsigned reinits = 0;
  int unsigned updates = 0;
  int unsigned updates_in_decim = 0;
  int unsigned waits_for_ring = 0;
  longint last_beat_cycle = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("tb_cbd_front: cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "tb_cbd_front: too many failed checks");
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_cbd_front: watchdog at cycle %0d", cycle);
    end
  end

  // SAMPLE STREAM

  longint unsigned sample_seed;

  function automatic sample_t sample_at(longint unsigned index);
    longint unsigned h;
    sample_t s;
    h = (index + 1) * 64'h9E37_79B9_7F4A_7C15 ^ sample_seed;
    h = (h ^ (h >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    h = (h ^ (h >> 27)) * 64'h94D0_49BB_1331_11EB;
    h = h ^ (h >> 31);
    unique case (h[63:62])
      2'd0, 2'd1: begin
        s.i = h[11:0];
        s.q = h[23:12];
      end
      2'd2: begin
        s.i = h[0] ? -12'sd2048 : 12'sd2047;
        s.q = h[1] ? -12'sd2048 : 12'sd2047;
      end
      default: begin
        s.i = SampleW'(signed'(h[7:0]));
        s.q = SampleW'(signed'(h[15:8]));
      end
    endcase
    return s;
  endfunction

  // REFERENCE

  // Each context keeps every mixed sample since its init, so the decimator sum is taken
  // straight from the formula with y before the start sample as zero.
  typedef struct {
    longint unsigned phase;
    longint unsigned word;
    longint y_i[$];
    longint y_q[$];
    int unsigned jobs;
  } context_ref_t;

  context_ref_t reference[Contexts];

  function automatic longint rnd(longint x, int n);
    return (x + (64'sd1 <<< (n - 1))) >>> n;
  endfunction

  function automatic longint sat(longint x, int w);
    longint high;
    high = (64'sd1 <<< (w - 1)) - 1;
    if (x > high) return high;
    if (x < -high - 1) return -high - 1;
    return x;
  endfunction

  function automatic longint sinq(int p);
    int quadrant;
    int index;
    quadrant = (p >> 8) & 3;
    index = p & 255;
    case (quadrant)
      0: return SINE_QUARTER[index];
      1: return SINE_QUARTER[255-index];
      2: return -SINE_QUARTER[index];
      default: return -SINE_QUARTER[255-index];
    endcase
  endfunction

  function automatic longint cosq(int p);
    return sinq((p + 256) & 1023);
  endfunction

  function automatic void reference_init(int ctx, longint unsigned word);
    reference[ctx].phase = 0;
    reference[ctx].word  = word;
    reference[ctx].y_i.delete();
    reference[ctx].y_q.delete();
    reference[ctx].jobs = 0;
  endfunction

  function automatic void reference_job(int ctx, longint unsigned start, ref iq_t z[Outputs]);
    int base;
    base = reference[ctx].y_i.size();
    for (int k = 0; k < JobSamples; k++) begin
      sample_t x;
      int p;
      longint c;
      longint s;
      x = sample_at(start + k);
      p = int'(reference[ctx].phase >> 22);
      c = cosq(p);
      s = sinq(p);
      reference[ctx].y_i.push_back(rnd(x.i * c + x.q * s, 13));
      reference[ctx].y_q.push_back(rnd(x.q * c - x.i * s, 13));
      reference[ctx].phase = (reference[ctx].phase + reference[ctx].word) & 64'hFFFF_FFFF;
    end
    for (int j = 0; j < Outputs; j++) begin
      int m;
      longint acc_i;
      longint acc_q;
      m = base / 4 + j;
      acc_i = 0;
      acc_q = 0;
      for (int i = 0; i < 32; i++) begin
        int n;
        n = 4 * m + 3 - i;
        if (n >= 0) begin
          acc_i += DECIM[i] * reference[ctx].y_i[n];
          acc_q += DECIM[i] * reference[ctx].y_q[n];
        end
      end
      z[j].i = MfW'(sat(rnd(acc_i, 15), 16));
      z[j].q = MfW'(sat(rnd(acc_q, 15), 16));
    end
    reference[ctx].jobs++;
  endfunction

  // RING MODEL

  longint unsigned write_count = 20000;
  int unsigned write_rate = 50;  // samples per 1000 cycles
  bit ring_stalls = 1'b1;
  int unsigned ring_latency_max = 3;
  logic ring_stall = 1'b0;
  logic ring_hold = 1'b0;
  bit lap_last_read = 1'b0;  // jump the write count just before the next job's last read

  typedef struct {
    longint due;
    ring_rsp_t rsp;
  } pending_rsp_t;

  typedef struct {
    longint unsigned start;
    bit void_expected;
  } fetch_t;

  pending_rsp_t pending_rsp[$];
  fetch_t fetch_queue[$];
  bit fetch_lapped[$];
  int unsigned fetch_reads = 0;
  bit fetch_any_lapped = 1'b0;
  longint last_due = 0;

  assign ring_req_ready = rst_n && !ring_stall && !ring_hold && ring_req.index < write_count;

  always @(posedge clk) begin
    if ($urandom_range(999) < write_rate) begin
      write_count <= write_count + 1;
    end
    ring_stall <= ring_stalls && $urandom_range(3) == 0;
    ring_hold  <= 1'b0;

    if (ring_req_valid && !ring_req_ready && ring_req.index >= write_count) begin
      waits_for_ring++;
    end

    if (ring_req_valid && ring_req_ready) begin
      pending_rsp_t entry;
      longint due;
      check(fetch_queue.size() != 0, "ring read with no job token sent");
      if (fetch_queue.size() != 0) begin
        check(ring_req.index == fetch_queue[0].start + fetch_reads, $sformatf(
              "ring read of %0d, expected %0d", ring_req.index, fetch_queue[0].start + fetch_reads
              ));
      end
      due = cycle + $urandom_range(ring_latency_max, 1);
      if (due < last_due) due = last_due;
      last_due = due;
      entry.due = due;
      entry.rsp.sample = sample_at(ring_req.index);
      entry.rsp.lapped = ring_req.index + RingDepth < write_count;
      pending_rsp.push_back(entry);
      fetch_any_lapped = fetch_any_lapped || entry.rsp.lapped;
      fetch_reads++;
      if (fetch_reads == JobSamples) begin
        fetch_lapped.push_back(fetch_any_lapped);
        fetch_queue.delete(0);
        fetch_reads = 0;
        fetch_any_lapped = 1'b0;
      end
      if (lap_last_read && fetch_reads == JobSamples - 1) begin
        ring_hold   <= 1'b1;
        write_count <= write_count + 100;
        lap_last_read = 1'b0;
      end
    end

    if (pending_rsp.size() != 0 && pending_rsp[0].due <= cycle) begin
      ring_rsp_valid <= 1'b1;
      ring_rsp <= pending_rsp.pop_front().rsp;
    end else begin
      ring_rsp_valid <= 1'b0;
      ring_rsp <= '0;
    end
  end

  // TOKEN DRIVER

  typedef struct {
    token_t tok;
    bit void_expected;
  } sent_t;

  sent_t send_queue[$];
  sent_t sent[$];
  bit outstanding[Contexts];

  always @(posedge clk) begin
    if (!rst_n) begin
      token_valid <= 1'b0;
    end else if (!token_valid || token_ready) begin
      if (send_queue.size() != 0) begin
        sent_t next;
        next = send_queue.pop_front();
        token_valid <= 1'b1;
        token <= next.tok;
        sent.push_back(next);
        if (next.tok.kind == TokJob) begin
          fetch_queue.push_back('{start: next.tok.start, void_expected: next.void_expected});
        end
      end else begin
        token_valid <= 1'b0;
        token <= 'x;
      end
    end
  end

  // FREQUENCY UPDATES

  typedef struct {
    longint due;
    int ctx;
    logic [PhaseW-1:0] delta;
  } update_t;

  update_t update_queue[$];
  bit update_pending[Contexts];
  bit in_decim[Contexts];  // a job's data is leaving, so its mixing is over
  int unsigned update_rate = 40;  // percent of jobs followed by an update

  always @(posedge clk) begin
    freq_update <= 1'b0;
    freq_update_data <= 'x;
    for (int n = 0; n < update_queue.size(); n++) begin
      if (update_queue[n].due <= cycle) begin
        update_t u;
        u = update_queue[n];
        update_queue.delete(n);
        freq_update <= 1'b1;
        freq_update_data.ctx <= CtxW'(u.ctx);
        freq_update_data.delta <= u.delta;
        reference[u.ctx].word = (reference[u.ctx].word + u.delta) & 64'hFFFF_FFFF;
        update_pending[u.ctx] = 1'b0;
        updates++;
        if (in_decim[u.ctx]) updates_in_decim++;
        break;
      end
    end
  end

  function automatic logic [PhaseW-1:0] random_word();
    unique case ($urandom_range(
        3
    ))
      0: return PhaseW'($urandom_range(2000));
      1: return -PhaseW'($urandom_range(2000));
      default: return $urandom;
    endcase
  endfunction

  // OUTPUT MONITOR

  logic ready_random = 1'b1;
  sent_t current;
  bit in_job = 1'b0;
  int unsigned data_index = 0;
  iq_t expected[Outputs];
  longint job_beat_cycles[$];

  always @(posedge clk) begin
    beat_ready <= !ready_random || $urandom_range(2) != 0;
  end

  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      last_beat_cycle = cycle;
      if (!in_job) begin
        check(!beat.is_data, "data beat where a token beat was due");
        check(sent.size() != 0, "token beat with no token sent");
        if (!beat.is_data && sent.size() != 0) begin
          int ctx;
          bit lapped;
          current = sent.pop_front();
          ctx = current.tok.ctx;
          token_checks++;
          check(
              beat.tok.kind == current.tok.kind && beat.tok.ctx == current.tok.ctx &&
                beat.tok.start == current.tok.start && beat.tok.cfg == current.tok.cfg,
              $sformatf(
              "token beat kind %0d ctx %0d start %0d, expected kind %0d ctx %0d start %0d",
              beat.tok.kind,
              beat.tok.ctx,
              beat.tok.start,
              current.tok.kind,
              current.tok.ctx,
              current.tok.start
              ));
          case (current.tok.kind)
            TokInit: begin
              check(beat.tok.freq == current.tok.freq && !beat.tok.void_job, "init beat fields");
              if (reference[ctx].jobs != 0) reinits++;
              reference_init(ctx, current.tok.freq);
              outstanding[ctx] = 1'b0;
            end
            TokAbort: begin
              check(!beat.tok.void_job, "abort beat marked void");
              aborts++;
              outstanding[ctx] = 1'b0;
            end
            default: begin
              lapped = fetch_lapped.size() != 0 ? fetch_lapped.pop_front() : 1'b0;
              check(lapped == current.void_expected, $sformatf(
                    "job at %0d: ring lapped %0d, test expected %0d",
                    current.tok.start,
                    lapped,
                    current.void_expected
                    ));
              check(beat.tok.void_job == lapped, $sformatf(
                    "job at %0d: void_job %0d with lapped reads %0d",
                    current.tok.start,
                    beat.tok.void_job,
                    lapped
                    ));
              if (lapped) begin
                void_jobs++;
                outstanding[ctx] = 1'b0;
              end else begin
                reference_job(ctx, current.tok.start, expected);
                job_beat_cycles.push_back(cycle);
                in_job = 1'b1;
                data_index = 0;
              end
            end
          endcase
        end
      end else begin
        int ctx;
        ctx = current.tok.ctx;
        check(beat.is_data, "token beat inside a job's data");
        check(
            beat.tok.kind == TokJob && beat.tok.ctx == current.tok.ctx &&
              beat.tok.start == current.tok.start && !beat.tok.void_job,
            "data beat carries the wrong token");
        check(beat.value === expected[data_index], $sformatf(
              "ctx %0d job at %0d z[%0d] = (%0d, %0d), expected (%0d, %0d)",
              ctx,
              current.tok.start,
              data_index,
              beat.value.i,
              beat.value.q,
              expected[data_index].i,
              expected[data_index].q
              ));
        data_checks++;
        if (data_index == 0) begin
          in_decim[ctx] = 1'b1;
          if ($urandom_range(99) < update_rate) begin
            update_t u;
            u.due   = cycle + $urandom_range(900);
            u.ctx   = ctx;
            u.delta = random_word();
            update_queue.push_back(u);
            update_pending[ctx] = 1'b1;
          end
        end
        data_index++;
        if (data_index == Outputs) begin
          in_job = 1'b0;
          in_decim[ctx] = 1'b0;
          outstanding[ctx] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (sent.size() != 0 || send_queue.size() != 0) &&
        cycle - last_beat_cycle > StallLimit) begin
      $fatal(1, "tb_cbd_front: no output beat for %0d cycles", StallLimit);
    end
  end

  // STIMULUS

  longint unsigned next_start[Contexts];
  bit opened[Contexts];

  task automatic send(token_kind_e kind, int ctx, longint unsigned start, logic [PhaseW-1:0] freq,
                      bit void_expected);
    sent_t s;
    s.tok = '0;
    s.tok.kind = kind;
    s.tok.ctx = CtxW'(ctx);
    s.tok.start = start;
    s.tok.freq = freq;
    if (kind == TokInit) begin
      s.tok.cfg = '{default: '0, uw: $urandom, payload_len: PayloadW'($urandom)};
    end
    s.void_expected  = void_expected;
    outstanding[ctx] = 1'b1;
    send_queue.push_back(s);
  endtask

  task automatic open_context(int ctx, longint unsigned backlog);
    longint unsigned start;
    start = write_count > backlog ? write_count - backlog : 0;
    send(TokInit, ctx, start, random_word(), 1'b0);
    next_start[ctx] = start;
    opened[ctx] = 1'b1;
  endtask

  task automatic send_job(int ctx);
    send(TokJob, ctx, next_start[ctx], '0, 1'b0);
    next_start[ctx] += JobSamples;
  endtask

  // A job that starts further back than the ring holds reads at least one lapped sample.
  task automatic send_void_job(int ctx);
    send(TokJob, ctx, write_count - RingDepth - 1 - $urandom_range(150), '0, 1'b1);
  endtask

  function automatic bit context_free(int ctx);
    return !outstanding[ctx] && !update_pending[ctx];
  endfunction

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (send_queue.size() != 0 || sent.size() != 0 || in_job || update_queue.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 50000) $fatal(1, "tb_cbd_front: outputs never drained");
    end
    repeat (5) @(posedge clk);
  endtask

  initial begin
    int unsigned jobs;

    if (!$value$plusargs("sample_seed=%d", sample_seed)) sample_seed = 64'h1234_5678;
    sample_seed ^= longint'($urandom) << 32 | longint'($urandom);
    token_valid = 1'b0;
    freq_update = 1'b0;
    beat_ready = 1'b0;
    ring_rsp_valid = 1'b0;
    ring_rsp = '0;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Directed start: one context, one job, a frequency update between jobs, then a job
    // whose samples are still to be written.
    @(posedge clk);
    update_rate  = 0;
    ready_random = 1'b0;
    open_context(0, 300);
    send_job(0);
    wait_idle();
    update_queue.push_back('{due: cycle, ctx: 0, delta: 32'h0123_4567});
    update_pending[0] = 1'b1;
    wait_idle();
    send_job(0);
    wait_idle();
    open_context(1, 100);
    send_job(1);
    wait_idle();
    next_start[0] = write_count + 30;
    send_job(0);
    wait_idle();

    // Void jobs with only the first and only the last read lapped, with the write count held,
    // then a job that must continue from the state before them.
    write_rate = 0;
    send(TokJob, 0, write_count - RingDepth - 1, '0, 1'b1);
    wait_idle();
    lap_last_read = 1'b1;
    send(TokJob, 0, write_count - RingDepth + 10, '0, 1'b1);
    wait_idle();
    check(!lap_last_read, "last-read lap case did not run");
    write_rate = 50;
    send_job(0);
    wait_idle();

    // Random traffic over several contexts with back-pressure and ring stalls.
    update_rate = 40;
    ready_random = 1'b1;
    jobs = 0;
    while (jobs < RandomJobs) begin
      int ctx;
      int unsigned action;
      @(posedge clk);
      if (send_queue.size() != 0) continue;
      ctx = $urandom_range(RandomContexts - 1);
      if (!context_free(ctx)) continue;
      action = $urandom_range(99);
      if (!opened[ctx] || action < 6 || next_start[ctx] + 6000 < write_count) begin
        open_context(ctx, $urandom_range(2500));
      end else if (action < 10) begin
        send_void_job(ctx);
        jobs++;
      end else if (action < 13) begin
        send(TokAbort, ctx, next_start[ctx], '0, 1'b0);
      end else begin
        send_job(ctx);
        jobs++;
      end
    end
    wait_idle();

    // Throughput: backlogged contexts, ready sink and ring, no updates.
    update_rate = 0;
    ready_random = 1'b0;
    ring_stalls = 1'b0;
    ring_latency_max = 2;
    for (int ctx = 0; ctx < TimedContexts; ctx++) begin
      open_context(8 + ctx, 5000);
    end
    wait_idle();
    job_beat_cycles.delete();
    jobs = 0;
    while (jobs < TimedContexts * TimedJobs) begin
      @(posedge clk);
      if (send_queue.size() != 0) continue;
      for (int ctx = 8; ctx < 8 + TimedContexts; ctx++) begin
        if (context_free(ctx) && send_queue.size() == 0) begin
          send_job(ctx);
          jobs++;
        end
      end
    end
    wait_idle();

    begin
      longint worst;
      longint total;
      int unsigned intervals;
      worst = 0;
      total = 0;
      intervals = 0;
      // The first few jobs fill the pipeline and are left out.
      for (int n = TimedContexts; n < job_beat_cycles.size(); n++) begin
        longint interval;
        interval = job_beat_cycles[n] - job_beat_cycles[n-1];
        total += interval;
        intervals++;
        if (interval > worst) worst = interval;
      end
      check(intervals >= TimedJobs, "throughput run measured too few jobs");
      check(worst <= BudgetCycles, $sformatf(
            "job interval of %0d cycles exceeds the %0d-cycle budget", worst, BudgetCycles));
      $display("tb_cbd_front: cycles per job %0d worst, %0.1f mean over %0d jobs", worst,
               real'(total) / real'(intervals), intervals);
    end

    check(data_checks >= 2000, $sformatf("only %0d data beats checked", data_checks));
    check(void_jobs >= 4, $sformatf("only %0d void jobs", void_jobs));
    check(aborts >= 2, $sformatf("only %0d aborts", aborts));
    check(reinits >= 4, $sformatf("only %0d inits of contexts with history", reinits));
    check(updates >= 20, $sformatf("only %0d frequency updates", updates));
    check(updates_in_decim >= 5, $sformatf("only %0d updates during decimation", updates_in_decim));
    check(waits_for_ring >= 1, "no job waited for unwritten samples");
    check(fetch_queue.size() == 0 && fetch_lapped.size() == 0 && pending_rsp.size() == 0,
          "ring reads left over");

    $display(
        "tb_cbd_front: %0d token beats, %0d data beats, %0d void, %0d aborts, %0d re-inits, %0d updates (%0d during decimation), %0d cycles, %0d errors",
        token_checks, data_checks, void_jobs, aborts, reinits, updates, updates_in_decim, cycle,
        errors);
    if (errors != 0) begin
      $fatal(1, "tb_cbd_front: FAILED with %0d errors", errors);
    end
    $display("tb_cbd_front: PASSED");
    $finish;
  end

endmodule
