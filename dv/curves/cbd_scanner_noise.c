#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "cbd_channel.h"
#include "cbd_model.h"

#define SCAN_CFG 0x10043050 /* reset value, 16 learning frames */
#define FREEZE 48
#define LEARN_FRAMES 16
#define AFTER 18 /* frames after learning, as in the scanner's noise test */

/* Scanner peaks of one noise-only run over frames first to last, with the rest of the run counted
   in the peaks of frames from steady on */
static long run(const char *seed, int frames, int first, int last, int steady, long *steady_peaks) {
  int iq[512], chan = cbd_chan_new(seed, 80.0 * sqrt(2.0));
  long peaks = 0;

  cbd_model_scan_reset();
  for (int frame = 0; frame < frames; frame++) {
    for (int n = 0; n < 128; n++) {
      iq[2 * n] = iq[2 * n + 256];
      iq[2 * n + 1] = iq[2 * n + 257];
    }
    for (int n = frame == 0 ? 0 : 128; n < 256; n++) cbd_chan_next(chan, &iq[2 * n], &iq[2 * n + 1]);
    cbd_model_scan_frame(iq, SCAN_CFG, FREEZE);
    if (frame >= first && frame <= last) peaks += cbd_model_scan_peak_count();
    if (steady_peaks && frame >= steady) *steady_peaks += cbd_model_scan_peak_count();
  }
  cbd_chan_free(chan);
  return peaks;
}

int main(int argc, char **argv) {
  int seeds = argc > 1 ? atoi(argv[1]) : 4000, long_runs = argc > 2 ? atoi(argv[2]) : 20;
  long peaks = 0, with_peak = 0, steady_peaks = 0;
  char seed[64];

  for (int s = 0; s < seeds; s++) {
    long found;
    snprintf(seed, sizeof seed, "scanner_noise_%d", s);
    found = run(seed, LEARN_FRAMES + AFTER, LEARN_FRAMES, LEARN_FRAMES + AFTER - 1, 0, NULL);
    peaks += found;
    with_peak += found > 0;
  }
  for (int s = 0; s < long_runs; s++) {
    snprintf(seed, sizeof seed, "scanner_noise_long_%d", s);
    run(seed, 2200, 0, -1, 200, &steady_peaks);
  }
  printf("scanner, noise only, default settings, %d runs: %.4f peaks per frame in the %d frames after learning, "
         "%ld runs (%.1f%%) with a peak there\n",
         seeds, (double)peaks / ((double)seeds * AFTER), AFTER, with_peak, 100.0 * with_peak / seeds);
  printf("scanner, noise only, default settings, %d runs of 2,200 frames: %.4f peaks per frame from frame 200\n", long_runs,
         (double)steady_peaks / (2000.0 * long_runs));
  return cbd_model_errors() != 0;
}
