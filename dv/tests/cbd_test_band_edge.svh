// Bursts at -14 kHz and +14 kHz ramping outward at 100 Hz/s, every mode at both rates on each edge
task automatic test_band_edge(string seed_name);
  localparam int Combinations = 6;
  localparam int Payload = 64;
  localparam real EdgeHz = 14000.0;
  localparam real RampHz = 100.0;
  int burst[2][Combinations];

  begin_test(seed_name, 100.0, 80_000 * ScannerSpacing * 2 + 12_000_000);
  truth_check_on = 1'b1;
  set_ctrl(1'b1, 1'b1);

  // Combinations 0 to 2 are the three modes at 4,800 baud and 3 to 5 the same at 2,400. In round
  // p the low edge takes combination p and the high edge p + 3 (mod 6), one burst at each rate.
  for (int round = 0; round < Combinations; round++) begin
    longint start = round == 0 ? chan_offset + 3000 : cbd_chan_index(chan) + 1000;
    for (int side = 0; side < 2; side++) begin
      int combination = (round + 3 * side) % Combinations;
      int mode = combination % 3;
      int rate = combination < 3 ? 4800 : 2400;
      set_segment(side, side == 0 ? -EdgeHz - 1000.0 : EdgeHz - 1000.0,
                  side == 0 ? -EdgeHz + 1000.0 : EdgeHz + 1000.0, mode, rate, Payload);
    end
    commit_segments();
    for (int side = 0; side < 2; side++) begin
      int combination = (round + 3 * side) % Combinations;
      int rate = combination < 3 ? 4800 : 2400;
      real sign = side == 0 ? -1.0 : 1.0;
      burst[side][combination] = add_burst(
          combination % 3,
          rate,
          start + 150 * side,
          sign * EdgeHz,
          Payload,
          25.0,
          random_real(
              0.0, real'(SampleRate) / real'(rate)
          ),
          0.0,
          sign * RampHz,
          random_real(
              0.0, 360.0)
      );
    end
    wait_samples(latest_burst_end() + 1000);
  end
  wait_samples(latest_burst_end() + 2000);
  quiesce();

  for (int side = 0; side < 2; side++) begin
    for (int combination = 0; combination < Combinations; combination++) begin
      int b = burst[side][combination];
      if (records_of_burst(b, RecordOk) != 1)
        tb_error($sformatf(
                 "burst %0d at %s14 kHz, mode %0d at %0d baud: %0d OK records, expected 1",
                 b,
                 side == 0 ? "-" : "+",
                 combination % 3,
                 combination < 3 ? 4800 : 2400,
                 records_of_burst(
                     b, RecordOk
                 )
                 ));
    end
  end
  if (dut_records.size() != 2 * Combinations)
    tb_error($sformatf("%0d records, expected %0d", dut_records.size(), 2 * Combinations));
endtask
