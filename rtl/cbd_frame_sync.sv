// Frame synchronizer: context state, end of burst and soft values of every context.

module cbd_frame_sync #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type back_beat_t = cbd_pkg::back_beat_t,
    parameter type iq_t = cbd_pkg::iq_t,
    parameter type rec_write_t = cbd_pkg::rec_write_t,
    parameter type header_t = cbd_pkg::header_t,
    localparam int unsigned CtxW = cbd_pkg::CtxW
) (
    input logic clk_i,
    input logic free_clk_i,  // feeds the row gates of the flop RAMs
    input logic test_en_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET

    // BEATS FROM THE BACK STAGE
    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    input  back_beat_t beat_i,

    // UW LOCK TO THE BACK STAGE
    output logic            lock_o,
    output logic [CtxW-1:0] lock_ctx_o,

    // SCHEDULER
    output logic            retire_o,
    output logic [CtxW-1:0] retire_ctx_o,
    output logic            finishing_o,
    output logic [CtxW-1:0] finishing_ctx_o,

    // RECORD UNIT
    output logic                  init_o,
    output logic       [CtxW-1:0] init_ctx_o,
    output logic                  rec_write_o,
    output rec_write_t            rec_write_data_o,
    output logic                  finish_valid_o,
    input  logic                  finish_ready_i,
    output header_t               finish_o,

    output logic busy_o,
    output logic active_o
);

  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam bit QpskOn = Cfg.enable_qpsk;
  localparam bit EsnoOn = Cfg.enable_esn0;
  localparam int unsigned MfW = cbd_pkg::MfW;
  localparam int unsigned SoftW = cbd_pkg::SoftW;
  localparam int unsigned PairW = 2 * SoftW;
  localparam int unsigned PayloadW = cbd_pkg::PayloadW;
  localparam int unsigned PhaseW = cbd_pkg::PhaseW;
  localparam int unsigned EsnoW = cbd_pkg::EsnoW;
  localparam int unsigned CountW = cbd_pkg::CountW;
  localparam int unsigned SymbolW = cbd_pkg::SymbolW;
  localparam int unsigned TsW = CountW + 8;  // timestamp in 1/256 sample
  localparam int unsigned UwLen = 32;
  localparam int unsigned PilotLen = 16;
  localparam int unsigned PosW = $clog2(UwLen);
  localparam int unsigned PilotPosW = $clog2(PilotLen);
  localparam int unsigned BlockW = 8;  // 256 data symbols between pilot blocks
  localparam int SoftMax = 7;
  localparam int SoftMin = -8;
  localparam int unsigned SoftShift = 10;
  localparam int unsigned LevelW = MfW - SoftShift;  // d >>> 10 before the clamp
  localparam int unsigned AlignBit = 2;  // of the search field after lock
  localparam int unsigned WordW = 64;
  localparam int unsigned Words = 10;
  localparam int unsigned WordIdxW = $clog2(Words);
  localparam int unsigned CorrW = 11;
  localparam int unsigned HeldCorrW = 10;  // a held c passed c >= T, so it lies in 0 to 512
  localparam int unsigned StateDepth = (2 ** CtxW) * (2 ** WordIdxW);  // every context index
  localparam int unsigned StateAddrW = $clog2(StateDepth);
  localparam int unsigned StateWordsW = (2 ** WordIdxW) * WordW;  // the state and its unused words

  // Timestamp constants: UW start offsets in MF samples (Q16.16) and filter delays in 1/256 sample
  localparam logic [31:0] UwSpan = 124 << 16;
  localparam logic [31:0] UwSpanOqpsk = 128 << 16;
  localparam logic [31:0] UwSpanSkewed = 130 << 16;  // OQPSK in alignment 1
  localparam int unsigned TsOffsetW = 29;  // tau_uw >> 5 less the delay
  localparam int unsigned TsLowW = TsW / 2;  // the lock adds the offset in two halves
  localparam logic [TsOffsetW-1:0] Delay4800 = 19584;
  localparam logic [TsOffsetW-1:0] Delay2400 = 34944;

  // Tau steps by 2^18 per symbol, so only bits 13:0 of the index reach the slip watch
  localparam int unsigned StepShift = 18;
  localparam int unsigned StepIndexW = 32 - StepShift;
  localparam logic signed [31:0] SlipBound = 32'sd98304;  // 1.5 MF samples

  // TYPES

  typedef logic [PairW-1:0] pair_t;

  // Per-context state, ten RAM words. Word w is bits 64 w + 63 to 64 w.
  typedef struct packed {
    // Word 9
    logic [31-SoftW:0]       watch_spare;
    logic [SoftW-1:0]        before_q;        // soft Q of the beat before the window
    logic [31:0]             slip_reference;  // tau - 2^18 n at lock or the last passed check
    // Word 8
    logic [7:0]              loss_thr;
    logic [11:0]             uw_limit;
    logic [PayloadW-1:0]     payload_len;
    cbd_pkg::mode_e          mode;
    cbd_pkg::rate_e          rate;
    logic [1:0]              segment;
    logic                    locked;
    logic                    finished;
    logic [1:0]              rotation;
    // Until lock {window full, ring position}, from lock on {alignment, rotation at lock}
    logic [PosW:0]           search;
    logic [PayloadW-1:0]     data_count;
    logic                    in_pilot;
    logic [PilotPosW-1:0]    pilot_pos;
    // Word 7
    logic [UwLen-1:0]        uw;
    logic [PilotLen-1:0]     pilot;
    logic [7:0]              uw_thr;
    logic [7:0]              pilot_thr;
    // Words 6 and 5
    logic [PhaseW-1:0]       freq;
    logic signed [EsnoW-1:0] esn0;
    logic                    slip;            // ended at a pilot block at another rotation
    logic                    pilot_due;       // block complete, checked on the next symbol
    logic [5:0]              spare;
    logic [TsW-1:0]          timestamp;       // 256 S0 until lock
    // Word 4, the UW candidate waiting for the next symbol beat
    logic                    held;
    logic                    held_final;      // held at or above the limit, taken next
    logic [HeldCorrW-1:0]    held_corr;
    logic                    held_skewed;
    logic [1:0]              held_rotation;
    logic [31:0]             held_tau;
    logic [MfW-1:0]          held_before_q;   // d Q of the beat before its window
    logic                    held_spare;
    // Words 3 to 0
    pair_t [UwLen-1:0]       window;          // soft pairs {Q, I}, newest in entry 0
  } ctx_state_t;

  typedef enum logic [3:0] {
    StIdle      = 4'd0,
    StLoad      = 4'd1,
    StRun       = 4'd2,
    StSymbol    = 4'd3,
    StCorrelate = 4'd4,
    StDecide    = 4'd5,
    StEsno      = 4'd6,
    StJobEnd    = 4'd7,
    StOverrun   = 4'd8,
    StFinish    = 4'd9,
    StStore     = 4'd10,
    StRotate    = 4'd11,
    StRank      = 4'd12,
    StTake      = 4'd13
  } state_e;

  // ARITHMETIC

  // Takes d >>> 10
  function automatic logic signed [SoftW-1:0] quantize(logic signed [LevelW-1:0] level);
    if (level > LevelW'(SoftMax)) begin
      return SoftW'(SoftMax);
    end else if (level < LevelW'(SoftMin)) begin
      return SoftW'(SoftMin);
    end
    return SoftW'(level);
  endfunction

  // Record values are rotated with ~s for -s, because s stands for s + 1/2. This keeps the range
  // and the sign bit as the decision.
  function automatic logic [PairW-1:0] rotate_soft(logic [1:0] r, logic [PairW-1:0] value);
    logic [SoftW-1:0] i;
    logic [SoftW-1:0] q;
    i = value[SoftW-1:0];
    q = value[PairW-1:SoftW];
    case (r)
      2'd0: return {q, i};
      2'd1: return {~i, q};
      2'd2: return {~q, ~i};
      default: return {i, ~q};
    endcase
  endfunction

  // STATE

  state_e                          state_q;
  state_e                          state_d;
  ctx_state_t                      st_q;
  ctx_state_t                      st_d;
  back_beat_t                      beat_q;
  logic             [    CtxW-1:0] ctx_q;
  logic             [  WordIdxW:0] step_q;  // load and store word counter
  logic             [  WordIdxW:0] step_d;
  cbd_pkg::status_e                status_q;
  cbd_pkg::status_e                status_d;
  logic                            end_pending_q;  // burst ended in this job
  logic                            end_pending_d;
  logic                            init_pending_q;
  logic                            init_pending_d;
  logic                            retire_pending_q;  // token handled, retire after the write-back
  logic                            retire_pending_d;
  logic             [WordIdxW-1:0] load_word;

  logic                            lock_d;
  logic                            retire_d;
  logic                            finishing_d;
  logic                            init_d;
  logic                            rec_write_d;
  rec_write_t                      rec_write_data_d;
  logic                            lock_q;
  logic                            retire_q;
  logic                            finishing_q;
  logic                            init_q;
  logic                            rec_write_q;
  rec_write_t                      rec_write_data_q;

  logic                            beat_take;
  logic                            data_take;  // write the current data symbol
  logic                            qpsk;
  logic                            oqpsk;

  assign qpsk  = QpskOn && (st_q.mode != cbd_pkg::ModeBpsk);
  assign oqpsk = QpskOn && (st_q.mode == cbd_pkg::ModeOqpsk);

  // CONTEXT STATE RAM

  logic                   ram_en;
  logic                   ram_we;
  logic [ StateAddrW-1:0] ram_addr;
  logic [      WordW-1:0] ram_wdata;
  logic [      WordW-1:0] ram_rdata;
  logic [StateWordsW-1:0] st_words;

  // Words past the state read as zeros. The last load step drives these write data with the RAM
  // idle, and a read past the end of st_q would leave them to chance in the netlist.
  assign st_words = StateWordsW'(st_q);

  assign ram_en    = (state_q == StLoad && step_q < (WordIdxW + 1)'(Words)) || state_q == StStore;
  assign ram_we    = (state_q == StStore);
  assign ram_addr  = {ctx_q, step_q[WordIdxW-1:0]};
  assign ram_wdata = st_words[step_q[WordIdxW-1:0]*WordW+:WordW];

  cbd_sram_1p #(
      .Depth(StateDepth),
      .Width(WordW)
  ) u_state_ram (
      .clk_i     (clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i (test_en_i),
      .en_i      (ram_en),
      .we_i      (ram_we),
      .addr_i    (ram_addr),
      .wdata_i   (ram_wdata),
      .rdata_o   (ram_rdata)
  );

  // SOFT VALUES OF THE CURRENT SYMBOL

  // BPSK keeps a zero Q in the window, so its c(1) and c(3) are zero. In OQPSK alignment 1 the
  // pair of a beat is the Q of the beat before and its own I negated, because the half-symbol
  // shift reflects the constellation.
  logic             skewed;
  logic [PairW-1:0] pair;
  logic [PairW-1:0] data_now;  // pair of the data symbol to write
  logic [SoftW-1:0] data_before_q;  // Q of the beat before it
  logic [PairW-1:0] pair_aligned;
  logic [PairW-1:0] pair_rotated;

  assign skewed = st_q.locked && oqpsk && st_q.search[AlignBit];
  assign pair = {
    qpsk ? quantize(beat_q.value.q[MfW-1:SoftShift]) : SoftW'(0),
    quantize(beat_q.value.i[MfW-1:SoftShift])
  };

  // The symbol that triggered a pilot check is written after the check, from the shifted window
  assign data_now = (state_q == StSymbol) ? pair : st_q.window[0];
  assign data_before_q = (state_q == StSymbol) ? st_q.window[0][PairW-1:SoftW] :
      st_q.window[1][PairW-1:SoftW];
  assign pair_aligned = skewed ? {~data_now[SoftW-1:0], data_before_q} : data_now;
  assign pair_rotated = rotate_soft(st_q.rotation, pair_aligned);

  // CORRELATOR

  logic                    uw_found;
  logic signed [CorrW-1:0] uw_corr;
  logic        [      1:0] best;
  logic                    best_skewed;
  logic                    pilot_fail;
  logic                    pilot_slip;

  cbd_sync_correlator u_correlator (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .correlate_i  (state_q == StCorrelate),
      .rotate_i     (state_q == StRotate),
      .rank_i       (state_q == StRank),
      .window_i     (st_q.window),
      .before_q_i   (st_q.before_q),
      .uw_i         (st_q.uw),
      .pilot_i      (st_q.pilot),
      .locked_i     (st_q.locked),
      .qpsk_i       (qpsk),
      .oqpsk_i      (oqpsk),
      .skewed_i     (skewed),
      .rotation_i   (st_q.rotation),
      .uw_thr_i     (st_q.uw_thr),
      .pilot_thr_i  (st_q.pilot_thr),
      .loss_thr_i   (st_q.loss_thr),
      .uw_found_o   (uw_found),
      .uw_corr_o    (uw_corr),
      .uw_rotation_o(best),
      .uw_skewed_o  (best_skewed),
      .pilot_fail_o (pilot_fail),
      .pilot_slip_o (pilot_slip)
  );

  // TIMESTAMP AT LOCK

  // The timestamp of the held candidate is built in place over the steps. The correlate step loads
  // the offset from 256 S0, the rotate step adds the low half with its carry kept in the top bit,
  // and the rank step adds the high half, so the take only selects.
  logic        [          31:0] tau_uw;
  logic        [ TsOffsetW-1:0] tau_scaled;  // in 1/256 sample
  logic        [ TsOffsetW-1:0] delay;
  logic signed [ TsOffsetW-1:0] ts_offset;
  logic        [      TsLowW:0] ts_low;  // with its carry
  logic        [TsW-TsLowW-1:0] ts_high;
  logic        [         TsW:0] ts_q;
  logic        [       TsW-1:0] timestamp;

  assign tau_uw = st_q.held_tau - (!oqpsk ? UwSpan : st_q.held_skewed ? UwSpanSkewed : UwSpanOqpsk);
  assign delay = (st_q.rate == cbd_pkg::Rate4800) ? Delay4800 : Delay2400;
  assign tau_scaled = (st_q.rate == cbd_pkg::Rate4800) ? TsOffsetW'(tau_uw >> 6) :
      TsOffsetW'(tau_uw >> 5);
  assign ts_offset = tau_scaled - delay;
  assign ts_low = {1'b0, st_q.timestamp[TsLowW-1:0]} + {1'b0, ts_q[TsLowW-1:0]};
  assign ts_high = st_q.timestamp[TsW-1:TsLowW] + ts_q[TsW-1:TsLowW] + (TsW - TsLowW)'(ts_q[TsW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_q <= '0;
    end else begin
      if (state_q == StCorrelate) begin
        ts_q <= (TsW + 1)'(ts_offset);
      end else if (state_q == StRotate) begin
        ts_q <= {ts_low[TsLowW], ts_q[TsW-1:TsLowW], ts_low[TsLowW-1:0]};
      end else if (state_q == StRank) begin
        ts_q <= {1'b0, ts_high, ts_q[TsLowW-1:0]};
      end
    end
  end

  assign timestamp = ts_q[TsW-1:0];

  // ES/N0

  // A searched beat is written to the ring once its search has decided, and the beat that takes
  // the UW is not written, so the ring still holds the held window when the estimate reads it.
  // Alignment 1 pairs the oldest I with the Q that the held beat's write replaced, which is kept
  // with the candidate.
  logic                    esno_busy;
  logic                    esno_done;
  logic signed [EsnoW-1:0] esno_result;
  logic        [  MfW-1:0] replaced_q;
  logic                    ring_write;
  logic                    take;  // the held candidate becomes the UW on this beat
  logic                    hold;  // this beat's candidate is held
  logic                    before_due_q;  // replaced Q of the held beat arrives

  if (EsnoOn) begin : g_esno
    logic            esno_start;
    logic [PosW-1:0] ring_pos;
    logic            ring_full;
    logic [PosW-1:0] ring_pos_q;  // ring position of the beat under search
    logic            ring_full_q;

    assign esno_start = (state_q == StDecide) && take;
    assign ring_pos   = (state_q == StSymbol) ? st_q.search[PosW-1:0] : ring_pos_q;
    assign ring_full  = (state_q == StSymbol) ? st_q.search[PosW] : ring_full_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_pos_q  <= '0;
        ring_full_q <= 1'b0;
      end else if (state_q == StSymbol) begin
        ring_pos_q  <= st_q.search[PosW-1:0];
        ring_full_q <= st_q.search[PosW];
      end
    end

    cbd_esn0 #(
        .Cfg (Cfg),
        .iq_t(iq_t)
    ) u_esn0 (
        .clk_i        (clk_i),
        .free_clk_i   (free_clk_i),
        .test_en_i    (test_en_i),
        .rst_ni       (rst_ni),
        .write_i      (ring_write),
        .write_ctx_i  (ctx_q),
        .write_pos_i  (ring_pos),
        .write_full_i (ring_full),
        .write_value_i(beat_q.value),
        .replaced_q_o (replaced_q),
        .start_i      (esno_start),
        .start_ctx_i  (ctx_q),
        .oldest_pos_i (ring_pos_q),
        .before_q_i   (st_q.held_before_q),
        .rotation_i   (st_q.held_rotation),
        .skewed_i     (st_q.held_skewed),
        .qpsk_i       (qpsk),
        .uw_i         (st_q.uw),
        .busy_o       (esno_busy),
        .done_o       (esno_done),
        .esn0_o       (esno_result)
    );
  end else begin : g_no_esno
    assign esno_busy   = 1'b0;
    assign esno_done   = 1'b1;
    assign esno_result = '0;
    assign replaced_q  = '0;
  end

  // SLIP WATCH

  logic        [31:0] beat_reference;  // tau - 2^18 n of the current beat
  logic signed [31:0] deviation;
  logic               slipped;

  assign beat_reference = beat_q.tau - {beat_q.index[StepIndexW-1:0], StepShift'(0)};
  assign deviation = beat_reference - st_q.slip_reference;
  assign slipped = deviation > SlipBound || deviation < -SlipBound;

  // CONTROL

  assign beat_take = beat_valid_i && beat_ready_o;
  assign load_word = step_q[WordIdxW-1:0] - 1'b1;

  always_comb begin
    beat_ready_o = 1'b0;
    if (state_q == StIdle) begin
      beat_ready_o = 1'b1;
    end else if (state_q == StRun) begin
      // A token inside a job is left for the idle state, after the job is written back
      beat_ready_o = !(beat_valid_i && beat_i.kind == cbd_pkg::BackToken);
    end
  end

  always_comb begin
    state_d          = state_q;
    st_d             = st_q;
    step_d           = step_q;
    status_d         = status_q;
    end_pending_d    = end_pending_q;
    init_pending_d   = init_pending_q;
    retire_pending_d = retire_pending_q;
    lock_d           = 1'b0;
    data_take        = 1'b0;
    ring_write       = 1'b0;
    take             = 1'b0;
    hold             = 1'b0;
    retire_d         = 1'b0;
    finishing_d      = 1'b0;
    init_d           = 1'b0;
    rec_write_d      = 1'b0;
    rec_write_data_d = rec_write_data_q;

    case (state_q)
      StIdle: begin
        end_pending_d    = 1'b0;
        init_pending_d   = 1'b0;
        retire_pending_d = 1'b0;
        step_d           = '0;
        if (beat_take) begin
          if (beat_i.kind == cbd_pkg::BackToken && beat_i.tok.kind == cbd_pkg::TokInit) begin
            st_d             = '0;
            st_d.loss_thr    = beat_i.tok.cfg.loss_thr;
            st_d.uw_limit    = beat_i.tok.cfg.uw_limit;
            st_d.payload_len = beat_i.tok.cfg.payload_len;
            st_d.mode        = beat_i.tok.cfg.mode;
            st_d.rate        = beat_i.tok.cfg.rate;
            st_d.segment     = beat_i.tok.cfg.segment;
            st_d.uw          = beat_i.tok.cfg.uw;
            st_d.pilot       = beat_i.tok.cfg.pilot;
            st_d.uw_thr      = beat_i.tok.cfg.uw_thr;
            st_d.pilot_thr   = beat_i.tok.cfg.pilot_thr;
            st_d.freq        = beat_i.tok.freq;
            st_d.timestamp   = {beat_i.tok.start, 8'd0};
            init_pending_d   = 1'b1;
            retire_pending_d = 1'b1;
            state_d          = StStore;
          end else begin
            state_d = StLoad;
          end
        end
      end

      StLoad: begin
        step_d = step_q + 1'b1;
        if (step_q != '0) begin
          st_d[load_word*WordW+:WordW] = ram_rdata;
        end
        if (step_q == (WordIdxW + 1)'(Words)) begin
          step_d = '0;
          case (beat_q.kind)
            cbd_pkg::BackSymbol: state_d = StSymbol;
            cbd_pkg::BackJobEnd: state_d = StJobEnd;
            default: begin
              if (beat_q.tok.kind == cbd_pkg::TokJob && !beat_q.tok.void_job) begin
                state_d = StRun;
              end else begin
                state_d = StOverrun;
              end
            end
          endcase
        end
      end

      StRun: begin
        if (beat_valid_i && beat_i.kind == cbd_pkg::BackToken) begin
          state_d = StStore;
        end else if (beat_take) begin
          state_d = (beat_i.kind == cbd_pkg::BackSymbol) ? StSymbol : StJobEnd;
        end
      end

      StSymbol: begin
        state_d = StRun;
        if (!st_q.finished) begin
          st_d.window   = {st_q.window[UwLen-2:0], pair};
          st_d.before_q = st_q.window[UwLen-1][PairW-1:SoftW];
          if (!st_q.locked) begin
            // A held candidate is still taken or replaced at or above the limit
            if (beat_q.index >= SymbolW'(st_q.uw_limit) && !st_q.held) begin
              st_d.finished = 1'b1;
              status_d      = cbd_pkg::StatusNoUw;
              end_pending_d = 1'b1;
            end else begin
              st_d.search[PosW-1:0] = st_q.search[PosW-1:0] + 1'b1;
              if (st_q.search[PosW-1:0] == PosW'(UwLen - 1)) begin
                st_d.search[PosW] = 1'b1;
              end
              // Beats from before the timing set fill the window unsearched
              if (st_d.search[PosW] && beat_q.timed) begin
                state_d = StCorrelate;
              end else begin
                ring_write = 1'b1;
              end
            end
          end else if (slipped) begin
            // The watch comes ahead of the pilot check, so a trigger beat is tested against the
            // reference from before its check
            st_d.finished = 1'b1;
            status_d      = cbd_pkg::StatusLost;
            end_pending_d = 1'b1;
          end else if (st_q.pilot_due) begin
            state_d = StCorrelate;
          end else if (st_q.in_pilot) begin
            st_d.pilot_pos = st_q.pilot_pos + 1'b1;
            if (st_q.pilot_pos == PilotPosW'(PilotLen - 1)) begin
              st_d.in_pilot  = 1'b0;
              st_d.pilot_due = 1'b1;
            end
          end else begin
            data_take = 1'b1;
          end
        end
      end

      StCorrelate: begin
        state_d = StRotate;
      end

      StRotate: begin
        state_d = StRank;
      end

      StRank: begin
        state_d = StDecide;
      end

      StDecide: begin
        state_d = StRun;
        if (!st_q.locked) begin
          take = st_q.held &&
              (st_q.held_final || !(uw_found && uw_corr > $signed({1'b0, st_q.held_corr})));
          hold = !take && uw_found;
          if (take) begin
            st_d.locked    = 1'b1;
            st_d.rotation  = st_q.held_rotation;
            st_d.search    = (PosW + 1)'({st_q.held_skewed, st_q.held_rotation});
            st_d.timestamp = timestamp;
            lock_d         = 1'b1;
            state_d        = StTake;
          end else begin
            ring_write = 1'b1;
          end
          st_d.held       = hold;
          st_d.held_final = hold && beat_q.index >= SymbolW'(st_q.uw_limit);
          if (hold) begin
            st_d.held_corr     = HeldCorrW'(uw_corr);
            st_d.held_skewed   = best_skewed;
            st_d.held_rotation = best;
            st_d.held_tau      = beat_q.tau;
          end
        end else begin
          // A failed block ends the burst before its trigger symbol is written
          st_d.pilot_due = 1'b0;
          if (pilot_fail) begin
            st_d.finished = 1'b1;
            st_d.slip     = pilot_slip;
            status_d      = cbd_pkg::StatusLost;
            end_pending_d = 1'b1;
          end else begin
            data_take = 1'b1;
          end
        end

        // Slip reference at lock and at every passed check
        if (take || (st_q.locked && !pilot_fail)) begin
          st_d.slip_reference = beat_reference;
        end
      end

      // The taking beat is the first data symbol, written in the rotation and alignment of the UW
      StTake: begin
        data_take = 1'b1;
        state_d   = EsnoOn ? StEsno : StRun;
      end

      StEsno: begin
        if (esno_done) begin
          st_d.esn0 = esno_result;
          state_d   = StRun;
        end
      end

      StJobEnd: begin
        st_d.freq        = beat_q.freq;
        retire_pending_d = 1'b1;
        state_d          = StStore;
      end

      StOverrun: begin
        retire_pending_d = 1'b1;
        state_d          = StStore;
        if (!st_q.finished) begin
          st_d.finished = 1'b1;
          status_d      = cbd_pkg::StatusOverrun;
          end_pending_d = 1'b1;
        end
      end

      // The token is retired as the store ends and the finish can go in that same cycle at the
      // earliest, so the record unit never releases a context with a token in flight. The
      // finishing pulse goes with that retire, because a later one would leave the context
      // eligible for a new job between the two.
      StStore: begin
        step_d = step_q + 1'b1;
        if (step_q == (WordIdxW + 1)'(Words - 1)) begin
          step_d      = '0;
          state_d     = end_pending_q ? StFinish : StIdle;
          retire_d    = retire_pending_q;
          finishing_d = end_pending_q;
          init_d      = init_pending_q;
        end
      end

      StFinish: begin
        if (finish_ready_i) begin
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase

    // The replaced Q returns in the cycle after the held beat's write, which is always spent in
    // the run state, so it reaches the state before any store
    if (before_due_q) begin
      st_d.held_before_q = replaced_q;
    end

    // DATA SYMBOL
    if (data_take) begin
      rec_write_d = 1'b1;
      rec_write_data_d.ctx = ctx_q;
      rec_write_data_d.addr = st_q.data_count;
      rec_write_data_d.data = qpsk ? pair_rotated : {SoftW'(0), pair_rotated[SoftW-1:0]};
      st_d.data_count = st_q.data_count + 1'b1;
      if (st_d.data_count == st_q.payload_len) begin
        st_d.finished = 1'b1;
        status_d      = cbd_pkg::StatusOk;
        end_pending_d = 1'b1;
      end else if (st_d.data_count[BlockW-1:0] == '0) begin
        st_d.in_pilot  = 1'b1;
        st_d.pilot_pos = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      st_q             <= '0;
      beat_q           <= '0;
      ctx_q            <= '0;
      step_q           <= '0;
      status_q         <= cbd_pkg::StatusOk;
      end_pending_q    <= 1'b0;
      init_pending_q   <= 1'b0;
      retire_pending_q <= 1'b0;
      before_due_q     <= 1'b0;
      lock_q           <= 1'b0;
      retire_q         <= 1'b0;
      finishing_q      <= 1'b0;
      init_q           <= 1'b0;
      rec_write_q      <= 1'b0;
      rec_write_data_q <= '0;
    end else begin
      state_q          <= state_d;
      st_q             <= st_d;
      step_q           <= step_d;
      status_q         <= status_d;
      end_pending_q    <= end_pending_d;
      init_pending_q   <= init_pending_d;
      retire_pending_q <= retire_pending_d;
      lock_q           <= lock_d;
      retire_q         <= retire_d;
      finishing_q      <= finishing_d;
      init_q           <= init_d;
      rec_write_q      <= rec_write_d;
      rec_write_data_q <= rec_write_data_d;
      before_due_q     <= hold && EsnoOn;
      if (beat_take) begin
        beat_q <= beat_i;
        if (state_q == StIdle) begin
          ctx_q <= beat_i.tok.ctx;
        end
      end
    end
  end

  // OUTPUTS

  always_comb begin
    finish_o         = '0;
    finish_o.status  = status_q;
    finish_o.mode    = st_q.mode;
    finish_o.rate    = st_q.rate;
    finish_o.segment = st_q.segment;
    finish_o.ctx     = ctx_q;
    finish_o.symbols = (PayloadW + 1)'(st_q.data_count);
    finish_o.slips   = 8'(st_q.slip);
    finish_o.freq    = st_q.freq;
    finish_o.esn0    = st_q.esn0;
    if (st_q.locked) begin
      finish_o.rotation  = st_q.search[1:0];
      finish_o.timestamp = st_q.timestamp[TsW-1:8];
      finish_o.fraction  = st_q.timestamp[7:0];
    end
  end

  assign finish_valid_o   = (state_q == StFinish);
  assign lock_o           = lock_q;
  assign lock_ctx_o       = ctx_q;
  assign retire_o         = retire_q;
  assign retire_ctx_o     = ctx_q;
  assign finishing_o      = finishing_q;
  assign finishing_ctx_o  = ctx_q;
  assign init_o           = init_q;
  assign init_ctx_o       = ctx_q;
  assign rec_write_o      = rec_write_q;
  assign rec_write_data_o = rec_write_data_q;
  assign busy_o           = (state_q != StIdle) || esno_busy;
  assign active_o         = busy_o || lock_q || retire_q || finishing_q || init_q || rec_write_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if ($bits(ctx_state_t) != Words * WordW) begin : g_state_size_error
    $error("cbd_frame_sync: context state is %0d bits, not %0d", $bits(ctx_state_t), Words * WordW);
  end

  beat_valid_held_a :
  assert property (beat_valid_i && !beat_ready_o |=> beat_valid_i)
  else $error("cbd_frame_sync: beat valid dropped before ready");

  beat_stable_a :
  assert property (beat_valid_i && !beat_ready_o |=> $stable(beat_i))
  else $error("cbd_frame_sync: beat changed while waiting");

  finish_valid_held_a :
  assert property (finish_valid_o && !finish_ready_i |=> finish_valid_o)
  else $error("cbd_frame_sync: finish valid dropped before ready");

  finish_stable_a :
  assert property (finish_valid_o && !finish_ready_i |=> $stable(finish_o))
  else $error("cbd_frame_sync: finish changed while waiting");

  job_beat_context_a :
  assert property (state_q == StRun && beat_valid_i |-> beat_i.tok.ctx == ctx_q)
  else $error("cbd_frame_sync: beat of context %0d inside a job of %0d", beat_i.tok.ctx, ctx_q);

  no_token_in_job_a :
  assert property (state_q == StRun && beat_valid_i |-> beat_i.kind != cbd_pkg::BackToken)
  else $error("cbd_frame_sync: token of context %0d inside a job", beat_i.tok.ctx);

  rec_write_range_a :
  assert property (rec_write_q |-> rec_write_data_q.addr < PayloadW'(Cfg.max_payload))
  else $error("cbd_frame_sync: soft value address %0d past the region", rec_write_data_q.addr);

  payload_limit_a :
  assert property (state_q == StSymbol |-> st_q.payload_len <= PayloadW'(Cfg.max_payload))
  else $error("cbd_frame_sync: payload length %0d past %0d", st_q.payload_len, Cfg.max_payload);

  esno_only_while_waiting_a :
  assert property (esno_busy |-> state_q == StTake || state_q == StEsno)
  else $error("cbd_frame_sync: Es/N0 estimate outside its wait state");

  sync_quiet_a :
  assert property (@(posedge free_clk_i) !active_o && !beat_valid_i |->
                   !ram_en && !lock_o && !retire_o && !finishing_o && !init_o && !rec_write_o &&
                   !finish_valid_o ##1 !active_o)
  else $error("cbd_frame_sync: work while the active term and the beat valid are low");

  // The back takes the tracking gains from the job after the lock, so the lock pulse of a job
  // must leave before that job is retired
  logic lock_owed_q;  // this job found the UW
  logic lock_sent_q;  // and its lock pulse has left

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_owed_q <= 1'b0;
      lock_sent_q <= 1'b0;
    end else if (retire_o) begin
      lock_owed_q <= 1'b0;
      lock_sent_q <= 1'b0;
    end else begin
      if (lock_d) begin
        lock_owed_q <= 1'b1;
      end
      if (lock_o) begin
        lock_sent_q <= 1'b1;
      end
    end
  end

  lock_before_retire_a :
  assert property (retire_o && lock_owed_q |-> lock_sent_q)
  else $error("cbd_frame_sync: job of context %0d retired before its lock pulse", retire_ctx_o);

  lock_in_own_job_a :
  assert property (lock_o |-> lock_owed_q && !retire_o)
  else
    $error(
        "cbd_frame_sync: lock pulse of context %0d outside the job that found the UW", lock_ctx_o
    );

  // Token retired in the cycle of the finish or before it
  logic retire_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_sent_q <= 1'b0;
    end else if (state_q == StIdle) begin
      retire_sent_q <= 1'b0;
    end else if (retire_o) begin
      retire_sent_q <= 1'b1;
    end
  end

  retire_before_finish_a :
  assert property (finish_valid_o && finish_ready_i |-> retire_o || retire_sent_q)
  else $error("cbd_frame_sync: finish of context %0d ahead of its retire", ctx_q);

  finishing_with_retire_a :
  assert property (finishing_o |-> retire_o && finish_valid_o)
  else $error("cbd_frame_sync: finishing pulse of context %0d without its retire", ctx_q);

  pilot_due_after_block_a :
  assert property (state_q == StSymbol && st_q.pilot_due |-> st_q.locked && !st_q.in_pilot)
  else $error("cbd_frame_sync: pilot check due outside a locked burst or inside a block");

  // HELD UW CANDIDATE

  held_before_lock_a :
  assert property (state_q == StRun && st_q.held |-> !st_q.locked)
  else $error("cbd_frame_sync: UW candidate of context %0d held after lock", ctx_q);

  held_final_only_held_a :
  assert property (state_q == StRun && st_q.held_final |-> st_q.held)
  else $error("cbd_frame_sync: final UW candidate flag without a candidate");

  take_only_held_a :
  assert property (take |-> state_q == StDecide && st_q.held && !st_q.locked)
  else $error("cbd_frame_sync: UW taken without a held candidate");

  final_taken_a :
  assert property (state_q == StDecide && !st_q.locked && st_q.held_final |-> take)
  else $error("cbd_frame_sync: candidate held at the limit not taken on the next symbol beat");

  replace_only_larger_a :
  assert property (state_q == StDecide && !st_q.locked && st_q.held && !take |->
                   hold && uw_corr > $signed(
      {1'b0, st_q.held_corr}
  ))
  else $error("cbd_frame_sync: held candidate dropped or replaced by a c no larger");

  held_corr_range_a :
  assert property (hold |-> uw_corr >= 0 && uw_corr <= CorrW'(512))
  else $error("cbd_frame_sync: candidate c %0d outside 0 to 512", uw_corr);

  held_skewed_only_oqpsk_a :
  assert property (state_q == StRun && st_q.held && !oqpsk |-> !st_q.held_skewed)
  else $error("cbd_frame_sync: held candidate in alignment 1 outside OQPSK");

  // The search ends on the first symbol beat at or above the limit with no candidate held, and a
  // held candidate is taken on the next symbol beat. The first symbol beat of a context has index
  // L0 of its rate and each later one the next index, so no beat before lock has an index above
  // the larger of L0 and the limit plus one. A limit below L0 ends the search on the first beat.
  logic [SymbolW-1:0] loop_start;  // L0, 120 at 4,800 baud and 90 at 2,400
  logic [SymbolW-1:0] limit_next;  // the limit plus one
  logic [SymbolW-1:0] search_last;  // last index of a beat before lock

  assign loop_start  = (st_q.rate == cbd_pkg::Rate4800) ? SymbolW'(120) : SymbolW'(90);
  assign limit_next  = SymbolW'(st_q.uw_limit) + 1'b1;
  assign search_last = (limit_next > loop_start) ? limit_next : loop_start;

  search_ends_a :
  assert property (state_q == StSymbol && !st_q.locked && !st_q.finished |->
                   beat_q.index <= search_last)
  else
    $error(
        "cbd_frame_sync: UW search of context %0d past the larger of L0 and the limit plus one",
        ctx_q
    );

  untimed_unsearched_a :
  assert property (state_q == StCorrelate && !st_q.locked |-> beat_q.timed)
  else $error("cbd_frame_sync: UW search of context %0d on a beat before the timing set", ctx_q);

  held_timed_a :
  assert property (state_q == StSymbol && st_q.held |-> beat_q.timed)
  else $error("cbd_frame_sync: candidate of context %0d held across a beat before the timing set",
                ctx_q);

  before_q_in_run_a :
  assert property (before_due_q |-> state_q == StRun)
  else $error("cbd_frame_sync: replaced Q of a held beat arrives outside the run state");

  no_ring_write_at_take_a :
  assert property (take |-> !ring_write)
  else $error("cbd_frame_sync: ring write on the beat that takes the UW");

  skewed_only_oqpsk_a :
  assert property (st_q.locked && !oqpsk |-> !st_q.search[AlignBit])
  else $error("cbd_frame_sync: alignment 1 outside OQPSK");

  bpsk_q_zero_a :
  assert property (state_q == StSymbol && !qpsk |-> pair[PairW-1:SoftW] == '0)
  else $error("cbd_frame_sync: BPSK soft pair with a Q value");

  // One finish per context between inits
  logic [NumContexts-1:0] finished_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_shadow_q <= '0;
    end else begin
      if (finish_valid_o && finish_ready_i) begin
        finished_shadow_q[ctx_q] <= 1'b1;
      end
      if (init_q) begin
        finished_shadow_q[ctx_q] <= 1'b0;
      end
    end
  end

  one_finish_a :
  assert property (finish_valid_o |-> !finished_shadow_q[ctx_q])
  else $error("cbd_frame_sync: second finish for context %0d", ctx_q);

  // SLIP WATCH

  watch_no_write_a :
  assert property (state_q == StSymbol && st_q.locked && !st_q.finished && slipped |=>
                   !rec_write_o && state_q == StRun && st_q.finished &&
                   status_q == cbd_pkg::StatusLost && !st_q.slip)
  else $error("cbd_frame_sync: context %0d went on past a beat that failed the slip watch", ctx_q);

  watch_after_lock_a :
  assert property (state_q == StSymbol && !st_q.finished && st_d.finished &&
                   status_d == cbd_pkg::StatusLost |-> st_q.locked)
  else $error("cbd_frame_sync: context %0d ended as LOST before lock", ctx_q);

  reference_at_take_a :
  assert property (take |=> st_q.slip_reference == $past(beat_reference))
  else $error("cbd_frame_sync: slip reference of context %0d not taken at lock", ctx_q);

  reference_at_check_a :
  assert property (state_q == StDecide && st_q.locked && !pilot_fail |=>
                   st_q.slip_reference == $past(
      beat_reference
  ))
  else $error("cbd_frame_sync: slip reference of context %0d not taken at a passed check", ctx_q);

  reference_only_at_decide_a :
  assert property (state_q != StIdle && state_q != StLoad &&
                   st_d.slip_reference != st_q.slip_reference |-> state_q == StDecide)
  else $error("cbd_frame_sync: slip reference of context %0d moved outside a decide step", ctx_q);
`endif

endmodule
