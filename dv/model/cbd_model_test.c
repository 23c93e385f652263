#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cbd_channel.h"
#include "cbd_model.h"
#include "cbd_tables.h"

#define PI 3.14159265358979323846
#define BIN_HZ 300.0
#define LEARN_FRAMES 16
#define CARRIERS 32

enum {
  CTRL = 0x008, STATUS = 0x00C, IRQ_STATUS = 0x010, IRQ_MASK = 0x014, PILOT = 0x034, SEG_LOW = 0x080,
  SEG_HIGH = 0x084, SEG_CFG = 0x088, SEG_COMMIT = 0x0C0, CNT_CLEAR = 0x0FC, CNT_PEAKS = 0x100,
  CNT_DETECT = 0x104, CNT_MERGE = 0x108, CNT_DROP = 0x110, CNT_REC_OK = 0x114, CNT_IGNORED = 0x128,
  CNT_FRAMES = 0x138
};

static int passed, failed;

static void check(int ok, const char *format, ...) {
  va_list args;
  printf("%s ", ok ? "ok:  " : "FAIL:");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  if (ok)
    passed++;
  else
    failed++;
}

/* REGISTER ACCESS AT THE CURRENT SAMPLE COUNT */

static int reg_write(int addr, unsigned data) {
  return cbd_model_apb_write(addr, (int)data, cbd_model_sample_count(), 0);
}

static unsigned reg_read(int addr) {
  int error;
  unsigned value = (unsigned)cbd_model_apb_read(addr, &error);
  return error ? 0xDEADBEEFu : value;
}

static void setup(int ctrl, int mode, int rate, int payload) {
  cbd_model_reset(1, 1);
  reg_write(SEG_LOW, 0xFFFF8000);
  reg_write(SEG_HIGH, 0x7FFF);
  reg_write(SEG_CFG, 1 | mode << 1 | rate << 3 | (unsigned)payload << 16);
  reg_write(SEG_COMMIT, 1);
  reg_write(CTRL, ctrl);
}

/* Pushes samples up to a count, calling the hook after each one */
static void run(int chan, long long until, void (*hook)(long long count)) {
  while (cbd_model_sample_count() < until) {
    int i, q;
    cbd_chan_next(chan, &i, &q);
    cbd_model_sample(i, q);
    if (hook) hook(cbd_model_sample_count());
  }
}

/* Frame f has been processed once sample 128 f + 256 is in */
static long long frame_done(long long count) {
  return count > 256 && (count - 257) % 128 == 0 ? (count - 257) / 128 : -1;
}

static void check_clean(const char *name) {
  check(cbd_model_errors() == 0, "%s: no model errors (%s)", name, cbd_model_error_text());
}

/* SINGLE TONE */

#define TONE_FRAME 24
#define TONE_LAST_FRAME 64

static struct {
  double truth; /* bins */
  int frames, early_peaks, missing, wrong_bin, other_peaks;
  double worst;
} tone;

static void tone_hook(long long count) {
  long long frame = frame_done(count);
  int low = (int)floor(tone.truth), nearest = (int)floor(tone.truth + 0.5), found = 0;

  if (frame < 0) return;
  if (cbd_model_scan_learn_count() < LEARN_FRAMES) {
    tone.early_peaks += cbd_model_scan_peak_count();
    return;
  }

  /* From the first frame whose moving sum holds the tone whole, while its floor is frozen */
  if (frame < TONE_FRAME + 3 || frame > TONE_LAST_FRAME) return;
  tone.frames++;
  for (int p = 0; p < cbd_model_scan_peak_count(); p++) {
    int bin = (int)cbd_model_scan_peak(p, CBD_PEAK_BIN);
    double error = fabs(cbd_model_scan_peak(p, CBD_PEAK_TONE) / 256.0 - tone.truth);
    if (abs(((bin - nearest + 128) & 255) - 128) > 2) {
      tone.other_peaks++;
      continue;
    }
    found++;
    if (bin != (nearest & 255) && !(tone.truth - low == 0.5 && bin == (low & 255))) tone.wrong_bin++;
    if (error > tone.worst) tone.worst = error;
  }
  if (found != 1) tone.missing++;
}

