#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "cbd_channel.h"
#include "cbd_curve_run.h"
#include "cbd_model.h"
#include "cbd_regs.h"

#define PAYLOAD 256
#define BOUNDARY_HZ 0.0
#define CARRIER_HZ 1000.0 /* lower preamble line at -200 Hz, in the 4,800-baud segment */
#define FILLER_START 1000
#define FILLER_STEP 8000 /* a 4,800-baud burst of 256 payload symbols and six frames */
#define FILLER_LOW_HZ -13000.0
#define FILLER_HIGH_HZ -3000.0
#define BURST_START (FILLER_START + 32 * FILLER_STEP + 1000)
#define SEEDS 10

/* A 2,400-BAUD BURST NEXT TO A 4,800-BAUD SEGMENT */

typedef struct outcome {
  int detections, drops, records, own;
} outcome;

/* A 4,800-baud segment below the boundary and a 2,400-baud segment above it, with a 2,400-baud
   burst 1,000 Hz above the boundary. With busy set, 32 earlier bursts far below it take every
   context first and are never released. */
static outcome run(const char *seed, int busy, int with_burst) {
  outcome out = {0};
  int chan = cbd_chan_new(seed, 40.0);
  long long end;

  cbd_model_reset(1, 1);
  cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(0), tone_of_hz(-14000.0), 0, 0);
  cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(0), tone_of_hz(BOUNDARY_HZ) - 1, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(0), (PAYLOAD << 16) | (1 << 3) | 1, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(1), tone_of_hz(BOUNDARY_HZ), 0, 0);
  cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(1), tone_of_hz(14000.0), 0, 0);
  cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(1), (PAYLOAD << 16) | 1, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_COMMIT_ADDR, 1, 0, 0);
  cbd_model_apb_write((int)CBD_CTRL_ADDR, 3, 0, 0);

  /* fillers one after another, each 600 Hz from the one before */
  for (int k = 0; busy && k < 32; k++)
    cbd_chan_add_burst(chan, 0, 4800, FILLER_START + FILLER_STEP * k, 0.0, 0.0,
                       FILLER_LOW_HZ + 600.0 * (k % 16) + 300.0 * (k / 16), 0.0, 0.0, 20.0, PAYLOAD, 0, 0, -1);
  if (with_burst) {
    int b = cbd_chan_add_burst(chan, 0, 2400, BURST_START, 0.0, 0.0, CARRIER_HZ, 0.0, 0.0, 10.0, PAYLOAD, 0, 0, -1);
    end = cbd_chan_burst_end(chan, b);
  } else {
    end = BURST_START + 14336;
  }

  for (long long n = 0; n < end + 4000; n++) {
    int i, q;
    cbd_chan_next(chan, &i, &q);
    cbd_model_sample(i, q);
    while (cbd_model_record_count() > 0) {
      unsigned word0 = (unsigned)cbd_model_record_word(0, 0);
      double hz = (double)(int)cbd_model_record_word(0, 5) * 76800.0 / 4294967296.0;
      int filler = hz < FILLER_HIGH_HZ;
      if (!filler) {
        out.records++;
        out.own += fabs(hz - CARRIER_HZ) < 150.0 && ((word0 >> 20) & 0xF) == STATUS_OK;
      }
      cbd_model_record_pop();
      if (!filler) cbd_model_release((int)((word0 >> 8) & 0x1F), cbd_model_sample_count());
    }
  }
  cbd_model_flush();
  out.detections = read_reg((int)CBD_CNT_DETECT_ADDR);
  out.drops = read_reg((int)CBD_CNT_DROP_ADDR);
  if (getenv("CBD_VERBOSE"))
    printf("  peaks %d, merges %d, out of band %d, ignored %d\n", read_reg((int)CBD_CNT_PEAKS_ADDR),
           read_reg((int)CBD_CNT_MERGE_ADDR), read_reg((int)CBD_CNT_OOB_ADDR), read_reg((int)CBD_CNT_IGNORED_ADDR));
  if (cbd_model_errors()) out.detections = -1;
  cbd_chan_free(chan);
  return out;
}

int main(void) {
  int failed = 0;
  char seed[64];

  for (int s = 0; s < SEEDS; s++) {
    outcome out, base;
    int pass;

    snprintf(seed, sizeof seed, "line_segment_free_%d", s);
    out = run(seed, 0, 1);
    pass = out.detections == 1 && out.records == 1 && out.own == 1 && out.drops == 0;
    printf("  %s  free contexts, %s: %d detections, %d records, %d on the carrier, %d drops\n", pass ? "PASS" : "FAIL",
           seed, out.detections, out.records, out.own, out.drops);
    failed += !pass;

    /* The burst must add exactly one detection and one drop to the run of the fillers alone */
    snprintf(seed, sizeof seed, "line_segment_busy_%d", s);
    base = run(seed, 1, 0);
    out = run(seed, 1, 1);
    pass = base.detections >= 32 && out.detections == base.detections + 1 && out.drops == base.drops + 1 &&
           out.records == 0;
    printf("  %s  all 32 busy, %s: %d detections and %d drops, %d and %d without the burst, %d records\n",
           pass ? "PASS" : "FAIL", seed, out.detections, out.drops, base.detections, base.drops, out.records);
    failed += !pass;
  }
  printf("model line beside a segment: %d failed\n", failed);
  return failed != 0;
}
