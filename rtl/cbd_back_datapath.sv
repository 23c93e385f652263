// Loop datapath of the back stage: matched filter, timing, carrier and their shared multipliers.

module cbd_back_datapath #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type iq_t = cbd_pkg::iq_t,
    parameter type gains_t = cbd_pkg::gains_t,
    parameter type loop_cfg_t = cbd_pkg::loop_cfg_t,
    parameter int unsigned KeptSamples = 8,
    parameter int unsigned Lags = 16,
    localparam int unsigned CtxW = cbd_pkg::CtxW,
    localparam int unsigned IndexW = 16,
    localparam int unsigned MfW = cbd_pkg::MfW,
    localparam int unsigned PhaseW = cbd_pkg::PhaseW,
    localparam int unsigned GainW = cbd_pkg::GainW,
    localparam int unsigned SymbolW = cbd_pkg::SymbolW,
    localparam int unsigned TimingSumW = 24
) (
    input logic clk_i,
    input logic free_clk_i,  // feeds the bank gates
    input logic test_en_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    // Job
    input logic job_start_i,
    input logic [CtxW-1:0] ctx_i,
    input cbd_pkg::rate_e rate_i,
    input cbd_pkg::mode_e mode_i,  // BPSK in a build without QPSK
    input logic hist_valid_i,
    input logic [IndexW-1:0] j_first_i,
    input logic tracking_i,
    input logic timed_i,  // timing set before this job
    input loop_cfg_t loops_i,
    // Decimated samples of the job
    input logic z_valid_i,
    output logic z_ready_o,
    input iq_t z_i,
    output logic mf_busy_o,
    output logic mf_done_o,
    output logic w_valid_o,
    // Context state
    input iq_t [KeptSamples-1:0] kept_i,
    output iq_t [KeptSamples-1:0] kept_o,
    input logic [31:0] tau_i,
    input logic signed [23:0] iota_i,
    input logic [GainW-1:0] gain_i,
    input logic [PhaseW-1:0] theta_i,
    input logic signed [31:0] nu_i,
    input logic [SymbolW-1:0] step_i,
    input logic ui_prev_neg_i,
    input logic uq_prev_neg_i,
    input logic signed [MfW-1:0] dq_prev_i,
    // Loop step
    input logic interp_start_i,
    output logic interp_done_o,
    input logic step_start_i,
    output logic step_done_o,
    output iq_t d_o,
    output iq_t md_o,  // derotated midpoint value
    output logic ui_neg_o,
    output logic uq_neg_o,
    output logic [PhaseW-1:0] theta_o,
    output logic signed [31:0] nu_o,
    input logic update_start_i,
    output logic update_done_o,
    output logic [31:0] tau_o,
    output logic signed [23:0] iota_o,
    // Estimator state
    input iq_t [Lags-1:0] recent_i,
    output iq_t [Lags-1:0] recent_o,
    output logic recent_we_o,
    input logic signed [63:0] r_re_i,
    input logic signed [63:0] r_im_i,
    output logic signed [63:0] r_re_o,
    output logic signed [63:0] r_im_o,
    output logic r_we_o,
    input logic signed [18:0] p_re_i,
    input logic signed [18:0] p_im_i,
    output logic signed [18:0] p_re_o,
    output logic signed [18:0] p_im_o,
    output logic p_we_o,
    // Estimates at the job end
    input logic finish_start_i,
    input logic freq_end_i,
    input logic phase_end_i,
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
    output logic [PhaseW-1:0] theta_step_o
);

  localparam int unsigned MulAW = 25;
  localparam int unsigned MulBW = 17;
  localparam int unsigned MulPW = MulAW + MulBW;

  logic oqpsk;

  assign oqpsk = (mode_i == cbd_pkg::ModeOqpsk);

  // SHARED MULTIPLIERS

  logic                    mf_req;
  logic                    tim_req;
  logic                    car_req;
  logic signed [MulAW-1:0] mf_a0;
  logic signed [MulBW-1:0] mf_b0;
  logic signed [MulAW-1:0] mf_a1;
  logic signed [MulBW-1:0] mf_b1;
  logic signed [MulAW-1:0] tim_a0;
  logic signed [MulBW-1:0] tim_b0;
  logic signed [MulAW-1:0] tim_a1;
  logic signed [MulBW-1:0] tim_b1;
  logic signed [MulAW-1:0] car_a0;
  logic signed [MulBW-1:0] car_b0;
  logic signed [MulAW-1:0] car_a1;
  logic signed [MulBW-1:0] car_b1;
  logic signed [MulAW-1:0] mul0_a;
  logic signed [MulBW-1:0] mul0_b;
  logic signed [MulAW-1:0] mul1_a;
  logic signed [MulBW-1:0] mul1_b;
  logic signed [MulPW-1:0] mul0_p;
  logic signed [MulPW-1:0] mul1_p;
  logic signed [MulPW-1:0] mul0_p_q;
  logic signed [MulPW-1:0] mul1_p_q;

  // The subunits take turns. Timing and carrier requests come from flops and select the operands,
  // while the matched filter gets the multipliers otherwise and takes a product only when it may
  // advance, which keeps its hold off this path.
  always_comb begin
    if (car_req) begin
      mul0_a = car_a0;
      mul0_b = car_b0;
      mul1_a = car_a1;
      mul1_b = car_b1;
    end else if (tim_req) begin
      mul0_a = tim_a0;
      mul0_b = tim_b0;
      mul1_a = tim_a1;
      mul1_b = tim_b1;
    end else begin
      mul0_a = mf_a0;
      mul0_b = mf_b0;
      mul1_a = mf_a1;
      mul1_b = mf_b1;
    end
  end
  assign mul0_p = MulPW'(mul0_a) * MulPW'(mul0_b);
  assign mul1_p = MulPW'(mul1_a) * MulPW'(mul1_b);

  // Timing and carrier take the products a cycle late, the matched filter registers its own
  always_ff @(posedge clk_i) begin
    mul0_p_q <= mul0_p;
    mul1_p_q <= mul1_p;
  end

  // MATCHED FILTER

  logic              w_valid;
  logic [IndexW-1:0] w_index;
  iq_t               w;
  logic              est_busy;

  cbd_matched_filter #(
      .Cfg  (Cfg),
      .iq_t (iq_t),
      .MulAW(MulAW),
      .MulBW(MulBW)
  ) u_matched_filter (
      .clk_i       (clk_i),
      .free_clk_i  (free_clk_i),
      .test_en_i   (test_en_i),
      .rst_ni      (rst_ni),
      .start_i     (job_start_i),
      .ctx_i       (ctx_i),
      .rate_i      (rate_i),
      .hist_valid_i(hist_valid_i),
      .j_first_i   (j_first_i),
      .busy_o      (mf_busy_o),
      .done_o      (mf_done_o),
      .z_valid_i   (z_valid_i),
      .z_ready_o   (z_ready_o),
      .z_i         (z_i),
      .w_valid_o   (w_valid),
      .w_index_o   (w_index),
      .w_o         (w),
      .hold_i      (est_busy),
      .mul_req_o   (mf_req),
      .mul0_a_o    (mf_a0),
      .mul0_b_o    (mf_b0),
      .mul1_a_o    (mf_a1),
      .mul1_b_o    (mf_b1),
      .mul0_p_i    (mul0_p),
      .mul1_p_i    (mul1_p)
  );

  assign w_valid_o = w_valid;

  // TIMING

  iq_t md;

  assign md_o = md;

  iq_t                   kept_in   [KeptSamples];
  iq_t                   kept_out  [KeptSamples];
  iq_t                   on_value;
  iq_t                   mid_value;
  logic                  et_zero;
  logic signed [MfW-1:0] q_term;

  for (genvar slot = 0; slot < KeptSamples; slot++) begin : g_kept
    assign kept_in[slot] = kept_i[slot];
    assign kept_o[slot]  = kept_out[slot];
  end

  assign et_zero = (step_i == '0) || (oqpsk && step_i == SymbolW'(1));
  assign q_term  = oqpsk ? dq_prev_i : md.q;

  cbd_timing #(
      .Cfg        (Cfg),
      .iq_t       (iq_t),
      .gains_t    (gains_t),
      .MulAW      (MulAW),
      .MulBW      (MulBW),
      .KeptSamples(KeptSamples)
  ) u_timing (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (job_start_i),
      .j_first_i     (j_first_i),
      .rate_i        (rate_i),
      .mode_i        (mode_i),
      .kept_i        (kept_in),
      .kept_o        (kept_out),
      .w_valid_i     (w_valid),
      .w_i           (w),
      .tau_i         (tau_i),
      .iota_i        (iota_i),
      .tracking_i    (tracking_i),
      .timed_i       (timed_i),
      .gain_i        (gain_i),
      .gains_i       (loops_i.timing),
      .interp_start_i(interp_start_i),
      .interp_done_o (interp_done_o),
      .on_o          (on_value),
      .mid_o         (mid_value),
      .update_start_i(update_start_i),
      .et_zero_i     (et_zero),
      .mdi_i         (md.i),
      .q_term_i      (q_term),
      .ui_prev_neg_i (ui_prev_neg_i),
      .ui_neg_i      (ui_neg_o),
      .uq_prev_neg_i (uq_prev_neg_i),
      .uq_neg_i      (uq_neg_o),
      .update_done_o (update_done_o),
      .tau_o         (tau_o),
      .iota_o        (iota_o),
      .mul_req_o     (tim_req),
      .mul0_a_o      (tim_a0),
      .mul0_b_o      (tim_b0),
      .mul1_a_o      (tim_a1),
      .mul1_b_o      (tim_b1),
      .mul0_p_i      (mul0_p_q),
      .mul1_p_i      (mul1_p_q)
  );

  // CARRIER

  iq_t recent_in [Lags];
  iq_t recent_out[Lags];

  for (genvar lag = 0; lag < Lags; lag++) begin : g_recent
    assign recent_in[lag] = recent_i[lag];
    assign recent_o[lag]  = recent_out[lag];
  end

  cbd_carrier #(
      .Cfg    (Cfg),
      .iq_t   (iq_t),
      .gains_t(gains_t),
      .MulAW  (MulAW),
      .MulBW  (MulBW),
      .Lags   (Lags)
  ) u_carrier (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rate_i        (rate_i),
      .mode_i        (mode_i),
      .theta_i       (theta_i),
      .nu_i          (nu_i),
      .gains_i       (tracking_i ? loops_i.carrier_trk : loops_i.carrier_acq),
      .step_start_i  (step_start_i),
      .on_i          (on_value),
      .mid_i         (mid_value),
      .ec_zero_i     (step_i == '0),
      .ui_prev_neg_i (ui_prev_neg_i),
      .uq_prev_neg_i (uq_prev_neg_i),
      .dq_prev_i     (dq_prev_i),
      .step_done_o   (step_done_o),
      .d_o           (d_o),
      .md_o          (md),
      .ui_neg_o      (ui_neg_o),
      .uq_neg_o      (uq_neg_o),
      .theta_o       (theta_o),
      .nu_o          (nu_o),
      .w_valid_i     (w_valid),
      .w_index_i     (w_index),
      .w_i           (w),
      .est_busy_o    (est_busy),
      .recent_i      (recent_in),
      .recent_o      (recent_out),
      .recent_we_o   (recent_we_o),
      .r_re_i        (r_re_i),
      .r_im_i        (r_im_i),
      .r_re_o        (r_re_o),
      .r_im_o        (r_im_o),
      .r_we_o        (r_we_o),
      .p_re_i        (p_re_i),
      .p_im_i        (p_im_i),
      .p_re_o        (p_re_o),
      .p_im_o        (p_im_o),
      .p_we_o        (p_we_o),
      .finish_start_i(finish_start_i),
      .freq_end_i    (freq_end_i),
      .phase_end_i   (phase_end_i),
      .finish_done_o (finish_done_o),
      .freq_we_o     (freq_we_o),
      .freq_delta_o  (freq_delta_o),
      .loop_start_o  (loop_start_o),
      .gain_o        (gain_o),
      .timing_start_i(timing_start_i),
      .ci_i          (ci_i),
      .cq_i          (cq_i),
      .si_i          (si_i),
      .sq_i          (sq_i),
      .timing_done_o (timing_done_o),
      .timing_set_o  (timing_set_o),
      .tau_step_o    (tau_step_o),
      .theta_step_o  (theta_step_o),
      .mul_req_o     (car_req),
      .mul0_a_o      (car_a0),
      .mul0_b_o      (car_b0),
      .mul1_a_o      (car_a1),
      .mul1_b_o      (car_b1),
      .mul0_p_i      (mul0_p_q),
      .mul1_p_i      (mul1_p_q)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  one_multiplier_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({mf_req, tim_req, car_req}))
  else $error("cbd_back_datapath: two subunits drive the multipliers");
`endif

endmodule