static void run_tone(double bins) {
  int chan = cbd_chan_new("model_tone", 50.0);
  memset(&tone, 0, sizeof tone);
  tone.truth = bins;
  setup(1, 1, 1, 64);
  cbd_chan_add_cw(chan, bins * BIN_HZ, 400.0, 128 * TONE_FRAME, -1);
  run(chan, 128 * TONE_LAST_FRAME + 257, tone_hook);
  cbd_chan_free(chan);
}

static void test_tone(double bins) {
  run_tone(bins);
  check(tone.early_peaks == 0, "tone at bin %.2f: no peak in the learning period", bins);
  check(tone.frames == TONE_LAST_FRAME - TONE_FRAME - 2 && tone.missing == 0 && tone.wrong_bin == 0,
        "tone at bin %.2f: one peak at its bin in each of %d frames (%d peaks elsewhere)", bins, tone.frames,
        tone.other_peaks);
  check(tone.worst <= 0.1, "tone at bin %.2f: interpolated within %.3f bin", bins, tone.worst);
  check(reg_read(CNT_DETECT) == 0 && cbd_model_token_count() == 0 && reg_read(CNT_IGNORED) >= 1,
        "tone at bin %.2f: ignored with allocation disabled", bins);
  check_clean("tone");
}

/* STANDALONE SCANNER */

static void test_scanner(void) {
  int iq[512], chan = cbd_chan_new("model_scanner", 400.0);
  long long power[4][256] = {{0}};
  long long floor_before[256];
  double worst = 0;
  int sums = 1, load = 1, learn = 1;

  cbd_model_scan_reset();
  cbd_chan_add_cw(chan, 4321.0, 300.0, 0, -1);
  for (int frame = 0; frame < 6; frame++) {
    for (int n = 0; n < 256; n++) cbd_chan_next(chan, &iq[2 * n], &iq[2 * n + 1]);
    cbd_model_scan_frame(iq, 0x10043050, 48);

    /* bins against a floating-point DFT of the windowed frame, scaled by 1/256 */
    for (int k = 0; k < 256; k++) {
      double re = 0, im = 0;
      for (int n = 0; n < 256; n++) {
        double xr = floor((iq[2 * n] * (double)CBD_HANN[n] + 4096) / 8192);
        double xi = floor((iq[2 * n + 1] * (double)CBD_HANN[n] + 4096) / 8192);
        double angle = -2 * PI * k * n / 256;
        re += xr * cos(angle) - xi * sin(angle);
        im += xr * sin(angle) + xi * cos(angle);
      }
      worst = fmax(worst, fabs(cbd_model_scan_bin(k, CBD_BIN_XR) - re / 256));
      worst = fmax(worst, fabs(cbd_model_scan_bin(k, CBD_BIN_XI) - im / 256));
      power[frame % 4][k] = cbd_model_scan_bin(k, CBD_BIN_POWER);
      sums &= cbd_model_scan_bin(k, CBD_BIN_SUM) == power[0][k] + power[1][k] + power[2][k] + power[3][k];
    }

    /* While learning the floor follows the five-bin sum (S[k-2] + 2 S[k-1] + 2 S[k] + 2 S[k+1] + S[k+2]) / 8,
       held to at most 2 S[k] */
    for (int k = 0; k < 256 && frame >= 3; k++) {
      long long pooled = 0, next = cbd_model_scan_bin(k, CBD_BIN_FLOOR_NEXT);
      int frozen = cbd_model_scan_bin(k, CBD_BIN_NEAR) && cbd_model_scan_bin(k, CBD_BIN_HOT) <= 48;
      for (int d = -2; d <= 2; d++) pooled += (d == -2 || d == 2 ? 1 : 2) * cbd_model_scan_bin((k + d + 256) % 256, CBD_BIN_SUM);
      pooled >>= 3;
      if (pooled > 2 * cbd_model_scan_bin(k, CBD_BIN_SUM)) pooled = 2 * cbd_model_scan_bin(k, CBD_BIN_SUM);
      if (frame == 3) load &= next == pooled;
      if (frame > 3) {
        long long step = pooled - floor_before[k];
        learn &= next == (frozen ? floor_before[k] : floor_before[k] + (step >= 0 ? step >> 4 : ~(~step >> 4)));
      }
      floor_before[k] = next;
    }
  }
  /* Each of the eight stages adds at most one LSB of rounding */
  check(worst <= 8.0, "scanner: FFT within %.2f LSB of a floating-point DFT", worst);
  check(sums && load, "scanner: moving sum of four frames, floor loaded with the learning target at L = 3");
  check(learn, "scanner: floor updated towards the learning target while learning");
  cbd_chan_free(chan);
}

