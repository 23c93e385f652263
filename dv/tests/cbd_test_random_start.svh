// Every flop and RAM of the block starts from random two-state values, and one reset alone must
// bring the ports, the registers and the first records right
task automatic test_random_start(string seed_name);
  tb_info($sformatf(
          "before reset: s_axis_tready %b, m_axis_tvalid %b, pready %b, pslverr %b, irq %b",
          outputs_at_start[4],
          outputs_at_start[3],
          outputs_at_start[2],
          outputs_at_start[1],
          outputs_at_start[0]
          ));

  // The run starts in reset, so these are the outputs of the first cycles of reset
  for (int n = 0; n < 3; n++) begin
    @(posedge clk);
    #(ClockPeriod / 4);
    if (rst_n || s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || pready !== 1'b0 ||
        pslverr !== 1'b0 || irq !== 1'b0)
      tb_error($sformatf(
               "cycle %0d of reset: rst_n %b, s_axis_tready %b, m_axis_tvalid %b, pready %b, pslverr %b, irq %b",
               n,
               rst_n,
               s_axis_tready,
               m_axis_tvalid,
               pready,
               pslverr,
               irq
               ));
  end

  test_modes(seed_name, 4800);
endtask
