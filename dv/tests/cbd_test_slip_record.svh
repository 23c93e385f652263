// Carrier phase steps that turn the first pilot block, so each burst ends with the slip field set

task automatic test_slip_record(string seed_name);
  localparam int Bursts = 5;
  localparam int Payload = 300;
  localparam int Preamble = 192;  // carrier, alternating and UW symbols
  int mode[Bursts] = '{0, 1, 2, 0, 0};
  int rate[Bursts] = '{4800, 4800, 4800, 2400, 4800};
  int segment[Bursts] = '{0, 1, 2, 3, 0};
  // Symbol of the step counted in data symbols, or in the pilot block when negative
  int step_data[Bursts] = '{100, 120, 60, -3, 0};
  real step_deg[Bursts] = '{180.0, 90.0, 180.0, 180.0, 0.0};
  // The two bursts of segment 0 lie far enough apart that no preamble lines of theirs meet
  real low[4] = '{-32000.0, -17000.0, -2000.0, 18000.0};
  real frequency[Bursts];
  int burst[Bursts];
  int unsigned slipped;
  logic [31:0] value;

  begin_test(seed_name, 100.0, 12_000_000);
  truth_check_on = 1'b1;
  for (int n = 0; n < 4; n++) set_segment(n, low[n], low[n] + 12000.0, mode[n], rate[n], Payload);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  for (int k = 0; k < Bursts; k++) begin
    real sps = real'(SampleRate) / real'(rate[k]);
    real base = low[segment[k]] + (k == 0 ? 1000.0 : k == 4 ? 10000.0 : 2000.0);
    frequency[k] = base + random_real(0.0, k == 0 || k == 4 ? 1000.0 : 3000.0);
    burst[k] = add_burst(
        mode[k],
        rate[k],
        3000 + 200 * k,
        frequency[k],
        Payload,
        20.0,
        random_real(
            0.0, sps
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    );
    if (step_deg[k] != 0.0) begin
      int symbol = step_data[k] >= 0 ? Preamble + step_data[k] : Preamble + 256 - step_data[k];
      if (cbd_chan_add_phase_step(chan, burst[k], symbol, step_deg[k]) < 0)
        $fatal(1, "tb_cbd_top: channel refused the phase step of burst %0d", burst[k]);
      tb_info($sformatf("burst %0d: phase step of %.0f degrees at symbol %0d", burst[k],
                        step_deg[k], symbol));
    end
  end
  wait_samples(latest_burst_end() + 3000);
  quiesce();

  // Each stepped burst ends at its first pilot block with the data before the step intact
  for (int k = 0; k < Bursts; k++) begin
    cbd_record r = record_near(frequency[k]);
    bit stepped = step_deg[k] != 0.0;
    int unsigned intact = step_data[k] >= 0 ? step_data[k] - 2 : 256;
    if (r == null) begin
      tb_error($sformatf("no record for burst %0d", burst[k]));
    end else if (stepped && (r.status() != RecordLost || r.symbols() != 256 || r.slips() != 1)) begin
      tb_error($sformatf("burst %0d: expected LOST with 256 symbols and slip 1, got %s slip %0d",
                         burst[k], r.describe(), r.slips()));
    end else if (!stepped && (r.status() != RecordOk || r.slips() != 0)) begin
      tb_error($sformatf("burst %0d: expected OK with slip 0, got %s slip %0d", burst[k],
                         r.describe(), r.slips()));
    end else if (stepped && payload_errors(r, burst[k], 0, intact) != 0) begin
      tb_error($sformatf("burst %0d: %0d bit errors in the %0d data symbols before the step",
                         burst[k], payload_errors(r, burst[k], 0, intact), intact));
    end
  end

  slipped = 0;
  foreach (dut_records[r]) if (dut_records[r].slips() != 0) slipped++;
  reg_read(RegCntSlip, value);
  if (value != slipped || slipped != 4)
    tb_error($sformatf("CNT_SLIP is %0d with %0d records with the slip field set, expected 4",
                       value, slipped));
endtask