/* NOISE ONLY */

static void test_noise(void) {
  int chan = cbd_chan_new("model_noise", 200.0);
  setup(3, 1, 1, 64);
  run(chan, 128 * 400, NULL);
  cbd_model_flush();
  check(reg_read(CNT_FRAMES) > 390 && reg_read(CNT_DETECT) == 0 && cbd_model_token_count() == 0 &&
            cbd_model_record_count() == 0,
        "noise only: %u frames, %u peaks, no detection", reg_read(CNT_FRAMES), reg_read(CNT_PEAKS));
  check_clean("noise");
  cbd_chan_free(chan);
}

/* Noise alone gives no peak in the 18 frames after learning, as the scanner's unit test asks */
static void test_noise_after_learning(void) {
  int iq[512], peaks = 0, chan = cbd_chan_new("model_scanner_noise", 80.0 * sqrt(2.0));

  cbd_model_scan_reset();
  for (int frame = 0; frame < 34; frame++) {
    for (int n = 0; n < 128; n++) {
      iq[2 * n] = iq[2 * n + 256];
      iq[2 * n + 1] = iq[2 * n + 257];
    }
    for (int n = frame == 0 ? 0 : 128; n < 256; n++) cbd_chan_next(chan, &iq[2 * n], &iq[2 * n + 1]);
    cbd_model_scan_frame(iq, 0x10043050, 48);
    if (frame >= LEARN_FRAMES) peaks += cbd_model_scan_peak_count();
  }
  check(peaks == 0, "scanner: noise only, %d peaks in the 18 frames after learning", peaks);
  cbd_chan_free(chan);
}

/* SINGLE BURST AT 6 AND 20 DB */

static unsigned record_total(void) {
  unsigned total = 0;
  for (int status = 0; status < 4; status++) total += reg_read(CNT_REC_OK + 4 * status);
  return total;
}

static void test_burst(int mode, int rate, double ebn0) {
  int chan = cbd_chan_new("model_burst", 50.0), baud = rate ? 4800 : 2400;
  double freq = 3210.0;
  long long start = 8000, end;
  int tone_error = 0, token_start_ok = 0;

  setup(3, mode, rate, 256);
  cbd_chan_add_burst(chan, mode, baud, start, 0.0, 0.0, freq, 0.0, 40.0, ebn0, 256, 0, 0, -1);
  end = cbd_chan_burst_end(chan, 0);
  run(chan, end + 3000, NULL);
  if (cbd_model_token_count() >= 1) {
    tone_error = abs((short)(cbd_model_token(0, CBD_TOKEN_FREQ) >> 16) - (int)lround(freq / BIN_HZ * 256));
    token_start_ok = cbd_model_token(0, CBD_TOKEN_START) >= start - 1024 && cbd_model_token(0, CBD_TOKEN_START) <= start;
  }
  check(reg_read(CNT_DETECT) == 1 && cbd_model_token_count() == 1 && tone_error <= 128 && token_start_ok,
        "%d baud at %.0f dB: one detection, tone %d/256 bin off, start %lld for a burst at %lld", baud, ebn0,
        tone_error, cbd_model_token(0, CBD_TOKEN_START), start);

  /* release after the record, then the context is free from the next frame */
  check(cbd_model_record_count() == 1 && cbd_model_busy() == 1 && (reg_read(STATUS) & 3) == 2,
        "%d baud at %.0f dB: one record, context 0 busy, record pending", baud, ebn0);
  check(record_total() == 0 && !(reg_read(IRQ_STATUS) & 4), "%d baud at %.0f dB: record not counted before release",
        baud, ebn0);
  cbd_model_release(0, cbd_model_sample_count());
  check(record_total() == 1 && (reg_read(IRQ_STATUS) & 4), "%d baud at %.0f dB: record counted at release", baud,
        ebn0);
  run(chan, cbd_model_sample_count() + 256, NULL);
  check(cbd_model_busy() == 0 && reg_read(STATUS) == 1, "%d baud at %.0f dB: released, pipeline idle", baud, ebn0);
  check_clean("burst");
  cbd_chan_free(chan);
}

