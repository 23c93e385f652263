// Front stage: job fetch from the sample ring, the mixing lane and the beat stream to the back.

module cbd_front #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type token_t = cbd_pkg::token_t,
    parameter type ring_req_t = cbd_pkg::ring_req_t,
    parameter type ring_rsp_t = cbd_pkg::ring_rsp_t,
    parameter type front_beat_t = cbd_pkg::front_beat_t,
    parameter type freq_update_t = cbd_pkg::freq_update_t
) (
    input logic clk_i,
    input logic free_clk_i,   // feeds the bank gates
    input logic test_en_i,
    input logic rst_ni,

    input  logic   token_valid_i,
    output logic   token_ready_o,
    input  token_t token_i,

    output logic      ring_req_valid_o,
    input  logic      ring_req_ready_i,
    output ring_req_t ring_req_o,
    input  logic      ring_rsp_valid_i,
    input  ring_rsp_t ring_rsp_i,

    input logic         freq_update_i,
    input freq_update_t freq_update_data_i,

    output logic        beat_valid_o,
    input  logic        beat_ready_i,
    output front_beat_t beat_o,

    output logic active_o
);

  import cbd_pkg::*;

  localparam int unsigned JobShift = $clog2(JobSamples);
  localparam int unsigned Slots = 2;  // one job mixing, the next one fetched
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);

  typedef logic [SlotW-1:0] slot_t;

  // TOKEN SLOTS

  // Tokens take slots in order. The fetch, the lane and the output walk the slots in the same
  // order, and a slot is free again once its last beat has left.
  logic [Slots-1:0] slot_used_q;
  logic [Slots-1:0] slot_fetched_q;
  logic [Slots-1:0] slot_lapped_q;
  logic [Slots-1:0] slot_laned_q;
  token_t slot_token_q[Slots];
  slot_t accept_ptr_q;
  slot_t fetch_ptr_q;
  slot_t lane_ptr_q;
  slot_t out_ptr_q;

  logic token_fire;
  logic fetch_done;
  logic lane_done;
  logic out_done;

  assign token_ready_o = !slot_used_q[accept_ptr_q];
  assign token_fire = token_valid_i && token_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q <= '0;
      slot_fetched_q <= '0;
      slot_lapped_q <= '0;
      slot_laned_q <= '0;
      accept_ptr_q <= '0;
      fetch_ptr_q <= '0;
      lane_ptr_q <= '0;
      out_ptr_q <= '0;
    end else begin
      if (token_fire) begin
        slot_used_q[accept_ptr_q] <= 1'b1;
        slot_fetched_q[accept_ptr_q] <= 1'b0;
        slot_lapped_q[accept_ptr_q] <= 1'b0;
        slot_laned_q[accept_ptr_q] <= 1'b0;
        accept_ptr_q <= accept_ptr_q + 1'b1;
      end
      if (ring_rsp_valid_i && ring_rsp_i.lapped) begin
        slot_lapped_q[fetch_ptr_q] <= 1'b1;
      end
      if (fetch_done) begin
        slot_fetched_q[fetch_ptr_q] <= 1'b1;
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      if (lane_done) begin
        slot_laned_q[lane_ptr_q] <= 1'b1;
        lane_ptr_q <= lane_ptr_q + 1'b1;
      end
      if (out_done) begin
        slot_used_q[out_ptr_q] <= 1'b0;
        out_ptr_q <= out_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_fire) begin
      slot_token_q[accept_ptr_q] <= token_i;
    end
  end

  // RING FETCH

  // A job's reads go out back to back. The next slot's reads wait for the last response, so
  // every response belongs to the fetch slot.
  logic fetch_active;
  logic fetch_job;
  logic [JobShift:0] request_count_q;
  logic [JobShift:0] response_count_q;
  logic fetch_last_response;

  assign fetch_active = slot_used_q[fetch_ptr_q] && !slot_fetched_q[fetch_ptr_q];
  assign fetch_job = slot_token_q[fetch_ptr_q].kind == TokJob;
  assign fetch_last_response = ring_rsp_valid_i && response_count_q == (JobShift + 1)'(JobSamples - 1);
  assign fetch_done = fetch_active && (!fetch_job || fetch_last_response);

  // The read index is the start plus the request count. Only its low bits are summed in the
  // request cycle, and the part above them takes the start's next value on a carry. That value
  // is formed over two cycles, low half and then high half, after each change of the fetch slot,
  // and a read that needs it waits until it has settled.
  localparam int unsigned UpperW = CountW - JobShift;
  localparam int unsigned UpperLowW = UpperW / 2;
  localparam int unsigned UpperHighW = UpperW - UpperLowW;

  logic [CountW-1:0] fetch_start;
  logic [JobShift:0] low_sum;  // with the carry on top
  logic [UpperLowW:0] next_low_q;  // with the carry on top
  logic [UpperW-1:UpperLowW] next_high_q;
  logic [UpperW-1:0] fetch_next;
  logic [1:0] settle_q;  // cycles since the fetch slot changed, up to 2
  logic next_ready;

  assign fetch_start = slot_token_q[fetch_ptr_q].start;
  assign low_sum = {1'b0, fetch_start[JobShift-1:0]} + {1'b0, request_count_q[JobShift-1:0]};
  assign next_ready = settle_q == 2'd2;

  always_ff @(posedge clk_i) begin
    next_low_q  <= {1'b0, fetch_start[JobShift+:UpperLowW]} + 1'b1;
    next_high_q <= fetch_start[CountW-1:JobShift+UpperLowW] + UpperHighW'(next_low_q[UpperLowW]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (fetch_done || (token_fire && accept_ptr_q == fetch_ptr_q)) begin
      settle_q <= '0;
    end else if (!next_ready) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign ring_req_valid_o = fetch_active && fetch_job && !request_count_q[JobShift] &&
      (!low_sum[JobShift] || next_ready);

  assign fetch_next = {next_high_q, next_low_q[UpperLowW-1:0]};

  always_comb begin
    ring_req_o = '0;
    ring_req_o.index = {
      low_sum[JobShift] ? fetch_next : fetch_start[CountW-1:JobShift], low_sum[JobShift-1:0]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_count_q  <= '0;
      response_count_q <= '0;
    end else begin
      if (fetch_done) begin
        request_count_q  <= '0;
        response_count_q <= '0;
      end else begin
        if (ring_req_valid_o && ring_req_ready_i) begin
          request_count_q <= request_count_q + 1'b1;
        end
        if (ring_rsp_valid_i) begin
          response_count_q <= response_count_q + 1'b1;
        end
      end
    end
  end

  // JOB BUFFER

  logic sample_read;
  logic [JobShift-1:0] sample_index;
  sample_t sample;

  cbd_sram_2p #(
      .Depth(Slots * JobSamples),
      .Width($bits(sample_t))
  ) u_job_buffer (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .wen_i(ring_rsp_valid_i),
      .waddr_i({fetch_ptr_q, response_count_q[JobShift-1:0]}),
      .wdata_i(ring_rsp_i.sample),
      .ren_i(sample_read),
      .raddr_i({lane_ptr_q, sample_index}),
      .rdata_o(sample)
  );

  // LANE

  logic lane_credit;
  logic lane_job_valid;
  logic beat_reserve;
  logic beat_push;
  logic beat_is_data;
  logic beat_last;
  iq_t  beat_value;
  logic lane_active;

  assign lane_job_valid = slot_used_q[lane_ptr_q] && slot_fetched_q[lane_ptr_q] &&
      !slot_laned_q[lane_ptr_q];

  cbd_front_lane #(
      .Cfg(Cfg),
      .freq_update_t(freq_update_t)
  ) u_lane (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .rst_ni(rst_ni),
      .job_valid_i(lane_job_valid),
      .job_kind_i(slot_token_q[lane_ptr_q].kind),
      .job_void_i(slot_lapped_q[lane_ptr_q]),
      .job_ctx_i(slot_token_q[lane_ptr_q].ctx),
      .job_freq_i(slot_token_q[lane_ptr_q].freq),
      .job_done_o(lane_done),
      .sample_read_o(sample_read),
      .sample_index_o(sample_index),
      .sample_i(sample),
      .credit_i(lane_credit),
      .beat_reserve_o(beat_reserve),
      .beat_push_o(beat_push),
      .beat_is_data_o(beat_is_data),
      .beat_last_o(beat_last),
      .beat_value_o(beat_value),
      .freq_update_i(freq_update_i),
      .freq_update_data_i(freq_update_data_i),
      .active_o(lane_active)
  );

  // BEAT QUEUE

  typedef struct packed {
    logic is_data;
    logic last;  // last beat of its token
    iq_t value;
  } queued_beat_t;

  queued_beat_t queue_q[QueueDepth];
  logic [QueuePtrW-1:0] queue_head_q;
  logic [QueuePtrW-1:0] queue_tail_q;
  logic [QueuePtrW:0] queue_count_q;
  logic [QueuePtrW:0] reserved_q;  // queued beats plus beats the lane has started
  logic beat_pop;
  queued_beat_t head;

  assign head = queue_q[queue_head_q];
  assign beat_valid_o = queue_count_q != '0;
  assign beat_pop = beat_valid_o && beat_ready_i;
  assign out_done = beat_pop && head.last;
  assign lane_credit = reserved_q < (QueuePtrW + 1)'(QueueDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      reserved_q    <= '0;
    end else begin
      if (beat_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (beat_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QueuePtrW + 1)'(beat_push) - (QueuePtrW + 1)'(beat_pop);
      reserved_q <= reserved_q + (QueuePtrW + 1)'(beat_reserve) - (QueuePtrW + 1)'(beat_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_push) begin
      queue_q[queue_tail_q] <= '{is_data: beat_is_data, last: beat_last, value: beat_value};
    end
  end

  // A job token leaves with void_job set when any of its samples was lapped.
  always_comb begin
    beat_o = '0;
    beat_o.is_data = head.is_data;
    beat_o.tok = slot_token_q[out_ptr_q];
    beat_o.tok.void_job = slot_token_q[out_ptr_q].kind == TokJob && slot_lapped_q[out_ptr_q];
    beat_o.value = head.value;
  end

  // ACTIVE TERM

  assign active_o = slot_used_q != '0 || request_count_q != '0 || queue_count_q != '0 ||
      lane_active;

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  token_valid_held_a :
  assert property (token_valid_i && !token_ready_o |=> token_valid_i && $stable(token_i))
  else $error("cbd_front: token withdrawn or changed before ready");

  beat_valid_held_a :
  assert property (beat_valid_o && !beat_ready_i |=> beat_valid_o)
  else $error("cbd_front: beat valid dropped before ready");

  beat_stable_a :
  assert property (beat_valid_o && !beat_ready_i |=> $stable(beat_o))
  else $error("cbd_front: beat changed while waiting for ready");

  ring_req_held_a :
  assert property (ring_req_valid_o && !ring_req_ready_i |=> ring_req_valid_o)
  else $error("cbd_front: ring read withdrawn before ready");

  ring_req_stable_a :
  assert property (ring_req_valid_o && !ring_req_ready_i |=> $stable(ring_req_o))
  else $error("cbd_front: ring read changed before ready");

  ring_req_index_a :
  assert property (ring_req_valid_o |->
                   ring_req_o.index == fetch_start + CountW'(request_count_q[JobShift-1:0]))
  else $error("cbd_front: ring read index %0d off the job start", ring_req_o.index);

  ring_rsp_expected_a :
  assert property (ring_rsp_valid_i |-> fetch_active && fetch_job &&
                   response_count_q < request_count_q)
  else $error("cbd_front: ring response with no read outstanding");

  queue_overflow_a :
  assert property (beat_push |-> queue_count_q < (QueuePtrW + 1)'(QueueDepth) || beat_pop)
  else $error("cbd_front: beat queue overflow");

  queue_underflow_a :
  assert property (queue_count_q <= reserved_q)
  else $error("cbd_front: beat queue holds more beats than were reserved");

  reserve_with_credit_a :
  assert property (beat_reserve |-> lane_credit)
  else $error("cbd_front: beat reserved without credit");

  token_kind_a :
  assert property (token_valid_i |-> token_i.kind inside {TokInit, TokJob, TokAbort})
  else $error("cbd_front: token of unknown kind %0d", token_i.kind);

  front_quiet_a :
  assert property (@(posedge free_clk_i)
                   !active_o && !token_valid_i && !freq_update_i && !ring_rsp_valid_i |->
                   !ring_req_valid_o && !beat_valid_o && !sample_read && !beat_push ##1 !active_o)
  else $error("cbd_front: work while the active term and every input valid are low");
`endif

endmodule
