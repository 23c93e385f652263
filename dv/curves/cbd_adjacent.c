#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "cbd_channel.h"
#include "cbd_curve_run.h"
#include "cbd_model.h"
#include "cbd_regs.h"

#define START 3072 /* a frame start, so that the carrier phases given hold at every frame start */
#define FIRST_HZ 3000.0 /* bin-centred */
#define PAYLOAD 256

/* TWO BURSTS IN ADJACENT BINS */

typedef struct outcome {
  int detections, records, ok, drops;
  double hz[4]; /* record frequency from the lower carrier */
  int status[4];
} outcome;

/* Two BPSK bursts of equal Eb/N0 and the same start sample, the lower offset_hz above a bin centre
   and the upper spacing_hz above it with carrier phase phase_deg against it. Records are released
   as soon as they are finished. */
static outcome run(double offset_hz, double spacing_hz, int rate, double phase_deg) {
  outcome out = {0};
  char seed[64];
  int chan;
  long long end;

  if (offset_hz == 0.0)
    snprintf(seed, sizeof seed, "adjacent_%.0f_%d_%.0f", spacing_hz, rate, phase_deg);
  else
    snprintf(seed, sizeof seed, "adjacent_%.0f_%.0f_%d_%.0f", offset_hz, spacing_hz, rate, phase_deg);
  chan = cbd_chan_new(seed, 40.0);
  cbd_model_reset(1, 1);
  cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(0), -12000, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(0), 12000, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(0), (PAYLOAD << 16) | ((rate == 4800) << 3) | 1, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_COMMIT_ADDR, 1, 0, 0);
  cbd_model_apb_write((int)CBD_CTRL_ADDR, 3, 0, 0);
  cbd_chan_add_burst(chan, 0, rate, START, 0.0, 0.0, FIRST_HZ + offset_hz, 0.0, 0.0, 10.0, PAYLOAD, 0, 0, -1);
  cbd_chan_add_burst(chan, 0, rate, START, 0.0, 0.0, FIRST_HZ + offset_hz + spacing_hz, 0.0, phase_deg, 10.0, PAYLOAD, 0,
                     0, -1);
  end = cbd_chan_burst_end(chan, 0) > cbd_chan_burst_end(chan, 1) ? cbd_chan_burst_end(chan, 0) : cbd_chan_burst_end(chan, 1);

  for (long long n = 0; n < end + 4000; n++) {
    int i, q;
    cbd_chan_next(chan, &i, &q);
    cbd_model_sample(i, q);
    while (cbd_model_record_count() > 0) {
      unsigned word0 = (unsigned)cbd_model_record_word(0, 0);
      if (out.records < 4) {
        out.hz[out.records] = (double)(int)cbd_model_record_word(0, 5) * 76800.0 / 4294967296.0 - FIRST_HZ - offset_hz;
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

/* Every record within 150 Hz of a carrier or of their midpoint */
static int near_carriers(const outcome *out, double spacing_hz) {
  for (int r = 0; r < out->records && r < 4; r++) {
    double hz = out->hz[r];
    if (fabs(hz) > 150.0 && fabs(hz - spacing_hz) > 150.0 && fabs(hz - spacing_hz / 2) > 150.0) return 0;
  }
  return 1;
}

int main(void) {
  static const int rates[] = {4800, 2400};
  static const double two_records[] = {150.0, 180.0, 210.0};
  static const double other_phases[] = {0.0, 30.0, 60.0, 90.0, 120.0, 240.0, 270.0, 300.0, 330.0};
  static const double offsets[] = {75.0, 150.0};
  int failed = 0;

  for (int r = 0; r < 2; r++) {
    char text[80];

    /* 300 Hz apart: exactly one record and no drop */
    snprintf(text, sizeof text, "%d baud, 300 Hz apart", rates[r]);
    for (int p = 0; p < 8; p++) {
      outcome out = run(0.0, 300.0, rates[r], 45.0 * p);
      failed += !check(out.records == 1 && out.detections == out.records && out.drops == 0, text, 45.0 * p, &out);
    }

    /* 600 Hz apart, bin-centred, D from 150 to 210 degrees: two OK records, each on its own carrier */
    snprintf(text, sizeof text, "%d baud, 600 Hz apart", rates[r]);
    for (unsigned p = 0; p < sizeof two_records / sizeof two_records[0]; p++) {
      outcome out = run(0.0, 600.0, rates[r], two_records[p]);
      int own = out.records == 2 && out.ok == 2 &&
                ((fabs(out.hz[0]) < 150.0 && fabs(out.hz[1] - 600.0) < 150.0) ||
                 (fabs(out.hz[1]) < 150.0 && fabs(out.hz[0] - 600.0) < 150.0));
      failed += !check(out.detections == 2 && own && out.drops == 0, text, two_records[p], &out);
    }

    /* Every other case: at most two records, each near a carrier or the midpoint, and no drop */
    for (unsigned p = 0; p < sizeof other_phases / sizeof other_phases[0]; p++) {
      outcome out = run(0.0, 600.0, rates[r], other_phases[p]);
      failed += !check(out.records <= 2 && out.detections == out.records && out.drops == 0 && near_carriers(&out, 600.0),
                       text, other_phases[p], &out);
    }
    for (unsigned o = 0; o < sizeof offsets / sizeof offsets[0]; o++) {
      snprintf(text, sizeof text, "%d baud, 600 Hz apart, %.0f Hz off the bin centre", rates[r], offsets[o]);
      for (int p = 0; p < 4; p++) {
        outcome out = run(offsets[o], 600.0, rates[r], 90.0 * p);
        failed += !check(out.records <= 2 && out.detections == out.records && out.drops == 0 && near_carriers(&out, 600.0),
                         text, 90.0 * p, &out);
      }
    }
  }
  printf("model adjacent bins: %d failed\n", failed);
  return failed != 0;
}