/* 32 CARRIERS AND A 33RD BURST */

#define CARRIER_START 12000
#define LATE_START 30000
#define LATE_HZ 20000.0

enum { RELEASE_NONE, RELEASE_AT_TICK, RELEASE_AFTER_TICK };

static struct {
  int release;
  long long release_frame, drop_frame;
  int released_ctx;
  unsigned drops;
} carriers;

static void carrier_hook(long long count) {
  long long frame = frame_done(count);
  long long tick = 128 * carriers.release_frame + 255;

  if (frame >= 0 && carriers.drop_frame < 0 && reg_read(CNT_DROP) > carriers.drops) carriers.drop_frame = frame;

  /* release in the cycle of the tick or in the cycle after it */
  if (carriers.release != RELEASE_NONE && count == tick + 1 && cbd_model_record_count() > 0) {
    carriers.released_ctx = (cbd_model_record_word(0, 0) >> 8) & 31;
    cbd_model_release(carriers.released_ctx, carriers.release == RELEASE_AT_TICK ? tick : tick + 1);
  }
}

static void run_carriers(double offset_hz, int release, long long release_frame) {
  int chan = cbd_chan_new("model_carriers", 20.0);

  memset(&carriers, 0, sizeof carriers);
  carriers.release = release;
  carriers.release_frame = release_frame;
  carriers.drop_frame = -1;
  carriers.released_ctx = -1;
  setup(3, 1, 1, 64);
  for (int c = 0; c < CARRIERS; c++)
    cbd_chan_add_burst(chan, 1, 4800, CARRIER_START, 0.0, 0.0, -14100.0 + offset_hz + 900.0 * c, 0.0, 37.0 * c, 20.0,
                       64, 0, 0, -1);
  cbd_chan_add_burst(chan, 1, 4800, LATE_START, 0.0, 0.0, LATE_HZ, 0.0, 0.0, 20.0, 64, 0, 0, -1);

  run(chan, LATE_START, carrier_hook);
  carriers.drops = reg_read(CNT_DROP);
  run(chan, LATE_START + 12000, carrier_hook);
  cbd_model_flush();
  cbd_chan_free(chan);
}

static int by_value(const void *a, const void *b) {
  int x = *(const int *)a, y = *(const int *)b;
  return (x > y) - (x < y);
}

/* Worst distance in bins between the sorted coarse tones and the sorted carriers */
static double coarse_error(double offset_hz) {
  int tones[CARRIERS];
  double worst = 0;
  if (cbd_model_token_count() < CARRIERS) return 1e9;
  for (int t = 0; t < CARRIERS; t++) tones[t] = (short)(cbd_model_token(t, CBD_TOKEN_FREQ) >> 16);
  qsort(tones, CARRIERS, sizeof tones[0], by_value);
  for (int c = 0; c < CARRIERS; c++) {
    double error = fabs(tones[c] / 256.0 - (-14100.0 + offset_hz + 900.0 * c) / BIN_HZ);
    if (error > worst) worst = error;
  }
  return worst;
}

static void test_carriers(double offset_hz, const char *name) {
  unsigned detect, busy;
  double worst;

  run_carriers(offset_hz, RELEASE_NONE, 0);
  worst = coarse_error(offset_hz);
  check(carriers.drops == 0 && worst <= 1.5,
        "32 carriers %s: every carrier allocated, coarse tones within %.3f bin, inside the merge radius", name, worst);

  detect = reg_read(CNT_DETECT);
  busy = (unsigned)cbd_model_busy();
  check(detect == CARRIERS + 1 && reg_read(CNT_DROP) == 1 && cbd_model_token_count() == CARRIERS &&
            busy == 0xFFFFFFFFu,
        "32 carriers %s: 33rd burst gives one drop (%u detections, %u drops)", name, detect, reg_read(CNT_DROP));
  check(detect == 0 + reg_read(CNT_DROP) + CARRIERS, "32 carriers %s: detections = records sent + drops + busy", name);
  reg_write(IRQ_MASK, 1);
  check((reg_read(IRQ_STATUS) & 1) && cbd_model_irq(), "32 carriers %s: drop interrupt", name);
  reg_write(IRQ_STATUS, 1);
  check(!(reg_read(IRQ_STATUS) & 1) && !cbd_model_irq(), "32 carriers %s: drop interrupt cleared", name);
  check_clean("carriers");
}

