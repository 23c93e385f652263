// One run of the writes test: three bursts, with or without register writes while they are in flight.
// Returns the first record of every context that was busy during the writes.
task automatic writes_phase(string seed_name, bit with_writes, output cbd_record inflight[$],
                            output logic [31:0] busy_mask);
  int unsigned modes[3] = '{0, 1, 2};
  real frequency[3] = '{-10000.0, 500.0, 10000.0};
  int unsigned first_record;
  logic [31:0] busy_after;
  logic [31:0] value;

  begin_test(seed_name, 100.0, 15_000 * ScannerSpacing * 2 + 8_000_000);
  three_mode_segments(4800, 300);
  for (int m = 0; m < 3; m++) begin
    void'(add_burst(
        modes[m],
        4800,
        3000 + 200 * m,
        frequency[m] + random_real(
            -300.0, 300.0
        ),
        300,
        15.0,
        random_real(
            0.0, 16.0
        ),
        random_real(
            -20.0, 20.0
        ),
        random_real(
            -50.0, 50.0
        ),
        random_real(
            0.0, 360.0)
    ));
  end

  // Writes start once the three bursts own contexts
  wait_samples(5800);
  reg_read(RegBusy, busy_mask);
  first_record = dut_records.size();
  if (with_writes) begin
    reg_write(RegUw, 32'h6D2B_3C59);
    reg_write(RegPilot, 32'h0000_A399);
    reg_write(RegSyncThr, 32'h00FF_FFFF);
    reg_write(RegUwLimit, 32'd40);
    reg_write(RegCarAcq4800, 32'h0001_0001);
    reg_write(RegCarTrk4800, 32'h0001_0001);
    reg_write(RegTim4800, 32'h0001_0001);
    reg_write(RegCarAcq2400, 32'h0001_0001);
    reg_write(RegCarTrk2400, 32'h0001_0001);
    reg_write(RegTim2400, 32'h0001_0001);
    for (int n = 0; n < 4; n++) begin
      reg_write(RegSegLow + 12'(16 * n), 32'hFFFF_8000);
      reg_write(RegSegHigh + 12'(16 * n), 32'h0000_7FFF);
      reg_write(RegSegCfg + 12'(16 * n), 32'h0010_0009);
    end
    wait_samples(sample_count + 1000);
    reg_write(RegSyncThr, 32'h0001_0101);
    reg_write(RegUw, 32'h0000_0000);
    reg_read(RegBusy, busy_after);
    if (busy_after != busy_mask || dut_records.size() != first_record)
      tb_error($sformatf("BUSY changed from %08h to %08h during the writes", busy_mask, busy_after
               ));
  end
  if ($countones(busy_mask) < 3)
    tb_error($sformatf("only BUSY %08h when the writes began", busy_mask));

  wait_samples(latest_burst_end() + 2000);
  quiesce();

  // The shadow segment words never reached the active table
  if (with_writes) begin
    reg_read(RegSegCfg, value);
    if (value !== 32'h0010_0009) tb_error($sformatf("SEG_CFG[0] shadow reads %08h", value));
  end

  inflight.delete();
  for (int r = first_record; r < dut_records.size(); r++) begin
    int unsigned ctx = dut_records[r].ctx();
    if (busy_mask[ctx]) begin
      inflight.push_back(dut_records[r]);
      busy_mask[ctx] = 1'b0;
    end
  end
  busy_mask = '0;
  foreach (inflight[r]) busy_mask[inflight[r].ctx()] = 1'b1;
endtask

// Register writes while bursts are in flight leave their records as they were without the writes
task automatic test_writes(string seed_name);
  cbd_record plain[$];
  cbd_record written[$];
  logic [31:0] plain_mask;
  logic [31:0] written_mask;

  writes_phase(seed_name, 1'b0, plain, plain_mask);
  writes_phase(seed_name, 1'b1, written, written_mask);

  if (plain_mask != written_mask || plain.size() != written.size())
    tb_error($sformatf(
             "in-flight contexts %08h without writes, %08h with them", plain_mask, written_mask));
  foreach (written[w]) begin
    bit found = 1'b0;
    foreach (plain[p]) begin
      if (plain[p].ctx() == written[w].ctx()) begin
        found = 1'b1;
        if (plain[p].words.size() != written[w].words.size()) begin
          tb_error($sformatf(
                   "context %0d: %0d words with writes, %0d without",
                   written[w].ctx(),
                   written[w].words.size(),
                   plain[p].words.size()
                   ));
        end else begin
          foreach (written[w].words[k]) begin
            if (k != 7 && written[w].words[k] !== plain[p].words[k]) begin
              tb_error($sformatf(
                       "context %0d: word %0d is %08h with writes, %08h without\n  with    %s\n  without %s",
                       written[w].ctx(),
                       k,
                       written[w].words[k],
                       plain[p].words[k],
                       written[w].describe(),
                       plain[p].describe()
                       ));
              break;
            end
          end
        end
      end
    end
    if (!found)
      tb_error($sformatf("context %0d has no record in the run without writes", written[w].ctx()));
  end
  tb_info($sformatf("%0d in-flight records compared with the run without writes", written.size()));
endtask
