// Band scanner: a windowed 256-point FFT every 128 samples and the peak tests on its bins.

module cbd_scanner #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type req_t = cbd_pkg::ring_req_t,
    parameter type rsp_t = cbd_pkg::ring_rsp_t,
    parameter type scan_cfg_t = cbd_pkg::scan_cfg_t,
    parameter type peak_t = cbd_pkg::peak_t,
    parameter int unsigned PeakDepth = 4
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,    // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    input logic test_en_i,

    // Sample count and frame tick of the ring
    input logic [cbd_pkg::CountW-1:0] count_i,
    input logic                       tick_i,

    // Register snapshot of the latest tick
    input logic      enable_i,
    input scan_cfg_t cfg_i,

    // Frame sample reads
    output logic ring_req_valid_o,
    input  logic ring_req_ready_i,
    output req_t ring_req_o,
    input  logic ring_rsp_valid_i,
    input  rsp_t ring_rsp_i,

    // Peaks and frame markers
    output logic  peak_valid_o,
    input  logic  peak_ready_i,
    output peak_t peak_o,

    // Status and counter events
    output logic learning_o,
    output logic peak_event_o,
    output logic frame_event_o,
    output logic late_event_o,

    // Domain enables, for the checks of the top level
    output logic scan_enable_o,
    output logic engine_enable_o
);

  import cbd_pkg::*;

  localparam int unsigned FrameStepW = 7;  // a frame starts every 128 samples
  localparam int unsigned FrameLength = 256;
  localparam int unsigned FrameNumberW = CountW - FrameStepW;
  localparam int unsigned LearnW = 8;
  localparam int unsigned MinLearn = 4;
  localparam int unsigned OperandW = 17;
  localparam int unsigned ProductW = 34;
  localparam int unsigned Points = 256;
  localparam int unsigned WordW = 32;
  localparam int unsigned PeakPtrW = $clog2(PeakDepth);
  localparam int unsigned PeakCountW = PeakPtrW + 1;

  // FRAME CONTROL CLOCK

  // The frame of a tick is formed from the count over the two cycles before the tick, so the
  // domain opens while the count is within four samples of the tick (124 to 127 modulo 128).
  // That term covers the tick itself, which has the input stream's valid in its cone.
  logic                  clk_scan;
  logic                  scan_enable;
  logic                  scan_active;
  logic                  tick_near;
  logic                  pending_q;
  logic                  busy_q;
  logic [PeakCountW-1:0] peak_count_q;

  assign tick_near   = &count_i[FrameStepW-1:2];
  assign scan_active = pending_q || busy_q || peak_count_q != '0;
  assign scan_enable = tick_near || scan_active;

  cbd_clock_gate u_scan_gate (
      .clk_i    (clk_i),
      .en_i     (scan_enable),
      .test_en_i(test_en_i),
      .clk_o    (clk_scan)
  );

  // FRAME CONTROL

  // A ticked frame waits in pending until the engine is free. If the next tick finds it still
  // waiting, it is dropped as late and the learning period starts again. The snapshot of a tick
  // is seen from the cycle after it, so a frame ticked with the enable clear is dropped there.
  logic [FrameNumberW-1:0] pending_frame_q;
  logic [      LearnW-1:0] learn_q;  // L of the next frame
  logic [             1:0] slot_q;  // history slot of the next frame
  logic                    start;
  logic                    late;
  logic                    disabled;
  logic                    engine_done;

  // The count two cycles before a tick lies in the same 128-sample step, since the tick is the
  // last sample of that step, so the frame of the tick is subtracted over two cycles beforehand,
  // low half and then high half with its borrow.
  localparam int unsigned FrameLowW = FrameNumberW / 2;

  logic [             FrameLowW:0] frame_low_q;  // with the borrow on top
  logic [FrameNumberW-1:FrameLowW] frame_high_q;
  logic [        FrameNumberW-1:0] count_frame_q;

  always_ff @(posedge clk_scan or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_low_q   <= '0;
      frame_high_q  <= '0;
      count_frame_q <= '0;
    end else begin
      frame_low_q <= {1'b0, count_i[FrameStepW+:FrameLowW]} - 1'b1;
      frame_high_q <= count_i[CountW-1:FrameStepW+FrameLowW];
      count_frame_q <= {
        frame_high_q - (FrameNumberW - FrameLowW)'(frame_low_q[FrameLowW]),
        frame_low_q[FrameLowW-1:0]
      };
    end
  end

  assign start    = pending_q && enable_i && !busy_q;
  assign late     = tick_i && pending_q && !start;
  assign disabled = pending_q && !enable_i && !tick_i;

  always_ff @(posedge clk_scan or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      pending_frame_q <= '0;
      learn_q         <= '0;
      slot_q          <= '0;
      busy_q          <= 1'b0;
    end else begin
      if (start) begin
        busy_q    <= 1'b1;
        pending_q <= 1'b0;
        learn_q   <= (&learn_q) ? learn_q : learn_q + 1'b1;
        slot_q    <= slot_q + 1'b1;
      end else if (engine_done) begin
        busy_q <= 1'b0;
      end

      // A disabled tick clears the learning count, so setting the enable again restarts it
      if (disabled) begin
        pending_q <= 1'b0;
        learn_q   <= '0;
      end
      if (tick_i) begin
        pending_q       <= 1'b1;
        pending_frame_q <= count_frame_q;
        if (late) begin
          learn_q <= '0;
        end
      end
    end
  end

  assign learning_o   = (learn_q < LearnW'(MinLearn)) || (learn_q < cfg_i.learn_frames);
  assign late_event_o = late;

  // ENGINE CLOCK

  logic clk_engine;
  logic engine_enable;

  // The engine clock runs from the start cycle to the end of the bin pass
  assign engine_enable = busy_q || start;

  cbd_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (engine_enable),
      .test_en_i(test_en_i),
      .clk_o    (clk_engine)
  );

  // ENGINE, GATED CLOCK

  typedef enum logic [1:0] {
    EngineIdle,
    EngineFft,
    EngineBins
  } engine_e;  // the fourth code is unused

  engine_e                      engine_q;
  logic      [FrameNumberW-1:0] frame_q;
  scan_cfg_t                    settings_q;
  logic      [      LearnW-1:0] frame_learn_q;
  logic      [             1:0] frame_slot_q;
  logic                         fft_done;
  logic                         bins_start;

  assign bins_start = fft_done;

  always_ff @(posedge clk_engine or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= EngineIdle;
    end else begin
      unique case (engine_q)
        EngineIdle: begin
          if (start) begin
            engine_q <= EngineFft;
          end
        end
        EngineFft: begin
          if (fft_done) begin
            engine_q <= EngineBins;
          end
        end
        EngineBins: begin
          if (engine_done) begin
            engine_q <= EngineIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_engine) begin
    if (start) begin
      frame_q       <= pending_frame_q;
      settings_q    <= cfg_i;
      frame_learn_q <= learn_q;
      frame_slot_q  <= slot_q;
    end
  end

  // FFT AND BIN PASS CLOCKS

  logic clk_fft;
  logic clk_bins;
  logic fft_enable;
  logic bins_enable;

  assign fft_enable  = start || engine_q == EngineFft;
  assign bins_enable = fft_done || engine_q == EngineBins;

  cbd_clock_gate u_fft_gate (
      .clk_i    (clk_i),
      .en_i     (fft_enable),
      .test_en_i(test_en_i),
      .clk_o    (clk_fft)
  );

  cbd_clock_gate u_bins_gate (
      .clk_i    (clk_i),
      .en_i     (bins_enable),
      .test_en_i(test_en_i),
      .clk_o    (clk_bins)
  );

  // SHARED FFT RAM AND MULTIPLIER

  logic                       fft_ram_en;
  logic                       fft_ram_we;
  logic        [         7:0] fft_ram_addr;
  logic        [   WordW-1:0] fft_ram_wdata;
  logic                       bins_ram_en;
  logic        [         7:0] bins_ram_addr;
  logic                       ram_en;
  logic        [         7:0] ram_addr;
  logic        [   WordW-1:0] ram_rdata;
  logic signed [OperandW-1:0] fft_mul_a;
  logic signed [OperandW-1:0] fft_mul_b;
  logic signed [OperandW-1:0] bins_mul_a;
  logic signed [OperandW-1:0] bins_mul_b;
  logic signed [OperandW-1:0] mul_a;
  logic signed [OperandW-1:0] mul_b;
  logic signed [ProductW-1:0] mul_p;

  assign ram_en   = fft_ram_en || bins_ram_en;
  assign ram_addr = bins_ram_en ? bins_ram_addr : fft_ram_addr;

  cbd_sram_1p #(
      .Depth(Points),
      .Width(WordW)
  ) u_fft_ram (
      .clk_i     (clk_engine),
      .free_clk_i(clk_i),
      .test_en_i (test_en_i),
      .en_i      (ram_en),
      .we_i      (fft_ram_we),
      .addr_i    (ram_addr),
      .wdata_i   (fft_ram_wdata),
      .rdata_o   (ram_rdata)
  );

  assign mul_a = (engine_q == EngineBins) ? bins_mul_a : fft_mul_a;
  assign mul_b = (engine_q == EngineBins) ? bins_mul_b : fft_mul_b;
  assign mul_p = ProductW'(mul_a) * ProductW'(mul_b);

  // The bin pass takes each product a cycle late, which keeps its power sum off the multiplier
  logic signed [ProductW-1:0] bins_product_q;

  always_ff @(posedge clk_bins) begin
    bins_product_q <= mul_p;
  end

  // FRONT HALF: READ, WINDOW, FFT

  cbd_scanner_fft #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_fft (
      .clk_i           (clk_fft),
      .rst_ni          (rst_ni),
      .start_i         (start),
      .base_i          ({frame_q, FrameStepW'(0)}),
      .done_o          (fft_done),
      .ring_req_valid_o(ring_req_valid_o),
      .ring_req_ready_i(ring_req_ready_i),
      .ring_req_o      (ring_req_o),
      .ring_rsp_valid_i(ring_rsp_valid_i),
      .ring_rsp_i      (ring_rsp_i),
      .ram_en_o        (fft_ram_en),
      .ram_we_o        (fft_ram_we),
      .ram_addr_o      (fft_ram_addr),
      .ram_wdata_o     (fft_ram_wdata),
      .ram_rdata_i     (ram_rdata),
      .mul_a_o         (fft_mul_a),
      .mul_b_o         (fft_mul_b),
      .mul_p_i         (mul_p)
  );

  // BACK HALF: BIN PASS

  logic  push_valid;
  logic  push_ready;
  peak_t push;

  cbd_scanner_bins #(
      .scan_cfg_t(scan_cfg_t),
      .peak_t    (peak_t)
  ) u_bins (
      .clk_i       (clk_bins),
      .free_clk_i  (clk_i),
      .test_en_i   (test_en_i),
      .rst_ni      (rst_ni),
      .start_i     (bins_start),
      .frame_i     (frame_q[FrameW-1:0]),
      .learn_i     (frame_learn_q),
      .slot_i      (frame_slot_q),
      .cfg_i       (settings_q),
      .done_o      (engine_done),
      .ram_en_o    (bins_ram_en),
      .ram_addr_o  (bins_ram_addr),
      .ram_rdata_i (ram_rdata),
      .mul_a_o     (bins_mul_a),
      .mul_b_o     (bins_mul_b),
      .mul_p_i     (bins_product_q),
      .push_valid_o(push_valid),
      .push_ready_i(push_ready),
      .push_o      (push)
  );

  assign frame_event_o = engine_done;

  // PEAK FIFO

  peak_t                peak_fifo_q[PeakDepth];
  logic  [PeakPtrW-1:0] peak_wr_q;
  logic  [PeakPtrW-1:0] peak_rd_q;
  logic                 push_fire;
  logic                 pop_fire;

  assign push_ready = peak_count_q < PeakCountW'(PeakDepth);
  assign push_fire = push_valid && push_ready;
  assign pop_fire = peak_valid_o && peak_ready_i;
  assign peak_valid_o = peak_count_q != '0;
  assign peak_o = peak_fifo_q[peak_rd_q];
  assign peak_event_o = push_fire && !push.marker;

  assign scan_enable_o = scan_enable;
  assign engine_enable_o = engine_enable;

  always_ff @(posedge clk_scan or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_wr_q    <= '0;
      peak_rd_q    <= '0;
      peak_count_q <= '0;
    end else begin
      if (push_fire) begin
        peak_wr_q <= (peak_wr_q == PeakPtrW'(PeakDepth - 1)) ? '0 : peak_wr_q + 1'b1;
      end
      if (pop_fire) begin
        peak_rd_q <= (peak_rd_q == PeakPtrW'(PeakDepth - 1)) ? '0 : peak_rd_q + 1'b1;
      end
      peak_count_q <= peak_count_q + PeakCountW'(push_fire) - PeakCountW'(pop_fire);
    end
  end

  // One gate per row, opened by the push into it
  logic [PeakDepth-1:0] peak_row_write;

  for (genvar r = 0; r < PeakDepth; r++) begin : g_peak_row
    peak_t row_q;
    logic  row_clk;

    assign peak_row_write[r] = push_fire && peak_wr_q == PeakPtrW'(r);

    cbd_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (peak_row_write[r]),
        .test_en_i(test_en_i),
        .clk_o    (row_clk)
    );

    always_ff @(posedge row_clk) begin
      if (peak_row_write[r]) begin
        row_q <= push;
      end
    end

    assign peak_fifo_q[r] = row_q;
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  if (PeakDepth < 2 || Cfg.ring_depth < FrameLength) begin : g_param_error
    $error("cbd_scanner: PeakDepth below 2 or ring shorter than a frame");
  end

  fifo_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_fire |-> peak_count_q < PeakCountW'(PeakDepth))
  else $error("cbd_scanner: peak FIFO overflow");

  fifo_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) peak_count_q <= PeakCountW'(PeakDepth))
  else $error("cbd_scanner: peak FIFO count past its depth");

  fifo_no_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_fire |-> peak_count_q != '0)
  else $error("cbd_scanner: peak FIFO underflow");

  peak_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   peak_valid_o && !peak_ready_i |=> peak_valid_o && $stable(
      peak_o
  ))
  else $error("cbd_scanner: peak output dropped or changed while waiting");

  // Checked in every pending cycle, because a pending frame can only come from a tick
  frame_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_q |-> count_i >= {pending_frame_q, FrameStepW'(0)} + CountW'(FrameLength))
  else $error("cbd_scanner: frame %0d pending before its last sample was written", pending_frame_q);

  engine_clocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_q != EngineIdle |-> engine_enable)
  else $error("cbd_scanner: engine busy with its clock gated");

  tick_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tick_i |-> count_frame_q == count_i[CountW-1:FrameStepW] - 1'b1)
  else $error("cbd_scanner: tick in another 128-sample step than two cycles before");

  late_at_tick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late |-> tick_i && !start)
  else $error("cbd_scanner: late event outside a tick");

  inputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {tick_i, peak_ready_i, ring_req_ready_i, ring_rsp_valid_i}
  ))
  else $error("cbd_scanner: unknown control input");

  settings_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> !$isunknown(
      {enable_i, cfg_i}
  ))
  else $error("cbd_scanner: unknown settings for a pending frame");

  scan_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !scan_active && !tick_i |->
                   !start && !late && !peak_valid_o && !engine_enable ##1 !scan_active)
  else $error("cbd_scanner: frame control works while its active term and the tick are low");

  engine_in_scan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_enable |-> scan_enable)
  else $error("cbd_scanner: engine enable outside the scan enable");

  fft_in_engine_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fft_enable || bins_enable |-> engine_enable)
  else $error("cbd_scanner: FFT or bin pass enable outside the engine enable");

  // A closed sub-unit must hold no work and no output, because nothing clears them until its
  // gate opens again
  fft_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !fft_enable |->
                   u_fft.idle && !ring_req_valid_o && !fft_ram_en && !fft_done
                   ##1 engine_q != EngineFft)
  else $error("cbd_scanner: FFT works or holds an output with its enable low");

  bins_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !bins_enable |->
                   u_bins.idle && !push_valid && !bins_ram_en && !u_bins.history_en &&
                   !u_bins.record_en && !engine_done
                   ##1 engine_q != EngineBins)
  else $error("cbd_scanner: bin pass works or holds an output with its enable low");

  // Channels between the frame control, the engine and its two halves
  fft_done_clocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fft_done |-> fft_enable && bins_enable)
  else $error("cbd_scanner: FFT done with the FFT or the bin pass closed");

  push_clocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid |-> bins_enable && scan_enable)
  else $error("cbd_scanner: push offered with the bin pass or the frame control closed");

  bins_done_clocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   engine_done |-> bins_enable && scan_enable)
  else $error("cbd_scanner: bin pass done with the bin pass or the frame control closed");

  fft_ram_in_domain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (fft_ram_en |-> fft_enable) and (bins_ram_en |-> bins_enable)
                   and (ram_en |-> engine_enable))
  else $error("cbd_scanner: FFT RAM access with its user or the engine closed");

  // Only the bin pass reads bins_product_q, a cycle after its own operands were on the
  // multiplier with the bins clock open. The FFT takes the product of the same cycle.
  logic signed [ProductW-1:0] fft_operand_product;
  logic signed [ProductW-1:0] bins_operand_product;
  logic                       bins_product_clocked;

  assign fft_operand_product  = ProductW'(fft_mul_a) * ProductW'(fft_mul_b);
  assign bins_operand_product = ProductW'(bins_mul_a) * ProductW'(bins_mul_b);
  assign bins_product_clocked = bins_enable && engine_q == EngineBins;

  fft_product_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fft_enable && !$isunknown(
      {fft_mul_a, fft_mul_b}
  ) |-> engine_q != EngineBins && u_fft.mul_p_i == fft_operand_product)
  else $error("cbd_scanner: FFT does not see the product of its own operands");

  bins_product_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_bins.product_read |-> $past(
      bins_product_clocked
  ) && u_bins.mul_p_i == $past(
      bins_operand_product
  ))
  else $error("cbd_scanner: bin pass reads a product that is not its own of the cycle before");

  // The bin pass takes its frame, L, history slot and settings from these registers alone, so
  // frame control must not touch them while a frame is in the engine
  frame_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_q != EngineIdle |=> $stable(
      {frame_q, settings_q, frame_learn_q, frame_slot_q}
  ))
  else $error("cbd_scanner: frame registers changed during a frame");

  // Only a run with the gates forced open can show a change in a cycle the gate would hold back
  scan_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_en_i && !scan_enable |=> $stable(
      {pending_q, busy_q, learn_q, slot_q, peak_count_q, peak_o}
  ))
  else $error("cbd_scanner: frame control changed in a cycle with its enable low");

  engine_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_en_i && !engine_enable |=> $stable(
      {engine_q, ring_req_valid_o, push_valid, frame_event_o}
  ))
  else $error("cbd_scanner: engine changed in a cycle with its enable low");

  fft_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_en_i && !fft_enable |=> $stable(
      {ring_req_valid_o, fft_ram_en, fft_done}
  ))
  else $error("cbd_scanner: FFT changed in a cycle with its enable low");

  bins_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_en_i && !bins_enable |=> $stable(
      {push_valid, bins_ram_en, engine_done}
  ))
  else $error("cbd_scanner: bin pass changed in a cycle with its enable low");

  count_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_i |-> !$isunknown(count_i))
  else $error("cbd_scanner: unknown count at the tick");

`ifdef CBD_GATES_OPEN
  for (genvar r = 0; r < PeakDepth; r++) begin : g_peak_row_check
    peak_row_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !peak_row_write[r] |=> $stable(
        peak_fifo_q[r]
    ))
    else $error("cbd_scanner: peak FIFO row %0d changed without a push", r);
  end
`endif
`endif

endmodule
