// Carrier estimates, derotation, decisions, phase detector and carrier loop update.

module cbd_carrier #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type iq_t = cbd_pkg::iq_t,
    parameter type gains_t = cbd_pkg::gains_t,
    parameter int unsigned MulAW = 25,
    parameter int unsigned MulBW = 17,
    parameter int unsigned Lags = 16,  // M of the frequency estimate
    localparam int unsigned MulPW = MulAW + MulBW,
    localparam int unsigned IndexW = 16,
    localparam int unsigned MfW = cbd_pkg::MfW,
    localparam int unsigned AccW = 64,
    localparam int unsigned SumW = 19,
    localparam int unsigned GainW = cbd_pkg::GainW,
    localparam int unsigned PhaseW = cbd_pkg::PhaseW,
    localparam int unsigned TimingSumW = 24
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    // Burst settings
    input cbd_pkg::rate_e rate_i,
    input cbd_pkg::mode_e mode_i,
    // Carrier loop state
    input logic [PhaseW-1:0] theta_i,
    input logic signed [31:0] nu_i,
    input gains_t gains_i,  // acquisition or tracking set of the job
    // Step
    input logic step_start_i,
    input iq_t on_i,
    input iq_t mid_i,
    input logic ec_zero_i,  // first OQPSK step
    input logic ui_prev_neg_i,
    input logic uq_prev_neg_i,  // uQ(k-2) for OQPSK
    input logic signed [MfW-1:0] dq_prev_i,
    output logic step_done_o,
    output iq_t d_o,  // derotated on-time value
    output iq_t md_o,  // derotated midpoint value
    output logic ui_neg_o,
    output logic uq_neg_o,  // uQ(k) for QPSK, uQ(k-1) for OQPSK
    output logic [PhaseW-1:0] theta_o,
    output logic signed [31:0] nu_o,
    // MF samples for the estimates
    input logic w_valid_i,
    input logic [IndexW-1:0] w_index_i,
    input iq_t w_i,
    output logic est_busy_o,
    // Estimator state
    input iq_t recent_i[Lags],  // v[k-1] first
    output iq_t recent_o[Lags],
    output logic recent_we_o,
    input logic signed [AccW-1:0] r_re_i,
    input logic signed [AccW-1:0] r_im_i,
    output logic signed [AccW-1:0] r_re_o,
    output logic signed [AccW-1:0] r_im_o,
    output logic r_we_o,
    input logic signed [SumW-1:0] p_re_i,
    input logic signed [SumW-1:0] p_im_i,
    output logic signed [SumW-1:0] p_re_o,
    output logic signed [SumW-1:0] p_im_o,
    output logic p_we_o,
    // Estimates at the end of a job
    input logic finish_start_i,
    input logic freq_end_i,  // the job holds the last frequency symbol
    input logic phase_end_i,  // the job holds the last phase symbol
    output logic finish_done_o,
    output logic freq_we_o,
    output logic [PhaseW-1:0] freq_delta_o,
    output logic loop_start_o,
    output logic [GainW-1:0] gain_o,
    // Timing estimate at the end of a job
    input logic timing_start_i,
    input logic signed [TimingSumW-1:0] ci_i,
    input logic signed [TimingSumW-1:0] cq_i,
    input logic signed [TimingSumW-1:0] si_i,
    input logic signed [TimingSumW-1:0] sq_i,
    output logic timing_done_o,
    output logic timing_set_o,
    output logic signed [31:0] tau_step_o,
    output logic [PhaseW-1:0] theta_step_o,
    // Shared multipliers
    output logic mul_req_o,
    output logic signed [MulAW-1:0] mul0_a_o,
    output logic signed [MulBW-1:0] mul0_b_o,
    output logic signed [MulAW-1:0] mul1_a_o,
    output logic signed [MulBW-1:0] mul1_b_o,
    input logic signed [MulPW-1:0] mul0_p_i,
    input logic signed [MulPW-1:0] mul1_p_i
);

  localparam int unsigned Window = 32;  // symbols of the frequency estimate
  localparam int unsigned PhaseSymbols = 8;
  localparam int unsigned LagW = $clog2(Lags);
  localparam int unsigned OqpskTransition = 1830;  // c_trans
  // R is a sum of 512 products of 16-bit values and stays within 41 bits, so the 64-bit accumulators
  // are added in that width
  localparam int unsigned RSumW = 41;

  // HELPERS

  function automatic logic signed [MfW-1:0] sat16(logic signed [MulPW-1:0] value);
    if (value > MulPW'(2 ** (MfW - 1) - 1)) begin
      return MfW'(2 ** (MfW - 1) - 1);
    end else if (value < -MulPW'(2 ** (MfW - 1))) begin
      return MfW'(-(2 ** (MfW - 1)));
    end
    return value[MfW-1:0];
  endfunction

  // sinq of a 10-bit phase
  function automatic logic signed [15:0] sine(logic [9:0] phase);
    logic [7:0] index;
    index = phase[7:0];
    case (phase[9:8])
      2'd0: return cbd_tables_pkg::SINE_QUARTER[index];
      2'd1: return cbd_tables_pkg::SINE_QUARTER[8'd255-index];
      2'd2: return -cbd_tables_pkg::SINE_QUARTER[index];
      default: return -cbd_tables_pkg::SINE_QUARTER[8'd255-index];
    endcase
  endfunction


  logic fast;
  logic quadrature;
  logic offset_q;

  assign fast = (rate_i == cbd_pkg::Rate4800);
  assign quadrature = Cfg.enable_qpsk && (mode_i == cbd_pkg::ModeQpsk ||
                                          mode_i == cbd_pkg::ModeOqpsk);
  assign offset_q = Cfg.enable_qpsk && (mode_i == cbd_pkg::ModeOqpsk);

  // STEP

  // Products are registered, so each state takes the product asked for in the state before
  typedef enum logic [3:0] {
    StepIdle,
    StepOnI,
    StepOnQ,
    StepMidI,
    StepMidQ,
    StepMidLast,
    StepDecide,
    StepScale,
    StepLoop,
    StepUpdate,
    StepTheta
  } step_state_e;

  step_state_e              step_state_q;
  logic signed [      15:0] cos_on_q;
  logic signed [      15:0] sin_on_q;
  logic signed [      15:0] cos_mid_q;
  logic signed [      15:0] sin_mid_q;
  iq_t                      d_q;
  iq_t                      md_q;
  logic                     ui_neg_q;
  logic                     uq_neg_q;
  logic signed [   MfW+1:0] error_q;  // detector output before the 181/256 scaling
  logic        [PhaseW-1:0] theta_q;
  logic signed [      31:0] nu_q;
  logic        [PhaseW-1:0] theta_mid_q;
  logic        [PhaseW-1:0] theta_part_q;  // theta plus the proportional step
  logic                     step_done_q;

  logic signed [      31:0] half_nu;
  logic        [PhaseW-1:0] theta_mid;
  logic signed [      32:0] rot_sum;  // products of two 16-bit values fit in 32 bits
  logic signed [      32:0] rot_diff;
  logic signed [      32:0] rot_real_wide;
  logic signed [      32:0] rot_imag_wide;
  logic signed [   MfW-1:0] rot_real;
  logic signed [   MfW-1:0] rot_imag;

  assign half_nu = nu_i >>> 1;
  assign theta_mid = theta_i - half_nu;
  assign rot_sum = 33'(mul0_p_i) + 33'(mul1_p_i);
  assign rot_diff = 33'(mul0_p_i) - 33'(mul1_p_i);
  assign rot_real_wide = (rot_sum + 33'sd16384) >>> 15;
  assign rot_imag_wide = (rot_diff + 33'sd16384) >>> 15;
  assign rot_real = sat16(MulPW'(rot_real_wide));
  assign rot_imag = sat16(MulPW'(rot_imag_wide));

  // c_trans * (u + u') of two decisions
  function automatic logic signed [MfW+1:0] transition_mean(logic first_neg, logic second_neg);
    if (first_neg != second_neg) begin
      return '0;
    end
    return first_neg ? -(MfW + 2)'(2 * OqpskTransition) : (MfW + 2)'(2 * OqpskTransition);
  endfunction

  // Phase detector
  logic                    ui_neg;
  logic                    uq_neg;
  logic signed [  MfW+1:0] on_rail;
  logic signed [  MfW+1:0] mid_rail;
  logic signed [  MfW+1:0] on_q_term;
  logic signed [  MfW+1:0] cross_term;
  logic signed [  MfW+1:0] error_sum;
  logic signed [MulPW-1:0] ec_wide;
  logic signed [  MfW+1:0] error_value;

  assign ui_neg   = d_q.i[MfW-1];
  assign uq_neg   = offset_q ? md_q.q[MfW-1] : d_q.q[MfW-1];

  // OQPSK takes each rail at the other rail's strobe, less the mean of the rail in transition
  assign on_rail  = (MfW + 2)'(dq_prev_i) - transition_mean(uq_prev_neg_i, uq_neg);
  assign mid_rail = (MfW + 2)'(md_q.i) - transition_mean(ui_prev_neg_i, ui_neg);

  always_comb begin
    if (offset_q) begin
      on_q_term  = ui_prev_neg_i ? -on_rail : on_rail;
      cross_term = uq_neg ? -mid_rail : mid_rail;
    end else begin
      on_q_term  = ui_neg ? -(MfW + 2)'(d_q.q) : (MfW + 2)'(d_q.q);
      cross_term = uq_neg ? -(MfW + 2)'(d_q.i) : (MfW + 2)'(d_q.i);
    end
    error_sum = on_q_term - cross_term;
    if (offset_q && ec_zero_i) begin
      error_value = '0;
    end else if (quadrature) begin
      error_value = error_sum;
    end else begin
      error_value = on_q_term;
    end
  end

  assign ec_wide = quadrature ? ((MulPW'(error_q) * MulPW'(181)) >>> 8) : MulPW'(error_q);

  // Loop update
  logic signed [33:0] nu_sum;
  logic signed [31:0] nu_next;

  assign nu_sum = 34'(nu_i) + 34'(mul0_p_i);
  always_comb begin
    if (nu_sum > 34'sh0_7fff_ffff) begin
      nu_next = 32'sh7fff_ffff;
    end else if (nu_sum < -34'sh0_8000_0000) begin
      nu_next = -32'sh8000_0000;
    end else begin
      nu_next = nu_sum[31:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_state_q <= StepIdle;
      cos_on_q     <= '0;
      sin_on_q     <= '0;
      cos_mid_q    <= '0;
      sin_mid_q    <= '0;
      theta_mid_q  <= '0;
      theta_part_q <= '0;
      d_q          <= '0;
      md_q         <= '0;
      ui_neg_q     <= 1'b0;
      uq_neg_q     <= 1'b0;
      error_q      <= '0;
      theta_q      <= '0;
      nu_q         <= '0;
      step_done_q  <= 1'b0;
    end else begin
      step_done_q <= 1'b0;
      case (step_state_q)
        StepIdle: begin
          if (step_start_i) begin
            cos_on_q     <= sine(theta_i[PhaseW-1-:10] + 10'd256);
            sin_on_q     <= sine(theta_i[PhaseW-1-:10]);
            theta_mid_q  <= theta_mid;
            step_state_q <= StepOnI;
          end
        end
        StepOnI: begin
          cos_mid_q    <= sine(theta_mid_q[PhaseW-1-:10] + 10'd256);
          sin_mid_q    <= sine(theta_mid_q[PhaseW-1-:10]);
          step_state_q <= StepOnQ;
        end
        StepOnQ: begin
          d_q.i        <= rot_real;
          step_state_q <= StepMidI;
        end
        StepMidI: begin
          d_q.q        <= rot_imag;
          step_state_q <= StepMidQ;
        end
        StepMidQ: begin
          md_q.i       <= rot_real;
          step_state_q <= StepMidLast;
        end
        StepMidLast: begin
          md_q.q       <= rot_imag;
          step_state_q <= StepDecide;
        end
        StepDecide: begin
          ui_neg_q     <= ui_neg;
          uq_neg_q     <= uq_neg;
          error_q      <= error_value;
          step_state_q <= StepScale;
        end
        StepScale: begin
          step_state_q <= StepLoop;
        end
        StepLoop: begin
          step_state_q <= StepUpdate;
        end
        StepUpdate: begin
          nu_q         <= nu_next;
          theta_part_q <= theta_i + PhaseW'(mul1_p_i <<< 4);
          step_state_q <= StepTheta;
        end
        default: begin
          theta_q      <= theta_part_q + nu_q;
          step_done_q  <= 1'b1;
          step_state_q <= StepIdle;
        end
      endcase
    end
  end

  assign step_done_o = step_done_q;
  assign d_o         = d_q;
  assign md_o        = md_q;
  assign ui_neg_o    = ui_neg_q;
  assign uq_neg_o    = uq_neg_q;

  // FREQUENCY ESTIMATE ACCUMULATION

  typedef enum logic [2:0] {
    EstIdle,
    EstReal,
    EstImag,
    EstLast,   // imaginary product of the last lag
    EstDrain,  // low half of its sum into R, the high half lands in EstShift
    EstShift
  } est_state_e;

  est_state_e              est_state_q;
  iq_t                     v_q;
  logic       [  LagW-1:0] lag_q;

  logic       [IndexW-3:0] symbol;
  logic       [IndexW-3:0] freq_offset;
  logic       [IndexW-3:0] phase_offset;
  logic                    on_symbol;
  logic                    in_freq;
  logic                    in_phase;
  iq_t                     past;

  assign symbol = w_index_i[IndexW-1:2];
  assign freq_offset = symbol - (fast ? (IndexW - 2)'(66) : (IndexW - 2)'(38));
  assign phase_offset = symbol - (fast ? (IndexW - 2)'(111) : (IndexW - 2)'(80));
  assign on_symbol = w_valid_i && (w_index_i[1:0] == 2'b00);
  assign in_freq = on_symbol && (freq_offset < (IndexW - 2)'(Window));
  assign in_phase = on_symbol && (phase_offset < (IndexW - 2)'(PhaseSymbols));
  assign past = recent_i[lag_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_state_q <= EstIdle;
      v_q         <= '0;
      lag_q       <= '0;
    end else begin
      case (est_state_q)
        // The first 16 symbols of the window only fill the delay line
        EstIdle: begin
          if (in_freq) begin
            v_q   <= w_i;
            lag_q <= '0;
            if (freq_offset < (IndexW - 2)'(Lags)) begin
              est_state_q <= EstShift;
            end else begin
              est_state_q <= EstReal;
            end
          end
        end
        EstReal: begin
          est_state_q <= EstImag;
        end
        EstImag: begin
          lag_q <= lag_q + 1'b1;
          if (lag_q == LagW'(Lags - 1)) begin
            est_state_q <= EstLast;
          end else begin
            est_state_q <= EstReal;
          end
        end
        EstLast: begin
          est_state_q <= EstDrain;
        end
        EstDrain: begin
          est_state_q <= EstShift;
        end
        default: begin
          est_state_q <= EstIdle;
        end
      endcase
    end
  end

  // The real product of a lag is taken while its imaginary one is asked for, and that one with the
  // next lag's real product. Each pair of products is summed in one cycle and added to R in the next.
  logic signed [32:0] pair_sum_q;  // products of two 16-bit values fit in 32 bits
  logic               pair_valid_q;
  logic               pair_real_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_real_q  <= 1'b0;
    end else begin
      pair_valid_q <= 1'b0;
      if (est_state_q == EstLast || (est_state_q == EstReal && lag_q != '0)) begin
        pair_valid_q <= 1'b1;
        pair_real_q  <= 1'b0;
      end else if (est_state_q == EstImag) begin
        pair_valid_q <= 1'b1;
        pair_real_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (est_state_q == EstImag) begin
      pair_sum_q <= 33'(mul0_p_i) + 33'(mul1_p_i);
    end else begin
      pair_sum_q <= 33'(mul0_p_i) - 33'(mul1_p_i);
    end
  end

  // A pair sum goes into R in two halves on consecutive cycles, the low half first with its carry
  localparam int unsigned LowW = 21;
  localparam int unsigned HighW = RSumW - LowW;

  logic                    high_valid_q;
  logic                    high_real_q;
  logic                    carry_q;
  logic signed [HighW-1:0] high_add_q;
  logic        [   LowW:0] low_re_sum;
  logic        [   LowW:0] low_im_sum;
  logic signed [HighW-1:0] high_re_sum;
  logic signed [HighW-1:0] high_im_sum;

  assign low_re_sum  = {1'b0, r_re_i[LowW-1:0]} + {1'b0, pair_sum_q[LowW-1:0]};
  assign low_im_sum  = {1'b0, r_im_i[LowW-1:0]} + {1'b0, pair_sum_q[LowW-1:0]};
  assign high_re_sum = r_re_i[RSumW-1:LowW] + high_add_q + HighW'(carry_q);
  assign high_im_sum = r_im_i[RSumW-1:LowW] + high_add_q + HighW'(carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_valid_q <= 1'b0;
      high_real_q  <= 1'b0;
      carry_q      <= 1'b0;
      high_add_q   <= '0;
    end else begin
      high_valid_q <= pair_valid_q;
      high_real_q  <= pair_real_q;
      carry_q      <= pair_real_q ? low_re_sum[LowW] : low_im_sum[LowW];
      high_add_q   <= HighW'(pair_sum_q >>> LowW);
    end
  end

  always_comb begin
    r_we_o = pair_valid_q || high_valid_q;
    r_re_o = r_re_i;
    r_im_o = r_im_i;
    if (pair_valid_q && pair_real_q) begin
      r_re_o[LowW-1:0] = low_re_sum[LowW-1:0];
    end else if (pair_valid_q) begin
      r_im_o[LowW-1:0] = low_im_sum[LowW-1:0];
    end
    if (high_valid_q && high_real_q) begin
      r_re_o[AccW-1:LowW] = (AccW - LowW)'(high_re_sum);
    end else if (high_valid_q) begin
      r_im_o[AccW-1:LowW] = (AccW - LowW)'(high_im_sum);
    end
  end

  assign recent_we_o = (est_state_q == EstShift);
  assign recent_o[0] = v_q;
  for (genvar lag = 1; lag < Lags; lag++) begin : g_recent
    assign recent_o[lag] = recent_i[lag-1];
  end

  assign est_busy_o = (est_state_q != EstIdle);

  // Phase sum, from MF samples held for a cycle so that the sum does not follow the MF rounding
  logic phase_we_q;
  iq_t  phase_w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_we_q <= 1'b0;
    end else begin
      phase_we_q <= in_phase;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_phase) begin
      phase_w_q <= w_i;
    end
  end

  assign p_we_o = phase_we_q;
  assign p_re_o = p_re_i + SumW'(phase_w_q.i);
  assign p_im_o = p_im_i + SumW'(phase_w_q.q);

  // ESTIMATES AT THE JOB END

  logic              loop_start;
  logic [PhaseW-1:0] theta_start;

  cbd_carrier_estimate u_estimate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fast_i        (fast),
      .quadrature_i  (quadrature),
      .offset_i      (offset_q),
      .r_re_i        (r_re_i),
      .r_im_i        (r_im_i),
      .p_re_i        (p_re_i),
      .p_im_i        (p_im_i),
      .finish_start_i(finish_start_i),
      .freq_end_i    (freq_end_i),
      .phase_end_i   (phase_end_i),
      .finish_done_o (finish_done_o),
      .freq_we_o     (freq_we_o),
      .freq_delta_o  (freq_delta_o),
      .loop_start_o  (loop_start),
      .gain_o        (gain_o),
      .theta_start_o (theta_start),
      .timing_start_i(timing_start_i),
      .ci_i          (ci_i),
      .cq_i          (cq_i),
      .si_i          (si_i),
      .sq_i          (sq_i),
      .timing_done_o (timing_done_o),
      .timing_set_o  (timing_set_o),
      .tau_step_o    (tau_step_o),
      .theta_step_o  (theta_step_o)
  );

  assign loop_start_o = loop_start;

  // Theta follows the last step, or the start phase at the loop start
  assign theta_o      = loop_start ? theta_start : theta_q;
  assign nu_o         = loop_start ? '0 : nu_q;

  logic unused_bits;
  assign unused_bits = ^{theta_mid_q[PhaseW-11:0], mul0_p_i[MulPW-1:32], mul1_p_i[MulPW-1:32]};

  // MULTIPLIER REQUESTS

  // The operands are registers, loaded in the state before the one that issues them
  logic                    req_q;
  logic signed [MulAW-1:0] a0_q;
  logic signed [MulBW-1:0] b0_q;
  logic signed [MulAW-1:0] a1_q;
  logic signed [MulBW-1:0] b1_q;
  iq_t                     next_past;

  assign next_past = recent_i[lag_q+1'b1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
      a0_q  <= '0;
      b0_q  <= '0;
      a1_q  <= '0;
      b1_q  <= '0;
    end else begin
      req_q <= 1'b0;
      case (step_state_q)
        StepIdle: begin
          if (step_start_i) begin
            req_q <= 1'b1;
            a0_q  <= MulAW'(on_i.i);
            b0_q  <= MulBW'(sine(theta_i[PhaseW-1-:10] + 10'd256));
            a1_q  <= MulAW'(on_i.q);
            b1_q  <= MulBW'(sine(theta_i[PhaseW-1-:10]));
          end else if (est_state_q == EstIdle && in_freq && freq_offset >= (IndexW - 2)'(Lags)) begin
            req_q <= 1'b1;
            a0_q  <= MulAW'(w_i.i);
            b0_q  <= MulBW'(recent_i[0].i);
            a1_q  <= MulAW'(w_i.q);
            b1_q  <= MulBW'(recent_i[0].q);
          end else if (est_state_q == EstReal) begin
            req_q <= 1'b1;
            a0_q  <= MulAW'(v_q.q);
            b0_q  <= MulBW'(past.i);
            a1_q  <= MulAW'(v_q.i);
            b1_q  <= MulBW'(past.q);
          end else if (est_state_q == EstImag && lag_q != LagW'(Lags - 1)) begin
            req_q <= 1'b1;
            a0_q  <= MulAW'(v_q.i);
            b0_q  <= MulBW'(next_past.i);
            a1_q  <= MulAW'(v_q.q);
            b1_q  <= MulBW'(next_past.q);
          end
        end
        StepOnI: begin
          req_q <= 1'b1;
          a0_q  <= MulAW'(on_i.q);
          b0_q  <= MulBW'(cos_on_q);
          a1_q  <= MulAW'(on_i.i);
          b1_q  <= MulBW'(sin_on_q);
        end
        StepOnQ: begin
          req_q <= 1'b1;
          a0_q  <= MulAW'(mid_i.i);
          b0_q  <= MulBW'(cos_mid_q);
          a1_q  <= MulAW'(mid_i.q);
          b1_q  <= MulBW'(sin_mid_q);
        end
        StepMidI: begin
          req_q <= 1'b1;
          a0_q  <= MulAW'(mid_i.q);
          b0_q  <= MulBW'(cos_mid_q);
          a1_q  <= MulAW'(mid_i.i);
          b1_q  <= MulBW'(sin_mid_q);
        end
        StepScale: begin
          req_q <= 1'b1;
          a0_q  <= MulAW'(sat16(ec_wide));
          b0_q  <= MulBW'(gains_i.ki);
          a1_q  <= MulAW'(sat16(ec_wide));
          b1_q  <= MulBW'(gains_i.kp);
        end
        default: ;
      endcase
    end
  end

  assign mul_req_o = req_q;
  assign mul0_a_o  = a0_q;
  assign mul0_b_o  = b0_q;
  assign mul1_a_o  = a1_q;
  assign mul1_b_o  = b1_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  step_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_start_i |-> step_state_q == StepIdle && est_state_q == EstIdle)
  else $error("cbd_carrier: step started while busy");

  finish_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_start_i |-> est_state_q == EstIdle)
  else $error("cbd_carrier: estimate finish started while frequency products accumulate");

  estimate_not_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   est_state_q != EstIdle |-> step_state_q == StepIdle)
  else $error("cbd_carrier: estimate accumulation overlaps a step");

  no_sample_while_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_freq |-> est_state_q == EstIdle)
  else $error("cbd_carrier: frequency symbol arrived while the previous one is accumulating");

  phase_sum_before_finish_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   finish_start_i |-> !phase_we_q && !in_phase)
  else $error("cbd_carrier: estimate finish started before the phase sum is complete");
`endif

endmodule
