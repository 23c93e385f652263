// Bursts the slip watch must end as LOST, and bursts that must pass it as OK

// The record with UW lock nearest to hz among list[first:$], or null
function automatic cbd_record slip_locked_record(cbd_record list[$], int first, real hz);
  cbd_record best = null;
  real best_distance = 300.0;
  for (int r = first; r < list.size(); r++) begin
    real distance = hz_of_word(list[r].frequency()) - hz;
    if (distance < 0) distance = -distance;
    if (list[r].status() != RecordNoUw && distance <= best_distance) begin
      best = list[r];
      best_distance = distance;
    end
  end
  return best;
endfunction

// The model must end a sliding burst as LOST before its last data symbol and keep any other as
// OK with the whole payload. The block must send the same record.
function automatic void slip_check(string name, int first_dut, int first_model, real hz,
                                   int unsigned payload, bit slides);
  cbd_record model = slip_locked_record(model_sent, first_model, hz);
  cbd_record dut = slip_locked_record(dut_records, first_dut, hz);

  if (model == null) begin
    tb_error($sformatf("%s: no model record with UW lock", name));
    return;
  end
  tb_info($sformatf("%s: model %s", name, model.describe()));
  if (slides && (model.status() != RecordLost || model.symbols() >= payload))
    tb_error($sformatf(
             "%s: the model no longer ends it by the slip watch: %s", name, model.describe()));
  if (!slides && (model.status() != RecordOk || model.symbols() != payload))
    tb_error($sformatf(
             "%s: the model no longer ends it as OK with %0d symbols: %s",
             name,
             payload,
             model.describe()
             ));

  if (dut == null) begin
    tb_error($sformatf("%s: no record with UW lock", name));
  end else if (dut.status() != model.status() || dut.symbols() != model.symbols()) begin
    tb_error($sformatf(
             "%s: %s with %0d data symbols, the model %s with %0d",
             name,
             status_name(
                 dut.status()
             ),
             dut.symbols(),
             status_name(
                 model.status()
             ),
             model.symbols()
             ));
  end
endfunction

// A burst of the curve runs, rebuilt from its name as the curve driver draws it: one segment over
// the whole band, noise sigma 256 and the same channel seed, so that sample for sample the block
// sees what the model decode run sees.
task automatic slip_curve_burst(string run, int mode, int rate, real ebn0, int payload, int index,
                                bit slides);
  localparam real CurveSigma = 256.0;
  localparam longint CurveStart = 4096;
  string mode_name[3] = '{"bpsk", "qpsk", "oqpsk"};
  string name = $sformatf("%s-%s-%0d-eb%.2f-burst%0d", run, mode_name[mode], rate, ebn0, index);
  real samples_per_symbol = real'(SampleRate) / real'(rate);
  cbd_random draw = new(name);
  real frequency;
  real phase;
  real timing;
  longint start;
  real ramp;
  int first_dut;
  int first_model;

  // Draw order of the curve driver
  draw.state ^= 64'h5_DEEC_E66D;
  frequency = draw.uniform(-14000.0, 14000.0);
  phase = draw.uniform(0.0, 360.0);
  timing = draw.uniform(0.0, samples_per_symbol);
  start = CurveStart + longint'($rtoi(draw.uniform(0.0, 128.0)));
  ramp = draw.uniform(0.0, 1.0) < 0.5 ? -100.0 : 100.0;

  begin_test(name, CurveSigma, 30_000 * ScannerSpacing * 2 + 8_000_000);
  first_dut = dut_records.size();
  first_model = model_sent.size();
  // OK records at these Eb/N0 can hold bit errors, so only the model decides
  truth_check_on = 1'b0;
  reg_write(RegSegLow, 32'hFFFF_8000);
  reg_write(RegSegHigh, 32'h0000_7FFF);
  reg_write(RegSegCfg, {4'h0, 12'(payload), 12'h0, rate == 4800, 2'(mode), 1'b1});
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  void'(add_burst(mode, rate, start, frequency, payload, ebn0, timing, 0.0, ramp, phase));
  wait_samples(latest_burst_end() + 3000);
  quiesce();

  slip_check(name, first_dut, first_model, frequency, payload, slides);
endtask

task automatic test_slip(string seed_name);
  localparam int Clean = 4;
  localparam int CleanPayload = 64;
  int mode[Clean] = '{2, 2, 1, 1};
  int rate[Clean] = '{4800, 2400, 4800, 2400};
  real low[Clean] = '{-14000.0, -6500.0, 500.0, 7000.0};
  real frequency[Clean];
  int first_dut;
  int first_model;

  // CLEAN SHORT BURSTS
  begin_test(seed_name, 100.0, 20_000 * ScannerSpacing * 2 + 8_000_000);
  first_dut = dut_records.size();
  first_model = model_sent.size();
  truth_check_on = 1'b1;
  for (int n = 0; n < Clean; n++) begin
    set_segment(n, low[n], low[n] + 6000.0, mode[n], rate[n], CleanPayload);
  end
  commit_segments();
  set_ctrl(1'b1, 1'b1);
  for (int n = 0; n < Clean; n++) begin
    longint start;
    real timing;
    real phase;
    frequency[n] = random_real(low[n] + 1500.0, low[n] + 4500.0);
    start = 3000 + longint'(test_random.range(500));
    timing = random_real(0.0, real'(SampleRate) / real'(rate[n]));
    phase = random_real(0.0, 360.0);
    void'(add_burst(
        mode[n], rate[n], start, frequency[n], CleanPayload, 25.0, timing, 0.0, 0.0, phase
    ));
  end
  wait_samples(latest_burst_end() + 3000);
  quiesce();
  for (int n = 0; n < Clean; n++) begin
    slip_check($sformatf("%s %0d baud", mode[n] == 2 ? "OQPSK" : "QPSK", rate[n]), first_dut,
               first_model, frequency[n], CleanPayload, 1'b0);
  end

  // The curve bursts below were picked again after the timing acquisition changed and the bound
  // became 98,304, because the earlier ones no longer came near it. The checks are unchanged.

  // NEAR THE BOUND
  // The timing of this BPSK burst comes within 5.2% of the slip bound, and it must still end as
  // OK (model-decode measures its largest deviation).
  slip_curve_burst("short256", 0, 4800, 4.0, 256, 6059, 1'b0);

  // SLIDING BURSTS
  slip_curve_burst("short256", 2, 4800, 5.0, 256, 63, 1'b1);
  slip_curve_burst("short256", 2, 2400, 5.0, 256, 295, 1'b1);
  // Its deviation passes the bound by only 4 tau units on data symbol 191, so a bound set
  // slightly too high ends it later or not at all.
  slip_curve_burst("short256", 2, 4800, 4.0, 256, 11519, 1'b1);
endtask
