// APB4 registers, event counters, interrupt and the settings taken at every frame tick.

module cbd_regs #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type scan_cfg_t = cbd_pkg::scan_cfg_t,
    parameter type segment_t = cbd_pkg::segment_t,
    parameter type burst_cfg_t = cbd_pkg::burst_cfg_t,
    parameter type front_events_t = cbd_pkg::front_events_t,
    parameter type back_events_t = cbd_pkg::back_events_t,
    localparam int unsigned NumContexts = Cfg.num_contexts,
    localparam int unsigned ExpiredW = $clog2(Cfg.num_contexts + Cfg.num_untracked + 1),
    localparam int unsigned RadiusW = 10,
    localparam int unsigned GuardW = 13
) (
    input logic clk_i,
    input logic test_en_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    output logic irq_o,

    // STATUS
    input logic                   pipeline_idle_i,
    input logic                   record_pending_i,
    input logic                   scan_learning_i,
    input logic [NumContexts-1:0] busy_i,
    input logic [NumContexts-1:0] live_i,

    // COUNTER EVENTS
    input front_events_t                front_events_i,
    input logic          [ExpiredW-1:0] expired_count_i,  // expiries behind front_events_i.expired
    input back_events_t                 back_events_i,
    input logic          [        31:0] catchup_i,        // catch-up samples of the record event
    input logic                         last_word_i,      // last word of a record offered

    // SETTINGS AT THE FRAME TICK
    input  logic                              frame_tick_i,
    input  logic                              tick_due_i,      // next accepted sample is a tick
    output logic                              scan_enable_o,
    output scan_cfg_t                         scan_cfg_o,
    output logic                              alloc_enable_o,
    output logic       [         RadiusW-1:0] merge_radius_o,
    output logic       [          GuardW-1:0] guard_o,
    output segment_t   [Cfg.num_segments-1:0] segments_o,
    output burst_cfg_t [                 1:0] burst_cfg_o      // indexed by rate
);

  localparam int unsigned NumSegments = Cfg.num_segments;
  localparam int unsigned WordW = 10;
  localparam int unsigned PayloadW = cbd_pkg::PayloadW;
  localparam int unsigned ToneW = cbd_pkg::ToneW;
  localparam int unsigned IrqW = 4;
  localparam int unsigned MaxPayload = 2048;
  localparam logic [31:0] IdValue = 32'hCBD0_0100;

  // ADDRESS MAP, WORD INDEX

  localparam logic [WordW-1:0] AddrId = 10'h000;
  localparam logic [WordW-1:0] AddrBuild = 10'h001;
  localparam logic [WordW-1:0] AddrCtrl = 10'h002;
  localparam logic [WordW-1:0] AddrStatus = 10'h003;
  localparam logic [WordW-1:0] AddrIrqStatus = 10'h004;
  localparam logic [WordW-1:0] AddrIrqMask = 10'h005;
  localparam logic [WordW-1:0] AddrBusy = 10'h006;
  localparam logic [WordW-1:0] AddrLive = 10'h007;
  localparam logic [WordW-1:0] AddrSettings = 10'h008;  // SCAN_CFG to TIM_2400
  localparam logic [WordW-1:0] AddrSegments = 10'h020;  // SEG_LOW[0], four words per segment
  localparam logic [WordW-1:0] AddrSegCommit = 10'h030;
  localparam logic [WordW-1:0] AddrCntClear = 10'h03F;
  localparam logic [WordW-1:0] AddrCounters = 10'h040;
  localparam logic [WordW-1:0] AddrWorstCatchup = 10'h04F;

  // SETTINGS REGISTERS, IN ADDRESS ORDER

  typedef enum logic [3:0] {
    SetScanCfg    = 4'd0,
    SetScanFreeze = 4'd1,
    SetMerge      = 4'd2,
    SetGuard      = 4'd3,
    SetUw         = 4'd4,
    SetPilot      = 4'd5,
    SetSyncThr    = 4'd6,
    SetUwLimit    = 4'd7,
    SetCarAcq4800 = 4'd8,
    SetCarTrk4800 = 4'd9,
    SetTim4800    = 4'd10,
    SetCarAcq2400 = 4'd11,
    SetCarTrk2400 = 4'd12,
    SetTim2400    = 4'd13
  } setting_e;

  localparam int unsigned NumSettings = 14;

  localparam logic [31:0] SettingReset[NumSettings] = '{
      32'h1004_3050,
      32'd48,
      32'd384,
      32'd256,
      32'h1ACF_FC1D,
      32'h0000_396C,
      32'h0018_3050,
      32'd288,
      32'h0201_0322,
      32'h003B_0112,
      32'h03DA_0302,
      32'h0201_0322,
      32'h00E7_021E,
      32'h03DA_0302
  };

  localparam logic [31:0] SettingMask[NumSettings] = '{
      32'hFF0F_FFFF,
      32'h0000_00FF,
      32'h0000_03FF,
      32'h0000_1FFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h0000_0FFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  // COUNTERS, IN ADDRESS ORDER

  typedef enum logic [3:0] {
    CntPeaks    = 4'd0,
    CntDetect   = 4'd1,
    CntMerge    = 4'd2,
    CntOob      = 4'd3,
    CntDrop     = 4'd4,
    CntRecOk    = 4'd5,
    CntRecLost  = 4'd6,
    CntRecNoUw  = 4'd7,
    CntRecOvr   = 4'd8,
    CntSlip     = 4'd9,
    CntIgnored  = 4'd10,
    CntExpired  = 4'd11,
    CntToneFull = 4'd12,
    CntScanLate = 4'd13,
    CntFrames   = 4'd14
  } counter_e;

  localparam int unsigned NumCounters = 15;

  // PILOT BALANCE

  // Eight ones, no run of four equal bits and no five alternating bits
  function automatic logic pilot_balanced(logic [15:0] pattern);
    logic balanced;
    balanced = ($countones(pattern) == 8);
    for (int i = 0; i <= 12; i++) begin
      if (pattern[i+:4] == 4'h0 || pattern[i+:4] == 4'hF) begin
        balanced = 1'b0;
      end
    end
    for (int i = 0; i <= 11; i++) begin
      if (pattern[i+:5] == 5'b01010 || pattern[i+:5] == 5'b10101) begin
        balanced = 1'b0;
      end
    end
    return balanced;
  endfunction

  // STATE

  logic                       ready_q;
  logic     [            1:0] ctrl_q;
  logic     [       IrqW-1:0] irq_status_q;
  logic     [       IrqW-1:0] irq_mask_q;
  logic     [           31:0] settings_q      [NumSettings];
  segment_t [NumSegments-1:0] shadow_q;
  segment_t [NumSegments-1:0] active_q;
  logic     [           31:0] counters_q      [NumCounters];
  logic     [           31:0] worst_catchup_q;

  logic     [            1:0] snap_ctrl_q;
  logic     [           31:0] snap_settings_q [NumSettings];
  segment_t [NumSegments-1:0] snap_segments_q;

  // DECODE

  // The request is decoded in the setup phase and used from flops in the access phase, which
  // APB4 allows because the request holds still between the two.
  typedef struct packed {
    logic [WordW-1:0] word;
    logic             setting_hit;
    logic [3:0]       setting_index;
    logic             segment_hit;
    logic [1:0]       segment_index;
    logic [1:0]       segment_field;  // 0 low, 1 high, 2 config
    logic             counter_hit;
    logic [3:0]       counter_index;
    logic             error;
  } decode_t;

  decode_t                       setup;
  decode_t                       decode_q;

  logic                          access;
  logic                          write;
  logic                          read;
  logic           [   WordW-1:0] word;
  logic                          setting_hit;
  logic           [         3:0] setting_index;
  logic                          segment_hit;
  logic           [         1:0] segment_index;
  logic           [         1:0] segment_field;  // 0 low, 1 high, 2 config
  logic                          counter_hit;
  logic           [         3:0] counter_index;
  logic                          readable;
  logic                          writable;
  logic                          value_ok;
  logic                          error;
  logic           [        31:0] read_data;

  logic signed    [   ToneW-1:0] wdata_edge;
  logic                          wdata_edge_ok;
  cbd_pkg::mode_e                wdata_mode;
  logic           [PayloadW-1:0] wdata_payload;
  logic                          wdata_config_ok;

  assign access = psel_i && penable_i && ready_q;
  assign write = access && pwrite_i && !decode_q.error;
  assign read = access && !pwrite_i;
  assign word = paddr_i[11:2];

  assign setting_hit = (word >= AddrSettings) && (word < AddrSettings + WordW'(NumSettings));
  assign setting_index = 4'(word - AddrSettings);
  assign segment_hit = (word >= AddrSegments) && (word < AddrSegments + WordW'(4 * NumSegments))
      && (word[1:0] != 2'd3);
  assign segment_index = word[3:2];
  assign segment_field = word[1:0];
  assign counter_hit = (word >= AddrCounters) && (word < AddrCounters + WordW'(NumCounters));
  assign counter_index = word[3:0];

  assign wdata_edge = pwdata_i[ToneW-1:0];
  assign wdata_edge_ok = (pwdata_i[31:ToneW] == {(32 - ToneW) {pwdata_i[ToneW-1]}});
  assign wdata_payload = pwdata_i[16+:PayloadW];
  assign wdata_config_ok = (pwdata_i[2:1] != 2'd3) && (wdata_payload != '0) &&
      (wdata_payload <= PayloadW'(MaxPayload));

  // A build without QPSK keeps BPSK for modes 1 and 2
  assign wdata_mode = Cfg.enable_qpsk ? cbd_pkg::mode_e'(pwdata_i[2:1]) : cbd_pkg::ModeBpsk;

  always_comb begin
    readable = 1'b0;
    writable = 1'b0;
    value_ok = 1'b1;
    if (setting_hit) begin
      readable = 1'b1;
      writable = 1'b1;
      if (setting_index == SetPilot) begin
        value_ok = pilot_balanced(pwdata_i[15:0]);
      end
    end else if (segment_hit) begin
      readable = 1'b1;
      writable = 1'b1;
      value_ok = (segment_field == 2'd2) ? wdata_config_ok : wdata_edge_ok;
    end else if (counter_hit || word == AddrWorstCatchup) begin
      readable = 1'b1;
    end else begin
      case (word)
        AddrId, AddrBuild, AddrStatus, AddrBusy, AddrLive: readable = 1'b1;
        AddrCtrl, AddrIrqStatus, AddrIrqMask: begin
          readable = 1'b1;
          writable = 1'b1;
        end
        AddrSegCommit, AddrCntClear: writable = 1'b1;
        default: ;
      endcase
    end
  end

  assign error = pwrite_i ? (!writable || pstrb_i != 4'hF || !value_ok) : !readable;

  always_comb begin
    setup               = '0;
    setup.word          = word;
    setup.setting_hit   = setting_hit;
    setup.setting_index = setting_index;
    setup.segment_hit   = segment_hit;
    setup.segment_index = segment_index;
    setup.segment_field = segment_field;
    setup.counter_hit   = counter_hit;
    setup.counter_index = counter_index;
    setup.error         = error;
  end

  // The bank gates open on these flops of the setup phase, which keeps the APB inputs out of
  // every gate enable. They cover the write of the access phase because the request holds still.
  logic setup_phase;
  logic write_due_q;
  logic commit_due_q;
  logic clear_due_q;

  assign setup_phase = psel_i && !penable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q     <= '0;
      write_due_q  <= 1'b0;
      commit_due_q <= 1'b0;
      clear_due_q  <= 1'b0;
    end else begin
      if (setup_phase) begin
        decode_q <= setup;
      end
      write_due_q  <= setup_phase && pwrite_i && !error;
      commit_due_q <= setup_phase && pwrite_i && !error && word == AddrSegCommit && pwdata_i[0];
      clear_due_q  <= setup_phase && pwrite_i && !error && word == AddrCntClear && pwdata_i[0];
    end
  end

  // READ DATA

  always_comb begin
    read_data = '0;
    if (decode_q.setting_hit) begin
      for (int i = 0; i < NumSettings; i++) begin
        if (decode_q.setting_index == 4'(i)) read_data = settings_q[i];
      end
    end else if (decode_q.segment_hit) begin
      for (int n = 0; n < NumSegments; n++) begin
        if (decode_q.segment_index == 2'(n)) begin
          case (decode_q.segment_field)
            2'd0: read_data = 32'(shadow_q[n].low);
            2'd1: read_data = 32'(shadow_q[n].high);
            default: begin
              read_data[0] = shadow_q[n].enable;
              read_data[2:1] = shadow_q[n].mode;
              read_data[3] = shadow_q[n].rate;
              read_data[16+:PayloadW] = shadow_q[n].payload_len;
            end
          endcase
        end
      end
    end else if (decode_q.counter_hit) begin
      for (int i = 0; i < NumCounters; i++) begin
        if (decode_q.counter_index == 4'(i)) read_data = counters_q[i];
      end
    end else begin
      case (decode_q.word)
        AddrId: read_data = IdValue;
        AddrBuild: begin
          read_data[0] = Cfg.enable_qpsk;
          read_data[1] = Cfg.enable_esn0;
          read_data[15:8] = 8'(Cfg.num_contexts);
          read_data[31:16] = 16'(Cfg.ring_depth / 256);
        end
        AddrCtrl: read_data[1:0] = ctrl_q;
        AddrStatus: read_data[2:0] = {scan_learning_i, record_pending_i, pipeline_idle_i};
        AddrIrqStatus: read_data[IrqW-1:0] = irq_status_q;
        AddrIrqMask: read_data[IrqW-1:0] = irq_mask_q;
        AddrBusy: read_data[NumContexts-1:0] = busy_i;
        AddrLive: read_data[NumContexts-1:0] = live_i;
        AddrWorstCatchup: read_data = worst_catchup_q;
        default: ;
      endcase
    end
  end

  assign pready_o  = ready_q;
  assign prdata_o  = (read && !decode_q.error) ? read_data : '0;
  assign pslverr_o = access && decode_q.error;

  // WRITES

  logic seg_commit;
  logic cnt_clear;

  assign seg_commit = write && (decode_q.word == AddrSegCommit) && pwdata_i[0];
  assign cnt_clear  = write && (decode_q.word == AddrCntClear) && pwdata_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Control and mask words
  logic ctrl_write;
  logic irq_mask_write;
  logic ctrl_enable;
  logic irq_mask_enable;
  logic ctrl_clk;
  logic irq_mask_clk;

  assign ctrl_write      = write && decode_q.word == AddrCtrl;
  assign irq_mask_write  = write && decode_q.word == AddrIrqMask;
  assign ctrl_enable     = write_due_q && decode_q.word == AddrCtrl;
  assign irq_mask_enable = write_due_q && decode_q.word == AddrIrqMask;

  cbd_clock_gate u_ctrl_gate (
      .clk_i    (clk_i),
      .en_i     (ctrl_enable),
      .test_en_i(test_en_i),
      .clk_o    (ctrl_clk)
  );

  cbd_clock_gate u_irq_mask_gate (
      .clk_i    (clk_i),
      .en_i     (irq_mask_enable),
      .test_en_i(test_en_i),
      .clk_o    (irq_mask_clk)
  );

  always_ff @(posedge ctrl_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else if (ctrl_write) begin
      ctrl_q <= pwdata_i[1:0];
    end
  end

  always_ff @(posedge irq_mask_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_mask_q <= '0;
    end else if (irq_mask_write) begin
      irq_mask_q <= pwdata_i[IrqW-1:0];
    end
  end

  // Settings words
  logic [NumSettings-1:0] setting_write;
  logic [NumSettings-1:0] setting_enable;

  for (genvar s = 0; s < NumSettings; s++) begin : g_setting
    logic [31:0] setting_q;
    logic        setting_clk;

    assign setting_write[s]  = write && decode_q.setting_hit && decode_q.setting_index == 4'(s);
    assign setting_enable[s] = write_due_q && decode_q.word == AddrSettings + WordW'(s);

    cbd_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (setting_enable[s]),
        .test_en_i(test_en_i),
        .clk_o    (setting_clk)
    );

    always_ff @(posedge setting_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        setting_q <= SettingReset[s];
      end else if (setting_write[s]) begin
        setting_q <= pwdata_i & SettingMask[s];
      end
    end

    assign settings_q[s] = setting_q;
  end

  // Segment shadow words, low, high and config of each segment
  logic [NumSegments-1:0][2:0] shadow_write;
  logic [NumSegments-1:0][2:0] shadow_enable;

  for (genvar n = 0; n < NumSegments; n++) begin : g_shadow
    logic [1:0][ToneW-1:0] edges;  // low, then high

    for (genvar f = 0; f < 3; f++) begin : g_field
      localparam logic [WordW-1:0] FieldAddr = AddrSegments + WordW'(4 * n + f);

      logic field_clk;

      assign shadow_write[n][f] = write && decode_q.segment_hit &&
          decode_q.segment_index == 2'(n) && decode_q.segment_field == 2'(f);
      assign shadow_enable[n][f] = write_due_q && decode_q.word == FieldAddr;

      cbd_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (shadow_enable[n][f]),
          .test_en_i(test_en_i),
          .clk_o    (field_clk)
      );

      if (f < 2) begin : g_edge
        logic signed [ToneW-1:0] edge_q;

        always_ff @(posedge field_clk or negedge rst_ni) begin
          if (!rst_ni) begin
            edge_q <= '0;
          end else if (shadow_write[n][f]) begin
            edge_q <= wdata_edge;
          end
        end

        assign edges[f] = edge_q;
      end else begin : g_config
        logic                          enable_q;
        cbd_pkg::mode_e                mode_q;
        cbd_pkg::rate_e                rate_q;
        logic           [PayloadW-1:0] payload_len_q;

        always_ff @(posedge field_clk or negedge rst_ni) begin
          if (!rst_ni) begin
            enable_q      <= 1'b0;
            mode_q        <= cbd_pkg::ModeBpsk;
            rate_q        <= cbd_pkg::Rate2400;
            payload_len_q <= PayloadW'(MaxPayload);
          end else if (shadow_write[n][f]) begin
            enable_q      <= pwdata_i[0];
            mode_q        <= wdata_mode;
            rate_q        <= cbd_pkg::rate_e'(pwdata_i[3]);
            payload_len_q <= wdata_payload;
          end
        end

        assign shadow_q[n].enable      = enable_q;
        assign shadow_q[n].mode        = mode_q;
        assign shadow_q[n].rate        = rate_q;
        assign shadow_q[n].payload_len = payload_len_q;
      end
    end

    assign shadow_q[n].low  = edges[0];
    assign shadow_q[n].high = edges[1];
  end

  // Active segment table
  logic active_clk;

  cbd_clock_gate u_active_gate (
      .clk_i    (clk_i),
      .en_i     (commit_due_q),
      .test_en_i(test_en_i),
      .clk_o    (active_clk)
  );

  always_ff @(posedge active_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      for (int s = 0; s < NumSegments; s++) begin
        active_q[s].payload_len <= PayloadW'(MaxPayload);
      end
    end else if (seg_commit) begin
      active_q <= shadow_q;
    end
  end

  // INTERRUPT

  logic [IrqW-1:0] irq_events;
  logic [IrqW-1:0] irq_clear;

  assign irq_events[0] = front_events_i.drop;
  assign irq_events[1] = back_events_i.record && (back_events_i.status == cbd_pkg::StatusOverrun);
  assign irq_events[2] = back_events_i.record;
  assign irq_events[3] = front_events_i.scan_late;
  assign irq_clear = (write && decode_q.word == AddrIrqStatus) ? pwdata_i[IrqW-1:0] : '0;

  logic irq_status_write;
  logic irq_status_enable;
  logic irq_status_clk;

  assign irq_status_write = |irq_events || (write && decode_q.word == AddrIrqStatus);
  // The late-frame event follows s_axis_tvalid_i through the tick, so the gate takes tick_due_i,
  // which covers every tick, in its place.
  assign irq_status_enable = front_events_i.drop || last_word_i || tick_due_i ||
      write_due_q && decode_q.word == AddrIrqStatus;

  cbd_clock_gate u_irq_status_gate (
      .clk_i    (clk_i),
      .en_i     (irq_status_enable),
      .test_en_i(test_en_i),
      .clk_o    (irq_status_clk)
  );

  always_ff @(posedge irq_status_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (irq_status_write) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
    end
  end

  assign irq_o = |(irq_status_q & irq_mask_q);

  // COUNTERS

  logic [ExpiredW-1:0] increments[NumCounters];

  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      increments[c] = '0;
    end
    increments[CntPeaks] = ExpiredW'(front_events_i.peak);
    increments[CntDetect] = ExpiredW'(front_events_i.detection);
    increments[CntMerge] = ExpiredW'(front_events_i.merge);
    increments[CntOob] = ExpiredW'(front_events_i.out_of_band);
    increments[CntDrop] = ExpiredW'(front_events_i.drop);
    increments[CntRecOk]    = ExpiredW'(back_events_i.record &&
                                        back_events_i.status == cbd_pkg::StatusOk);
    increments[CntRecLost]  = ExpiredW'(back_events_i.record &&
                                        back_events_i.status == cbd_pkg::StatusLost);
    increments[CntRecNoUw]  = ExpiredW'(back_events_i.record &&
                                        back_events_i.status == cbd_pkg::StatusNoUw);
    increments[CntRecOvr]   = ExpiredW'(back_events_i.record &&
                                        back_events_i.status == cbd_pkg::StatusOverrun);
    increments[CntSlip] = ExpiredW'(back_events_i.slip);
    increments[CntIgnored] = ExpiredW'(front_events_i.ignored);
    increments[CntExpired] = front_events_i.expired ? expired_count_i : '0;
    increments[CntToneFull] = ExpiredW'(front_events_i.tone_full);
    increments[CntScanLate] = ExpiredW'(front_events_i.scan_late);
    increments[CntFrames] = ExpiredW'(front_events_i.frame);
  end

  // A clear in the same cycle as an event wins. Counters of single events form their next value
  // ahead of the event, which only selects it, because record events arrive late in the cycle.
  // Counters whose event has an input port in its cone take a flop term as their gate enable in
  // place of the event. The record counters take the last record word, because the record event
  // follows m_axis_tready_i, and the late-frame counter takes tick_due_i, because its event follows
  // s_axis_tvalid_i through the tick.
  localparam logic [NumCounters-1:0] RecordCounters = NumCounters'(
      (1 << CntRecOk) | (1 << CntRecLost) | (1 << CntRecNoUw) | (1 << CntRecOvr) | (1 << CntSlip));
  localparam logic [NumCounters-1:0] TickCounters = NumCounters'(1 << CntScanLate);

  logic [NumCounters-1:0] counter_write;
  logic [NumCounters-1:0] counter_enable;

  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    logic [31:0] count_q;
    logic [32:0] sum;
    logic [31:0] next;
    logic        counter_clk;

    if (c == CntExpired) begin : g_add
      assign sum  = {1'b0, counters_q[c]} + 33'(increments[c]);
      assign next = sum[32] ? '1 : sum[31:0];
    end else begin : g_step
      assign sum  = {1'b0, counters_q[c]} + 33'd1;
      assign next = sum[32] ? counters_q[c] : sum[31:0];
    end

    assign counter_write[c] = cnt_clear || increments[c] != '0;
    assign counter_enable[c] = clear_due_q || (RecordCounters[c] ? last_word_i :
        TickCounters[c] ? tick_due_i : increments[c] != '0);

    cbd_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (counter_enable[c]),
        .test_en_i(test_en_i),
        .clk_o    (counter_clk)
    );

    always_ff @(posedge counter_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (counter_write[c]) begin
        count_q <= cnt_clear ? '0 : next;
      end
    end

    assign counters_q[c] = count_q;
  end

  logic worst_catchup_write;
  logic worst_catchup_enable;
  logic worst_catchup_clk;

  assign worst_catchup_write  = cnt_clear || (back_events_i.record && catchup_i > worst_catchup_q);
  assign worst_catchup_enable = clear_due_q || last_word_i;

  cbd_clock_gate u_worst_catchup_gate (
      .clk_i    (clk_i),
      .en_i     (worst_catchup_enable),
      .test_en_i(test_en_i),
      .clk_o    (worst_catchup_clk)
  );

  always_ff @(posedge worst_catchup_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      worst_catchup_q <= '0;
    end else if (worst_catchup_write) begin
      worst_catchup_q <= cnt_clear ? '0 : catchup_i;
    end
  end

  // FRAME SNAPSHOT

  // Taken from the registers as they stood before the tick cycle, so a write ending in that
  // cycle waits for the next tick. The gate opens while the ring waits for the tick sample,
  // because the tick itself follows s_axis_tvalid_i.
  logic snapshot_clk;

  cbd_clock_gate u_snapshot_gate (
      .clk_i    (clk_i),
      .en_i     (tick_due_i),
      .test_en_i(test_en_i),
      .clk_o    (snapshot_clk)
  );

  always_ff @(posedge snapshot_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_ctrl_q <= '0;
      for (int s = 0; s < NumSettings; s++) begin
        snap_settings_q[s] <= SettingReset[s];
      end
      snap_segments_q <= '0;
      for (int s = 0; s < NumSegments; s++) begin
        snap_segments_q[s].payload_len <= PayloadW'(MaxPayload);
      end
    end else if (frame_tick_i) begin
      snap_ctrl_q     <= ctrl_q;
      snap_settings_q <= settings_q;
      snap_segments_q <= active_q;
    end
  end

  assign scan_enable_o = snap_ctrl_q[0];
  assign alloc_enable_o = snap_ctrl_q[1];
  assign merge_radius_o = snap_settings_q[SetMerge][RadiusW-1:0];
  assign guard_o = snap_settings_q[SetGuard][GuardW-1:0];
  assign segments_o = snap_segments_q;

  always_comb begin
    scan_cfg_o              = '0;
    scan_cfg_o.alpha        = snap_settings_q[SetScanCfg][7:0];
    scan_cfg_o.beta         = snap_settings_q[SetScanCfg][15:8];
    scan_cfg_o.floor_shift  = snap_settings_q[SetScanCfg][19:16];
    scan_cfg_o.learn_frames = snap_settings_q[SetScanCfg][31:24];
    scan_cfg_o.freeze_max   = snap_settings_q[SetScanFreeze][7:0];
  end

  // Per-rate basis of the burst settings. Mode, segment and payload length come from the
  // allocator's segment lookup. Every setting is read at a constant index, so no read can pass the
  // end of the 14-entry array.
  logic [31:0] loop_setting[2][3];  // rate, then carrier acquisition, tracking and timing

  assign loop_setting[0][0] = snap_settings_q[SetCarAcq2400];
  assign loop_setting[0][1] = snap_settings_q[SetCarTrk2400];
  assign loop_setting[0][2] = snap_settings_q[SetTim2400];
  assign loop_setting[1][0] = snap_settings_q[SetCarAcq4800];
  assign loop_setting[1][1] = snap_settings_q[SetCarTrk4800];
  assign loop_setting[1][2] = snap_settings_q[SetTim4800];

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      burst_cfg_o[r] = '0;
      burst_cfg_o[r].rate = cbd_pkg::rate_e'(r);
      burst_cfg_o[r].uw = snap_settings_q[SetUw];
      burst_cfg_o[r].pilot = snap_settings_q[SetPilot][15:0];
      burst_cfg_o[r].uw_thr = snap_settings_q[SetSyncThr][7:0];
      burst_cfg_o[r].pilot_thr = snap_settings_q[SetSyncThr][15:8];
      burst_cfg_o[r].loss_thr = snap_settings_q[SetSyncThr][23:16];
      burst_cfg_o[r].uw_limit = snap_settings_q[SetUwLimit][11:0];
      burst_cfg_o[r].loops.carrier_acq.kp = loop_setting[r][0][15:0];
      burst_cfg_o[r].loops.carrier_acq.ki = loop_setting[r][0][31:16];
      burst_cfg_o[r].loops.carrier_trk.kp = loop_setting[r][1][15:0];
      burst_cfg_o[r].loops.carrier_trk.ki = loop_setting[r][1][31:16];
      burst_cfg_o[r].loops.timing.kp = loop_setting[r][2][15:0];
      burst_cfg_o[r].loops.timing.ki = loop_setting[r][2][31:16];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  // ASSERTIONS

`ifndef SYNTHESIS
  apb_setup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i)
  else $error("cbd_regs: APB setup phase not followed by an access phase");

  apb_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> $stable(
      {pwrite_i, paddr_i, pwdata_i, pstrb_i}
  ))
  else $error("cbd_regs: APB request changed between setup and access");

  apb_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({psel_i, penable_i}))
  else $error("cbd_regs: APB control unknown");

  apb_zero_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> pready_o)
  else $error("cbd_regs: APB access phase without ready");

  counter_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_clear |=> counters_q[0] == '0)
  else $error("cbd_regs: counter survived a clear");

  // Register banks: every write falls on an open gate
  ctrl_write_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_write |-> ctrl_enable)
  else $error("cbd_regs: CTRL written with its gate closed");

  irq_mask_write_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_mask_write |-> irq_mask_enable)
  else $error("cbd_regs: IRQ_MASK written with its gate closed");

  for (genvar s = 0; s < NumSettings; s++) begin : g_setting_check
    setting_write_covered_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) setting_write[s] |-> setting_enable[s])
    else $error("cbd_regs: setting %0d written with its gate closed", s);
  end

  for (genvar n = 0; n < NumSegments; n++) begin : g_shadow_check
    shadow_write_covered_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (shadow_write[n] & ~shadow_enable[n]) == '0)
    else $error("cbd_regs: shadow segment %0d written with its gate closed", n);
  end

  active_write_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_commit |-> commit_due_q)
  else $error("cbd_regs: segment commit with the active table's gate closed");

  late_write_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_events_i.scan_late |-> tick_due_i)
  else $error("cbd_regs: late-frame event with its counter and interrupt gates closed");

  snapshot_write_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_tick_i |-> tick_due_i)
  else $error("cbd_regs: frame tick with the snapshot gate closed");

  for (genvar c = 0; c < NumCounters; c++) begin : g_counter_check
    counter_write_covered_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) counter_write[c] |-> counter_enable[c])
    else $error("cbd_regs: counter %0d written with its gate closed", c);
  end

  worst_catchup_write_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      worst_catchup_write |-> worst_catchup_enable)
  else $error("cbd_regs: WORST_CATCHUP written with its gate closed");

  irq_status_write_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_status_write |-> irq_status_enable)
  else $error("cbd_regs: IRQ_STATUS written with its gate closed");

  snapshot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_tick_i |=> snap_ctrl_q == $past(
      ctrl_q
  ))
  else $error("cbd_regs: snapshot differs from the registers at the tick");

  // Register banks: no bank moves without its write. These run with the gates forced open, where
  // a missing hold multiplexer would show.
`ifdef CBD_GATES_OPEN
  ctrl_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl_write |=> $stable(ctrl_q))
  else $error("cbd_regs: CTRL changed without a write");

  irq_mask_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_mask_write |=> $stable(irq_mask_q))
  else $error("cbd_regs: IRQ_MASK changed without a write");

  for (genvar s = 0; s < NumSettings; s++) begin : g_setting_hold
    setting_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !setting_write[s] |=> $stable(
        settings_q[s]
    ))
    else $error("cbd_regs: setting %0d changed without a write", s);

    snapshot_setting_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !frame_tick_i |=> $stable(
        snap_settings_q[s]
    ))
    else $error("cbd_regs: snapshot of setting %0d changed without a tick", s);
  end

  for (genvar n = 0; n < NumSegments; n++) begin : g_shadow_hold
    shadow_low_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !shadow_write[n][0] |=> $stable(
        shadow_q[n].low
    ))
    else $error("cbd_regs: shadow low edge of segment %0d changed without a write", n);

    shadow_high_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !shadow_write[n][1] |=> $stable(
        shadow_q[n].high
    ))
    else $error("cbd_regs: shadow high edge of segment %0d changed without a write", n);

    shadow_config_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !shadow_write[n][2] |=> $stable(
        {shadow_q[n].enable, shadow_q[n].mode, shadow_q[n].rate, shadow_q[n].payload_len}
    ))
    else $error("cbd_regs: shadow config of segment %0d changed without a write", n);
  end

  active_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seg_commit |=> $stable(active_q))
  else $error("cbd_regs: active segment table changed without a commit");

  snapshot_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !frame_tick_i |=> $stable(
      {snap_ctrl_q, snap_segments_q}
  ))
  else $error("cbd_regs: frame snapshot changed without a tick");

  for (genvar c = 0; c < NumCounters; c++) begin : g_counter_hold
    counter_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !counter_write[c] |=> $stable(
        counters_q[c]
    ))
    else $error("cbd_regs: counter %0d changed without an event or a clear", c);
  end

  worst_catchup_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !worst_catchup_write |=> $stable(
      worst_catchup_q
  ))
  else $error("cbd_regs: WORST_CATCHUP changed without a write");

  irq_status_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_status_write |=> $stable(
      irq_status_q
  ))
  else $error("cbd_regs: IRQ_STATUS changed without an event or a write");
`endif
`endif

endmodule
