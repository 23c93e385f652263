#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cbd_channel.h"
#include "cbd_curve_run.h"
#include "cbd_model.h"
#include "cbd_regs.h"

#define BURSTS 32
#define PAYLOAD 256
#define FRAME_STEP 128
#define FIRST_START 3000
#define LOW_HZ -14000.0
#define HIGH_HZ 14000.0
#define MIN_SPACING_HZ 900.0
#define SEGMENT_LOW_HZ -14500.0
#define SEGMENT_HZ 7250.0

/* comb of 900 Hz with four segments of 7,650 Hz and short payloads */
#define COMB_LOW_HZ -13842.4
#define COMB_SEGMENT_LOW_HZ -15300.0
#define COMB_SEGMENT_HZ 7650.0
#define COMB_FIRST_SYMBOL 650
#define COMB_EBN0 15.0
#define COMB_SCAN_CFG 0x04043050u /* four learning frames, default thresholds */

/* ONE RUN */

typedef struct layout {
  int comb, payload[4];
  unsigned spread_frames;
} layout;

/* Thirty-two 4,800-baud bursts across the band, starting within the given number of frames.
   Records are released as soon as the model finishes them. Every carrier must end in exactly one
   record within 450 Hz of it, with no drop and no overrun. */
static int run(const char *seed, layout band, int verbose) {
  static const int mode_of_segment[4] = {0, 1, 2, 0};
  double grid = (HIGH_HZ - LOW_HZ) / (BURSTS - 1), frequency[BURSTS];
  double segment_low = band.comb ? COMB_SEGMENT_LOW_HZ : SEGMENT_LOW_HZ;
  double segment_hz = band.comb ? COMB_SEGMENT_HZ : SEGMENT_HZ;
  int slot[BURSTS], records_of[BURSTS] = {0}, stray = 0, overrun = 0, chan;
  long long end = 0;

  /* drawn in the same order as the top-level test of the same name, so both see the same bursts */
  draw_seed(seed);
  chan = cbd_chan_new(seed, 40.0);
  cbd_model_reset(1, 1);
  if (band.comb) {
    band.payload[3] = 1 + (int)range(3);
    cbd_model_apb_write((int)CBD_SCAN_CFG_ADDR, (int)COMB_SCAN_CFG, 0, 0);
    cbd_model_apb_write((int)CBD_GUARD_ADDR, 0, 0, 0);
    cbd_model_apb_write((int)CBD_IRQ_MASK_ADDR, 0xF, 0, 0);
  }
  for (int n = 0; n < 4; n++) {
    double low = segment_low + segment_hz * n, high = low + segment_hz - 1.0;
    unsigned cfg = ((unsigned)band.payload[n] << 16) | (1u << 3) | ((unsigned)mode_of_segment[n] << 1) | 1u;
    cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(n), tone_of_hz(low), 0, 0);
    cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(n), tone_of_hz(high), 0, 0);
    cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(n), (int)cfg, 0, 0);
  }
  cbd_model_apb_write((int)CBD_SEG_COMMIT_ADDR, 1, 0, 0);
  cbd_model_apb_write((int)CBD_CTRL_ADDR, 3, 0, 0);

  /* carriers on the comb, or on the grid moved by less than the slack over 900 Hz, started in random order */
  for (int k = 0; k < BURSTS; k++) {
    frequency[k] = band.comb ? COMB_LOW_HZ + MIN_SPACING_HZ * k
                             : LOW_HZ + grid * k + uniform(-(grid - MIN_SPACING_HZ) / 2, (grid - MIN_SPACING_HZ) / 2);
    slot[k] = k;
  }
  for (int k = BURSTS - 1; k > 0; k--) {
    int other = (int)range((unsigned)k), swap = slot[k];
    slot[k] = slot[other];
    slot[other] = swap;
  }
  for (int k = 0; k < BURSTS; k++) {
    double f = frequency[slot[k]];
    int segment = (int)floor((f - segment_low) / segment_hz), b;
    long long start;
    double timing, phase;

    /* on the comb the first symbol's centre lies within the frames from sample 650 */
    if (band.comb) {
      start = COMB_FIRST_SYMBOL + range(band.spread_frames * FRAME_STEP - 1);
      timing = uniform(0.0, 1.0);
    } else {
      start = FIRST_START + range(band.spread_frames * FRAME_STEP);
      timing = uniform(0.0, 16.0);
    }
    phase = uniform(0.0, 360.0);
    b = cbd_chan_add_burst(chan, mode_of_segment[segment], 4800, start, timing, 0.0, f, 0.0, phase,
                           band.comb ? COMB_EBN0 : 10.0, band.payload[segment], 0, 0, -1);
    if (verbose) printf("  burst %d: start %lld, %.1f Hz, timing %.2f, phase %.1f\n", b, start, f, timing, phase);
    if (cbd_chan_burst_end(chan, b) > end) end = cbd_chan_burst_end(chan, b);
  }

  /* samples, with every record matched to the nearest carrier */
  for (long long n = 0; n < end + 3000; n++) {
    int i, q;
    cbd_chan_next(chan, &i, &q);
    cbd_model_sample(i, q);
    while (cbd_model_record_count() > 0) {
      unsigned word0 = (unsigned)cbd_model_record_word(0, 0);
      int status = (int)((word0 >> 20) & 0xF), ctx = (int)((word0 >> 8) & 0x1F), nearest = 0;
      double hz = (double)(int)cbd_model_record_word(0, 5) * 76800.0 / 4294967296.0;
      for (int k = 1; k < BURSTS; k++)
        if (fabs(frequency[k] - hz) < fabs(frequency[nearest] - hz)) nearest = k;
      if (fabs(frequency[nearest] - hz) > MIN_SPACING_HZ / 2)
        stray++;
      else
        records_of[nearest]++;
      overrun += status == STATUS_OVERRUN;
      cbd_model_record_pop();
      cbd_model_release(ctx, cbd_model_sample_count());
    }
  }
  cbd_model_flush();
  cbd_chan_free(chan);

  int missing = 0, doubled = 0, drops = read_reg((int)CBD_CNT_DROP_ADDR), pass;
  for (int k = 0; k < BURSTS; k++) {
    missing += records_of[k] == 0;
    doubled += records_of[k] > 1;
    if (verbose && records_of[k] != 1) printf("  carrier at %.1f Hz has %d records\n", frequency[k], records_of[k]);
  }
  pass = !missing && !doubled && !stray && !overrun && !drops && cbd_model_errors() == 0;
  printf("  %s  %s, starts within %u frames: %d of %d carriers with one record, %d without, %d with more, %d stray, "
         "%d overrun, %d detections, %d drops, %d expired, %d tone full\n",
         pass ? "PASS" : "FAIL", seed, band.spread_frames, BURSTS - missing - doubled, BURSTS, missing, doubled, stray, overrun,
         read_reg((int)CBD_CNT_DETECT_ADDR), drops, read_reg((int)CBD_CNT_EXPIRED_ADDR),
         read_reg((int)CBD_CNT_TONE_FULL_ADDR));
  if (cbd_model_errors()) printf("  model error: %s\n", cbd_model_error_text());
  return pass;
}

