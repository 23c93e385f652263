// Carriers that stop before the payload: in the carrier part and in the alternating part of the
// preamble, after 8 UW symbols, and after 29 UW symbols
task automatic test_stop_early(string seed_name);
  localparam int Cases = 4;
  int mode[Cases] = '{1, 0, 2, 0};
  int rate[Cases] = '{2400, 4800, 4800, 2400};
  int stop[Cases] = '{112, 144, 168, 189};
  int payload[Cases] = '{64, 64, 64, 300};
  real low[Cases] = '{-14000.0, -7000.0, 500.0, 7500.0};
  int unsigned status[Cases] = '{RecordNoUw, RecordNoUw, RecordNoUw, RecordLost};
  int unsigned symbols[Cases] = '{0, 0, 0, 256};
  real frequency[Cases];
  int burst[Cases];

  begin_test(seed_name, 100.0, 30_000 * ScannerSpacing * 2 + 8_000_000);
  for (int n = 0; n < Cases; n++)
    set_segment(n, low[n], low[n] + 6500.0, mode[n], rate[n], payload[n]);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  for (int n = 0; n < Cases; n++) begin
    frequency[n] = random_real(low[n] + 1500.0, low[n] + 5000.0);
    burst[n] = add_burst(
        mode[n],
        rate[n],
        3000 + 200 * n,
        frequency[n],
        payload[n],
        25.0,
        random_real(
            0.0, real'(SampleRate) / real'(rate[n])
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0
        ),
        0,
        0,
        stop[n]
    );
  end
  wait_samples(3600 + (192 + 256 + 16) * 32 + 3000);
  quiesce();

  // With 29 of 32 UW symbols the correlation passes the threshold, and the first pilot block,
  // which is noise, ends the burst
  for (int n = 0; n < Cases; n++) begin
    cbd_record r = record_near(frequency[n]);
    if (r == null) begin
      tb_error($sformatf("no record for burst %0d, stopped at symbol %0d", burst[n], stop[n]));
    end else if (r.status() != status[n] || r.symbols() != symbols[n] || r.mode() != mode[n]) begin
      tb_error($sformatf(
               "burst %0d stopped at symbol %0d: expected %s with %0d symbols, got %s",
               burst[n],
               stop[n],
               status_name(
                   status[n]
               ),
               symbols[n],
               r.describe()
               ));
    end else if (r.status() == RecordNoUw && (r.words.size() != HeaderWords || r.esn0() != 0 ||
                                              r.timestamp_fine() != 0 || r.slips() != 0)) begin
      tb_error($sformatf(
               "NO_UW record of burst %0d has %0d words, or a timestamp, Es/N0 or slips: %s",
               burst[n],
               r.words.size(),
               r.describe()
               ));
    end
  end
  if (dut_records.size() != Cases)
    tb_error($sformatf("%0d records, expected %0d", dut_records.size(), Cases));
endtask
