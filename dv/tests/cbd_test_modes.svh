function automatic int unsigned records_of_burst(int b, int status = -1);
  int unsigned count = 0;
  foreach (dut_records[r]) begin
    if (burst_of_record(dut_records[r]) == b && (status < 0 || dut_records[r].status() == status))
      count++;
  end
  return count;
endfunction

// One burst of each mode at one rate, high SNR
task automatic test_modes(string seed_name, int rate);
  int unsigned payload = 300;
  real sps = real'(SampleRate) / real'(rate);
  real frequency[3] = '{-10000.0, 1200.0, 10300.0};
  int burst[3];
  logic [31:0] value;
  longint samples = 3600 + longint'((192 + payload + 16) * sps) + 2000;

  begin_test(seed_name, 100.0, samples * ScannerSpacing * 2 + 8_000_000);
  truth_check_on = 1'b1;
  check_reset_values("after the first reset");
  three_mode_segments(rate, payload);
  reg_write(RegIrqMask, 1 << IrqRecord);

  // Without QPSK the segments written with modes 1 and 2 read back as BPSK and take BPSK bursts
  read_check(RegBuild, build_value(BuildQpsk, BuildEsn0), "BUILD");
  read_check(RegSegCfg + 12'h10, {4'h0, 12'(payload), 12'h0, rate == 4800, BuildQpsk ? 2'd1 : 2'd0,
                                  1'b1}, "SEG_CFG[1]");
  for (int m = 0; m < 3; m++) begin
    burst[m] = add_burst(
        BuildQpsk ? m : 0,
        rate,
        3000 + 300 * m,
        frequency[m] + random_real(
            -200.0, 200.0
        ),
        payload,
        25.0,
        random_real(
            0.0, sps
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    );
  end
  wait_samples(latest_burst_end() + 2000);
  quiesce();

  // Exactly one OK record per burst; the truth check has compared its payload
  for (int m = 0; m < 3; m++) begin
    if (records_of_burst(burst[m], RecordOk) != 1)
      tb_error($sformatf(
               "burst %0d (segment %0d) has %0d OK records, expected 1",
               burst[m],
               m,
               records_of_burst(
                   burst[m], RecordOk
               )
               ));
  end

  // Records raised the record interrupt, and W1C clears it
  reg_read(RegIrqStatus, value);
  if (!value[IrqRecord] || !irq)
    tb_error($sformatf("IRQ_STATUS %08h, irq_o %b after records", value, irq));
  reg_write(RegIrqStatus, 1 << IrqRecord);
  reg_read(RegIrqStatus, value);
  wait_cycles(2);
  if (value[IrqRecord] || irq)
    tb_error($sformatf("IRQ_STATUS %08h, irq_o %b after the clear", value, irq));
endtask
