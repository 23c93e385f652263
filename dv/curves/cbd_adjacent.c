#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "cbd_channel.h"
#include "cbd_model.h"
#include "cbd_regs.h"

#define START 3072 /* a frame start, so that the carrier phases given hold at every frame start */
#define FIRST_HZ 3000.0
#define PAYLOAD 256

enum { STATUS_OK, STATUS_LOST, STATUS_NO_UW, STATUS_OVERRUN };

static int read_reg(int addr) {
  int error;
  return cbd_model_apb_read(addr, &error);
}

/* TWO BURSTS IN ADJACENT BINS */

typedef struct outcome {
  int detections, records, ok, drops;
  double hz[4]; /* record frequency from the first carrier */
  int status[4];
} outcome;

/* Two BPSK bursts of equal Eb/N0 and the same start sample, spacing_hz apart, the second with
   carrier phase phase_deg against the first. Records are released as soon as they are finished. */
static outcome run(double spacing_hz, int rate, double phase_deg) {
  outcome out = {0};
  char seed[64];
  int chan;
  long long end;

  snprintf(seed, sizeof seed, "adjacent_%.0f_%d_%.0f", spacing_hz, rate, phase_deg);
  chan = cbd_chan_new(seed, 40.0);
  cbd_model_reset(1, 1);
  cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(0), -12000, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(0), 12000, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(0), (PAYLOAD << 16) | ((rate == 4800) << 3) | 1, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_COMMIT_ADDR, 1, 0, 0);
  cbd_model_apb_write((int)CBD_CTRL_ADDR, 3, 0, 0);
  cbd_chan_add_burst(chan, 0, rate, START, 0.0, 0.0, FIRST_HZ, 0.0, 0.0, 10.0, PAYLOAD, 0, 0, -1);
  cbd_chan_add_burst(chan, 0, rate, START, 0.0, 0.0, FIRST_HZ + spacing_hz, 0.0, phase_deg, 10.0, PAYLOAD, 0, 0, -1);
  end = cbd_chan_burst_end(chan, 0) > cbd_chan_burst_end(chan, 1) ? cbd_chan_burst_end(chan, 0) : cbd_chan_burst_end(chan, 1);

  for (long long n = 0; n < end + 4000; n++) {
    int i, q;
    cbd_chan_next(chan, &i, &q);
    cbd_model_sample(i, q);
    while (cbd_model_record_count() > 0) {
      unsigned word0 = (unsigned)cbd_model_record_word(0, 0);
      if (out.records < 4) {
        out.hz[out.records] = (double)(int)cbd_model_record_word(0, 5) * 76800.0 / 4294967296.0 - FIRST_HZ;
        out.status[out.records] = (int)((word0 >> 20) & 0xF);
      }
      out.ok += ((word0 >> 20) & 0xF) == STATUS_OK;
      out.records++;
      cbd_model_record_pop();
      cbd_model_release((int)((word0 >> 8) & 0x1F), cbd_model_sample_count());
    }
  }
  cbd_model_flush();
  out.detections = read_reg((int)CBD_CNT_DETECT_ADDR);
  out.drops = read_reg((int)CBD_CNT_DROP_ADDR);
  if (cbd_model_errors()) out.detections = -1;
  cbd_chan_free(chan);
  return out;
}

static void describe(const outcome *out) {
  static const char *names[] = {"OK", "LOST", "NO_UW", "OVERRUN"};
  for (int r = 0; r < out->records && r < 4; r++) printf(" [%s at %+.1f Hz]", names[out->status[r] & 3], out->hz[r]);
  printf("\n");
}

static int check(int ok, const char *text, double phase, const outcome *out) {
  printf("  %s  %s, phase %5.1f: %d detections, %d records, %d drops:", ok ? "PASS" : "FAIL", text, phase, out->detections,
         out->records, out->drops);
  describe(out);
  return ok;
}

int main(void) {
  static const int rates[] = {4800, 2400};
  int failed = 0;

  for (int r = 0; r < 2; r++) {
    char text[64];

    /* 300 Hz apart: one peak a frame, one entry, one detection and one record */
    snprintf(text, sizeof text, "%d baud, 300 Hz apart", rates[r]);
    for (int p = 0; p < 8; p++) {
      outcome out = run(300.0, rates[r], 45.0 * p);
      failed += !check(out.detections == 1 && out.records == 1 && out.drops == 0, text, 45.0 * p, &out);
    }

    /* 600 Hz apart with opposite phases: the bin between stays low, two detections, each record
       on its own carrier */
    snprintf(text, sizeof text, "%d baud, 600 Hz apart", rates[r]);
    for (int p = 0; p < 3; p++) {
      double phase = 150.0 + 30.0 * p;
      outcome out = run(600.0, rates[r], phase);
      int own = out.records == 2 && out.ok == 2 &&
                ((fabs(out.hz[0]) < 150.0 && fabs(out.hz[1] - 600.0) < 150.0) ||
                 (fabs(out.hz[1]) < 150.0 && fabs(out.hz[0] - 600.0) < 150.0));
      failed += !check(out.detections == 2 && own && out.drops == 0, text, phase, &out);
    }

    /* 600 Hz apart in phase: the bin between holds more than a third of either carrier, so
       both shoulder tests fail in most frames. At most one detection, on its own carrier. */
    for (int p = 0; p < 3; p++) {
      double phase = fmod(330.0 + 30.0 * p, 360.0);
      outcome out = run(600.0, rates[r], phase);
      int own = out.records == 0 || (out.records == 1 && (out.status[0] != STATUS_OK || fabs(out.hz[0]) < 150.0 ||
                                                          fabs(out.hz[0] - 600.0) < 150.0));
      failed += !check(out.detections <= 1 && out.records == out.detections && own && out.drops == 0, text, phase, &out);
    }
  }
  printf("model adjacent bins: %d failed\n", failed);
  return failed != 0;
}
