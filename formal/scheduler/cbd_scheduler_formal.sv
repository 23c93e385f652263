// Proof harness for the scheduler with a 256-sample ring.

module cbd_scheduler_formal (
    input logic clk_i,
    input logic rst_ni,

    input logic [cbd_pkg::CountW-1:0] reset_count_i,  // write count at reset, any value
    input logic                       write_step_i,

    input logic                                      init_valid_i,
    input logic                [  cbd_pkg::CtxW-1:0] init_ctx_i,
    input logic                [cbd_pkg::CountW-1:0] init_start_i,
    input cbd_pkg::burst_cfg_t                       init_cfg_i,

    input logic                     retire_i,
    input logic [cbd_pkg::CtxW-1:0] retire_ctx_i,
    input logic                     finishing_i,
    input logic [cbd_pkg::CtxW-1:0] finishing_ctx_i,
    input logic                     release_i,
    input logic [cbd_pkg::CtxW-1:0] release_ctx_i,

    input logic token_ready_i
);

  import cbd_pkg::*;

`ifdef FORMAL_TWO_CONTEXTS
  localparam int unsigned FormalContexts = 2;
`else
  localparam int unsigned FormalContexts = 4;
`endif

  localparam cfg_t FormalCfg = '{
      num_contexts: FormalContexts,
      ring_depth: 256,
      max_payload: 2048,
      num_segments: 4,
      num_untracked: 16,
      enable_qpsk: 1'b1,
      enable_esn0: 1'b1
  };
  localparam int unsigned Contexts = FormalCfg.num_contexts;
  localparam int unsigned IndexW = $clog2(Contexts);
  localparam int unsigned JobShift = $clog2(JobSamples);
  localparam int unsigned PositionW = OffsetW + JobShift + 1;
  localparam logic [CountW-1:0] AbortLag = CountW'(FormalCfg.ring_depth - JobSamples);

  logic   [  CountW-1:0]       write_count_q;
  logic                        init_ready;
  token_t                      init_token;
  logic                        token_valid;
  token_t                      token;
  logic   [Contexts-1:0]       busy;
  logic   [Contexts-1:0]       in_flight;
  logic   [Contexts-1:0]       live;
  logic   [Contexts-1:0][31:0] catchup;

  always_comb begin
    init_token       = '0;
    init_token.kind  = TokInit;
    init_token.ctx   = init_ctx_i;
    init_token.start = init_start_i;
    init_token.cfg   = init_cfg_i;
  end

  cbd_scheduler #(
      .Cfg(FormalCfg)
  ) u_dut (
      .clk_i          (clk_i),
      .free_clk_i     (clk_i),
      .test_en_i      (1'b1),
      .rst_ni         (rst_ni),
      .write_count_i  (write_count_q),
      .init_valid_i   (init_valid_i),
      .init_ready_o   (init_ready),
      .init_token_i   (init_token),
      .retire_i       (retire_i),
      .retire_ctx_i   (retire_ctx_i),
      .finishing_i    (finishing_i),
      .finishing_ctx_i(finishing_ctx_i),
      .release_i      (release_i),
      .release_ctx_i  (release_ctx_i),
      .token_valid_o  (token_valid),
      .token_ready_i  (token_ready_i),
      .token_o        (token),
      .busy_o         (busy),
      .in_flight_o    (in_flight),
      .live_o         (live),
      .catchup_o      (catchup)
  );

  // ENVIRONMENT

  `include "cbd_formal_reset.svh"

  // The ring writes at most one sample per cycle, and the count never wraps. The count starts
  // anywhere, so that the abort point is within reach of a short trace.
  logic [CountW-1:0] last_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_count_q <= reset_count_i;
      last_count_q  <= reset_count_i;
    end else begin
      write_count_q <= write_count_q + CountW'(write_step_i);
      last_count_q  <= write_count_q;
    end
  end

  always_comb begin
    assume (!write_count_q[CountW-1]);
  end

  // Harness view of every context: full start, next job, tokens out and finishes sent
  logic [CountW-1:0] start_q[Contexts];
  logic [CountW-1:0] next_q[Contexts];  // first sample of the next job
  logic [CountW-1:0] job_start_q[Contexts];  // first sample of the job in flight
  logic [Contexts-1:0] created_q;  // token accepted or issued, not retired
  logic [Contexts-1:0] handed_q;  // token left the output, not retired
  logic [Contexts-1:0] finished_q;  // finishing pulse or abort since the init
  logic [Contexts-1:0] passed_q;  // abort point reached since the last token
  logic [CountW-1:0] init_count_q[Contexts];
  logic [1:0] age_q[Contexts];  // cycles since the init, saturating
  logic init_hold_q;
  token_t init_token_q;

  logic init_fire;
  logic issue;
  logic issue_abort;
  logic [IndexW-1:0] grant;
  logic token_fire;
  logic [IndexW-1:0] token_index;
  logic [IndexW-1:0] init_index;
  logic [IndexW-1:0] retire_index;
  logic [IndexW-1:0] finishing_index;
  logic [IndexW-1:0] release_index;

  assign init_fire = init_valid_i && init_ready;
  assign issue = u_dut.issue;
  assign issue_abort = u_dut.issue_abort;
  assign grant = u_dut.grant[IndexW-1:0];
  assign token_fire = token_valid && token_ready_i;
  assign token_index = token.ctx[IndexW-1:0];
  assign init_index = init_ctx_i[IndexW-1:0];
  assign retire_index = retire_ctx_i[IndexW-1:0];
  assign finishing_index = finishing_ctx_i[IndexW-1:0];
  assign release_index = release_ctx_i[IndexW-1:0];

  always_comb begin
    if (rst_ni && !first_q) begin
      // An offered init token stays until taken, names an idle context and has a start sample
      // within reach of the lag arithmetic.
      if (init_hold_q) begin
        assume (init_valid_i && init_token == init_token_q);
      end
      if (init_valid_i) begin
        assume (32'(init_ctx_i) < Contexts);
        assume (!busy[init_index] && !in_flight[init_index]);
        assume (init_start_i <= write_count_q);
        assume (write_count_q - init_start_i < CountW'(2 ** PositionW));
      end

      // Frame sync retires only a token it has received, finishes only busy contexts, and the
      // record unit releases a finished context with no token out.
      if (retire_i) begin
        assume (32'(retire_ctx_i) < Contexts);
        assume (handed_q[retire_index]);
      end
      if (finishing_i) begin
        assume (32'(finishing_ctx_i) < Contexts);
        assume (busy[finishing_index]);
      end
      if (release_i) begin
        assume (32'(release_ctx_i) < Contexts);
        assume (busy[release_index] && finished_q[release_index] && !created_q[release_index]);
      end

      // Frame sync ends every burst before its read offset runs out.
      for (int c = 0; c < Contexts; c++) begin
        assume (!busy[c] || u_dut.offset_q[c] != '1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      created_q   <= '0;
      handed_q    <= '0;
      finished_q  <= '0;
      passed_q    <= '0;
      init_hold_q <= 1'b0;
    end else begin
      init_hold_q  <= init_valid_i && !init_ready;
      init_token_q <= init_token;
      for (int c = 0; c < Contexts; c++) begin
        if (init_fire && init_index == IndexW'(c)) begin
          start_q[c]      <= init_start_i;
          next_q[c]       <= init_start_i;
          init_count_q[c] <= write_count_q;
          created_q[c]    <= 1'b1;
          finished_q[c]   <= 1'b0;
          passed_q[c]     <= 1'b0;
          age_q[c]        <= '0;
        end else begin
          if (age_q[c] != 2'd3) begin
            age_q[c] <= age_q[c] + 1'b1;
          end
          if (issue && grant == IndexW'(c)) begin
            created_q[c] <= 1'b1;
            passed_q[c]  <= 1'b0;
            if (issue_abort) begin
              finished_q[c] <= 1'b1;
            end else begin
              job_start_q[c] <= next_q[c];
              next_q[c]      <= next_q[c] + CountW'(JobSamples);
            end
          end else begin
            if (retire_i && retire_index == IndexW'(c)) begin
              created_q[c] <= 1'b0;
            end
            if (busy[c] && !finished_q[c] && write_count_q >= next_q[c] + AbortLag) begin
              passed_q[c] <= 1'b1;
            end
          end
          if (finishing_i && finishing_index == IndexW'(c)) begin
            finished_q[c] <= 1'b1;
          end
        end
        if (token_fire && token_index == IndexW'(c)) begin
          handed_q[c] <= 1'b1;
        end else if (retire_i && retire_index == IndexW'(c)) begin
          handed_q[c] <= 1'b0;
        end
      end
    end
  end

  // Issue chances passed over while a context requests
  logic [7:0] wait_q[Contexts];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < Contexts; c++) begin
        wait_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (!u_dut.request[c] || (issue && grant == IndexW'(c))) begin
          wait_q[c] <= '0;
        end else if (u_dut.pending_free && !init_valid_i) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
    end
  end

  // PROPERTIES

  // The abort point and the start samples need the pointer invariants, which slow the proof.
`ifdef CHECK_POINTERS
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      // A job goes out only while written and before the abort point, and an abort only once
      // the abort point has been reached.
      if (issue && !issue_abort) begin
        job_written_a : assert (write_count_q >= next_q[grant] + CountW'(JobSamples));
        job_before_abort_point_a : assert (write_count_q < next_q[grant] + AbortLag);
      end
      if (issue && issue_abort) begin
        abort_after_abort_point_a :
        assert (passed_q[grant] || write_count_q >= next_q[grant] + AbortLag);
      end
      if (token_valid && token.kind == TokJob) begin
        token_start_a : assert (token.start == job_start_q[token_index]);
      end
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      // One token in flight per context
      if (issue) begin
        issue_single_a : assert (!created_q[grant]);
      end
      if (token_fire) begin
        token_single_a : assert (!handed_q[token_index]);
      end
    end
  end

  // Progress: a context with a job or an abort due is granted before every other context has
  // been granted once.
  for (genvar c = 0; c < Contexts; c++) begin : g_progress
    always_ff @(posedge clk_i) begin
      if (rst_ni && !first_q) begin
        grant_within_a : assert (wait_q[c] < 8'(Contexts));
      end
    end
  end

  // INVARIANTS

  // These hold in every reachable state and make the properties above inductive. The bounded
  // and reachability runs leave them out, so that a fault shows up at the property it breaks.
`ifdef FORMAL_INDUCTION
  localparam int unsigned LagW = PositionW + 1;

  // The issue stage keeps the high part of the write count and that part less one
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      issue_borrow_high_a : assert (u_dut.issue_borrow_high_q == u_dut.issue_high_q - 1'b1);
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_invariant
    logic [CountW-1:0] distance;
    logic [CountW-1:0] last_distance;
    logic at_pending;
    logic at_output;
    logic [IndexW-1:0] ahead;  // contexts between the last grant and this one

    assign distance = write_count_q - next_q[c];
    assign last_distance = last_count_q - next_q[c];
    assign at_pending = u_dut.pending_valid_q && u_dut.pending_ctx_q == CtxW'(c);
    assign at_output = token_valid && token.ctx == CtxW'(c);
    assign ahead = IndexW'(c) - 1'b1 - u_dut.last_q[IndexW-1:0];

    always_ff @(posedge clk_i) begin
      if (rst_ni && !first_q) begin
        // Tokens: each context's token is in the issue stage, the output register or out
        in_flight_a : assert (u_dut.in_flight_q[c] == created_q[c]);
        in_flight_busy_a : assert (!created_q[c] || busy[c]);
        token_place_a :
        assert (created_q[c] ? 32'(at_pending) + 32'(at_output) + 32'(handed_q[c]) == 1 :
                                !at_pending && !at_output && !handed_q[c]);
        finishing_a : assert (!busy[c] || u_dut.finishing_q[c] == finished_q[c]);
        changed_a : assert (!u_dut.changed_q[c] || (created_q[c] && !handed_q[c]));

`ifdef CHECK_POINTERS
        overrun_passed_a : assert (!u_dut.overrun_q[c] || (passed_q[c] && !finished_q[c]));

        // Pointers: the kept low bits and the offset name the harness's next job
        if (busy[c]) begin
          start_low_a : assert (u_dut.start_q[c] == start_q[c][LagW-1:0]);
          next_a : assert (next_q[c] == start_q[c] + CountW'({u_dut.offset_q[c], JobShift'(0)}));
          written_a : assert (write_count_q >= next_q[c]);
          if (!u_dut.changed_q[c]) begin
            last_written_a : assert (last_count_q >= next_q[c]);
          end
          if (!finished_q[c] && !u_dut.overrun_q[c]) begin
            distance_a :
            assert (distance <= AbortLag ||
                                (age_q[c] <= 2'd1 &&
                                 distance <= CountW'(2 ** PositionW) + CountW'(age_q[c])));
            if (u_dut.changed_q[c] && age_q[c] != 2'd0) begin
              issue_distance_a : assert (distance + CountW'(JobSamples) <= AbortLag);
            end
          end
          if (!u_dut.changed_q[c] && !finished_q[c] && !u_dut.overrun_q[c]) begin
            ready_now_a : assert (u_dut.ready_now_q[c] == (last_distance >= CountW'(JobSamples)));
            ready_step_a :
            assert (u_dut.ready_step_q[c] == (last_distance >= CountW'(JobSamples - 1)));
            abort_now_a : assert (u_dut.abort_now_q[c] == (last_distance >= AbortLag));
            abort_step_a : assert (u_dut.abort_step_q[c] == (last_distance >= AbortLag - 1'b1));
          end
        end

        // The job waiting in the issue stage or at the output
        if (at_pending && !u_dut.pending_abort_q) begin
          pending_next_a : assert (next_q[c] == job_start_q[c] + CountW'(JobSamples));
          pending_offset_a : assert (u_dut.offset_q[c] != '0);
          pending_count_a :
          assert ({u_dut.issue_high_q, u_dut.issue_low_q} >= job_start_q[c] + CountW'(JobSamples) &&
                              {u_dut.issue_high_q, u_dut.issue_low_q} < job_start_q[c] + AbortLag);
        end
        if (at_pending) begin
          pending_kind_a : assert (!u_dut.pending_abort_q || finished_q[c]);
        end
        if (at_output && token.kind == TokJob) begin
          output_next_a : assert (next_q[c] == job_start_q[c] + CountW'(JobSamples));
        end

`endif

        // Round robin: each pass-over moves the last grant closer to a waiting context
        wait_order_a : assert (wait_q[c] == '0 || 32'(wait_q[c]) + 32'(ahead) <= Contexts - 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      count_step_a : assert (write_count_q >= last_count_q && write_count_q - last_count_q <= 1);
      count_lsb_a : assert (!(|busy) || u_dut.count_lsb_q == last_count_q[0]);
      last_range_a : assert (32'(u_dut.last_q) < Contexts);
      pending_range_a : assert (!u_dut.pending_valid_q || 32'(u_dut.pending_ctx_q) < Contexts);
      output_range_a : assert (!token_valid || 32'(token.ctx) < Contexts);
      output_kind_a : assert (!token_valid || token.kind != 2'd3);
    end
  end

`endif

  // REACHABILITY

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      job_c : cover (token_fire && token.kind == TokJob);
      abort_c : cover (token_fire && token.kind == TokAbort);
      abort_edge_c : cover (issue && !issue_abort && write_count_q == next_q[grant] + AbortLag - 1);
      contested_c : cover (issue && $countones(u_dut.request) > 1);
      waited_c : cover (wait_q[0] == 8'(Contexts - 1));
      live_c : cover (|live);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{catchup, start_q[0], init_count_q[0]};

endmodule
