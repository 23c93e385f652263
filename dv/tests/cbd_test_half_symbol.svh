// BPSK and OQPSK at both rates with the loop start half a symbol from the symbol instants

// Input sample at which the MF sample of loop step 0 (4 L0) is centred, for start sample s0
function automatic real loop_grid(int rate, longint s0);
  real step = rate == 4800 ? 4.0 : 8.0;
  real delay = rate == 4800 ? 76.5 : 136.5;
  real first = rate == 4800 ? 120.0 : 90.0;
  return real'(s0) + step * 4.0 * first - delay;
endfunction

// Offset in symbols of the loop grid from the burst's symbol instants, in -1/2 to 1/2. It is
// positive when the on-time value is late.
function automatic real half_symbol_offset(int b, longint s0);
  int rate = cbd_chan_burst_rate(chan, b);
  real sps = real'(SampleRate) / real'(rate);
  real instant = cbd_chan_burst_sym_pos(chan, b, 0) - real'(chan_offset);
  real offset = (loop_grid(rate, s0) - instant) / sps;
  return offset - $floor(offset + 0.5);
endfunction

// Start sample of the model's init token for burst b, or -1
function automatic longint half_symbol_start(int b, int mode, int rate, real hz);
  longint start = -1;
  for (int t = 0; t < cbd_model_token_count(); t++) begin
    real distance = hz_of_word(32'(cbd_model_token(t, TokenFreq))) - hz;
    if (distance < 0) distance = -distance;
    if (cbd_model_token(t, TokenMode) == longint'(mode) &&
        cbd_model_token(t, TokenRate) == longint'(rate == 4800) && distance < 600.0) begin
      if (start >= 0) tb_error($sformatf("burst %0d has more than one allocation", b));
      start = cbd_model_token(t, TokenStart);
    end
  end
  return start;
endfunction

task automatic test_half_symbol(string seed_name);
  localparam int Segments = 4;
  localparam int Bursts = 2 * Segments;
  localparam real EbN0 = 12.0;
  localparam real Tolerance = 1.0 / 32.0;  // symbols
  int mode[Segments] = '{0, 0, 2, 2};
  int rate[Segments] = '{4800, 2400, 4800, 2400};
  int payload[Segments] = '{300, 64, 64, 300};
  real centre[Segments] = '{-23000.0, -9000.0, 9000.0, 23000.0};
  int burst[Bursts];
  real frequency[Bursts];

  begin_test(seed_name, 100.0, 24_000 * ScannerSpacing * 2 + 8_000_000);
  truth_check_on = 1'b1;
  for (int n = 0; n < Segments; n++) begin
    set_segment(n, centre[n] - 7000.0, centre[n] + 7000.0, mode[n], rate[n], payload[n]);
  end
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  // Two bursts per segment, 7 kHz apart. With GUARD at its reset value every start sample is a
  // multiple of 128, a whole number of symbols at both rates, so the loop grid has the same phase
  // for every frame of first sighting and the fraction is set for s0 = 0. The check below reads
  // the start the model chose.
  for (int b = 0; b < Bursts; b++) begin
    int n = b / 2;
    real sps = real'(SampleRate) / real'(rate[n]);
    longint start = chan_offset + 3000 + 160 * b;
    real fraction = loop_grid(rate[n], 0) + real'(chan_offset) - real'(start) - 0.5 * sps;
    fraction = fraction - sps * $floor(fraction / sps);
    frequency[b] = centre[n] + (b % 2 == 0 ? -3500.0 : 3500.0) + random_real(-500.0, 500.0);
    burst[b] = add_burst(mode[n], rate[n], start, frequency[b], payload[n], EbN0, fraction, 0.0,
                         test_random.range(1) == 0 ? -100.0 : 100.0, random_real(0.0, 360.0));
  end
  wait_samples(latest_burst_end() + 2000);
  quiesce();

  // Offsets achieved from the model's start samples, then one OK record per burst
  for (int b = 0; b < Bursts; b++) begin
    int n = b / 2;
    longint start = half_symbol_start(burst[b], mode[n], rate[n], frequency[b]);
    real offset;
    if (start < 0) begin
      tb_error($sformatf("burst %0d has no allocation in the model", burst[b]));
      continue;
    end
    offset = half_symbol_offset(burst[b], start);
    tb_info($sformatf(
            "burst %0d: mode %0d at %0d baud, start sample %0d, loop grid %.4f symbols from the symbol instants",
            burst[b],
            mode[n],
            rate[n],
            start,
            offset
            ));
    if ((offset < 0 ? -offset : offset) < 0.5 - Tolerance)
      tb_error($sformatf(
               "burst %0d: loop grid %.4f symbols from the symbol instants, not within %.4f of half a symbol",
               burst[b],
               offset,
               Tolerance
               ));
    if (records_of_burst(burst[b]) != 1 || records_of_burst(burst[b], RecordOk) != 1)
      tb_error($sformatf(
               "burst %0d: %0d records, %0d of them OK, expected exactly one OK record",
               burst[b],
               records_of_burst(
                   burst[b]
               ),
               records_of_burst(
                   burst[b], RecordOk
               )
               ));
  end

  // Records of other carriers, such as a NO_UW record of a preamble line. The truth check has
  // already failed an OK one.
  foreach (dut_records[r]) begin
    if (burst_of_record(dut_records[r]) < 0)
      tb_info($sformatf("record of no burst: %s", dut_records[r].describe()));
  end
endtask
