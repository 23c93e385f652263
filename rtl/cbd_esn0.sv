// Es/N0 of the unique word from the last 32 derotated values of each context.

module cbd_esn0 #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type iq_t = cbd_pkg::iq_t,
    localparam int unsigned CtxW = cbd_pkg::CtxW,
    localparam int unsigned UwLen = 32,
    localparam int unsigned PosW = $clog2(UwLen),
    localparam int unsigned EsnoW = cbd_pkg::EsnoW
) (
    input logic clk_i,
    input logic free_clk_i,  // feeds the row gates of the flop RAMs
    input logic test_en_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET

    // DEROTATED VALUES BEFORE LOCK
    input logic write_i,
    input logic [CtxW-1:0] write_ctx_i,
    input logic [PosW-1:0] write_pos_i,
    input logic write_full_i,  // the position holds a value of this burst
    input iq_t write_value_i,
    output logic signed [cbd_pkg::MfW-1:0] replaced_q_o,  // Q the write replaced, the cycle after it

    // ESTIMATE AT UW LOCK
    input  logic                           start_i,
    input  logic        [        CtxW-1:0] start_ctx_i,
    input  logic        [        PosW-1:0] oldest_pos_i,  // ring position of the first UW symbol
    input  logic signed [cbd_pkg::MfW-1:0] before_q_i,    // Q of the beat before it
    input  logic        [             1:0] rotation_i,
    input  logic                           skewed_i,      // OQPSK alignment 1
    input  logic                           qpsk_i,
    input  logic        [       UwLen-1:0] uw_i,
    output logic                           busy_o,
    output logic                           done_o,
    output logic signed [       EsnoW-1:0] esn0_o
);

  localparam int unsigned MfW = cbd_pkg::MfW;
  localparam int unsigned Depth = (2 ** CtxW) * UwLen;  // every context index, so ctx and position form the address
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RotW = MfW + 1;  // a negated or rotated -32768
  localparam int unsigned ProjW = RotW + 2;
  localparam logic signed [9:0] Scale = 10'sd181;  // 1/sqrt(2) in Q8
  localparam int unsigned ScaledW = ProjW + 8;
  localparam int unsigned SumW = 24;
  localparam int unsigned EnergyW = 38;
  localparam int unsigned LogInW = 44;
  localparam int unsigned DenLowW = LogInW / 2;  // 32 E - Sa^2 is formed in two halves
  localparam int unsigned DenHighW = LogInW - DenLowW;
  localparam int unsigned LogW = $clog2(LogInW) + 8;
  localparam int unsigned DiffW = LogW + 1;
  localparam logic signed [10:0] DbScale = 11'sd771;  // 1/16 dB per 1/256 octave, in Q12
  localparam int unsigned DbW = DiffW + 11;
  localparam int unsigned DbShift = 12;
  localparam int unsigned StepW = 7;

  // Sequence steps: reads on even steps 0 to 62, each entry registered on the next step, its
  // terms formed over the two after it in a two-stage pipeline and added two steps later, then
  // the square of Sa through the same pipeline, the logarithms and the result
  localparam logic [StepW-1:0] StepReadEnd = StepW'(2 * UwLen);
  localparam logic [StepW-1:0] StepLastSum = StepReadEnd + 1;
  localparam logic [StepW-1:0] StepSquare = StepLastSum + 2;
  localparam logic [StepW-1:0] StepNum = StepLastSum + 4;
  localparam logic [StepW-1:0] StepLogNum = StepLastSum + 5;
  localparam logic [StepW-1:0] StepDen = StepLastSum + 6;
  localparam logic [StepW-1:0] StepLogDen = StepLastSum + 7;
  localparam logic [StepW-1:0] StepResult = StepLastSum + 8;

  if (!Cfg.enable_esn0) begin : g_build_error
    $error("cbd_esn0: instantiated in a build without the estimator");
  end

  // SEQUENCE STATE

  logic                      busy_q;
  logic        [  StepW-1:0] step_q;
  logic        [   CtxW-1:0] ctx_q;
  logic        [   PosW-1:0] oldest_q;
  logic        [        1:0] rotation_q;
  logic                      skewed_q;
  logic                      qpsk_q;
  logic        [  UwLen-1:0] uw_q;
  logic signed [   SumW-1:0] sum_q;  // Sa
  logic        [EnergyW-1:0] energy_q;  // E
  logic        [ LogInW-1:0] num_q;
  logic        [ LogInW-1:0] den_q;
  logic        [   LogW-1:0] log_num_q;
  logic        [   LogW-1:0] log_den_q;
  logic signed [  EsnoW-1:0] esn0_q;
  logic                      done_q;

  // Start request, registered before it steers the sequence
  logic                      start_q;
  logic        [   CtxW-1:0] start_ctx_q;
  logic        [   PosW-1:0] start_oldest_q;
  logic        [        1:0] start_rotation_q;
  logic                      start_skewed_q;
  logic                      start_qpsk_q;
  logic        [  UwLen-1:0] start_uw_q;
  logic signed [    MfW-1:0] start_before_q_q;

  logic                      step_odd;
  logic        [   PosW-1:0] entry;  // entry read on this step
  logic        [   PosW-1:0] sum_entry;  // entry summed on this step
  logic                      sum_i_step;
  logic                      sum_q_step;
  iq_t                       entry_q;
  logic                      read;
  logic        [  AddrW-1:0] read_addr;
  iq_t                       ring_rdata;

  assign step_odd   = step_q[0];
  assign entry      = step_q[PosW:1];
  assign sum_entry  = entry - 1'b1;
  assign read       = busy_q && !step_odd && (step_q < StepReadEnd);
  assign sum_i_step = !step_odd && (step_q != '0) && (step_q <= StepReadEnd);
  assign sum_q_step = step_odd && (step_q > 1) && (step_q <= StepLastSum);
  assign read_addr  = {ctx_q, oldest_q + entry};

  // RING RAM

  // A write first reads the entry it replaces and stores one cycle later. The replaced Q value is
  // the Q before the oldest entry, which alignment 1 pairs with the oldest I. Frame sync keeps it
  // with its UW candidate, because later writes of other contexts come before the estimate.
  logic                    write_pending_q;
  logic        [AddrW-1:0] write_addr_q;
  iq_t                     write_value_q;
  logic                    write_full_q;
  logic signed [  MfW-1:0] prev_q_q;  // Q of the entry before the one in entry_q

  cbd_sram_1p #(
      .Depth(Depth),
      .Width($bits(iq_t))
  ) u_ring (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .en_i(write_i || write_pending_q || read),
      .we_i(write_pending_q),
      .addr_i(write_pending_q ? write_addr_q : write_i ? {write_ctx_i, write_pos_i} : read_addr),
      .wdata_i(write_value_q),
      .rdata_o(ring_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pending_q <= 1'b0;
      write_addr_q    <= '0;
      write_value_q   <= '0;
      write_full_q    <= 1'b0;
    end else begin
      write_pending_q <= write_i;
      if (write_i) begin
        write_addr_q  <= {write_ctx_i, write_pos_i};
        write_value_q <= write_value_i;
        write_full_q  <= write_full_i;
      end
    end
  end

  // PROJECTION ONTO THE UW

  // Alignment 1 pairs the Q of the entry before with the negated I of this one
  logic signed [   RotW-1:0] pair_i;
  logic signed [   RotW-1:0] pair_q;
  logic signed [   RotW-1:0] rot_i;
  logic signed [   RotW-1:0] rot_q;
  logic signed [  ProjW-1:0] proj;
  logic signed [  ProjW-1:0] signed_proj;
  logic signed [  ProjW-1:0] proj_q;
  logic signed [ScaledW-1:0] scaled;
  logic signed [   SumW-1:0] term;  // p(i)
  logic                      weight_negative;

  assign pair_i = skewed_q ? RotW'(prev_q_q) : RotW'(entry_q.i);
  assign pair_q = skewed_q ? -RotW'(entry_q.i) : RotW'(entry_q.q);

  always_comb begin
    case (rotation_q)
      2'd0: begin
        rot_i = pair_i;
        rot_q = pair_q;
      end
      2'd1: begin
        rot_i = pair_q;
        rot_q = -pair_i;
      end
      2'd2: begin
        rot_i = -pair_i;
        rot_q = -pair_q;
      end
      default: begin
        rot_i = -pair_q;
        rot_q = pair_i;
      end
    endcase
  end

  assign weight_negative = uw_q[PosW'(UwLen-1)-sum_entry];
  assign proj = qpsk_q ? ProjW'(rot_i) + ProjW'(rot_q) : ProjW'(rot_i);
  assign signed_proj = weight_negative ? -proj : proj;
  assign scaled = ScaledW'(proj_q) * ScaledW'(Scale);
  assign term = qpsk_q ? SumW'(scaled >>> 8) : SumW'(proj_q);

  // SQUARER

  // One squarer serves I and Q of the registered pair in turn, and Sa last
  logic signed [  SumW-1:0] square_in;
  logic signed [  SumW-1:0] square_in_q;
  logic        [LogInW-1:0] square;

  always_comb begin
    if (step_q == StepSquare) begin
      square_in = sum_q;
    end else if (step_odd) begin
      square_in = SumW'(pair_q);
    end else begin
      square_in = SumW'(pair_i);
    end
  end

  assign square = LogInW'(square_in_q * square_in_q);

  // Operands are registered before the products and products before the sums, so no product
  // shares a cycle with a selection or an adder
  logic signed [   SumW-1:0] term_q;
  logic        [ LogInW-1:0] square_q;
  logic                      form_i_q;  // proj_q and square_in_q hold the I operands of an entry
  logic                      form_q_q;  // square_in_q holds the Q operand of an entry
  logic                      add_i_q;  // term_q and square_q hold the I terms of an entry
  logic                      add_q_q;  // square_q holds the Q term of an entry

  // LOGARITHMS

  logic        [ LogInW-1:0] log_in;
  logic        [   LogW-1:0] log_out;
  logic signed [EnergyW+5:0] den_full_q;  // 32 E - Sa^2
  logic signed [  DiffW-1:0] log_diff;
  logic signed [    DbW-1:0] db_scaled;
  logic signed [    DbW-1:0] db_rounded;

  assign log_in = (step_q == StepLogNum) ? num_q : den_q;

  // The low half of 32 E - Sa^2 is taken with Sa^2 in square_q, the high half a step later from
  // num_q with the borrow, so no cycle holds the whole subtraction
  logic [  LogInW-1:0] energy_scaled;  // 32 E
  logic [   DenLowW:0] den_low;  // with its borrow
  logic [DenHighW-1:0] den_high;
  logic                borrow_q;

  assign energy_scaled = {1'b0, energy_q, 5'b0};
  assign den_low = {1'b0, energy_scaled[DenLowW-1:0]} - {1'b0, square_q[DenLowW-1:0]};
  assign den_high = energy_scaled[LogInW-1:DenLowW] - num_q[LogInW-1:DenLowW] - DenHighW'(borrow_q);

  cbd_log2 #(
      .InW(LogInW)
  ) u_log2 (
      .x_i  (log_in),
      .log_o(log_out)
  );

  assign log_diff   = $signed({1'b0, log_num_q}) - $signed({1'b0, log_den_q});
  assign db_scaled  = DbW'(log_diff) * DbW'(DbScale);
  assign db_rounded = (db_scaled + DbW'(2 ** (DbShift - 1))) >>> DbShift;

  function automatic logic signed [EsnoW-1:0] saturate(logic signed [DbW-1:0] value);
    if (value > DbW'(2 ** (EsnoW - 1) - 1)) begin
      return {1'b0, {(EsnoW - 1) {1'b1}}};
    end else if (value < -DbW'(2 ** (EsnoW - 1))) begin
      return {1'b1, {(EsnoW - 1) {1'b0}}};
    end
    return EsnoW'(value);
  endfunction

  // SEQUENCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      step_q      <= '0;
      ctx_q       <= '0;
      oldest_q    <= '0;
      rotation_q  <= '0;
      skewed_q    <= 1'b0;
      prev_q_q    <= '0;
      qpsk_q      <= 1'b0;
      uw_q        <= '0;
      sum_q       <= '0;
      energy_q    <= '0;
      entry_q     <= '0;
      num_q       <= '0;
      den_q       <= '0;
      log_num_q   <= '0;
      log_den_q   <= '0;
      esn0_q      <= '0;
      done_q      <= 1'b0;
      proj_q      <= '0;
      square_in_q <= '0;
      term_q      <= '0;
      square_q    <= '0;
      form_i_q    <= 1'b0;
      form_q_q    <= 1'b0;
      add_i_q     <= 1'b0;
      add_q_q     <= 1'b0;
      den_full_q  <= '0;
      borrow_q    <= 1'b0;
    end else begin
      done_q      <= 1'b0;
      proj_q      <= signed_proj;
      square_in_q <= square_in;
      term_q      <= term;
      square_q    <= square;
      form_i_q    <= busy_q && sum_i_step;
      form_q_q    <= busy_q && sum_q_step;
      add_i_q     <= form_i_q;
      add_q_q     <= form_q_q;

      if (start_q && !busy_q) begin
        busy_q     <= 1'b1;
        prev_q_q   <= start_before_q_q;
        step_q     <= '0;
        ctx_q      <= start_ctx_q;
        oldest_q   <= start_oldest_q;
        rotation_q <= start_rotation_q;
        skewed_q   <= start_skewed_q;
        qpsk_q     <= start_qpsk_q;
        uw_q       <= start_uw_q;
        sum_q      <= '0;
        energy_q   <= '0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;

        // Entry sums
        if (step_odd) begin
          entry_q <= ring_rdata;
          if (step_q != 1) begin
            prev_q_q <= entry_q.q;
          end
        end
        if (add_i_q) begin
          sum_q    <= sum_q + term_q;
          energy_q <= energy_q + EnergyW'(square_q);
        end
        if (add_q_q) begin
          energy_q <= energy_q + EnergyW'(square_q);
        end

        // Result
        if (step_q == StepNum) begin
          num_q                   <= square_q;
          den_full_q[DenLowW-1:0] <= den_low[DenLowW-1:0];
          borrow_q                <= den_low[DenLowW];
        end
        if (step_q == StepLogNum) begin
          log_num_q                    <= log_out;
          den_full_q[LogInW-1:DenLowW] <= den_high;
        end
        if (step_q == StepDen) begin
          den_q <= (den_full_q > 0) ? den_full_q : LogInW'(1);
        end
        if (step_q == StepLogDen) begin
          log_den_q <= log_out;
        end
        if (step_q == StepResult) begin
          esn0_q <= saturate(db_rounded);
          done_q <= 1'b1;
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Start arguments are taken in every cycle, and used only after a start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q          <= 1'b0;
      start_ctx_q      <= '0;
      start_oldest_q   <= '0;
      start_rotation_q <= '0;
      start_skewed_q   <= 1'b0;
      start_qpsk_q     <= 1'b0;
      start_uw_q       <= '0;
      start_before_q_q <= '0;
    end else begin
      start_q          <= start_i;
      start_ctx_q      <= start_ctx_i;
      start_oldest_q   <= oldest_pos_i;
      start_rotation_q <= rotation_i;
      start_skewed_q   <= skewed_i;
      start_qpsk_q     <= qpsk_i;
      start_uw_q       <= uw_i;
      start_before_q_q <= before_q_i;
    end
  end

  // The first symbol of a burst has no Q before it, which counts as zero
  assign replaced_q_o = write_full_q ? ring_rdata.q : '0;

  assign busy_o = busy_q || start_q;
  assign done_o = done_q;
  assign esn0_o = esn0_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); write_while_busy_a :
  assert property (!(write_i && busy_q))
  else $error("cbd_esn0: ring write during an estimate");

  start_while_busy_a :
  assert property (!(start_i && (busy_q || start_q)))
  else $error("cbd_esn0: start during an estimate");

  write_back_to_back_a :
  assert property (!(write_i && write_pending_q))
  else $error("cbd_esn0: ring write while the previous one is pending");

  start_while_writing_a :
  assert property (!(start_i && (write_i || write_pending_q)))
  else $error("cbd_esn0: start before the last ring write has landed");

  skewed_only_qpsk_a :
  assert property (start_i && skewed_i |-> qpsk_i)
  else $error("cbd_esn0: alignment 1 for BPSK");

  // Sa and E stay far inside their widths, so the square of Sa and 32 E fit the logarithm input.
  sum_range_a :
  assert property (busy_q |-> (sum_q < SumW'(2 ** 22)) && (sum_q > -SumW'(2 ** 22)))
  else $error("cbd_esn0: Sa %0d out of range", sum_q);

  energy_range_a :
  assert property (busy_q |-> energy_q <= EnergyW'(2) ** 36)
  else $error("cbd_esn0: E %0d out of range", energy_q);

  done_pulse_a :
  assert property (done_q |=> !done_q)
  else $error("cbd_esn0: done held for two cycles");
`endif

endmodule
