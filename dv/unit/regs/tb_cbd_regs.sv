// Self-checking testbench of the APB4 register file, counters, interrupt and frame snapshot.

module tb_cbd_regs;

  timeunit 1ns; timeprecision 1ps;
  localparam int unsigned MaxErrors = 20;  // ahead of the simulator's own limit of 200

  localparam realtime ClockPeriod = 15.625ns;
  localparam longint unsigned WatchdogCycles = 1_000_000;
  localparam cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg;
  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned ExpiredW = $clog2(Cfg.num_contexts + Cfg.num_untracked + 1);
  localparam int unsigned NumCounters = 15;

  // REGISTER TABLE

  typedef enum int {
    AccessRo,
    AccessRw,
    AccessW1c,
    AccessWo
  } access_e;

  typedef struct {
    int              addr;
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;   // bits that read back what was written
  } reg_s;

  reg_s regs[$];

  localparam logic [31:0] BuildValue = {
    16'(Cfg.ring_depth / 256), 8'(Cfg.num_contexts), 6'd0, Cfg.enable_esn0, Cfg.enable_qpsk
  };

  function automatic void add_reg(int addr, string name, access_e access, logic [31:0] reset,
                                  logic [31:0] mask);
    regs.push_back('{addr: addr, name: name, access : access, reset: reset, mask: mask});
  endfunction

  function automatic void build_table();
    string counters[NumCounters] = '{
        "CNT_PEAKS",
        "CNT_DETECT",
        "CNT_MERGE",
        "CNT_OOB",
        "CNT_DROP",
        "CNT_REC_OK",
        "CNT_REC_LOST",
        "CNT_REC_NOUW",
        "CNT_REC_OVR",
        "CNT_SLIP",
        "CNT_IGNORED",
        "CNT_EXPIRED",
        "CNT_TONE_FULL",
        "CNT_SCAN_LATE",
        "CNT_FRAMES"
    };
    add_reg('h000, "ID", AccessRo, 32'hCBD0_0100, '0);
    add_reg('h004, "BUILD", AccessRo, BuildValue, '0);
    add_reg('h008, "CTRL", AccessRw, 0, 32'h3);
    add_reg('h00C, "STATUS", AccessRo, 1, '0);
    add_reg('h010, "IRQ_STATUS", AccessW1c, 0, '0);
    add_reg('h014, "IRQ_MASK", AccessRw, 0, 32'hF);
    add_reg('h018, "BUSY", AccessRo, 0, '0);
    add_reg('h01C, "LIVE", AccessRo, 0, '0);
    add_reg('h020, "SCAN_CFG", AccessRw, 32'h1004_3050, 32'hFF0F_FFFF);
    add_reg('h024, "SCAN_FREEZE", AccessRw, 48, 32'hFF);
    add_reg('h028, "MERGE", AccessRw, 384, 32'h3FF);
    add_reg('h02C, "GUARD", AccessRw, 256, 32'h1FFF);
    add_reg('h030, "UW", AccessRw, 32'h1ACF_FC1D, 32'hFFFF_FFFF);
    add_reg('h034, "PILOT", AccessRw, 32'h396C, 32'hFFFF);
    add_reg('h038, "SYNC_THR", AccessRw, 32'h0018_3050, 32'hFF_FFFF);
    add_reg('h03C, "UW_LIMIT", AccessRw, 288, 32'hFFF);
    add_reg('h040, "CAR_ACQ_4800", AccessRw, 32'h0201_0322, 32'hFFFF_FFFF);
    add_reg('h044, "CAR_TRK_4800", AccessRw, 32'h003B_0112, 32'hFFFF_FFFF);
    add_reg('h048, "TIM_4800", AccessRw, 32'h03DA_0302, 32'hFFFF_FFFF);
    add_reg('h04C, "CAR_ACQ_2400", AccessRw, 32'h0201_0322, 32'hFFFF_FFFF);
    add_reg('h050, "CAR_TRK_2400", AccessRw, 32'h00E7_021E, 32'hFFFF_FFFF);
    add_reg('h054, "TIM_2400", AccessRw, 32'h03DA_0302, 32'hFFFF_FFFF);
    for (int n = 0; n < 4; n++) begin
      add_reg('h080 + 16 * n, $sformatf("SEG_LOW[%0d]", n), AccessRw, 0, 32'hFFFF_FFFF);
      add_reg('h084 + 16 * n, $sformatf("SEG_HIGH[%0d]", n), AccessRw, 0, 32'hFFFF_FFFF);
      add_reg('h088 + 16 * n, $sformatf("SEG_CFG[%0d]", n), AccessRw, 32'h0800_0000, 32'h0FFF_000F);
    end
    add_reg('h0C0, "SEG_COMMIT", AccessWo, 0, '0);
    add_reg('h0FC, "CNT_CLEAR", AccessWo, 0, '0);
    for (int c = 0; c < NumCounters; c++) add_reg('h100 + 4 * c, counters[c], AccessRo, 0, '0);
    add_reg('h13C, "WORST_CATCHUP", AccessRo, 0, '0);
  endfunction

  function automatic int find_reg(string name);
    foreach (regs[i]) if (regs[i].name == name) return i;
    $fatal(1, "no register %s in the table", name);
    return -1;
  endfunction

  function automatic int addr_of(string name);
    return regs[find_reg(name)].addr;
  endfunction

  // DUT

  logic clk = 1'b0;
  logic rst_n;  // X until the first reset, which then resets every bank
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic pipeline_idle;
  logic record_pending;
  logic scan_learning;
  logic [NumContexts-1:0] busy;
  logic [NumContexts-1:0] live;
  cbd_pkg::front_events_t front_events;
  logic [ExpiredW-1:0] expired_count;
  cbd_pkg::back_events_t back_events;
  logic [31:0] catchup;
  logic frame_tick;
  logic tick_due;
  logic last_word;
  logic scan_enable;
  cbd_pkg::scan_cfg_t scan_cfg;
  logic alloc_enable;
  logic [9:0] merge_radius;
  logic [12:0] guard;
  cbd_pkg::segment_t [3:0] segments;
  cbd_pkg::burst_cfg_t [1:0] burst_cfg;

  cbd_regs u_dut (
      .clk_i           (clk),
      .test_en_i       (GatesOpen),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .pipeline_idle_i (pipeline_idle),
      .record_pending_i(record_pending),
      .scan_learning_i (scan_learning),
      .busy_i          (busy),
      .live_i          (live),
      .front_events_i  (front_events),
      .expired_count_i (expired_count),
      .back_events_i   (back_events),
      .catchup_i       (catchup),
      .last_word_i     (last_word),
      .frame_tick_i    (frame_tick),
      .tick_due_i      (tick_due),
      .scan_enable_o   (scan_enable),
      .scan_cfg_o      (scan_cfg),
      .alloc_enable_o  (alloc_enable),
      .merge_radius_o  (merge_radius),
      .guard_o         (guard),
      .segments_o      (segments),
      .burst_cfg_o     (burst_cfg)
  );

  always #(ClockPeriod / 2) clk = ~clk;

  // The open run passes every edge to every bank and adds the bank hold checks
`ifdef CBD_GATES_OPEN
  localparam bit GatesOpen = 1'b1;
`else
  localparam bit GatesOpen = 1'b0;
`endif

  // In the top level a record event comes with its last word offered, and a tick or a late frame
  // (which only a tick raises) with the ring's due flag, so the bench drives the flop terms of
  // the bank gates from the events themselves.
  assign last_word = back_events.record || back_events.slip;
  assign tick_due  = frame_tick || front_events.scan_late;

  int     errors;
  int     checks;
  longint cycle;
  string  test_name;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "%s: watchdog after %0d cycles", test_name, cycle);
  end

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", test_name, message);
    if (errors >= MaxErrors) $fatal(1, "tb_cbd_regs: too many failed checks");
  endfunction

  function automatic void expect_equal(string what, longint value, longint expected);
    checks++;
    if (value != expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, value, expected));
  endfunction

  // APB MASTER

  // Setup phase in the cycle after the call's first edge, access phase in the next. Outputs are
  // sampled in the middle of the access phase.
  task automatic apb(bit write, int addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output logic err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(addr);
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom_range(7));
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    checks++;
    if (pready !== 1'b1) fail($sformatf("pready low in the access phase to 0x%03h", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
  endtask

  task automatic write_reg(int addr, logic [31:0] data, bit expect_error = 1'b0,
                           logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    checks++;
    if (err !== expect_error) begin
      fail($sformatf(
           "write 0x%08h to 0x%03h: pslverr %b, expected %b", data, addr, err, expect_error));
    end
  endtask

  task automatic read_reg(int addr, output logic [31:0] data, input bit expect_error = 1'b0);
    logic err;
    apb(1'b0, addr, '0, '0, data, err);
    checks++;
    if (err !== expect_error) begin
      fail($sformatf("read of 0x%03h: pslverr %b, expected %b", addr, err, expect_error));
    end
    if (err === 1'b1 && data !== '0) fail($sformatf("read of 0x%03h with error gave data", addr));
  endtask

  task automatic check_reg(int addr, logic [31:0] expected, string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    checks++;
    if (data !== expected) begin
      fail($sformatf("%s read 0x%03h = 0x%08h, expected 0x%08h", what, addr, data, expected));
    end
  endtask

  // Waits for the middle of the next access phase
  task automatic wait_access();
    do @(negedge clk); while (!(psel && penable));
  endtask

  // Drives one front event for one cycle
  task automatic pulse_front(string which, int amount = 1);
    @(posedge clk);
    #1;
    case (which)
      "peak": front_events.peak = 1'b1;
      "detection": front_events.detection = 1'b1;
      "merge": front_events.merge = 1'b1;
      "out_of_band": front_events.out_of_band = 1'b1;
      "drop": front_events.drop = 1'b1;
      "ignored": front_events.ignored = 1'b1;
      "expired": begin
        front_events.expired = 1'b1;
        expired_count = ExpiredW'(amount);
      end
      "tone_full": front_events.tone_full = 1'b1;
      "scan_late": front_events.scan_late = 1'b1;
      "frame": front_events.frame = 1'b1;
      default: $fatal(1, "unknown event %s", which);
    endcase
    @(posedge clk);
    #1;
    front_events  = '0;
    expired_count = '0;
  endtask

  task automatic pulse_record(cbd_pkg::status_e status, logic [31:0] catchup_value,
                              bit slip = 1'b0);
    @(posedge clk);
    #1;
    back_events.record = 1'b1;
    back_events.status = status;
    back_events.slip = slip;
    catchup = catchup_value;
    @(posedge clk);
    #1;
    back_events = '0;
    catchup = $urandom;
  endtask

  task automatic pulse_tick();
    @(posedge clk);
    #1;
    frame_tick = 1'b1;
    @(posedge clk);
    #1;
    frame_tick = 1'b0;
  endtask

  task automatic reset_dut(string name);
    test_name = name;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    front_events = '0;
    expired_count = '0;
    back_events = '0;
    catchup = '0;
    frame_tick = 1'b0;
    pipeline_idle = 1'b1;  // the idle controller reports an idle pipeline from reset on
    record_pending = 1'b0;
    scan_learning = 1'b0;
    busy = '0;
    live = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // EXPECTED READ-BACK

  function automatic logic [31:0] readback(reg_s r, logic [31:0] written);
    logic [31:0] value;
    value = written & r.mask;
    if (r.name.substr(0, 7) == "SEG_CFG[" && !Cfg.enable_qpsk) value[2:1] = 2'd0;
    return value;
  endfunction

  function automatic bit is_segment_edge(int addr);
    return addr >= 'h080 && addr < 'h0C0 && (addr % 16 == 0 || addr % 16 == 4);
  endfunction

  // Pilot balance, counted along the bit string from the first bit sent
  function automatic bit pilot_ok(logic [15:0] pattern);
    int ones = 0;
    int run = 1;
    int alternating = 1;
    for (int i = 15; i >= 0; i--) ones += pattern[i];
    if (ones != 8) return 1'b0;
    for (int i = 14; i >= 0; i--) begin
      run = (pattern[i] == pattern[i+1]) ? run + 1 : 1;
      alternating = (pattern[i] != pattern[i+1]) ? alternating + 1 : 1;
      if (run > 3 || alternating > 4) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Sets every counter just below saturation, which no test could reach by events
  logic preset_counters = 1'b0;  // every change presets

  for (genvar c = 0; c < NumCounters; c++) begin : g_preset
    initial begin
      forever begin
        @(preset_counters);
`ifdef CBD_GATES_OPEN
        $assertkill(0, u_dut.g_counter_hold[c].counter_hold_a);
`endif
        force u_dut.g_counter[c].count_q = 32'hFFFF_FFFD;
        #1 release u_dut.g_counter[c].count_q;
`ifdef CBD_GATES_OPEN
        @(posedge clk);
        #1 $asserton(0, u_dut.g_counter_hold[c].counter_hold_a);
`endif
      end
    end
  end

  // C HEADER

  import "DPI-C" function int cbd_header_count();
  import "DPI-C" function string cbd_header_name(int i);
  import "DPI-C" function int cbd_header_addr(int i);
  import "DPI-C" function int unsigned cbd_header_reset(int i);
  import "DPI-C" function int unsigned cbd_header_fields(int i);
  import "DPI-C" function int unsigned cbd_header_build(
    int unsigned qpsk,
    int unsigned esn0,
    int unsigned contexts,
    int unsigned ring
  );

  // TESTS

  // pready is low in reset and a transfer set up in the first cycle after it completes
  task automatic test_reset_access();
    logic [31:0] data;
    test_name = "reset_access";
    rst_n = 1'b0;
    pipeline_idle = 1'b1;
    record_pending = 1'b0;
    scan_learning = 1'b0;
    busy = '0;
    live = '0;
    catchup = '0;
    psel = 1'b0;
    penable = 1'b0;
    front_events = '0;
    back_events = '0;
    expired_count = '0;
    frame_tick = 1'b0;
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      checks++;
      if (pready !== 1'b0 || irq !== 1'b0) fail("pready or irq high in reset");
      // A request during reset is not answered
      psel = 1'b1;
      penable = (i % 2 == 1);
      pwrite = 1'b1;
      paddr = 12'h008;
      pwdata = '1;
      pstrb = 4'hF;
    end
    psel = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    read_reg('h000, data);
    expect_equal("ID in the first cycle", data, 32'hCBD0_0100);
    read_reg('h008, data);
    expect_equal("CTRL after writes in reset", data, 0);
  endtask

  // Every register reads its reset value and every unmapped word fails
  task automatic test_reset_values();
    logic [31:0] data;
    bit mapped[int];
    reset_dut("reset_values");
    foreach (regs[i]) begin
      mapped[regs[i].addr] = 1'b1;
      if (regs[i].access == AccessWo) begin
        read_reg(regs[i].addr, data, 1'b1);
      end else begin
        read_reg(regs[i].addr, data);
        expect_equal(regs[i].name, data, regs[i].reset);
      end
    end
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (!mapped.exists(addr)) begin
        read_reg(addr, data, 1'b1);
        write_reg(addr, $urandom, 1'b1);
      end
    end
    // The two low address bits are ignored
    read_reg('h001, data);
    expect_equal("ID at 0x001", data, 32'hCBD0_0100);
    read_reg('h02E, data);
    expect_equal("GUARD at 0x02E", data, 256);
  endtask

  // Write and read back every RW register, and check that failed writes change nothing
  task automatic test_read_write();
    logic [31:0] shadow[int];
    logic [31:0] data;
    reset_dut("read_write");
    foreach (regs[i]) shadow[regs[i].addr] = regs[i].reset;
    repeat (4) begin
      foreach (regs[i]) begin
        logic [31:0] value;
        if (regs[i].access != AccessRw) continue;
        value = $urandom;
        if (regs[i].name == "PILOT") value = {16'($urandom), 16'h396C ^ 16'($urandom_range(3))};
        if (is_segment_edge(regs[i].addr)) value = 32'(signed'(16'($urandom)));
        if (regs[i].name.substr(0, 7) == "SEG_CFG[") begin
          value = $urandom & 32'hF000_FFF1;
          value[2:1] = 2'($urandom_range(2));
          value[3] = 1'($urandom);
          value[27:16] = 12'($urandom_range(2048, 1));
        end
        if (regs[i].name == "PILOT" && !pilot_ok(value[15:0])) begin
          write_reg(regs[i].addr, value, 1'b1);
        end else begin
          write_reg(regs[i].addr, value);
          shadow[regs[i].addr] = readback(regs[i], value);
        end
        // Wrong strobes and writes to read-only words change nothing
        write_reg(regs[i].addr, ~value, 1'b1, 4'($urandom_range(14)));
      end
      foreach (regs[i]) begin
        if (regs[i].access == AccessRo && regs[i].name != "ID" && regs[i].name != "BUILD") begin
          continue;
        end
        if (regs[i].access == AccessRo) write_reg(regs[i].addr, $urandom, 1'b1);
        if (regs[i].access == AccessW1c || regs[i].access == AccessWo) continue;
        read_reg(regs[i].addr, data);
        expect_equal(regs[i].name, data, shadow[regs[i].addr]);
      end
    end
    // Read-only words of every kind
    foreach (regs[i]) begin
      if (regs[i].access == AccessRo) write_reg(regs[i].addr, '1, 1'b1);
    end
    check_reg(addr_of("CNT_PEAKS"), 0, "counter after a refused write");
  endtask

  // Every pilot pattern against the balance rule
  task automatic test_pilot_rule();
    logic [31:0] data;
    int accepted = 0;
    reset_dut("pilot_rule");
    for (int pattern = 0; pattern < 65536; pattern++) begin
      bit ok;
      ok = pilot_ok(16'(pattern));
      accepted += ok;
      write_reg('h034, {16'($urandom), 16'(pattern)}, !ok);
    end
    read_reg('h034, data);
    checks++;
    if (!pilot_ok(data[15:0])) fail("last accepted pilot does not read back");
    $display("pilot_rule: %0d of 65536 patterns accepted", accepted);
    if (accepted == 0) fail("no pattern accepted");
  endtask

  // Segment words: length, mode, sign extension and the mode of a build without QPSK
  task automatic test_segment_errors();
    logic [31:0] data;
    reset_dut("segment_errors");
    write_reg('h088, 32'h0000_0001, 1'b1);  // payload 0
    write_reg('h088, 32'h0801_0001, 1'b1);  // 2049
    write_reg('h088, 32'h0FFF_0001, 1'b1);  // 4095
    write_reg('h088, 32'h0800_0007, 1'b1);  // mode 3
    write_reg('h088, 32'h0064_0006 | 32'h1, 1'b1);
    check_reg('h088, 32'h0800_0000, "SEG_CFG after refused writes");
    write_reg('h088, 32'h0800_0001);
    check_reg('h088, 32'h0800_0001);
    write_reg('h098, 32'h0001_000B);
    check_reg('h098, Cfg.enable_qpsk ? 32'h0001_000B : 32'h0001_0009, "mode 1, rate 1");
    write_reg('h0A8, 32'hF00C_0005);  // reserved bits are dropped
    check_reg('h0A8, Cfg.enable_qpsk ? 32'h000C_0005 : 32'h000C_0001, "mode 2");
    write_reg('h080, 32'h0000_7FFF);
    check_reg('h080, 32'h0000_7FFF);
    write_reg('h084, 32'hFFFF_8000);
    check_reg('h084, 32'hFFFF_8000);
    write_reg('h090, 32'h0000_8000, 1'b1);
    write_reg('h090, 32'hFFFF_7FFF, 1'b1);
    write_reg('h094, 32'h0001_0000, 1'b1);
    write_reg('h094, 32'h8000_0001, 1'b1);
    check_reg('h090, 0);
    check_reg('h094, 0);
    write_reg('h0C0, 32'h0000_0001);
    read_reg('h0C0, data, 1'b1);
    read_reg('h0FC, data, 1'b1);
    write_reg('h0C0, 32'h0000_0001, 1'b1, 4'h1);
  endtask

  // Shadow table, commit and the tick that makes it visible
  task automatic test_shadow_commit();
    reset_dut("shadow_commit");
    write_reg('h090, 32'hFFFF_F000);  // segment 1: -4096 to 8191, QPSK, 4,800 baud, 300
    write_reg('h094, 32'h0000_1FFF);
    write_reg('h098, 32'h012C_000B);
    pulse_tick();
    @(negedge clk);
    expect_equal("enable before commit", segments[1].enable, 0);
    write_reg('h0C0, 32'h0000_0002);  // bit 0 clear: no commit
    pulse_tick();
    @(negedge clk);
    expect_equal("enable after an empty commit", segments[1].enable, 0);
    write_reg('h0C0, 32'h0000_0001);
    @(negedge clk);
    expect_equal("enable before the tick", segments[1].enable, 0);
    pulse_tick();
    @(negedge clk);
    expect_equal("enable", segments[1].enable, 1);
    expect_equal("low", segments[1].low, -4096);
    expect_equal("high", segments[1].high, 16'h1FFF);
    expect_equal("mode", segments[1].mode, Cfg.enable_qpsk ? 1 : 0);
    expect_equal("rate", segments[1].rate, 1);
    expect_equal("payload", segments[1].payload_len, 300);
    expect_equal("segment 0 payload", segments[0].payload_len, 2048);
    // Shadow writes after the commit stay in the shadow
    write_reg('h098, 32'h0064_0000);
    pulse_tick();
    @(negedge clk);
    expect_equal("enable after a shadow write", segments[1].enable, 1);
    check_reg('h098, 32'h0064_0000, "shadow read");
    // A commit in the tick cycle is seen from the next tick
    fork
      write_reg('h0C0, 32'h0000_0001);
      begin
        wait_access();
        frame_tick = 1'b1;
        @(posedge clk);
        #1 frame_tick = 1'b0;
      end
    join
    @(negedge clk);
    expect_equal("enable after a commit in the tick cycle", segments[1].enable, 1);
    pulse_tick();
    @(negedge clk);
    expect_equal("enable at the next tick", segments[1].enable, 0);
    expect_equal("payload at the next tick", segments[1].payload_len, 100);
  endtask

  // The frame snapshot of every setting, and a write in the tick cycle
  task automatic test_snapshot();
    logic [31:0] values[string];
    string names[$] = '{
        "SCAN_CFG",
        "SCAN_FREEZE",
        "MERGE",
        "GUARD",
        "UW",
        "PILOT",
        "SYNC_THR",
        "UW_LIMIT",
        "CAR_ACQ_4800",
        "CAR_TRK_4800",
        "TIM_4800",
        "CAR_ACQ_2400",
        "CAR_TRK_2400",
        "TIM_2400"
    };
    reset_dut("snapshot");
    @(negedge clk);
    expect_equal("alpha at reset", scan_cfg.alpha, 8'h50);
    expect_equal("beta at reset", scan_cfg.beta, 8'h30);
    expect_equal("floor shift at reset", scan_cfg.floor_shift, 4);
    expect_equal("learning at reset", scan_cfg.learn_frames, 16);
    expect_equal("freeze at reset", scan_cfg.freeze_max, 48);
    expect_equal("radius at reset", merge_radius, 384);
    expect_equal("guard at reset", guard, 256);
    expect_equal("uw at reset", burst_cfg[1].uw, 32'h1ACF_FC1D);
    expect_equal("trk kp 2400 at reset", burst_cfg[0].loops.carrier_trk.kp, 16'h021E);
    values["CTRL"] = 32'h3;
    write_reg('h008, values["CTRL"]);
    foreach (names[i]) begin
      int r;
      logic [31:0] value;
      r = find_reg(names[i]);
      value = $urandom;
      if (names[i] == "PILOT") value = 32'h0000_C936;
      write_reg(regs[r].addr, value);
      values[names[i]] = value & regs[r].mask;
    end
    @(negedge clk);
    expect_equal("scanner enable before the tick", scan_enable, 0);
    expect_equal("merge before the tick", merge_radius, 384);
    pulse_tick();
    @(negedge clk);
    expect_equal("scanner enable", scan_enable, 1);
    expect_equal("allocation enable", alloc_enable, 1);
    expect_equal("alpha", scan_cfg.alpha, values["SCAN_CFG"][7:0]);
    expect_equal("beta", scan_cfg.beta, values["SCAN_CFG"][15:8]);
    expect_equal("floor shift", scan_cfg.floor_shift, values["SCAN_CFG"][19:16]);
    expect_equal("learning", scan_cfg.learn_frames, values["SCAN_CFG"][31:24]);
    expect_equal("freeze", scan_cfg.freeze_max, values["SCAN_FREEZE"][7:0]);
    expect_equal("radius", merge_radius, values["MERGE"][9:0]);
    expect_equal("guard", guard, values["GUARD"][12:0]);
    for (int r = 0; r < 2; r++) begin
      string rate;
      rate = (r == 1) ? "4800" : "2400";
      expect_equal({"rate field ", rate}, burst_cfg[r].rate, r);
      expect_equal({"uw ", rate}, burst_cfg[r].uw, values["UW"]);
      expect_equal({"pilot ", rate}, burst_cfg[r].pilot, values["PILOT"][15:0]);
      expect_equal({"uw threshold ", rate}, burst_cfg[r].uw_thr, values["SYNC_THR"][7:0]);
      expect_equal({"pilot threshold ", rate}, burst_cfg[r].pilot_thr, values["SYNC_THR"][15:8]);
      expect_equal({"loss threshold ", rate}, burst_cfg[r].loss_thr, values["SYNC_THR"][23:16]);
      expect_equal({"uw limit ", rate}, burst_cfg[r].uw_limit, values["UW_LIMIT"][11:0]);
      expect_equal({"acq kp ", rate}, burst_cfg[r].loops.carrier_acq.kp, values[{"CAR_ACQ_", rate
                   }][15:0]);
      expect_equal({"acq ki ", rate}, burst_cfg[r].loops.carrier_acq.ki, values[{"CAR_ACQ_", rate
                   }][31:16]);
      expect_equal({"trk kp ", rate}, burst_cfg[r].loops.carrier_trk.kp, values[{"CAR_TRK_", rate
                   }][15:0]);
      expect_equal({"trk ki ", rate}, burst_cfg[r].loops.carrier_trk.ki, values[{"CAR_TRK_", rate
                   }][31:16]);
      expect_equal({"tim kp ", rate}, burst_cfg[r].loops.timing.kp, values[{"TIM_", rate}][15:0]);
      expect_equal({"tim ki ", rate}, burst_cfg[r].loops.timing.ki, values[{"TIM_", rate}][31:16]);
    end
    // A write whose access phase is the tick cycle is seen one tick later
    fork
      write_reg('h028, 32'h0000_0123);
      begin
        wait_access();
        frame_tick = 1'b1;
        @(posedge clk);
        #1 frame_tick = 1'b0;
      end
    join
    @(negedge clk);
    expect_equal("radius after a write in the tick cycle", merge_radius, values["MERGE"][9:0]);
    fork
      write_reg('h008, 32'h0000_0000);
      begin
        wait_access();
        frame_tick = 1'b1;
        @(posedge clk);
        #1 frame_tick = 1'b0;
      end
    join
    @(negedge clk);
    expect_equal("scanner enable after a write in the tick cycle", scan_enable, 1);
    pulse_tick();
    @(negedge clk);
    expect_equal("radius at the next tick", merge_radius, 10'h123);
    expect_equal("scanner enable at the next tick", scan_enable, 0);
    expect_equal("allocation enable at the next tick", alloc_enable, 0);
    // Settings hold between ticks
    write_reg('h028, 32'h0000_0055);
    repeat (10) @(posedge clk);
    @(negedge clk);
    expect_equal("radius between ticks", merge_radius, 10'h123);
  endtask

  // Interrupt status, mask and the clear that meets an event
  task automatic test_interrupts();
    reset_dut("interrupts");
    pulse_front("drop");
    pulse_record(cbd_pkg::StatusOverrun, 5);
    pulse_front("scan_late");
    check_reg('h010, 32'hF, "IRQ_STATUS after drop, overrun and late");
    @(negedge clk);
    expect_equal("irq with mask 0", irq, 0);
    write_reg('h014, 32'h4);
    @(negedge clk);
    expect_equal("irq with mask 4", irq, 1);
    write_reg('h010, 32'h4);
    check_reg('h010, 32'hB, "IRQ_STATUS after clearing bit 2");
    @(negedge clk);
    expect_equal("irq after clear", irq, 0);
    write_reg('h010, 32'h0);
    check_reg('h010, 32'hB, "IRQ_STATUS after writing 0");
    write_reg('h010, 32'hF);
    check_reg('h010, 32'h0);
    pulse_record(cbd_pkg::StatusOk, 5);
    check_reg('h010, 32'h4, "IRQ_STATUS after a record");
    @(negedge clk);
    expect_equal("irq after a record", irq, 1);
    // Clear in the same cycle as an event: the bit stays set
    fork
      write_reg('h010, 32'h5);
      begin
        wait_access();
        back_events.record = 1'b1;
        back_events.status = cbd_pkg::StatusLost;
        @(posedge clk);
        #1 back_events = '0;
      end
    join
    check_reg('h010, 32'h4, "IRQ_STATUS after a clear that met an event");
    write_reg('h010, 32'h4);
    write_reg('h014, 32'hF);
    pulse_front("drop");
    @(negedge clk);
    expect_equal("irq after a drop", irq, 1);
    write_reg('h010, 32'h1, 1'b1, 4'h3);
    check_reg('h010, 32'h1, "IRQ_STATUS after a refused clear");
    // Events for no interrupt bit
    write_reg('h010, 32'hF);
    pulse_front("detection");
    pulse_front("peak");
    pulse_record(cbd_pkg::StatusNoUw, 5, 1'b1);
    check_reg('h010, 32'h4);
  endtask

  // Counters: one event each, expiry counts, saturation, clear and the clear that meets an event
  task automatic test_counters();
    string front_names[$] = '{
        "peak",
        "detection",
        "merge",
        "out_of_band",
        "drop",
        "ignored",
        "tone_full",
        "scan_late",
        "frame"
    };
    string counter_of[string] = '{
        "peak": "CNT_PEAKS",
        "detection": "CNT_DETECT",
        "merge": "CNT_MERGE",
        "out_of_band": "CNT_OOB",
        "drop": "CNT_DROP",
        "ignored": "CNT_IGNORED",
        "tone_full": "CNT_TONE_FULL",
        "scan_late": "CNT_SCAN_LATE",
        "frame": "CNT_FRAMES"
    };
    reset_dut("counters");
    foreach (front_names[i]) begin
      repeat (i + 1) pulse_front(front_names[i]);
    end
    foreach (front_names[i]) check_reg(addr_of(counter_of[front_names[i]]), i + 1, front_names[i]);
    pulse_front("expired", 5);
    pulse_front("expired", 48);
    check_reg(addr_of("CNT_EXPIRED"), 53, "CNT_EXPIRED");
    // A count without its event is not counted
    @(posedge clk);
    #1 expired_count = 7;
    @(posedge clk);
    #1 expired_count = 0;
    check_reg(addr_of("CNT_EXPIRED"), 53, "CNT_EXPIRED after a count without event");
    pulse_record(cbd_pkg::StatusOk, 100);
    pulse_record(cbd_pkg::StatusLost, 3000, 1'b1);
    pulse_record(cbd_pkg::StatusLost, 20);
    pulse_record(cbd_pkg::StatusNoUw, 2999);
    pulse_record(cbd_pkg::StatusOverrun, 10, 1'b1);
    pulse_record(cbd_pkg::StatusOverrun, 0);
    pulse_record(cbd_pkg::StatusOverrun, 1);
    check_reg(addr_of("CNT_REC_OK"), 1);
    check_reg(addr_of("CNT_REC_LOST"), 2);
    check_reg(addr_of("CNT_REC_NOUW"), 1);
    check_reg(addr_of("CNT_REC_OVR"), 3);
    check_reg(addr_of("CNT_SLIP"), 2);
    check_reg(addr_of("WORST_CATCHUP"), 3000);
    // Slips outside a record event are counted too
    @(posedge clk);
    #1 back_events.slip = 1'b1;
    @(posedge clk);
    #1 back_events = '0;
    check_reg(addr_of("CNT_SLIP"), 3);
    // A catch-up value without a record is not taken
    @(posedge clk);
    #1 catchup = 32'hFFFF_0000;
    @(posedge clk);
    #1 catchup = 0;
    check_reg(addr_of("WORST_CATCHUP"), 3000);

    // Saturation: counters are set just below the limit
    preset_counters = ~preset_counters;
    @(posedge clk);
    #1;
    pulse_front("peak");
    check_reg(addr_of("CNT_PEAKS"), 32'hFFFF_FFFE);
    pulse_front("peak");
    pulse_front("peak");
    check_reg(addr_of("CNT_PEAKS"), 32'hFFFF_FFFF, "CNT_PEAKS saturated");
    pulse_front("expired", 40);
    check_reg(addr_of("CNT_EXPIRED"), 32'hFFFF_FFFF, "CNT_EXPIRED saturated");
    pulse_record(cbd_pkg::StatusLost, 4);
    pulse_record(cbd_pkg::StatusLost, 4);
    pulse_record(cbd_pkg::StatusLost, 4);
    check_reg(addr_of("CNT_REC_LOST"), 32'hFFFF_FFFF, "CNT_REC_LOST saturated");
    check_reg(addr_of("CNT_DROP"), 32'hFFFF_FFFD);
    pulse_record(cbd_pkg::StatusOk, 32'hFFFF_FFFF);
    check_reg(addr_of("WORST_CATCHUP"), 32'hFFFF_FFFF);

    // Clear with bit 0 clear does nothing
    write_reg('h0FC, 32'h0000_0002);
    check_reg(addr_of("CNT_PEAKS"), 32'hFFFF_FFFF);
    // A clear that meets an event: the event is lost
    fork
      write_reg('h0FC, 32'h0000_0001);
      begin
        wait_access();
        front_events.peak = 1'b1;
        front_events.expired = 1'b1;
        expired_count = 3;
        back_events.record = 1'b1;
        back_events.status = cbd_pkg::StatusOk;
        catchup = 77;
        @(posedge clk);
        #1;
        front_events  = '0;
        expired_count = '0;
        back_events   = '0;
      end
    join
    foreach (regs[i]) begin
      if (regs[i].addr >= 'h100) check_reg(regs[i].addr, 0, {regs[i].name, " after clear"});
    end
    pulse_front("merge");
    pulse_record(cbd_pkg::StatusOk, 12);
    check_reg(addr_of("CNT_MERGE"), 1);
    check_reg(addr_of("WORST_CATCHUP"), 12);
    check_reg(addr_of("CNT_REC_OK"), 1);
  endtask

  // Status, busy and live inputs
  task automatic test_status_inputs();
    reset_dut("status_inputs");
    repeat (8) begin
      logic [2:0] status;
      status = 3'($urandom);
      {scan_learning, record_pending, pipeline_idle} = status;
      busy = NumContexts'($urandom);
      live = NumContexts'($urandom) & busy;
      check_reg('h00C, 32'(status), "STATUS");
      check_reg('h018, 32'(busy), "BUSY");
      check_reg('h01C, 32'(live), "LIVE");
    end
    write_reg('h00C, 32'h1, 1'b1);
    write_reg('h018, 32'h1, 1'b1);
  endtask

  // The software header holds the addresses, reset values and field masks of the table
  task automatic test_header();
    logic [31:0] data;
    bit named[string];
    reset_dut("header");
    for (int i = 0; i < cbd_header_count(); i++) begin
      int r;
      string name;
      name = cbd_header_name(i);
      named[name] = 1'b1;
      r = find_reg(name);
      expect_equal({name, " address"}, cbd_header_addr(i), regs[r].addr);
      expect_equal({name, " reset"}, cbd_header_reset(i), regs[r].reset);
      // Edges read back sign-extended beyond their 16-bit field
      if (regs[r].access == AccessRw && !is_segment_edge(regs[r].addr)) begin
        expect_equal({name, " fields"}, cbd_header_fields(i), regs[r].mask);
      end
      if (regs[r].access != AccessWo) begin
        read_reg(cbd_header_addr(i), data);
        expect_equal({name, " reset read"}, data, cbd_header_reset(i));
      end
    end
    foreach (regs[i]) begin
      if (regs[i].name != "BUILD" && !named.exists(regs[i].name)) begin
        fail({regs[i].name, " missing from the header"});
      end
    end
    read_reg('h004, data);
    expect_equal("BUILD from header fields", data, cbd_header_build(
                 Cfg.enable_qpsk, Cfg.enable_esn0, Cfg.num_contexts, Cfg.ring_depth));
  endtask

  // Back-to-back transfers without an idle cycle
  task automatic test_back_to_back();
    logic [31:0] data;
    logic err;
    reset_dut("back_to_back");
    psel = 1'b1;
    for (int i = 0; i < 8; i++) begin
      penable = 1'b0;
      pwrite  = (i % 2 == 0);
      paddr   = 12'h030;
      pwdata  = 32'h1000_0000 + i;
      pstrb   = 4'hF;
      @(posedge clk);
      #1 penable = 1'b1;
      @(negedge clk);
      data = prdata;
      err  = pslverr;
      expect_equal("pready", pready, 1);
      expect_equal("pslverr", err, 0);
      if (i % 2 == 1) expect_equal("read after write", data, 32'h1000_0000 + i - 1);
      @(posedge clk);
      #1;
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    build_table();
    test_reset_access();
    test_reset_values();
    test_read_write();
    test_pilot_rule();
    test_segment_errors();
    test_shadow_commit();
    test_snapshot();
    test_interrupts();
    test_counters();
    test_status_inputs();
    test_back_to_back();
    test_header();
    if (errors != 0) $fatal(1, "tb_cbd_regs: %0d errors in %0d checks", errors, checks);
    $display("tb_cbd_regs: PASS, %0d checks in %0d cycles", checks, cycle);
    $finish;
  end

endmodule
