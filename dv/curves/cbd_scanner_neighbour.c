#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "cbd_channel.h"
#include "cbd_model.h"

#define SCAN_CFG 0x10043050 /* reset value, 16 learning frames */
#define FREEZE 48
#define LEARN_FRAMES 16
#define SIGMA (80.0 * 1.4142135623730951)
#define CARRIER_SYMBOLS 128
#define CARRIER_FRAMES 16 /* 128 symbols at 4,800 baud */
#define TAIL_FRAMES 3     /* the carrier stays in the moving sum */
#define CONFIRM 10
#define TRIALS 10

/* neighbours of twice the power */
#define CARRIER_BIN 26
#define SPACING_BINS 3 /* 900 Hz */
#ifndef PAIR_TRIALS
#define PAIR_TRIALS 100
#endif
/* noise between two strong tones */
#define BETWEEN_TRIALS 40
#define BETWEEN_FRAMES 196

#define BELOW 1
#define ABOVE 2

/* Moves the frame on by 128 samples of the channel, or fills it for frame 0, and scans it */
static void scan_frame(int chan, int *iq, int frame) {
  for (int n = 0; n < 128; n++) {
    iq[2 * n] = iq[2 * n + 256];
    iq[2 * n + 1] = iq[2 * n + 257];
  }
  for (int n = frame == 0 ? 0 : 128; n < 256; n++) cbd_chan_next(chan, &iq[2 * n], &iq[2 * n + 1]);
  cbd_model_scan_frame(iq, SCAN_CFG, FREEZE);
}

/* Frames in which the carrier's bin (or the bin next to it) is a peak, counted from frame LEARN_FRAMES */
static int frames_seen(int chan, int bin) {
  int iq[512], seen = 0;

  cbd_model_scan_reset();
  for (int frame = 0; frame < LEARN_FRAMES + CARRIER_FRAMES + TAIL_FRAMES; frame++) {
    int found = 0;
    scan_frame(chan, iq, frame);
    for (int d = -1; d <= 1; d++) found |= cbd_model_scan_bin((bin + d + 256) % 256, CBD_BIN_PEAK) != 0;
    seen += frame >= LEARN_FRAMES && found;
  }
  return seen;
}

/* A STRONG TONE DURING LEARNING AND A NEW CARRIER BESIDE IT */

/* The strong tone is on from sample 0, the new carrier starts with the samples of frame LEARN_FRAMES */
static int run_tone(const char *seed, double tone_hz, double tone_db, double carrier_hz) {
  int chan = cbd_chan_new(seed, SIGMA), seen;
  double carrier_amp = SIGMA * sqrt(pow(10.0, 6.0 / 10.0) / 16.0); /* Eb/N0 6 dB at 4,800 baud */

  cbd_chan_add_cw(chan, tone_hz, carrier_amp * pow(10.0, tone_db / 20.0), 0, -1);
  cbd_chan_add_cw(chan, carrier_hz, carrier_amp, 128LL * LEARN_FRAMES,
                  128LL * (LEARN_FRAMES + CARRIER_FRAMES) + 128);
  seen = frames_seen(chan, (int)lround(carrier_hz / 300.0));
  cbd_chan_free(chan);
  return seen;
}

/* A CARRIER 900 HZ FROM NEIGHBOURS OF TWICE ITS POWER */

static double phase_of(unsigned long long draw, int field) {
  return ((draw >> (16 * field)) & 0xFFFF) * 360.0 / 65536.0;
}

/* The carrier segments of a BPSK burst and of QPSK bursts at the same Eb/N0 (twice the power), 900 Hz
   below, above or on both sides, with the same offset from their bin centres. Their RRC ramps start
   together at sample 128 LEARN_FRAMES, and the phases are drawn from the seed. */
static int run_pair(const char *seed, double offset_bins, int sides, double ebn0_db) {
  int chan = cbd_chan_new(seed, SIGMA), seen;
  unsigned long long draw = (unsigned long long)cbd_chan_hash(seed);
  double carrier_hz = 300.0 * (CARRIER_BIN + offset_bins), spacing_hz = 300.0 * SPACING_BINS;
  long long start = 128LL * (LEARN_FRAMES + 1);

  cbd_chan_add_burst(chan, 0, 4800, start, 0.0, 0.0, carrier_hz, 0.0, phase_of(draw, 0), ebn0_db, 1, 0, 0,
                     CARRIER_SYMBOLS);
  if (sides & BELOW)
    cbd_chan_add_burst(chan, 1, 4800, start, 0.0, 0.0, carrier_hz - spacing_hz, 0.0, phase_of(draw, 1), ebn0_db, 1, 0,
                       0, CARRIER_SYMBOLS);
  if (sides & ABOVE)
    cbd_chan_add_burst(chan, 1, 4800, start, 0.0, 0.0, carrier_hz + spacing_hz, 0.0, phase_of(draw, 2), ebn0_db, 1, 0,
                       0, CARRIER_SYMBOLS);
  seen = frames_seen(chan, CARRIER_BIN);
  cbd_chan_free(chan);
  return seen;
}

/* NOISE BETWEEN TWO STRONG TONES */

/* Tones 20 dB above the carrier level of the other cases, 3.45 bins either side of bin 43, start after
   learning. Returns the peaks at bins 41 to 45, where only noise and the tones' leakage lie. */
