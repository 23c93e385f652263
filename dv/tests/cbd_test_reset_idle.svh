// Resets of an idle block: a reset of a few cycles and a pulse shorter than a clock period,
// each followed by a write set up in the first cycle after reset
task automatic change_registers();
  set_segment(0, -14000.0, -1000.0, 0, 4800, 200);
  set_segment(1, 1000.0, 14000.0, 1, 4800, 200);
  set_segment(3, 20000.0, 30000.0, 2, 2400, 2048);
  commit_segments();
  reg_write(RegScanCfg, 32'h0E04_3050);
  reg_write(RegScanFreeze, 32'd30);
  reg_write(RegMerge, 32'd200);
  reg_write(RegGuard, 32'd300);
  reg_write(RegUw, 32'h1ACF_FC1D);
  reg_write(RegSyncThr, 32'h0014_2C4C);
  reg_write(RegUwLimit, 32'd320);
  reg_write(RegIrqMask, 32'hF);
  set_ctrl(1'b1, 1'b1);
endtask

// A write whose setup phase is the first cycle after reset, and its read-back
task automatic first_cycle_write(logic [11:0] addr, logic [31:0] data, string what);
  logic [31:0] unused;
  logic [31:0] value;
  bit err;
  bit aborted;
  @(negedge clk);
  apb_transfer(1'b1, addr, data, 4'hF, unused, err, aborted);
  apb_unlock();
  if (aborted || err || apb_complete_cycle != first_ready_cycle + 1)
    tb_error($sformatf(
             "%s: write set up in the first cycle ended on edge %0d (first ready edge %0d), pslverr %b",
             what,
             apb_complete_cycle,
             first_ready_cycle,
             err
             ));
  if (first_sample_cycle != first_ready_cycle)
    tb_error($sformatf(
             "%s: sample 0 accepted on edge %0d, first ready edge %0d",
             what,
             first_sample_cycle,
             first_ready_cycle
             ));
  reg_read(addr, value);
  if (value !== data)
    tb_error($sformatf("%s: first-cycle write of %08h to %03h reads %08h", what, data, addr, value));
endtask

// A record with the record interrupt enabled, so that irq_o is high when the reset comes
task automatic idle_with_interrupt(int mode, real frequency, string what);
  longint first = cbd_chan_index(chan) + 2500;
  void'(add_burst(
      mode,
      4800,
      first,
      frequency,
      200,
      25.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  ));
  wait_samples(latest_burst_end() + 1500);
  quiesce();
  if (!irq) tb_error($sformatf("%s: irq_o low with a record sent and unmasked", what));
endtask

task automatic test_reset_idle(string seed_name);
  logic [11:0] skip[$];

  begin_test(seed_name, 100.0, 40_000 * ScannerSpacing * 2 + 16_000_000);
  truth_check_on = 1'b1;
  change_registers();
  idle_with_interrupt(0, random_real(-9000.0, -5000.0), "first burst");

  // A reset of two cycles while idle
  apb_lock();
  reset_block(2, ClockPeriod * 0.4);
  source_on = 1'b1;
  first_cycle_write(RegGuard, 32'd777, "reset of two cycles");
  skip.push_back(RegGuard);
  check_reset_values("after a reset of two cycles", skip);

  // A pulse between two rising edges
  change_registers();
  idle_with_interrupt(1, random_real(5000.0, 9000.0), "second burst");
  apb_lock();
  @(negedge clk);
  #(ClockPeriod / 8);
  collect_model_records();
  cut_by_reset();
  rst_n = 1'b0;
  cbd_model_reset(int'(BuildQpsk), int'(BuildEsn0));
  #(ClockPeriod / 4);
  rst_n = 1'b1;
  source_on = 1'b1;
  first_cycle_write(RegIrqMask, 32'h5, "reset pulse of a quarter cycle");
  skip.delete();
  skip.push_back(RegIrqMask);
  check_reset_values("after a reset pulse of a quarter cycle", skip);

  // The block demodulates again from the reset settings
  change_registers();
  void'(add_burst(
      1,
      4800,
      cbd_chan_index(chan) + 1500,
      random_real(
          3000.0, 9000.0
      ),
      200,
      25.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  ));
  wait_samples(latest_burst_end() + 1500);
  quiesce();
  if (count_status(RecordOk) != 3)
    tb_error($sformatf("%0d OK records, expected 3", count_status(RecordOk)));
endtask