/* Coarse words against the frequency estimate's range of +-282 Hz at 4,800 baud */
static void coarse_range(void) {
  for (int placement = 0; placement < 2; placement++) {
    double offset_hz = placement ? 150.0 : 0.0, worst;
    run_carriers(offset_hz, RELEASE_NONE, 0);
    worst = coarse_error(offset_hz);
    check(worst * BIN_HZ <= 282.0, "32 carriers %s: coarse words within %.0f Hz of their carriers",
          placement ? "between bins" : "at bin centres", worst * BIN_HZ);
  }
}

static void test_release_rule(void) {
  long long frame;
  int ctx;

  run_carriers(0.0, RELEASE_NONE, 0);
  frame = carriers.drop_frame;
  check(frame > LATE_START / 128, "release rule: 33rd burst dropped in frame %lld", frame);

  /* stamp 128 f + 255 is applied before the peaks of frame f */
  run_carriers(0.0, RELEASE_AT_TICK, frame);
  ctx = carriers.released_ctx;
  check(ctx >= 0 && reg_read(CNT_DROP) == 0 && cbd_model_token_count() == CARRIERS + 1 &&
            cbd_model_token(CARRIERS, CBD_TOKEN_CTX) == ctx && cbd_model_token(CARRIERS, CBD_TOKEN_FRAME) == frame,
        "release rule: stamp 128 f + 255 frees context %d for frame %lld", ctx, frame);
  check_clean("release at tick");

  /* stamp 128 f + 256 waits for frame f + 1 */
  run_carriers(0.0, RELEASE_AFTER_TICK, frame);
  ctx = carriers.released_ctx;
  check(ctx >= 0 && reg_read(CNT_DROP) == 1 && carriers.drop_frame == frame &&
            cbd_model_token_count() == CARRIERS && (unsigned)cbd_model_busy() == (0xFFFFFFFFu & ~(1u << ctx)),
        "release rule: stamp 128 f + 256 leaves frame %lld with a drop, context %d free after it", frame, ctx);
  check_clean("release after tick");
}

/* TONE REFINEMENT WHILE PENDING */

static int alloc_frame(long long frame, int tone, long long power) {
  cbd_model_alloc_marker(frame);
  return cbd_model_alloc_peak(frame, tone, power);
}

static void test_pending_tone(void) {
  int ok;

  cbd_model_reset(1, 1);
  reg_write(CTRL, 3);
  reg_write(SEG_LOW, (unsigned)-2000);
  reg_write(SEG_HIGH, 2000);
  reg_write(SEG_CFG, 0x08000009);
  reg_write(SEG_COMMIT, 1);

  ok = alloc_frame(10, 100, 50) == CBD_ALLOC_NEW;
  ok &= alloc_frame(11, 150, 40) == CBD_ALLOC_MERGED && cbd_model_alloc_entry(0, CBD_ENTRY_TONE) == 100;
  ok &= alloc_frame(12, 180, 60) == CBD_ALLOC_MERGED && cbd_model_alloc_entry(0, CBD_ENTRY_TONE) == 180;
  ok &= alloc_frame(13, 180, 60) == CBD_ALLOC_MERGED && cbd_model_alloc_entry(0, CBD_ENTRY_TONE) == 180;
  check(ok, "pending tone: a merged peak with a larger S replaces the tone, a smaller or equal one does not");

  /* the radius is taken from the replaced tone */
  ok = alloc_frame(14, 560, 70) == CBD_ALLOC_MERGED && cbd_model_alloc_entry(0, CBD_ENTRY_TONE) == 560;
  ok &= alloc_frame(15, 100, 10) == CBD_ALLOC_NEW && cbd_model_alloc_entry(1, CBD_ENTRY_STATE) == CBD_TONE_PENDING;
  check(ok, "pending tone: merge radius measured from the replaced tone");

  for (long long f = 16; f < 20; f++) alloc_frame(f, 560, 1);
  ok = alloc_frame(20, 560, 1) == CBD_ALLOC_ALLOCATED && cbd_model_token_count() == 1 &&
       cbd_model_token(0, CBD_TOKEN_FREQ) == (560LL << 16) && cbd_model_token(0, CBD_TOKEN_UW_THR) == 80 &&
       cbd_model_token(0, CBD_TOKEN_CAR_ACQ_KP) == 802 && cbd_model_token(0, CBD_TOKEN_CAR_TRK_KI) == 59 &&
       cbd_model_token(0, CBD_TOKEN_TIM_KP) == 770;
  ok &= alloc_frame(21, 600, 1000) == CBD_ALLOC_MERGED && cbd_model_alloc_entry(0, CBD_ENTRY_TONE) == 560;
  check(ok && reg_read(CNT_MERGE) == 10, "pending tone: confirmed with the strongest tone, kept once tracked");
  check_clean("pending tone");
}

