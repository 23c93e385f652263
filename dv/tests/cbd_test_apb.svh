reg_info_t registers[$];

function automatic int register_index(logic [11:0] addr);
  foreach (registers[r]) if (registers[r].addr == {addr[11:2], 2'b00}) return r;
  return -1;
endfunction

// A value that the register accepts
function automatic logic [31:0] valid_value(logic [11:0] addr);
  logic [31:0] value = test_random.word();
  if (addr == RegPilot) begin
    while (!pilot_valid(value[15:0])) value = test_random.word();
  end else if (addr >= RegSegLow && addr < RegSegCommit) begin
    if (addr[3:2] == 2'd2) begin
      value[27:16] = 12'(test_random.range(2048, 1));
      value[2:1]   = 2'(test_random.range(2));
    end else begin
      value[31:16] = {16{value[15]}};
    end
  end
  return value;
endfunction

// What a register reads back after an accepted write
function automatic logic [31:0] read_back(logic [11:0] addr, logic [31:0] value);
  logic [31:0] stored = value & registers[register_index(addr)].mask;
  if (addr >= RegSegLow && addr < RegSegCommit) begin
    if (addr[3:2] == 2'd2 && !BuildQpsk) stored[2:1] = 2'd0;
    if (addr[3:2] != 2'd2) stored[31:16] = {16{stored[15]}};
  end
  return stored;
endfunction

task automatic expect_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit refused,
                            string what);
  bit err;
  apb_write(addr, data, strb, err);
  if (err != refused)
    tb_error(
        $sformatf(
        "%s: write of %08h to %03h with strobes %h gave pslverr %b", what, data, addr, strb, err));
endtask

task automatic expect_read(logic [11:0] addr, bit refused, string what, output logic [31:0] data);
  bit err;
  apb_read(addr, data, err);
  if (err != refused) tb_error($sformatf("%s: read of %03h gave pslverr %b", what, addr, err));
endtask

// Every register, its reset value and every PSLVERR case
task automatic test_apb(string seed_name);
  logic [31:0] expected[logic [11:0]];
  logic [31:0] value;
  logic [3:0] bad_strobes[6] = '{4'h0, 4'h1, 4'h7, 4'h8, 4'hE, 4'h5};
  logic [15:0] pilot_cases[7] = '{
      16'h396C,
      16'hA399,
      16'h7863,
      16'hD664,
      16'h8CB4,
      16'hB6D1,
      16'hFFFF
  };
  logic [31:0] seg_cfg_cases[7] = '{
      32'h0000_0001,
      32'h0801_0001,
      32'h0FFF_0003,
      32'h0800_0007,
      32'h0001_0006,
      32'h0800_000B,
      32'h0001_0000
  };
  logic [31:0] seg_edge_cases[6] = '{
      32'h0001_8000,
      32'hFFFF_7FFF,
      32'h8000_0000,
      32'hFFFF_8000,
      32'h0000_7FFF,
      32'h0000_0000
  };

  begin_test(seed_name, 100.0, 10_000_000);
  expect_records = 1'b0;
  compare_timed_reads = 1'b1;
  register_table(BuildQpsk, BuildEsn0, registers);

  // RESET VALUES
  foreach (registers[r]) begin
    if (registers[r].access == AccessWo) continue;
    expect_read(registers[r].addr, 1'b0, {registers[r].name, " after reset"}, value);
    if (value !== registers[r].reset) begin
      tb_error($sformatf(
               "%s after reset is %08h, expected %08h", registers[r].name, value, registers[r].reset
               ));
    end
    if (registers[r].access inside {AccessRw, AccessW1c})
      expected[registers[r].addr] = registers[r].reset;
  end

  // UNMAPPED ADDRESSES
  for (int addr = 0; addr < 4096; addr += 4) begin
    if (register_index(12'(addr)) >= 0) continue;
    expect_read(12'(addr), 1'b1, "unmapped address", value);
    expect_write(12'(addr), test_random.word(), 4'hF, 1'b1, "unmapped address");
  end

  // ACCESS DIRECTION
  foreach (registers[r]) begin
    if (registers[r].access == AccessRo)
      expect_write(registers[r].addr, test_random.word(), 4'hF, 1'b1, {
                   "read-only ", registers[r].name});
    if (registers[r].access == AccessWo)
      expect_read(registers[r].addr, 1'b1, {"write-only ", registers[r].name}, value);
  end

  // STROBES
  foreach (registers[r]) begin
    if (registers[r].access == AccessRo) continue;
    foreach (bad_strobes[s]) begin
      expect_write(registers[r].addr, valid_value(registers[r].addr), bad_strobes[s], 1'b1, {
                   "partial strobes on ", registers[r].name});
    end
  end

  // ACCEPTED WRITES, low address bits ignored
  foreach (registers[r]) begin
    if (registers[r].access != AccessRw) continue;
    repeat (4) begin
      logic [31:0] data = valid_value(registers[r].addr);
      expect_write(registers[r].addr | 12'(test_random.range(3)), data, 4'hF, 1'b0,
                   registers[r].name);
      expected[registers[r].addr] = read_back(registers[r].addr, data);
      expect_read(registers[r].addr | 12'(test_random.range(3)), 1'b0, registers[r].name, value);
      if (value !== expected[registers[r].addr])
        tb_error($sformatf(
                 "%s read %08h after writing %08h, expected %08h",
                 registers[r].name,
                 value,
                 data,
                 expected[registers[r].addr]
                 ));

      // The value read is accepted when written back
      expect_write(registers[r].addr, value, 4'hF, 1'b0, {registers[r].name, " written back"});
      expect_read(registers[r].addr, 1'b0, registers[r].name, data);
      if (data !== value)
        tb_error($sformatf("%s read %08h after writing back %08h", registers[r].name, data, value));
    end
  end

  // PILOT BALANCE RULE
  foreach (pilot_cases[p]) begin
    logic [31:0] data = {16'(test_random.word()), pilot_cases[p]};
    expect_write(RegPilot, data, 4'hF, !pilot_valid(pilot_cases[p]), "pilot pattern");
    if (pilot_valid(pilot_cases[p])) expected[RegPilot] = read_back(RegPilot, data);
  end
  repeat (300) begin
    logic [31:0] data = test_random.word();
    expect_write(RegPilot, data, 4'hF, !pilot_valid(data[15:0]), "random pilot pattern");
    if (pilot_valid(data[15:0])) expected[RegPilot] = read_back(RegPilot, data);
  end

  // SEGMENT RULES
  for (int n = 0; n < 4; n++) begin
    foreach (seg_cfg_cases[c]) begin
      logic [11:0] addr = RegSegCfg + 12'(16 * n);
      expect_write(addr, seg_cfg_cases[c], 4'hF, !seg_cfg_valid(seg_cfg_cases[c]),
                   "segment configuration");
      if (seg_cfg_valid(seg_cfg_cases[c])) expected[addr] = read_back(addr, seg_cfg_cases[c]);
    end
    for (int mode = 0; mode < 4; mode++) begin
      logic [11:0] addr = RegSegCfg + 12'(16 * n);
      logic [31:0] data = {
        4'h0,
        12'(test_random.range(2048, 1)),
        12'h0,
        1'(test_random.word()),
        2'(mode),
        1'(test_random.word())
      };
      expect_write(addr, data, 4'hF, mode == 3, "segment mode");
      if (mode != 3) expected[addr] = read_back(addr, data);
    end
    foreach (seg_edge_cases[c]) begin
      for (int edge_word = 0; edge_word < 2; edge_word++) begin
        logic [11:0] addr = RegSegLow + 12'(16 * n + 4 * edge_word);
        expect_write(addr, seg_edge_cases[c], 4'hF, !seg_edge_valid(seg_edge_cases[c]),
                     "segment edge");
        if (seg_edge_valid(seg_edge_cases[c])) expected[addr] = read_back(addr, seg_edge_cases[c]);
      end
    end
  end

  // W1C, COMMIT AND CLEAR
  expect_write(RegIrqStatus, 32'hF, 4'hF, 1'b0, "IRQ_STATUS");
  expect_write(RegSegCommit, 32'h0, 4'hF, 1'b0, "SEG_COMMIT without bit 0");
  expect_write(RegSegCommit, 32'h1, 4'hF, 1'b0, "SEG_COMMIT");
  expect_write(RegCntClear, 32'h0, 4'hF, 1'b0, "CNT_CLEAR without bit 0");

  // Nothing refused changed a register
  foreach (expected[addr]) begin
    expect_read(addr, 1'b0, "final value", value);
    if (value !== expected[addr])
      tb_error(
          $sformatf(
          "%03h reads %08h, expected %08h after the refused writes", addr, value, expected[addr]));
  end

  // COUNTERS: frames of noise, then a clear
  foreach (registers[r]) begin
    if (registers[r].access == AccessRw) reg_write(registers[r].addr, registers[r].reset);
  end
  compare_timed_reads = 1'b0;
  set_ctrl(1'b1, 1'b1);
  wait_samples(4000);
  quiesce();
  reg_read(RegCntFrames, value);
  if (value == 0) tb_error("no frame counted after 4,000 samples with the scanner on");
  reg_write(RegCntClear, 32'h0);
  reg_read(RegCntFrames, value);
  if (value == 0) tb_error("CNT_CLEAR without bit 0 cleared CNT_FRAMES");
  reg_write(RegCntClear, 32'h1);
  for (int n = 0; n < Counters; n++) begin
    read_check(RegCntPeaks + 12'(4 * n), 32'h0, {counter_name(n), " after CNT_CLEAR"});
  end
endtask
