// Burst PSK demodulator top level: ring, scanner, allocator, job pipeline, records and registers.

module cbd_top #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // SAMPLE INPUT
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [31:0] s_axis_tdata_i,

    // RECORD OUTPUT
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [31:0] m_axis_tdata_o,
    output logic        m_axis_tlast_o,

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

    output logic irq_o
);

  import cbd_pkg::*;

  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned ExpiredW = $clog2(Cfg.num_contexts + Cfg.num_untracked + 1);
  localparam int unsigned RadiusW = 10;
  localparam int unsigned GuardW = 13;

  // RESET

  logic rst_n;

  cbd_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // GATE TEST ENABLE

  // Tied low. The testbench forces it high for the runs with every gate open.
  logic gate_test_en;

  assign gate_test_en = 1'b0;

  // SIGNALS

  logic [CountW-1:0] write_count;
  logic              frame_tick;
  logic              tick_due;

  logic      scan_req_valid;
  logic      scan_req_ready;
  ring_req_t scan_req;
  logic      scan_rsp_valid;
  ring_rsp_t scan_rsp;

  logic      fetch_req_valid;
  logic      fetch_req_ready;
  ring_req_t fetch_req;
  logic      fetch_rsp_valid;
  ring_rsp_t fetch_rsp;

  logic  peak_valid;
  logic  peak_ready;
  peak_t peak;

  logic scan_learning;
  logic scan_frame_event;
  logic scan_late_event;
  logic scan_domain_enable;
  logic engine_domain_enable;

  logic                                     scan_enable;
  scan_cfg_t                                scan_cfg;
  logic                                     alloc_enable;
  logic       [RadiusW-1:0]                 merge_radius;
  logic       [ GuardW-1:0]                 guard;
  segment_t   [Cfg.num_segments-1:0]        segments;
  burst_cfg_t [                 1:0]        burst_cfg;

  logic                   init_valid;
  logic                   init_ready;
  token_t                 init_token;
  logic [NumContexts-1:0] alloc_busy;
  front_events_t          alloc_events;
  logic [   ExpiredW-1:0] expired_count;
  logic                   alloc_domain_enable;
  logic                   alloc_clk;
  logic                   last_word;

  logic                         sched_clk;
  logic                         front_clk;
  logic                         back_clk;
  logic                         sync_clk;
  logic                         record_clk;
  logic                         sched_enable;
  logic                         front_enable;
  logic                         back_enable;
  logic                         sync_enable;
  logic                         record_enable;
  logic                         front_active;
  logic                         back_active;
  logic                         sync_active;
  logic                         record_active;
  logic                         pipe_idle;
  logic [NumContexts-1:0]       sched_busy;
  logic [NumContexts-1:0]       sched_in_flight;
  logic [NumContexts-1:0]       sched_live;
  logic [NumContexts-1:0][31:0] catchup;

  logic   job_valid;
  logic   job_ready;
  token_t job_token;

  logic         front_valid;
  logic         front_ready;
  front_beat_t  front_beat;
  logic         freq_update;
  freq_update_t freq_update_data;

  logic       back_valid;
  logic       back_ready;
  back_beat_t back_beat;

  logic              lock;
  logic [CtxW-1:0]   lock_ctx;
  logic              retire;
  logic [CtxW-1:0]   retire_ctx;
  logic              finishing;
  logic [CtxW-1:0]   finishing_ctx;
  logic              sync_init;
  logic [CtxW-1:0]   sync_init_ctx;
  logic              rec_write;
  rec_write_t        rec_write_data;
  logic              finish_valid;
  logic              finish_ready;
  header_t           finish;

  logic              release_valid;
  logic [CtxW-1:0]   release_ctx;
  logic              record_event;
  status_e           record_status;
  logic              record_slip;
  logic [      31:0] record_catchup;
  logic              record_pending;

  front_events_t front_events;
  back_events_t  back_events;

  // SAMPLE RING

  cbd_sample_ring #(
      .Cfg  (Cfg),
      .req_t(ring_req_t),
      .rsp_t(ring_rsp_t)
  ) u_ring (
      .clk_i            (clk_i),
      .test_en_i        (gate_test_en),
      .rst_ni           (rst_n),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .count_o          (write_count),
      .tick_o           (frame_tick),
      .tick_due_o       (tick_due),
      .frame_o          (),
      .scan_req_valid_i (scan_req_valid),
      .scan_req_ready_o (scan_req_ready),
      .scan_req_i       (scan_req),
      .scan_rsp_valid_o (scan_rsp_valid),
      .scan_rsp_o       (scan_rsp),
      .fetch_req_valid_i(fetch_req_valid),
      .fetch_req_ready_o(fetch_req_ready),
      .fetch_req_i      (fetch_req),
      .fetch_rsp_valid_o(fetch_rsp_valid),
      .fetch_rsp_o      (fetch_rsp)
  );

  // BAND SCANNER

  cbd_scanner #(
      .Cfg       (Cfg),
      .req_t     (ring_req_t),
      .rsp_t     (ring_rsp_t),
      .scan_cfg_t(scan_cfg_t),
      .peak_t    (peak_t)
  ) u_scanner (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .test_en_i       (gate_test_en),
      .count_i         (write_count),
      .tick_i          (frame_tick),
      .enable_i        (scan_enable),
      .cfg_i           (scan_cfg),
      .ring_req_valid_o(scan_req_valid),
      .ring_req_ready_i(scan_req_ready),
      .ring_req_o      (scan_req),
      .ring_rsp_valid_i(scan_rsp_valid),
      .ring_rsp_i      (scan_rsp),
      .peak_valid_o    (peak_valid),
      .peak_ready_i    (peak_ready),
      .peak_o          (peak),
      .learning_o      (scan_learning),
      .peak_event_o    (),
      .frame_event_o   (scan_frame_event),
      .late_event_o    (scan_late_event),
      .scan_enable_o   (scan_domain_enable),
      .engine_enable_o (engine_domain_enable)
  );

  // CONTEXT ALLOCATOR

  cbd_allocator #(
      .Cfg        (Cfg),
      .peak_t     (peak_t),
      .token_t    (token_t),
      .segment_t  (segment_t),
      .burst_cfg_t(burst_cfg_t),
      .events_t   (front_events_t)
  ) u_allocator (
      .clk_i          (alloc_clk),
      .free_clk_i     (clk_i),
      .test_en_i      (gate_test_en),
      .rst_ni         (rst_n),
      .write_count_i  (write_count),
      .peak_valid_i   (peak_valid),
      .peak_ready_o   (peak_ready),
      .peak_i         (peak),
      .release_valid_i(release_valid),
      .release_ctx_i  (release_ctx),
      .last_word_i    (last_word),
      .alloc_enable_i (alloc_enable),
      .merge_radius_i (merge_radius),
      .guard_i        (guard),
      .segments_i     (segments),
      .burst_cfg_i    (burst_cfg),
      .token_valid_o  (init_valid),
      .token_ready_i  (init_ready),
      .token_o        (init_token),
      .busy_o         (alloc_busy),
      .events_o       (alloc_events),
      .expired_count_o(expired_count),
      .quiescent_o    (),
      .enable_o       (alloc_domain_enable)
  );

  // IDLE CONTROL

  // The last word of a record is offered from flops of the record unit. The release is that word
  // taken, so this term opens the allocator without the sink's ready in the enable.
  assign last_word = m_axis_tvalid_o && m_axis_tlast_o;

  cbd_idle_ctrl #(
      .Cfg(Cfg)
  ) u_idle_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .test_en_i       (gate_test_en),
      .busy_i          (sched_busy),
      .in_flight_i     (sched_in_flight),
      .init_valid_i    (init_valid),
      .retire_i        (retire),
      .finishing_i     (finishing),
      .job_valid_i     (job_valid),
      .freq_update_i   (freq_update),
      .front_active_i  (front_active),
      .front_valid_i   (front_valid),
      .lock_i          (lock),
      .back_active_i   (back_active),
      .back_valid_i    (back_valid),
      .sync_active_i   (sync_active),
      .rec_write_i     (rec_write),
      .sync_init_i     (sync_init),
      .finish_valid_i  (finish_valid),
      .record_active_i (record_active),
      .record_pending_i(record_pending),
      .alloc_enable_i  (alloc_domain_enable),
      .sched_clk_o     (sched_clk),
      .front_clk_o     (front_clk),
      .back_clk_o      (back_clk),
      .sync_clk_o      (sync_clk),
      .record_clk_o    (record_clk),
      .alloc_clk_o     (alloc_clk),
      .sched_enable_o  (sched_enable),
      .front_enable_o  (front_enable),
      .back_enable_o   (back_enable),
      .sync_enable_o   (sync_enable),
      .record_enable_o (record_enable),
      .idle_o          (pipe_idle)
  );

  // SCHEDULER

  cbd_scheduler #(
      .Cfg    (Cfg),
      .token_t(token_t)
  ) u_scheduler (
      .clk_i          (sched_clk),
      .free_clk_i     (clk_i),
      .test_en_i      (gate_test_en),
      .rst_ni         (rst_n),
      .write_count_i  (write_count),
      .init_valid_i   (init_valid),
      .init_ready_o   (init_ready),
      .init_token_i   (init_token),
      .retire_i       (retire),
      .retire_ctx_i   (retire_ctx),
      .finishing_i    (finishing),
      .finishing_ctx_i(finishing_ctx),
      .release_i      (release_valid),
      .release_ctx_i  (release_ctx),
      .token_valid_o  (job_valid),
      .token_ready_i  (job_ready),
      .token_o        (job_token),
      .busy_o         (sched_busy),
      .in_flight_o    (sched_in_flight),
      .live_o         (sched_live),
      .catchup_o      (catchup)
  );

  // FRONT: DDS, MIXER, DECIMATOR

  cbd_front #(
      .Cfg          (Cfg),
      .token_t      (token_t),
      .ring_req_t   (ring_req_t),
      .ring_rsp_t   (ring_rsp_t),
      .front_beat_t (front_beat_t),
      .freq_update_t(freq_update_t)
  ) u_front (
      .clk_i             (front_clk),
      .free_clk_i        (clk_i),
      .test_en_i         (gate_test_en),
      .rst_ni            (rst_n),
      .token_valid_i     (job_valid),
      .token_ready_o     (job_ready),
      .token_i           (job_token),
      .ring_req_valid_o  (fetch_req_valid),
      .ring_req_ready_i  (fetch_req_ready),
      .ring_req_o        (fetch_req),
      .ring_rsp_valid_i  (fetch_rsp_valid),
      .ring_rsp_i        (fetch_rsp),
      .freq_update_i     (freq_update),
      .freq_update_data_i(freq_update_data),
      .beat_valid_o      (front_valid),
      .beat_ready_i      (front_ready),
      .beat_o            (front_beat),
      .active_o          (front_active)
  );

  // BACK: MATCHED FILTER, TIMING AND CARRIER LOOPS

  cbd_back #(
      .Cfg          (Cfg),
      .token_t      (token_t),
      .front_beat_t (front_beat_t),
      .back_beat_t  (back_beat_t),
      .freq_update_t(freq_update_t),
      .iq_t         (iq_t),
      .gains_t      (gains_t),
      .loop_cfg_t   (loop_cfg_t)
  ) u_back (
      .clk_i             (back_clk),
      .free_clk_i        (clk_i),
      .test_en_i         (gate_test_en),
      .rst_ni            (rst_n),
      .beat_valid_i      (front_valid),
      .beat_ready_o      (front_ready),
      .beat_i            (front_beat),
      .beat_valid_o      (back_valid),
      .beat_ready_i      (back_ready),
      .beat_o            (back_beat),
      .freq_update_o     (freq_update),
      .freq_update_data_o(freq_update_data),
      .lock_i            (lock),
      .lock_ctx_i        (lock_ctx),
      .busy_o            (),
      .active_o          (back_active)
  );

  // FRAME SYNC

  cbd_frame_sync #(
      .Cfg        (Cfg),
      .back_beat_t(back_beat_t),
      .iq_t       (iq_t),
      .rec_write_t(rec_write_t),
      .header_t   (header_t)
  ) u_frame_sync (
      .clk_i           (sync_clk),
      .free_clk_i      (clk_i),
      .test_en_i       (gate_test_en),
      .rst_ni          (rst_n),
      .beat_valid_i    (back_valid),
      .beat_ready_o    (back_ready),
      .beat_i          (back_beat),
      .lock_o          (lock),
      .lock_ctx_o      (lock_ctx),
      .retire_o        (retire),
      .retire_ctx_o    (retire_ctx),
      .finishing_o     (finishing),
      .finishing_ctx_o (finishing_ctx),
      .init_o          (sync_init),
      .init_ctx_o      (sync_init_ctx),
      .rec_write_o     (rec_write),
      .rec_write_data_o(rec_write_data),
      .finish_valid_o  (finish_valid),
      .finish_ready_i  (finish_ready),
      .finish_o        (finish),
      .busy_o          (),
      .active_o        (sync_active)
  );

  // RECORD UNIT

  cbd_record_out #(
      .Cfg        (Cfg),
      .rec_write_t(rec_write_t),
      .header_t   (header_t)
  ) u_record_out (
      .clk_i           (record_clk),
      .free_clk_i      (clk_i),
      .test_en_i       (gate_test_en),
      .rst_ni          (rst_n),
      .write_i         (rec_write),
      .write_data_i    (rec_write_data),
      .finish_valid_i  (finish_valid),
      .finish_ready_o  (finish_ready),
      .finish_i        (finish),
      .init_i          (sync_init),
      .init_ctx_i      (sync_init_ctx),
      .catchup_i       (catchup),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tready_i (m_axis_tready_i),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .release_o       (release_valid),
      .release_ctx_o   (release_ctx),
      .record_o        (record_event),
      .record_status_o (record_status),
      .record_slip_o   (record_slip),
      .record_catchup_o(record_catchup),
      .busy_o          (record_pending),
      .active_o        (record_active)
  );

  // REGISTERS

  always_comb begin
    front_events           = alloc_events;
    front_events.frame     = scan_frame_event;
    front_events.scan_late = scan_late_event;
  end

  always_comb begin
    back_events        = '0;
    back_events.record = record_event;
    back_events.status = record_status;
    back_events.slip   = record_event && record_slip;
  end

  cbd_regs #(
      .Cfg           (Cfg),
      .scan_cfg_t    (scan_cfg_t),
      .segment_t     (segment_t),
      .burst_cfg_t   (burst_cfg_t),
      .front_events_t(front_events_t),
      .back_events_t (back_events_t)
  ) u_regs (
      .clk_i           (clk_i),
      .test_en_i       (gate_test_en),
      .rst_ni          (rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .pipeline_idle_i (pipe_idle),
      .record_pending_i(record_pending),
      .scan_learning_i (scan_learning && scan_enable),
      .busy_i          (alloc_busy),
      .live_i          (sched_live),
      .front_events_i  (front_events),
      .expired_count_i (expired_count),
      .back_events_i   (back_events),
      .catchup_i       (record_catchup),
      .last_word_i     (last_word),
      .frame_tick_i    (frame_tick),
      .tick_due_i      (tick_due),
      .scan_enable_o   (scan_enable),
      .scan_cfg_o      (scan_cfg),
      .alloc_enable_o  (alloc_enable),
      .merge_radius_o  (merge_radius),
      .guard_o         (guard),
      .segments_o      (segments),
      .burst_cfg_o     (burst_cfg)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // The allocator frees a released context only at the next frame marker
  busy_subset_a :
  assert property (disable iff (!rst_n) (sched_busy & ~alloc_busy) == '0)
  else $error("cbd_top: scheduler holds a context the allocator does not");

  no_release_of_free_a :
  assert property (disable iff (!rst_n) release_valid |-> alloc_busy[release_ctx])
  else $error("cbd_top: release of a context that is not busy");

  // DOMAIN CHECKS

  pipeline_closed_idle_a :
  assert property (disable iff (!rst_n)
      sched_busy == '0 && !init_valid && !retire && !finishing && !release_valid |->
      !sched_enable && !front_enable && !back_enable && !sync_enable && !record_enable)
  else $error("cbd_top: a pipeline domain is open with no context busy");

  init_clocked_a :
  assert property (disable iff (!rst_n) init_valid |-> alloc_domain_enable && sched_enable)
  else $error("cbd_top: init token offered with its sender or receiver closed");

  job_clocked_a :
  assert property (disable iff (!rst_n) job_valid |-> sched_enable && front_enable)
  else $error("cbd_top: job token offered with its sender or receiver closed");

  fetch_clocked_a :
  assert property (disable iff (!rst_n) fetch_req_valid || fetch_rsp_valid |-> front_enable)
  else $error("cbd_top: ring fetch traffic with the front closed");

  scan_read_clocked_a :
  assert property (disable iff (!rst_n)
      scan_req_valid || scan_rsp_valid |-> engine_domain_enable && u_scanner.fft_enable)
  else $error("cbd_top: ring scan traffic with the scanner engine or its FFT closed");

  front_beat_clocked_a :
  assert property (disable iff (!rst_n) front_valid |-> front_enable && back_enable)
  else $error("cbd_top: front beat offered with its sender or receiver closed");

  freq_update_clocked_a :
  assert property (disable iff (!rst_n) freq_update |-> back_enable && front_enable)
  else $error("cbd_top: DDS update with its sender or receiver closed");

  back_beat_clocked_a :
  assert property (disable iff (!rst_n) back_valid |-> back_enable && sync_enable)
  else $error("cbd_top: back beat offered with its sender or receiver closed");

  lock_clocked_a :
  assert property (disable iff (!rst_n) lock |-> sync_enable && back_enable)
  else $error("cbd_top: lock pulse with its sender or receiver closed");

  retire_clocked_a :
  assert property (disable iff (!rst_n) retire |-> sync_enable && sched_enable)
  else $error("cbd_top: retire pulse with its sender or receiver closed");

  finishing_clocked_a :
  assert property (disable iff (!rst_n) finishing |-> sync_enable && sched_enable)
  else $error("cbd_top: finishing pulse with its sender or receiver closed");

  rec_write_clocked_a :
  assert property (disable iff (!rst_n) rec_write |-> sync_enable && record_enable)
  else $error("cbd_top: soft-value write with its sender or receiver closed");

  sync_init_clocked_a :
  assert property (disable iff (!rst_n) sync_init |-> sync_enable && record_enable)
  else $error("cbd_top: init pulse to the record unit with its sender or receiver closed");

  finish_clocked_a :
  assert property (disable iff (!rst_n) finish_valid |-> sync_enable && record_enable)
  else $error("cbd_top: finish offered with its sender or receiver closed");

  release_clocked_a :
  assert property (disable iff (!rst_n)
      release_valid |-> record_enable && alloc_domain_enable && sched_enable)
  else $error("cbd_top: release with the record unit, allocator or scheduler closed");

  peak_clocked_a :
  assert property (disable iff (!rst_n) peak_valid |-> scan_domain_enable && alloc_domain_enable)
  else $error("cbd_top: peak offered with its sender or receiver closed");

  tick_clocked_a :
  assert property (disable iff (!rst_n) frame_tick |-> scan_domain_enable)
  else $error("cbd_top: frame tick with the scanner's frame control closed");

  alloc_events_clocked_a :
  assert property (disable iff (!rst_n) alloc_events != '0 || expired_count != '0 |->
                   alloc_domain_enable)
  else $error("cbd_top: allocator event with the allocator closed");

  scan_events_clocked_a :
  assert property (disable iff (!rst_n)
      (scan_frame_event |-> engine_domain_enable && u_scanner.bins_enable) and
      (scan_late_event |-> scan_domain_enable))
  else $error("cbd_top: scanner event with its domain closed");

  slip_clocked_a :
  assert property (disable iff (!rst_n) back_events.slip |-> record_enable)
  else $error("cbd_top: slip event with the record unit closed");

  record_event_clocked_a :
  assert property (disable iff (!rst_n) record_event |-> record_enable)
  else $error("cbd_top: record event with the record unit closed");

  // Not disabled by the reset, which it checks
  reset_closed_a :
  assert property (!rst_n |-> !sched_enable && !front_enable && !back_enable && !sync_enable &&
                   !record_enable && !alloc_domain_enable && !scan_domain_enable &&
                   !engine_domain_enable)
  else $error("cbd_top: a domain enable is high in reset");

  // Cases of the gating that the tests should reach
  init_after_last_release_c :
  cover property (disable iff (!rst_n)
      release_valid && $onehot(sched_busy) && sched_busy[release_ctx] ##1 init_valid);

  release_with_finish_queued_c :
  cover property (disable iff (!rst_n) release_valid && finish_valid);

  finish_refused_c :
  cover property (disable iff (!rst_n) finish_valid && !finish_ready);

  freq_update_to_idle_front_c :
  cover property (disable iff (!rst_n) freq_update && !front_active);

  lock_to_idle_back_c :
  cover property (disable iff (!rst_n) lock && !back_active);

  reset_while_sending_c :
  cover property (m_axis_tvalid_o ##1 !rst_n);

  // Only a run with the gates forced open can show a unit change in a cycle its gate would hold
  // back, so these checks pass trivially in every other run.
  sched_hold_a :
  assert property (disable iff (!rst_n) gate_test_en && !sched_enable |=>
                   $stable({job_valid, job_token, sched_busy, sched_in_flight, sched_live,
                            init_ready}))
  else $error("cbd_top: scheduler changed in a cycle with its enable low");

  front_hold_a :
  assert property (disable iff (!rst_n) gate_test_en && !front_enable |=>
                   $stable({front_valid, front_beat, fetch_req_valid, job_ready, front_active}))
  else $error("cbd_top: front changed in a cycle with its enable low");

  back_hold_a :
  assert property (disable iff (!rst_n) gate_test_en && !back_enable |=>
                   $stable({back_valid, back_beat, freq_update, back_active}))
  else $error("cbd_top: back changed in a cycle with its enable low");

  sync_hold_a :
  assert property (disable iff (!rst_n) gate_test_en && !sync_enable |=>
                   $stable({lock, retire, finishing, sync_init, rec_write, finish_valid, finish,
                            back_ready, sync_active}))
  else $error("cbd_top: frame sync changed in a cycle with its enable low");

  record_hold_a :
  assert property (disable iff (!rst_n) gate_test_en && !record_enable |=>
                   $stable({m_axis_tvalid_o, m_axis_tdata_o, m_axis_tlast_o, finish_ready,
                            record_pending, record_active}))
  else $error("cbd_top: record unit changed in a cycle with its enable low");

  alloc_hold_a :
  assert property (disable iff (!rst_n) gate_test_en && !alloc_domain_enable |=>
                   $stable({init_valid, init_token, alloc_busy, alloc_events, expired_count,
                            peak_ready}))
  else $error("cbd_top: allocator changed in a cycle with its enable low");

  // Banks of the job pipeline open only in cycles in which their unit's domain is open
  sched_banks_in_domain_a :
  assert property (disable iff (!rst_n) u_scheduler.bank_open |-> sched_enable)
  else $error("cbd_top: scheduler bank written while its domain is closed");

  front_banks_in_domain_a :
  assert property (disable iff (!rst_n) u_front.u_lane.bank_open |-> front_enable)
  else $error("cbd_top: DDS word written while its domain is closed");

  matched_filter_banks_in_domain_a :
  assert property (disable iff (!rst_n)
      u_back.u_datapath.u_matched_filter.bank_open |-> back_enable)
  else $error("cbd_top: matched-filter buffer written while its domain is closed");
`endif

endmodule
