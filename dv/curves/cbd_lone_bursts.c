#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cbd_channel.h"
#include "cbd_curve_run.h"
#include "cbd_model.h"
#include "cbd_regs.h"

#define PAYLOAD 256
#define FIRST_START 2176 /* after frame 15, the last learning frame */
#define START_SPREAD 128
#define CARRIER_HZ 13000.0
#define SEGMENT_LOW_HZ -14500.0
#define SEGMENT_HZ 7250.0
#define ON_CARRIER_HZ 450.0
#define DETECT_TAIL 768 /* a frame past the last moving sum that holds the burst */
#define DRAIN_LIMIT 40000 /* a stray context must have ended by then */
#define SHOWN_FAILURES 5
#define MAX_RECORDS 8
#define OTHER_UW 0x5A3C96E1u /* a UW the bursts do not carry */

/* ONE BURST */

typedef struct outcome {
  double carrier_hz;
  int detections, drops, records, on_carrier, ok, busy_at_end, error;
  double offset_hz[MAX_RECORDS]; /* record frequency from the carrier */
  int status[MAX_RECORDS];
} outcome;

/* One burst alone in a band of four segments of its own mode and rate. Records are released as
   soon as the model finishes them, and the run goes on until every context has ended. */
static outcome run(const char *seed, int mode, int rate, double ebn0_db, int other_uw) {
  outcome out = {0};
  int chan, sps = 76800 / rate, burst;
  long long start, end, n;
  double timing, phase;

  draw_seed(seed);
  chan = cbd_chan_new(seed, 40.0);
  cbd_model_reset(1, 1);
  for (int s = 0; s < 4; s++) {
    double low = SEGMENT_LOW_HZ + SEGMENT_HZ * s, high = low + SEGMENT_HZ - 1.0;
    unsigned cfg = ((unsigned)PAYLOAD << 16) | ((unsigned)(rate == 4800) << 3) | ((unsigned)mode << 1) | 1u;
    cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(s), tone_of_hz(low), 0, 0);
    cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(s), tone_of_hz(high), 0, 0);
    cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(s), (int)cfg, 0, 0);
  }
  cbd_model_apb_write((int)CBD_SEG_COMMIT_ADDR, 1, 0, 0);
  if (other_uw) cbd_model_apb_write((int)CBD_UW_ADDR, (int)OTHER_UW, 0, 0);
  cbd_model_apb_write((int)CBD_CTRL_ADDR, 3, 0, 0);

  out.carrier_hz = uniform(-CARRIER_HZ, CARRIER_HZ);
  start = FIRST_START + range(START_SPREAD - 1);
  timing = uniform(0.0, (double)sps);
  phase = uniform(0.0, 360.0);
  burst = cbd_chan_add_burst(chan, mode, rate, start, timing, 0.0, out.carrier_hz, 0.0, phase, ebn0_db, PAYLOAD, 0, 0, -1);
  end = cbd_chan_burst_end(chan, burst);

  /* samples until the detections are over and every context has ended */
  for (n = 0; n < end + DETECT_TAIL || (cbd_model_busy() != 0 && n < end + DRAIN_LIMIT); n++) {
    int i, q;
    cbd_chan_next(chan, &i, &q);
    cbd_model_sample(i, q);
    while (cbd_model_record_count() > 0) {
      unsigned word0 = (unsigned)cbd_model_record_word(0, 0);
      double offset = (double)(int)cbd_model_record_word(0, 5) * 76800.0 / 4294967296.0 - out.carrier_hz;
      int status = (int)((word0 >> 20) & 0xF);
      if (out.records < MAX_RECORDS) {
        out.offset_hz[out.records] = offset;
        out.status[out.records] = status;
      }
      out.records++;
      out.on_carrier += fabs(offset) <= ON_CARRIER_HZ;
      out.ok += fabs(offset) <= ON_CARRIER_HZ && status == STATUS_OK;
      cbd_model_record_pop();
      cbd_model_release((int)((word0 >> 8) & 0x1F), cbd_model_sample_count());
    }
  }
  cbd_model_flush();
  out.busy_at_end = cbd_model_busy() != 0;
  out.detections = read_reg((int)CBD_CNT_DETECT_ADDR);
  out.drops = read_reg((int)CBD_CNT_DROP_ADDR);
  out.error = cbd_model_errors() != 0;
  cbd_chan_free(chan);
  return out;
}

