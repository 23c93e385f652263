// The block starts with every flop and RAM unknown. From the first cycle after one reset every
// control output must be known, through a first-cycle write and one burst to its record.
task automatic test_x_start(string seed_name);
  real frequency = random_real(-9000.0, 9000.0);
  logic [11:0] skip[$];
  int burst;

  tb_info($sformatf(
          "before reset: s_axis_tready %b, m_axis_tvalid %b, pready %b, pslverr %b, irq %b",
          outputs_at_start[4],
          outputs_at_start[3],
          outputs_at_start[2],
          outputs_at_start[1],
          outputs_at_start[0]
          ));

  // The reset of begin_test, a write set up in the first cycle after it, and sample 0 beside it
  begin_test(seed_name, 100.0, 12_000 * ScannerSpacing * 2 + 4_000_000, 1'b1);
  first_cycle_write(RegIrqMask, 32'(1 << IrqRecord), "first reset from an unknown state");
  skip.push_back(RegIrqMask);
  check_reset_values("after the first reset", skip);

  // One QPSK burst through detection, demodulation and the record
  truth_check_on = 1'b1;
  set_segment(0, -14000.0, 14000.0, 1, 4800, 100);
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  burst = add_burst(
      1,
      4800,
      cbd_chan_index(
          chan
      ) + 2500,
      frequency,
      100,
      25.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  );
  wait_samples(latest_burst_end() + 1500);
  quiesce();

  if (records_of_burst(burst, RecordOk) != 1)
    tb_error($sformatf(
             "burst %0d has %0d OK records, expected 1", burst, records_of_burst(burst, RecordOk)));
  if (!irq) tb_error("irq_o low after a record with the record interrupt enabled");
  if (control_known_cycles == 0) tb_error("no cycle out of reset was checked");
  tb_info($sformatf("control outputs known in each of %0d cycles after reset", control_known_cycles
          ));
endtask
