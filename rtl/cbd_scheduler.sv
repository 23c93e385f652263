// Read pointers, round-robin job issue, overrun abort and live edge of the burst contexts.

module cbd_scheduler #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type token_t = cbd_pkg::token_t
) (
    input logic clk_i,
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
  localparam int unsigned CatchupW = 32;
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
  logic [CountW-1:0] start_q[Contexts];
  logic [OffsetW-1:0] offset_q[Contexts];  // jobs issued since the start sample
  logic [CatchupW-1:0] init_count_q[Contexts];
  logic [CatchupW-1:0] catchup_q[Contexts];

  // POINTER COMPARES

  // The lag is kept modulo 2^LagW. It is exact up to the abort point, which lies below
  // 2^PositionW, and overrun_q holds the abort request from then on.
  logic [Contexts-1:0] samples_ready;  // next job fully written
  logic [Contexts-1:0] overrun_now;

  for (genvar c = 0; c < Contexts; c++) begin : g_pointer
    logic [LagW-1:0] lag;
    logic [LagW-1:0] position;

    assign lag = write_count_i[LagW-1:0] - start_q[c][LagW-1:0];
    assign position = LagW'({offset_q[c], JobShift'(0)});
    assign samples_ready[c] = lag >= position + JobLag;
    assign overrun_now[c] = lag >= position + AbortLag;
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

  function automatic ctx_t lowest_set(logic [Contexts-1:0] bits);
    lowest_set = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (bits[c]) begin
        lowest_set = ctx_t'(c);
      end
    end
  endfunction

  assign grant = |(request & after_last) ? lowest_set(request & after_last) : lowest_set(request);

  // TOKEN OUTPUT

  logic   token_valid_q;
  token_t token_q;
  logic   out_free;
  logic   init_fire;
  logic   issue;
  logic   issue_abort;
  token_t issue_token;
  ctx_t   init_ctx;

  assign out_free = !token_valid_q || token_ready_i;
  assign init_ready_o = out_free;
  assign init_fire = init_valid_i && out_free;
  assign init_ctx = init_token_i.ctx;

  // Init tokens go first, and the context they open is idle, so no job waits on them.
  assign issue = out_free && !init_valid_i && |request;
  assign issue_abort = abort_request[grant];

  // The start sample leaves the register path. It is formed at the output from the context's
  // own start and offset, which hold still while its token is in flight.
  always_comb begin
    issue_token = '0;
    issue_token.kind = issue_abort ? TokAbort : TokJob;
    issue_token.ctx = grant;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
      last_q <= ctx_t'(Contexts - 1);
    end else begin
      if (out_free) begin
        token_valid_q <= init_fire || issue;
      end
      if (issue) begin
        last_q <= grant;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_fire) begin
      token_q <= init_token_i;
    end else if (issue) begin
      token_q <= issue_token;
    end
  end

  ctx_t token_ctx;
  logic [OffsetW-1:0] token_offset;

  assign token_ctx = token_q.ctx;
  assign token_offset = offset_q[token_ctx] - OffsetW'(token_q.kind == TokJob);

  always_comb begin
    token_o = token_q;
    token_o.start = start_q[token_ctx] + CountW'({token_offset, JobShift'(0)});
  end

  assign token_valid_o = token_valid_q;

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
  assign catchup_new = write_count_i[CatchupW-1:0] - init_count_q[retire_ctx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      in_flight_q <= '0;
      job_in_flight_q <= '0;
      finishing_q <= '0;
      overrun_q <= '0;
      live_q <= '0;
      for (int c = 0; c < Contexts; c++) begin
        offset_q[c]  <= '0;
        catchup_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (init_hit[c]) begin
          busy_q[c] <= 1'b1;
          in_flight_q[c] <= 1'b1;
          job_in_flight_q[c] <= 1'b0;
          finishing_q[c] <= 1'b0;
          overrun_q[c] <= 1'b0;
          live_q[c] <= 1'b0;
          offset_q[c] <= '0;
          catchup_q[c] <= '0;
        end else begin
          if (issue_hit[c]) begin
            in_flight_q[c] <= 1'b1;
            job_in_flight_q[c] <= !issue_abort;
            if (issue_abort) begin
              finishing_q[c] <= 1'b1;
              overrun_q[c]   <= 1'b0;
            end else begin
              offset_q[c] <= offset_q[c] + 1'b1;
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
            catchup_q[c] <= catchup_new;
          end
          if (release_hit[c]) begin
            busy_q[c] <= 1'b0;
            live_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Contexts; c++) begin
      if (init_hit[c]) begin
        start_q[c] <= init_token_i.start;
        init_count_q[c] <= write_count_i[CatchupW-1:0];
      end
    end
  end

  // STATUS OUTPUTS

  assign busy_o = busy_q;
  assign in_flight_o = in_flight_q;
  assign live_o = live_q;

  for (genvar c = 0; c < Contexts; c++) begin : g_catchup
    assign catchup_o[c] = catchup_q[c];
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  logic [CountW-1:0] issue_start;

  assign issue_start = start_q[grant] + CountW'({offset_q[grant], JobShift'(0)});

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

  one_token_in_flight_a :
  assert property (issue |-> !in_flight_q[grant])
  else $error("cbd_scheduler: second token for context %0d", grant);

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
  assert property (issue && !issue_abort |-> write_count_i < issue_start + CountW'(AbortLag))
  else
    $error(
        "cbd_scheduler: job at %0d for context %0d issued past the abort point", issue_start, grant
    );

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
`endif

endmodule
