#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "cbd_channel.h"
#include "cbd_model.h"

#define SCAN_CFG 0x10043050 /* reset value, 16 learning frames */
#define FREEZE 48
#define LEARN_FRAMES 16
#define SIGMA (80.0 * 1.4142135623730951)
#define CARRIER_FRAMES 16 /* 128 symbols at 4,800 baud */
#define TAIL_FRAMES 3     /* the carrier stays in the moving sum */
#define CONFIRM 10
#define TRIALS 10

/* A STRONG TONE DURING LEARNING AND A NEW CARRIER BESIDE IT */

/* Frames in which the new carrier's bin (or the bin next to it) is a peak. The strong tone is on
   from sample 0, the new carrier starts with the samples of frame LEARN_FRAMES. */
static int run(const char *seed, double tone_hz, double tone_db, double carrier_hz) {
  int iq[512], chan = cbd_chan_new(seed, SIGMA), frames_seen = 0;
  double carrier_amp = SIGMA * sqrt(pow(10.0, 6.0 / 10.0) / 16.0); /* Eb/N0 6 dB at 4,800 baud */
  int bin = (int)lround(carrier_hz / 300.0);

  cbd_chan_add_cw(chan, tone_hz, carrier_amp * pow(10.0, tone_db / 20.0), 0, -1);
  cbd_chan_add_cw(chan, carrier_hz, carrier_amp, 128LL * LEARN_FRAMES,
                  128LL * (LEARN_FRAMES + CARRIER_FRAMES) + 128);
  cbd_model_scan_reset();
  for (int frame = 0; frame < LEARN_FRAMES + CARRIER_FRAMES + TAIL_FRAMES; frame++) {
    int found = 0;
    for (int n = 0; n < 128; n++) {
      iq[2 * n] = iq[2 * n + 256];
      iq[2 * n + 1] = iq[2 * n + 257];
    }
    for (int n = frame == 0 ? 0 : 128; n < 256; n++) cbd_chan_next(chan, &iq[2 * n], &iq[2 * n + 1]);
    cbd_model_scan_frame(iq, SCAN_CFG, FREEZE);
    for (int d = -1; d <= 1; d++) found |= cbd_model_scan_bin((bin + d + 256) % 256, CBD_BIN_PEAK) != 0;
    frames_seen += frame >= LEARN_FRAMES && found;
  }
  cbd_chan_free(chan);
  return frames_seen;
}

int main(void) {
  static const struct {
    double tone_hz, tone_db, carrier_hz;
    const char *text;
  } cases[] = {
      {6000.0, 10.0, 6900.0, "tone 10 dB up, bin-centred, carrier 900 Hz away"},
      {6000.0, 20.0, 6900.0, "tone 20 dB up, bin-centred, carrier 900 Hz away"},
      {6150.0, 20.0, 7350.0, "tone 20 dB up, half-bin, carrier 1,200 Hz away"},
  };
  int failed = 0;

  for (unsigned c = 0; c < sizeof cases / sizeof cases[0]; c++) {
    int worst = 1000;
    char seed[64];
    for (int t = 0; t < TRIALS; t++) {
      snprintf(seed, sizeof seed, "scanner_neighbour_%u_%d", c, t);
      int seen = run(seed, cases[c].tone_hz, cases[c].tone_db, cases[c].carrier_hz);
      if (seen < worst) worst = seen;
    }
    printf("  %s  %s, carrier at Eb/N0 6 dB from L = %d: a peak in at least %d frames of %d trials (C = %d)\n",
           worst >= CONFIRM ? "PASS" : "FAIL", cases[c].text, LEARN_FRAMES, worst, TRIALS, CONFIRM);
    failed += worst < CONFIRM;
  }
  printf("scanner beside a strong tone: %d failed\n", failed);
  return failed != 0 || cbd_model_errors() != 0;
}
