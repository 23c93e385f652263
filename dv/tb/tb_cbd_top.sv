// Top-level testbench of the demodulator against the reference model and the channel generator.

module tb_cbd_top;

  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;
  import cbd_tb_pkg::*;

  localparam realtime ClockPeriod = 15.625ns;
  localparam cfg_t Cfg = DefaultCfg;
  localparam bit BuildQpsk = Cfg.enable_qpsk;
  localparam bit BuildEsn0 = Cfg.enable_esn0;
  localparam longint unsigned PollCycles = 8192;
  localparam longint unsigned ReleaseSettle = 8;  // cycles a BUSY read may lag a release

  // CLOCK AND RESET

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls before the first edge, so every reset flop sees an edge

  always #(ClockPeriod / 2) clk = !clk;

`ifdef VERILATOR
  // A two-state start leaves the reset synchronizer at zero, so its output never falls and the
  // flops behind closed clock gates, which see no clock edge in reset, would keep zero instead of
  // their reset values. Starting it at one gives the fall that the reset level gives in silicon.
  initial u_dut.u_reset_sync.sync_q = 2'b11;
`endif

  // The block leaves reset on the second rising edge after rst_n rises
  logic [1:0] out_of_reset_q = 2'b00;
  logic out_of_reset;
  bit out_of_reset_seen;
  longint unsigned first_ready_cycle;  // first edge that samples the block out of reset
  longint unsigned first_sample_cycle;  // edge that accepted sample 0
  longint unsigned last_sample_cycle;  // edge that accepted the newest sample
  logic first_ready_tready;  // m_axis_tready_i on the first ready edge

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 2'b00;
    else out_of_reset_q <= {out_of_reset_q[0], 1'b1};
  end

  assign out_of_reset = out_of_reset_q[1];

  // DUT

  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [31:0] m_axis_tdata;
  logic        m_axis_tlast;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  // The netlist has no parameters, and it was built from the default configuration
`ifdef CBD_GATE_LEVEL
  cbd_top u_dut (
`else
  cbd_top #(
      .Cfg(Cfg)
  ) u_dut (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tlast_o (m_axis_tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  cbd_axis_checker #(
      .Name("s_axis")
  ) u_s_axis_check (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(s_axis_tvalid),
      .tready_i(s_axis_tready),
      .tdata_i (s_axis_tdata),
      .tlast_i (1'b0)
  );

  cbd_axis_checker #(
      .Name("m_axis")
  ) u_m_axis_check (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(m_axis_tvalid),
      .tready_i(m_axis_tready),
      .tdata_i (m_axis_tdata),
      .tlast_i (m_axis_tlast)
  );

  // Cover points reach into the block, so only the RTL coverage build takes them
`ifdef CBD_TB_COVER
  cbd_tb_cover u_cover (.clk_i(clk));
`endif

  // BOOKKEEPING

  string test_name = "";
  cbd_random test_random;
  cbd_random source_random;
  cbd_random sink_random;
  cbd_random apb_random;
  bit expect_records = 1'b1;
  int unsigned errors;
  int unsigned max_errors = 20;  // +MAX_ERRORS=n
  longint unsigned cycle;
  longint unsigned watchdog_cycles = 2_000_000;

  function automatic void tb_error(string text);
    errors++;
    $error("tb_cbd_top: %s: %s", test_name, text);
    if (errors >= max_errors)
      $fatal(1, "tb_cbd_top: %s: stopped after %0d errors", test_name, errors);
  endfunction

  function automatic void tb_info(string text);
    $display("tb_cbd_top: %0t: %s", $time, text);
  endfunction

  // SAMPLE SOURCE

  int chan = -1;
  int unsigned source_spacing = ScannerSpacing;
  int unsigned source_jitter;
  bit source_on;
  bit source_junk = 1'b1;  // random bits in the ignored fields
  bit source_pending;
  bit source_taken;
  int unsigned source_idle;
  int source_i;
  int source_q;
  longint source_chan_index;
  bit fast_source;  // a spacing below the scanner rate since the last clear

  longint sample_count;  // the block's sample count
  longint chan_offset;  // channel index of sample 0

  function automatic int unsigned next_spacing();
    int unsigned spacing = source_spacing + (source_jitter > 0 ? source_random.range(
        source_jitter
    ) : 0);
    if (spacing < ScannerSpacing) fast_source = 1'b1;
    return spacing == 0 ? 1 : spacing;
  endfunction

  function automatic void draw_sample();
    if (chan >= 0) begin
      source_chan_index = cbd_chan_index(chan);
      void'(cbd_chan_next(chan, source_i, source_q));
    end else begin
      source_chan_index = -1;
      source_i = 0;
      source_q = 0;
    end
    source_pending = 1'b1;
  endfunction

  always @(negedge clk or negedge rst_n) begin : source
    if (!rst_n) begin
      s_axis_tvalid = 1'b0;
      if (source_taken) source_pending = 1'b0;
      source_taken = 1'b0;
      source_idle  = 0;
    end else begin
      if (source_taken) begin
        source_taken = 1'b0;
        source_pending = 1'b0;
        s_axis_tvalid = 1'b0;
        source_idle = next_spacing() - 1;
      end
      if (!s_axis_tvalid) begin
        if (source_idle > 0) begin
          source_idle--;
        end else if (source_on) begin
          if (!source_pending) draw_sample();
          s_axis_tvalid = 1'b1;
          s_axis_tdata[11:0] = 12'(source_i);
          s_axis_tdata[27:16] = 12'(source_q);
          s_axis_tdata[15:12] = source_junk ? 4'(source_random.word()) : 4'h0;
          s_axis_tdata[31:28] = source_junk ? 4'(source_random.word()) : 4'h0;
        end
      end
    end
  end

  // RECORD SINK

  int unsigned sink_ready_permille = 1000;
  bit sink_stall;
  cbd_record current;
  int unsigned current_words;  // expected length, known from word 1
  bit current_tlast_missing;

  cbd_record dut_records[$];  // every record since the test began
  cbd_record model_sent[$];  // every model record since the test began
  cbd_record dut_unmatched[$];
  cbd_record model_unmatched[$];
  int unsigned records_matched;
  int unsigned model_records;
  int unsigned model_records_cut;  // model records of bursts cut by reset
  int unsigned worst_catchup;
  int unsigned catchup_bound;  // zero where the spec gives no bound
  logic [31:0] busy_seen;
  longint unsigned release_cycle[32];
  bit busy_check_on = 1'b1;

  // With sink_hold_last set, the last word of a record waits for the cycle in which the
  // allocator loads an init token, so the release and the next init token meet the scheduler in
  // consecutive cycles.
  bit sink_hold_last;

  always @(negedge clk) begin : sink
    m_axis_tready = !sink_stall && (sink_random.range(999) < sink_ready_permille);
`ifndef CBD_GATE_LEVEL
    if (sink_hold_last && m_axis_tvalid && m_axis_tlast) m_axis_tready = u_dut.u_allocator.token_load;
`endif
  end

  // CLOCK DOMAINS

  // Cycles in which each domain's clock enable is high, counted from the last clear
  localparam int Domains = 8;
  localparam string DomainNames[Domains] = '{
      "sched", "front", "back", "sync", "record", "scan", "engine", "alloc"
  };
  localparam int PipelineDomains = 5;  // the first five, which only a busy context opens

  logic [Domains-1:0] domain_enables;
  longint unsigned domain_cycles[Domains];
  longint unsigned domain_window;
  longint unsigned busy_cycles;  // cycles with a context busy in the scheduler, same window
  bit gates_open;  // every gate forced open from the testbench
  bit dump_stop;  // a power run, which ends after its activity dump
  int unsigned wakes;  // init tokens in the cycle after the last release

  // The netlist keeps none of these nets by name, so its runs count no domain cycles