static int passes(const outcome *out) {
  return out->detections == 1 && out->records == 1 && out->on_carrier == 1 && out->drops == 0 && !out->busy_at_end &&
         !out->error;
}

/* Every record after the first on the carrier is an extra one */
static void describe(const char *seed, const outcome *out) {
  static const char *names[] = {"OK", "LOST", "NO_UW", "OVERRUN"};
  int own = 0;

  printf("    %s: carrier %.1f Hz, %d detections, %d records", seed, out->carrier_hz, out->detections, out->records);
  for (int r = 0; r < out->records && r < MAX_RECORDS; r++) {
    if (!own && fabs(out->offset_hz[r]) <= ON_CARRIER_HZ) {
      own = 1;
      continue;
    }
    printf(", extra %s at %+.1f Hz", names[out->status[r] & 3], out->offset_hz[r]);
  }
  if (!own) printf(", none on the carrier");
  if (out->drops) printf(", %d drops", out->drops);
  if (out->busy_at_end) printf(", a context still busy");
  if (out->error) printf(", model error: %s", cbd_model_error_text());
  printf("\n");
}

int main(int argc, char **argv) {
  static const char *mode_names[] = {"BPSK", "QPSK", "OQPSK"};
  static const int rates[] = {4800, 2400};
  static const char *rate_names[] = {"4,800", "2,400"};
  static const double ebn0_db[] = {15.0, 25.0};
  int runs = argc > 1 ? atoi(argv[1]) : 1000, failed_cases = 0, failed_runs = 0, cases = 0;
  int other_uw = argc > 2 && strcmp(argv[2], "no-uw") == 0;
  char seed[64];

  for (unsigned r = 0; r < sizeof rates / sizeof rates[0]; r++)
    for (int mode = 0; mode < 3; mode++)
      for (unsigned e = 0; e < sizeof ebn0_db / sizeof ebn0_db[0]; e++) {
        int passed = 0, more = 0, none = 0, records = 0, on_carrier = 0, ok = 0, shown = 0;
        outcome shown_out[SHOWN_FAILURES];
        char shown_seed[SHOWN_FAILURES][64];

        for (int k = 0; k < runs; k++) {
          outcome out;
          snprintf(seed, sizeof seed, "lone_%s%s_%d_%.0f_%d", other_uw ? "no_uw_" : "", mode_names[mode], rates[r],
                   ebn0_db[e], k);
          out = run(seed, mode, rates[r], ebn0_db[e], other_uw);
          more += out.detections > 1;
          none += out.detections == 0;
          records += out.records;
          on_carrier += out.on_carrier;
          ok += out.ok;
          if (passes(&out)) {
            passed++;
          } else if (shown < SHOWN_FAILURES) {
            shown_out[shown] = out;
            snprintf(shown_seed[shown++], sizeof shown_seed[0], "%s", seed);
          }
        }

        printf("  %s  %s %s baud, Eb/N0 %.0f dB: %d of %d runs pass, %d with more than one detection, %d without, "
               "%d records, %d on the carrier, %d of them OK\n",
               passed == runs ? "PASS" : "FAIL", mode_names[mode], rate_names[r], ebn0_db[e], passed, runs, more, none,
               records, on_carrier, ok);
        for (int f = 0; f < shown; f++) describe(shown_seed[f], &shown_out[f]);
        cases++;
        failed_cases += passed != runs;
        failed_runs += runs - passed;
      }

  printf("model lone bursts%s: %d runs failed in %d of %d cases\n", other_uw ? " ending as NO_UW" : "", failed_runs,
         failed_cases, cases);
  return failed_runs != 0;
}
