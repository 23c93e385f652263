// Allocations in the frames whose tick writes the last sample before the first and the second ring
// wrap, with start samples before the wrap, so the backlog is read across it
localparam int WrapBursts = 2;
localparam int WrapPayload = 300;

typedef struct {
  int mode;
  int rate;
  longint start;
  real frequency;
  real timing;
  real phase;
} wrap_burst_t;

task automatic wrap_segments();
  set_segment(0, -14000.0, -500.0, 0, 4800, WrapPayload);
  set_segment(1, 500.0, 14000.0, 1, 2400, WrapPayload);
  commit_segments();
  set_ctrl(1'b1, 1'b1);
endtask

function automatic int model_write(logic [11:0] addr, logic [31:0] data);
  return cbd_model_apb_write(int'(addr), int'(data), 0, 0);
endfunction

// Confirmation frame of each burst in a run of the model alone on the test's channel and settings.
// Nothing is released, which changes the contexts chosen but not the frames.
function automatic void model_confirmations(string seed_name, real sigma,
                                            wrap_burst_t bursts[WrapBursts], longint last_sample,
                                            output longint frame[WrapBursts]);
  int handle = cbd_chan_new(seed_name, sigma);
  int failed = 0;

  cbd_model_reset(int'(BuildQpsk), int'(BuildEsn0));
  for (int n = 0; n < 2; n++) begin
    failed += model_write(RegSegLow + 12'(16 * n), tone_of_hz(n == 0 ? -14000.0 : 500.0));
    failed += model_write(RegSegHigh + 12'(16 * n), tone_of_hz(n == 0 ? -500.0 : 14000.0));
    failed += model_write(RegSegCfg + 12'(16 * n), {
                          4'h0, 12'(WrapPayload), 12'h0, n == 0, n == 0 ? 2'd0 : 2'd1, 1'b1});
  end
  failed += model_write(RegSegCommit, 32'h1);
  failed += model_write(RegCtrl, 32'h3);
  if (failed != 0) $fatal(1, "tb_cbd_top: the model refused the settings of its own run");

  for (int b = 0; b < WrapBursts; b++) begin
    frame[b] = -1;
    void'(cbd_chan_add_burst(
        handle,
        bursts[b].mode,
        bursts[b].rate,
        bursts[b].start,
        bursts[b].timing,
        0.0,
        bursts[b].frequency,
        0.0,
        bursts[b].phase,
        25.0,
        WrapPayload,
        0,
        0,
        -1
    ));
  end
  for (longint n = 0; n < last_sample; n++) begin
    int i;
    int q;
    void'(cbd_chan_next(handle, i, q));
    cbd_model_sample(i, q);
  end
  for (int t = 0; t < cbd_model_token_count(); t++) begin
    int b = cbd_model_token(t, TokenRate) == 1 ? 0 : 1;
    if (frame[b] < 0) frame[b] = cbd_model_token(t, TokenFrame);
  end
  cbd_chan_free(handle);
  cbd_model_reset(int'(BuildQpsk), int'(BuildEsn0));
endfunction

task automatic test_ring_wrap(string seed_name);
  localparam real Sigma = 100.0;
  wrap_burst_t bursts[WrapBursts];
  longint wrap[WrapBursts];
  longint target[WrapBursts];
  longint frame[WrapBursts];
  int burst[WrapBursts];
  bit settled = 1'b0;

  // A BPSK burst at 4,800 baud for the first wrap, QPSK at 2,400 baud for the second
  for (int b = 0; b < WrapBursts; b++) begin
    real sps = b == 0 ? 16.0 : 32.0;
    wrap[b] = longint'(RingDepth) * (longint'(b) + 1);
    target[b] = (wrap[b] - 256) / FrameStep;
    bursts[b].mode = b;
    bursts[b].rate = b == 0 ? 4800 : 2400;
    bursts[b].frequency = b == 0 ? random_real(-9000.0, -5000.0) : random_real(5000.0, 9000.0);
    bursts[b].timing = random_real(0.0, sps);
    bursts[b].phase = random_real(0.0, 360.0);
    bursts[b].start = FrameStep * (target[b] - (b == 0 ? 10 : 16)) + longint'(test_random.range(127));
  end

  // Starts moved frame by frame until the model confirms each burst in its target frame
  for (int attempt = 0; attempt < 6 && !settled; attempt++) begin
    model_confirmations(seed_name, Sigma, bursts, wrap[WrapBursts-1] + 512, frame);
    settled = 1'b1;
    for (int b = 0; b < WrapBursts; b++) begin
      tb_info($sformatf(
              "burst %0d from sample %0d: model confirms it in frame %0d, target %0d",
              b,
              bursts[b].start,
              frame[b],
              target[b]
              ));
      if (frame[b] != target[b]) begin
        settled = 1'b0;
        if (frame[b] < 0) bursts[b].start -= 4 * FrameStep;
        else bursts[b].start += FrameStep * (target[b] - frame[b]);
      end
    end
  end
  if (!settled) $fatal(1, "tb_cbd_top: no start gives the target confirmation frames");

  begin_test(seed_name, Sigma, 26_000 * ScannerSpacing * 2 + 8_000_000);
  truth_check_on = 1'b1;
  wrap_segments();
  for (int b = 0; b < WrapBursts; b++) begin
    burst[b] = add_burst(
        bursts[b].mode,
        bursts[b].rate,
        bursts[b].start,
        bursts[b].frequency,
        WrapPayload,
        25.0,
        bursts[b].timing,
        0.0,
        0.0,
        bursts[b].phase
    );
  end
  wait_samples(latest_burst_end() + 2500);
  quiesce();

  // The model's init tokens give the frame and the start sample of every allocation
  if (cbd_model_token_count() != WrapBursts)
    tb_error($sformatf("%0d allocations, expected %0d", cbd_model_token_count(), WrapBursts));
  for (int t = 0; t < cbd_model_token_count(); t++) begin
    int b = cbd_model_token(t, TokenRate) == 1 ? 0 : 1;
    longint start = cbd_model_token(t, TokenStart);
    longint confirmed = cbd_model_token(t, TokenFrame);
    tb_info($sformatf(
            "allocation %0d: context %0d, frame %0d (tick at sample %0d), start sample %0d, wrap at %0d",
            t,
            cbd_model_token(
                t, TokenCtx
            ),
            confirmed,
            FrameStep * confirmed + 255,
            start,
            wrap[b]
            ));
    if (confirmed != target[b] || start >= wrap[b])
      tb_error($sformatf(
               "burst %0d allocated in frame %0d from sample %0d: the tick must write sample %0d and the start lie before it",
               b,
               confirmed,
               start,
               wrap[b] - 1
               ));
  end
  for (int b = 0; b < WrapBursts; b++) begin
    if (records_of_burst(burst[b], RecordOk) != 1)
      tb_error($sformatf(
               "burst %0d has %0d OK records, expected 1", burst[b], records_of_burst(burst[b], RecordOk)
               ));
  end
endtask
