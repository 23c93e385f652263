// Frequency, phase, amplitude and timing estimates at the job end, with the CORDIC and the divider.

module cbd_carrier_estimate #(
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
    input logic fast_i,  // 4,800 baud
    input logic quadrature_i,  // QPSK or OQPSK
    input logic offset_i,  // OQPSK
    input logic signed [AccW-1:0] r_re_i,
    input logic signed [AccW-1:0] r_im_i,
    input logic signed [SumW-1:0] p_re_i,
    input logic signed [SumW-1:0] p_im_i,
    input logic finish_start_i,
    input logic freq_end_i,  // the job holds the last frequency symbol
    input logic phase_end_i,  // the job holds the last phase symbol
    output logic finish_done_o,
    output logic freq_we_o,
    output logic [PhaseW-1:0] freq_delta_o,
    output logic loop_start_o,
    output logic [GainW-1:0] gain_o,
    output logic [PhaseW-1:0] theta_start_o,
    // Timing estimate from the alternating sums of a window
    input logic timing_start_i,
    input logic signed [TimingSumW-1:0] ci_i,
    input logic signed [TimingSumW-1:0] cq_i,
    input logic signed [TimingSumW-1:0] si_i,
    input logic signed [TimingSumW-1:0] sq_i,
    output logic timing_done_o,
    output logic timing_set_o,
    output logic signed [31:0] tau_step_o,  // subtracted from tau
    output logic [PhaseW-1:0] theta_step_o  // added to theta
);

  localparam int unsigned CordicInW = 24;
  localparam int unsigned CordicWorkW = 27;
  localparam int unsigned AngleW = 20;
  localparam int unsigned FitW = 23;  // R is scaled into this signed width
  localparam logic [31:0] GainNumerator = 32'd3536390726;
  localparam int unsigned ScaleK = 7710;  // 4,800 baud, half of it at 2,400
  localparam int unsigned MagSumW = CordicWorkW + 1;
  localparam logic signed [MagSumW-1:0] TimingThreshold = MagSumW'(107921);  // Tt, BPSK and QPSK
  localparam logic signed [MagSumW-1:0] TimingThresholdOqpsk = MagSumW'(76314);
  localparam logic [AngleW-2:0] QpskDirection = (AngleW - 1)'(1) << 17;  // u0, an eighth of a turn
  localparam logic signed [31:0] StepLimit = 32'sd131072;  // two MF samples in tau

  // Smallest signed width that holds the value
  function automatic logic [6:0] signed_width(logic signed [AccW-1:0] value);
    logic [6:0] width;
    width = 7'd1;
    for (int bit_index = 0; bit_index < AccW - 1; bit_index++) begin
      if (value[bit_index] != value[AccW-1]) begin
        width = 7'(bit_index + 2);
      end
    end
    return width;
  endfunction

  typedef enum logic [3:0] {
    FinIdle,
    FinFreqWidth,
    FinFreqFit,
    FinFreqStart,
    FinFreqAngle,
    FinFreqScale,
    FinPhaseAngle,
    FinPhaseDivide,
    FinTimingFirst,
    FinTimingAlpha,
    FinTimingBeta,
    FinDone
  } fin_state_e;

  fin_state_e                    fin_state_q;
  logic                          cordic_start;
  logic signed [  CordicInW-1:0] cordic_x;
  logic signed [  CordicInW-1:0] cordic_y;
  logic                          cordic_busy;
  logic                          cordic_done;
  logic        [     AngleW-1:0] angle;
  logic signed [CordicWorkW-1:0] magnitude;
  logic                          divide_start;
  logic                          divide_done;
  logic                          divide_busy;
  logic        [      GainW-1:0] quotient;
  logic        [CordicWorkW-1:0] divisor;
  logic        [     PhaseW-1:0] delta_q;
  logic        [      GainW-1:0] gain_q;
  logic        [     PhaseW-1:0] theta_start_q;
  logic                          freq_we_q;
  logic                          loop_start_q;
  logic                          finish_done_q;

  // R scaled into 23 bits, the shift and the scaled values each in a cycle of their own
  logic        [            6:0] width_re;
  logic        [            6:0] width_im;
  logic        [            6:0] width_max;
  logic        [            6:0] shift;
  logic        [            6:0] shift_q;
  logic signed [       AccW-1:0] scaled_re;
  logic signed [       AccW-1:0] scaled_im;
  logic signed [  CordicInW-1:0] fit_re_q;
  logic signed [  CordicInW-1:0] fit_im_q;

  assign width_re = signed_width(r_re_i);
  assign width_im = signed_width(r_im_i);
  assign width_max = (width_re > width_im) ? width_re : width_im;
  assign shift = (width_max > 7'(FitW)) ? width_max - 7'(FitW) : '0;
  assign scaled_re = r_re_i >>> shift_q;
  assign scaled_im = r_im_i >>> shift_q;

  // The timing vectors (CI - SQ, CQ + SI) and (CI + SQ, CQ - SI) share the fit registers, the
  // second loaded as the first enters the CORDIC
  always_ff @(posedge clk_i) begin
    if (fin_state_q == FinFreqWidth) begin
      shift_q <= shift;
    end
    if (fin_state_q == FinFreqFit) begin
      fit_re_q <= CordicInW'(scaled_re);
      fit_im_q <= CordicInW'(scaled_im);
    end
    if (fin_state_q == FinIdle && timing_start_i) begin
      fit_re_q <= ci_i - sq_i;
      fit_im_q <= cq_i + si_i;
    end
    if (fin_state_q == FinTimingFirst) begin
      fit_re_q <= ci_i + sq_i;
      fit_im_q <= cq_i - si_i;
    end
  end

  always_comb begin
    cordic_start = 1'b0;
    cordic_x     = fit_re_q;
    cordic_y     = fit_im_q;
    if (fin_state_q == FinFreqStart || fin_state_q == FinTimingFirst) begin
      cordic_start = 1'b1;
    end else if (fin_state_q == FinTimingAlpha && cordic_done) begin
      cordic_start = 1'b1;
    end else if (fin_state_q == FinIdle && finish_start_i && !freq_end_i && phase_end_i) begin
      cordic_start = 1'b1;
      cordic_x     = CordicInW'(p_re_i);
      cordic_y     = CordicInW'(p_im_i);
    end
  end

  cbd_cordic #(
      .InW       (CordicInW),
      .WorkW     (CordicWorkW),
      .AngleW    (AngleW),
      .Iterations(16)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(cordic_start),
      .x_i    (cordic_x),
      .y_i    (cordic_y),
      .busy_o (cordic_busy),
      .done_o (cordic_done),
      .angle_o(angle),
      .mag_o  (magnitude)
  );

  // Correction rnd(a * K, 8), with a * 3855 taken as the exact half of a * 7710
  logic signed [AngleW+13:0] scaled_angle;
  logic signed [AngleW+13:0] correction;

  assign scaled_angle = (AngleW + 14)'($signed(angle)) * (AngleW + 14)'(ScaleK);
  assign correction = ((fast_i ? scaled_angle : (scaled_angle >>> 1)) + (AngleW + 14)'(128)) >>> 8;

  // The divider takes its operands with the start, in the cycle the CORDIC result appears
  assign divide_start = (fin_state_q == FinPhaseAngle) && cordic_done;
  assign divisor = (magnitude > CordicWorkW'(1)) ? magnitude : CordicWorkW'(1);

  // The quotient saturates at 2^24 - 1 in the divider
  cbd_divider #(
      .DividendW(32),
      .DivisorW (CordicWorkW),
      .QuotientW(GainW)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start),
      .dividend_i(GainNumerator),
      .divisor_i (divisor),
      .busy_o    (divide_busy),
      .done_o    (divide_done),
      .quotient_o(quotient)
  );

  // TIMING ESTIMATE

  logic        [ AngleW-1:0] alpha_q;
  logic signed [MagSumW-1:0] m1_q;
  logic signed [MagSumW-1:0] magnitude_sum;
  logic        [ AngleW-1:0] angle_difference;
  logic        [ AngleW-1:0] angle_sum;
  logic        [ AngleW-2:0] direction;
  logic signed [       31:0] tau_step;
  logic        [ PhaseW-1:0] theta_step;
  logic                      timing_set;
  logic                      timing_done_q;
  logic                      timing_set_q;
  logic signed [       31:0] tau_step_q;
  logic        [ PhaseW-1:0] theta_step_q;

  always_ff @(posedge clk_i) begin
    if (fin_state_q == FinTimingAlpha && cordic_done) begin
      alpha_q <= angle;
      m1_q    <= MagSumW'(magnitude);
    end
  end

  // beta and m2 are the CORDIC outputs of the second vector
  assign magnitude_sum = m1_q + MagSumW'(magnitude);
  assign timing_set = magnitude_sum >= (offset_i ? TimingThresholdOqpsk : TimingThreshold);
  assign angle_difference = alpha_q - angle;
  assign angle_sum = alpha_q + angle;
  assign tau_step = 32'($signed(angle_difference)) >>> 2;
  assign direction = angle_sum[AngleW-1:1] - ((quadrature_i && !offset_i) ? QpskDirection : '0);
  assign theta_step = PhaseW'($signed(direction)) << 12;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_done_q <= 1'b0;
      timing_set_q  <= 1'b0;
      tau_step_q    <= '0;
      theta_step_q  <= '0;
    end else begin
      timing_done_q <= 1'b0;
      if (fin_state_q == FinTimingBeta && cordic_done) begin
        timing_done_q <= 1'b1;
        timing_set_q  <= timing_set;
        tau_step_q    <= tau_step;
        theta_step_q  <= theta_step;
      end
    end
  end

  assign timing_done_o = timing_done_q;
  assign timing_set_o  = timing_set_q;
  assign tau_step_o    = tau_step_q;
  assign theta_step_o  = theta_step_q;

  // SEQUENCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_state_q   <= FinIdle;
      delta_q       <= '0;
      gain_q        <= '0;
      theta_start_q <= '0;
      freq_we_q     <= 1'b0;
      loop_start_q  <= 1'b0;
      finish_done_q <= 1'b0;
    end else begin
      freq_we_q     <= 1'b0;
      loop_start_q  <= 1'b0;
      finish_done_q <= 1'b0;
      case (fin_state_q)
        FinIdle: begin
          if (finish_start_i) begin
            if (freq_end_i) begin
              fin_state_q <= FinFreqWidth;
            end else if (phase_end_i) begin
              fin_state_q <= FinPhaseAngle;
            end else begin
              fin_state_q <= FinDone;
            end
          end else if (timing_start_i) begin
            fin_state_q <= FinTimingFirst;
          end
        end
        FinFreqWidth: begin
          fin_state_q <= FinFreqFit;
        end
        FinFreqFit: begin
          fin_state_q <= FinFreqStart;
        end
        FinFreqStart: begin
          fin_state_q <= FinFreqAngle;
        end
        FinFreqAngle: begin
          if (cordic_done) begin
            fin_state_q <= FinFreqScale;
          end
        end
        FinFreqScale: begin
          delta_q     <= PhaseW'(correction);
          freq_we_q   <= 1'b1;
          fin_state_q <= FinDone;
        end
        FinPhaseAngle: begin
          if (cordic_done) begin
            theta_start_q <= {angle, 12'd0} - (quadrature_i ? 32'h2000_0000 : '0);
            fin_state_q   <= FinPhaseDivide;
          end
        end
        FinPhaseDivide: begin
          if (divide_done) begin
            gain_q       <= quotient;
            loop_start_q <= 1'b1;
            fin_state_q  <= FinDone;
          end
        end
        FinTimingFirst: begin
          fin_state_q <= FinTimingAlpha;
        end
        FinTimingAlpha: begin
          if (cordic_done) begin
            fin_state_q <= FinTimingBeta;
          end
        end
        FinTimingBeta: begin
          if (cordic_done) begin
            fin_state_q <= FinIdle;
          end
        end
        default: begin
          finish_done_q <= 1'b1;
          fin_state_q   <= FinIdle;
        end
      endcase
    end
  end

  assign finish_done_o = finish_done_q;
  assign freq_we_o     = freq_we_q;
  assign freq_delta_o  = delta_q;
  assign loop_start_o  = loop_start_q;
  assign gain_o        = gain_q;
  assign theta_start_o = theta_start_q;

  logic unused_bits;
  assign unused_bits = ^{scaled_re[AccW-1:CordicInW], scaled_im[AccW-1:CordicInW],
                         correction[AngleW+13:PhaseW], angle_sum[0]};

  // ASSERTIONS

`ifndef SYNTHESIS
  finish_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_start_i |-> fin_state_q == FinIdle)
  else $error("cbd_carrier_estimate: estimate finish started while busy");

  one_estimate_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   finish_start_i |-> !(freq_end_i && phase_end_i))
  else $error("cbd_carrier_estimate: both estimates end in one job");

  divider_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_start |-> !divide_busy)
  else $error("cbd_carrier_estimate: divider started while busy");

  timing_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   timing_start_i |-> fin_state_q == FinIdle && !finish_start_i)
  else $error("cbd_carrier_estimate: timing estimate started while busy");

  timing_step_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   timing_done_o |-> tau_step_o >= -StepLimit && tau_step_o <= StepLimit)
  else $error("cbd_carrier_estimate: timing correction beyond two MF samples");

  cordic_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cordic_start |-> !cordic_busy)
  else $error("cbd_carrier_estimate: CORDIC started while busy");
`endif

endmodule
