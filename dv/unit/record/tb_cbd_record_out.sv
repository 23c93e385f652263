// Self-checking testbench of the record unit: packing, order, duplicates, back-pressure and release.

module tb_cbd_record_out;

  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int NumContexts = Cfg.num_contexts;
  localparam int RandomLifetimes = 160;
  localparam int unsigned MaxErrors = 20;  // ahead of the simulator's own limit of 200

  // CLOCK, RESET AND DUT

  logic clk = 1'b0;
  logic rst_n;

  always #(ClockPeriod / 2) clk = !clk;

  logic                               write;
  rec_write_t                         write_data;
  logic                               finish_valid;
  logic                               finish_ready;
  header_t                            finish;
  logic                               init;
  logic       [       CtxW-1:0]       init_ctx;
  logic       [NumContexts-1:0][31:0] catchup;
  logic                               tvalid;
  logic                               tready;
  logic       [           31:0]       tdata;
  logic                               tlast;
  logic                               release_pulse;
  logic       [       CtxW-1:0]       release_ctx;
  logic                               record_event;
  status_e                            record_status;
  logic       [           31:0]       record_catchup;
  logic                               busy;

  cbd_record_out #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .free_clk_i      (clk),
      .test_en_i       (1'b0),
      .rst_ni          (rst_n),
      .write_i         (write),
      .write_data_i    (write_data),
      .finish_valid_i  (finish_valid),
      .finish_ready_o  (finish_ready),
      .finish_i        (finish),
      .init_i          (init),
      .init_ctx_i      (init_ctx),
      .catchup_i       (catchup),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tready_i (tready),
      .m_axis_tdata_o  (tdata),
      .m_axis_tlast_o  (tlast),
      .release_o       (release_pulse),
      .release_ctx_o   (release_ctx),
      .record_o        (record_event),
      .record_status_o (record_status),
      .record_catchup_o(record_catchup),
      .busy_o          (busy),
      .active_o        ()
  );

  // BOOKKEEPING

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_cbd_record_out: %s", what);
      if (errors >= MaxErrors) $fatal(1, "tb_cbd_record_out: too many failed checks");
    end
  endfunction

  // EXPECTED RECORDS

  typedef struct {
    int ctx;
    status_e status;
    logic [31:0] catchup;
    logic [31:0] words[$];
  } record_t;

  record_t expected[$];

  // Words 0 to 7 as the interface table lays them out, then eight soft values per word
  function automatic record_t pack(header_t h, logic [7:0] bytes[$], logic [31:0] catchup_value);
    record_t r;
    logic [3:0] values[$];
    logic [31:0] w;
    r.ctx = h.ctx;
    r.status = h.status;
    r.catchup = catchup_value;
    r.words.push_back(
        {8'hCB, 4'(h.status), 2'(h.mode), 1'(h.rate), 2'(h.segment), 2'b00, 5'(h.ctx), 8'd8});
    r.words.push_back({6'd0, h.rotation, h.slips, 3'd0, h.symbols});
    r.words.push_back(h.timestamp[31:0]);
    r.words.push_back(h.timestamp[63:32]);
    r.words.push_back({24'd0, h.fraction});
    r.words.push_back(h.freq);
    r.words.push_back({16'd0, h.esn0});
    r.words.push_back(catchup_value);
    foreach (bytes[n]) begin
      values.push_back(bytes[n][3:0]);
      if (h.mode != ModeBpsk) values.push_back(bytes[n][7:4]);
    end
    while (values.size() % 8 != 0) values.push_back(4'd0);
    for (int k = 0; k < values.size(); k += 8) begin
      for (int v = 0; v < 8; v++) w[4*v+:4] = values[k+v];
      r.words.push_back(w);
    end
    return r;
  endfunction

  // STIMULUS

  typedef enum int {
    CtxFree,
    CtxActive,
    CtxFinished
  } ctx_state_e;

  ctx_state_e ctx_state[NumContexts];
  header_t ctx_header[NumContexts];
  logic [7:0] ctx_bytes[NumContexts][$];
  int ctx_written[NumContexts];
  bit ctx_done[NumContexts];  // finished since its last init, so a further finish is dropped
  int duplicates_sent = 0;
  int records_expected_total = 0;
  bit [15:0] soft_values_seen = '0;

  task automatic pulse_init(int ctx);
    init <= 1'b1;
    init_ctx <= CtxW'(ctx);
    catchup[ctx] <= $urandom;
    @(posedge clk);
    init <= 1'b0;
  endtask

  task automatic pulse_write(int ctx);
    int n;
    n = ctx_written[ctx];
    write <= 1'b1;
    write_data.ctx <= CtxW'(ctx);
    write_data.addr <= PayloadW'(n);
    write_data.data <= ctx_bytes[ctx][n];
    ctx_written[ctx]++;
    @(posedge clk);
    write <= 1'b0;
  endtask

  task automatic send_finish(header_t h);
    finish_valid <= 1'b1;
    finish <= h;
    @(posedge clk);
    while (!finish_ready) @(posedge clk);
    finish_valid <= 1'b0;
  endtask

  // Soft values span -8 to 7
  function automatic logic [7:0] soft_byte(mode_e mode);
    int i;
    int q;
    i = $urandom_range(15) - 8;
    q = $urandom_range(15) - 8;
    soft_values_seen[i+8] = 1'b1;
    soft_values_seen[q+8] = 1'b1;
    return (mode == ModeBpsk) ? {4'd0, 4'(i)} : {4'(q), 4'(i)};
  endfunction

  function automatic header_t random_header(int ctx, int symbols, mode_e mode);
    header_t h;
    h.status = status_e'($urandom_range(3));
    h.mode = mode;
    h.rate = rate_e'($urandom_range(1));
    h.segment = 2'($urandom);
    h.ctx = CtxW'(ctx);
    h.symbols = 13'(symbols);
    h.slips = 8'($urandom);
    h.rotation = 2'($urandom);
    h.timestamp = {$urandom, $urandom};
    h.fraction = 8'($urandom);
    h.freq = $urandom;
    h.esn0 = 16'($urandom);
    return h;
  endfunction

  task automatic start_lifetime(int ctx, int symbols, mode_e mode);
    pulse_init(ctx);
    ctx_state[ctx]  = CtxActive;
    ctx_header[ctx] = random_header(ctx, symbols, mode);
    ctx_bytes[ctx].delete();
    for (int n = 0; n < symbols; n++) ctx_bytes[ctx].push_back(soft_byte(mode));
    ctx_written[ctx] = 0;
    ctx_done[ctx] = 1'b0;
  endtask

  task automatic end_lifetime(int ctx);
    send_finish(ctx_header[ctx]);
    expected.push_back(pack(ctx_header[ctx], ctx_bytes[ctx], catchup[ctx]));
    records_expected_total++;
    ctx_state[ctx] = CtxFinished;
    ctx_done[ctx]  = 1'b1;
  endtask

  // A second finish for a context that has one queued, sent, or released without a new init
  task automatic send_duplicate(int ctx);
    header_t h;
    if (!ctx_done[ctx]) return;
    h = random_header(ctx, 3, ModeQpsk);
    send_finish(h);
    duplicates_sent++;
  endtask

  // Directed: both modes at every padding case, at every context
  task automatic directed_packing();
    int sizes[] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 15, 16, 17, 255, 256, 257, 1000, 2047, 2048};
    int ctx;
    ctx = 0;
    foreach (sizes[k]) begin
      for (int m = 0; m < 3; m++) begin
        mode_e mode;
        mode = mode_e'(m);
        if (!Cfg.enable_qpsk && mode != ModeBpsk) continue;
        wait (ctx_state[ctx] == CtxFree);
        start_lifetime(ctx, sizes[k], mode);
        while (ctx_written[ctx] < sizes[k]) pulse_write(ctx);
        end_lifetime(ctx);
        ctx = (ctx + 1) % NumContexts;
      end
    end
  endtask

  function automatic bit any_active();
    foreach (ctx_state[ctx]) begin
      if (ctx_state[ctx] == CtxActive) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Random: lifetimes interleaved over the contexts as jobs of one to four symbols
  task automatic random_traffic();
    int started;
    started = 0;
    while (started < RandomLifetimes || expected.size() != 0 || any_active()) begin
      int ctx;
      ctx = $urandom_range(NumContexts - 1);
      case (ctx_state[ctx])
        CtxFree: begin
          if ($urandom_range(20) == 0) begin
            send_duplicate(ctx);
          end else if (started < RandomLifetimes) begin
            int symbols;
            symbols = ($urandom_range(9) == 0) ? $urandom_range(2048) : $urandom_range(40);
            start_lifetime(ctx, symbols, mode_e'(Cfg.enable_qpsk ? $urandom_range(2) : 0));
            started++;
          end else begin
            @(posedge clk);
          end
        end
        CtxActive: begin
          int job;
          job = $urandom_range(1, 4);
          for (int k = 0; k < job && ctx_written[ctx] < ctx_bytes[ctx].size(); k++) begin
            pulse_write(ctx);
            repeat ($urandom_range(2)) @(posedge clk);
          end
          if (ctx_written[ctx] == ctx_bytes[ctx].size() && $urandom_range(2) == 0) begin
            end_lifetime(ctx);
            if ($urandom_range(5) == 0) send_duplicate(ctx);
          end
        end
        default: begin
          if ($urandom_range(30) == 0) send_duplicate(ctx);
          @(posedge clk);
        end
      endcase
    end
  endtask

  // MONITOR

  int pressure = 0;  // back-pressure: 0 always ready, 1 half, 2 mostly stalled, 3 long stalls
  int unsigned cycle = 0;
  int unsigned words_seen = 0;
  int unsigned records_seen = 0;
  int unsigned held_cycles = 0;
  int unsigned idle_starts = 0;  // tvalid rising while tready is low
  int unsigned record_start;
  int unsigned full_rate_words = 0;  // longest record sent with tready held high
  int unsigned full_rate_cycles = 0;
  int word_index = 0;
  bit release_due;
  record_t current;
  bit current_valid = 1'b0;
  logic tvalid_prev = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n) begin
      tvalid_prev <= tvalid;
      if (tvalid && !tvalid_prev && !tready) idle_starts++;
      if (tvalid && !tready) held_cycles++;

      // Release and record event in the cycle the last word is accepted, and in no other
      release_due = tvalid && tready && tlast;
      check(release_pulse == release_due, $sformatf(
            "release %0d, due %0d at cycle %0d", release_pulse, release_due, cycle));
      check(record_event == release_due, $sformatf(
            "record event %0d, due %0d at cycle %0d", record_event, release_due, cycle));

      if (tvalid && tready) begin
        words_seen++;
        if (!current_valid) begin
          if (expected.size() == 0) begin
            check(1'b0, $sformatf("record word %h with no finish owed", tdata));
          end else begin
            current = expected.pop_front();
            record_start = cycle;
            current_valid = 1'b1;
            word_index = 0;
          end
        end
        if (current_valid) begin
          check(tdata == current.words[word_index], $sformatf(
                "context %0d word %0d: %h, want %h",
                current.ctx,
                word_index,
                tdata,
                current.words[word_index]
                ));
          check(tlast == (word_index == current.words.size() - 1), $sformatf(
                "context %0d word %0d of %0d: tlast %0d",
                current.ctx,
                word_index,
                current.words.size(),
                tlast
                ));
          if (release_pulse) begin
            check(int'(release_ctx) == current.ctx, $sformatf(
                  "release of context %0d, want %0d", release_ctx, current.ctx));
            check(record_status == current.status && record_catchup == current.catchup, $sformatf(
                  "record event status %0d catch-up %0h", record_status, record_catchup));
            ctx_state[release_ctx] <= CtxFree;
          end
          word_index++;
          if (tlast || word_index == current.words.size()) begin
            records_seen++;
            if (pressure == 0 && current.words.size() > full_rate_words) begin
              full_rate_words  = current.words.size();
              full_rate_cycles = cycle - record_start + 1;
            end
            current_valid = 1'b0;
          end
        end
      end
    end
  end

  // BACK-PRESSURE

  always @(posedge clk) begin
    case (pressure)
      0: tready <= 1'b1;
      1: tready <= $urandom_range(1);
      2: tready <= ($urandom_range(9) == 0);
      default: tready <= ($urandom_range(99) < 2) ? !tready : tready;
    endcase
  end

  // MAIN

  initial begin
    rst_n = 1'b0;
    write = 1'b0;
    write_data = '0;
    finish_valid = 1'b0;
    finish = '0;
    init = 1'b0;
    init_ctx = '0;
    catchup = '0;
    tready = 1'b0;
    foreach (ctx_state[ctx]) ctx_state[ctx] = CtxFree;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      begin
        while (1) begin
          @(posedge clk);
          if (cycle > WatchdogCycles) begin
            $fatal(1, "tb_cbd_record_out: watchdog expired after %0d cycles", cycle);
          end
        end
      end
    join_none

    pressure = 0;
    directed_packing();
    pressure = 1;
    random_traffic();
    pressure = 2;
    directed_packing();
    pressure = 3;
    random_traffic();

    // Two finishes for one context before its record leaves
    pressure = 2;
    wait (ctx_state[3] == CtxFree);
    start_lifetime(3, 10, ModeBpsk);
    while (ctx_written[3] < 10) pulse_write(3);
    end_lifetime(3);
    send_duplicate(3);
    send_duplicate(3);
    pressure = 0;

    wait (expected.size() == 0 && !current_valid && !busy);
    repeat (20) @(posedge clk);

    check(records_seen == records_expected_total, $sformatf(
          "%0d records, %0d expected", records_seen, records_expected_total));
    check(duplicates_sent > 10, $sformatf("only %0d duplicate finishes sent", duplicates_sent));
    check(held_cycles > 1000, $sformatf("only %0d cycles of back-pressure", held_cycles));
    check(idle_starts > 0, "tvalid never rose while tready was low");
    check(soft_values_seen == '1, $sformatf(
          "soft values seen %b, want all of -8 to 7", soft_values_seen));
    $display("tb_cbd_record_out: longest record without back-pressure, %0d words in %0d cycles",
             full_rate_words, full_rate_cycles);
    $display("tb_cbd_record_out: %0d records, %0d words, %0d duplicates dropped, %0d held cycles",
             records_seen, words_seen, duplicates_sent, held_cycles);

    if (errors != 0) begin
      $fatal(1, "tb_cbd_record_out: %0d of %0d checks failed", errors, checks);
    end
    $display("tb_cbd_record_out: %0d checks passed", checks);
    $finish;
  end

endmodule