/* SCANNER RESTART */

static void test_scan_restart(void) {
  int chan = cbd_chan_new("model_restart", 200.0), ok = 1, hot = 1;
  long long floor_before[256];

  /* before L = 4 the alpha test and near are false and the hot counts stay at zero */
  setup(1, 1, 1, 64);
  run(chan, 257, NULL);
  for (int k = 0; k < 256; k++) {
    ok &= cbd_model_scan_bin(k, CBD_BIN_FLOOR) == 0 && cbd_model_scan_bin(k, CBD_BIN_ALPHA) == 0;
    hot &= cbd_model_scan_bin(k, CBD_BIN_HOT) == 0 && cbd_model_scan_bin(k, CBD_BIN_NEAR) == 0;
  }
  check(ok && hot && cbd_model_scan_learn_count() == 0, "scanner restart: no alpha test or hot count before L = 4");

  run(chan, 128 * 40 + 257, NULL);
  for (int k = 0; k < 256; k++) floor_before[k] = cbd_model_scan_bin(k, CBD_BIN_FLOOR_NEXT);
  reg_write(CTRL, 0);
  run(chan, 128 * 44, NULL);
  reg_write(CTRL, 1);
  run(chan, 128 * 43 + 257, NULL);

  ok = cbd_model_scan_learn_count() == 0;
  hot = 1;
  for (int k = 0; k < 256; k++) {
    ok &= floor_before[k] > 0 && cbd_model_scan_bin(k, CBD_BIN_FLOOR) == floor_before[k];
    hot &= cbd_model_scan_bin(k, CBD_BIN_HOT) == cbd_model_scan_bin(k, CBD_BIN_NEAR);
  }
  check(ok && hot, "scanner restart: floor kept, hot counts cleared with the history");
  check_clean("scanner restart");
  cbd_chan_free(chan);
}

/* REGISTERS */

static const struct {
  int addr;
  unsigned value;
} reset_values[] = {
    {0x000, 0xCBD00100}, {0x004, 0x00202003}, {0x008, 0}, {0x00C, 0x1}, {0x010, 0}, {0x014, 0}, {0x018, 0},
    {0x01C, 0}, {0x020, 0x10043050}, {0x024, 48}, {0x028, 384}, {0x02C, 256}, {0x030, 0x1ACFFC1D},
    {0x034, 0x396C}, {0x038, 0x00183050}, {0x03C, 288}, {0x040, 0x02010322}, {0x044, 0x003B0112},
    {0x048, 0x03DA0302}, {0x04C, 0x02010322}, {0x050, 0x00E7021E}, {0x054, 0x03DA0302},
};

static int write_rejected(int addr, unsigned data, int strb) {
  unsigned before = reg_read(addr);
  int error = cbd_model_apb_write_strb(addr, (int)data, strb, cbd_model_sample_count(), 0);
  return error && reg_read(addr) == before;
}

