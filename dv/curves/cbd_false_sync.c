#include <stdio.h>
#include <stdlib.h>

#include "cbd_channel.h"
#include "cbd_curve_run.h"
#include "cbd_model.h"
#include "cbd_regs.h"

/* NOISE-ONLY RUN OF ONE RATE */

/* Counts the scanner frames of a noise-only stream that end in a record with UW lock, which is a
   false sync. Records are released as soon as the model finishes them. */
static int run(const char *seed, int rate_bit, long frames, double target) {
  long syncs = 0, no_uw = 0, records = 0;
  long long samples = 128LL * frames + 256;
  int chan = cbd_chan_new(seed, 300.0);

  cbd_model_reset(1, 1);
  cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(0), -11947, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(0), 11947, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(0), (256 << 16) | (rate_bit << 3) | 1, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_COMMIT_ADDR, 1, 0, 0);
  cbd_model_apb_write((int)CBD_CTRL_ADDR, 3, 0, 0);

  for (long long n = 0; n < samples; n++) {
    int i, q;
    cbd_chan_next(chan, &i, &q);
    cbd_model_sample(i, q);
    while (cbd_model_record_count() > 0) {
      unsigned word0 = (unsigned)cbd_model_record_word(0, 0);
      int status = (int)((word0 >> 20) & 0xF), ctx = (int)((word0 >> 8) & 0x1F);
      records++;
      syncs += status == STATUS_OK || status == STATUS_LOST;
      no_uw += status == STATUS_NO_UW;
      cbd_model_record_pop();
      cbd_model_release(ctx, cbd_model_sample_count());
    }
  }
  cbd_chan_free(chan);

  double fraction = (double)syncs / (double)frames;
  int pass = fraction <= target && cbd_model_errors() == 0;
  printf("  %s  false sync, noise only, %d baud segment: %ld of %ld frames (%.4f%%), %ld records, %ld NO_UW, "
         "%d detections, %d peaks (target <= %.2f%%)\n",
         pass ? "PASS" : "FAIL", rate_bit ? 4800 : 2400, syncs, frames, 100.0 * fraction, records, no_uw,
         read_reg((int)CBD_CNT_DETECT_ADDR), read_reg((int)CBD_CNT_PEAKS_ADDR), 100.0 * target);
  if (cbd_model_errors()) printf("  model error: %s\n", cbd_model_error_text());
  return pass;
}

int main(int argc, char **argv) {
  long frames = argc > 1 ? atol(argv[1]) : 20000;
  int pass = 1;
  pass &= run("false_sync_4800", 1, frames, 0.001);
  pass &= run("false_sync_2400", 0, frames, 0.001);
  return pass ? 0 : 1;
}
