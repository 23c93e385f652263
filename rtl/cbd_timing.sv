// Farrow interpolation, normalization, zero-crossing timing detector and timing loop update.

module cbd_timing #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type iq_t = cbd_pkg::iq_t,
    parameter type gains_t = cbd_pkg::gains_t,
    parameter int unsigned MulAW = 25,
    parameter int unsigned MulBW = 17,
    parameter int unsigned KeptSamples = 8,  // MF samples carried from one job to the next
    localparam int unsigned MulPW = MulAW + MulBW,
    localparam int unsigned IndexW = 16,
    localparam int unsigned MfW = cbd_pkg::MfW
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    // Job
    input logic job_start_i,
    input logic [IndexW-1:0] j_first_i,
    input cbd_pkg::rate_e rate_i,
    input cbd_pkg::mode_e mode_i,
    input iq_t kept_i[KeptSamples],  // oldest first
    output iq_t kept_o[KeptSamples],
    // MF samples of the job, in order
    input logic w_valid_i,
    input iq_t w_i,
    // Loop state
    input logic [31:0] tau_i,
    input logic signed [23:0] iota_i,
    input logic tracking_i,  // UW lock seen before this job
    input logic timed_i,  // timing set before this job
    input logic [cbd_pkg::GainW-1:0] gain_i,
    input gains_t gains_i,
    // Interpolation of a step
    input logic interp_start_i,
    output logic interp_done_o,
    output iq_t on_o,  // normalized on-time value
    output iq_t mid_o,  // normalized midpoint value
    // Detector and loop update of a step
    input logic update_start_i,
    input logic et_zero_i,  // et is zero in this step
    input logic signed [MfW-1:0] mdi_i,
    input logic signed [MfW-1:0] q_term_i,  // mdq for QPSK, the previous dq for OQPSK
    input logic ui_prev_neg_i,
    input logic ui_neg_i,
    input logic uq_prev_neg_i,
    input logic uq_neg_i,
    output logic update_done_o,
    output logic [31:0] tau_o,
    output logic signed [23:0] iota_o,
    // Shared multipliers
    output logic mul_req_o,
    output logic signed [MulAW-1:0] mul0_a_o,
    output logic signed [MulBW-1:0] mul0_b_o,
    output logic signed [MulAW-1:0] mul1_a_o,
    output logic signed [MulBW-1:0] mul1_b_o,
    input logic signed [MulPW-1:0] mul0_p_i,
    input logic signed [MulPW-1:0] mul1_p_i
);

  localparam int unsigned JobOutputs = cbd_pkg::JobSamples / 4;
  localparam int unsigned SlotW = $clog2(JobOutputs + 1);
  localparam int unsigned Taps = 6;  // w[n-3] to w[n+2]
  localparam int unsigned Stages = 5;  // three Horner steps, the 1/6 scaling and the gain
  localparam int unsigned StageW = $clog2(2 * Stages + 2);
  localparam int unsigned ThirdQ16 = 10923;
  localparam int unsigned IotaW = 24;
  localparam int unsigned TermW = 20;  // c2, c1 and x6 stay within 12 times a sample
  localparam int unsigned Terms = 6;
  localparam int unsigned EtW = 16;

  // HELPERS

  function automatic logic signed [MfW-1:0] round16_sat(logic signed [MulPW-1:0] value);
    logic signed [MulPW-1:0] rounded;
    rounded = (value + (MulPW'(1) <<< 15)) >>> 16;
    if (rounded > MulPW'(2 ** (MfW - 1) - 1)) begin
      return MfW'(2 ** (MfW - 1) - 1);
    end else if (rounded < -MulPW'(2 ** (MfW - 1))) begin
      return MfW'(-(2 ** (MfW - 1)));
    end
    return rounded[MfW-1:0];
  endfunction

  // JOB SAMPLES

  iq_t               job_q     [JobOutputs];
  logic [ SlotW-1:0] written_q;
  logic [IndexW-1:0] j_first_q;
  logic              fast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      j_first_q <= '0;
      fast_q    <= 1'b0;
    end else if (job_start_i) begin
      written_q <= '0;
      j_first_q <= j_first_i;
      fast_q    <= (rate_i == cbd_pkg::Rate4800);
    end else if (w_valid_i) begin
      written_q <= written_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_valid_i && !job_start_i) begin
      job_q[written_q[SlotW-2:0]] <= w_i;
    end
  end

  // Newest samples of the job stay for the next one
  for (genvar slot = 0; slot < KeptSamples; slot++) begin : g_kept
    assign kept_o[slot] = fast_q ? job_q[JobOutputs-KeptSamples+slot] : job_q[slot];
  end

  // Samples outside the kept samples and this job's read as zero
  function automatic iq_t sample_at(logic [IndexW-1:0] index);
    logic [IndexW-1:0] offset;
    offset = index - (j_first_q - IndexW'(KeptSamples));
    if (offset < IndexW'(KeptSamples)) begin
      return kept_i[offset[$clog2(KeptSamples)-1:0]];
    end else if (offset < IndexW'(KeptSamples) + IndexW'(written_q)) begin
      return job_q[offset[$clog2(JobOutputs)-1:0]-$clog2(JobOutputs)'(KeptSamples)];
    end
    return '0;
  endfunction

  // INTERPOLATION

  typedef enum logic {
    InterpIdle,
    InterpMultiply
  } interp_state_e;

  interp_state_e              interp_state_q;
  logic          [StageW-1:0] stage_q;
  iq_t                        tap_q          [Taps];  // w[n-3] to w[n+2]
  iq_t                        on_q;
  iq_t                        mid_q;
  logic                       interp_done_q;

  logic          [IndexW-1:0] base;
  logic          [      15:0] mu;

  assign base = tau_i[31:16];
  assign mu   = tau_i[15:0];

  // Farrow terms of one component from x[n-1] to x[n+2]
  typedef struct packed {
    logic signed [MulAW-1:0] c3;
    logic signed [MulAW-1:0] c2;
    logic signed [MulAW-1:0] c1;
    logic signed [MulAW-1:0] x6;
  } farrow_t;

  function automatic farrow_t farrow_terms(logic signed [MfW-1:0] xm1, logic signed [MfW-1:0] x0,
                                           logic signed [MfW-1:0] xp1, logic signed [MfW-1:0] xp2);
    farrow_t                 terms;
    logic signed [MulAW-1:0] am1;
    logic signed [MulAW-1:0] a0;
    logic signed [MulAW-1:0] ap1;
    logic signed [MulAW-1:0] ap2;
    am1      = MulAW'(xm1);
    a0       = MulAW'(x0);
    ap1      = MulAW'(xp1);
    ap2      = MulAW'(xp2);
    terms.c3 = -am1 + 3 * a0 - 3 * ap1 + ap2;
    terms.c2 = 3 * am1 - 6 * a0 + 3 * ap1;
    terms.c1 = -2 * am1 - 3 * a0 + 6 * ap1 - ap2;
    terms.x6 = 6 * a0;
    return terms;
  endfunction

  // The multiplier operands are registers, loaded a cycle ahead of their issue. Stage s from 1 to
  // 10 issues Horner step (s - 1) / 2 of pass (s - 1) mod 2. Stage s from 2 to 11 takes the product
  // issued in stage s - 2, which is the same pass as the next issue, and loads its next operands.
  // Stages 0 and 1 load the first operands of the two passes.
  logic take_second;  // midpoint pass
  logic [2:0] take_sub;
  logic issue_q;
  logic signed [EtW-1:0] et_sat;  // et of the loop update
  logic signed [MulAW-1:0] a_i_q;  // operands of the next issue
  logic signed [MulAW-1:0] a_q_q;
  logic signed [MulBW-1:0] b_i_q;
  logic signed [MulBW-1:0] b_q_q;
  logic signed [TermW-1:0] queue_i_q[Terms];  // c2, c1 and x6 of both passes in take order
  logic signed [TermW-1:0] queue_q_q[Terms];
  farrow_t terms_on_i;
  farrow_t terms_on_q;
  farrow_t terms_mid_i;
  farrow_t terms_mid_q;

  assign take_second = stage_q[0];
  assign take_sub    = 3'((stage_q - StageW'(2)) >> 1);

  assign terms_on_i  = farrow_terms(tap_q[2].i, tap_q[3].i, tap_q[4].i, tap_q[5].i);
  assign terms_on_q  = farrow_terms(tap_q[2].q, tap_q[3].q, tap_q[4].q, tap_q[5].q);
  assign terms_mid_i = farrow_terms(tap_q[0].i, tap_q[1].i, tap_q[2].i, tap_q[3].i);
  assign terms_mid_q = farrow_terms(tap_q[0].q, tap_q[1].q, tap_q[2].q, tap_q[3].q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interp_state_q <= InterpIdle;
      stage_q        <= '0;
      issue_q        <= 1'b0;
      queue_i_q      <= '{default: '0};
      queue_q_q      <= '{default: '0};
      a_i_q          <= '0;
      a_q_q          <= '0;
      b_i_q          <= '0;
      b_q_q          <= '0;
      on_q           <= '0;
      mid_q          <= '0;
      interp_done_q  <= 1'b0;
    end else begin
      interp_done_q <= 1'b0;
      issue_q       <= 1'b0;
      if (update_start_i) begin
        a_i_q <= MulAW'(et_sat);
        a_q_q <= MulAW'(et_sat);
        b_i_q <= MulBW'(gains_i.ki);
        b_q_q <= MulBW'(gains_i.kp);
      end
      case (interp_state_q)
        InterpIdle: begin
          if (interp_start_i) begin
            interp_state_q <= InterpMultiply;
            stage_q        <= '0;
          end
        end
        default: begin
          stage_q <= stage_q + 1'b1;
          issue_q <= (stage_q < StageW'(2 * Stages));
          if (stage_q == '0) begin
            queue_i_q <= '{
                TermW'(terms_on_i.c2),
                TermW'(terms_mid_i.c2),
                TermW'(terms_on_i.c1),
                TermW'(terms_mid_i.c1),
                TermW'(terms_on_i.x6),
                TermW'(terms_mid_i.x6)
            };
            queue_q_q <= '{
                TermW'(terms_on_q.c2),
                TermW'(terms_mid_q.c2),
                TermW'(terms_on_q.c1),
                TermW'(terms_mid_q.c1),
                TermW'(terms_on_q.x6),
                TermW'(terms_mid_q.x6)
            };
            a_i_q <= terms_on_i.c3;
            a_q_q <= terms_on_q.c3;
            b_i_q <= MulBW'(mu);
            b_q_q <= MulBW'(mu);
          end else if (stage_q == StageW'(1)) begin
            a_i_q <= terms_mid_i.c3;
            a_q_q <= terms_mid_q.c3;
          end else if (take_sub < 3'd3) begin
            a_i_q <= MulAW'(mul0_p_i >>> 16) + MulAW'(queue_i_q[0]);
            a_q_q <= MulAW'(mul1_p_i >>> 16) + MulAW'(queue_q_q[0]);
            for (int term = 0; term < Terms - 1; term++) begin
              queue_i_q[term] <= queue_i_q[term+1];
              queue_q_q[term] <= queue_q_q[term+1];
            end
            b_i_q <= (take_sub == 3'd2) ? MulBW'(ThirdQ16) : MulBW'(mu);
            b_q_q <= (take_sub == 3'd2) ? MulBW'(ThirdQ16) : MulBW'(mu);
          end else if (take_sub == 3'd3) begin
            a_i_q <= MulAW'(gain_i);
            a_q_q <= MulAW'(gain_i);
            b_i_q <= MulBW'(round16_sat(mul0_p_i));
            b_q_q <= MulBW'(round16_sat(mul1_p_i));
          end else if (take_second) begin
            mid_q.i <= round16_sat(mul0_p_i);
            mid_q.q <= round16_sat(mul1_p_i);
          end else begin
            on_q.i <= round16_sat(mul0_p_i);
            on_q.q <= round16_sat(mul1_p_i);
          end
          // The midpoint value lands a cycle after done, two cycles before the carrier reads it
          if (stage_q == StageW'(2 * Stages)) begin
            interp_done_q <= 1'b1;
          end
          if (stage_q == StageW'(2 * Stages + 1)) begin
            interp_state_q <= InterpIdle;
          end
        end
      endcase
    end
  end

  // The window is read once per step, tau and the samples do not move during it
  always_ff @(posedge clk_i) begin
    if (interp_state_q == InterpIdle && interp_start_i) begin
      for (int tap = 0; tap < Taps; tap++) begin
        tap_q[tap] <= sample_at(base + IndexW'(tap) - IndexW'(3));
      end
    end
  end

  assign interp_done_o = interp_done_q;
  assign on_o          = on_q;
  assign mid_o         = mid_q;

  // TIMING DETECTOR AND LOOP

  logic                    update_busy_q;  // gains times et on the multipliers
  logic                    update_take_q;  // products ready
  logic                    update_sum_q;  // iota and the rest of the tau sum ready
  logic        [     31:0] tau_part_q;
  logic                    update_done_q;
  logic        [     31:0] tau_q;
  logic signed [IotaW-1:0] iota_q;

  logic signed [  EtW+1:0] et_sum;
  logic signed [  EtW+1:0] term_i;
  logic signed [  EtW+1:0] term_q;
  logic                    quadrature;

  // t(a, b) = (a - b) / 2 picks +x, -x or nothing
  function automatic logic signed [EtW+1:0] zero_crossing(logic signed [MfW-1:0] value,
                                                          logic prev_neg, logic cur_neg);
    if (prev_neg == cur_neg) begin
      return '0;
    end
    return cur_neg ? (EtW + 2)'(value) : -(EtW + 2)'(value);
  endfunction

  assign quadrature = Cfg.enable_qpsk && (mode_i == cbd_pkg::ModeQpsk ||
                                          mode_i == cbd_pkg::ModeOqpsk);
  assign term_i = zero_crossing(mdi_i, ui_prev_neg_i, ui_neg_i);
  assign term_q = quadrature ? zero_crossing(q_term_i, uq_prev_neg_i, uq_neg_i) : '0;
  // The detector is not applied until the timing is set, so tau moves by exactly a symbol and iota
  // stays at zero
  assign et_sum = (et_zero_i || !timed_i) ? '0 : term_i + term_q;

  always_comb begin
    if (et_sum > (EtW + 2)'(2 ** (EtW - 1) - 1)) begin
      et_sat = EtW'(2 ** (EtW - 1) - 1);
    end else if (et_sum < -(EtW + 2)'(2 ** (EtW - 1))) begin
      et_sat = EtW'(-(2 ** (EtW - 1)));
    end else begin
      et_sat = et_sum[EtW-1:0];
    end
  end

  logic signed [32:0] integral_step;
  logic signed [32:0] proportional_step;
  logic signed [IotaW:0] iota_sum;
  logic signed [IotaW-1:0] iota_next;

  // et * Kit and et * Kpt fit in 33 bits, so the rounding and the shifts work on those alone
  logic signed [32:0] integral_product;
  logic signed [32:0] proportional_product;

  assign integral_product = mul0_p_i[32:0];
  assign proportional_product = mul1_p_i[32:0];
  assign integral_step = (integral_product + 33'sd32768) >>> 16;
  assign proportional_step = tracking_i ? (proportional_product >>> 10) : (proportional_product >>> 8);
  assign iota_sum = (IotaW + 1)'(iota_i) + (IotaW + 1)'(integral_step);

  // The integrator stays at zero until the UW is found
  always_comb begin
    if (!tracking_i) begin
      iota_next = iota_i;
    end else if (iota_sum > (IotaW + 1)'(2 ** (IotaW - 1) - 1)) begin
      iota_next = IotaW'(2 ** (IotaW - 1) - 1);
    end else if (iota_sum < -(IotaW + 1)'(2 ** (IotaW - 1))) begin
      iota_next = IotaW'(-(2 ** (IotaW - 1)));
    end else begin
      iota_next = iota_sum[IotaW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_busy_q <= 1'b0;
      update_take_q <= 1'b0;
      update_sum_q  <= 1'b0;
      tau_part_q    <= '0;
      update_done_q <= 1'b0;
      tau_q         <= '0;
      iota_q        <= '0;
    end else begin
      update_done_q <= 1'b0;
      update_take_q <= update_busy_q;
      update_sum_q  <= update_take_q;
      if (update_start_i) begin
        update_busy_q <= 1'b1;
      end else if (update_busy_q) begin
        update_busy_q <= 1'b0;
      end else if (update_take_q) begin
        iota_q     <= iota_next;
        tau_part_q <= tau_i + 32'h0004_0000 + 32'(proportional_step);
      end else if (update_sum_q) begin
        update_done_q <= 1'b1;
        tau_q         <= tau_part_q + 32'(iota_q);
      end
    end
  end

  assign update_done_o = update_done_q;
  assign tau_o         = tau_q;
  assign iota_o        = iota_q;

  logic unused_bits;
  assign unused_bits = ^{integral_step[32:IotaW+1], proportional_step[32], mul0_p_i[MulPW-1:33],
                         mul1_p_i[MulPW-1:33]};

  // MULTIPLIER REQUESTS

  assign mul_req_o = issue_q || update_busy_q;
  assign mul0_a_o = a_i_q;
  assign mul0_b_o = b_i_q;
  assign mul1_a_o = a_q_q;
  assign mul1_b_o = b_q_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  interp_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   interp_start_i |-> interp_state_q == InterpIdle && !update_busy_q && !update_take_q && !update_sum_q)
  else $error("cbd_timing: interpolation started while busy");

  update_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_start_i |-> interp_state_q == InterpIdle && !update_busy_q && !update_take_q && !update_sum_q)
  else $error("cbd_timing: loop update started while busy");

  job_samples_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_i |-> written_q < SlotW'(JobOutputs))
  else $error("cbd_timing: more MF samples than a job holds");

  untimed_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_done_q && !timed_i |-> tau_q == tau_i + 32'h0004_0000 && iota_q == '0)
  else $error("cbd_timing: tau moved by other than a symbol before the timing was set");

  window_in_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   interp_start_i |-> base + IndexW'(2) < j_first_q + IndexW'(written_q))
  else $error("cbd_timing: step started before w[n+2] exists");
`endif

endmodule
