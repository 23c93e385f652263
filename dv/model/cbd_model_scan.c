#include <string.h>

#include "cbd_model_int.h"
#include "cbd_tables.h"

#define BINS CBD_FFT
#define HISTORY 4

static struct {
  unsigned power[HISTORY][BINS];
  int slot;
  long long floor[BINS];
  int hot[BINS];
  int learn;        /* L of the next frame */
  long long frames; /* frames fed through cbd_model_scan_frame */

  /* last processed frame */
  int frame_learn;
  long long frame;
  long long bin[BINS][CBD_BIN_TONE + 1];
  int peaks;
  int peak_bin[BINS];
} scan;

static long long asr(long long x, int n) { return x >= 0 ? x >> n : ~(~x >> n); }
static long long rnd(long long x, int n) { return asr(x + (1LL << (n - 1)), n); }
static long long min2(long long a, long long b) { return a < b ? a : b; }

/* far shoulder E(a, b, c), less 3/16 of a local maximum at b that is stronger than the candidate */
static long long far_shoulder(long long s, long long a, long long b, long long c) {
  long long less;

  if (b <= s || b < a || b < c) return a;
  less = a - (b >> 3) - (b >> 4);
  return less > (a >> 2) ? less : a >> 2;
}

static int bitrev8(int n) {
  int r = 0;
  for (int i = 0; i < 8; i++) r |= ((n >> i) & 1) << (7 - i);
  return r;
}

void cbd_scan_restart(void) {
  memset(scan.power, 0, sizeof scan.power);
  memset(scan.hot, 0, sizeof scan.hot);
  scan.slot = 0;
  scan.learn = 0;
}

void cbd_scan_clear(void) {
  memset(&scan, 0, sizeof scan);
}

int cbd_scan_next_learn(void) { return scan.learn; }

static void fft(const int *iq, long long *xr, long long *xi) {
  for (int n = 0; n < BINS; n++) {
    xr[bitrev8(n)] = rnd((long long)iq[2 * n] * CBD_HANN[n], 13);
    xi[bitrev8(n)] = rnd((long long)iq[2 * n + 1] * CBD_HANN[n], 13);
  }

  for (int stage = 0; stage < 8; stage++) {
    int half = 1 << stage;
    for (int a = 0; a < BINS; a++) {
      if (a & half) continue;
      int b = a + half, m = (a & (half - 1)) << (7 - stage);
      long long c = CBD_TWIDDLE_COS[m], s = CBD_TWIDDLE_SIN[m];
      long long tr = rnd(xr[b] * c + xi[b] * s, 15);
      long long ti = rnd(xi[b] * c - xr[b] * s, 15);
      long long ar = xr[a], ai = xi[a];
      xr[a] = asr(ar + tr, 1);
      xi[a] = asr(ai + ti, 1);
      xr[b] = asr(ar - tr, 1);
      xi[b] = asr(ai - ti, 1);
    }
  }

  for (int k = 0; k < BINS; k++)
    if (xr[k] < -32768 || xr[k] > 32767 || xi[k] < -32768 || xi[k] > 32767)
      cbd_fail("scanner: FFT bin %d leaves 16 bits", k);
}

static int tone_of(int k, const long long *sum) {
  long long below = sum[(k + BINS - 1) % BINS], above = sum[(k + 1) % BINS];
  long long num = above - below, den = 2 * (2 * sum[k] - below - above);
  long long q = (num < 0 ? -num : num) * 256 / den;
  int signed_bin = k < BINS / 2 ? k : k - BINS;
  long long tone = signed_bin * 256 + (num < 0 ? -q : q);

  /* The peak field is 16 bits, so a tone past -128 bins wraps */
  return (int)((tone + 32768) & 0xFFFF) - 32768;
}

