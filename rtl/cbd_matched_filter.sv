// Root-raised-cosine matched filter of one job with the filter history of its context in SRAM.

module cbd_matched_filter #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type iq_t = cbd_pkg::iq_t,
    parameter int unsigned MulAW = 22,
    parameter int unsigned MulBW = 25,
    localparam int unsigned MulPW = MulAW + MulBW,
    localparam int unsigned CtxW = $clog2(Cfg.num_contexts),
    localparam int unsigned IndexW = 16
) (
    input  logic                        clk_i,
    input  logic                        free_clk_i,    // feeds the bank gates
    input  logic                        test_en_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,        // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    // Job
    input  logic                        start_i,
    input  logic           [  CtxW-1:0] ctx_i,
    input  cbd_pkg::rate_e              rate_i,
    input  logic                        hist_valid_i,  // the context has run a job since its init
    input  logic           [IndexW-1:0] j_first_i,     // MF sample index of the first output
    output logic                        busy_o,
    output logic                        done_o,
    // Decimated samples
    input  logic                        z_valid_i,
    output logic                        z_ready_o,
    input  iq_t                         z_i,
    // MF samples, one cycle each
    output logic                        w_valid_o,
    output logic           [IndexW-1:0] w_index_o,
    output iq_t                         w_o,
    input  logic                        hold_i,
    // Shared multipliers
    output logic                        mul_req_o,
    output logic signed    [ MulAW-1:0] mul0_a_o,
    output logic signed    [ MulBW-1:0] mul0_b_o,
    output logic signed    [ MulAW-1:0] mul1_a_o,
    output logic signed    [ MulBW-1:0] mul1_b_o,
    input  logic signed    [ MulPW-1:0] mul0_p_i,
    input  logic signed    [ MulPW-1:0] mul1_p_i
);

  localparam int unsigned MfW = cbd_pkg::MfW;
  localparam int unsigned Beats = cbd_pkg::JobSamples / 4;  // decimated samples per job
  localparam int unsigned HistDepth = 64;  // decimated samples kept per context
  localparam int unsigned BufDepth = HistDepth + Beats;
  localparam int unsigned BufW = $clog2(BufDepth);
  localparam int unsigned WordsPerCtx = HistDepth / 2;
  localparam int unsigned WordW = $clog2(WordsPerCtx);
  localparam int unsigned RamDepth = Cfg.num_contexts * WordsPerCtx;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned Taps4800 = 33;
  localparam int unsigned Taps2400 = 65;
  localparam int unsigned TapW = $clog2(Taps2400);
  localparam int unsigned OutW = $clog2(Beats + 1);
  localparam int unsigned AccW = 40;

  // JOB REGISTERS

  logic active_q;
  logic [CtxW-1:0] ctx_q;
  logic fast_q;  // 4,800 baud
  logic hist_valid_q;
  logic [IndexW-1:0] j_first_q;
  logic [1:0] block_q;  // job index modulo 4 places the job in the history ring

  // History load and write-back
  logic loading_q;
  logic [WordW-1:0] load_step_q;
  logic load_data_q;  // read data of the previous cycle is due
  logic [BufW-1:0] load_local_q;
  logic writing_q;
  logic [2:0] write_step_q;
  logic written_q;

  // Beats
  logic [OutW-1:0] beats_q;

  // Multiply-accumulate
  logic [OutW-1:0] issue_out_q;
  logic [TapW-1:0] tap_q;
  logic op_valid_q;
  logic op_first_q;
  logic op_last_q;
  logic signed [MfW-1:0] op_coef_q;
  iq_t op_z_q;
  logic signed [AccW-1:0] acc_i_q;
  logic signed [AccW-1:0] acc_q_q;
  logic fin_q;

  // Products are registered before they are summed, because the shared multipliers of the back
  // leave no time for the accumulator in the same cycle
  logic prod_valid_q;
  logic prod_first_q;
  logic prod_last_q;
  logic signed [AccW-1:0] prod_i_q;
  logic signed [AccW-1:0] prod_q_q;
  logic [OutW-1:0] results_q;

  iq_t buffer_q[BufDepth];

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic [2*32-1:0] ram_wdata;
  logic [2*32-1:0] ram_rdata;

  // HELPERS

  function automatic logic signed [MfW-1:0] round_sat(logic signed [AccW-1:0] value);
    logic signed [AccW-1:0] rounded;
    rounded = (value + (AccW'(1) <<< 14)) >>> 15;
    if (rounded > AccW'(2 ** (MfW - 1) - 1)) begin
      return MfW'(2 ** (MfW - 1) - 1);
    end else if (rounded < -AccW'(2 ** (MfW - 1))) begin
      return MfW'(-(2 ** (MfW - 1)));
    end
    return rounded[MfW-1:0];
  endfunction

  function automatic logic signed [MfW-1:0] coefficient(logic fast, logic [TapW-1:0] tap);
    if (fast) begin
      return (tap < TapW'(Taps4800)) ? cbd_tables_pkg::RRC4[tap[TapW-2:0]] : '0;
    end
    for (int index = 0; index < Taps2400; index++) begin
      if (tap == TapW'(index)) begin
        return cbd_tables_pkg::RRC8[index];
      end
    end
    return '0;
  endfunction

  // SEQUENCE

  logic             adv;
  logic [ OutW-1:0] outputs;
  logic [ TapW-1:0] last_tap;
  logic [ BufW-1:0] newest;  // buffer slot of the newest sample of output issue_out_q
  logic             issue;
  logic             load_last;
  logic             write_ready;
  logic [WordW-1:0] load_word;
  logic [ BufW-1:0] load_local;

  assign adv = !hold_i;
  assign outputs = fast_q ? OutW'(Beats) : OutW'(Beats / 2);
  assign last_tap = fast_q ? TapW'(Taps4800 - 1) : TapW'(Taps2400 - 1);
  assign newest = fast_q ? BufW'(HistDepth) + BufW'(issue_out_q)
                         : BufW'(HistDepth + 1) + BufW'({issue_out_q, 1'b0});

  // Slots past the buffer read as zero, so the read stays inside the array
  iq_t tap_sample;

  always_comb begin
    tap_sample = '0;
    for (int slot = 0; slot < BufDepth; slot++) begin
      if (newest - tap_q == BufW'(slot)) begin
        tap_sample = buffer_q[slot];
      end
    end
  end

  // Output b needs its newest sample, the older ones are already in the buffer
  assign issue = active_q && !loading_q && !load_data_q && (issue_out_q < outputs) &&
                 ((tap_q != '0) || (BufW'(beats_q) + BufW'(HistDepth) > newest));

  // The 4,800-baud filter reads 32 samples of history, the 2,400-baud one all 64
  assign load_last = fast_q ? (load_step_q == WordW'(WordsPerCtx / 2 - 1))
                            : (load_step_q == WordW'(WordsPerCtx - 1));
  assign load_local = fast_q ? BufW'(HistDepth / 2) + BufW'({load_step_q, 1'b0})
                             : BufW'({load_step_q, 1'b0});
  // Ring position of buffer slot L is (16 n + L) mod 64, that is word (8 n + L / 2) mod 32
  assign load_word = {block_q, 3'b000} + WordW'(load_local >> 1);
  assign write_ready = active_q && !loading_q && !load_data_q && !written_q &&
                       (beats_q == OutW'(Beats));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      ctx_q        <= '0;
      fast_q       <= 1'b0;
      hist_valid_q <= 1'b0;
      j_first_q    <= '0;
      block_q      <= '0;
      loading_q    <= 1'b0;
      load_step_q  <= '0;
      load_data_q  <= 1'b0;
      load_local_q <= '0;
      writing_q    <= 1'b0;
      write_step_q <= '0;
      written_q    <= 1'b0;
      beats_q      <= '0;
      issue_out_q  <= '0;
      tap_q        <= '0;
      op_valid_q   <= 1'b0;
      op_first_q   <= 1'b0;
      op_last_q    <= 1'b0;
      op_coef_q    <= '0;
      op_z_q       <= '0;
      acc_i_q      <= '0;
      acc_q_q      <= '0;
      fin_q        <= 1'b0;
      prod_valid_q <= 1'b0;
      prod_first_q <= 1'b0;
      prod_last_q  <= 1'b0;
      prod_i_q     <= '0;
      prod_q_q     <= '0;
      results_q    <= '0;
    end else begin
      // Job start
      if (start_i) begin
        active_q     <= 1'b1;
        ctx_q        <= ctx_i;
        fast_q       <= (rate_i == cbd_pkg::Rate4800);
        hist_valid_q <= hist_valid_i;
        j_first_q    <= j_first_i;
        block_q      <= (rate_i == cbd_pkg::Rate4800) ? j_first_i[5:4] : j_first_i[4:3];
        loading_q    <= 1'b1;
        load_step_q  <= '0;
        written_q    <= 1'b0;
        beats_q      <= '0;
        issue_out_q  <= '0;
        tap_q        <= '0;
        results_q    <= '0;
      end

      // History load, two samples per word
      load_data_q <= 1'b0;
      if (loading_q) begin
        load_data_q  <= 1'b1;
        load_local_q <= load_local;
        load_step_q  <= load_step_q + 1'b1;
        if (load_last) begin
          loading_q <= 1'b0;
        end
      end

      // Write-back of this job's samples
      if (write_ready && !writing_q) begin
        writing_q    <= 1'b1;
        write_step_q <= '0;
      end else if (writing_q) begin
        write_step_q <= write_step_q + 1'b1;
        if (write_step_q == 3'(Beats / 2 - 1)) begin
          writing_q <= 1'b0;
          written_q <= 1'b1;
        end
      end

      if (z_valid_i && z_ready_o) begin
        beats_q <= beats_q + 1'b1;
      end

      // Issue stage
      if (adv) begin
        op_valid_q <= issue;
        if (issue) begin
          op_first_q <= (tap_q == '0);
          op_last_q  <= (tap_q == last_tap);
          op_coef_q  <= coefficient(fast_q, tap_q);
          op_z_q     <= tap_sample;
          if (tap_q == last_tap) begin
            tap_q       <= '0;
            issue_out_q <= issue_out_q + 1'b1;
          end else begin
            tap_q <= tap_q + 1'b1;
          end
        end
      end

      // Product stage
      if (adv) begin
        prod_valid_q <= op_valid_q;
        if (op_valid_q) begin
          prod_first_q <= op_first_q;
          prod_last_q  <= op_last_q;
          prod_i_q     <= AccW'(mul0_p_i);
          prod_q_q     <= AccW'(mul1_p_i);
        end
      end

      // Accumulate stage
      fin_q <= 1'b0;
      if (adv && prod_valid_q) begin
        acc_i_q <= prod_first_q ? prod_i_q : acc_i_q + prod_i_q;
        acc_q_q <= prod_first_q ? prod_q_q : acc_q_q + prod_q_q;
        fin_q   <= prod_last_q;
      end
      if (fin_q) begin
        results_q <= results_q + 1'b1;
      end

      if (done_o) begin
        active_q <= 1'b0;
      end
    end
  end

  // SAMPLE BUFFER

  // One gate per row. A history load writes two rows and a decimated sample one, and the sample
  // takes the row if both fall in the same cycle.
  logic [BufDepth-1:0] buffer_write;

  for (genvar r = 0; r < BufDepth; r++) begin : g_row
    iq_t  row_q;
    logic load_low;
    logic load_high;
    logic sample_write;
    logic row_clk;

    assign load_low = load_data_q && load_local_q == BufW'(r);
    assign load_high = load_data_q && load_local_q + 1'b1 == BufW'(r);
    assign sample_write = z_valid_i && z_ready_o && BufW'(HistDepth) + BufW'(beats_q) == BufW'(r);
    assign buffer_write[r] = load_low || load_high || sample_write;

    cbd_clock_gate u_gate (
        .clk_i    (free_clk_i),
        .en_i     (buffer_write[r]),
        .test_en_i(test_en_i),
        .clk_o    (row_clk)
    );

    always_ff @(posedge row_clk) begin
      if (buffer_write[r]) begin
        if (sample_write) begin
          row_q <= z_i;
        end else if (load_high) begin
          row_q <= hist_valid_q ? ram_rdata[63:32] : '0;
        end else begin
          row_q <= hist_valid_q ? ram_rdata[31:0] : '0;
        end
      end
    end

    assign buffer_q[r] = row_q;
  end

  // HISTORY RAM

  logic [BufW-1:0] write_local;

  assign write_local = BufW'(HistDepth) + BufW'({write_step_q, 1'b0});

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {ctx_q, load_word};
    ram_wdata = '0;
    for (int pair = 0; pair < Beats / 2; pair++) begin
      if (write_step_q == 3'(pair)) begin
        ram_wdata = {buffer_q[HistDepth+2*pair+1], buffer_q[HistDepth+2*pair]};
      end
    end
    if (loading_q) begin
      ram_en = hist_valid_q;
    end else if (writing_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = {ctx_q, {block_q, 3'b000} + WordW'(write_local >> 1)};
    end
  end

  cbd_sram_1p #(
      .Depth(RamDepth),
      .Width(2 * 32)
  ) u_history (
      .clk_i     (clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i (test_en_i),
      .en_i      (ram_en),
      .we_i      (ram_we),
      .addr_i    (ram_addr),
      .wdata_i   (ram_wdata),
      .rdata_o   (ram_rdata)
  );

  // OUTPUTS

  assign busy_o    = active_q;
  assign done_o    = active_q && written_q && (results_q == outputs) && !fin_q;
  assign z_ready_o = active_q && (beats_q < OutW'(Beats));
  assign w_valid_o = fin_q;
  assign w_index_o = j_first_q + IndexW'(results_q);
  assign w_o.i     = round_sat(acc_i_q);
  assign w_o.q     = round_sat(acc_q_q);

  // Products of two 16-bit values never reach the top bits
  logic unused_bits;
  assign unused_bits = ^{mul0_p_i[MulPW-1:AccW], mul1_p_i[MulPW-1:AccW]};

  assign mul_req_o = adv && op_valid_q;
  assign mul0_a_o = MulAW'(op_coef_q);
  assign mul0_b_o = MulBW'(op_z_q.i);
  assign mul1_a_o = MulAW'(op_coef_q);
  assign mul1_b_o = MulBW'(op_z_q.q);

  // ASSERTIONS

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q)
  else $error("cbd_matched_filter: start while a job is active");

  beat_in_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) z_valid_i && !active_q |-> !z_ready_o)
  else $error("cbd_matched_filter: beat accepted outside a job");

  beats_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beats_q <= OutW'(Beats))
  else $error("cbd_matched_filter: more than %0d beats in a job", Beats);

  results_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) results_q <= outputs)
  else $error("cbd_matched_filter: more outputs than the job holds");

  taps_in_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> newest >= tap_q)
  else $error("cbd_matched_filter: tap reaches before the history");

  // Buffer rows, checked in the runs with the gates open
`ifdef CBD_GATES_OPEN
  for (genvar r = 0; r < BufDepth; r++) begin : g_row_check
    buffer_hold_a :
    assert property (@(posedge free_clk_i) disable iff (!rst_ni) !buffer_write[r] |=> $stable(
        buffer_q[r]
    ))
    else $error("cbd_matched_filter: buffer row %0d changed without a write", r);
  end
`endif

  logic bank_open;  // any bank gate open, for the domain check of the top level

  assign bank_open = |buffer_write;

  ram_exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(loading_q && writing_q))
  else $error("cbd_matched_filter: history load and write-back overlap");

  z_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   z_valid_i && !z_ready_o |=> z_valid_i && $stable(
      z_i
  ))
  else $error("cbd_matched_filter: beat dropped or changed while stalled");
`endif

endmodule
