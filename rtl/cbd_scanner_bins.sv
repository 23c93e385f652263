// Scanner bin pass: power, moving sum, floor, peak tests and interpolation, in bin order.

module cbd_scanner_bins #(
    parameter type scan_cfg_t = cbd_pkg::scan_cfg_t,
    parameter type peak_t = cbd_pkg::peak_t
) (
    input  logic                            clk_i,
    input  logic                            free_clk_i,  // feeds the row gates of the flop RAMs
    input  logic                            test_en_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_ni,      // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    input  logic                            start_i,
    input  logic      [cbd_pkg::FrameW-1:0] frame_i,
    input  logic      [                7:0] learn_i,     // L of this frame
    input  logic      [                1:0] slot_i,      // history slot of this frame
    input  scan_cfg_t                       cfg_i,
    output logic                            done_o,

    // FFT work RAM, read only
    output logic        ram_en_o,
    output logic [ 7:0] ram_addr_o,
    input  logic [31:0] ram_rdata_i,

    // Shared multiplier
    output logic signed [16:0] mul_a_o,
    output logic signed [16:0] mul_b_o,
    input  logic signed [33:0] mul_p_i,

    // Peaks and frame markers
    output logic  push_valid_o,
    input  logic  push_ready_i,
    output peak_t push_o
);

  import cbd_pkg::*;

  localparam int unsigned Points = 256;
  localparam int unsigned BinW = $clog2(Points);
  localparam int unsigned ValueW = 16;
  localparam int unsigned OperandW = 17;
  localparam int unsigned BinPowerW = 32;
  localparam int unsigned HotW = 6;
  localparam int unsigned LearnW = 8;
  localparam int unsigned FactorW = 8;  // alpha and beta, unsigned Q4.4
  localparam int unsigned FactorFracW = 4;
  localparam int unsigned ScaledW = PowerW + FactorW;
  localparam int unsigned DiffW = PowerW + 1;
  localparam int unsigned DenW = PowerW + 2;
  localparam int unsigned PoolW = PowerW + 3;  // five-bin sum with weights 1, 2, 2, 2, 1
  localparam int unsigned InterpFracW = 8;  // tone offset in 1/256 bin
  localparam int unsigned QuotientW = 9;
  localparam int unsigned HistoryDepth = 4 * Points;
  localparam int unsigned MinLearn = 4;  // moving sum full, floor loaded

  // A slot of four cycles per position. Positions 0 to 255 are bins 252 to 255 and 0 to 251, so
  // the window around bin 0 is complete early. Positions 256 to 263 replay bins 252 to 255 and 0
  // to 3 from saved entries to close the windows around bins 248 to 255.
  localparam int unsigned SlotW = 9;
  localparam int unsigned Lead = 4;  // window entries ahead of the center, out to its far shoulder
  localparam int unsigned Center = Lead;
  localparam int unsigned Replays = 2 * Lead;
  localparam int unsigned ReadSlots = Points;
  localparam int unsigned FirstReplaySlot = Points + 1;
  localparam int unsigned LastPushSlot = Points + Replays;
  localparam int unsigned FirstDecideSlot = 2 * Lead + 2;
  localparam int unsigned LastSlot = LastPushSlot + 1;
  localparam int unsigned WindowSize = 2 * Lead;  // down to three bins below the center

  typedef enum logic [1:0] {
    BinsIdle,
    BinsMark,
    BinsSlots,
    BinsDone
  } state_e;

  // Moving sum, floor and hot count of a bin
  typedef struct packed {
    logic [HotW-1:0]   hot;
    logic [PowerW-1:0] floor;
    logic [PowerW-1:0] sum;
  } record_t;

  typedef struct packed {
    logic [BinW-1:0]   bin;
    logic [PowerW-1:0] sum;
    logic [PowerW-1:0] floor;  // before this frame's update
    logic [HotW-1:0]   hot;    // before this frame's update
    logic              alpha;  // alpha test passed
  } entry_t;

  // Replayed fields. Bins 252 to 255 come back to the center, bins 0 to 3 only pass above it.
  typedef struct packed {
    logic [PowerW-1:0] sum;
    logic [PowerW-1:0] floor;
    logic [HotW-1:0]   hot;
    logic              alpha;
  } below_t;

  typedef struct packed {
    logic [PowerW-1:0] sum;
    logic              alpha;
  } above_t;

  state_e             state_q;
  logic   [SlotW-1:0] slot_q;
  logic   [      1:0] phase_q;
  logic               advance;
  logic               commit;
  logic               read_active;
  logic               write_history;
  logic               push_active;
  logic               replay;
  logic               replay_above;
  logic               decide_active;
  logic   [ BinW-1:0] read_bin;
  logic               learned;
  logic               floor_valid;

  assign read_active = (state_q == BinsSlots) && (slot_q < SlotW'(ReadSlots));
  assign write_history = (state_q == BinsSlots) && (slot_q >= SlotW'(1)) &&
                         (slot_q <= SlotW'(ReadSlots));
  assign push_active = (slot_q >= SlotW'(1)) && (slot_q <= SlotW'(LastPushSlot));
  assign replay = slot_q >= SlotW'(FirstReplaySlot);
  assign replay_above = slot_q >= SlotW'(FirstReplaySlot + Lead);
  assign decide_active = (state_q == BinsSlots) && (slot_q >= SlotW'(FirstDecideSlot));
  assign read_bin = slot_q[BinW-1:0] - BinW'(Lead);
  assign floor_valid = learn_i >= LearnW'(MinLearn);
  assign learned = floor_valid && (learn_i >= cfg_i.learn_frames);
  assign advance = (phase_q != 2'd3) || commit;

  // HISTORY AND SUM RAMS

  localparam int unsigned HistoryAddrW = $clog2(HistoryDepth);
  localparam int unsigned RecordW = $bits(record_t);

  logic                       history_en;
  logic                       history_we;
  logic    [HistoryAddrW-1:0] history_addr;
  logic    [   BinPowerW-1:0] history_rdata;
  logic                       record_en;
  logic                       record_we;
  logic    [        BinW-1:0] record_addr;
  record_t                    record_wdata;
  record_t                    record_rdata;

  entry_t                     window_q      [WindowSize];
  logic    [   BinPowerW-1:0] hand_power_q;
  logic    [        BinW-1:0] hand_bin_q;

  cbd_sram_1p #(
      .Depth(HistoryDepth),
      .Width(BinPowerW)
  ) u_history (
      .clk_i     (clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i (test_en_i),
      .en_i      (history_en),
      .we_i      (history_we),
      .addr_i    (history_addr),
      .wdata_i   (hand_power_q),
      .rdata_o   (history_rdata)
  );

  cbd_sram_1p #(
      .Depth(Points),
      .Width(RecordW)
  ) u_record (
      .clk_i     (clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i (test_en_i),
      .en_i      (record_en),
      .we_i      (record_we),
      .addr_i    (record_addr),
      .wdata_i   (record_wdata),
      .rdata_o   (record_rdata)
  );

  // Reads in phase 0, writes in phase 2
  assign history_en = (phase_q == 2'd0 && read_active) || (phase_q == 2'd2 && write_history);
  assign history_we = phase_q == 2'd2;
  assign history_addr = {slot_i, (phase_q == 2'd2) ? hand_bin_q : read_bin};
  assign record_en = (phase_q == 2'd0 && read_active) || (phase_q == 2'd2 && decide_active);
  assign record_we = phase_q == 2'd2;
  assign record_addr = (phase_q == 2'd2) ? window_q[Center].bin : read_bin;
  // The FFT RAM is read in phase 3 for the next slot, and for slot 0 in the marker state, so
  // that the squares can start in phase 1 on the product register of the scanner
  assign ram_en_o = (state_q == BinsMark) ||
                    ((state_q == BinsSlots) && (phase_q == 2'd3) && (slot_q < SlotW'(ReadSlots - 1)));
  assign ram_addr_o = (state_q == BinsMark) ? BinW'(Points - Lead) : read_bin + 1'b1;

  // STAGE 1: READ AND SQUARE

  logic signed [   ValueW-1:0] read_xr_q;
  logic signed [   ValueW-1:0] read_xi_q;
  record_t                     read_record_q;
  logic        [BinPowerW-1:0] read_oldest_q;
  logic        [BinPowerW-1:0] square_q;
  record_t                     hand_record_q;
  logic        [BinPowerW-1:0] hand_oldest_q;

  assign mul_a_o = (phase_q == 2'd1) ? OperandW'(read_xr_q) : OperandW'(read_xi_q);
  assign mul_b_o = mul_a_o;

  always_ff @(posedge clk_i) begin
    if (state_q == BinsSlots) begin
      if (phase_q == 2'd0) begin
        read_xr_q <= ram_rdata_i[ValueW-1:0];
        read_xi_q <= ram_rdata_i[2*ValueW-1:ValueW];
      end
      if (phase_q == 2'd1) begin
        read_record_q <= record_rdata;
        read_oldest_q <= history_rdata;
      end
      if (phase_q == 2'd2) begin
        square_q <= BinPowerW'(mul_p_i);
      end
      if (phase_q == 2'd3 && advance) begin
        hand_bin_q    <= read_bin;
        hand_power_q  <= square_q + BinPowerW'(mul_p_i);
        hand_record_q <= read_record_q;
        hand_oldest_q <= read_oldest_q;
      end
    end
  end

  // STAGE 2: MOVING SUM AND ALPHA TEST

  // The sum of the last four frames is kept as a running sum. After a restart the stored sum and
  // the history slot hold stale values, which count as zero until four frames are in.
  logic [ PowerW-1:0] prior_sum;
  logic [ PowerW-1:0] oldest;
  logic [ PowerW-1:0] new_sum;
  logic [ PowerW-1:0] sum_q;
  logic               alpha_q;
  logic [FactorW-1:0] factor_a;
  logic [ PowerW-1:0] factor_b;
  logic [ PowerW-1:0] lower_q;  // lower of the near and far shoulder, for beta
  logic [ScaledW-1:0] scaled;
  logic [ScaledW-1:0] sixteen_sum;

  assign prior_sum = (learn_i == '0) ? '0 : hand_record_q.sum;
  assign oldest = floor_valid ? PowerW'(hand_oldest_q) : '0;
  assign new_sum = prior_sum + PowerW'(hand_power_q) - oldest;
  assign sixteen_sum = ScaledW'(sum_q) << FactorFracW;

  // One multiplier for alpha in phase 1 and beta in the other phases
  assign factor_a = (phase_q == 2'd1) ? cfg_i.alpha : cfg_i.beta;
  assign factor_b = (phase_q == 2'd1) ? hand_record_q.floor : lower_q;
  assign scaled = ScaledW'(factor_a) * ScaledW'(factor_b);

  always_ff @(posedge clk_i) begin
    if (state_q == BinsSlots) begin
      if (phase_q == 2'd0) begin
        sum_q <= new_sum;
      end
      if (phase_q == 2'd1) begin
        alpha_q <= floor_valid && (sixteen_sum > scaled);
      end
    end
  end

  // STAGE 3: WINDOW OF EIGHT BINS AND DECISION

  below_t                    below_q                                                       [Lead];
  above_t                    above_q                                                       [Lead];
  logic        [   BinW-1:0] replay_bin;
  entry_t                    incoming;
  below_t                    incoming_fields;
  entry_t                    center;
  logic        [ScaledW-1:0] center_scaled;
  logic        [ScaledW-1:0] lower_shoulder_q;  // beta times the shoulder below the center
  logic        [ScaledW-1:0] upper_shoulder_q;  // and above it
  logic                      largest;
  logic                      shoulders;
  logic                      near;
  logic        [   HotW-1:0] new_hot;
  logic                      frozen;
  logic signed [  DiffW-1:0] floor_diff;
  logic signed [  DiffW-1:0] floor_step;
  logic signed [  DiffW-1:0] floor_step_q;
  logic        [  PoolW-1:0] pool_window;
  logic        [  PoolW-1:0] pool_window_q;  // five-bin sum without its top bin
  logic        [  PoolW-1:0] pooled;
  logic        [ PowerW-1:0] pooled_q;  // five-bin sum of the next center, divided by 8
  logic        [  DiffW-1:0] double_sum;
  logic        [ PowerW-1:0] learn_target;
  logic        [ PowerW-1:0] target_q;  // floor target of the center
  logic        [ PowerW-1:0] new_floor;
  logic signed [  DiffW-1:0] slope;
  logic        [   DenW-1:0] curvature;
  logic                      peak_q;
  logic        [   HotW-1:0] hot_q;
  logic        [ PowerW-1:0] floor_q;
  logic                      slope_negative_q;
  logic        [ PowerW-1:0] slope_magnitude_q;
  logic        [   DenW-1:0] curvature_q;

  assign replay_bin = slot_q[BinW-1:0] - BinW'(Lead + 1);

  // Bins 0 to 3 do not reach the center again, so their replays keep whatever floor and hot
  // count the other store shows
  always_comb begin
    incoming.bin   = hand_bin_q;
    incoming.sum   = sum_q;
    incoming.floor = hand_record_q.floor;
    incoming.hot   = hand_record_q.hot;
    incoming.alpha = alpha_q;
    if (replay) begin
      incoming.bin   = replay_bin;
      incoming.sum   = below_q[0].sum;
      incoming.floor = below_q[0].floor;
      incoming.hot   = below_q[0].hot;
      incoming.alpha = below_q[0].alpha;
    end
    if (replay_above) begin
      incoming.sum   = above_q[0].sum;
      incoming.alpha = above_q[0].alpha;
    end
  end

  // Window entries 0 to 7 are bins k + 4 down to k - 3 around the center k
  assign center = window_q[Center];
  assign center_scaled = ScaledW'(center.sum) << FactorFracW;
  assign largest = (center.sum > window_q[Center+1].sum) && (center.sum >= window_q[Center-1].sum);
  assign shoulders = (center_scaled > lower_shoulder_q) && (center_scaled > upper_shoulder_q);
  assign near = window_q[Center-2].alpha || window_q[Center-1].alpha || center.alpha ||
                window_q[Center+1].alpha || window_q[Center+2].alpha;
  assign new_hot = !near ? '0 : (&center.hot) ? center.hot : center.hot + 1'b1;
  assign frozen = near && (LearnW'(new_hot) <= cfg_i.freeze_max);
  assign floor_diff = DiffW'(target_q) - DiffW'(center.floor);
  assign floor_step = floor_diff >>> cfg_i.floor_shift;
  assign new_floor = !floor_valid ? target_q : PowerW'(DiffW'(center.floor) + floor_step_q);

  // Floor target of the entry that becomes the center at the next shift. While learning it is
  // the five-bin sum, held to at most twice the bin's own sum, so that a strong tone does not
  // raise the floors of its neighbours. The sum is taken over phases 1 and 2 to keep five
  // operands off one path.
  assign pool_window = (PoolW'(window_q[Center-2].sum) << 1) +
                       (PoolW'(window_q[Center-1].sum) << 1) + (PoolW'(center.sum) << 1) +
                       PoolW'(window_q[Center+1].sum);
  assign pooled = pool_window_q + PoolW'(window_q[Center-3].sum);
  assign double_sum = DiffW'(window_q[Center-1].sum) << 1;
  assign learn_target = (DiffW'(pooled_q) > double_sum) ? PowerW'(double_sum) : pooled_q;
  assign slope = DiffW'(window_q[Center-1].sum) - DiffW'(window_q[Center+1].sum);
  assign curvature = (DenW'(center.sum) << 2) - (DenW'(window_q[Center+1].sum) << 1) -
                     (DenW'(window_q[Center-1].sum) << 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q <= 1'b0;
    end else if (state_q != BinsSlots) begin
      peak_q <= 1'b0;
    end else if (phase_q == 2'd1) begin
      peak_q <= decide_active && learned && center.alpha && largest && shoulders;
    end
  end

  // The floor step is formed in phase 0 and added in phase 1, which keeps the subtraction, the
  // shift and the addition off one path. A frozen floor takes a step of zero, decided in phase 0,
  // so the freeze test is not in front of the adder. The window holds still from phase 0 to
  // phase 3.
  always_ff @(posedge clk_i) begin
    if (state_q == BinsSlots) begin
      if (phase_q == 2'd0) begin
        floor_step_q <= frozen ? '0 : floor_step;
      end
      if (phase_q == 2'd1) begin
        hot_q             <= new_hot;
        floor_q           <= new_floor;
        slope_negative_q  <= slope[DiffW-1];
        slope_magnitude_q <= PowerW'(slope[DiffW-1] ? -slope : slope);
        curvature_q       <= curvature;
        pool_window_q     <= pool_window;
      end
      if (phase_q == 2'd2) begin
        pooled_q <= PowerW'(pooled >> 3);
      end
      if (phase_q == 2'd3 && advance) begin
        target_q    <= learned ? window_q[Center-1].sum : learn_target;
        window_q[0] <= incoming;
        for (int i = 1; i < WindowSize; i++) begin
          window_q[i] <= window_q[i-1];
        end
      end
    end
  end

  // SHOULDERS

  // Both shoulders of the next center, entry 3, are formed in the slot before its decision, the
  // lower one in phases 0 and 1 and the upper one in phases 2 and 3. In that slot entry 7 holds
  // bin k - 4 and the incoming entry bin k + 4. The first phase of each side registers the
  // discounted far bin and the local maximum test, and the second selects the lower of the near
  // and far shoulder, so that no compare or subtraction stands in front of the multiplier. The
  // products follow in phase 2 and in phase 0 of the decision slot.
  logic                     upper_side;
  logic        [PowerW-1:0] next_sum;  // S[k] of the next center
  logic        [PowerW-1:0] near_sum;
  logic        [PowerW-1:0] far_sum;
  logic        [PowerW-1:0] beyond_sum;  // a stronger local maximum here discounts the far bin
  logic        [PowerW-1:0] outer_sum;
  logic        [PowerW-1:0] quarter;
  logic signed [ DiffW-1:0] discounted;
  logic signed [ DiffW-1:0] discounted_q;
  logic                     beyond_peak_q;
  logic                     discount_kept;
  logic        [PowerW-1:0] far_shoulder;
  logic                     near_lower;

  assign upper_side = phase_q[1];
  assign next_sum = window_q[Center-1].sum;
  assign near_sum = upper_side ? window_q[Center-2].sum : center.sum;
  assign far_sum = upper_side ? window_q[Center-3].sum : window_q[Center+1].sum;
  assign beyond_sum = upper_side ? window_q[Center-4].sum : window_q[Center+2].sum;
  assign outer_sum = upper_side ? incoming.sum : window_q[Center+3].sum;
  assign quarter = far_sum >> 2;
  assign discounted = DiffW'(far_sum) - DiffW'(beyond_sum >> 3) - DiffW'(beyond_sum >> 4);

  // The discounted far bin can be negative, and the quarter never is. All three compares with the
  // near bin run in parallel.
  assign discount_kept = discounted_q > $signed(DiffW'(quarter));

  always_comb begin
    far_shoulder = far_sum;
    near_lower   = near_sum < far_sum;
    if (beyond_peak_q && discount_kept) begin
      far_shoulder = PowerW'(discounted_q);
      near_lower   = $signed(DiffW'(near_sum)) < discounted_q;
    end else if (beyond_peak_q) begin
      far_shoulder = quarter;
      near_lower   = near_sum < quarter;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == BinsSlots) begin
      if (phase_q == 2'd0 || phase_q == 2'd2) begin
        discounted_q <= discounted;
        beyond_peak_q <= (beyond_sum > next_sum) && (beyond_sum >= far_sum) &&
                         (beyond_sum >= outer_sum);
      end
      if (phase_q == 2'd1 || (phase_q == 2'd3 && advance)) begin
        lower_q <= near_lower ? near_sum : far_shoulder;
      end
      if (phase_q == 2'd0) begin
        upper_shoulder_q <= scaled;
      end
      if (phase_q == 2'd2) begin
        lower_shoulder_q <= scaled;
      end
    end
  end

  // REPLAY STORES

  assign incoming_fields = '{
          sum: incoming.sum,
          floor: incoming.floor,
          hot: incoming.hot,
          alpha: incoming.alpha
      };

  // Each store takes its four bins as they first move in and turns once through their replays,
  // so the next replay is always entry 0. The store below also shifts in slot 0, and that stale
  // entry is out by the end of slot 4.
  always_ff @(posedge clk_i) begin
    if (state_q == BinsSlots && phase_q == 2'd3 && advance) begin
      if (slot_q <= SlotW'(Lead) || (replay && !replay_above)) begin
        for (int i = 0; i < Lead - 1; i++) begin
          below_q[i] <= below_q[i+1];
        end
        below_q[Lead-1] <= incoming_fields;
      end
      if ((slot_q > SlotW'(Lead) && slot_q <= SlotW'(Replays)) || replay_above) begin
        for (int i = 0; i < Lead - 1; i++) begin
          above_q[i] <= above_q[i+1];
        end
        above_q[Lead-1] <= '{sum: incoming.sum, alpha: incoming.alpha};
      end
    end
  end

  assign record_wdata.sum   = center.sum;
  assign record_wdata.floor = floor_q;
  assign record_wdata.hot   = hot_q;

  // INTERPOLATION

  localparam int unsigned DividendW = PowerW + InterpFracW;
  localparam int unsigned DivisorW = PowerW + 2;

  logic                        divide_start;
  logic                        divide_busy;
  logic                        divide_done;
  logic        [QuotientW-1:0] quotient;
  logic signed [  QuotientW:0] offset;
  logic signed [    ToneW-1:0] tone;

  assign divide_start = decide_active && phase_q == 2'd2 && peak_q;

  cbd_divider #(
      .DividendW(DividendW),
      .DivisorW (DivisorW),
      .QuotientW(QuotientW)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start),
      .dividend_i({slope_magnitude_q, InterpFracW'(0)}),
      .divisor_i (curvature_q),
      .busy_o    (divide_busy),
      .done_o    (divide_done),
      .quotient_o(quotient)
  );

  // The tone wraps in 16 bits, so an offset past bin -128 lands on the alias near bin +128
  assign offset = slope_negative_q ? -$signed({1'b0, quotient}) : $signed({1'b0, quotient});
  assign tone   = $signed({center.bin, InterpFracW'(0)}) + ToneW'(offset);

  // PEAKS AND MARKERS

  logic push_peak;

  assign push_peak = (state_q == BinsSlots) && (phase_q == 2'd3) && peak_q && !divide_busy;
  assign push_valid_o = (state_q == BinsMark) || push_peak;
  assign push_o.marker = (state_q == BinsMark);
  assign push_o.frame = frame_i;
  assign push_o.tone = (state_q == BinsMark) ? '0 : tone;
  assign push_o.power = (state_q == BinsMark) ? '0 : center.sum;
  assign commit = !peak_q || (push_peak && push_ready_i);

  // SEQUENCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BinsIdle;
      slot_q  <= '0;
      phase_q <= '0;
    end else begin
      unique case (state_q)
        BinsIdle: begin
          if (start_i) begin
            state_q <= BinsMark;
          end
        end
        BinsMark: begin
          slot_q  <= '0;
          phase_q <= '0;
          if (push_ready_i) begin
            state_q <= BinsSlots;
          end
        end
        BinsSlots: begin
          if (advance) begin
            phase_q <= phase_q + 1'b1;
            if (phase_q == 2'd3) begin
              slot_q <= slot_q + 1'b1;
              if (slot_q == SlotW'(LastSlot)) begin
                state_q <= BinsDone;
              end
            end
          end
        end
        BinsDone: begin
          state_q <= BinsIdle;
        end
      endcase
    end
  end

  assign done_o = (state_q == BinsDone);

  logic unused_bits;
  assign unused_bits = ^{divide_done, mul_p_i[OperandW*2-1:BinPowerW]};

  // ASSERTIONS

`ifndef SYNTHESIS
  logic            have_peak_q;
  logic [BinW-1:0] last_peak_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_peak_q <= 1'b0;
    end else if (state_q == BinsMark) begin
      have_peak_q <= 1'b0;
    end else if (push_peak && push_ready_i) begin
      have_peak_q     <= 1'b1;
      last_peak_bin_q <= center.bin;
    end
  end

  peaks_in_bin_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_peak && have_peak_q |-> center.bin > last_peak_bin_q)
  else $error("cbd_scanner_bins: peak at bin %0d after bin %0d", center.bin, last_peak_bin_q);

  push_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_valid_o && !push_ready_i |=> push_valid_o && $stable(
      push_o
  ))
  else $error("cbd_scanner_bins: push dropped or changed while waiting");

  sum_not_negative_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == BinsSlots && phase_q == 2'd0 && push_active && !replay
                   |-> (DiffW'(prior_sum) + DiffW'(hand_power_q)) >= DiffW'(oldest))
  else $error("cbd_scanner_bins: moving sum below zero");

  interpolation_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   divide_start |-> curvature_q != '0
                   && (DenW'(slope_magnitude_q) << 1) <= curvature_q)
  else $error("cbd_scanner_bins: interpolation slope past half the curvature");

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == BinsIdle)
  else $error("cbd_scanner_bins: start while busy");

  slot_bounds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == BinsSlots |-> slot_q <= SlotW'(LastSlot))
  else $error("cbd_scanner_bins: slot past the last one");

  // Window and replay order. From the slot before the first decision the window holds
  // consecutive bins, and every entry that comes in is the bin after the one before it. The
  // replay compare takes unknown bits as equal, since the records are unknown until the first
  // frame has written them.
  below_t first_entry_q[Points];  // each bin's fields as it first came in
  below_t first;

  assign first = first_entry_q[incoming.bin];

  always_ff @(posedge clk_i) begin
    if (state_q == BinsSlots && phase_q == 2'd3 && advance && push_active && !replay) begin
      first_entry_q[incoming.bin] <= incoming_fields;
    end
  end

  for (genvar i = 0; i < WindowSize - 1; i++) begin : g_window_check
    window_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state_q == BinsSlots && slot_q >= SlotW'(FirstDecideSlot - 1)
                     |-> window_q[i].bin == window_q[i+1].bin + 1'b1)
    else
      $error(
          "cbd_scanner_bins: window entry %0d holds bin %0d above bin %0d",
          i,
          window_q[i].bin,
          window_q[i+1].bin
      );
  end

  center_bin_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_active |-> center.bin == slot_q[BinW-1:0] - BinW'(FirstDecideSlot))
  else $error("cbd_scanner_bins: center bin %0d in slot %0d", center.bin, slot_q);

  incoming_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == BinsSlots && push_active
                   |-> incoming.bin == slot_q[BinW-1:0] - BinW'(Lead + 1))
  else $error("cbd_scanner_bins: bin %0d moves in at slot %0d", incoming.bin, slot_q);

  replay_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == BinsSlots && push_active && replay
                   |-> {incoming.sum, incoming.alpha} === {first.sum, first.alpha} &&
                   (replay_above || incoming_fields === first))
  else $error("cbd_scanner_bins: replay of bin %0d differs from its first entry", incoming.bin);

  // Shoulders of the center straight from the rule, in 64 bits. Bin k - 4 has left the window by
  // the decision slot, so its sum is kept from the last shift.
  localparam int unsigned WideW = 64;

  logic [PowerW-1:0] left_sum_q;
  logic [PowerW-1:0] above_shoulder;  // min(S[k+1], E(k+2, k+3, k+4))
  logic [PowerW-1:0] below_shoulder;  // min(S[k-1], E(k-2, k-3, k-4))

  function automatic logic [PowerW-1:0] rule_shoulder(
      input logic [PowerW-1:0] center_sum, input logic [PowerW-1:0] near_bin,
      input logic [PowerW-1:0] far_bin, input logic [PowerW-1:0] beyond_bin,
      input logic [PowerW-1:0] outer_bin);
    logic signed [WideW-1:0] far;
    far = $signed(WideW'(far_bin));
    if (beyond_bin > center_sum && beyond_bin >= far_bin && beyond_bin >= outer_bin) begin
      far = $signed(WideW'(far_bin)) - $signed(WideW'(beyond_bin >> 3)) -
          $signed(WideW'(beyond_bin >> 4));
      if (far < $signed(WideW'(far_bin >> 2))) begin
        far = $signed(WideW'(far_bin >> 2));
      end
    end
    return ($signed(WideW'(near_bin)) < far) ? near_bin : PowerW'(far);
  endfunction

  assign above_shoulder = rule_shoulder(
      center.sum,
      window_q[Center-1].sum,
      window_q[Center-2].sum,
      window_q[Center-3].sum,
      window_q[Center-4].sum
  );
  assign below_shoulder = rule_shoulder(
      center.sum, window_q[Center+1].sum, window_q[Center+2].sum, window_q[Center+3].sum, left_sum_q
  );

  always_ff @(posedge clk_i) begin
    if (state_q == BinsSlots && phase_q == 2'd3 && advance) begin
      left_sum_q <= window_q[WindowSize-1].sum;
    end
  end

  shoulder_operands_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_active && phase_q == 2'd0 |-> lower_q == above_shoulder)
  else $error("cbd_scanner_bins: upper shoulder operand of bin %0d off the rule", center.bin);

  shoulder_products_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_active && phase_q == 2'd1
                   |-> lower_shoulder_q == ScaledW'(cfg_i.beta) * ScaledW'(below_shoulder) &&
                   upper_shoulder_q == ScaledW'(cfg_i.beta) * ScaledW'(above_shoulder))
  else $error("cbd_scanner_bins: shoulder products of bin %0d off the rule", center.bin);

  // No work left and the product reads, for the checks of the scanner
  logic idle;
  logic product_read;

  assign idle = state_q == BinsIdle && !divide_busy;
  assign product_read = state_q == BinsSlots && (phase_q == 2'd2 || phase_q == 2'd3);
`endif

endmodule
