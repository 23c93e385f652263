// Self-checking testbench for the sample ring, one directed test per +test= name.

module tb_cbd_sample_ring;

  timeunit 1ns; timeprecision 1ps;

  import cbd_pkg::*;

  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned Depth = DefaultCfg.ring_depth;
  localparam int unsigned Clients = 2;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxWait = 64;  // cycles a response may trail its grant

  typedef enum int {
    Scan  = 0,
    Fetch = 1
  } client_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = !clk;

  // DUT

  logic                   s_valid;
  logic                   s_ready;
  logic      [      31:0] s_data;
  logic      [CountW-1:0] count;
  logic                   tick;
  logic      [FrameW-1:0] frame;
  logic                   req_valid[Clients];
  logic                   req_ready[Clients];
  ring_req_t              req      [Clients];
  logic                   rsp_valid[Clients];
  ring_rsp_t              rsp      [Clients];

  cbd_sample_ring u_dut (
      .clk_i            (clk),
      .test_en_i        (1'b0),
      .rst_ni           (rst_n),
      .s_axis_tvalid_i  (s_valid),
      .s_axis_tready_o  (s_ready),
      .s_axis_tdata_i   (s_data),
      .count_o          (count),
      .tick_o           (tick),
      .tick_due_o       (),
      .frame_o          (frame),
      .scan_req_valid_i (req_valid[Scan]),
      .scan_req_ready_o (req_ready[Scan]),
      .scan_req_i       (req[Scan]),
      .scan_rsp_valid_o (rsp_valid[Scan]),
      .scan_rsp_o       (rsp[Scan]),
      .fetch_req_valid_i(req_valid[Fetch]),
      .fetch_req_ready_o(req_ready[Fetch]),
      .fetch_req_i      (req[Fetch]),
      .fetch_rsp_valid_o(rsp_valid[Fetch]),
      .fetch_rsp_o      (rsp[Fetch])
  );

  // SAMPLE VALUES

  // Sample j is a hash of j, so any sample can be predicted without storing the stream
  function automatic sample_t sample_of(longint unsigned j);
    logic [63:0] h;
    h = (j + 64'd1) * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    return sample_t'(h[40+:24]);
  endfunction

  function automatic logic [31:0] word_of(longint unsigned j, logic [7:0] junk);
    sample_t s;
    s = sample_of(j);
    return {junk[7:4], s.q, junk[3:0], s.i};
  endfunction

  // Newest sample at the address of index, among the first count samples
  function automatic longint unsigned resident(longint unsigned index, longint unsigned count);
    return index + longint'(Depth) * ((count - 1 - index) / Depth);
  endfunction

  // INPUT DRIVER

  int input_gap = -1;  // idle cycles between samples, -1 stops the input
  longint unsigned sent = 0;  // samples accepted, as counted by the testbench
  longint unsigned input_limit = '1;

  initial begin
    int idle;
    idle = 0;
    s_valid = 1'b0;
    s_data = '0;
    forever begin
      @(negedge clk);
      // Outside reset every offered sample is taken at the next edge, so it is sample number sent
      if (input_gap >= 0 && sent < input_limit && idle == 0) begin
        s_valid = 1'b1;
        s_data = word_of(sent, 8'($urandom));
        idle = input_gap;
      end else begin
        s_valid = 1'b0;
        s_data  = $urandom;
        if (idle > 0) idle--;
      end
    end
  end

  // CLIENT DRIVERS

  // A request is raised only once its sample is counted, because the scanner and the front never
  // ask for a later one and the ring asserts that they do not.
  longint unsigned queue_index[Clients][$];
  int client_gap[Clients] = '{0, 0};

  for (genvar c = 0; c < Clients; c++) begin : g_client
    initial begin
      req_valid[c] = 1'b0;
      req[c] = '0;
      forever begin
        @(negedge clk);
        if (queue_index[c].size() > 0 && queue_index[c][0] < sent) begin
          req_valid[c] = 1'b1;
          req[c].index = queue_index[c].pop_front();
          do @(posedge clk); while (!req_ready[c]);
          @(negedge clk);
          req_valid[c] = 1'b0;
          req[c].index = {$urandom, $urandom};
          repeat (client_gap[c]) @(negedge clk);
        end
      end
    end
  end

  // SCOREBOARD

  typedef struct {
    longint unsigned index;
    longint unsigned cycle;
    sample_t sample;
    logic lapped;
  } expect_t;

  expect_t expected[Clients][$];
  longint unsigned cycle = 0;
  longint unsigned grants[Clients] = '{0, 0};
  longint unsigned responses[Clients] = '{0, 0};
  longint unsigned lapped_seen = 0;
  longint unsigned ticks_seen = 0;
  longint unsigned both_waiting = 0;
  longint unsigned blocked_by_write = 0;
  longint unsigned own_write_waits = 0;  // requests in the write cycle of their own sample
  int errors = 0;
  bit accepted_last = 1'b0;
  int last_grant = Fetch;

  task automatic fail(string message);
    errors++;
    $error("tb_cbd_sample_ring: cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (s_ready !== 1'b0) fail("tready high in reset");
      if (count !== '0) fail("count not zero in reset");
      if (rsp_valid[Scan] !== 1'b0 || rsp_valid[Fetch] !== 1'b0) fail("response in reset");
      accepted_last = 1'b0;
      sent = 0;
      foreach (expected[c]) expected[c].delete();
    end else begin
      if (s_ready !== 1'b1) fail("tready low outside reset");
      if (count !== sent) fail($sformatf("count %0d, expected %0d", count, sent));

      // Responses of earlier grants
      for (int c = 0; c < Clients; c++) begin
        if (rsp_valid[c]) begin
          expect_t e;
          responses[c]++;
          if (expected[c].size() == 0) begin
            fail($sformatf("client %0d response without a request", c));
          end else begin
            e = expected[c].pop_front();
            if (cycle - e.cycle > MaxWait) fail($sformatf("client %0d response late", c));
            if (rsp[c].sample !== e.sample || rsp[c].lapped !== e.lapped) begin
              fail($sformatf(
                   "client %0d index %0d: got %h lapped %b, expected %h lapped %b",
                   c,
                   e.index,
                   rsp[c].sample,
                   rsp[c].lapped,
                   e.sample,
                   e.lapped
                   ));
            end
            if (e.lapped) lapped_seen++;
          end
        end
      end

      // Grants against the count before this cycle's sample
      begin
        bit eligible[Clients];
        bit granted [Clients];
        for (int c = 0; c < Clients; c++) begin
          eligible[c] = req_valid[c] && (req[c].index < sent);
          granted[c]  = req_valid[c] && req_ready[c];
          if (granted[c]) begin
            expect_t e;
            grants[c]++;
            if (req[c].index >= sent)
              fail($sformatf("client %0d granted unwritten %0d", c, req[c].index));
            e.index  = req[c].index;
            e.cycle  = cycle;
            e.sample = sample_of(resident(req[c].index, sent));
            e.lapped = req[c].index + Depth < sent;
            expected[c].push_back(e);
          end
        end
        if (accepted_last && (granted[Scan] || granted[Fetch]))
          fail("read granted in a write cycle");
        if (accepted_last && (eligible[Scan] || eligible[Fetch])) blocked_by_write++;
        for (int c = 0; c < Clients; c++) begin
          if (req_valid[c] && req[c].index >= sent)
            fail($sformatf("client %0d asks for sample %0d at count %0d", c, req[c].index, sent));
          if (accepted_last && req_valid[c] && req[c].index == sent - 1) own_write_waits++;
        end
        if (!accepted_last && (eligible[Scan] || eligible[Fetch]) && !(granted[Scan] || granted[Fetch])) begin
          fail("free port left idle with a readable request");
        end
        if (!accepted_last && eligible[Scan] && eligible[Fetch]) begin
          both_waiting++;
          if (granted[last_grant]) fail("both clients waited and the same one was served twice");
        end
        if (granted[Scan]) last_grant = Scan;
        if (granted[Fetch]) last_grant = Fetch;
      end

      // Sample input and frame tick
      accepted_last = s_valid && s_ready;
      if (s_valid && s_ready) begin
        bit due;
        due = (sent >= 255) && (sent % 128 == 127);
        if (tick !== due) fail($sformatf("tick %b for sample %0d", tick, sent));
        if (due && frame !== FrameW'((sent - 255) / 128))
          fail($sformatf("frame %0d at sample %0d", frame, sent));
        if (due) ticks_seen++;
        sent++;
      end else if (tick !== 1'b0) begin
        fail("tick without a sample");
      end
    end
  end

  // HELPERS

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Waits settle one step past the edge, after the scoreboard has counted it
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_samples(longint unsigned n);
    while (sent < n) step();
  endtask

  task automatic drain();
    while (queue_index[Scan].size() > 0 || queue_index[Fetch].size() > 0 || req_valid[Scan] ||
           req_valid[Fetch]) begin
      step();
    end
    repeat (4) step();
    for (int c = 0; c < Clients; c++) begin
      if (expected[c].size() != 0)
        fail($sformatf("client %0d left %0d responses", c, expected[c].size()));
    end
  endtask

  task automatic stream(int gap, longint unsigned samples);
    input_limit = sent + samples;
    input_gap   = gap;
    wait_samples(input_limit);
    input_gap   = -1;
    input_limit = '1;
    step();
  endtask

  // TESTS

  task automatic test_reset();
    rst_n = 1'b0;
    input_gap = 0;  // valid offered all through reset
    repeat (8) @(posedge clk);
    // Released just after an edge, as the reset synchronizer does
    #1 rst_n = 1'b1;
    step();
    if (sent != 1) fail("sample offered in the first cycle after reset not accepted as sample 0");
    wait_samples(300);
    if (ticks_seen != 1) fail("no tick for frame 0");
    // Reset in the middle of the stream, away from a clock edge
    @(posedge clk);
    #3 rst_n = 1'b0;
    #1;
    if (s_ready !== 1'b0) fail("tready not low at once in reset");
    if (count !== '0) fail("count not cleared at once by reset");
    repeat (3) @(posedge clk);
    input_gap = -1;
    #1 rst_n = 1'b1;
    stream(0, 10);
    for (longint unsigned j = 0; j < 10; j++) queue_index[Scan].push_back(j);
    drain();
  endtask

  task automatic test_back_to_back();
    // A request is held through a stream of one sample per cycle and waits for its end
    queue_index[Fetch].push_back(0);
    stream(0, 20000);
    if (blocked_by_write < 19990)
      fail($sformatf("request blocked only %0d cycles", blocked_by_write));
    drain();
    // Whole ring read back, oldest resident sample first
    for (longint unsigned j = sent - Depth; j < sent; j++) queue_index[Scan].push_back(j);
    for (longint unsigned j = sent - Depth; j < sent; j += 97) queue_index[Fetch].push_back(j);
    drain();
    // Only the held request for sample 0, served after 20,000 samples, has been overwritten
    if (lapped_seen != 1) fail($sformatf("%0d lapped responses, expected 1", lapped_seen));
  endtask

  task automatic test_wrap();
    stream(1, Depth + 300);
    // Windows that straddle the address wrap, read while the input runs on
    input_gap = 5;
    for (longint unsigned j = Depth - 200; j < Depth + 200; j++) queue_index[Scan].push_back(j);
    for (longint unsigned j = Depth - 64; j < Depth + 64; j++) queue_index[Fetch].push_back(j);
    drain();
    input_gap = -1;
    stream(2, 2 * Depth);
    for (longint unsigned j = 3 * Depth - 128; j < 3 * Depth + 128; j++)
      queue_index[Fetch].push_back(j);
    drain();
  endtask

  task automatic test_race();
    int gaps[4] = '{0, 1, 2, 7};
    stream(0, 16);
    foreach (gaps[g]) begin
      for (int n = 0; n < 40; n++) begin
        longint unsigned target;
        target = sent;
        // Either client asks for a sample in the cycle its write takes the port
        input_limit = sent + 3;
        input_gap = gaps[g];
        queue_index[n%2].push_back(target);
        if (n % 3 == 0) queue_index[(n+1)%2].push_back(target + 1);
        wait_samples(input_limit);
        input_gap = -1;
        drain();
      end
    end
    input_limit = '1;
    if (own_write_waits < 160)
      fail($sformatf("only %0d requests met the write of their own sample", own_write_waits));
  endtask

  task automatic test_both();
    longint unsigned base;
    stream(0, 2000);
    base = sent;
    client_gap = '{0, 0};
    for (longint unsigned j = 0; j < 1500; j++) begin
      queue_index[Scan].push_back(j);
      queue_index[Fetch].push_back(base - 1 - j);
    end
    input_gap = 3;
    drain();
    input_gap = -1;
    if (both_waiting < 1000)
      fail($sformatf("clients waited together only %0d times", both_waiting));
    if (grants[Scan] < 1500 || grants[Fetch] < 1500) fail("a client was not served");
  endtask

  task automatic test_lapped();
    longint unsigned count_now;
    stream(0, Depth + 1000);
    count_now = sent;
    // The boundary is exact while the input is stopped
    queue_index[Scan].push_back(count_now - Depth);
    queue_index[Scan].push_back(count_now - Depth - 1);
    queue_index[Scan].push_back(0);
    queue_index[Fetch].push_back(count_now - Depth - 1);
    queue_index[Fetch].push_back(count_now - 1);
    drain();
    if (lapped_seen != 3) fail($sformatf("%0d lapped responses, expected 3", lapped_seen));
    // With the input running the boundary moves between request and grant, and the scoreboard
    // follows it. One request at a time, so both outcomes occur.
    input_gap = 1;
    for (int n = 0; n < 200; n++) begin
      queue_index[n%2].push_back(sent - Depth + longint'(n % 8) - 2);
      step();
      while (req_valid[Scan] || req_valid[Fetch] || queue_index[n%2].size() > 0) step();
      step();
    end
    drain();
    input_gap = -1;
    if (lapped_seen < 40 || lapped_seen > 190)
      fail($sformatf("%0d of 205 lapped near the boundary", lapped_seen));
  endtask

  task automatic test_carry();
    // Across the steps of the upper count bits, at 2^16 and 2^17 samples, with lapped reads at
    // the boundary while the count steps
    for (int crossing = 1; crossing <= 2; crossing++) begin
      stream(crossing == 1 ? 0 : 1, longint'(crossing) * 65536 - 40 - sent);
      input_gap = 1;
      for (int n = 0; n < 80; n++) begin
        queue_index[n%2].push_back(sent - Depth + longint'(n % 4) - 1);
        step();
        while (req_valid[Scan] || req_valid[Fetch] || queue_index[n%2].size() > 0) step();
      end
      input_gap = -1;
      drain();
      if (sent < longint'(crossing) * 65536 + 20)
        fail($sformatf("stream stopped at %0d before the step at %0d", sent, crossing * 65536));
    end
    if (lapped_seen < 20) fail($sformatf("only %0d lapped responses at the steps", lapped_seen));
  endtask

  task automatic test_random();
    for (int round = 0; round < 200; round++) begin
      input_gap = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(0, 12);
      client_gap[Scan] = $urandom_range(0, 3);
      client_gap[Fetch] = $urandom_range(0, 3);
      for (int n = 0; n < 40; n++) begin
        for (int c = 0; c < Clients; c++) begin
          longint unsigned back;
          back = $urandom_range(0, Depth + 200);
          queue_index[c].push_back(sent + 4 > back ? sent + 4 - back : 0);
        end
      end
      repeat ($urandom_range(50, 400)) @(posedge clk);
      input_gap = $urandom_range(1, 6);
      drain();
      input_gap = -1;
    end
  endtask

  // MAIN

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    #1 rst_n = 1'b0;
    for (int c = 0; c < Clients; c++) begin
      req_valid[c] = 1'b0;
    end
    if (test != "reset") reset_dut();
    case (test)
      "reset": test_reset();
      "back-to-back": test_back_to_back();
      "wrap": test_wrap();
      "race": test_race();
      "both": test_both();
      "lapped": test_lapped();
      "carry": test_carry();
      "random": test_random();
      default: $fatal(1, "tb_cbd_sample_ring: unknown test %s", test);
    endcase
    drain();
    if (grants[Scan] != responses[Scan] || grants[Fetch] != responses[Fetch]) begin
      fail("grant and response counts differ");
    end
    if (grants[Scan] + grants[Fetch] == 0) fail("no read was checked");
    $display(
        "tb_cbd_sample_ring: test %s, %0d samples, %0d ticks, reads %0d scanner %0d fetch, %0d lapped, %0d errors",
        test, sent, ticks_seen, grants[Scan], grants[Fetch], lapped_seen, errors);
    if (errors != 0) $fatal(1, "tb_cbd_sample_ring: test %s failed", test);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_cbd_sample_ring: watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
