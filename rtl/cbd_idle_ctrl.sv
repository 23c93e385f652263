// Clock gate and RAM enable of the job pipeline, off while no burst is in progress.

module cbd_idle_ctrl #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    input logic                        init_valid_i,
    input logic [Cfg.num_contexts-1:0] busy_i,
    input logic [Cfg.num_contexts-1:0] in_flight_i,
    input logic                        record_pending_i,

    output logic pipe_clk_o,
    output logic pipe_ram_enable_o,
    output logic idle_o
);

  // ENABLE

  // The state that keeps the pipeline awake lives in the gated units and holds still while
  // their clock is off. The allocator's init valid opens the gate in the same cycle, so the
  // init handshake itself is clocked and waking costs no cycle.
  logic active;
  logic enable;

  assign active = |busy_i || |in_flight_i || record_pending_i;
  assign enable = active || init_valid_i;

  cbd_clock_gate u_pipe_gate (
      .clk_i    (clk_i),
      .en_i     (enable),
      .test_en_i(test_en_i),
      .clk_o    (pipe_clk_o)
  );

  assign pipe_ram_enable_o = enable;
  assign idle_o = !enable;

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  enable_known_a :
  assert property (disable iff (!rst_ni) !$isunknown(enable))
  else $error("cbd_idle_ctrl: pipeline enable is unknown");
`endif

endmodule
