localparam logic [31:0] LineScanCfg = 32'h0404_3050;  // learning period of 4 frames
localparam real LineBandEdgeHz = 14400.0;
localparam real LineOnCarrierHz = 450.0;

// A burst whose first symbol is centred at the given sample: the start sample is the whole part
// and the timing offset the fraction
function automatic int add_line_burst(int mode, real frequency, real first_symbol, int payload,
                                      real ebn0);
  longint start = longint'($floor(first_symbol));
  return add_burst(mode, 4800, start, frequency, payload, ebn0, first_symbol - real'(start));
endfunction

// The stream runs on until the pipeline is idle and then for two more frames, because BUSY drops
// a released context only at the next frame marker
task automatic run_line_to_idle();
  logic [31:0] status;
  wait_samples(latest_burst_end() + 1500);
  reg_read(RegStatus, status);
  while (!status[0] && sample_count < latest_burst_end() + 20_000) begin
    wait_samples(sample_count + FrameStep);
    reg_read(RegStatus, status);
  end
  if (!status[0]) tb_error($sformatf("pipeline still busy at sample %0d", sample_count));
  wait_samples(sample_count + 2 * FrameStep);
  quiesce();
endtask

// The burst nearest in frequency to a record, or -1 beyond LineOnCarrierHz of every burst
function automatic int line_nearest_burst(cbd_record r, real frequency[$]);
  real record_hz = hz_of_word(r.frequency());
  int nearest = 0;
  for (int b = 1; b < frequency.size(); b++)
    if (hz_distance(frequency[b], record_hz) < hz_distance(frequency[nearest], record_hz))
      nearest = b;
  return hz_distance(frequency[nearest], record_hz) > LineOnCarrierHz ? -1 : nearest;
endfunction

// Every record against the burst nearest in frequency, whether or not it belongs to it
function automatic void report_line_records(int burst[$], real frequency[$]);
  foreach (dut_records[r]) begin
    real record_hz = hz_of_word(dut_records[r].frequency());
    int nearest = 0;
    string decided = "";
    for (int b = 1; b < burst.size(); b++)
      if (hz_distance(frequency[b], record_hz) < hz_distance(frequency[nearest], record_hz))
        nearest = b;
    if (dut_records[r].symbols() != 0) begin
      int unsigned sent = cbd_chan_burst_nbits(chan, burst[nearest]) /
          (dut_records[r].mode() == 0 ? 1 : 2);
      int unsigned count = dut_records[r].symbols() < sent ? dut_records[r].symbols() : sent;
      decided = $sformatf(", UW %.2f samples after the burst's, %0d of %0d bits differ from its payload",
                          dut_records[r].timestamp() -
                          (cbd_chan_burst_uw_pos(chan, burst[nearest]) - real'(chan_offset)),
                          payload_errors(dut_records[r], burst[nearest], 0, count),
                          count * (dut_records[r].mode() == 0 ? 1 : 2));
    end
    tb_info($sformatf("record %0d: %s, %.1f Hz from burst %0d, rotation %0d%s", r,
                      status_name(dut_records[r].status()), record_hz - frequency[nearest],
                      burst[nearest], dut_records[r].rotation(), decided));
  end
  for (int t = 0; t < cbd_model_token_count(); t++)
    tb_info($sformatf("model allocation %0d: context %0d in frame %0d from sample %0d at %.1f Hz",
                      t, cbd_model_token(t, TokenCtx), cbd_model_token(t, TokenFrame),
                      cbd_model_token(t, TokenStart),
                      hz_of_word(32'(cbd_model_token(t, TokenFreq)))));
endfunction

// The first symbol of a burst must be centred where the case puts it
function automatic void check_first_symbol(int b, real first_symbol);
  real centre = cbd_chan_burst_sym_pos(chan, b, 0) - real'(chan_offset);
  real error = centre - first_symbol;
  if (error < 0) error = -error;
  if (error > 1.0e-6)
    tb_error($sformatf("burst %0d has its first symbol at sample %.4f, expected %.4f", b, centre,
                       first_symbol));
endfunction

// An OK record of the burst holds exactly its data symbols, every bit right
function automatic void check_line_payload(int b, string name);
  int unsigned length = cbd_chan_burst_nbits(chan, b) / (cbd_chan_burst_mode(chan, b) == 0 ? 1 : 2);
  int found = 0;
  foreach (dut_records[r]) begin
    int unsigned wrong;
    if (burst_of_record(dut_records[r]) != b) continue;
    found++;
    if (dut_records[r].status() != RecordOk) begin
      tb_error($sformatf("%s: record is %s, expected OK: %s", name,
                         status_name(dut_records[r].status()), dut_records[r].describe()));
      continue;
    end
    if (dut_records[r].symbols() != length) begin
      tb_error($sformatf("%s: record holds %0d data symbols, %0d sent: %s", name,
                         dut_records[r].symbols(), length, dut_records[r].describe()));
      continue;
    end
    wrong = payload_errors(dut_records[r], b, 0, length);
    if (wrong != 0)
      tb_error($sformatf("%s: %0d of %0d payload bits wrong: %s", name, wrong,
                         cbd_chan_burst_nbits(chan, b), dut_records[r].describe()));
  end
  if (found != 1)
    tb_error($sformatf("%s has %0d records with a UW lock at its UW, expected one OK record", name,
                       found));
endfunction

// Detection and record counts at the end of a line case. With expected_ok below zero, CNT_REC_OK
// must equal the OK records seen.
task automatic check_line_counts(int unsigned expected, int expected_ok);
  logic [31:0] detections;
  logic [31:0] drops;
  logic [31:0] ok_records;
  logic [31:0] expired;
  reg_read(RegCntDetect, detections);
  reg_read(RegCntDrop, drops);
  reg_read(RegCntRecOk, ok_records);
  reg_read(RegCntExpired, expired);
  tb_info($sformatf(
          "CNT_DETECT %0d, CNT_DROP %0d, CNT_REC_OK %0d, CNT_EXPIRED %0d, %0d records (%0d OK, %0d LOST, %0d NO_UW), %0d model allocations",
          detections, drops, ok_records, expired, dut_records.size(), count_status(RecordOk),
          count_status(RecordLost), count_status(RecordNoUw), cbd_model_token_count()));
  if (detections != expected)
    tb_error($sformatf("CNT_DETECT is %0d, expected %0d", detections, expected));
  if (drops != 0) tb_error($sformatf("CNT_DROP is %0d, expected 0", drops));
  if (expected_ok < 0) expected_ok = count_status(RecordOk);
  if (ok_records != expected_ok)
    tb_error($sformatf("CNT_REC_OK is %0d, expected %0d", ok_records, expected_ok));
  if (dut_records.size() != expected)
    tb_error($sformatf("%0d records, expected %0d", dut_records.size(), expected));
  if (records_matched != dut_records.size())
    tb_error($sformatf("%0d of %0d records matched with the model", records_matched,
                       dut_records.size()));
endtask

// A lone OQPSK burst whose lower line lies beside the edge of its own data spectrum
task automatic test_lone_line(string seed_name);
  localparam real FrequencyHz = -530.9;
  localparam real FirstSymbol = 1095.1;
  localparam int Payload = 256;
  localparam real EbN0 = 15.0;
  int burst[$];
  real frequency[$] = '{FrequencyHz};

  // 40 LSB rms per component is a complex rms of 40 sqrt(2)
  set_spacing(ScannerSpacing);
  begin_test(seed_name, 40.0 * $sqrt(2.0), 30_000 * longint'(ScannerSpacing) + 4_000_000);
  truth_check_on = 1'b1;
  reg_write(RegScanCfg, LineScanCfg);
  set_segment(0, -LineBandEdgeHz, LineBandEdgeHz, 2, 4800, Payload);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  burst.push_back(add_line_burst(2, FrequencyHz, FirstSymbol, Payload, EbN0));
  run_line_to_idle();
  check_first_symbol(burst[0], FirstSymbol);
  report_line_records(burst, frequency);

  // One detection and one OK record, with the payload sent
  foreach (dut_records[r])
    if (line_nearest_burst(dut_records[r], frequency) < 0)
      tb_error($sformatf("record %0d is %.0f Hz from the carrier: %s", r,
                         hz_of_word(dut_records[r].frequency()) - FrequencyHz,
                         dut_records[r].describe()));
  check_line_payload(burst[0], "the burst");
  check_line_counts(1, 1);
endtask

// A BPSK burst B on the upper line of an earlier BPSK burst A, whose lower line lies beside the
// edge of A's data spectrum
task automatic test_busy_line(string seed_name);
  localparam real SplitHz = 1074.7;
  int payload[2] = '{16, 64};
  real ebn0[2] = '{12.0, 22.0};
  real frequency[$] = '{-144.5, 2293.9};
  real first_symbol[2] = '{1126.4, 2448.0};
  string name[2] = '{"burst A", "burst B"};
  int burst[$];
  int record_count[2] = '{0, 0};

  set_spacing(ScannerSpacing);
  begin_test(seed_name, 40.0 * $sqrt(2.0), 30_000 * longint'(ScannerSpacing) + 4_000_000);
  truth_check_on = 1'b1;
  reg_write(RegScanCfg, LineScanCfg);
  set_segment(0, -LineBandEdgeHz, SplitHz, 0, 4800, payload[0]);
  set_segment(1, SplitHz, LineBandEdgeHz, 0, 4800, payload[1]);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  for (int k = 0; k < 2; k++)
    burst.push_back(add_line_burst(0, frequency[k], first_symbol[k], payload[k], ebn0[k]));
  run_line_to_idle();
  for (int k = 0; k < 2; k++) check_first_symbol(burst[k], first_symbol[k]);
  report_line_records(burst, frequency);

  // One record per burst by the nearest frequency, in the burst's own segment, and no other
  foreach (dut_records[r]) begin
    int k = line_nearest_burst(dut_records[r], frequency);
    if (k < 0) begin
      tb_error($sformatf("record %0d is %.0f Hz from burst A and %.0f Hz from burst B: %s", r,
                         hz_of_word(dut_records[r].frequency()) - frequency[0],
                         hz_of_word(dut_records[r].frequency()) - frequency[1],
                         dut_records[r].describe()));
      continue;
    end
    record_count[k]++;
    if (dut_records[r].segment() != k)
      tb_error($sformatf("record %0d of %s is in segment %0d: %s", r, name[k],
                         dut_records[r].segment(), dut_records[r].describe()));
  end
  for (int k = 0; k < 2; k++)
    if (record_count[k] != 1)
      tb_error($sformatf("%s at %.1f Hz has %0d records", name[k], frequency[k],
                         record_count[k]));

  // B's carrier lies in A's band during A's UW and data, so A's record may hold any status
  check_line_payload(burst[1], name[1]);
  check_line_counts(2, -1);
endtask
