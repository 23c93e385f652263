// A UW register that matches nothing sent ends every burst as NO_UW
task automatic test_no_uw(string seed_name);
  localparam logic [31:0] ForeignUw = 32'h6D2B_3C59;  // correlates at most 10 of 32 with the preamble
  real frequency[2];
  int burst[2];

  begin_test(seed_name, 100.0, 16_000 * ScannerSpacing * 2 + 8_000_000);
  reg_write(RegUw, ForeignUw);
  set_segment(0, -14000.0, -2000.0, 0, 4800, 200);
  set_segment(1, 2000.0, 14000.0, 1, 4800, 200);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  frequency[0] = random_real(-7000.0, -5000.0);
  frequency[1] = random_real(5000.0, 7000.0);
  for (int k = 0; k < 2; k++) begin
    burst[k] = add_burst(
        k,
        4800,
        3000 + 200 * k,
        frequency[k],
        200,
        25.0,
        random_real(
            0.0, 16.0
        ),
        0.0,
        0.0,
        random_real(
            0.0, 360.0)
    );
  end
  wait_samples(latest_burst_end() + 2000);
  quiesce();

  for (int k = 0; k < 2; k++) begin
    cbd_record r = record_near(frequency[k]);
    if (r == null) tb_error($sformatf("no record for burst %0d", burst[k]));
    else if (r.status() != RecordNoUw || r.symbols() != 0 || r.words.size() != HeaderWords ||
             r.timestamp_fine() != 0)
      tb_error($sformatf(
               "burst %0d: expected NO_UW with 8 words, got %0d words: %s",
               burst[k],
               r.words.size(),
               r.describe()
               ));
  end
  if (count_status(RecordOk) != 0 || count_status(RecordLost) != 0)
    tb_error("a record locked to a UW that was never sent");
endtask
