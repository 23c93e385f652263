// Frame sync correlator: UW search with its ratio test, and the pilot check at three offsets.

module cbd_sync_correlator #(
    localparam int unsigned SoftW = cbd_pkg::SoftW,
    localparam int unsigned PairW = 2 * SoftW,
    localparam int unsigned UwLen = 32,
    localparam int unsigned PilotLen = 16,
    localparam int unsigned CorrW = 11  // sums of two, and thresholds up to 382
) (
    input logic clk_i,
    input logic rst_ni,

    // PIPELINE STEPS
    input logic correlate_i,  // window complete
    input logic rotate_i,
    input logic rank_i,

    // WINDOW AND CONTEXT SETTINGS
    input logic [UwLen-1:0][PairW-1:0] window_i,  // soft pairs {Q, I} as they arrived, newest in 0
    input logic [SoftW-1:0] before_q_i,  // Q of the beat before the oldest entry
    input logic [UwLen-1:0] uw_i,
    input logic [PilotLen-1:0] pilot_i,
    input logic locked_i,
    input logic qpsk_i,
    input logic oqpsk_i,
    input logic skewed_i,  // alignment 1 in use
    input logic [1:0] rotation_i,
    input logic [7:0] uw_thr_i,
    input logic [7:0] pilot_thr_i,
    input logic [7:0] loss_thr_i,

    // RESULTS AFTER THE RANK STEP
    output logic                    uw_found_o,
    output logic signed [CorrW-1:0] uw_corr_o,
    output logic        [      1:0] uw_rotation_o,
    output logic                    uw_skewed_o,
    output logic                    pilot_fail_o,
    output logic                    pilot_slip_o
);

  localparam int unsigned SumW = 10;  // 32 soft values of at most 8
  localparam int unsigned MagW = 9;  // 64 magnitudes of at most 7
  localparam int unsigned RatioW = CorrW + 4;  // 16 c and 10 M
  localparam int unsigned Offsets = 3;  // window at +1, 0 and -1 beats, k = 1 - o
  localparam int unsigned Candidates = 24;
  localparam int unsigned Ranked = 8;  // UW {alignment, r}, or the on-grid pilot r
  localparam int unsigned RankedW = $clog2(Ranked);
  localparam int unsigned OffGrid = Candidates - 4;
  localparam int unsigned UwRatio = 10;  // sixteenths of the window magnitude

  // ARITHMETIC

  function automatic logic signed [SumW-1:0] correlate(
      logic [UwLen-1:0] bits, logic [UwLen-1:0] mask, logic [UwLen-1:0][SoftW-1:0] values);
    logic signed [SumW-1:0] sum;
    sum = '0;
    for (int unsigned p = 0; p < UwLen; p++) begin
      if (mask[p]) begin
        if (bits[p]) begin
          sum = sum - SumW'($signed(values[p]));
        end else begin
          sum = sum + SumW'($signed(values[p]));
        end
      end
    end
    return sum;
  endfunction

  // c(r) from the correlations of the I and the Q values of the pairs
  function automatic logic signed [CorrW-1:0] rotation_corr(
      logic [1:0] r, logic signed [SumW-1:0] corr_i, logic signed [SumW-1:0] corr_q,
      logic two_components);
    logic signed [CorrW-1:0] a;
    logic signed [CorrW-1:0] b;
    a = CorrW'(corr_i);
    b = CorrW'(corr_q);
    if (two_components) begin
      case (r)
        2'd0: return a + b;
        2'd1: return b - a;
        2'd2: return -a - b;
        default: return a - b;
      endcase
    end
    case (r)
      2'd0: return a;
      2'd1: return b;
      2'd2: return -a;
      default: return -b;
    endcase
  endfunction

  function automatic logic signed [CorrW-1:0] scaled_thr(logic [7:0] thr, logic two_components);
    return two_components ? CorrW'(thr) + CorrW'(thr >> 1) : CorrW'(thr);
  endfunction

  // m(s) is s or ~s, whichever is not negative
  function automatic logic [SoftW-2:0] magnitude(logic [SoftW-1:0] s);
    return s[SoftW-2:0] ^ {(SoftW - 1) {s[SoftW-1]}};
  endfunction

  typedef struct packed {
    logic                    valid;
    logic [RankedW-1:0]      index;  // {alignment, r}
    logic signed [CorrW-1:0] value;
  } candidate_t;

  typedef struct packed {
    logic                    valid;
    logic signed [CorrW-1:0] value;
  } level_t;

  function automatic level_t larger(level_t left, level_t right);
    if (right.valid && (!left.valid || right.value > left.value)) begin
      return right;
    end
    return left;
  endfunction

  // The left one wins a tie, so a tree over candidates in index order keeps the lowest index
  function automatic candidate_t pick(candidate_t left, candidate_t right);
    if (right.valid && (!left.valid || right.value > left.value)) begin
      return right;
    end
    return left;
  endfunction

  // CORRELATE

  // Pattern bit p maps to window entry p + k, because bit 0 of either pattern is the newest
  // symbol. Once locked the pilot block ends in entry 1 with its trigger beat in entry 0, so the
  // shared sums over the masked pattern give the on-grid offset (k = 1).
  logic [UwLen-1:0] pattern;
  logic [UwLen-1:0] pattern_mask;
  logic [UwLen-1:0][SoftW-1:0] i_values;
  logic [UwLen-1:0][SoftW-1:0] q_values;
  logic [UwLen-1:0][SoftW-1:0] q_before;  // Q of the beat before each entry
  logic signed [SumW-1:0] pattern_sum;  // sum of u
  logic signed [SumW-1:0] sum_i[Offsets];
  logic signed [SumW-1:0] sum_q[Offsets+1];
  logic signed [SumW-1:0] sum_reflected[Offsets];  // sum of u times ~a
  logic [MagW-1:0] window_magnitude;
  logic signed [SumW-1:0] sum_i_q[Offsets];
  logic signed [SumW-1:0] sum_q_q[Offsets+1];
  logic signed [SumW-1:0] sum_reflected_q[Offsets];
  logic [MagW-1:0] magnitude_q;

  assign pattern      = locked_i ? UwLen'({pilot_i, 1'b0}) : uw_i;
  assign pattern_mask = locked_i ? UwLen'({{PilotLen{1'b1}}, 1'b0}) : '1;

  always_comb begin
    for (int unsigned p = 0; p < UwLen; p++) begin
      i_values[p] = window_i[p][SoftW-1:0];
      q_values[p] = window_i[p][PairW-1:SoftW];
    end
    for (int unsigned p = 0; p < UwLen - 1; p++) begin
      q_before[p] = window_i[p+1][PairW-1:SoftW];
    end
    q_before[UwLen-1] = before_q_i;
  end

  // Pilot windows at k = 0 and 2 and the Q sums at k = 0 and 3 exist only for the pilot check
  assign sum_i[1] = correlate(pattern, pattern_mask, i_values);
  assign sum_q[1] = correlate(pattern, pattern_mask, q_values);
  assign sum_q[2] = correlate(pattern, pattern_mask, q_before);
  assign sum_i[0] = correlate(UwLen'(pilot_i), UwLen'({PilotLen{1'b1}}), i_values);
  assign sum_q[0] = correlate(UwLen'(pilot_i), UwLen'({PilotLen{1'b1}}), q_values);
  assign sum_i[2] = correlate(UwLen'({pilot_i, 2'd0}), UwLen'({{PilotLen{1'b1}}, 2'd0}), i_values);
  assign sum_q[3] = correlate(UwLen'({pilot_i, 3'd0}), UwLen'({{PilotLen{1'b1}}, 3'd0}), q_values);
  assign pattern_sum = correlate(pattern, pattern_mask, {UwLen{SoftW'(1)}});

  // The pair of alignment 1 is (b(n-1), ~a(n)), and the sum of u times ~a is minus the sum of u
  // times (a + 1)
  always_comb begin
    for (int unsigned k = 0; k < Offsets; k++) begin
      sum_reflected[k] = -sum_i[k] - pattern_sum;
    end
  end

  always_comb begin
    window_magnitude = '0;
    for (int unsigned p = 0; p < UwLen; p++) begin
      window_magnitude = window_magnitude + MagW'(magnitude(i_values[p])) +
          MagW'(magnitude(q_values[p]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_i_q         <= '{default: '0};
      sum_q_q         <= '{default: '0};
      sum_reflected_q <= '{default: '0};
      magnitude_q     <= '0;
    end else if (correlate_i) begin
      sum_i_q         <= sum_i;
      sum_q_q         <= sum_q;
      sum_reflected_q <= sum_reflected;
      magnitude_q     <= window_magnitude;
    end
  end

  // ROTATE

  // At offset k the window of alignment 0 has the I and Q sums (I_k, Q_k), and the window of
  // alignment 1 has (Q_k+1, ~I_k). Candidates 0 to 3 are r of the alignment in use at k = 1 (the
  // UW in alignment 0 before lock). Candidates 4 to 7 are the UW in alignment 1 before lock, and
  // the pilot block at k = 0 after it. Then follow k = 2 and the other alignment at k = 0 to 2.
  logic signed [ SumW-1:0] use_i                  [   Offsets];
  logic signed [ SumW-1:0] use_q                  [   Offsets];
  logic signed [ SumW-1:0] other_i                [   Offsets];
  logic signed [ SumW-1:0] other_q                [   Offsets];
  logic        [      1:0] base;  // R once locked
  candidate_t              candidate              [Candidates];
  candidate_t              candidate_q            [Candidates];

  assign base = locked_i ? rotation_i : 2'd0;

  always_comb begin
    for (int unsigned k = 0; k < Offsets; k++) begin
      use_i[k]   = skewed_i ? sum_q_q[k+1] : sum_i_q[k];
      use_q[k]   = skewed_i ? sum_reflected_q[k] : sum_q_q[k];
      other_i[k] = skewed_i ? sum_i_q[k] : sum_q_q[k+1];
      other_q[k] = skewed_i ? sum_q_q[k] : sum_reflected_q[k];
    end
    for (int unsigned r = 0; r < 4; r++) begin
      candidate[r].valid = 1'b1;
      candidate[r].index = RankedW'(r);
      candidate[r].value = rotation_corr(2'(base + r), use_i[1], use_q[1], qpsk_i);
      candidate[r+4].valid = locked_i || oqpsk_i;
      candidate[r+4].index = RankedW'(r + 4);
      candidate[r+4].value = locked_i ? rotation_corr(2'(base + r), use_i[0], use_q[0], qpsk_i) :
          rotation_corr(2'(r), other_i[1], other_q[1], qpsk_i);
      candidate[r+8].valid = locked_i;
      candidate[r+8].index = RankedW'(r);
      candidate[r+8].value = rotation_corr(2'(base + r), use_i[2], use_q[2], qpsk_i);
      for (int unsigned k = 0; k < Offsets; k++) begin
        candidate[12+4*k+r].valid = locked_i && oqpsk_i;
        candidate[12+4*k+r].index = RankedW'(r);
        candidate[12+4*k+r].value = rotation_corr(2'(base + r), other_i[k], other_q[k], qpsk_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '{default: '0};
    end else if (rotate_i) begin
      candidate_q <= candidate;
    end
  end

  // RANK

  candidate_t ranked    [   Ranked];
  candidate_t round1    [ Ranked/2];
  candidate_t round2    [ Ranked/4];
  candidate_t winner;
  level_t     off_grid  [  OffGrid];
  level_t     off_round1[OffGrid/2];
  level_t     off_round2[OffGrid/4];
  candidate_t winner_q;
  level_t     off_grid_q[OffGrid/4];  // largest of each group of four

  always_comb begin
    for (int unsigned k = 0; k < Ranked; k++) begin
      ranked[k] = candidate_q[k];
      if (locked_i && k >= 4) begin
        ranked[k].valid = 1'b0;
      end
    end
    for (int unsigned k = 0; k < Ranked / 2; k++) begin
      round1[k] = pick(ranked[2*k], ranked[2*k+1]);
    end
    for (int unsigned k = 0; k < Ranked / 4; k++) begin
      round2[k] = pick(round1[2*k], round1[2*k+1]);
    end
    winner = pick(round2[0], round2[1]);

    // Only the largest value counts off grid, so the order of the tree does not matter
    for (int unsigned k = 0; k < OffGrid; k++) begin
      off_grid[k].valid = candidate_q[k+4].valid;
      off_grid[k].value = candidate_q[k+4].value;
    end
    for (int unsigned k = 0; k < OffGrid / 2; k++) begin
      off_round1[k] = larger(off_grid[2*k], off_grid[2*k+1]);
    end
    for (int unsigned k = 0; k < OffGrid / 4; k++) begin
      off_round2[k] = larger(off_round1[2*k], off_round1[2*k+1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_q   <= '0;
      off_grid_q <= '{default: '0};
    end else if (rank_i) begin
      winner_q   <= winner;
      off_grid_q <= off_round2;
    end
  end

  // DECISIONS

  logic signed [ CorrW-1:0] uw_thr;
  logic signed [ CorrW-1:0] pilot_thr;
  logic signed [ CorrW-1:0] loss_thr;
  logic signed [RatioW-1:0] corr_scaled;  // 16 c
  logic signed [RatioW-1:0] magnitude_scaled;  // 10 M
  logic                     off_grid_fail;
  logic                     loss_fail;
  logic                     turned;

  assign uw_thr = scaled_thr(uw_thr_i, qpsk_i);
  assign pilot_thr = scaled_thr(pilot_thr_i, qpsk_i);
  assign loss_thr = scaled_thr(loss_thr_i, qpsk_i);

  assign corr_scaled = RatioW'(winner_q.value) <<< 4;
  assign magnitude_scaled = RatioW'(magnitude_q) * RatioW'(UwRatio);

  assign uw_found_o = winner_q.value >= uw_thr && corr_scaled >= magnitude_scaled;
  assign uw_corr_o = winner_q.value;
  assign uw_rotation_o = winner_q.index[1:0];
  assign uw_skewed_o = winner_q.index[2];

  // c1 > c0 with c1 at the pilot threshold holds exactly when both hold for one of the group
  // maxima, so the last rounds of the off-grid tree are left out to shorten the rank step
  always_comb begin
    off_grid_fail = 1'b0;
    for (int unsigned k = 0; k < OffGrid / 4; k++) begin
      if (off_grid_q[k].valid && off_grid_q[k].value > winner_q.value &&
          off_grid_q[k].value >= pilot_thr) begin
        off_grid_fail = 1'b1;
      end
    end
  end

  assign loss_fail = winner_q.value < loss_thr;
  assign turned = winner_q.index[1:0] != 2'd0;
  assign pilot_fail_o = off_grid_fail || loss_fail || turned;
  assign pilot_slip_o = !off_grid_fail && !loss_fail && turned;

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); winner_valid_a :
  assert property (rank_i |=> winner_q.valid)
  else $error("cbd_sync_correlator: no valid correlation candidate");

  pilot_on_grid_only_a :
  assert property (rank_i && locked_i |=> !winner_q.index[2])
  else $error("cbd_sync_correlator: on-grid pilot winner outside candidates 0 to 3");

  uw_alignment_zero_a :
  assert property (rank_i && !locked_i && !oqpsk_i |=> !winner_q.index[2])
  else $error("cbd_sync_correlator: UW winner in alignment 1 outside OQPSK");

  steps_apart_a :
  assert property (correlate_i |-> !rotate_i && !rank_i)
  else $error("cbd_sync_correlator: correlate step overlaps a later step");
`endif

endmodule
