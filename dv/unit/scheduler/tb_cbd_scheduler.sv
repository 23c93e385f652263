// Self-checking testbench of the scheduler with the front and the idle control on gated clocks.

module tb_cbd_scheduler;

  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;

  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned Contexts = DefaultCfg.num_contexts;
  localparam int unsigned RingDepth = DefaultCfg.ring_depth;
  localparam longint unsigned AbortLag = RingDepth - JobSamples;
  localparam int unsigned Outputs = JobSamples / 4;
  localparam longint WatchdogCycles = 1500000;
  localparam int unsigned StallLimit = 20000;  // cycles without a token while work is due
  localparam int unsigned MaxErrors = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = !clk;

  // DEVICES UNDER TEST

  logic sched_clk;
  logic front_clk;
  logic front_active;
  logic idle;
  logic init_valid;
  logic init_ready;
  token_t init_token;
  logic retire;
  logic [CtxW-1:0] retire_ctx;
  logic finishing;
  logic [CtxW-1:0] finishing_ctx;
  logic release_pulse;
  logic [CtxW-1:0] release_ctx;
  logic record_pending;
  logic token_valid;
  logic token_ready;
  token_t token;
  logic [Contexts-1:0] busy;
  logic [Contexts-1:0] in_flight;
  logic [Contexts-1:0] live;
  logic [Contexts-1:0][31:0] catchup;
  logic ring_req_valid;
  logic ring_req_ready;
  ring_req_t ring_req;
  logic ring_rsp_valid;
  ring_rsp_t ring_rsp;
  logic beat_valid;
  logic beat_ready;
  front_beat_t beat;
  longint unsigned write_count = 0;

  cbd_idle_ctrl u_idle (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .test_en_i       (1'b0),
      .busy_i          (busy),
      .in_flight_i     (in_flight),
      .init_valid_i    (init_valid),
      .retire_i        (retire),
      .finishing_i     (finishing),
      .job_valid_i     (token_valid),
      .freq_update_i   (1'b0),
      .front_active_i  (front_active),
      .front_valid_i   (beat_valid),
      .lock_i          (1'b0),
      .back_active_i   (1'b0),
      .back_valid_i    (1'b0),
      .sync_active_i   (1'b0),
      .rec_write_i     (1'b0),
      .sync_init_i     (1'b0),
      .finish_valid_i  (1'b0),
      .record_active_i (1'b0),
      .record_pending_i(record_pending),
      .alloc_enable_i  (1'b0),
      .sched_clk_o     (sched_clk),
      .front_clk_o     (front_clk),
      .back_clk_o      (),
      .sync_clk_o      (),
      .record_clk_o    (),
      .alloc_clk_o     (),
      .sched_enable_o  (),
      .front_enable_o  (),
      .back_enable_o   (),
      .sync_enable_o   (),
      .record_enable_o (),
      .idle_o          (idle)
  );

  cbd_scheduler u_scheduler (
      .clk_i          (sched_clk),
      .free_clk_i     (clk),
      .test_en_i      (1'b0),
      .rst_ni         (rst_n),
      .write_count_i  (write_count),
      .init_valid_i   (init_valid),
      .init_ready_o   (init_ready),
      .init_token_i   (init_token),
      .retire_i       (retire),
      .retire_ctx_i   (retire_ctx),
      .finishing_i    (finishing),
      .finishing_ctx_i(finishing_ctx),
      .release_i      (release_pulse),
      .release_ctx_i  (release_ctx),
      .token_valid_o  (token_valid),
      .token_ready_i  (token_ready),
      .token_o        (token),
      .busy_o         (busy),
      .in_flight_o    (in_flight),
      .live_o         (live),
      .catchup_o      (catchup)
  );

  cbd_front u_front (
      .clk_i             (front_clk),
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
      .freq_update_i     (1'b0),
      .freq_update_data_i('0),
      .beat_valid_o      (beat_valid),
      .beat_ready_i      (beat_ready),
      .beat_o            (beat),
      .active_o          (front_active)
  );

  // BOOKKEEPING

  longint cycle = 0;
  int unsigned errors = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("tb_cbd_scheduler: cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "tb_cbd_scheduler: too many errors");
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_cbd_scheduler: watchdog at cycle %0d", cycle);
  end

  // RING MODEL

  int unsigned write_period = 0;  // cycles per sample, 0 holds the write count
  int unsigned write_phase = 0;
  logic ring_stall = 1'b0;
  bit ring_stalls = 1'b1;

  typedef struct {
    longint due;
    ring_rsp_t rsp;
  } pending_rsp_t;

  pending_rsp_t pending_rsp[$];
  bit fetch_lapped[$];  // per job in fetch order: any read lapped
  int unsigned fetch_reads = 0;
  bit fetch_any_lapped = 1'b0;

  assign ring_req_ready = !ring_stall && ring_req.index < write_count;

  always @(posedge clk) begin
    if (write_period != 0) begin
      if (write_phase + 1 >= write_period) begin
        write_count <= write_count + 1;
        write_phase <= 0;
      end else begin
        write_phase <= write_phase + 1;
      end
    end
    ring_stall <= ring_stalls && $urandom_range(4) == 0;

    if (ring_req_valid && ring_req_ready) begin
      pending_rsp_t entry;
      entry.due = cycle + 2;
      entry.rsp.sample = '{i: SampleW'(ring_req.index), q: SampleW'(ring_req.index >> 12)};
      entry.rsp.lapped = ring_req.index + RingDepth < write_count;
      pending_rsp.push_back(entry);
      fetch_any_lapped = fetch_any_lapped || entry.rsp.lapped;
      fetch_reads++;
      if (fetch_reads == JobSamples) begin
        fetch_lapped.push_back(fetch_any_lapped);
        fetch_reads = 0;
        fetch_any_lapped = 1'b0;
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

  // ALLOCATOR MODEL

  typedef struct {
    int ctx;
    longint unsigned start;
    int unsigned jobs;  // jobs frame sync lets the burst run before it ends as OK
  } opening_t;

  opening_t open_queue[$];
  bit allocated[Contexts];
  int unsigned planned_jobs[Contexts];
  longint wake_start = 0;
  longint wake_worst = -1;
  int unsigned wakes = 0;
  bit waking = 1'b0;
  bit was_gated = 1'b0;
  logic init_valid_before = 1'b0;
  bit expect_awake = 1'b0;
  bit expect_idle = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_valid <= 1'b0;
    end else if (!init_valid || init_ready) begin
      if (open_queue.size() != 0) begin
        opening_t next;
        next = open_queue.pop_front();
        init_valid <= 1'b1;
        init_token <= '0;
        init_token.kind <= TokInit;
        init_token.ctx <= CtxW'(next.ctx);
        init_token.start <= next.start;
        init_token.freq <= $urandom;
        planned_jobs[next.ctx] = next.jobs;
      end else begin
        init_valid <= 1'b0;
        init_token <= 'x;
      end
    end
  end

  // BACK, FRAME SYNC AND RECORD MODELS

  typedef struct {
    longint due;
    int ctx;
  } event_t;

  event_t retire_queue[$];
  event_t finishing_queue[$];
  int unsigned jobs_done[Contexts];
  bit finished[Contexts];  // a finish has gone to the record unit since the init
  status_e finish_status[Contexts];
  int finish_queue[$];
  int recording = -1;
  longint record_end = 0;
  bit ready_random = 1'b1;
  bit in_data = 1'b0;
  int data_ctx = 0;
  int unsigned data_count = 0;
  bit expect_data[$];  // per job token out of the front: data beats follow

  int unsigned void_jobs_seen = 0;
  int hold_init_ctx = -1;  // frame sync holds the retire of this context's init
  bit init_held = 1'b0;
  int end_with_retire_ctx = -1;  // finishing pulse in the cycle of the last retire

  // Record statuses in the order the records were sent
  typedef struct {
    int ctx;
    status_e status;
  } record_t;

  record_t records[$];

  function automatic void finish_burst(int ctx, status_e status);
    if (!finished[ctx]) begin
      finished[ctx] = 1'b1;
      finish_status[ctx] = status;
      finish_queue.push_back(ctx);
    end
  endfunction

  function automatic void schedule_retire(int ctx, int unsigned delay);
    retire_queue.push_back('{due: cycle + delay, ctx: ctx});
  endfunction

  function automatic void schedule_finishing(int ctx, int unsigned delay);
    finishing_queue.push_back('{due: cycle + delay, ctx: ctx});
  endfunction

  always @(posedge clk) begin
    beat_ready <= !ready_random || $urandom_range(3) != 0;
  end

  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      int ctx;
      ctx = beat.tok.ctx;
      if (!in_data) begin
        check(!beat.is_data, "data beat where a token beat was due");
        case (beat.tok.kind)
          TokInit: begin
            if (ctx == hold_init_ctx) init_held = 1'b1;
            else schedule_retire(ctx, $urandom_range(40, 3));
          end
          TokAbort: begin
            schedule_finishing(ctx, 0);
            schedule_retire(ctx, 0);
            finish_burst(ctx, StatusOverrun);
          end
          default: begin
            bit lapped;
            check(fetch_lapped.size() != 0, "job token out of the front before its reads");
            lapped = fetch_lapped.size() != 0 ? fetch_lapped.pop_front() : 1'b0;
            check(beat.tok.void_job == lapped, $sformatf(
                  "ctx %0d job at %0d: void_job %0d, lapped reads %0d",
                  ctx,
                  beat.tok.start,
                  beat.tok.void_job,
                  lapped
                  ));
            if (beat.tok.void_job) begin
              void_jobs_seen++;
              schedule_finishing(ctx, 0);
              schedule_retire(ctx, 0);
              finish_burst(ctx, StatusOverrun);
            end else begin
              in_data = 1'b1;
              data_ctx = ctx;
              data_count = 0;
            end
          end
        endcase
      end else begin
        check(
            beat.is_data && beat.tok.ctx == data_ctx && beat.tok.kind == TokJob &&
              !beat.tok.void_job,
            "data beat of the wrong token");
        data_count++;
        if (data_count == Outputs) begin
          int unsigned delay;
          in_data = 1'b0;
          jobs_done[ctx]++;
          delay = $urandom_range(60, 2);
          schedule_retire(ctx, delay);
          // Frame sync ends the burst as OK after its planned jobs, at or before the retire.
          if (jobs_done[ctx] == planned_jobs[ctx]) begin
            schedule_finishing(ctx, ctx == end_with_retire_ctx ? delay : $urandom_range(delay));
            finish_burst(ctx, StatusOk);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    int ctx;
    ctx = -1;
    for (int n = 0; n < retire_queue.size(); n++) begin
      if (retire_queue[n].due <= cycle) begin
        ctx = retire_queue[n].ctx;
        retire_queue.delete(n);
        break;
      end
    end
    retire <= ctx >= 0;
    retire_ctx <= ctx >= 0 ? CtxW'(ctx) : 'x;
    ctx = -1;
    for (int n = 0; n < finishing_queue.size(); n++) begin
      if (finishing_queue[n].due <= cycle) begin
        ctx = finishing_queue[n].ctx;
        finishing_queue.delete(n);
        break;
      end
    end
    finishing <= ctx >= 0;
    finishing_ctx <= ctx >= 0 ? CtxW'(ctx) : 'x;

    release_pulse <= 1'b0;
    release_ctx <= 'x;
    if (recording < 0 && finish_queue.size() != 0) begin
      recording  = finish_queue.pop_front();
      record_end = cycle + $urandom_range(60, 8);
    end else if (recording >= 0 && cycle >= record_end && !in_flight[recording]) begin
      release_pulse <= 1'b1;
      release_ctx   <= CtxW'(recording);
      records.push_back('{ctx: recording, status: finish_status[recording]});
      allocated[recording] = 1'b0;
      recording = -1;
    end
    record_pending <= recording >= 0 || finish_queue.size() != 0;
  end

  // SCHEDULER MODEL

  typedef struct {
    bit busy;
    bit in_flight;
    bit job_in_flight;
    bit finishing;
    bit live;
    longint unsigned start;
    longint unsigned jobs;
    longint unsigned init_count;
    logic [31:0] catchup;
  } model_t;

  model_t model[Contexts];
  int last_grant = Contexts - 1;
  bit expect_valid = 1'b0;
  token_t expect_token;
  bit stage_valid = 1'b0;  // a grant waits in the issue stage
  token_t stage_token;
  longint last_token_cycle = 0;
  int unsigned grants = 0;
  int unsigned contested_grants = 0;
  int unsigned wrapped_grants = 0;
  int unsigned aborts_issued = 0;
  int unsigned live_marks = 0;
  int unsigned gated_cycles = 0;
  bit watch_issue = 1'b0;  // report the write count at the next job of watch_ctx
  int watch_ctx = -1;
  longint unsigned watch_lag = 0;
  bit watch_seen = 1'b0;
  bit end_retire_seen = 1'b0;  // last retire of end_with_retire_ctx came with its finishing
  bit end_retire_ready = 1'b0;  // and the next job's samples were written

  function automatic bit samples_ready(int c);
    return write_count >= model[c].start + JobSamples * (model[c].jobs + 1);
  endfunction

  function automatic bit overrun(int c);
    return write_count >= model[c].start + JobSamples * model[c].jobs + AbortLag;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) model[c] = '{catchup: '0, default: '0};
      last_grant   = Contexts - 1;
      expect_valid = 1'b0;
      stage_valid  = 1'b0;
    end else begin
      bit out_free;
      bit stage_free;
      bit stage_next;
      bit request[Contexts];
      int requests;
      int grant;

      // Outputs against the model state after the previous edge
      for (int c = 0; c < Contexts; c++) begin
        check(
            busy[c] == model[c].busy && in_flight[c] == model[c].in_flight &&
              live[c] == model[c].live,
            $sformatf(
            "ctx %0d busy %0b in flight %0b live %0b, model %0b %0b %0b",
            c,
            busy[c],
            in_flight[c],
            live[c],
            model[c].busy,
            model[c].in_flight,
            model[c].live
            ));
        check(catchup[c] == (model[c].live ? model[c].catchup : '0), $sformatf(
              "ctx %0d catch-up %0d, model %0d live %0b",
              c,
              catchup[c],
              model[c].catchup,
              model[c].live
              ));
      end
      check(token_valid == expect_valid, $sformatf(
            "token valid %0b, model %0b", token_valid, expect_valid));
      if (token_valid && expect_valid) begin
        check(
            token.kind == expect_token.kind && token.ctx == expect_token.ctx &&
              token.start == expect_token.start && (token.kind != TokInit ||
              token == expect_token),
            $sformatf(
            "token kind %0d ctx %0d start %0d, model kind %0d ctx %0d start %0d",
            token.kind,
            token.ctx,
            token.start,
            expect_token.kind,
            expect_token.ctx,
            expect_token.start
            ));
      end

      // Activity that must keep the scheduler clock running in this cycle, and the idle status
      expect_awake = init_valid || retire || finishing;
      expect_idle = !(init_valid || record_pending);
      for (int c = 0; c < Contexts; c++) begin
        expect_awake = expect_awake || model[c].busy;
        expect_idle = expect_idle && !model[c].busy && !model[c].in_flight;
      end
      if (init_valid && !init_valid_before && was_gated) begin
        waking = 1'b1;
        wake_start = cycle;
      end
      init_valid_before = init_valid;

      // Next output register and issue stage. A grant spends one cycle in the issue stage
      // before it reaches the output register, and init tokens wait while a grant is staged.
      out_free = !token_valid || token_ready;
      stage_free = !stage_valid || out_free;
      check(init_ready == (out_free && !stage_valid),
            "init ready differs from a free token register and an empty issue stage");
      requests = 0;
      grant = -1;
      for (int c = 0; c < Contexts; c++) begin
        request[c] = model[c].busy && !model[c].in_flight && !model[c].finishing &&
            (samples_ready(c) || overrun(c));
        if (request[c]) requests++;
      end
      for (int n = 1; n <= Contexts; n++) begin
        int c;
        c = (last_grant + n) % Contexts;
        if (grant < 0 && request[c]) grant = c;
      end

      if (out_free) begin
        if (stage_valid) begin
          expect_valid = 1'b1;
          expect_token = stage_token;
        end else if (init_valid) begin
          int c;
          c = init_token.ctx;
          expect_valid = 1'b1;
          expect_token = init_token;
          check(!model[c].busy && !model[c].in_flight, "init of a busy context");
          model[c] = '{
              busy: 1'b1,
              in_flight: 1'b1,
              start: init_token.start,
              init_count: write_count,
              catchup: '0,
              default: '0
          };
          if (waking) begin
            if (cycle - wake_start > wake_worst) wake_worst = cycle - wake_start;
            wakes++;
            waking = 1'b0;
          end
        end else begin
          expect_valid = 1'b0;
        end
      end

      stage_next = stage_valid && !out_free;
      if (stage_free && !init_valid && grant >= 0) begin
        stage_next = 1'b1;
        stage_token = '0;
        stage_token.ctx = CtxW'(grant);
        grants++;
        if (requests > 1) contested_grants++;
        if (grant <= last_grant) wrapped_grants++;
        last_grant = grant;
        last_token_cycle = cycle;
        model[grant].in_flight = 1'b1;
        if (overrun(grant)) begin
          // An abort token carries no start sample
          stage_token.kind = TokAbort;
          model[grant].finishing = 1'b1;
          model[grant].job_in_flight = 1'b0;
          aborts_issued++;
        end else begin
          stage_token.kind = TokJob;
          stage_token.start = model[grant].start + JobSamples * model[grant].jobs;
          model[grant].job_in_flight = 1'b1;
          model[grant].jobs++;
          if (watch_issue && grant == watch_ctx) begin
            watch_lag   = write_count - stage_token.start;
            watch_seen  = 1'b1;
            watch_issue = 1'b0;
          end
        end
      end
      stage_valid = stage_next;

      // Pulses seen by the scheduler at this edge
      if (retire) begin
        int c;
        c = retire_ctx;
        check(model[c].in_flight, $sformatf("test retires ctx %0d with nothing in flight", c));
        if (c == end_with_retire_ctx && finishing && finishing_ctx == retire_ctx) begin
          end_retire_seen  = 1'b1;
          end_retire_ready = samples_ready(c);
        end
        if (model[c].job_in_flight && !samples_ready(c) && !model[c].live) begin
          model[c].live = 1'b1;
          model[c].catchup = 32'(write_count - model[c].init_count);
          live_marks++;
        end
        model[c].in_flight = 1'b0;
      end
      if (finishing) model[finishing_ctx].finishing = 1'b1;
      if (release_pulse) begin
        model[release_ctx].busy = 1'b0;
        model[release_ctx].live = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (open_queue.size() != 0 || expect_valid || stage_valid) &&
        cycle - last_token_cycle > StallLimit)
    begin
      $fatal(1, "tb_cbd_scheduler: no token for %0d cycles", StallLimit);
    end
  end

  // CLOCK GATING

  // Every handshake must fall on an edge of the clock of each unit it touches. The scheduler
  // clock must run exactly while a context is busy or an init, retire or finishing pulse is
  // offered, and the front clock whenever the front holds or is offered work.
  bit   sched_edge = 1'b0;
  bit   front_edge = 1'b0;
  bit   sched_handshake = 1'b0;
  bit   front_handshake = 1'b0;
  bit   front_expected = 1'b0;
  logic idle_at_edge;

  always @(posedge sched_clk) sched_edge = 1'b1;
  always @(posedge front_clk) front_edge = 1'b1;

  always @(posedge clk) begin
    sched_handshake = (init_valid && init_ready) || (token_valid && token_ready) || retire ||
        finishing || release_pulse;
    front_handshake = (token_valid && token_ready) || (ring_req_valid && ring_req_ready) ||
        ring_rsp_valid || (beat_valid && beat_ready);
    front_expected = token_valid || front_active;
    idle_at_edge = idle;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check(!sched_handshake || sched_edge, "scheduler handshake without a clock edge");
      check(!front_handshake || front_edge, "front handshake without a clock edge");
      check(sched_edge == expect_awake, $sformatf(
            "scheduler clock %0s while the scheduler is %0s",
            sched_edge ? "running" : "gated",
            expect_awake ? "active" : "idle"
            ));
      check(front_edge == front_expected, $sformatf(
            "front clock %0s while the front is %0s",
            front_edge ? "running" : "gated",
            front_expected ? "active" : "idle"
            ));
      check(idle_at_edge == expect_idle, "idle flag disagrees with the model");
      if (!sched_edge) gated_cycles++;
      was_gated = !sched_edge;
    end
    sched_edge = 1'b0;
    front_edge = 1'b0;
    sched_handshake = 1'b0;
    front_handshake = 1'b0;
  end

  // STIMULUS

  task automatic open_context(int ctx, longint unsigned backlog, int unsigned jobs);
    longint unsigned start;
    start = write_count > backlog ? write_count - backlog : 0;
    allocated[ctx] = 1'b1;
    finished[ctx] = 1'b0;
    jobs_done[ctx] = 0;
    open_queue.push_back('{ctx: ctx, start: start, jobs: jobs});
  endtask

  function automatic bit pipeline_quiet();
    bit quiet;
    quiet = open_queue.size() == 0 && !init_valid && finish_queue.size() == 0 && recording < 0;
    for (int c = 0; c < Contexts; c++) quiet = quiet && !allocated[c] && !model[c].busy;
    return quiet;
  endfunction

  task automatic wait_quiet(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!pipeline_quiet()) begin
      @(posedge clk);
      waited++;
      if (waited > limit)
        $fatal(1, "tb_cbd_scheduler: bursts did not end within %0d cycles", limit);
    end
    repeat (20) @(posedge clk);
  endtask

  function automatic status_e last_status(int ctx);
    for (int n = records.size() - 1; n >= 0; n--) begin
      if (records[n].ctx == ctx) return records[n].status;
    end
    return StatusLost;
  endfunction

  task automatic drive_idle_inputs();
    init_valid = 1'b0;
    retire = 1'b0;
    finishing = 1'b0;
    release_pulse = 1'b0;
    record_pending = 1'b0;
    beat_ready = 1'b0;
    ring_rsp_valid = 1'b0;
    ring_rsp = '0;
  endtask

  initial begin
    int unsigned records_before;
    int unsigned voids_before;
    int unsigned opened;

    drive_idle_inputs();
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    write_count = 30000;
    repeat (30) @(posedge clk);
    check(gated_cycles >= 25, "pipeline clock not gated after reset");
    opened = 0;

    // Round-robin and the live edge: five backlogged bursts against a slow input. Each catches
    // up, marks its live edge and ends as OK.
    write_period = 100;
    for (int c = 0; c < 5; c++) begin
      open_context(3 + 5 * c, 100 + 150 * c, 30);
      opened++;
    end
    wait_quiet(600000);
    for (int c = 0; c < 5; c++) begin
      check(last_status(3 + 5 * c) == StatusOk, $sformatf("ctx %0d did not end as OK", 3 + 5 * c));
      $display("tb_cbd_scheduler: ctx %0d catch-up %0d samples", 3 + 5 * c, model[3+5*c].catchup);
    end
    check(live_marks == 5, $sformatf("%0d of 5 bursts reached the live edge", live_marks));

    // A burst that starts less than one job behind the input is live after its first job,
    // not after its init.
    open_context(30, 10, 3);
    opened++;
    while (!init_valid) @(posedge clk);
    while (!model[30].busy || model[30].in_flight) @(posedge clk);
    repeat (20) @(posedge clk);
    check(!live[30], "live edge marked at the retire of an init");
    wait_quiet(100000);
    check(live_marks == 6, "burst opened at the live edge never marked it");
    repeat (300) @(posedge clk);

    // Overrun: four backlogged bursts against an input at 5 cycles per sample, all cut off.
    // The fifth starts past its abort point and is aborted without a job.
    write_period = 5;
    for (int c = 0; c < 4; c++) begin
      open_context(c, 7000 + 200 * c, 1000);
      opened++;
    end
    open_context(4, AbortLag + 100, 1000);
    opened++;
    wait_quiet(400000);
    for (int c = 0; c < 5; c++) begin
      check(last_status(c) == StatusOverrun, $sformatf("ctx %0d did not end with OVERRUN", c));
    end
    check(jobs_done[4] == 0 && model[4].jobs == 0, "ctx 4 ran a job past its abort point");
    repeat (300) @(posedge clk);

    // A burst that starts exactly at its abort point while the input is held is aborted
    // without a job.
    write_period = 0;
    open_context(6, AbortLag, 1000);
    opened++;
    wait_quiet(100000);
    check(last_status(6) == StatusOverrun && jobs_done[6] == 0 && model[6].jobs == 0,
          "ctx 6 ran a job at its abort point");
    repeat (300) @(posedge clk);

    // Lapped fetch: two backlogged bursts keep both job slots of the front full. The victim's
    // init retire is held until the front has just taken a job, so the victim's first job
    // goes out one sample before its abort point and waits a whole job while the input runs
    // at one sample per cycle.
    records_before = records.size();
    voids_before   = void_jobs_seen;
    write_period   = 0;
    repeat (5) @(posedge clk);
    open_context(20, 4000, 1000);
    open_context(21, 4000, 1000);
    hold_init_ctx = 22;
    open_context(22, AbortLag - 1, 1000);
    opened += 3;
    while (!init_held || model[20].jobs < 2 || model[21].jobs < 2) @(posedge clk);
    do @(posedge clk); while (!(token_valid && token_ready && token.kind == TokJob));
    watch_ctx = 22;
    watch_issue = 1'b1;
    hold_init_ctx = -1;
    schedule_retire(22, 0);
    while (!watch_seen) @(posedge clk);
    write_period = 1;
    check(watch_lag == AbortLag - 1, $sformatf(
          "victim job issued %0d samples after its start, expected %0d", watch_lag, AbortLag - 1));
    wait_quiet(400000);
    check(void_jobs_seen > voids_before, "the victim job was not voided");
    check(last_status(22) == StatusOverrun, "victim burst did not end with OVERRUN");
    check(records.size() == records_before + 3, "one record per burst expected");

    // A backlogged burst whose finishing pulse comes with its last retire gets no job after
    // it, although the next job's samples are written.
    write_period = 100;
    end_with_retire_ctx = 9;
    open_context(9, 3000, 4);
    opened++;
    wait_quiet(100000);
    check(end_retire_seen && end_retire_ready,
          "ctx 9 did not end with its finishing pulse on a retire with samples ready");
    check(model[9].jobs == 4 && jobs_done[9] == 4 && last_status(9) == StatusOk, $sformatf(
          "ctx 9 ran %0d jobs with 4 planned", model[9].jobs));
    end_with_retire_ctx = -1;
    repeat (300) @(posedge clk);

    // Random traffic: bursts come and go at changing input rates, with back-pressure.
    for (int round = 0; round < 12; round++) begin
      write_period = $urandom_range(3) == 0 ? $urandom_range(6, 2) : $urandom_range(60, 20);
      for (int n = 0; n < 6; n++) begin
        int c;
        c = $urandom_range(Contexts - 1);
        if (!allocated[c]) begin
          open_context(c, $urandom_range(7000), $urandom_range(12, 1));
          opened++;
        end
      end
      repeat ($urandom_range(6000, 1000)) @(posedge clk);
    end
    write_period = 30;
    wait_quiet(800000);

    $display(
        "tb_cbd_scheduler: %0d grants (%0d contested, %0d wrapped), %0d aborts, %0d void jobs, %0d live marks, %0d records of %0d bursts",
        grants, contested_grants, wrapped_grants, aborts_issued, void_jobs_seen, live_marks,
        records.size(), opened);
    $display(
        "tb_cbd_scheduler: pipeline clock gated %0d of %0d cycles, %0d wake-ups, worst %0d cycles",
        gated_cycles, cycle, wakes, wake_worst);
    check(records.size() == opened, "bursts and records differ in number");
    check(contested_grants >= 50 && wrapped_grants >= 10, "round-robin barely exercised");
    check(aborts_issued >= 3, $sformatf("only %0d aborts", aborts_issued));
    check(wakes >= 3 && wake_worst == 0, $sformatf(
          "%0d wake-ups, worst %0d cycles", wakes, wake_worst));
    check(pending_rsp.size() == 0 && fetch_lapped.size() == 0, "ring reads left over");
    if (errors != 0) $fatal(1, "tb_cbd_scheduler: FAILED with %0d errors", errors);
    $display("tb_cbd_scheduler: PASSED");
    $finish;
  end

endmodule
