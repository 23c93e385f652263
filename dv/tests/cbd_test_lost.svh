// Carriers that stop mid-payload end as LOST after the next pilot block
task automatic test_lost(string seed_name);
  real frequency[2];
  int burst[2];
  int unsigned stop_data[2] = '{300, 100};
  int unsigned expected_symbols[2] = '{512, 256};
  int unsigned mode[2] = '{0, 1};

  begin_test(seed_name, 100.0, 25_000 * ScannerSpacing * 2 + 8_000_000);
  set_segment(0, -14000.0, -2000.0, 0, 4800, 1024);
  set_segment(1, 2000.0, 14000.0, 1, 2400, 600);
  commit_segments();
  set_ctrl(1'b1, 1'b1);

  frequency[0] = random_real(-9000.0, -7000.0);
  frequency[1] = random_real(6000.0, 8000.0);
  burst[0] = add_burst(
      0,
      4800,
      3000,
      frequency[0],
      1024,
      25.0,
      random_real(
          0.0, 16.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0
      ),
      0,
      0,
      192 + 300 + 16
  );
  burst[1] = add_burst(
      1,
      2400,
      3500,
      frequency[1],
      600,
      25.0,
      random_real(
          0.0, 32.0
      ),
      0.0,
      0.0,
      random_real(
          0.0, 360.0
      ),
      0,
      0,
      192 + 100
  );
  wait_samples(3500 + (192 + 256 + 16) * 32 + 3000);
  quiesce();

  // The symbols before the stop, less the pulse tail, are the transmitted ones
  for (int k = 0; k < 2; k++) begin
    cbd_record r = record_near(frequency[k]);
    if (r == null) begin
      tb_error($sformatf("no record for burst %0d", burst[k]));
    end else if (r.status() != RecordLost || r.symbols() != expected_symbols[k] || r.mode() != mode[k]) begin
      tb_error($sformatf(
               "burst %0d stopped at data symbol %0d: expected LOST with %0d symbols, got %s",
               burst[k],
               stop_data[k],
               expected_symbols[k],
               r.describe()
               ));
    end else if (payload_errors(r, burst[k], 0, stop_data[k] - 4) != 0) begin
      tb_error($sformatf(
               "burst %0d: %0d bit errors before the stop",
               burst[k],
               payload_errors(
                   r, burst[k], 0, stop_data[k] - 4
               )
               ));
    end
  end
endtask
