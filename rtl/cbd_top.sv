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

  // CLOCK GATE TEST ENABLE

  // Tied low. The open runs of the testbench force it high to pass every edge to every bank.
  logic gate_test_en;

  assign gate_test_en = 1'b0;

  // SIGNALS

  logic [CountW-1:0] write_count;
  logic              frame_tick;
  logic              tick_due;
  logic              last_word;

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

  logic                         pipe_clk;
  logic                         pipe_ram_enable;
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
      .late_event_o    (scan_late_event)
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
      .clk_i          (clk_i),
      .test_en_i      (gate_test_en),
      .rst_ni         (rst_n),
      .write_count_i  (write_count),
      .peak_valid_i   (peak_valid),
      .peak_ready_o   (peak_ready),
      .peak_i         (peak),
      .release_valid_i(release_valid),
      .release_ctx_i  (release_ctx),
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
      .quiescent_o    ()
  );

  // IDLE CONTROL

  cbd_idle_ctrl #(
      .Cfg(Cfg)
  ) u_idle_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .test_en_i        (gate_test_en),
      .init_valid_i     (init_valid),
      .busy_i           (sched_busy),
      .in_flight_i      (sched_in_flight),
      .record_pending_i (record_pending),
      .pipe_clk_o       (pipe_clk),
      .pipe_ram_enable_o(pipe_ram_enable),
      .idle_o           (pipe_idle)
  );

  // SCHEDULER

  cbd_scheduler #(
      .Cfg    (Cfg),
      .token_t(token_t)
  ) u_scheduler (
      .clk_i          (pipe_clk),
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
      .clk_i             (pipe_clk),
      .free_clk_i        (clk_i),
      .test_en_i         (gate_test_en),
      .rst_ni            (rst_n),
      .ram_enable_i      (pipe_ram_enable),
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
      .beat_o            (front_beat)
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
      .clk_i             (pipe_clk),
      .free_clk_i        (clk_i),
      .test_en_i         (gate_test_en),
      .rst_ni            (rst_n),
      .ram_enable_i      (pipe_ram_enable),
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
      .busy_o            ()
  );

  // FRAME SYNC

  cbd_frame_sync #(
      .Cfg        (Cfg),
      .back_beat_t(back_beat_t),
      .iq_t       (iq_t),
      .rec_write_t(rec_write_t),
      .header_t   (header_t)
  ) u_frame_sync (
      .clk_i           (pipe_clk),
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
      .busy_o          ()
  );

  // RECORD UNIT

  cbd_record_out #(
      .Cfg        (Cfg),
      .rec_write_t(rec_write_t),
      .header_t   (header_t)
  ) u_record_out (
      .clk_i           (pipe_clk),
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
      .busy_o          (record_pending)
  );

  // REGISTERS

  assign last_word = m_axis_tvalid_o && m_axis_tlast_o;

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

  // Banks of the job pipeline open only in cycles in which its domain is open
  sched_banks_in_domain_a :
  assert property (disable iff (!rst_n) u_scheduler.bank_open |-> !pipe_idle)
  else $error("cbd_top: scheduler bank written while the pipeline domain is closed");

  front_banks_in_domain_a :
  assert property (disable iff (!rst_n) u_front.u_lane.bank_open |-> !pipe_idle)
  else $error("cbd_top: DDS word written while the pipeline domain is closed");

  matched_filter_banks_in_domain_a :
  assert property (disable iff (!rst_n)
      u_back.u_datapath.u_matched_filter.bank_open |-> !pipe_idle)
  else $error("cbd_top: matched-filter buffer written while the pipeline domain is closed");
`endif

endmodule