int main(int argc, char **argv) {
  int extra = argc > 1 ? atoi(argv[1]) : 0, verbose = getenv("CBD_VERBOSE") != NULL, passed = 0;
  const char *name = argc > 3 ? argv[3] : "top_capacity_close";
  layout band = {0, {PAYLOAD, PAYLOAD, PAYLOAD, PAYLOAD}, argc > 2 ? (unsigned)atoi(argv[2]) : 3};
  char seed[64];

  /* the comb has payloads of 4, 2, 3 and 1 to 4 symbols, the last drawn per run */
  if (argc > 4 && strcmp(argv[4], "comb") == 0) {
    layout comb = {1, {4, 2, 3, 0}, band.spread_frames};
    band = comb;
  } else if (argc > 4 && strcmp(argv[4], "grid") != 0) {
    fprintf(stderr, "unknown layout %s\n", argv[4]);
    return 2;
  }

  /* the top-level test's own seed, then further seeds */
  passed += run(name, band, verbose);
  for (int s = 1; s <= extra; s++) {
    snprintf(seed, sizeof seed, "%s_%d", name, s);
    passed += run(seed, band, verbose);
  }
  printf("model capacity, %s, starts within %u frames: %d of %d runs pass\n", band.comb ? "comb" : "grid",
         band.spread_frames, passed, extra + 1);
  return passed == extra + 1 ? 0 : 1;
}
