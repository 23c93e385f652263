// Clock gates of the job pipeline's unit domains and of the allocator, and the idle status.

module cbd_idle_ctrl #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // SCHEDULER TERMS
    input logic [Cfg.num_contexts-1:0] busy_i,
    input logic [Cfg.num_contexts-1:0] in_flight_i,
    input logic                        init_valid_i,
    input logic                        retire_i,
    input logic                        finishing_i,

    // FRONT TERMS
    input logic job_valid_i,
    input logic freq_update_i,
    input logic front_active_i,

    // BACK TERMS
    input logic front_valid_i,
    input logic lock_i,
    input logic back_active_i,

    // FRAME SYNC TERMS
    input logic back_valid_i,
    input logic sync_active_i,

    // RECORD UNIT TERMS
    input logic rec_write_i,
    input logic sync_init_i,
    input logic finish_valid_i,
    input logic record_active_i,
    input logic record_pending_i,

    // ALLOCATOR, ENABLE FORMED IN THE UNIT
    input logic alloc_enable_i,

    // GATED CLOCKS
    output logic sched_clk_o,
    output logic front_clk_o,
    output logic back_clk_o,
    output logic sync_clk_o,
    output logic record_clk_o,
    output logic alloc_clk_o,

    // ENABLES, FOR THE CHECKS OF THE TOP LEVEL
    output logic sched_enable_o,
    output logic front_enable_o,
    output logic back_enable_o,
    output logic sync_enable_o,
    output logic record_enable_o,

    output logic idle_o
);

  // ENABLES

  // Every term is a flop or a short function of flops, so an enable settles early in its cycle
  // and the domain opens in the cycle its work arrives.
  logic sched_enable;
  logic front_enable;
  logic back_enable;
  logic sync_enable;
  logic record_enable;

  assign sched_enable  = |busy_i || init_valid_i || retire_i || finishing_i;
  assign front_enable  = job_valid_i || freq_update_i || front_active_i;
  assign back_enable   = front_valid_i || lock_i || back_active_i;
  assign sync_enable   = back_valid_i || sync_active_i;
  assign record_enable = rec_write_i || sync_init_i || finish_valid_i || record_active_i;

  // GATES

  cbd_clock_gate u_sched_gate (
      .clk_i    (clk_i),
      .en_i     (sched_enable),
      .test_en_i(test_en_i),
      .clk_o    (sched_clk_o)
  );

  cbd_clock_gate u_front_gate (
      .clk_i    (clk_i),
      .en_i     (front_enable),
      .test_en_i(test_en_i),
      .clk_o    (front_clk_o)
  );

  cbd_clock_gate u_back_gate (
      .clk_i    (clk_i),
      .en_i     (back_enable),
      .test_en_i(test_en_i),
      .clk_o    (back_clk_o)
  );

  cbd_clock_gate u_sync_gate (
      .clk_i    (clk_i),
      .en_i     (sync_enable),
      .test_en_i(test_en_i),
      .clk_o    (sync_clk_o)
  );

  cbd_clock_gate u_record_gate (
      .clk_i    (clk_i),
      .en_i     (record_enable),
      .test_en_i(test_en_i),
      .clk_o    (record_clk_o)
  );

  cbd_clock_gate u_alloc_gate (
      .clk_i    (clk_i),
      .en_i     (alloc_enable_i),
      .test_en_i(test_en_i),
      .clk_o    (alloc_clk_o)
  );

  assign sched_enable_o = sched_enable;
  assign front_enable_o = front_enable;
  assign back_enable_o = back_enable;
  assign sync_enable_o = sync_enable;
  assign record_enable_o = record_enable;

  // IDLE STATUS

  assign idle_o = !(|busy_i || |in_flight_i || record_pending_i || init_valid_i);

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  enables_known_a :
  assert property (disable iff (!rst_ni) !$isunknown(
      {sched_enable, front_enable, back_enable, sync_enable, record_enable, alloc_enable_i}
  ))
  else $error("cbd_idle_ctrl: a domain enable is unknown");
`endif

endmodule