static void test_registers(void) {
  static const int unmapped[] = {0x058, 0x07C, 0x08C, 0x0BC, 0x0C4, 0x0F8, 0x140, 0xFFC};
  static const int write_only[] = {0x0C0, 0x0FC};
  static const int read_only[] = {0x000, 0x004, 0x00C, 0x018, 0x01C, 0x100, 0x138, 0x13C};
  int ok = 1, error;

  cbd_model_reset(1, 1);
  for (size_t r = 0; r < sizeof reset_values / sizeof reset_values[0]; r++) ok &= reg_read(reset_values[r].addr) == reset_values[r].value;
  for (int s = 0; s < 4; s++)
    ok &= reg_read(SEG_LOW + 16 * s) == 0 && reg_read(SEG_HIGH + 16 * s) == 0 && reg_read(SEG_CFG + 16 * s) == 0x08000000;
  for (int c = 0; c < 16; c++) ok &= reg_read(0x100 + 4 * c) == 0;
  check(ok, "registers: reset values");

  ok = 1;
  for (size_t a = 0; a < sizeof unmapped / sizeof unmapped[0]; a++) {
    cbd_model_apb_read(unmapped[a], &error);
    ok &= error && cbd_model_apb_write(unmapped[a], 1, 0, 0);
  }
  check(ok, "registers: unmapped addresses give PSLVERR on read and write");

  ok = 1;
  for (size_t a = 0; a < sizeof write_only / sizeof write_only[0]; a++) {
    cbd_model_apb_read(write_only[a], &error);
    ok &= error;
  }
  for (size_t a = 0; a < sizeof read_only / sizeof read_only[0]; a++) ok &= write_rejected(read_only[a], 0xFFFFFFFF, 0xF);
  check(ok, "registers: read of write-only and write of read-only give PSLVERR");

  ok = write_rejected(CTRL, 3, 0x7) && write_rejected(CTRL, 3, 0x0) && write_rejected(0x0C0, 1, 0xE);
  check(ok, "registers: partial strobes give PSLVERR and change nothing");

  /* balance rule: eight ones, runs up to three, alternation up to four */
  ok = write_rejected(PILOT, 0x08EF, 0xF) && write_rejected(PILOT, 0x11D7, 0xF) && write_rejected(PILOT, 0x1377, 0xF) &&
       write_rejected(PILOT, 0x1137, 0xF) && write_rejected(PILOT, 0x5555, 0xF);
  ok &= reg_write(PILOT, 0xE31C) == 0 && reg_read(PILOT) == 0xE31C;
  ok &= reg_write(PILOT, 0xABCD396C) == 0 && reg_read(PILOT) == 0x396C;
  check(ok, "registers: PILOT balance rule");

  ok = write_rejected(SEG_CFG, 0x00000001, 0xF) && write_rejected(SEG_CFG, 0x08010001, 0xF) &&
       write_rejected(SEG_CFG + 16, 0x00400007, 0xF);
  ok &= reg_write(SEG_CFG, 0x08000005) == 0 && reg_read(SEG_CFG) == 0x08000005;
  ok &= reg_write(SEG_CFG + 48, 0xF0010000) == 0 && reg_read(SEG_CFG + 48) == 0x00010000;
  ok &= write_rejected(SEG_LOW, 0x00018000, 0xF) && write_rejected(SEG_HIGH + 32, 0xFFFF7FFF, 0xF);
  ok &= reg_write(SEG_LOW, 0xFFFF8000) == 0 && reg_read(SEG_LOW) == 0xFFFF8000;
  ok &= reg_write(SEG_HIGH, 0x00007FFF) == 0 && reg_read(SEG_HIGH) == 0x7FFF;
  check(ok, "registers: segment payload, mode and sign checks");

  ok = reg_write(CTRL, 0xFFFFFFFF) == 0 && reg_read(CTRL) == 3 && reg_write(0x028, 0xFFFFFFFF) == 0 &&
       reg_read(0x028) == 0x3FF && reg_write(0x020, 0xFFFFFFFF) == 0 && reg_read(0x020) == 0xFF0FFFFF;
  ok &= reg_write(IRQ_STATUS, 0xF) == 0 && reg_read(IRQ_STATUS) == 0 && reg_write(IRQ_MASK, 0xFF) == 0 &&
        reg_read(IRQ_MASK) == 0xF && !cbd_model_irq();
  check(ok, "registers: reserved bits read zero, IRQ_STATUS is write-one-to-clear");

  cbd_model_reset(0, 1);
  ok = reg_read(0x004) == 0x00202002 && reg_write(SEG_CFG, 0x08000005) == 0 && reg_read(SEG_CFG) == 0x08000001 &&
       reg_write(SEG_CFG, 0x08000003) == 0 && reg_read(SEG_CFG) == 0x08000001 && write_rejected(SEG_CFG, 0x08000007, 0xF);
  cbd_model_reset(1, 0);
  ok &= reg_read(0x004) == 0x00202001;
  check(ok, "registers: builds without QPSK or Es/N0");

  /* shadow table is used only after the commit, from the next marker */
  cbd_model_reset(1, 1);
  reg_write(CTRL, 3);
  reg_write(SEG_LOW, (unsigned)-1000);
  reg_write(SEG_HIGH, 1000);
  reg_write(SEG_CFG, 0x08000009);
  cbd_model_alloc_marker(10);
  ok = cbd_model_alloc_peak(10, 0, 1) == CBD_ALLOC_OUT_OF_BAND;
  reg_write(SEG_COMMIT, 1);
  ok &= cbd_model_alloc_peak(10, 0, 1) == CBD_ALLOC_OUT_OF_BAND;
  cbd_model_alloc_marker(11);
  ok &= cbd_model_alloc_peak(11, 0, 1) == CBD_ALLOC_NEW && cbd_model_alloc_peak(11, 1001, 1) == CBD_ALLOC_OUT_OF_BAND;
  ok &= cbd_model_alloc_entry(0, CBD_ENTRY_STATE) == CBD_TONE_PENDING && cbd_model_alloc_entry(0, CBD_ENTRY_START) == 128 * 8 - 256;
  check(ok && reg_read(CNT_PEAKS) == 4 && reg_read(0x10C) == 3, "registers: segment commit seen from the next frame marker");
  reg_write(CNT_CLEAR, 0);
  ok = reg_read(CNT_PEAKS) == 4;
  reg_write(CNT_CLEAR, 1);
  check(ok && reg_read(CNT_PEAKS) == 0 && reg_read(0x10C) == 0, "registers: CNT_CLEAR bit 0 clears the counters");
  check_clean("registers");
}