static int run_between(const char *seed) {
  int chan = cbd_chan_new(seed, SIGMA), iq[512], peaks = 0;
  double amp = SIGMA * sqrt(pow(10.0, 6.0 / 10.0) / 16.0) * 10.0;

  cbd_chan_add_cw(chan, 300.0 * 39.55, amp, 128LL * LEARN_FRAMES, -1);
  cbd_chan_add_cw(chan, 300.0 * 46.45, amp, 128LL * LEARN_FRAMES, -1);
  cbd_model_scan_reset();
  for (int frame = 0; frame < BETWEEN_FRAMES; frame++) {
    scan_frame(chan, iq, frame);
    for (int bin = 41; bin <= 45; bin++) peaks += cbd_model_scan_bin(bin, CBD_BIN_PEAK) != 0;
  }
  cbd_chan_free(chan);
  return peaks;
}

static const char *direction(int sides, double offset_bins) {
  if (offset_bins == 0.0) return "";
  if (sides == (BELOW | ABOVE)) return offset_bins > 0 ? " (up)" : " (down)";
  return (offset_bins > 0) == (sides == ABOVE) ? " (towards)" : " (away)";
}

int main(void) {
  static const struct {
    double tone_hz, tone_db, carrier_hz;
    const char *text;
  } tones[] = {
      {6000.0, 10.0, 6900.0, "tone 10 dB up, bin-centred, carrier 900 Hz away"},
      {6000.0, 20.0, 6900.0, "tone 20 dB up, bin-centred, carrier 900 Hz away"},
      {6150.0, 20.0, 7350.0, "tone 20 dB up, half-bin, carrier 1,200 Hz away"},
  };
  static const struct {
    int sides;
    const char *text;
  } pairs[] = {
      {BELOW, "neighbour of twice the power 900 Hz below"},
      {ABOVE, "neighbour of twice the power 900 Hz above"},
      {BELOW | ABOVE, "neighbours of twice the power 900 Hz below and above"},
  };
  static const double ebn0_db[] = {15.0, 6.0};
  static const double offsets[] = {-0.50, -0.45, -0.40, -0.35, -0.30, -0.25, -0.20, -0.15, -0.14, -0.10, -0.05, 0.0,
                                   0.05,  0.10,  0.14,  0.15,  0.20,  0.25,  0.30,  0.35,  0.40,  0.45,  0.50};
  int cases = 0, failed = 0;
  char seed[96];

  for (unsigned c = 0; c < sizeof tones / sizeof tones[0]; c++) {
    int worst = 1000;
    for (int t = 0; t < TRIALS; t++) {
      snprintf(seed, sizeof seed, "scanner_neighbour_%u_%d", c, t);
      int seen = run_tone(seed, tones[c].tone_hz, tones[c].tone_db, tones[c].carrier_hz);
      if (seen < worst) worst = seen;
    }
    printf("  %s  %s, carrier at Eb/N0 6 dB from L = %d: a peak in at least %d frames of %d trials (C = %d)\n",
           worst >= CONFIRM ? "PASS" : "FAIL", tones[c].text, LEARN_FRAMES, worst, TRIALS, CONFIRM);
    cases++;
    failed += worst < CONFIRM;
  }

  for (unsigned p = 0; p < sizeof pairs / sizeof pairs[0]; p++)
    for (unsigned e = 0; e < sizeof ebn0_db / sizeof ebn0_db[0]; e++)
      for (unsigned o = 0; o < sizeof offsets / sizeof offsets[0]; o++) {
        int worst = 1000;
        for (int t = 0; t < PAIR_TRIALS; t++) {
          snprintf(seed, sizeof seed, "scanner_neighbour_twice_%d_%.0f_%+.2f_%d", pairs[p].sides, ebn0_db[e],
                   offsets[o], t);
          int seen = run_pair(seed, offsets[o], pairs[p].sides, ebn0_db[e]);
          if (seen < worst) worst = seen;
        }
        printf("  %s  %s, carrier %+.2f bin%s from bin %d at Eb/N0 %.0f dB from L = %d: a peak in at least %d frames "
               "of %d trials (C = %d)\n",
               worst >= CONFIRM ? "PASS" : "FAIL", pairs[p].text, offsets[o], direction(pairs[p].sides, offsets[o]),
               CARRIER_BIN, ebn0_db[e], LEARN_FRAMES, worst, PAIR_TRIALS, CONFIRM);
        cases++;
        failed += worst < CONFIRM;
      }

  {
    int peaks = 0;
    for (int t = 0; t < BETWEEN_TRIALS; t++) {
      snprintf(seed, sizeof seed, "scanner_neighbour_between_%d", t);
      peaks += run_between(seed);
    }
    printf("  %s  tones 20 dB up at bins 39.55 and 46.45 from L = %d: %d peaks at bins 41 to 45 in %d trials of %d "
           "frames\n",
           peaks == 0 ? "PASS" : "FAIL", LEARN_FRAMES, peaks, BETWEEN_TRIALS, BETWEEN_FRAMES);
    cases++;
    failed += peaks != 0;
  }

  printf("scanner beside a strong tone or a stronger neighbour: %d of %d cases failed\n", failed, cases);
  return failed != 0 || cbd_model_errors() != 0;
}
