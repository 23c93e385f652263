// UW search limits at or below the index of a context's first symbol beat

localparam real UwLimitCarrierAmplitude = 150.0;
localparam longint UwLimitCarrierStart = 900;
localparam longint UwLimitCarrierStop = 4500;

function automatic int unsigned first_beat_index(int rate);
  return rate == 4800 ? 120 : 90;
endfunction

task automatic uw_limit_round(string seed_name, int rate, int unsigned limit);
  logic [31:0] value;
  logic [31:0] detections;
  logic [31:0] no_uw;
  logic [31:0] drops;
  int unsigned records_before = dut_records.size();
  int unsigned matched_before = records_matched;
  real frequency;
  cbd_record r;

  // 40 LSB rms per component is a complex rms of 40 sqrt(2)
  set_spacing(ScannerSpacing);
  begin_test(seed_name, 40.0 * $sqrt(2.0), 6_000 * ScannerSpacing * 2 + 4_000_000);
  reg_write(RegScanCfg, 32'h0404_3050);
  set_segment(0, -14400.0, 14400.0, 0, rate, 64);
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  reg_write(RegUwLimit, 32'(limit));
  read_check(RegUwLimit, 32'(limit), "UW_LIMIT");

  frequency = random_real(-12000.0, 12000.0);
  void'(cbd_chan_add_cw(chan, frequency, UwLimitCarrierAmplitude, chan_offset + UwLimitCarrierStart,
                        chan_offset + UwLimitCarrierStop));
  tb_info($sformatf("%0d baud, UW_LIMIT %0d (L0 %0d), carrier of %.0f LSB at %.1f Hz, samples %0d to %0d",
                    rate, limit, first_beat_index(rate), UwLimitCarrierAmplitude, frequency,
                    UwLimitCarrierStart, UwLimitCarrierStop));

  // The release reaches BUSY at the next frame marker, well before the carrier ends
  wait_samples(UwLimitCarrierStop + 2 * FrameStep);
  quiesce();

  reg_read(RegCntDetect, detections);
  reg_read(RegCntRecNoUw, no_uw);
  reg_read(RegCntDrop, drops);
  if (detections != 1 || drops != 0 || cbd_model_token_count() != 1)
    tb_error($sformatf("%0d baud, limit %0d: CNT_DETECT %0d, CNT_DROP %0d, %0d model allocations, expected one allocation",
                       rate, limit, detections, drops, cbd_model_token_count()));
  else if (cbd_model_token(0, TokenRate) != longint'(rate == 4800))
    tb_error($sformatf("%0d baud, limit %0d: allocated at the other rate", rate, limit));
  if (dut_records.size() != records_before + 1 || records_matched != matched_before + 1 || no_uw != 1)
    tb_error($sformatf("%0d baud, limit %0d: %0d records, %0d matched with the model, CNT_REC_NOUW %0d, expected one of each",
                       rate, limit, dut_records.size() - records_before,
                       records_matched - matched_before, no_uw));
  if (dut_records.size() > records_before) begin
    r = dut_records[records_before];
    if (r.status() != RecordNoUw || r.symbols() != 0 || r.words.size() != HeaderWords ||
        r.timestamp_fine() != 0 || r.rate() != 32'(rate == 4800))
      tb_error($sformatf("%0d baud, limit %0d: expected NO_UW with 8 words, got %0d words: %s",
                         rate, limit, r.words.size(), r.describe()));
    // The record words do not show the beat that ended the burst, and its time is set by the
    // confirmation and the catch-up of the backlog. A burst that kept the default limit of 288
    // would need the input up to sample S0 + 288 sps, after the carrier's end at 2,400 baud and
    // near it at 4,800, so the last word must come well before that.
    if (cbd_model_token_count() == 1) begin
      longint start = cbd_model_token(0, TokenStart);
      longint sps = rate == 4800 ? 16 : 32;
      longint first_beat = start + sps * longint'(first_beat_index(rate));
      longint default_beat = start + sps * 288;
      tb_info($sformatf("%0d baud, limit %0d: allocated in frame %0d from sample %0d, symbol L0 at about sample %0d, record's last word at sample %0d",
                        rate, limit, cbd_model_token(0, TokenFrame), start, first_beat, r.stamp));
      if (r.stamp >= default_beat)
        tb_error($sformatf("%0d baud, limit %0d: record's last word at sample %0d, after symbol 288 of the default limit (sample %0d)",
                           rate, limit, r.stamp, default_beat));
    end
    if (hz_distance(hz_of_word(r.frequency()), frequency) > 150.0)
      tb_error($sformatf("%0d baud, limit %0d: record %.1f Hz from the carrier: %s", rate, limit,
                         hz_of_word(r.frequency()) - frequency, r.describe()));
  end
endtask

// Both rates, the limits 0, a drawn value up to L0 - 3, L0 - 2 and the edges L0 - 1 and L0
task automatic test_uw_limit_low(string seed_name);
  int rates[2] = '{4800, 2400};
  int unsigned round = 0;
  foreach (rates[n]) begin
    int unsigned l0 = first_beat_index(rates[n]);
    int unsigned limits[5];
    limits = '{0, test_random.range(l0 - 3, 1), l0 - 2, l0 - 1, l0};
    foreach (limits[k]) begin
      uw_limit_round($sformatf("%s_%0d", seed_name, round), rates[n], limits[k]);
      round++;
    end
  end
endtask
