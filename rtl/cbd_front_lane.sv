// Front lane: DDS, complex mixer and decimate-by-4 of one job at a time on two multipliers.

module cbd_front_lane #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type freq_update_t = cbd_pkg::freq_update_t
) (
    input logic clk_i,
    input logic free_clk_i,   // feeds the bank gates
    input logic test_en_i,
    input logic rst_ni,

    input  logic                                                   job_valid_i,
    input  cbd_pkg::token_kind_e                                   job_kind_i,
    input  logic                                                   job_void_i,
    input  logic                 [              cbd_pkg::CtxW-1:0] job_ctx_i,
    input  logic                 [            cbd_pkg::PhaseW-1:0] job_freq_i,
    output logic                                                   job_done_o,
    output logic                                                   sample_read_o,
    output logic                 [$clog2(cbd_pkg::JobSamples)-1:0] sample_index_o,
    input  cbd_pkg::sample_t                                       sample_i,

    input  logic         credit_i,
    output logic         beat_reserve_o,
    output logic         beat_push_o,
    output logic         beat_is_data_o,
    output logic         beat_last_o,
    output cbd_pkg::iq_t beat_value_o,

    input logic         freq_update_i,
    input freq_update_t freq_update_data_i,

    output logic active_o
);

  import cbd_pkg::*;
  import cbd_tables_pkg::DECIM;
  import cbd_tables_pkg::SINE_QUARTER;

  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned JobShift = $clog2(JobSamples);
  localparam int unsigned Taps = 32;
  localparam int unsigned Decimation = 4;
  localparam int unsigned HistoryWords = Taps - Decimation;  // mixed samples kept between jobs
  localparam int unsigned HistoryStride = 32;
  localparam int unsigned HistoryAddrW = $clog2(HistoryStride);
  localparam int unsigned Outputs = JobSamples / Decimation;
  localparam int unsigned MixSteps = 2 * JobSamples;
  localparam int unsigned DecimSteps = Outputs * Taps;
  localparam int unsigned StepW = $clog2(DecimSteps);
  localparam int unsigned TapW = $clog2(Taps);
  localparam int unsigned OutputW = $clog2(Outputs);
  localparam int unsigned WindowW = $clog2(HistoryWords + JobSamples);
  localparam int unsigned TrigW = 16;
  localparam int unsigned ProductW = 32;
  localparam int unsigned AccW = ProductW + TapW;
  localparam int unsigned MixShift = 13;
  localparam int unsigned DecimShift = 15;
  localparam int unsigned PairW = 2 * MixW;

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic signed [MixW-1:0] mix_t;
  typedef logic signed [TrigW-1:0] trig_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [AccW-1:0] acc_t;

  typedef struct packed {
    mix_t q;
    mix_t i;
  } pair_t;

  // ARITHMETIC

  function automatic logic signed [ProductW:0] round_mix(logic signed [ProductW:0] sum);
    return (sum + (ProductW + 1)'(1 << (MixShift - 1))) >>> MixShift;
  endfunction

  function automatic logic signed [MfW-1:0] round_decim(acc_t sum);
    acc_t rounded;
    rounded = (sum + AccW'(1 << (DecimShift - 1))) >>> DecimShift;
    if (rounded > acc_t'(2 ** (MfW - 1) - 1)) begin
      return {1'b0, {(MfW - 1) {1'b1}}};
    end else if (rounded < -acc_t'(2 ** (MfW - 1))) begin
      return {1'b1, {(MfW - 1) {1'b0}}};
    end
    return rounded[MfW-1:0];
  endfunction

  // The accumulator sum is split in two halves, and the upper half is formed for both carries of
  // the lower one, so that no carry runs the whole width in one cycle.
  localparam int unsigned AccLowW = AccW / 2;
  localparam int unsigned AccHighW = AccW - AccLowW;

  function automatic acc_t accumulate(acc_t acc, acc_t addend);
    logic [AccLowW:0] low;  // with the carry on top
    logic [AccHighW-1:0] high;
    logic [AccHighW-1:0] high_carried;
    low = {1'b0, acc[AccLowW-1:0]} + {1'b0, addend[AccLowW-1:0]};
    high = acc[AccW-1:AccLowW] + addend[AccW-1:AccLowW];
    high_carried = acc[AccW-1:AccLowW] + addend[AccW-1:AccLowW] + 1'b1;
    return {low[AccLowW] ? high_carried : high, low[AccLowW-1:0]};
  endfunction

  // CONTEXT STATE

  // The DDS words sit in flops because a frequency update is a pulse that must land in its own
  // cycle, and the lane reads the word of a job at the same time.
  logic [PhaseW-1:0] word_q[Contexts];
  logic [Contexts-1:0] history_valid_q;  // history RAM holds this burst's samples

  // SEQUENCER

  typedef enum logic [1:0] {
    LaneIdle,
    LaneLoad,
    LaneMix,
    LaneDecim
  } lane_state_e;

  lane_state_e state_q;
  logic [StepW-1:0] step_q;
  ctx_t ctx_q;
  logic [PhaseW-1:0] lane_word_q;
  logic lane_history_q;
  logic [PhaseW-1:0] phase_q;

  logic start;
  logic start_job;
  logic start_init;
  logic mix_issue;
  logic mix_half;
  logic [JobShift-1:0] mix_sample;
  logic decim_issue;
  logic [OutputW-1:0] decim_output;
  logic [TapW-1:0] decim_tap;
  logic mix_last;
  logic decim_last;

  assign start = state_q == LaneIdle && job_valid_i && credit_i;
  assign start_job = start && job_kind_i == TokJob && !job_void_i;
  assign start_init = start && job_kind_i == TokInit;

  assign mix_issue = state_q == LaneMix;
  assign mix_half = step_q[0];
  assign mix_sample = step_q[JobShift:1];
  assign mix_last = mix_issue && step_q == StepW'(MixSteps - 1);

  // Each decimated output reserves its place in the output queue before its first tap.
  assign decim_output = step_q[StepW-1:TapW];
  assign decim_tap = step_q[TapW-1:0];
  assign decim_issue = state_q == LaneDecim && (decim_tap != '0 || credit_i);
  assign decim_last = decim_issue && step_q == StepW'(DecimSteps - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LaneIdle;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        LaneIdle: begin
          if (start_job) begin
            state_q <= LaneLoad;
          end
        end
        LaneLoad: begin
          state_q <= LaneMix;
          step_q  <= '0;
        end
        LaneMix: begin
          step_q <= step_q + 1'b1;
          if (mix_last) begin
            state_q <= LaneDecim;
            step_q  <= '0;
          end
        end
        LaneDecim: begin
          if (decim_issue) begin
            step_q <= step_q + 1'b1;
          end
          if (decim_last) begin
            state_q <= LaneIdle;
          end
        end
      endcase
    end
  end

  assign job_done_o = (start && !start_job) || decim_last;

  always_ff @(posedge clk_i) begin
    if (start_job) begin
      ctx_q <= job_ctx_i;
      lane_word_q <= word_q[job_ctx_i];
      lane_history_q <= history_valid_q[job_ctx_i];
    end
  end

  // PHASE AND WORD

  logic phase_write;
  logic [CtxW-1:0] phase_write_ctx;
  logic [PhaseW-1:0] phase_write_data;
  logic [PhaseW-1:0] phase_rdata;
  logic [PhaseW-1:0] phase_next;

  assign phase_next = phase_q + lane_word_q;
  assign phase_write = start_init || mix_last;
  assign phase_write_ctx = start_init ? job_ctx_i : ctx_q;
  assign phase_write_data = start_init ? '0 : phase_next;

  cbd_sram_2p #(
      .Depth(Contexts),
      .Width(PhaseW)
  ) u_phase (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .wen_i(phase_write),
      .waddr_i(phase_write_ctx),
      .wdata_i(phase_write_data),
      .ren_i(start_job),
      .raddr_i(job_ctx_i),
      .rdata_o(phase_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == LaneLoad) begin
      phase_q <= phase_rdata;
    end else if (mix_issue && mix_half) begin
      phase_q <= phase_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (start_init && job_ctx_i == ctx_t'(c)) begin
          history_valid_q[c] <= 1'b0;
        end else if (mix_last && ctx_q == ctx_t'(c)) begin
          history_valid_q[c] <= 1'b1;
        end
      end
    end
  end

  // Frequency updates are registered on arrival, because they come late in the cycle from the
  // back, and the word they change is read a cycle before it is written back. The context's next
  // job starts long after, once the back has retired the current one.
  logic                      update_q;
  freq_update_t              update_data_q;
  logic                      add_q;
  logic         [  CtxW-1:0] add_ctx_q;
  logic         [PhaseW-1:0] add_word_q;
  logic         [PhaseW-1:0] add_delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
      add_q    <= 1'b0;
    end else begin
      update_q <= freq_update_i;
      add_q    <= update_q;
    end
  end

  always_ff @(posedge clk_i) begin
    update_data_q <= freq_update_data_i;
    add_ctx_q     <= update_data_q.ctx;
    add_word_q    <= word_q[update_data_q.ctx];
    add_delta_q   <= update_data_q.delta;
  end

  logic [Contexts-1:0] word_write;

  for (genvar c = 0; c < Contexts; c++) begin : g_word
    logic [PhaseW-1:0] context_word_q;
    logic init_write;
    logic word_clk;

    assign init_write = start_init && job_ctx_i == ctx_t'(c);
    assign word_write[c] = init_write || (add_q && add_ctx_q == ctx_t'(c));

    cbd_clock_gate u_gate (
        .clk_i    (free_clk_i),
        .en_i     (word_write[c]),
        .test_en_i(test_en_i),
        .clk_o    (word_clk)
    );

    always_ff @(posedge word_clk) begin
      if (word_write[c]) begin
        context_word_q <= init_write ? job_freq_i : add_word_q + add_delta_q;
      end
    end

    assign word_q[c] = context_word_q;
  end

  // SINE AND COSINE

  logic [9:0] trig_phase;
  logic [7:0] trig_index;
  trig_t rise;
  trig_t fall;
  trig_t sine;
  trig_t cosine;
  trig_t sine_q;
  trig_t cosine_q;

  assign trig_phase = phase_q[PhaseW-1-:10];
  assign trig_index = trig_phase[7:0];
  assign rise = SINE_QUARTER[trig_index];
  assign fall = SINE_QUARTER[~trig_index];

  always_comb begin
    case (trig_phase[9:8])
      2'd0: begin
        sine   = rise;
        cosine = fall;
      end
      2'd1: begin
        sine   = fall;
        cosine = -rise;
      end
      2'd2: begin
        sine   = -rise;
        cosine = -fall;
      end
      2'd3: begin
        sine   = -fall;
        cosine = rise;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (mix_issue && !mix_half) begin
      sine_q   <= sine;
      cosine_q <= cosine;
    end
  end

  // ISSUE

  logic history_read;
  logic [HistoryAddrW-1:0] history_word;
  logic [WindowW-1:0] window_q;
  logic window_in_history;
  logic [PairW-1:0] history_rdata;
  logic [PairW-1:0] copy_rdata;
  logic [PairW-1:0] mixed_rdata;

  assign sample_read_o = mix_issue && !mix_half;
  assign sample_index_o = mix_sample;

  // The history of the job's context is copied out during the first samples, ahead of the
  // mixer overwriting it with the new history from sample 36 on.
  assign history_read = mix_issue && !mix_half && mix_sample < JobShift'(HistoryWords) &&
      lane_history_q;
  assign history_word = HistoryAddrW'(mix_sample);

  // Tap i of output j reads mixed sample 4 j + 3 - i of the job, the first 28 from the copy.
  // The index steps in a register, so the read address comes straight from a flop.
  always_ff @(posedge clk_i) begin
    if (mix_last) begin
      window_q <= WindowW'(Taps - 1);
    end else if (decim_issue) begin
      if (decim_tap == TapW'(Taps - 1)) begin
        window_q <= window_q + WindowW'(Taps + Decimation - 1);
      end else begin
        window_q <= window_q - 1'b1;
      end
    end
  end

  assign window_in_history = window_q < WindowW'(HistoryWords);

  // PIPELINE, STAGE B, RAM DATA

  logic b_mix_q;
  logic b_half_q;
  logic b_copy_q;
  logic [JobShift-1:0] b_sample_q;
  logic b_decim_q;
  logic b_from_history_q;
  logic [TapW-1:0] b_tap_q;
  logic b_last_tap_q;
  logic b_last_output_q;
  logic b_token_q;
  logic b_token_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_mix_q   <= 1'b0;
      b_copy_q  <= 1'b0;
      b_decim_q <= 1'b0;
      b_token_q <= 1'b0;
    end else begin
      b_mix_q   <= mix_issue;
      b_copy_q  <= mix_issue && !mix_half && mix_sample < JobShift'(HistoryWords);
      b_decim_q <= decim_issue;
      b_token_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    b_half_q <= mix_half;
    b_sample_q <= mix_sample;
    b_from_history_q <= window_in_history;
    b_tap_q <= decim_tap;
    b_last_tap_q <= decim_tap == TapW'(Taps - 1);
    b_last_output_q <= decim_output == OutputW'(Outputs - 1);
    b_token_last_q <= !start_job;
  end

  // MULTIPLIERS

  sample_t x_q;
  sample_t x;
  pair_t window_sample;
  trig_t coefficient;
  logic signed [TrigW-1:0] mul0_a;
  logic signed [TrigW-1:0] mul0_b;
  logic signed [TrigW-1:0] mul1_a;
  logic signed [TrigW-1:0] mul1_b;
  logic signed [TrigW-1:0] operand0_a_q;
  logic signed [TrigW-1:0] operand0_b_q;
  logic signed [TrigW-1:0] operand1_a_q;
  logic signed [TrigW-1:0] operand1_b_q;
  product_t product0_q;
  product_t product1_q;

  always_ff @(posedge clk_i) begin
    if (b_mix_q && !b_half_q) begin
      x_q <= sample_i;
    end
  end

  assign x = b_half_q ? x_q : sample_i;
  assign window_sample = b_from_history_q ? copy_rdata : mixed_rdata;
  assign coefficient = DECIM[b_tap_q];

  // The I step forms xi C + xq S and the Q step xq C - xi S.
  always_comb begin
    if (b_decim_q) begin
      mul0_a = TrigW'(window_sample.i);
      mul0_b = coefficient;
      mul1_a = TrigW'(window_sample.q);
      mul1_b = coefficient;
    end else begin
      mul0_a = TrigW'(b_half_q ? x.q : x.i);
      mul0_b = cosine_q;
      mul1_a = TrigW'(b_half_q ? x.i : x.q);
      mul1_b = sine_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_mix_q || b_decim_q) begin
      operand0_a_q <= mul0_a;
      operand0_b_q <= mul0_b;
      operand1_a_q <= mul1_a;
      operand1_b_q <= mul1_b;
    end
  end

  // PIPELINE, STAGE M, PRODUCTS

  logic m_mix_q;
  logic m_half_q;
  logic [JobShift-1:0] m_sample_q;
  logic m_decim_q;
  logic m_first_tap_q;
  logic m_last_tap_q;
  logic m_last_output_q;
  logic m_token_q;
  logic m_token_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_mix_q   <= 1'b0;
      m_decim_q <= 1'b0;
      m_token_q <= 1'b0;
    end else begin
      m_mix_q   <= b_mix_q;
      m_decim_q <= b_decim_q;
      m_token_q <= b_token_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m_half_q <= b_half_q;
    m_sample_q <= b_sample_q;
    m_first_tap_q <= b_tap_q == '0;
    m_last_tap_q <= b_last_tap_q;
    m_last_output_q <= b_last_output_q;
    m_token_last_q <= b_token_last_q;
  end

  always_ff @(posedge clk_i) begin
    if (m_mix_q || m_decim_q) begin
      product0_q <= operand0_a_q * operand0_b_q;
      product1_q <= operand1_a_q * operand1_b_q;
    end
  end

  // PIPELINE, STAGE C, SUMS

  logic c_mix_q;
  logic c_half_q;
  logic [JobShift-1:0] c_sample_q;
  logic c_decim_q;
  logic c_first_tap_q;
  logic c_last_tap_q;
  logic c_last_output_q;
  logic c_token_q;
  logic c_token_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_mix_q   <= 1'b0;
      c_decim_q <= 1'b0;
      c_token_q <= 1'b0;
    end else begin
      c_mix_q   <= m_mix_q;
      c_decim_q <= m_decim_q;
      c_token_q <= m_token_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_half_q <= m_half_q;
    c_sample_q <= m_sample_q;
    c_first_tap_q <= m_first_tap_q;
    c_last_tap_q <= m_last_tap_q;
    c_last_output_q <= m_last_output_q;
    c_token_last_q <= m_token_last_q;
  end

  // MIXER RESULT

  mix_t mixed_in_phase_q;
  mix_t mixed_quadrature;
  logic signed [ProductW:0] mix_sum;
  logic signed [ProductW:0] mix_rounded;
  logic mixed_write;
  logic history_write;

  assign mix_sum = c_half_q ? product0_q - product1_q : product0_q + product1_q;
  assign mix_rounded = round_mix(mix_sum);
  assign mixed_quadrature = mix_rounded[MixW-1:0];

  always_ff @(posedge clk_i) begin
    if (c_mix_q && !c_half_q) begin
      mixed_in_phase_q <= mix_rounded[MixW-1:0];
    end
  end

  assign mixed_write   = c_mix_q && c_half_q;
  assign history_write = mixed_write && c_sample_q >= JobShift'(JobSamples - HistoryWords);

  // DECIMATOR RESULT

  acc_t acc_i_q;
  acc_t acc_q_q;
  acc_t sum_i;
  acc_t sum_q;

  // The first tap loads the product, so the choice follows the adder and not the reverse
  assign sum_i = accumulate(acc_i_q, AccW'(product0_q));
  assign sum_q = accumulate(acc_q_q, AccW'(product1_q));

  always_ff @(posedge clk_i) begin
    if (c_decim_q) begin
      acc_i_q <= c_first_tap_q ? AccW'(product0_q) : sum_i;
      acc_q_q <= c_first_tap_q ? AccW'(product1_q) : sum_q;
    end
  end

  // PIPELINE, STAGE R, BEATS

  // A decimator output is rounded from the accumulator one cycle after its last tap, so the last
  // sum and the rounding do not share a cycle. The accumulator holds that sum for the cycle,
  // because a new output starts with its first tap and loads it no earlier than this cycle's end.
  logic r_push_q;
  logic r_token_q;
  logic r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_push_q <= 1'b0;
    end else begin
      r_push_q <= c_token_q || (c_decim_q && c_last_tap_q);
    end
  end

  always_ff @(posedge clk_i) begin
    r_token_q <= c_token_q;
    r_last_q  <= c_token_q ? c_token_last_q : c_last_output_q;
  end

  assign beat_reserve_o = start || (decim_issue && decim_tap == '0);
  assign beat_push_o = r_push_q;
  assign beat_is_data_o = !r_token_q;
  assign beat_last_o = r_last_q;
  assign beat_value_o.i = r_token_q ? '0 : round_decim(acc_i_q);
  assign beat_value_o.q = r_token_q ? '0 : round_decim(acc_q_q);

  // ACTIVE TERM

  assign active_o = state_q != LaneIdle || b_mix_q || b_copy_q || b_decim_q || b_token_q ||
      m_mix_q || m_decim_q || m_token_q || c_mix_q || c_decim_q || c_token_q || r_push_q ||
      update_q || add_q;

  // WORKING RAMS

  logic [PairW-1:0] copy_wdata;

  assign copy_wdata = lane_history_q ? history_rdata : '0;

  cbd_sram_2p #(
      .Depth(Contexts * HistoryStride),
      .Width(PairW)
  ) u_history (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .wen_i(history_write),
      .waddr_i({ctx_q, HistoryAddrW'(c_sample_q - JobShift'(JobSamples - HistoryWords))}),
      .wdata_i({mixed_quadrature, mixed_in_phase_q}),
      .ren_i(history_read),
      .raddr_i({ctx_q, history_word}),
      .rdata_o(history_rdata)
  );

  cbd_sram_2p #(
      .Depth(HistoryStride),
      .Width(PairW)
  ) u_copy (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .wen_i(b_copy_q),
      .waddr_i(HistoryAddrW'(b_sample_q)),
      .wdata_i(copy_wdata),
      .ren_i(decim_issue && window_in_history),
      .raddr_i(HistoryAddrW'(window_q)),
      .rdata_o(copy_rdata)
  );

  cbd_sram_2p #(
      .Depth(JobSamples),
      .Width(PairW)
  ) u_mixed (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .wen_i(mixed_write),
      .waddr_i(c_sample_q),
      .wdata_i({mixed_quadrature, mixed_in_phase_q}),
      .ren_i(decim_issue && !window_in_history),
      .raddr_i(JobShift'(window_q - WindowW'(HistoryWords))),
      .rdata_o(mixed_rdata)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // DDS word banks, whose gates take the write itself, checked in the runs with the gates open
`ifdef CBD_GATES_OPEN
  for (genvar c = 0; c < Contexts; c++) begin : g_word_check
    word_hold_a :
    assert property (@(posedge free_clk_i) disable iff (!rst_ni) !word_write[c] |=> $stable(
        word_q[c]
    ))
    else $error("cbd_front_lane: DDS word of context %0d changed without a write", c);
  end
`endif

  logic bank_open;  // any bank gate open, for the domain check of the top level

  assign bank_open = |word_write;

  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  mix_fits_a :
  assert property (c_mix_q |-> mix_rounded >= -(2 ** (MixW - 1)) && mix_rounded < 2 ** (MixW - 1))
  else $error("cbd_front_lane: mixed sample %0d leaves %0d bits", mix_rounded, MixW);

  one_reserve_a :
  assert property (!(start && decim_issue && decim_tap == '0))
  else $error("cbd_front_lane: two reservations in one cycle");

  init_and_update_a :
  assert property (!(start_init && ((update_q && update_data_q.ctx == job_ctx_i) ||
                                    (add_q && add_ctx_q == job_ctx_i))))
  else $error("cbd_front_lane: frequency update of context %0d in its init cycle", job_ctx_i);

  // The scheduler keeps one token per context in flight, so an update never meets its own
  // context's job before the mixer is done with the word.
  update_between_jobs_a :
  assert property (state_q == LaneLoad || state_q == LaneMix |->
                   !(update_q && update_data_q.ctx == ctx_q) && !(add_q && add_ctx_q == ctx_q))
  else $error("cbd_front_lane: frequency update of context %0d while its job mixes", ctx_q);

  update_at_start_a :
  assert property (!(start_job && ((update_q && update_data_q.ctx == job_ctx_i) ||
                                   (add_q && add_ctx_q == job_ctx_i))))
  else $error("cbd_front_lane: frequency update of context %0d as its job starts", job_ctx_i);
`endif

endmodule