`ifdef CBD_GATE_LEVEL
  assign domain_enables = '0;
`else
  assign domain_enables = {
    u_dut.alloc_domain_enable,
    u_dut.engine_domain_enable,
    u_dut.scan_domain_enable,
    u_dut.record_enable,
    u_dut.sync_enable,
    u_dut.back_enable,
    u_dut.front_enable,
    u_dut.sched_enable
  };
`endif

  always @(posedge clk) begin : domain_count
    if (rst_n) begin
      domain_window++;
      for (int d = 0; d < Domains; d++) if (domain_enables[d]) domain_cycles[d]++;
`ifndef CBD_GATE_LEVEL
      if (u_dut.sched_busy != '0) busy_cycles++;
`endif
    end
  end

  // An init token offered in the cycle after the release of the last busy context
  logic release_last_q;

`ifndef CBD_GATE_LEVEL
  always @(posedge clk) begin : wake_monitor
    if (rst_n && release_last_q && u_dut.init_valid && u_dut.sched_busy == '0) begin
      wakes++;
      if (!u_dut.sched_enable) tb_error("init token after the last release with the scheduler closed");
      if (!u_dut.init_ready) tb_error("init token after the last release not taken at once");
      tb_info($sformatf("init token for context %0d in the cycle after the last release",
                        u_dut.init_token.ctx));
    end
    release_last_q <= rst_n && u_dut.release_valid &&
        u_dut.sched_busy == (32'(1) << u_dut.release_ctx);
  end
`endif

  // Aborts issued by the scheduler and passed by the front, void jobs and lapped ring reads
  int unsigned scheduler_aborts;
  int unsigned front_aborts;
  int unsigned void_jobs;
  int unsigned lapped_reads;
  int unsigned front_jobs[32];  // jobs with data passed by the front since the context's init
  bit front_overrun_seen[32];  // an abort or a void job of the context since its init
  longint front_overrun_stamp[32];  // samples accepted before the first of them
  int unsigned front_overrun_jobs[32];  // jobs with data before it

`ifndef CBD_GATE_LEVEL
  always @(posedge clk) begin : overrun_monitor
    token_t token;
    if (out_of_reset) begin
      if (u_dut.u_scheduler.issue && u_dut.u_scheduler.issue_abort) scheduler_aborts++;
      if (u_dut.front_valid && u_dut.front_ready && !u_dut.front_beat.is_data) begin
        token = u_dut.front_beat.tok;
        if (token.kind == TokAbort) front_aborts++;
        if (token.kind == TokJob && token.void_job) void_jobs++;
        if (token.kind == TokInit) begin
          front_jobs[token.ctx] = 0;
          front_overrun_seen[token.ctx] = 1'b0;
        end
        if ((token.kind == TokAbort || token.void_job) && !front_overrun_seen[token.ctx]) begin
          front_overrun_seen[token.ctx] = 1'b1;
          front_overrun_stamp[token.ctx] = sample_count;
          front_overrun_jobs[token.ctx] = front_jobs[token.ctx];
        end
        if (token.kind == TokJob && !token.void_job) front_jobs[token.ctx]++;
      end
      if (u_dut.u_ring.read && u_dut.u_ring.read_lapped) lapped_reads++;
    end
  end
`endif

  function automatic void clear_domain_counts();
    foreach (domain_cycles[d]) domain_cycles[d] = 0;
    domain_window = 0;
    busy_cycles = 0;
  endfunction

  function automatic void report_domains(string when);
    string line = "";
    for (int d = 0; d < Domains; d++)
      line = {line, $sformatf(" %s %0d (%.2f%%)", DomainNames[d], domain_cycles[d],
                              100.0 * real'(domain_cycles[d]) / real'(domain_window))};
    tb_info($sformatf("enabled cycles %s, of %0d, %0d with a context busy:%s", when, domain_window,
                      busy_cycles, line));
  endfunction

  // With no context busy in the window, the pipeline domains must stay closed, and the scanner
  // and allocator domains must be closed in some cycles
  function automatic void check_domains_idle(string when);
    report_domains(when);
    if (gates_open) return;
`ifdef CBD_GATE_LEVEL
    // A power run on the netlist stops at its first record and claims no pass of the test
    if (dump_stop) begin
      tb_info($sformatf("%s: domain check not run on the netlist", when));
      return;
    end
    tb_error($sformatf("%s: the domain check needs the RTL", when));
`endif
    if (busy_cycles != 0) tb_error($sformatf("%s: a context was busy in %0d cycles", when, busy_cycles));
    for (int d = 0; d < PipelineDomains; d++)
      if (domain_cycles[d] != 0)
        tb_error($sformatf("%s: domain %s open in %0d cycles with no context busy", when,
                           DomainNames[d], domain_cycles[d]));
    for (int d = PipelineDomains; d < Domains; d++)
      if (domain_cycles[d] >= domain_window)
        tb_error($sformatf("%s: domain %s open in every cycle", when, DomainNames[d]));
  endfunction

  // RECORD CHECKS

  function automatic void check_record_format(cbd_record r);
    int unsigned values = soft_values(r.mode(), r.symbols());
    string name = r.describe();
    if (r.words[0][31:24] != RecordSync)
      tb_error($sformatf("record sync %02h: %s", r.words[0][31:24], name));
    if (32'(r.words[0][7:0]) != HeaderWords)
      tb_error($sformatf("header length %0d: %s", r.words[0][7:0], name));
    if (r.words[0][14:13] != 0 || r.words[1][15:13] != 0 || r.words[1][31:26] != 0 ||
        r.words[4][31:8] != 0 || r.words[6][31:16] != 0)
      tb_error($sformatf(
               "reserved header bits set (%08h %08h %08h %08h): %s",
               r.words[0],
               r.words[1],
               r.words[4],
               r.words[6],
               name
               ));
    if (r.status() > 3 || r.mode() > 2)
      tb_error($sformatf("status or mode out of range: %s", name));
    if (!BuildQpsk && r.mode() != 0)
      tb_error($sformatf("QPSK record in a build without QPSK: %s", name));
    if (r.symbols() > 2048) tb_error($sformatf("more than 2,048 symbols: %s", name));
    if (r.status() == RecordNoUw && r.symbols() != 0)
      tb_error($sformatf("NO_UW record with symbols: %s", name));
    if (r.status() inside {RecordOk, RecordLost} && r.timestamp_fine() == 0)
      tb_error($sformatf("record with UW lock has a zero timestamp: %s", name));
    if (r.timestamp_fine() == 0 && (r.symbols() != 0 || r.esn0() != 0))
      tb_error($sformatf("record without UW lock has symbols or Es/N0: %s", name));
    if (!BuildEsn0 && r.esn0() != 0)
      tb_error($sformatf("Es/N0 in a build without the estimator: %s", name));
    for (int unsigned n = 0; n < 8 * (r.words.size() - HeaderWords); n++) begin
      logic [3:0] nibble = r.words[HeaderWords+n/8][4*(n%8)+:4];
      if (n >= values && nibble != 4'h0)
        tb_error($sformatf("padding nibble %0d is %h: %s", n, nibble, name));
    end
    if (catchup_bound != 0 && r.catchup() > catchup_bound)
      tb_error(
          $sformatf(
          "catch-up of %0d samples above the bound of %0d: %s", r.catchup(), catchup_bound, name));
    if (r.catchup() > worst_catchup) worst_catchup = r.catchup();
  endfunction

  function automatic bit same_key(cbd_record a, cbd_record b);
    return a.words[2] == b.words[2] && a.words[3] == b.words[3] && a.words[4] == b.words[4] &&
        a.words[5] == b.words[5];
  endfunction

  // Header words 0 to 6 and every soft word; word 7 is checked against its bound alone
  function automatic void compare_records(cbd_record dut, cbd_record model);
    string header = "";
    int unsigned soft_words = 0;
    int first_soft = -1;
    for (int w = 0; w < dut.words.size() && w < model.words.size(); w++) begin
      if (w != 7 && dut.words[w] !== model.words[w]) begin
        if (w < HeaderWords) begin
          header = {
            header, $sformatf(" word %0d %08h (model %08h)", w, dut.words[w], model.words[w])
          };
        end else begin
          soft_words++;
          if (first_soft < 0) first_soft = w;
        end
      end
    end
    if (dut.words.size() != model.words.size() || header != "" || soft_words != 0) begin
      tb_error($sformatf(
               "record differs from the model:%s%s%s\n  dut   %s\n  model %s",
               dut.words.size() != model.words.size() ? $sformatf(
                   " length %0d (model %0d)", dut.words.size(), model.words.size()
               ) : "",
               header,
               soft_words != 0 ? $sformatf(
                   " %0d soft words, first word %0d %08h (model %08h)",
                   soft_words,
                   first_soft,
                   dut.words[first_soft],
                   model.words[first_soft]
               ) : "",
               dut.describe(),
               model.describe()
               ));
    end
    records_matched++;
  endfunction

  // Pairs records with equal timestamp and frequency, preferring the same context
  function automatic void match_records();
    int d = 0;
    while (d < dut_unmatched.size()) begin
      int found = -1;
      for (int m = 0; m < model_unmatched.size(); m++) begin
        if (same_key(dut_unmatched[d], model_unmatched[m])) begin
          if (found < 0 || model_unmatched[m].ctx() == dut_unmatched[d].ctx()) found = m;
        end
      end
      if (found >= 0) begin
        compare_records(dut_unmatched[d], model_unmatched[found]);
        model_unmatched.delete(found);
        dut_unmatched.delete(d);
      end else begin
        d++;
      end
    end
  endfunction

  function automatic void collect_model_records();
    bit any = 1'b0;
    while (cbd_model_record_count() > 0) begin
      cbd_record r = new;
      int len = cbd_model_record_len(0);
      for (int w = 0; w < len; w++) r.words.push_back(cbd_model_record_word(0, w));
      cbd_model_record_pop();
      r.end_cycle = cycle;
      r.stamp = sample_count;
      model_records++;
      model_sent.push_back(r);
      model_unmatched.push_back(r);
      any = 1'b1;
    end
    if (any && dut_unmatched.size() > 0) match_records();
  endfunction

  // Leftovers are paired by frequency, or else by context, to show how they differ
  function automatic void report_unmatched(string when);
    foreach (dut_unmatched[d]) begin
      int near = -1;
      foreach (model_unmatched[m]) begin
        if (model_unmatched[m].frequency() == dut_unmatched[d].frequency()) near = m;
        else if (near < 0 && model_unmatched[m].ctx() == dut_unmatched[d].ctx()) near = m;
      end
      if (near >= 0) begin
        tb_error($sformatf(
                 "%s: record with no model record of the same timestamp and frequency", when));
        compare_records(dut_unmatched[d], model_unmatched[near]);
        records_matched--;
        model_unmatched.delete(near);
      end else begin
        tb_error($sformatf(
                 "%s: record without a model record: %s", when, dut_unmatched[d].describe()));
      end
    end
    foreach (model_unmatched[m]) begin
      tb_error($sformatf(
               "%s: model record the block did not send: %s", when, model_unmatched[m].describe()));
    end
    dut_unmatched.delete();
    model_unmatched.delete();
  endfunction

  // OVERRUN

  // The model runs every burst to its end, because the abort point depends on the cycle timing. An
  // OVERRUN record must equal the record the model's context would send after some number of jobs,
  // and its context is then ended in the model, whose own record of the burst is dropped.
  bit overrun_check_on;
  int unsigned overrun_records;
  int unsigned overrun_model_dropped;  // model records of bursts the block ended as OVERRUN

  function automatic bit overrun_point_equal(cbd_record r, int ctx, int point);
    if (r.words.size() != cbd_model_overrun_len(ctx, point)) return 1'b0;
    foreach (r.words[w])
      if (w != 7 && r.words[w] !== 32'(cbd_model_overrun_word(ctx, point, w))) return 1'b0;
    return 1'b1;
  endfunction

  function automatic cbd_record overrun_point_record(int ctx, int point);
    cbd_record r = new;
    for (int w = 0; w < cbd_model_overrun_len(ctx, point); w++)
      r.words.push_back(cbd_model_overrun_word(ctx, point, w));
    return r;
  endfunction

  // The record must be the model's after as many jobs as passed the front before the first abort
  // or void job of the context, and that job's abort point must have been reached when it passed.
  // The netlist runs cannot see the front, so they take the fewest jobs that give the record and
  // the sample count at its last word, which is the weakest test the record allows.
  function automatic void check_overrun(cbd_record r);
    int ctx = int'(r.ctx());
    int points;
    int jobs = -1;
    longint start;
    longint stamp = front_overrun_seen[ctx] ? front_overrun_stamp[ctx] : r.stamp;
    collect_model_records();
    points = cbd_model_overrun_points(ctx);
    start = cbd_model_context_start(ctx);
    if (front_overrun_seen[ctx]) begin
      if (int'(front_overrun_jobs[ctx]) < points && overrun_point_equal(r, ctx, int'(front_overrun_jobs[ctx])))
        jobs = int'(front_overrun_jobs[ctx]);
    end else begin
      for (int p = 0; p < points && jobs < 0; p++) if (overrun_point_equal(r, ctx, p)) jobs = p;
    end
    if (jobs < 0) begin
      int near = points - 1;
      for (int p = points - 1; p >= 0; p--)
        if (cbd_model_overrun_word(ctx, p, 1) == int'(r.words[1])) near = p;
      if (near >= 0) begin
        cbd_record model;
        if (front_overrun_seen[ctx] && int'(front_overrun_jobs[ctx]) < points)
          near = int'(front_overrun_jobs[ctx]);
        model = overrun_point_record(ctx, near);
        tb_error($sformatf(
                 "OVERRUN record differs from the model's record of context %0d after %0d jobs (%0d jobs passed the front, %0d points)\n  dut   %s\n  model %s",
                 ctx,
                 near,
                 front_overrun_seen[ctx] ? int'(front_overrun_jobs[ctx]) : -1,
                 points,
                 r.describe(),
                 model.describe()
                 ));
      end else begin
        tb_error($sformatf("OVERRUN record of a context the model does not hold: %s", r.describe()));
      end
    end else begin
      longint abort_point = start + 64 * longint'(jobs) + longint'(RingDepth) - 64;
      if (abort_point > stamp)
        tb_error($sformatf(
                 "OVERRUN after %0d jobs of a burst from sample %0d, whose abort point %0d was not reached at sample %0d: %s",
                 jobs,
                 start,
                 abort_point,
                 stamp,
                 r.describe()
                 ));
      tb_info($sformatf(
              "OVERRUN of context %0d after %0d of the model's jobs, from sample %0d, %0d samples past the abort point",
              ctx, jobs, start, stamp - abort_point));
    end
    for (int m = 0; m < model_unmatched.size(); m++) begin
      if (model_unmatched[m].ctx() == r.ctx()) begin
        tb_info($sformatf("model record dropped for the OVERRUN: %s", model_unmatched[m].describe()));
        model_unmatched.delete(m);
        overrun_model_dropped++;
        break;
      end
    end
    cbd_model_overrun(ctx);
    overrun_records++;
  endfunction

  function automatic void finish_record();
    int unsigned ctx = current.ctx();
    bit overran = overrun_check_on && current.status() == RecordOverrun;
    current.end_cycle = cycle;
    current.stamp = sample_count;
    if (overran) check_overrun(current);
    cbd_model_release(int'(ctx), sample_count);
    if (busy_check_on && !busy_seen[ctx])
      tb_error(
          $sformatf(
          "record of context %0d without an allocation seen in BUSY: %s", ctx, current.describe()));
    busy_seen[ctx] = 1'b0;
    release_cycle[ctx] = cycle;
    check_record_format(current);
    truth_check(current);
    tb_info($sformatf(
            "record %0d: %s catch-up %0d", dut_records.size(), current.describe(), current.catchup()
            ));
    dut_records.push_back(current);
    if (!overran) begin
      dut_unmatched.push_back(current);
      match_records();
    end
    current = null;
  endfunction

  function automatic void sink_word();
    int unsigned index;
    if (current == null) begin
      current = new;
      current_words = 0;
      current_tlast_missing = 1'b0;
    end
    current.words.push_back(m_axis_tdata);
    index = current.words.size() - 1;
    if (index == 1) current_words = record_words(current.mode(), current.symbols());
    if (m_axis_tlast) begin
      if (index < 1 || index + 1 != current_words)
        tb_error($sformatf(
                 "tlast on word %0d, expected on word %0d: %08h %08h",
                 index,
                 current_words - 1,
                 current.words[0],
                 index >= 1 ? current.words[1] : 0
                 ));
      finish_record();
    end else if (index >= 1 && index + 1 == current_words) begin
      current_tlast_missing = 1'b1;
      tb_error($sformatf(
               "tlast missing on word %0d: %08h %08h", index, current.words[0], current.words[1]));
    end
  endfunction

  // GROUND TRUTH

  bit truth_check_on;  // the decided payload of an OK record must equal the transmitted bits
  real burst_frequency[$];  // by channel burst index
  real burst_ramp[$];
  int unsigned truth_bit_errors;

  // The channel burst a record belongs to: same mode and rate, timestamp within half a symbol and
  // frequency within 600 Hz plus the burst's ramp over its length
  function automatic int burst_of_record(cbd_record r);
    int  best = -1;
    real best_distance = 0.0;
    if (chan < 0) return -1;
    for (int b = 0; b < cbd_chan_num_bursts(chan); b++) begin
      real sps = real'(SampleRate) / real'(cbd_chan_burst_rate(chan, b));
      real distance = r.timestamp() - (cbd_chan_burst_uw_pos(chan, b) - real'(chan_offset));
      real offset = hz_of_word(r.frequency()) - burst_frequency[b];
      real span = real'(cbd_chan_burst_end(
          chan, b
      ) - cbd_chan_burst_start(
          chan, b
      )) / real'(SampleRate);
      real allowed = 600.0 + (burst_ramp[b] < 0 ? -burst_ramp[b] : burst_ramp[b]) * span;
      if (distance < 0) distance = -distance;
      if (offset < 0) offset = -offset;
      if (cbd_chan_burst_mode(
              chan, b
          ) == int'(r.mode()) && (cbd_chan_burst_rate(
              chan, b
          ) == 4800) == (r.rate() == 1) && distance < sps / 2 && offset < allowed &&
              (best < 0 || distance < best_distance)) begin
        best = b;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  // Decided bits of data symbols first to first + count - 1 against the transmitted ones
  function automatic int unsigned payload_errors(cbd_record r, int b, int unsigned first,
                                                 int unsigned count);
    int unsigned bits_per_symbol = r.mode() == 0 ? 1 : 2;
    int unsigned wrong = 0;
    for (int unsigned k = first * bits_per_symbol; k < (first + count) * bits_per_symbol; k++) begin
      int value = r.soft_value(k);
      int sent = cbd_chan_burst_bit(chan, b, int'(k));
      if ((value < 0) != (sent == 1)) wrong++;
    end
    return wrong;
  endfunction

  function automatic void truth_check(cbd_record r);
    int b;
    int unsigned length;
    int unsigned wrong;
    if (!truth_check_on || r.status() != RecordOk) return;
    b = burst_of_record(r);
    if (b < 0) begin
      tb_error($sformatf("OK record matches no transmitted burst: %s", r.describe()));
      return;
    end
    length = cbd_chan_burst_nbits(chan, b) / (r.mode() == 0 ? 1 : 2);
    if (r.symbols() != length) begin
      tb_error($sformatf(
               "burst %0d sent %0d data symbols, record holds %0d: %s",
               b,
               length,
               r.symbols(),
               r.describe()
               ));
      return;
    end
    wrong = payload_errors(r, b, 0, length);
    truth_bit_errors += wrong;
    tb_info($sformatf(
            "burst %0d: timestamp %.3f samples from the UW centre, %0d bit errors",
            b,
            r.timestamp() - (cbd_chan_burst_uw_pos(
                chan, b
            ) - real'(chan_offset)),
            wrong
            ));
    if (wrong != 0)
      tb_error($sformatf(
               "burst %0d: %0d of %0d payload bits wrong: %s",
               b,
               wrong,
               cbd_chan_burst_nbits(
                   chan, b
               ),
               r.describe()
               ));
  endfunction

  // APB DRIVER

  bit apb_locked;
  bit apb_done;
  logic [31:0] apb_rdata;
  bit apb_err;
  bit compare_timed_reads;  // timed registers are compared with the model only at quiescence
  longint unsigned apb_complete_cycle;  // edge that completed the last transfer

  // Completion of a transfer, with the model's view of it
  function automatic void apb_complete(bit sample_now);
    int model_err;
    int model_data;
    bit in_tick = sample_now && sample_count % FrameStep == FrameStep - 1 && sample_count >= 255;
    apb_rdata = prdata;
    apb_err   = pslverr;
    apb_done  = 1'b1;
    apb_complete_cycle = cycle;
    if (pwrite) begin
      model_err = cbd_model_apb_write_strb(int'(paddr), int'(pwdata), int'(pstrb), sample_count,
                                           int'(in_tick));
      if ({paddr[11:2], 2'b00} == RegCntClear && pwdata[0] && !pslverr) begin
        worst_catchup = 0;
        fast_source   = 1'b0;
      end
      if (pslverr !== (model_err != 0))
        tb_error($sformatf(
                 "write of %08h to %03h strobes %h: pslverr %b, model %0d",
                 pwdata,
                 paddr,
                 pstrb,
                 pslverr,
                 model_err
                 ));
    end else begin
      model_data = cbd_model_apb_read(int'(paddr), model_err);
      if (pslverr !== (model_err != 0)) begin
        tb_error($sformatf("read of %03h: pslverr %b, model %0d", paddr, pslverr, model_err));
      end else if (!pslverr && (!timed_register(
              paddr
          ) || compare_timed_reads) && ((prdata ^ model_data) & cbd_model_read_mask(
              int'(paddr)
          )) != 0) begin
        tb_error($sformatf(
                 "read of %03h gave %08h, model %08h (mask %08h)",
                 paddr,
                 prdata,
                 model_data,
                 cbd_model_read_mask(
                     int'(paddr)
                 )
                 ));
      end
    end
  endfunction

  task automatic apb_lock();
    while (apb_locked) @(negedge clk);
    apb_locked = 1'b1;
  endtask

  task automatic apb_unlock();
    apb_locked = 1'b0;
  endtask

  // One transfer from the next falling edge, with the lock held. A reset cuts it short.
  task automatic apb_transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                              output logic [31:0] rdata, output bit err, output bit aborted);
    int unsigned waits = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : apb_random.word();
    pstrb = write ? strb : 4'h0;
    pprot = 3'(apb_random.word());
    apb_done = 1'b0;
    @(negedge clk);
    penable = rst_n;
    while (rst_n && !apb_done) begin
      @(negedge clk);
      waits++;
      if (waits == 64)
        tb_error($sformatf("APB transfer to %03h has no pready after 64 cycles", addr));
    end
    aborted = !apb_done;
    rdata = apb_rdata;
    err = apb_err;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, output bit err);
    logic [31:0] unused;
    bit aborted;
    apb_lock();
    apb_transfer(1'b1, addr, data, strb, unused, err, aborted);
    apb_unlock();
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output bit err);
    bit aborted;
    apb_lock();
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, err, aborted);
    apb_unlock();
  endtask

  // A write or read that must succeed
  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    bit err;
    apb_write(addr, data, 4'hF, err);
    if (err) tb_error($sformatf("write of %08h to %03h ended with pslverr", data, addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_read(addr, data, err);
    if (err) tb_error($sformatf("read of %03h ended with pslverr", addr));
  endtask

  // ACTIVITY DUMP

  // +VCD=file dumps the block for the power flow over +VCD_SAMPLES samples from sample +VCD_FROM.
  // With +VCD_BUSY=n the window opens +VCD_FROM samples after the first BUSY poll that finds at
  // least n contexts busy. The dump opens and closes on a rising edge, so the window is a whole
  // number of cycles. With +VCD_STOP the run ends once the window has closed and a record has
  // matched the model since it opened, and fails unless every record sent so far matched a model
  // record and no error was seen. Such a run does not pass the test.
  int unsigned dump_busy;
  longint dump_busy_sample = -1;
  int unsigned dump_matched_at_open;

  initial begin : activity_dump
    string  file;
    longint from;
    longint samples;
    longint stop;
    from = 0;
    samples = 0;
    dump_stop = $test$plusargs("VCD_STOP");
    if ($value$plusargs("VCD=%s", file)) begin
      void'($value$plusargs("VCD_FROM=%d", from));
      void'($value$plusargs("VCD_SAMPLES=%d", samples));
      if (!$value$plusargs("VCD_BUSY=%d", dump_busy)) dump_busy_sample = 0;
      if (samples <= 0) $fatal(1, "tb_cbd_top: +VCD needs +VCD_SAMPLES above zero");
      wait (test_name != "" && dump_busy_sample >= 0);
      from += dump_busy_sample;
      stop = from + samples;
      while (!out_of_reset || sample_count < from) @(posedge clk);
      $dumpfile(file);
`ifdef CBD_GATE_LEVEL
      // Top level, units and the pins of their cells, without the scopes inside the macro models
      $dumpvars(3, u_dut);
`else
      $dumpvars(0, u_dut);
`endif
      dump_matched_at_open = records_matched;
      tb_info($sformatf("activity dump opens at sample %0d, cycle %0d", sample_count, cycle));
      while (sample_count < stop) @(posedge clk);
      $dumpoff;
      $dumpflush;
      tb_info($sformatf("activity dump closes at sample %0d, cycle %0d, %0d records matched in it",
                        sample_count, cycle, records_matched - dump_matched_at_open));
      if (dump_stop) begin
        while (records_matched == dump_matched_at_open) @(posedge clk);
        stop_after_dump();
      end
    end
  end

  function automatic void stop_after_dump();
    collect_model_records();
    if (dut_unmatched.size() != 0)
      tb_error($sformatf("%0d records without a model record at the end of the dump",
                         dut_unmatched.size()));
    tb_info($sformatf(
            "stopped after the activity dump at sample %0d, cycle %0d: %0d records, %0d matched with the model (%0d since the dump opened), %0d model records pending, %0d errors",
            sample_count,
            cycle,
            dut_records.size(),
            records_matched,
            records_matched - dump_matched_at_open,
            model_unmatched.size(),
            errors
            ));
    if (errors != 0)
      $fatal(1, "tb_cbd_top: %s: FAILED before the end of the activity dump with %0d errors",
             test_name, errors);
    $finish;
  endfunction

  // BUSY POLL

  // Every context with a record must have been seen in BUSY since its previous release
  initial begin : busy_poll
    longint next_poll;
    next_poll = 0;
    forever begin
      @(negedge clk);
      if (sample_count < next_poll - FrameStep) next_poll = 0;
      if (busy_check_on && out_of_reset && sample_count >= next_poll && !apb_locked) begin
        logic [31:0] value;
        bit err;
        bit aborted;
        next_poll = sample_count + FrameStep;
        apb_lock();
        apb_transfer(1'b0, RegBusy, 32'h0, 4'h0, value, err, aborted);
        apb_unlock();
        if (!aborted && !err) begin
          for (int c = 0; c < 32; c++) begin
            if (value[c] && cycle > release_cycle[c] + ReleaseSettle) busy_seen[c] = 1'b1;
          end
          if (dump_busy_sample < 0 && $countones(value) >= dump_busy)
            dump_busy_sample = sample_count;
        end
      end
    end
  end

  // MONITOR

  // In each cycle the model sees writes and releases before the sample accepted in that cycle,
  // because their stamps count only the samples accepted before it.
  always @(posedge clk) begin : monitor
    bit sample_now;
    cycle++;
    if (cycle > watchdog_cycles) begin
      $fatal(1, "tb_cbd_top: %s: watchdog, %0d cycles without finishing", test_name, cycle);
    end
    sample_now = rst_n && s_axis_tvalid && s_axis_tready;
    if (!rst_n) out_of_reset_seen = 1'b0;
    if (out_of_reset && !out_of_reset_seen) begin
      out_of_reset_seen = 1'b1;
      first_ready_cycle = cycle;
      first_ready_tready = m_axis_tready;
    end
    if (rst_n && psel && penable && pready) apb_complete(sample_now);
    if (rst_n && m_axis_tvalid && m_axis_tready) sink_word();
    if (sample_now) begin
      cbd_model_sample(int'($signed(s_axis_tdata[11:0])), int'($signed(s_axis_tdata[27:16])));
      if (sample_count == 0) begin
        chan_offset = source_chan_index;
        first_sample_cycle = cycle;
      end
      sample_count++;
      last_sample_cycle = cycle;
      source_taken = 1'b1;
      collect_model_records();
    end
  end

  // Control outputs just before the first reset, for the random-start test
  logic [4:0] outputs_at_start;

  initial begin : start_outputs
    #(ClockPeriod / 32);
    outputs_at_start = {s_axis_tready, m_axis_tvalid, pready, pslverr, irq};
  end

  // PORT ASSERTIONS

  in_reset_quiet_a :
  assert property (@(posedge clk) !out_of_reset |-> !s_axis_tready && !m_axis_tvalid && !pready && !irq)
  else tb_error("a port is active while the block is in reset");

  sample_ready_a :
  assert property (@(posedge clk) out_of_reset |-> s_axis_tready)
  else tb_error("s_axis_tready_o low outside reset");

  apb_zero_wait_a :
  assert property (@(posedge clk) out_of_reset && psel && penable |-> pready)
  else tb_error("pready_o low in an access phase");

  // Every control output is 0 or 1 in every cycle outside reset, whatever the start state
  longint unsigned control_known_cycles;

  control_known_a :
  assert property (@(posedge clk) out_of_reset |-> !$isunknown(
      {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq}
  ))
  else
    tb_error($sformatf(
             "control output unknown: s_axis_tready %b, m_axis_tvalid %b, m_axis_tlast %b, pready %b, pslverr %b, irq %b",
             s_axis_tready,
             m_axis_tvalid,
             m_axis_tlast,
             pready,
             pslverr,
             irq
             ));

  always @(posedge clk) begin
    if (out_of_reset) control_known_cycles++;
  end

  apb_known_a :
  assert property (@(posedge clk) out_of_reset && psel && penable |-> !$isunknown(
      {prdata, pslverr}
  ))
  else tb_error("prdata_o or pslverr_o unknown in an access phase");

  // A reset pulse can fall between two edges, so the first-cycle bookkeeping restarts here too
  always @(negedge rst_n) out_of_reset_seen = 1'b0;

  // The reset is asynchronous, so the ports must be quiet before the next clock edge
  always @(negedge rst_n) begin
    #(ClockPeriod / 8);
    if (!rst_n && (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0))
      tb_error("ports not quiet before the first clock edge of reset");
  end

  // RESET

  // Ends the bookkeeping of the run before a reset. A record cut by reset is lost, and so are the
  // model's records of bursts the block had not finished.
  function automatic void cut_by_reset();
    if (dut_unmatched.size() > 0) report_unmatched("before reset");
    model_records_cut += model_unmatched.size();
    model_unmatched.delete();
    current = null;
    busy_seen = '0;
    worst_catchup = 0;
    fast_source = 1'b0;
    sample_count = 0;
  endfunction

  // Asserts rst_n a given time after a falling edge and holds it for the given cycles
  task automatic reset_block(int unsigned cycles, realtime offset = 0.0);
    @(negedge clk);
    // verilator lint_off ZERODLY
    #(offset);
    // verilator lint_on ZERODLY
    collect_model_records();
    cut_by_reset();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    cbd_model_reset(int'(BuildQpsk), int'(BuildEsn0));
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Waits until the block is out of reset, at a falling edge
  task automatic wait_out_of_reset();
    while (!out_of_reset) @(negedge clk);
  endtask

  // CONFIGURATION

  task automatic set_segment(int n, real low_hz, real high_hz, int mode, int rate, int payload,
                             bit enable = 1'b1);
    reg_write(RegSegLow + 12'(16 * n), tone_of_hz(low_hz));
    reg_write(RegSegHigh + 12'(16 * n), tone_of_hz(high_hz));
    reg_write(RegSegCfg + 12'(16 * n), {4'h0, 12'(payload), 12'h0, rate == 4800, 2'(mode), enable});
  endtask

  task automatic commit_segments();
    reg_write(RegSegCommit, 32'h1);
  endtask

  task automatic set_ctrl(bit scanner, bit allocation);
    reg_write(RegCtrl, {30'h0, allocation, scanner});
  endtask

  function automatic int add_burst(int mode, int rate, longint start, real frequency, int payload,
                                   real ebn0 = 25.0, real timing = 0.0, real ppm = 0.0,
                                   real ramp = 0.0, real phase = 0.0, int uw = 0, int pilot = 0,
                                   int stop = -1);
    int b = cbd_chan_add_burst(
        chan, mode, rate, start, timing, ppm, frequency, ramp, phase, ebn0, payload, uw, pilot, stop
    );
    if (b < 0) $fatal(1, "tb_cbd_top: channel refused burst at %0d", start);
    burst_frequency.push_back(frequency);
    burst_ramp.push_back(ramp);
    tb_info($sformatf(
            "burst %0d: mode %0d, %0d baud, start %0d, %.1f Hz, %0d symbols, Eb/N0 %.1f dB, timing %.2f, %.1f ppm, %.1f Hz/s, phase %.1f, samples %0d to %0d",
            b,
            mode,
            rate,
            start,
            frequency,
            payload,
            ebn0,
            timing,
            ppm,
            ramp,
            phase,
            cbd_chan_burst_start(
                chan, b
            ),
            cbd_chan_burst_end(
                chan, b
            )
            ));
    return b;
  endfunction

  // RUNNING

  // The catch-up bound holds at the nominal rate only
  function automatic void set_spacing(int unsigned spacing, int unsigned jitter = 0);
    source_spacing = spacing;
    source_jitter  = jitter;
    catchup_bound  = spacing >= NominalSpacing ? CatchupBoundNominal : 0;
  endfunction

  task automatic wait_samples(longint count);
    source_on = 1'b1;
    while (sample_count < count) @(negedge clk);
  endtask

  task automatic wait_cycles(longint unsigned count);
    for (longint unsigned n = 0; n < count; n++) @(negedge clk);
  endtask

  // Starts the test: seeds, channel and reset. With first_cycle set the APB lock is held and the
  // source is on when reset ends, so the caller can set up a transfer in the first cycle.
  task automatic begin_test(string seed_name, real sigma, longint unsigned cycles,
                            bit first_cycle = 1'b0);
    tb_info($sformatf(
            "test %s, seed name %s, noise sigma %.1f, watchdog %0d cycles",
            test_name,
            seed_name,
            sigma,
            cycles
            ));
    test_random = new(seed_name);
    source_random = new({seed_name, "_source"});
    sink_random = new({seed_name, "_sink"});
    apb_random = new({seed_name, "_apb"});
    watchdog_cycles = cycle + cycles;
    if (chan >= 0) cbd_chan_free(chan);
    chan = cbd_chan_new(seed_name, sigma);
    burst_frequency.delete();
    burst_ramp.delete();
    if (chan < 0) $fatal(1, "tb_cbd_top: no channel");
    source_on = 1'b0;
    if (first_cycle) apb_lock();
    reset_block(4);
    source_pending = 1'b0;
    if (first_cycle) source_on = 1'b1;
    else wait_out_of_reset();
  endtask

  // QUIESCENCE

  int unsigned quiet_checks;

  // Snapshot of the timed registers, the counters first
  task automatic read_timed(output logic [31:0] values[Counters+4]);
    for (int n = 0; n < Counters; n++) reg_read(RegCntPeaks + 12'(4 * n), values[n]);
    reg_read(RegBusy, values[Counters]);
    reg_read(RegStatus, values[Counters+1]);
    reg_read(RegIrqStatus, values[Counters+2]);
    values[Counters+3] = 32'(irq);
  endtask

  function automatic logic [11:0] timed_address(int n);
    if (n < Counters) return RegCntPeaks + 12'(4 * n);
    return n == Counters ? RegBusy : n == Counters + 1 ? RegStatus : RegIrqStatus;
  endfunction

  function automatic string timed_name(int n);
    if (n < Counters) return counter_name(n);
    return n == Counters ? "BUSY" : n == Counters + 1 ? "STATUS" : n == Counters + 2 ? "IRQ_STATUS" : "irq_o";
  endfunction

  // Differences from the model, reported when report is set
  function automatic int unsigned model_differences(logic [31:0] values[Counters+4], bit report);
    int unsigned count = 0;
    for (int n = 0; n < Counters + 4; n++) begin
      logic [31:0] expected;
      logic [31:0] mask = '1;
      int unused;
      if (n == Counters + 3) begin
        expected = cbd_model_irq();
      end else if (n == Counters - 1) begin
        expected = worst_catchup;
      end else begin
        expected = cbd_model_apb_read(int'(timed_address(n)), unused);
        mask = cbd_model_read_mask(int'(timed_address(n)));
      end
      if (((values[n] ^ expected) & mask) != 0) begin
        count++;
        if (report)
          tb_error($sformatf(
                   "at quiescence %s is %0d (%08h), model %0d (%08h, mask %08h)",
                   timed_name(
                       n
                   ),
                   values[n],
                   values[n],
                   expected,
                   expected,
                   mask
                   ));
      end
    end
    if (dut_unmatched.size() > 0 || model_unmatched.size() > 0 || current != null || m_axis_tvalid)
      count++;
    return count;
  endfunction

  // Stops the stream, waits until the block agrees with the model and checks the invariants. The
  // wait ends early once the block has settled elsewhere: no record pending, every busy context at
  // the live edge and the same snapshot over several polls.
  task automatic quiesce(longint unsigned limit = 3_000_000);
    localparam int unsigned SettledPolls = 6;
    logic [31:0] values[Counters+4];
    logic [31:0] previous[Counters+4];
    logic [31:0] live;
    longint unsigned start = cycle;
    bit agreed = 1'b0;
    int unsigned unchanged = 0;
    int unsigned records;

    source_on = 1'b0;
    while (s_axis_tvalid) @(negedge clk);
    cbd_model_flush();
    collect_model_records();

    while (!agreed && cycle - start < limit && unchanged < SettledPolls) begin
      wait_cycles(PollCycles);
      collect_model_records();
      previous = values;
      read_timed(values);
      reg_read(RegLive, live);
      agreed = model_differences(values, 1'b0) == 0;
      if (values == previous && (values[Counters] & ~live) == 0 && !values[Counters+1][1] &&
          current == null && !m_axis_tvalid)
        unchanged++;
      else unchanged = 0;
    end
    if (agreed) begin
      wait_cycles(2 * PollCycles);
      collect_model_records();
      read_timed(values);
    end else begin
      tb_error($sformatf(
               "no agreement with the model %0d cycles after stopping the stream", cycle - start));
    end
    void'(model_differences(values, 1'b1));
    report_unmatched("at quiescence");

    records = values[5] + values[6] + values[7] + values[8];
    if (values[1] != records + values[4] + $countones(values[Counters]))
      tb_error($sformatf(
               "CNT_DETECT %0d is not records %0d + CNT_DROP %0d + busy %0d",
               values[1],
               records,
               values[4],
               $countones(
                   values[Counters]
               )
               ));
    if (!fast_source && values[13] != 0)
      tb_error($sformatf("CNT_SCAN_LATE is %0d at the guaranteed scanner rate", values[13]));
    if (cbd_model_errors() != 0)
      tb_error($sformatf(
               "model reports %0d errors, first: %s", cbd_model_errors(), cbd_model_error_text()));
    quiet_checks++;
    tb_info($sformatf(
            "quiescent after %0d cycles: %0d detections, %0d records, %0d drops, busy %08h, %0d frames",
            cycle - start,
            values[1],
            records,
            values[4],
            values[Counters],
            values[14]
            ));
  endtask

  // Counter values at the last quiescence, for the tests
  task automatic read_counter(logic [11:0] addr, output logic [31:0] value);
    reg_read(addr, value);
  endtask

  // Every word of every record in the order sent, for the comparison of two runs
  function automatic void record_digest();
    longint unsigned digest = 0;
    foreach (dut_records[r])
      foreach (dut_records[r].words[w]) digest = digest * 1_000_003 + 64'(dut_records[r].words[w]);
    tb_info($sformatf("record digest %016h over %0d records", digest, dut_records.size()));
  endfunction

  task automatic finish_test();
    quiesce();
    report_domains("over the test");
    tb_info($sformatf(
            "test %s: %0d cycles, %0d samples, %0d records, %0d matched with the model, %0d model records cut by reset, worst catch-up %0d (bound %0d), %0d payload bit errors, %0d errors",
            test_name,
            cycle,
            sample_count,
            dut_records.size(),
            records_matched,
            model_records_cut,
            worst_catchup,
            catchup_bound,
            truth_bit_errors,
            errors
            ));
    if (records_matched == 0 && dut_records.size() == 0 && expect_records)
      tb_error("no record was sent");
    record_digest();
    if (errors != 0) $fatal(1, "tb_cbd_top: %s: FAILED with %0d errors", test_name, errors);
    $display("tb_cbd_top: %s: PASSED", test_name);
    $finish;
  endtask

  // TESTS

  `include "cbd_tests.svh"

  initial begin : run
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "tb_cbd_top: no +TEST given");
`ifdef CBD_NO_QPSK
    if (BuildQpsk) $fatal(1, "tb_cbd_top: CBD_NO_QPSK is defined but the configuration has QPSK");
`endif
`ifdef CBD_NO_ESN0
    if (BuildEsn0) $fatal(1, "tb_cbd_top: CBD_NO_ESN0 is defined but the configuration has Es/N0");
`endif
    tb_info($sformatf("build with QPSK %b, with Es/N0 %b", BuildQpsk, BuildEsn0));
    // Open runs pass every clock edge to every domain and bank, so a result that rests on a gate
    // shows as a mismatch. The bank hold checks are built only with CBD_GATES_OPEN.
`ifdef CBD_GATES_OPEN
    gates_open = 1'b1;
`endif
    if ($test$plusargs("GATES_OPEN")) gates_open = 1'b1;
    if (gates_open) begin
`ifdef CBD_GATE_LEVEL
      $fatal(1, "tb_cbd_top: the netlist has no test enable net to force");
`elsif CBD_TB_COVER
      // With a force anywhere in the model Verilator reads the test enable of every clock gate
      // through its force logic, which made each coverage run about a tenth slower
      $fatal(1, "tb_cbd_top: the coverage build does not force the test enable");
`else
      force u_dut.gate_test_en = 1'b1;
`endif
      tb_info("every clock gate forced open");
    end
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    test_random = new(test_name);
    source_random = new({test_name, "_source"});
    sink_random = new({test_name, "_sink"});
    apb_random = new({test_name, "_apb"});
    #(ClockPeriod / 16) rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    s_axis_tdata = '0;
    m_axis_tready = 1'b1;
    run_test(test_name);
    finish_test();
  end

endmodule