/* FRAME TICK SNAPSHOT */

static void push(long long count) {
  while (cbd_model_sample_count() < count) cbd_model_sample(0, 0);
}

static void test_snapshot(void) {
  const long long tick = 128 * 2 + 255;
  unsigned frames[4];

  /* write in the tick cycle, called before and after the tick sample */
  for (int order = 0; order < 2; order++) {
    cbd_model_reset(1, 1);
    push(tick + order);
    cbd_model_apb_write(CTRL, 1, tick, 1);
    push(tick + 2);
    frames[order] = reg_read(CNT_FRAMES);
  }

  /* write in the cycle before the tick */
  cbd_model_reset(1, 1);
  push(tick);
  cbd_model_apb_write(CTRL, 1, tick, 0);
  push(tick + 2);
  frames[2] = reg_read(CNT_FRAMES);
  push(tick + 2 + 128);
  frames[3] = reg_read(CNT_FRAMES);
  check(frames[0] == 0 && frames[1] == 0 && frames[2] == 1 && frames[3] == 2,
        "snapshot: a write in the tick cycle is seen from the next frame (frames %u %u %u %u)", frames[0], frames[1],
        frames[2], frames[3]);
  check_clean("snapshot");

  cbd_model_apb_write(CTRL, 1, tick, 0);
  check(cbd_model_errors() == 1, "snapshot: a write called after its frame was processed is flagged");
}

/* INTERPOLATION OVER A WHOLE BIN */

static void interp_sweep(void) {
  for (int step = 0; step < 20; step++) {
    double bins = 20 + step / 20.0;
    run_tone(bins);
    check(tone.worst <= 0.125 && tone.missing == 0, "interpolation at bin %.2f: within %.3f bin", bins, tone.worst);
  }
}

int main(int argc, char **argv) {
  if (argc > 1 && strcmp(argv[1], "interp") == 0) {
    interp_sweep();
  } else if (argc > 1 && strcmp(argv[1], "coarse") == 0) {
    coarse_range();
  } else {
    test_registers();
    test_snapshot();
    test_scanner();
    test_scan_restart();
    test_pending_tone();
    test_tone(10.0);
    test_tone(10.1);
    test_tone(10.5);
    test_tone(10.9);
    test_tone(-37.1);
    test_noise();
    test_noise_after_learning();
    test_burst(1, 1, 6.0);
    test_burst(1, 1, 20.0);
    test_burst(0, 0, 6.0);
    test_burst(0, 0, 20.0);
    test_carriers(0.0, "at bin centres");
    test_carriers(150.0, "between bins");
    test_release_rule();
  }
  printf("model-test: %d passed, %d failed\n", passed, failed);
  return failed != 0;
}
