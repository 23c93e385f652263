// The record sink stalls for far longer than the ring holds while 32 bursts finish one after
// another. Every context waits for its release, two later bursts are dropped, and after the stall
// the records leave whole and in finish order.
task automatic test_stall_ring(string seed_name);
  localparam int Bursts = 32;
  localparam int Payload = 32;
  localparam longint Stagger = 600;
  localparam real SlotHz = 2000.0;
  real frequency[Bursts];
  int burst[Bursts];
  int dropped[2];
  int recovery;
  longint stall_samples;
  logic [31:0] value;

  begin_test(seed_name, 100.0, 30_000 * 416 + 12_000_000);
  truth_check_on = 1'b1;
  set_segment(0, -33000.0, 33000.0, 0, 4800, Payload);
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  sink_stall = 1'b1;

  // Slot 9 k mod 32 keeps every burst at least four slots from the six before it, which are the
  // ones still in the air
  for (int k = 0; k < Bursts; k++) begin
    frequency[k] = -31000.0 + SlotHz * ((9 * k) % Bursts) + random_real(-200.0, 200.0);
    burst[k] = add_burst(
        0,
        4800,
        3000 + Stagger * k,
        frequency[k],
        Payload,
        20.0,
        random_real(
            0.0, 16.0
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    );
  end

  // Two more on the carriers of the first two bursts, long after those ended
  for (int k = 0; k < 2; k++) begin
    dropped[k] = add_burst(
        0,
        4800,
        3000 + Stagger * (longint'(Bursts) + longint'(k)),
        frequency[k],
        Payload,
        20.0,
        random_real(
            0.0, 16.0
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    );
  end
  // The spacing is that of 32 busy contexts from before the first allocation until the records
  // have drained, and that of the scanner outside
  wait_samples(4800);
  set_spacing(416);
  wait_samples(latest_burst_end() + 3000);

  // Every context is owned and has finished, no record has left and nothing overran
  reg_read(RegBusy, value);
  if (value != '1) tb_error($sformatf("BUSY is %08h while every record waits", value));
  reg_read(RegStatus, value);
  if (!value[1]) tb_error($sformatf("STATUS %08h shows no record pending", value));
  reg_read(RegCntDrop, value);
  if (value != 2) tb_error($sformatf("CNT_DROP is %0d during the stall, expected 2", value));
  reg_read(RegCntRecOvr, value);
  if (value != 0) tb_error($sformatf("CNT_REC_OVR is %0d during the stall", value));
  reg_read(RegIrqStatus, value);
  if (!value[IrqDrop] || value[IrqOverrun])
    tb_error($sformatf("IRQ_STATUS %08h during the stall, expected drop without overrun", value));
  if (dut_records.size() != 0 || current != null)
    tb_error($sformatf("%0d records left the block during the stall", dut_records.size()));
  stall_samples = sample_count - (cbd_chan_burst_end(chan, burst[0]) - chan_offset);
  tb_info($sformatf(
          "sink stalled %0d samples after the first burst ended, the ring holds %0d",
          stall_samples,
          RingDepth
          ));
  if (stall_samples <= longint'(RingDepth))
    tb_error("the stall is no longer than the ring");

  // Records drain, then a new burst finds a free context
  sink_stall = 1'b0;
  while (dut_records.size() < Bursts && sample_count < latest_burst_end() + 20_000)
    @(negedge clk);
  set_spacing(ScannerSpacing);
  recovery = add_burst(
      0,
      4800,
      cbd_chan_index(chan) + 1000,
      frequency[2],
      Payload,
      20.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0)
  );
  wait_samples(latest_burst_end() + 2500);
  quiesce();

  for (int r = 0; r < dut_records.size() && r < Bursts; r++) begin
    if (burst_of_record(dut_records[r]) != burst[r])
      tb_error($sformatf(
               "record %0d belongs to burst %0d, expected burst %0d in finish order: %s",
               r,
               burst_of_record(
                   dut_records[r]
               ),
               burst[r],
               dut_records[r].describe()
               ));
  end
  for (int k = 0; k < Bursts; k++) begin
    if (records_of_burst(burst[k], RecordOk) != 1)
      tb_error($sformatf(
               "burst %0d has %0d OK records, expected 1", burst[k], records_of_burst(burst[k], RecordOk)
               ));
  end
  for (int k = 0; k < 2; k++) begin
    if (records_of_burst(dropped[k]) != 0)
      tb_error($sformatf("dropped burst %0d has a record", dropped[k]));
  end
  if (records_of_burst(recovery, RecordOk) != 1)
    tb_error($sformatf("burst %0d after the stall has no OK record", recovery));
  if (count_status(RecordOverrun) != 0)
    tb_error($sformatf("%0d OVERRUN records", count_status(RecordOverrun)));
  reg_read(RegCntDetect, value);
  if (value != Bursts + 3)
    tb_error($sformatf("CNT_DETECT is %0d, expected %0d", value, Bursts + 3));
endtask
