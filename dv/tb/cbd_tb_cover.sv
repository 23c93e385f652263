// Cover points of the test plan, on the ports and inside the block of the top-level testbench.

module cbd_tb_cover (
    input logic clk_i
);

  import cbd_pkg::*;

  // The block's own reset, after its synchronizer
  logic block_rst_n;

  assign block_rst_n = tb_cbd_top.u_dut.rst_n;

  default clocking @(posedge clk_i);
  endclocking

  // PORTS

  logic sample_accept;
  logic apb_access;
  logic apb_setup;
  logic record_stalled;

  assign sample_accept = tb_cbd_top.s_axis_tvalid && tb_cbd_top.s_axis_tready;
  assign apb_access = tb_cbd_top.psel && tb_cbd_top.penable && tb_cbd_top.pready;
  assign apb_setup = tb_cbd_top.psel && !tb_cbd_top.penable;
  assign record_stalled = tb_cbd_top.m_axis_tvalid && !tb_cbd_top.m_axis_tready;

  sample_after_reset_c : cover property (!block_rst_n ##1 (block_rst_n && sample_accept));

  apb_setup_after_reset_c : cover property (!block_rst_n ##1 (block_rst_n && apb_setup));

  reset_in_traffic_c :
  cover property ((block_rst_n && |tb_cbd_top.u_dut.alloc_busy) ##1 !tb_cbd_top.rst_n);

  apb_error_read_c :
  cover property (disable iff (!block_rst_n) apb_access && tb_cbd_top.pslverr && !tb_cbd_top.pwrite);

  apb_error_write_c :
  cover property (disable iff (!block_rst_n)
      apb_access && tb_cbd_top.pslverr && tb_cbd_top.pwrite && tb_cbd_top.pstrb == 4'hF);

  apb_error_strobe_c :
  cover property (disable iff (!block_rst_n)
      apb_access && tb_cbd_top.pslverr && tb_cbd_top.pwrite && tb_cbd_top.pstrb != 4'hF);

  apb_write_at_tick_c :
  cover property (disable iff (!block_rst_n)
      tb_cbd_top.u_dut.u_regs.write && tb_cbd_top.u_dut.frame_tick);

  // SAMPLE RING

  ring_both_clients_c :
  cover property (disable iff (!block_rst_n)
      tb_cbd_top.u_dut.u_ring.scan_ready && tb_cbd_top.u_dut.u_ring.fetch_ready);

  ring_lapped_read_c :
  cover property (disable iff (!block_rst_n)
      tb_cbd_top.u_dut.u_ring.read && tb_cbd_top.u_dut.u_ring.read_lapped);

  // SCANNER

  scanner_late_frame_c : cover property (disable iff (!block_rst_n) tb_cbd_top.u_dut.scan_late_event);

  // ALLOCATOR

  front_events_t alloc_events;

  assign alloc_events = tb_cbd_top.u_dut.alloc_events;

  alloc_detection_c : cover property (disable iff (!block_rst_n) alloc_events.detection);
  alloc_merge_c : cover property (disable iff (!block_rst_n) alloc_events.merge);
  alloc_drop_c : cover property (disable iff (!block_rst_n) alloc_events.drop);
  alloc_ignored_c : cover property (disable iff (!block_rst_n) alloc_events.ignored);
  alloc_out_of_band_c : cover property (disable iff (!block_rst_n) alloc_events.out_of_band);
  alloc_expired_c : cover property (disable iff (!block_rst_n) alloc_events.expired);
  alloc_tone_full_c : cover property (disable iff (!block_rst_n) alloc_events.tone_full);
  alloc_release_c : cover property (disable iff (!block_rst_n) tb_cbd_top.u_dut.u_allocator.release_pop);

  alloc_all_busy_c : cover property (disable iff (!block_rst_n) &tb_cbd_top.u_dut.alloc_busy);

  // SCHEDULER AND FRONT

  front_beat_t front_beat;
  logic front_token;

  assign front_beat = tb_cbd_top.u_dut.front_beat;
  assign front_token = tb_cbd_top.u_dut.front_valid && tb_cbd_top.u_dut.front_ready &&
      !front_beat.is_data;

  scheduler_abort_c :
  cover property (disable iff (!block_rst_n)
      tb_cbd_top.u_dut.u_scheduler.issue && tb_cbd_top.u_dut.u_scheduler.issue_abort);

  front_void_job_c :
  cover property (disable iff (!block_rst_n)
      front_token && front_beat.tok.kind == TokJob && front_beat.tok.void_job);

  front_abort_c :
  cover property (disable iff (!block_rst_n) front_token && front_beat.tok.kind == TokAbort);

  // RECORDS

  logic record_event;
  status_e record_status;
  logic finish_take;
  header_t finish;

  assign record_event = tb_cbd_top.u_dut.record_event;
  assign record_status = tb_cbd_top.u_dut.record_status;
  assign finish_take = tb_cbd_top.u_dut.finish_valid && tb_cbd_top.u_dut.finish_ready;
  assign finish = tb_cbd_top.u_dut.finish;

  record_ok_c : cover property (disable iff (!block_rst_n) record_event && record_status == StatusOk);
  record_lost_c : cover property (disable iff (!block_rst_n) record_event && record_status == StatusLost);
  record_no_uw_c : cover property (disable iff (!block_rst_n) record_event && record_status == StatusNoUw);
  record_overrun_c :
  cover property (disable iff (!block_rst_n) record_event && record_status == StatusOverrun);
  record_slip_c : cover property (disable iff (!block_rst_n) record_event && tb_cbd_top.u_dut.record_slip);

  finish_bpsk_2400_c :
  cover property (disable iff (!block_rst_n) finish_take && finish.mode == ModeBpsk && finish.rate == Rate2400);
  finish_bpsk_4800_c :
  cover property (disable iff (!block_rst_n) finish_take && finish.mode == ModeBpsk && finish.rate == Rate4800);
  finish_qpsk_2400_c :
  cover property (disable iff (!block_rst_n) finish_take && finish.mode == ModeQpsk && finish.rate == Rate2400);
  finish_qpsk_4800_c :
  cover property (disable iff (!block_rst_n) finish_take && finish.mode == ModeQpsk && finish.rate == Rate4800);
  finish_oqpsk_2400_c :
  cover property (disable iff (!block_rst_n)
      finish_take && finish.mode == ModeOqpsk && finish.rate == Rate2400);
  finish_oqpsk_4800_c :
  cover property (disable iff (!block_rst_n)
      finish_take && finish.mode == ModeOqpsk && finish.rate == Rate4800);

  record_stall_all_busy_c :
  cover property (disable iff (!block_rst_n) record_stalled && &tb_cbd_top.u_dut.alloc_busy);

  // INTERRUPTS

  logic [3:0] irq_status;

  assign irq_status = tb_cbd_top.u_dut.u_regs.irq_status_q;

  irq_drop_c : cover property (disable iff (!block_rst_n) tb_cbd_top.irq && irq_status[0]);
  irq_overrun_c : cover property (disable iff (!block_rst_n) tb_cbd_top.irq && irq_status[1]);
  irq_record_c : cover property (disable iff (!block_rst_n) tb_cbd_top.irq && irq_status[2]);
  irq_scan_late_c : cover property (disable iff (!block_rst_n) tb_cbd_top.irq && irq_status[3]);

  // A W1C of the record bit in the cycle of the record event, taken at the ports and inside
  logic irq_record_clear;
  logic record_last_accept;

  assign irq_record_clear = apb_access && tb_cbd_top.pwrite && tb_cbd_top.paddr[11:2] == 10'h004 &&
      tb_cbd_top.pstrb == 4'hF && tb_cbd_top.pwdata[2];
  assign record_last_accept = tb_cbd_top.m_axis_tvalid && tb_cbd_top.m_axis_tready &&
      tb_cbd_top.m_axis_tlast;

  irq_clear_at_record_c :
  cover property (disable iff (!block_rst_n) irq_record_clear && record_last_accept);

  irq_clear_at_record_event_c :
  cover property (disable iff (!block_rst_n) irq_record_clear && record_event);

endmodule
