// Read pointers, round-robin job issue, overrun abort and live edge of the burst contexts.

module cbd_scheduler #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type token_t = cbd_pkg::token_t
) (
    input logic clk_i,
    input logic free_clk_i,  // feeds the bank gates
    input logic test_en_i,
    input logic rst_ni,

    input logic [cbd_pkg::CountW-1:0] write_count_i,

    input  logic   init_valid_i,
    output logic   init_ready_o,
    input  token_t init_token_i,

    input logic                     retire_i,
    input logic [cbd_pkg::CtxW-1:0] retire_ctx_i,
    input logic                     finishing_i,
    input logic [cbd_pkg::CtxW-1:0] finishing_ctx_i,
    input logic                     release_i,
    input logic [cbd_pkg::CtxW-1:0] release_ctx_i,

    output logic   token_valid_o,
    input  logic   token_ready_i,
    output token_t token_o,

    output logic [Cfg.num_contexts-1:0]       busy_o,
    output logic [Cfg.num_contexts-1:0]       in_flight_o,
    output logic [Cfg.num_contexts-1:0]       live_o,
    output logic [Cfg.num_contexts-1:0][31:0] catchup_o
);

  import cbd_pkg::*;

  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned JobShift = $clog2(JobSamples);
  localparam int unsigned PositionW = OffsetW + JobShift + 1;  // read position plus one job
  localparam int unsigned LagW = PositionW + 1;  // samples written since the start sample
  localparam int unsigned CatchupW = OffsetW + JobShift;  // catch-up stays below one read span
  localparam logic [LagW-1:0] JobLag = LagW'(JobSamples);
  localparam logic [LagW-1:0] AbortLag = LagW'(Cfg.ring_depth - JobSamples);

  typedef logic [CtxW-1:0] ctx_t;

  // CONTEXT STATE

  logic [Contexts-1:0] busy_q;
  logic [Contexts-1:0] in_flight_q;
  logic [Contexts-1:0] job_in_flight_q;  // the token in flight is a job
  logic [Contexts-1:0] finishing_q;
  logic [Contexts-1:0] overrun_q;  // abort point passed, abort not yet issued
  logic [Contexts-1:0] live_q;
  logic [LagW-1:0] start_q[Contexts];  // start sample, low bits
  logic [OffsetW-1:0] offset_q[Contexts];  // jobs issued since the start sample
  logic [CatchupW-1:0] catchup_q[Contexts];  // write count at the init, catch-up once live

  // POINTER COMPARES

  // The lag is kept modulo 2^LagW. It is exact up to the abort point, which lies below
  // 2^PositionW, and overrun_q holds the abort request from then on.
  //
  // The compares are registered. Each context keeps its result for the write count of the last
  // edge and for one sample more, and the step of the write count picks one, so eligibility and
  // the abort point hold to the cycle. This relies on at most one sample per cycle and on a
  // running clock while a context is busy. A context whose start or offset changed at the last
  // edge has a token in flight, and its stale results are masked where they are still read.
  logic count_lsb_q;
  logic write_step;
  logic [Contexts-1:0] changed_q;  // init or issue at the last edge
  logic [Contexts-1:0] ready_now_q;
  logic [Contexts-1:0] ready_step_q;
  logic [Contexts-1:0] abort_now_q;
  logic [Contexts-1:0] abort_step_q;
  logic [Contexts-1:0] samples_ready;  // next job fully written
  logic [Contexts-1:0] overrun_now;

  assign write_step = write_count_i[0] ^ count_lsb_q;

  for (genvar c = 0; c < Contexts; c++) begin : g_pointer
    logic [LagW-1:0] lag;
    logic [LagW-1:0] position;
    logic [LagW-1:0] distance;  // samples written past the next job's first sample

    assign lag = write_count_i[LagW-1:0] - start_q[c][LagW-1:0];
    assign position = LagW'({offset_q[c], JobShift'(0)});
    assign distance = lag - position;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_now_q[c]  <= 1'b0;
        ready_step_q[c] <= 1'b0;
        abort_now_q[c]  <= 1'b0;
        abort_step_q[c] <= 1'b0;
      end else begin
        ready_now_q[c]  <= distance >= JobLag;
        ready_step_q[c] <= distance >= JobLag - 1'b1;
        abort_now_q[c]  <= distance >= AbortLag;
        abort_step_q[c] <= distance >= AbortLag - 1'b1;
      end
    end

    assign samples_ready[c] = write_step ? ready_step_q[c] : ready_now_q[c];
    assign overrun_now[c]   = !changed_q[c] && (write_step ? abort_step_q[c] : abort_now_q[c]);
  end

  // REQUESTS

  logic [Contexts-1:0] can_issue;
  logic [Contexts-1:0] abort_request;
  logic [Contexts-1:0] job_request;
  logic [Contexts-1:0] request;

  assign can_issue = busy_q & ~in_flight_q & ~finishing_q;
  assign abort_request = can_issue & (overrun_now | overrun_q);
  assign job_request = can_issue & samples_ready & ~overrun_now & ~overrun_q;
  assign request = abort_request | job_request;

  // ROUND ROBIN

  ctx_t last_q;
  ctx_t grant;
  logic [Contexts-1:0] after_last;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      after_last[c] = c > int'(last_q);
    end
  end

  // Less one, with each bit flipped where every lower bit is zero. Written out so that no bit
  // waits on a borrow chain through the bits below it.
  function automatic logic [CountW-LagW-1:0] less_one(logic [CountW-LagW-1:0] value);
    logic [CountW-LagW-1:0] below;
    for (int i = 0; i < CountW - LagW; i++) begin
      below = ((CountW - LagW)'(1) << i) - 1'b1;
      less_one[i] = value[i] ^ ((value & below) == '0);
    end
  endfunction

  function automatic ctx_t lowest_set(logic [Contexts-1:0] bits);
    lowest_set = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (bits[c]) begin
        lowest_set = ctx_t'(c);
      end
    end
  endfunction

  assign grant = |(request & after_last) ? lowest_set(request & after_last) : lowest_set(request);

  // ISSUE STAGE

  // A grant waits one cycle in the issue stage, where the token's start sample is formed, and
  // then moves to the output register. Init tokens go straight to the output register.
  logic pending_valid_q;
  ctx_t pending_ctx_q;
  logic pending_abort_q;
  logic [CountW-LagW-1:0] issue_high_q;  // write count at the grant, high bits
  logic [CountW-LagW-1:0] issue_borrow_high_q;  // the same less one
  logic [LagW-1:0] issue_low_q;
  logic token_valid_q;
  token_t token_q;
  logic out_free;
  logic pending_free;
  logic init_fire;
  logic issue;
  logic issue_abort;
  ctx_t init_ctx;

  assign out_free = !token_valid_q || token_ready_i;
  assign pending_free = !pending_valid_q || out_free;
  assign init_ready_o = out_free && !pending_valid_q;
  assign init_fire = init_valid_i && init_ready_o;
  assign init_ctx = init_token_i.ctx;

  // Init tokens go first, and the context they open is idle, so no job waits on them.
  assign issue = pending_free && !init_valid_i && |request;
  assign issue_abort = abort_request[grant];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_ctx_q <= '0;
      pending_abort_q <= 1'b0;
      issue_high_q <= '0;
      issue_borrow_high_q <= '1;
      issue_low_q <= '0;
      last_q <= ctx_t'(Contexts - 1);
    end else begin
      if (pending_free) begin
        pending_valid_q <= issue;
      end
      if (issue) begin
        pending_ctx_q <= grant;
        pending_abort_q <= issue_abort;
        issue_high_q <= write_count_i[CountW-1:LagW];
        issue_borrow_high_q <= less_one(write_count_i[CountW-1:LagW]);
        issue_low_q <= write_count_i[LagW-1:0];
        last_q <= grant;
      end
    end
  end

  // START SAMPLE

  // A job's first sample lies less than the abort lag behind the write count at the grant. Its
  // low bits are the kept start plus the read position, and its high bits those of the write
  // count, less one where the low bits wrapped. The context's start and offset hold still while
  // its token is in flight. Both high parts are formed at the grant, so the borrow only selects.
  logic [LagW-1:0] pending_first;
  logic pending_borrow;
  token_t pending_token;

  assign pending_first = start_q[pending_ctx_q] +
      LagW'({offset_q[pending_ctx_q] - 1'b1, JobShift'(0)});
  assign pending_borrow = issue_low_q < pending_first;

  always_comb begin
    pending_token = '0;
    pending_token.ctx = pending_ctx_q;
    if (pending_abort_q) begin
      pending_token.kind = TokAbort;
    end else begin
      pending_token.kind  = TokJob;
      pending_token.start = {pending_borrow ? issue_borrow_high_q : issue_high_q, pending_first};
    end
  end

  // TOKEN OUTPUT

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
    end else if (out_free) begin
      token_valid_q <= pending_valid_q || init_fire;
    end
  end

  logic token_write;
  logic token_clk;

  assign token_write = out_free && (pending_valid_q || init_fire);

  cbd_clock_gate u_token_gate (
      .clk_i    (free_clk_i),
      .en_i     (token_write),
      .test_en_i(test_en_i),
      .clk_o    (token_clk)
  );

  always_ff @(posedge token_clk) begin
    if (token_write) begin
      token_q <= pending_valid_q ? pending_token : init_token_i;
    end
  end

  assign token_valid_o = token_valid_q;
  assign token_o = token_q;

  // CONTEXT UPDATES

  logic [Contexts-1:0] init_hit;
  logic [Contexts-1:0] issue_hit;
  logic [Contexts-1:0] retire_hit;
  logic [Contexts-1:0] finishing_hit;
  logic [Contexts-1:0] release_hit;
  logic [Contexts-1:0] live_hit;
  logic [CatchupW-1:0] catchup_new;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      init_hit[c] = init_fire && init_ctx == ctx_t'(c);
      issue_hit[c] = issue && grant == ctx_t'(c);
      retire_hit[c] = retire_i && retire_ctx_i == ctx_t'(c);
      finishing_hit[c] = finishing_i && finishing_ctx_i == ctx_t'(c);
      release_hit[c] = release_i && release_ctx_i == ctx_t'(c);
    end
  end

  // A job that retires with less than one job of unread samples behind it marks the live edge.
  // A retire that arrives after the release leaves the released context alone.
  assign live_hit = retire_hit & busy_q & job_in_flight_q & ~samples_ready & ~live_q;
  assign catchup_new = write_count_i[CatchupW-1:0] - catchup_q[retire_ctx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      in_flight_q <= '0;
      job_in_flight_q <= '0;
      finishing_q <= '0;
      overrun_q <= '0;
      live_q <= '0;
      changed_q <= '0;
      count_lsb_q <= 1'b0;
    end else begin
      changed_q   <= init_hit | issue_hit;
      count_lsb_q <= write_count_i[0];
      for (int c = 0; c < Contexts; c++) begin
        if (init_hit[c]) begin
          busy_q[c] <= 1'b1;
          in_flight_q[c] <= 1'b1;
          job_in_flight_q[c] <= 1'b0;
          finishing_q[c] <= 1'b0;
          overrun_q[c] <= 1'b0;
          live_q[c] <= 1'b0;
        end else begin
          if (issue_hit[c]) begin
            in_flight_q[c] <= 1'b1;
            job_in_flight_q[c] <= !issue_abort;
            if (issue_abort) begin
              finishing_q[c] <= 1'b1;
              overrun_q[c]   <= 1'b0;
            end
          end else if (retire_hit[c]) begin
            in_flight_q[c] <= 1'b0;
          end
          if (finishing_hit[c]) begin
            finishing_q[c] <= 1'b1;
            overrun_q[c]   <= 1'b0;
          end else if (busy_q[c] && !finishing_q[c] && overrun_now[c] && !issue_hit[c]) begin
            overrun_q[c] <= 1'b1;
          end
          if (live_hit[c]) begin
            live_q[c] <= 1'b1;
          end
          if (release_hit[c]) begin
            busy_q[c] <= 1'b0;
            live_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  // CONTEXT BANKS

  // Each context's start, offset and catch-up sit on gates of their own, opened by the init or
  // by the step that changes them.
  logic [Contexts-1:0] start_write;
  logic [Contexts-1:0] offset_write;
  logic [Contexts-1:0] catchup_write;

  for (genvar c = 0; c < Contexts; c++) begin : g_bank
    logic [LagW-1:0] context_start_q;
    logic [OffsetW-1:0] context_offset_q;
    logic [CatchupW-1:0] context_catchup_q;
    logic start_clk;
    logic offset_clk;
    logic catchup_clk;

    assign start_write[c]   = init_hit[c];
    assign offset_write[c]  = init_hit[c] || issue_hit[c];
    assign catchup_write[c] = init_hit[c] || live_hit[c];

    cbd_clock_gate u_start_gate (
        .clk_i    (free_clk_i),
        .en_i     (start_write[c]),
        .test_en_i(test_en_i),
        .clk_o    (start_clk)
    );

    cbd_clock_gate u_offset_gate (
        .clk_i    (free_clk_i),
        .en_i     (offset_write[c]),
        .test_en_i(test_en_i),
        .clk_o    (offset_clk)
    );

    cbd_clock_gate u_catchup_gate (
        .clk_i    (free_clk_i),
        .en_i     (catchup_write[c]),
        .test_en_i(test_en_i),
        .clk_o    (catchup_clk)
    );

    always_ff @(posedge start_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        context_start_q <= '0;
      end else if (start_write[c]) begin
        context_start_q <= init_token_i.start[LagW-1:0];
      end
    end

    always_ff @(posedge offset_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        context_offset_q <= '0;
      end else if (offset_write[c]) begin
        if (init_hit[c]) begin
          context_offset_q <= '0;
        end else if (!issue_abort) begin
          context_offset_q <= context_offset_q + 1'b1;
        end
      end
    end

    always_ff @(posedge catchup_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        context_catchup_q <= '0;
      end else if (catchup_write[c]) begin
        context_catchup_q <= init_hit[c] ? write_count_i[CatchupW-1:0] : catchup_new;
      end
    end

    assign start_q[c]   = context_start_q;
    assign offset_q[c]  = context_offset_q;
    assign catchup_q[c] = context_catchup_q;
  end

  // STATUS OUTPUTS

  assign busy_o = busy_q;
  assign in_flight_o = in_flight_q;
  assign live_o = live_q;

  for (genvar c = 0; c < Contexts; c++) begin : g_catchup
    assign catchup_o[c] = live_q[c] ? 32'(catchup_q[c]) : '0;
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // Full start samples and write counts, kept for the checks only
  logic [CountW-1:0] start_full_q[Contexts];
  logic [CountW-1:0] init_count_full_q[Contexts];
  logic [CountW-1:0] count_q;
  logic [Contexts-1:0] handed_q;  // token left the output and has not retired
  int unsigned wait_q[Contexts];  // issue chances passed over while requesting
  logic [CountW-1:0] issue_start;
  logic [CountW-1:0] issue_abort_point;
  logic [CountW-1:0] token_job_start;
  logic token_fire;

  assign token_fire = token_valid_o && token_ready_i;
  assign issue_start = start_full_q[grant] + CountW'({offset_q[grant], JobShift'(0)});
  assign issue_abort_point = issue_start + CountW'(AbortLag);
  assign token_job_start = start_full_q[token_o.ctx] +
      CountW'({offset_q[token_o.ctx] - 1'b1, JobShift'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      handed_q <= '0;
      for (int c = 0; c < Contexts; c++) begin
        wait_q[c] <= 0;
      end
    end else begin
      count_q <= write_count_i;
      for (int c = 0; c < Contexts; c++) begin
        if (init_hit[c]) begin
          start_full_q[c] <= init_token_i.start;
          init_count_full_q[c] <= write_count_i;
        end
        if (token_fire && token_o.ctx == ctx_t'(c)) begin
          handed_q[c] <= 1'b1;
        end else if (retire_hit[c]) begin
          handed_q[c] <= 1'b0;
        end
        if (!request[c] || issue_hit[c]) begin
          wait_q[c] <= 0;
        end else if (pending_free && !init_valid_i) begin
          wait_q[c] <= wait_q[c] + 1;
        end
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  token_valid_held_a :
  assert property (token_valid_o && !token_ready_i |=> token_valid_o)
  else $error("cbd_scheduler: token valid dropped before ready");

  token_stable_a :
  assert property (token_valid_o && !token_ready_i |=> $stable(token_o))
  else $error("cbd_scheduler: token changed while waiting for ready");

  init_valid_held_a :
  assert property (init_valid_i && !init_ready_o |=> init_valid_i && $stable(init_token_i))
  else $error("cbd_scheduler: init token withdrawn or changed before ready");

  init_kind_a :
  assert property (init_valid_i |-> init_token_i.kind == TokInit)
  else $error("cbd_scheduler: init channel carries a token of kind %0d", init_token_i.kind);

  init_idle_context_a :
  assert property (init_fire |-> !busy_q[init_ctx] && !in_flight_q[init_ctx])
  else
    $error("cbd_scheduler: init of context %0d, which is busy or has a token in flight", init_ctx);

  // The start sample must be written and within reach of the lag arithmetic. One already
  // past the abort point is legal and is aborted at once.
  init_start_in_range_a :
  assert property (init_fire |-> init_token_i.start <= write_count_i &&
                   write_count_i - init_token_i.start < CountW'(2 ** PositionW))
  else
    $error(
        "cbd_scheduler: start sample %0d out of range at write count %0d",
        init_token_i.start,
        write_count_i
    );

  // The registered compares assume one sample per cycle at most while a context is busy
  write_step_a :
  assert property (|busy_q |-> write_count_i - count_q <= CountW'(1))
  else $error("cbd_scheduler: write count moved by %0d in one cycle", write_count_i - count_q);

  one_token_in_flight_a :
  assert property (issue |-> !in_flight_q[grant])
  else $error("cbd_scheduler: second token for context %0d", grant);

  one_token_out_a :
  assert property (token_fire |-> !handed_q[token_o.ctx])
  else $error("cbd_scheduler: context %0d has a token out already", token_o.ctx);

  retire_after_token_a :
  assert property (retire_i |-> handed_q[retire_ctx_i])
  else $error("cbd_scheduler: retire of context %0d before its token left", retire_ctx_i);

  issue_to_open_context_a :
  assert property (issue |-> busy_q[grant] && !finishing_q[grant])
  else $error("cbd_scheduler: token for context %0d, which is idle or finishing", grant);

  job_written_a :
  assert property (issue && !issue_abort |-> write_count_i >= issue_start + CountW'(JobSamples))
  else
    $error(
        "cbd_scheduler: job at %0d for context %0d issued before it was written", issue_start, grant
    );

  job_before_abort_point_a :
  assert property (issue && !issue_abort |-> write_count_i < issue_abort_point)
  else
    $error(
        "cbd_scheduler: job at %0d for context %0d issued past the abort point", issue_start, grant
    );

  abort_after_abort_point_a :
  assert property (issue && issue_abort |-> overrun_q[grant] || write_count_i >= issue_abort_point)
  else $error("cbd_scheduler: abort of context %0d before its abort point", grant);

  token_start_a :
  assert property (token_valid_o && token_o.kind == TokJob |-> token_o.start == token_job_start)
  else
    $error(
        "cbd_scheduler: job of context %0d starts at %0d, not %0d",
        token_o.ctx,
        token_o.start,
        token_job_start
    );

  catchup_range_a :
  assert property (|live_hit |->
      write_count_i - init_count_full_q[retire_ctx_i] < CountW'(2 ** CatchupW))
  else $error("cbd_scheduler: catch-up of context %0d past its field", retire_ctx_i);

  offset_no_wrap_a :
  assert property (issue && !issue_abort |-> offset_q[grant] != '1)
  else $error("cbd_scheduler: read offset of context %0d wraps", grant);

  retire_in_flight_a :
  assert property (retire_i |-> in_flight_q[retire_ctx_i])
  else $error("cbd_scheduler: retire of context %0d with no token in flight", retire_ctx_i);

  finishing_busy_a :
  assert property (finishing_i |-> busy_q[finishing_ctx_i])
  else $error("cbd_scheduler: finishing pulse for idle context %0d", finishing_ctx_i);

  release_busy_a :
  assert property (release_i |-> busy_q[release_ctx_i])
  else $error("cbd_scheduler: release of idle context %0d", release_ctx_i);

  sched_quiet_a :
  assert property (@(posedge free_clk_i)
                   busy_q == '0 && !init_valid_i && !retire_i && !finishing_i && !release_i |->
                   !token_valid_o && !pending_valid_q ##1 busy_q == '0)
  else $error("cbd_scheduler: work with no context busy and no init, retire or finishing pulse");
  // Register banks. Each gate takes its write as enable, so the checks are on the hold, in the
  // runs with the gates forced open.
`ifdef CBD_GATES_OPEN
  token_hold_a :
  assert property (@(posedge free_clk_i) !token_write |=> $stable(token_q))
  else $error("cbd_scheduler: token register changed without a write");

  for (genvar c = 0; c < Contexts; c++) begin : g_bank_check
    start_hold_a :
    assert property (@(posedge free_clk_i) !start_write[c] |=> $stable(start_q[c]))
    else $error("cbd_scheduler: start of context %0d changed without a write", c);

    offset_hold_a :
    assert property (@(posedge free_clk_i) !offset_write[c] |=> $stable(offset_q[c]))
    else $error("cbd_scheduler: offset of context %0d changed without a write", c);

    catchup_hold_a :
    assert property (@(posedge free_clk_i) !catchup_write[c] |=> $stable(catchup_q[c]))
    else $error("cbd_scheduler: catch-up of context %0d changed without a write", c);
  end
`endif

  // Any bank gate open, for the domain check of the top level
  logic bank_open;

  assign bank_open = token_write || |start_write || |offset_write || |catchup_write;

  for (genvar c = 0; c < Contexts; c++) begin : g_grant_bound
    grant_within_a :
    assert property (wait_q[c] < Contexts)
    else $error("cbd_scheduler: context %0d passed over %0d times", c, wait_q[c]);
  end
`endif

endmodule