int cbd_scan_run(const int *iq, unsigned scan_cfg, unsigned scan_freeze, long long frame) {
  long long xr[BINS], xi[BINS], sum[BINS];
  int alpha_ok[BINS];
  long long alpha = scan_cfg & 0xFF, beta = (scan_cfg >> 8) & 0xFF;
  int shift = (scan_cfg >> 16) & 0xF, learn_frames = (scan_cfg >> 24) & 0xFF;
  int freeze = scan_freeze & 0xFF, learn = scan.learn;
  int peak_from = learn_frames > 4 ? learn_frames : 4;

  fft(iq, xr, xi);

  /* power and moving sum */
  for (int k = 0; k < BINS; k++) {
    scan.power[scan.slot][k] = (unsigned)(xr[k] * xr[k] + xi[k] * xi[k]);
    sum[k] = 0;
    for (int h = 0; h < HISTORY; h++) sum[k] += scan.power[h][k];
    alpha_ok[k] = learn >= 4 && 16 * sum[k] > alpha * scan.floor[k];
  }
  scan.slot = (scan.slot + 1) % HISTORY;

  /* peak tests on the floor before its update */
  scan.peaks = 0;
  for (int k = 0; k < BINS; k++) {
    long long *bin = scan.bin[k];
    long long s = sum[k];
    long long s1 = sum[(k + BINS - 1) % BINS], s2 = sum[(k + BINS - 2) % BINS];
    long long t1 = sum[(k + 1) % BINS], t2 = sum[(k + 2) % BINS], target;
    long long below = far_shoulder(s, s2, sum[(k + BINS - 3) % BINS], sum[(k + BINS - 4) % BINS]);
    long long above = far_shoulder(s, t2, sum[(k + 3) % BINS], sum[(k + 4) % BINS]);
    int near = 0, peak;

    for (int d = -2; d <= 2; d++) near |= alpha_ok[(k + d + BINS) % BINS];
    peak = learn >= peak_from && alpha_ok[k] && s > s1 && s >= t1 && 16 * s > beta * min2(s1, below) &&
           16 * s > beta * min2(t1, above);

    bin[CBD_BIN_XR] = xr[k];
    bin[CBD_BIN_XI] = xi[k];
    bin[CBD_BIN_POWER] = (long long)(xr[k] * xr[k] + xi[k] * xi[k]);
    bin[CBD_BIN_SUM] = s;
    bin[CBD_BIN_FLOOR] = scan.floor[k];
    bin[CBD_BIN_ALPHA] = alpha_ok[k];
    bin[CBD_BIN_NEAR] = near;
    bin[CBD_BIN_PEAK] = peak;
    bin[CBD_BIN_TONE] = peak ? tone_of(k, sum) : 0;
    if (peak) scan.peak_bin[scan.peaks++] = k;

    /* hot count and floor, learnt from five bins until the peak tests start */
    target = learn < peak_from ? min2((s2 + 2 * s1 + 2 * s + 2 * t1 + t2) >> 3, 2 * s) : s;
    scan.hot[k] = near ? (scan.hot[k] < 63 ? scan.hot[k] + 1 : 63) : 0;
    if (learn == 3)
      scan.floor[k] = target;
    else if (learn >= 4 && !(near && scan.hot[k] <= freeze))
      scan.floor[k] += asr(target - scan.floor[k], shift);
    bin[CBD_BIN_HOT] = scan.hot[k];
    bin[CBD_BIN_FLOOR_NEXT] = scan.floor[k];
  }

  scan.frame_learn = learn;
  scan.frame = frame;
  if (scan.learn < 255) scan.learn++;
  return scan.peaks;
}

/* DPI */

void cbd_model_scan_reset(void) { cbd_scan_clear(); }

int cbd_model_scan_frame(const int *iq, int scan_cfg, int scan_freeze) {
  return cbd_scan_run(iq, (unsigned)scan_cfg, (unsigned)scan_freeze, scan.frames++);
}

long long cbd_model_scan_bin(int k, int field) {
  if (k < 0 || k >= BINS || field < 0 || field > CBD_BIN_TONE) return 0;
  return scan.bin[k][field];
}

int cbd_model_scan_learn_count(void) { return scan.frame_learn; }

int cbd_model_scan_peak_count(void) { return scan.peaks; }

long long cbd_model_scan_peak(int n, int field) {
  if (n < 0 || n >= scan.peaks) return 0;
  int k = scan.peak_bin[n];
  switch (field) {
    case CBD_PEAK_BIN: return k;
    case CBD_PEAK_TONE: return scan.bin[k][CBD_BIN_TONE];
    case CBD_PEAK_POWER: return scan.bin[k][CBD_BIN_SUM];
    case CBD_PEAK_FRAME: return scan.frame;
    default: return 0;
  }
}
