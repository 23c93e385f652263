// Back stage: matched filter, estimates, interpolation and loops, with context state in SRAM.

module cbd_back #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type token_t = cbd_pkg::token_t,
    parameter type front_beat_t = cbd_pkg::front_beat_t,
    parameter type back_beat_t = cbd_pkg::back_beat_t,
    parameter type freq_update_t = cbd_pkg::freq_update_t,
    parameter type iq_t = cbd_pkg::iq_t,
    parameter type gains_t = cbd_pkg::gains_t,
    parameter type loop_cfg_t = cbd_pkg::loop_cfg_t,
    localparam int unsigned CtxW = cbd_pkg::CtxW
) (
    input  logic                    clk_i,
    input  logic                    free_clk_i,          // feeds the bank gates
    input  logic                    test_en_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,              // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    // Tokens and decimated samples from the front
    input  logic                    beat_valid_i,
    output logic                    beat_ready_o,
    input  front_beat_t             beat_i,
    // Tokens, symbols and job ends to frame sync
    output logic                    beat_valid_o,
    input  logic                    beat_ready_i,
    output back_beat_t              beat_o,
    // DDS correction to the front
    output logic                    freq_update_o,
    output freq_update_t            freq_update_data_o,
    // UW lock from frame sync
    input  logic                    lock_i,
    input  logic         [CtxW-1:0] lock_ctx_i,
    output logic                    busy_o,
    output logic                    active_o
);

  import cbd_pkg::*;

  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned IndexW = 16;
  localparam int unsigned KeptSamples = 8;
  localparam int unsigned Lags = 16;
  localparam int unsigned StartW = 20;  // low bits of the start sample, enough for the job index
  localparam int unsigned JobW = StartW - 6;
  localparam int unsigned MaxSteps = 8;  // loop steps in one job
  localparam int unsigned WordW = 64;
  localparam int unsigned WordsPerCtx = 32;
  localparam int unsigned WordIdxW = $clog2(WordsPerCtx);
  localparam int unsigned RamDepth = Contexts * WordsPerCtx;

  // CONTEXT STATE

  localparam int unsigned BaseWords = 10;
  localparam int unsigned EstWords = 11;
  localparam int unsigned AcqWords = 2;  // timing sums, over the first estimate words
  localparam int unsigned TimingSumW = 24;
  localparam int unsigned LoopCfgW = $bits(loop_cfg_t);
  localparam int unsigned IqW = $bits(iq_t);
  localparam int unsigned BaseBits = StartW + 4 + LoopCfgW + PhaseW + 1 + 32 + 24 + PhaseW + 32 +
                                     GainW + SymbolW + 2 + 2 * MfW + KeptSamples * IqW + 1;
  localparam int unsigned EstBits = Lags * IqW + 2 * 64 + 2 * 19;
  localparam int unsigned AcqBits = 4 * TimingSumW + 32;

  // Word 0 holds the fields needed to plan the rest of the load
  typedef struct packed {
    logic [BaseWords*WordW-BaseBits-1:0] pad;
    iq_t [KeptSamples-1:0]               kept;         // MF samples before the job, oldest in [0]
    logic signed [MfW-1:0]               di_prev;
    logic signed [MfW-1:0]               dq_prev;
    logic                                uq_prev_neg;
    logic                                ui_prev_neg;
    logic [SymbolW-1:0]                  step;
    logic [GainW-1:0]                    gain;
    logic signed [31:0]                  nu;
    logic [PhaseW-1:0]                   theta;
    logic signed [23:0]                  iota;
    logic [31:0]                         tau;
    logic                                timed;        // timing set
    logic                                loop_on;
    logic [PhaseW-1:0]                   freq;         // DDS word in use
    loop_cfg_t                           loops;
    logic                                hist_valid;
    rate_e                               rate;
    mode_e                               mode;
    logic [StartW-1:0]                   start;
  } base_t;

  typedef struct packed {
    logic [EstWords*WordW-EstBits-1:0] pad;
    logic signed [18:0]                p_im;
    logic signed [18:0]                p_re;
    logic signed [63:0]                r_im;
    logic signed [63:0]                r_re;
    iq_t [Lags-1:0]                    recent;  // v[k-1] in [0]
  } est_t;

  // Until the timing is set the estimate words are free, and the first of them hold the sums
  typedef struct packed {
    logic signed [31:0]           nu_saved;  // nu0, nu at the last close
    logic signed [TimingSumW-1:0] sq;
    logic signed [TimingSumW-1:0] si;
    logic signed [TimingSumW-1:0] cq;
    logic signed [TimingSumW-1:0] ci;
  } acq_t;

  typedef struct packed {
    est_t  est;
    base_t base;
  } state_t;

  if ($bits(base_t) != BaseWords * WordW || $bits(est_t) != EstWords * WordW) begin : g_layout_error
    $error("cbd_back: state layout does not fill whole words");
  end

  if ($bits(acq_t) != AcqWords * WordW) begin : g_acq_layout_error
    $error("cbd_back: timing sums do not fill whole words");
  end

  state_t state_q;

  // CONTROL

  typedef enum logic [3:0] {
    StIdle,
    StInitStore,
    StToken,
    StLoad,
    StFilter,
    StFinish,
    StStepCheck,
    StInterp,
    StCarrier,
    StUpdate,
    StEmit,
    StTiming,
    StJobEnd,
    StStore
  } state_e;

  state_e                    st_q;
  token_t                    tok_q;
  logic       [WordIdxW-1:0] word_q;  // next RAM word
  logic                      rdata_due_q;
  logic       [WordIdxW-1:0] rdata_word_q;
  logic                      word0_seen_q;
  logic                      planned_q;
  logic                      est_job_q;
  logic                      freq_end_q;
  logic                      phase_end_q;
  logic       [  IndexW-1:0] j_last_q;
  logic                      tracking_q;
  logic       [         3:0] steps_q;
  logic       [        31:0] step_tau_q;
  logic       [ SymbolW-1:0] step_index_q;
  logic                      close_q;  // a step closed a timing window
  logic                      step_first_q;  // the step gives no symbol
  back_beat_t                symbol_q;
  logic       [Contexts-1:0] locked_q;

  logic                      out_valid_q;
  back_beat_t                out_q;
  logic                      out_free;

  assign out_free = !out_valid_q || beat_ready_i;

  // Burst settings
  logic  fast;
  mode_e mode;
  logic  oqpsk;

  assign fast = (state_q.base.rate == Rate4800);
  always_comb begin
    mode = ModeBpsk;
    if (Cfg.enable_qpsk && (state_q.base.mode == ModeQpsk || state_q.base.mode == ModeOqpsk)) begin
      mode = state_q.base.mode;
    end
  end
  assign oqpsk = (mode == ModeOqpsk);

  // Job plan from word 0
  logic [  JobW-1:0] job;
  logic [IndexW-1:0] j_first;
  logic [IndexW-1:0] j_last;
  logic [IndexW-1:0] freq_first;
  logic [IndexW-1:0] freq_last;
  logic [IndexW-1:0] phase_first;
  logic [IndexW-1:0] phase_last;
  logic [IndexW-1:0] loop_start;

  assign job = JobW'((tok_q.start[StartW-1:0] - state_q.base.start) >> 6);
  assign j_first = fast ? IndexW'({job, 4'd0}) : IndexW'({job, 3'd0});
  assign j_last = j_first + (fast ? IndexW'(15) : IndexW'(7));
  assign freq_first = fast ? IndexW'(4 * 66) : IndexW'(4 * 38);
  assign freq_last = freq_first + IndexW'(4 * 31);
  assign phase_first = fast ? IndexW'(4 * 111) : IndexW'(4 * 80);
  assign phase_last = phase_first + IndexW'(4 * 7);
  assign loop_start = fast ? IndexW'(4 * 120) : IndexW'(4 * 90);

  // LOOP DATAPATH

  logic                          mf_start;
  logic                          mf_busy;
  logic                          mf_done;
  logic                          mf_z_valid;
  logic                          mf_z_ready;
  logic                          w_valid;
  logic                          interp_start;
  logic                          interp_done;
  logic                          step_start;
  logic                          step_done;
  iq_t                           d;
  iq_t                           md;
  logic                          ui_neg;
  logic                          uq_neg;
  logic        [     PhaseW-1:0] theta_next;
  logic signed [           31:0] nu_next;
  logic                          update_start;
  logic                          update_done;
  logic        [           31:0] tau_next;
  logic signed [           23:0] iota_next;
  iq_t         [KeptSamples-1:0] kept_out;
  iq_t         [       Lags-1:0] recent_out;
  logic                          recent_we;
  logic signed [           63:0] r_re_next;
  logic signed [           63:0] r_im_next;
  logic                          r_we;
  logic signed [           18:0] p_re_next;
  logic signed [           18:0] p_im_next;
  logic                          p_we;
  logic                          finish_start;
  logic                          finish_done;
  logic                          freq_we;
  logic        [     PhaseW-1:0] freq_delta;
  logic                          loop_begin;
  logic        [      GainW-1:0] gain_start;
  logic                          timing_start;
  logic                          timing_done;
  logic                          timing_set;
  logic signed [           31:0] tau_step;
  logic        [     PhaseW-1:0] theta_step;
  acq_t                          acq;
  acq_t                          acq_next;
  acq_t                          acq_closed;  // sums cleared, nu saved

  assign acq = acq_t'(state_q.est[AcqBits-1:0]);

  assign mf_z_valid = beat_valid_i && beat_i.is_data && (st_q != StIdle);

  cbd_back_datapath #(
      .Cfg        (Cfg),
      .iq_t       (iq_t),
      .gains_t    (gains_t),
      .loop_cfg_t (loop_cfg_t),
      .KeptSamples(KeptSamples),
      .Lags       (Lags)
  ) u_datapath (
      .clk_i         (clk_i),
      .free_clk_i    (free_clk_i),
      .test_en_i     (test_en_i),
      .rst_ni        (rst_ni),
      .job_start_i   (mf_start),
      .ctx_i         (tok_q.ctx),
      .rate_i        (state_q.base.rate),
      .mode_i        (mode),
      .hist_valid_i  (state_q.base.hist_valid),
      .j_first_i     (j_first),
      .tracking_i    (tracking_q),
      .timed_i       (state_q.base.timed),
      .loops_i       (state_q.base.loops),
      .z_valid_i     (mf_z_valid),
      .z_ready_o     (mf_z_ready),
      .z_i           (beat_i.value),
      .mf_busy_o     (mf_busy),
      .mf_done_o     (mf_done),
      .w_valid_o     (w_valid),
      .kept_i        (state_q.base.kept),
      .kept_o        (kept_out),
      .tau_i         (state_q.base.tau),
      .iota_i        (state_q.base.iota),
      .gain_i        (state_q.base.gain),
      .theta_i       (state_q.base.theta),
      .nu_i          (state_q.base.nu),
      .step_i        (state_q.base.step),
      .ui_prev_neg_i (state_q.base.ui_prev_neg),
      .uq_prev_neg_i (state_q.base.uq_prev_neg),
      .dq_prev_i     (state_q.base.dq_prev),
      .interp_start_i(interp_start),
      .interp_done_o (interp_done),
      .step_start_i  (step_start),
      .step_done_o   (step_done),
      .d_o           (d),
      .md_o          (md),
      .ui_neg_o      (ui_neg),
      .uq_neg_o      (uq_neg),
      .theta_o       (theta_next),
      .nu_o          (nu_next),
      .update_start_i(update_start),
      .update_done_o (update_done),
      .tau_o         (tau_next),
      .iota_o        (iota_next),
      .recent_i      (state_q.est.recent),
      .recent_o      (recent_out),
      .recent_we_o   (recent_we),
      .r_re_i        (state_q.est.r_re),
      .r_im_i        (state_q.est.r_im),
      .r_re_o        (r_re_next),
      .r_im_o        (r_im_next),
      .r_we_o        (r_we),
      .p_re_i        (state_q.est.p_re),
      .p_im_i        (state_q.est.p_im),
      .p_re_o        (p_re_next),
      .p_im_o        (p_im_next),
      .p_we_o        (p_we),
      .finish_start_i(finish_start),
      .freq_end_i    (freq_end_q),
      .phase_end_i   (phase_end_q),
      .finish_done_o (finish_done),
      .freq_we_o     (freq_we),
      .freq_delta_o  (freq_delta),
      .loop_start_o  (loop_begin),
      .gain_o        (gain_start),
      .timing_start_i(timing_start),
      .ci_i          (acq.ci),
      .cq_i          (acq.cq),
      .si_i          (acq.si),
      .sq_i          (acq.sq),
      .timing_done_o (timing_done),
      .timing_set_o  (timing_set),
      .tau_step_o    (tau_step),
      .theta_step_o  (theta_step)
  );

  // STATE RAM

  logic                ram_en;
  logic                ram_we;
  logic [   WordW-1:0] ram_rdata;
  logic [   WordW-1:0] ram_wdata;
  logic [WordIdxW-1:0] words;  // words of this job's load and store
  logic                acquiring;

  // The flags come from word 2 and have landed before the first word past the base is due
  assign acquiring = state_q.base.loop_on && !state_q.base.timed;
  always_comb begin
    if (est_job_q) begin
      words = WordIdxW'(BaseWords + EstWords);
    end else if (acquiring) begin
      words = WordIdxW'(BaseWords + AcqWords);
    end else begin
      words = WordIdxW'(BaseWords);
    end
  end

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    case (st_q)
      StLoad:  ram_en = (word_q < words) || !planned_q;
      StInitStore: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      StStore: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      default: ;
    endcase
  end

  always_comb begin
    ram_wdata = '0;
    for (int word = 0; word < BaseWords + EstWords; word++) begin
      if (word_q == WordIdxW'(word)) begin
        ram_wdata = state_q[word*WordW+:WordW];
      end
    end
  end

  cbd_sram_1p #(
      .Depth(RamDepth),
      .Width(WordW)
  ) u_state (
      .clk_i     (clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i (test_en_i),
      .en_i      (ram_en),
      .we_i      (ram_we),
      .addr_i    ({tok_q.ctx, word_q}),
      .wdata_i   (ram_wdata),
      .rdata_o   (ram_rdata)
  );

  // SEQUENCE

  logic step_due;
  logic [IndexW:0] step_reach;  // n + 2

  assign step_reach = {1'b0, state_q.base.tau[31:16]} + (IndexW + 1)'(2);
  assign step_due = state_q.base.loop_on && (steps_q < 4'(MaxSteps)) &&
                    (step_reach <= {1'b0, j_last_q});

  assign mf_start = (st_q == StLoad) && word0_seen_q && !planned_q;
  assign finish_start = (st_q == StFilter) && mf_done;
  assign interp_start = (st_q == StStepCheck) && step_due;
  assign step_start = (st_q == StInterp) && interp_done;
  assign update_start = (st_q == StCarrier) && step_done;
  assign timing_start = (st_q == StStepCheck) && !step_due && close_q;

  always_comb begin
    acq_closed          = '0;
    acq_closed.nu_saved = state_q.base.nu;
  end

  // Alternating sums of the window, (-1)^k times the derotated on-time and midpoint values
  always_comb begin
    acq_next = acq;
    if (state_q.base.step[0]) begin
      acq_next.ci = acq.ci - TimingSumW'(d.i);
      acq_next.cq = acq.cq - TimingSumW'(d.q);
      acq_next.si = acq.si - TimingSumW'(md.i);
      acq_next.sq = acq.sq - TimingSumW'(md.q);
    end else begin
      acq_next.ci = acq.ci + TimingSumW'(d.i);
      acq_next.cq = acq.cq + TimingSumW'(d.q);
      acq_next.si = acq.si + TimingSumW'(md.i);
      acq_next.sq = acq.sq + TimingSumW'(md.q);
    end
  end

  // Initial state of a burst
  state_t init_state;

  always_comb begin
    init_state            = '0;
    init_state.base.start = beat_i.tok.start[StartW-1:0];
    init_state.base.mode  = beat_i.tok.cfg.mode;
    init_state.base.rate  = beat_i.tok.cfg.rate;
    init_state.base.loops = beat_i.tok.cfg.loops;
    init_state.base.freq  = beat_i.tok.freq;
  end

  // Symbol beat of the step
  back_beat_t symbol_beat;

  always_comb begin
    symbol_beat       = '0;
    symbol_beat.kind  = BackSymbol;
    symbol_beat.tok   = tok_q;
    symbol_beat.index = step_index_q;
    symbol_beat.tau   = step_tau_q;
    symbol_beat.timed = state_q.base.timed;
    symbol_beat.value = d;
    if (oqpsk) begin
      symbol_beat.value.i = state_q.base.di_prev;
      symbol_beat.value.q = md.q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q         <= StIdle;
      tok_q        <= '0;
      word_q       <= '0;
      rdata_due_q  <= 1'b0;
      rdata_word_q <= '0;
      word0_seen_q <= 1'b0;
      planned_q    <= 1'b0;
      est_job_q    <= 1'b0;
      freq_end_q   <= 1'b0;
      phase_end_q  <= 1'b0;
      j_last_q     <= '0;
      tracking_q   <= 1'b0;
      steps_q      <= '0;
      step_tau_q   <= '0;
      step_index_q <= '0;
      close_q      <= 1'b0;
      step_first_q <= 1'b0;
      symbol_q     <= '0;
      locked_q     <= '0;
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      state_q      <= '0;
    end else begin
      rdata_due_q <= 1'b0;

      if (beat_valid_o && beat_ready_i) begin
        out_valid_q <= 1'b0;
      end

      // Lock pulses count from the context's next job
      if (lock_i) begin
        locked_q[lock_ctx_i] <= 1'b1;
      end

      // Load data lands one cycle after its read
      if (rdata_due_q) begin
        for (int word = 0; word < BaseWords + EstWords; word++) begin
          if (rdata_word_q == WordIdxW'(word)) begin
            state_q[word*WordW+:WordW] <= ram_rdata;
          end
        end
        if (rdata_word_q == '0) begin
          word0_seen_q <= 1'b1;
        end
      end

      // Estimator and loop updates from the subunits
      if (recent_we) begin
        state_q.est.recent <= recent_out;
      end
      if (r_we) begin
        state_q.est.r_re <= r_re_next;
        state_q.est.r_im <= r_im_next;
      end
      if (p_we) begin
        state_q.est.p_re <= p_re_next;
        state_q.est.p_im <= p_im_next;
      end
      if (freq_we) begin
        state_q.base.freq <= state_q.base.freq + freq_delta;
      end
      if (loop_begin) begin
        state_q.base.theta       <= theta_next;
        state_q.base.nu          <= '0;
        state_q.base.gain        <= gain_start;
        state_q.base.tau         <= {loop_start, 16'd0};
        state_q.base.iota        <= '0;
        state_q.base.step        <= '0;
        state_q.base.ui_prev_neg <= 1'b0;
        state_q.base.uq_prev_neg <= 1'b0;
        state_q.base.dq_prev     <= '0;
        state_q.base.di_prev     <= '0;
        state_q.base.loop_on     <= 1'b1;
        state_q.est[AcqBits-1:0] <= '0;
      end
      if (step_done) begin
        state_q.base.theta <= theta_next;
        state_q.base.nu    <= nu_next;
      end
      if (update_done) begin
        state_q.base.tau         <= tau_next;
        state_q.base.iota        <= iota_next;
        state_q.base.step        <= state_q.base.step + 1'b1;
        state_q.base.ui_prev_neg <= ui_neg;
        // Without QPSK the Q decision and the OQPSK values stay zero and fall away in synthesis
        state_q.base.uq_prev_neg <= Cfg.enable_qpsk && uq_neg;
        state_q.base.dq_prev     <= Cfg.enable_qpsk ? d.q : '0;
        state_q.base.di_prev     <= Cfg.enable_qpsk ? d.i : '0;
        if (!state_q.base.timed) begin
          state_q.est[AcqBits-1:0] <= acq_next;
          close_q                  <= close_q || (state_q.base.step[3:0] == 4'hf);
        end
      end

      case (st_q)
        StIdle: begin
          word_q       <= '0;
          word0_seen_q <= 1'b0;
          planned_q    <= 1'b0;
          est_job_q    <= 1'b0;
          if (beat_valid_i) begin
            tok_q <= beat_i.tok;
            if (beat_i.tok.kind == TokInit) begin
              // Init wins over a lock pulse of the same context in the same cycle
              locked_q[beat_i.tok.ctx] <= 1'b0;
              state_q                  <= init_state;
              est_job_q                <= 1'b1;
              st_q                     <= StInitStore;
            end else if (beat_i.tok.kind == TokJob && !beat_i.tok.void_job) begin
              tracking_q <= locked_q[beat_i.tok.ctx] || (lock_i && lock_ctx_i == beat_i.tok.ctx);
              st_q       <= StLoad;
            end else begin
              st_q <= StToken;
            end
          end
        end

        StInitStore: begin
          word_q <= word_q + 1'b1;
          if (word_q == WordIdxW'(BaseWords + EstWords - 1)) begin
            st_q <= StToken;
          end
        end

        StToken: begin
          if (out_free) begin
            out_valid_q <= 1'b1;
            out_q       <= '0;
            out_q.kind  <= BackToken;
            out_q.tok   <= tok_q;
            st_q        <= StIdle;
          end
        end

        StLoad: begin
          if (ram_en) begin
            rdata_due_q  <= 1'b1;
            rdata_word_q <= word_q;
            word_q       <= word_q + 1'b1;
          end
          // The plan follows from word 0, read two cycles before
          if (mf_start) begin
            planned_q <= 1'b1;
            j_last_q <= j_last;
            est_job_q   <= (j_last >= freq_first && j_first <= freq_last) ||
                           (j_last >= phase_first && j_first <= phase_last);
            freq_end_q <= (freq_last >= j_first && freq_last <= j_last);
            phase_end_q <= (phase_last >= j_first && phase_last <= j_last);
            steps_q <= '0;
            close_q <= 1'b0;
          end
          if (planned_q && !ram_en && !rdata_due_q) begin
            st_q <= StFilter;
          end
        end

        StFilter: begin
          if (mf_done) begin
            st_q <= StFinish;
          end
        end

        StFinish: begin
          if (finish_done) begin
            st_q <= StStepCheck;
          end
        end

        StStepCheck: begin
          if (step_due) begin
            step_tau_q <= state_q.base.tau;
            step_index_q <= state_q.base.step + (oqpsk ? SymbolW'(fast ? 119 : 89)
                                                       : SymbolW'(fast ? 120 : 90));
            step_first_q <= oqpsk && (state_q.base.step == '0);
            st_q <= StInterp;
          end else if (close_q) begin
            st_q <= StTiming;
          end else begin
            st_q <= StJobEnd;
          end
        end

        // The corrections go to the state stored for the next job. A set restores nu from the
        // close before, and nu0 then takes the nu of this close as it was before the restore.
        StTiming: begin
          if (timing_done) begin
            if (timing_set) begin
              state_q.base.tau   <= state_q.base.tau - tau_step;
              state_q.base.theta <= state_q.base.theta + theta_step;
              state_q.base.nu    <= acq.nu_saved;
              state_q.base.timed <= 1'b1;
            end
            state_q.est[AcqBits-1:0] <= acq_closed;
            close_q <= 1'b0;
            st_q <= StJobEnd;
          end
        end

        StInterp: begin
          if (interp_done) begin
            st_q <= StCarrier;
          end
        end

        // The symbol is taken before the update moves the previous decisions on
        StCarrier: begin
          if (step_done) begin
            symbol_q <= symbol_beat;
            st_q     <= StUpdate;
          end
        end

        StUpdate: begin
          if (update_done) begin
            steps_q <= steps_q + 1'b1;
            if (step_first_q) begin
              st_q <= StStepCheck;
            end else if (out_free) begin
              out_valid_q <= 1'b1;
              out_q       <= symbol_q;
              st_q        <= StStepCheck;
            end else begin
              st_q <= StEmit;
            end
          end
        end

        StEmit: begin
          if (out_free) begin
            out_valid_q <= 1'b1;
            out_q       <= symbol_q;
            st_q        <= StStepCheck;
          end
        end

        StJobEnd: begin
          if (out_free) begin
            out_valid_q             <= 1'b1;
            out_q                   <= '0;
            out_q.kind              <= BackJobEnd;
            out_q.tok               <= tok_q;
            out_q.freq              <= state_q.base.freq;
            state_q.base.kept       <= kept_out;
            state_q.base.hist_valid <= 1'b1;
            word_q                  <= '0;
            st_q                    <= StStore;
          end
        end

        default: begin
          word_q <= word_q + 1'b1;
          if (word_q == words - 1'b1) begin
            st_q <= StIdle;
          end
        end
      endcase
    end
  end

  // OUTPUTS

  assign beat_ready_o             = (st_q == StIdle) || mf_z_ready;
  assign beat_valid_o             = out_valid_q;
  assign beat_o                   = out_q;
  assign busy_o                   = (st_q != StIdle) || out_valid_q;
  assign active_o                 = busy_o || mf_busy || freq_we;

  assign freq_update_o            = freq_we;
  assign freq_update_data_o.ctx   = tok_q.ctx;
  assign freq_update_data_o.delta = freq_delta;

  // ASSERTIONS

`ifndef SYNTHESIS
  out_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("cbd_back: output beat dropped or changed before ready");

  in_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ))
  else $error("cbd_back: input beat dropped or changed before ready");

  token_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && st_q == StIdle |-> !beat_i.is_data)
  else $error("cbd_back: data beat without a job token");

  data_in_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && beat_ready_o && st_q != StIdle |-> beat_i.is_data)
  else $error("cbd_back: token beat inside a job's data");

  back_quiet_a :
  assert property (@(posedge free_clk_i) disable iff (!rst_ni)
                   !active_o && !beat_valid_i && !lock_i |->
                   !ram_en && !beat_valid_o && !freq_update_o ##1 !active_o)
  else $error("cbd_back: work while the active term and every input valid are low");

  samples_after_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid |-> st_q == StFilter)
  else $error("cbd_back: MF sample before the context state is loaded");

  steps_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steps_q <= 4'(MaxSteps))
  else $error("cbd_back: more than %0d steps in a job", MaxSteps);

  filter_only_in_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mf_busy |-> st_q inside {StLoad, StFilter})
  else $error("cbd_back: matched filter busy outside a job");

  close_before_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timing_start |-> !state_q.base.timed)
  else $error("cbd_back: timing window closed after the timing was set");

  window_starts_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_done && !state_q.base.timed && state_q.base.step[3:0] == '0 |->
                   acq.ci == '0 && acq.cq == '0 && acq.si == '0 && acq.sq == '0)
  else $error("cbd_back: timing window starts from sums that were not cleared");

  // The timing sums share the estimate words, which the estimator must leave once the loops run
  estimate_before_loops_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   recent_we || r_we || p_we |-> !state_q.base.loop_on)
  else $error("cbd_back: estimator write over the timing sums");

  timed_only_on_symbols_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && beat_o.kind != BackSymbol |-> !beat_o.timed)
  else $error("cbd_back: timed flag on a beat that is not a symbol");

  freq_update_at_job_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) freq_update_o |-> st_q == StFinish)
  else $error("cbd_back: frequency update outside the job end");
`endif

endmodule
