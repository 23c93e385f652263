#include "cbd_channel.h"
#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#define PI 3.14159265358979323846
static int fails;
#define CHECK(c, ...) do { if (!(c)) { fails++; printf("FAIL: "); } else printf("ok:   "); \
                           printf(__VA_ARGS__); printf("\n"); } while (0)

static double k = 1; /* set in main so that the truncated pulse has unit energy */
static float rrcf(double t) { /* RRC, 0.35, +-8 symbols */
  const double b = 0.35;
  double d = 1 - 16 * b * b * t * t;
  if (fabs(t) >= 8) return 0;
  if (fabs(t) < 1e-9) return (float)(k * (1 - b + 4 * b / PI));
  if (fabs(d) < 1e-9)
    return (float)(k * b / sqrt(2) * ((1 + 2 / PI) * sin(PI / (4 * b)) + (1 - 2 / PI) * cos(PI / (4 * b))));
  return (float)(k * (sin(PI * t * (1 - b)) + 4 * b * t * cos(PI * t * (1 + b))) / (PI * t * d));
}

static float *zr, *zi; /* derotated stream */
static int *xi, *xq;
static long long gen(int h, long long n) { /* generate n samples into xi/xq */
  xi = realloc(xi, n * sizeof *xi); xq = realloc(xq, n * sizeof *xq);
  zr = realloc(zr, n * sizeof *zr); zi = realloc(zi, n * sizeof *zi);
  for (long long k = 0; k < n; k++) cbd_chan_next(h, &xi[k], &xq[k]);
  return n;
}
/* z = x * exp(-j*(phi0 + 2pi(f t + r t^2/2) + step after nstep)), t from t0 */
static void derot(long long n, double t0, double f, double r, double phi_deg,
                  long long nstep, double step_deg) {
  for (long long k = 0; k < n; k++) {
    double t = (k - t0) / 76800.0;
    double ph = phi_deg * PI / 180 + 2 * PI * (f * t + 0.5 * r * t * t) + (k >= nstep ? step_deg * PI / 180 : 0);
    zr[k] = (float)(xi[k] * cos(ph) + xq[k] * sin(ph));
    zi[k] = (float)(xq[k] * cos(ph) - xi[k] * sin(ph));
  }
}
/* matched filter of z at centre c (samples), scaled so a symbol of amp A gives A */
static void mf(double c, int sps, long long n, double *yr, double *yi) {
  float sr = 0, si = 0, e = 0;
  for (long long k = (long long)ceil(c - 8 * sps); k <= (long long)floor(c + 8 * sps); k++) {
    float p = rrcf((k - c) / sps);
    if (k < 0 || k >= n) continue;
    sr += zr[k] * p; si += zi[k] * p; e += p * p;
  }
  *yr = sr / e; *yi = si / e;
}
/* expected symbol s of burst b (independent of library internals except bits) */
static void expect(int h, int b, int mode, int s, double *ar, double *ai) {
  double s0 = mode ? sqrt(0.5) : 1, sg = 1;
  int L = cbd_chan_burst_nbits(h, b) / (mode ? 2 : 1);
  if (s >= 128 && s < 160) sg = ((s - 128) & 1) ? 1 : -1;
  else if (s >= 160 && s < 192) sg = 1 - 2 * (int)((0x1ACFFC1Du >> (31 - (s - 160))) & 1);
  else if (s >= 192) {
    int j = s - 192, blk = j / 272, o = j % 272, d = blk * 256 + o;
    if (o >= 256 || d >= L) { sg = 1 - 2 * (int)((0x396Cu >> (15 - (o - 256))) & 1); }
    else if (mode == 0) { *ar = 1 - 2 * cbd_chan_burst_bit(h, b, d); *ai = 0; return; }
    else { *ar = s0 * (1 - 2 * cbd_chan_burst_bit(h, b, 2 * d)); *ai = s0 * (1 - 2 * cbd_chan_burst_bit(h, b, 2 * d + 1)); return; }
  }
  *ar = sg * s0; *ai = mode ? sg * s0 : 0;
  if (mode == 2 && s >= 128 && s < 160) *ai = s0;
}

static const char *MN[3] = {"BPSK", "QPSK", "OQPSK"};

/* noise-free burst, offsets, ramp, phase step: recover every symbol and bit */
static void test_symbols(int mode, int rate) {
  int sps = 76800 / rate, L = 512, h = cbd_chan_new("selftest_symbols", 0), nsym, nbad = 0, nbits = 0;
  double A = 500, f = mode == 1 ? -11000.5 : 4321.5, r = 60, phi = 33, frac = 0.37 * sps, ppm = 80, emax = 0;
  long long st = 3000, n, nstep;
  int b = cbd_chan_add_burst(h, mode, rate, st, frac, ppm, f, r, phi, A, L, 0, 0, -1);
  cbd_chan_add_phase_step(h, b, 300, 50);
  nsym = cbd_chan_burst_nsym(h, b);
  CHECK(nsym == 192 + 512 + 16 && cbd_chan_burst_nbits(h, b) == L * (mode ? 2 : 1), "%s %d: nsym %d", MN[mode], rate, nsym);
  n = gen(h, cbd_chan_burst_end(h, b) + 100);
  double T = sps * (1 + ppm * 1e-6), t0 = st + frac;
  CHECK(fabs(cbd_chan_burst_uw_pos(h, b) - (t0 + 160 * T)) < 1e-9, "%s %d: uw_pos %.4f", MN[mode], rate, cbd_chan_burst_uw_pos(h, b));
  nstep = (long long)ceil(t0 + 300 * T);
  derot(n, t0, f, r, phi, nstep, 50);
  for (int s = 0; s < nsym; s++) {
    double c = t0 + s * T, yr, yi, yq, dum, ar, ai;
    mf(c, sps, n, &yr, &yi);
    if (mode == 2) mf(c + T / 2, sps, n, &dum, &yq), yi = yq;
    expect(h, b, mode, s, &ar, &ai);
    double e = hypot(yr / A - ar, yi / A - ai);
    if (e > emax) emax = e;
    if (s >= 192 && (s - 192) % 272 < 256) { /* data symbol: hard decisions */
      int d = (s - 192) / 272 * 256 + (s - 192) % 272;
      if (mode == 0) nbad += (yr < 0) != cbd_chan_burst_bit(h, b, d), nbits++;
      else nbad += ((yr < 0) != cbd_chan_burst_bit(h, b, 2 * d)) + ((yi < 0) != cbd_chan_burst_bit(h, b, 2 * d + 1)), nbits += 2;
    }
  }
  CHECK(emax < 0.03, "%s %d: all %d symbols (carrier/alt/UW/pilot/data) match, max |err| %.4f", MN[mode], rate, nsym, emax);
  CHECK(nbad == 0 && nbits == cbd_chan_burst_nbits(h, b), "%s %d: %d payload bits, %d errors", MN[mode], rate, nbits, nbad);
  cbd_chan_free(h);
}

/* signal power A^2 (carrier and payload), Es/N0 at Eb/N0 = 6 dB, OQPSK delay */
static void test_power(int mode, int rate) {
  int sps = 76800 / rate, L = 2048, bps = mode ? 2 : 1;
  double A = 400, pc = 0, pd = 0, T = sps, t0 = 2000;
  int h = cbd_chan_new("selftest_power", 0), b = cbd_chan_add_burst(h, mode, rate, 2000, 0, 0, 0, 0, 0, A, L, 0, 0, -1);
  long long n = gen(h, cbd_chan_burst_end(h, b)), a, e;
  a = (long long)t0 + 8 * sps; e = (long long)t0 + 120 * sps;
  for (long long k = a; k < e; k++) pc += (double)xi[k] * xi[k] + (double)xq[k] * xq[k];
  pc /= (double)(e - a) * A * A;
  a = (long long)ceil(cbd_chan_burst_sym_pos(h, b, 192)); e = (long long)cbd_chan_burst_sym_pos(h, b, cbd_chan_burst_nsym(h, b) - 1);
  for (long long k = a; k < e; k++) pd += (double)xi[k] * xi[k] + (double)xq[k] * xq[k];
  pd /= (double)(e - a) * A * A;
  CHECK(fabs(pc - 1) < 0.02 && fabs(pd - 1) < 0.05, "%s %d: power/A^2 carrier %.4f payload %.4f", MN[mode], rate, pc, pd);
  if (mode) { /* Q-delay: correlate Im(mf) with Q symbols vs offset */
    int best = -99; double bc = -1e30;
    derot(n, t0, 0, 0, 0, n, 0);
    for (int d = -sps; d <= sps; d++) {
      double cs = 0, yr, yi, ar, ai;
      for (int s = 192; s < 192 + 512; s++) {
        mf(t0 + s * T + d, sps, n, &yr, &yi);
        expect(h, b, mode, s, &ar, &ai);
        cs += yi * ai;
      }
      if (cs > bc) bc = cs, best = d;
    }
    CHECK(best == (mode == 2 ? sps / 2 : 0), "%s %d: Q best correlation at +%d samples (T/2 = %d)", MN[mode], rate, best, sps / 2);
  }
  cbd_chan_free(h);
  /* Es/N0: data-aided estimate from the matched filter at known timing, 4 bursts */
  h = cbd_chan_new("selftest_esn0", 120);
  double m = 0, v = 0, yr, yi, yq, dum, ar, ai, *Y = malloc(4 * 4 * L * sizeof *Y);
  long long span = 0;
  for (int j = 0; j < 4; j++) {
    b = cbd_chan_add_burst(h, mode, rate, 2000 + j * span, 0, 0, 0, 0, 0, 6.0, L, 0, 0, -1);
    span = cbd_chan_burst_end(h, 0);
  }
  n = gen(h, cbd_chan_burst_end(h, 3));
  derot(n, 0, 0, 0, 0, n, 0);
  for (int j = 0; j < 4; j++)
    for (int d = 0; d < L; d++) {
      int s = cbd_chan_burst_data_sym(h, j, d), o = 4 * (j * L + d);
      double c = cbd_chan_burst_sym_pos(h, j, s);
      if (fabs(c - (2000 + j * span + s * T)) > 1e-9) fails++, printf("FAIL: burst %d sym %d pos %.3f\n", j, s, c);
      mf(c, sps, n, &yr, &yi);
      if (mode == 2) mf(c + T / 2, sps, n, &dum, &yq), yi = yq;
      expect(h, j, mode, s, &ar, &ai);
      Y[o] = yr; Y[o + 1] = yi; Y[o + 2] = ar; Y[o + 3] = ai;
      m += (yr * ar + yi * ai) / (4 * L);
    }
  for (int d = 0; d < 4 * L; d++)
    v += (pow(Y[4 * d] - m * Y[4 * d + 2], 2) + pow(Y[4 * d + 1] - m * Y[4 * d + 3], 2)) / (4 * L);
  double es = 10 * log10(m * m / v), want = 6 + 10 * log10(bps);
  CHECK(fabs(es - want) < 0.3, "%s %d: Eb/N0 6 dB -> measured Es/N0 %.2f dB (want %.2f), A %.2f", MN[mode], rate, es, want, cbd_chan_burst_amp(h, b));
  free(Y);
  cbd_chan_free(h);
}

static void test_noise(void) {
  double sg = 150, pi = 0, pq = 0, mi = 0, mq = 0, cr = 0;
  long long N = 768000, nz = 0;
  int h = cbd_chan_new("selftest_noise", sg), h2 = cbd_chan_new("selftest_noise", sg), h3 = cbd_chan_new("other", sg), same = 1, diff = 0;
  for (long long k = 0; k < N; k++) {
    int i, q, i2, q2;
    cbd_chan_next(h, &i, &q);
    cbd_chan_next(h2, &i2, &q2);
    same &= i == i2 && q == q2;
    cbd_chan_next(h3, &i2, &q2);
    diff += i != i2;
    mi += i; mq += q; pi += (double)i * i; pq += (double)q * q; cr += (double)i * q;
    nz += i == 0 && q == 0;
  }
  mi /= N; mq /= N; pi /= N; pq /= N; cr /= N;
  CHECK(fabs((pi + pq) / (sg * sg) - 1) < 0.01 && fabs(2 * pi / (sg * sg) - 1) < 0.015 && fabs(2 * pq / (sg * sg) - 1) < 0.015,
        "noise power/sigma^2 %.4f (I %.4f Q %.4f)", (pi + pq) / (sg * sg), 2 * pi / (sg * sg), 2 * pq / (sg * sg));
  CHECK(fabs(mi) < 1 && fabs(mq) < 1 && fabs(cr) / (sg * sg) < 0.01, "noise mean %.3f %.3f, I.Q corr %.4f", mi, mq, cr / (sg * sg));
  CHECK(same && diff > N / 2, "seed names: same name identical, other name differs (%lld/%lld)", (long long)diff, N);
  cbd_chan_free(h); cbd_chan_free(h2); cbd_chan_free(h3);
}

static void test_cw(void) {
  int N = 7680, h = cbd_chan_new("selftest_cw", 0), k1 = -1, k2 = -1, zero = 1;
  double m1 = 0, m2 = 0, *cs = malloc(N * sizeof *cs), *sn = malloc(N * sizeof *sn);
  cbd_chan_add_cw(h, 3210, 300, 1000, 1000 + N);
  cbd_chan_add_cw(h, -12000, 150, 1000, 1000 + N);
  long long n = gen(h, 1000 + N + 500);
  for (long long k = 0; k < n; k++)
    if (k < 1000 || k >= 1000 + N) zero &= xi[k] == 0 && xq[k] == 0;
  for (int k = 0; k < N; k++) cs[k] = cos(2 * PI * k / N), sn[k] = sin(2 * PI * k / N);
  for (int f = 0; f < N; f++) { /* DFT bin f = f*10 Hz */
    double re = 0, im = 0;
    for (int k = 0; k < N; k++) {
      int ix = (int)((long long)f * k % N);
      re += xi[1000 + k] * cs[ix] + xq[1000 + k] * sn[ix];
      im += xq[1000 + k] * cs[ix] - xi[1000 + k] * sn[ix];
    }
    double m = hypot(re, im) / N;
    if (m > m1) m2 = m1, k2 = k1, m1 = m, k1 = f;
    else if (m > m2) m2 = m, k2 = f;
  }
  CHECK(k1 == 321 && fabs(m1 / 300 - 1) < 0.01 && k2 == N - 1200 && fabs(m2 / 150 - 1) < 0.01,
        "CW DFT peaks at %d Hz (amp %.2f) and %d Hz (amp %.2f)", k1 * 10, m1, (k2 - N) * 10, m2);
  CHECK(zero, "CW zero outside [start, stop)");
  free(cs); free(sn);
  cbd_chan_free(h);
}

static void test_stop(void) {
  int h = cbd_chan_new("selftest_stop", 0), b = cbd_chan_add_burst(h, 1, 4800, 500, 3.5, 0, 2000, 0, 0, 500, 1000, 0, 0, 400);
  long long cut = (long long)ceil(cbd_chan_burst_sym_pos(h, b, 400)), n = gen(h, cut + 2000);
  int zero = 1; double p = 0;
  for (long long k = cut; k < n; k++) zero &= xi[k] == 0 && xq[k] == 0;
  for (long long k = cut - 32; k < cut; k++) p += ((double)xi[k] * xi[k] + (double)xq[k] * xq[k]) / 32;
  CHECK(zero && cbd_chan_burst_end(h, b) == cut && p > 0.3 * 500 * 500, "stop symbol 400: zero from sample %lld on, power before %.0f", cut, p);
  int ones = 0, nb = cbd_chan_burst_nbits(h, b);
  for (int k = 0; k < nb; k++) ones += cbd_chan_burst_bit(h, b, k);
  CHECK(abs(2 * ones - nb) < nb / 10, "payload bits balanced: %d ones of %d", ones, nb);
  cbd_chan_free(h);
}

static void test_quant(void) { /* DC "CW" of given amplitude: rounding and saturation */
  const double a[6] = {2.6, -2.6, 2.4, -2.4, 3000, -3000};
  const int want[6] = {3, -3, 2, -2, 2047, -2048};
  int ok = 1;
  for (int k = 0; k < 6; k++) {
    int h = cbd_chan_new("selftest_quant", 0), i, q, r;
    cbd_chan_add_cw(h, 0, a[k], 0, -1);
    r = cbd_chan_next(h, &i, &q);
    ok &= i == want[k] && q == 0 && r == (k >= 4);
    cbd_chan_free(h);
  }
  CHECK(ok, "quantizer rounds to nearest and saturates to -2048..2047");
}

int main(void) {
  double e = 0; /* Simpson over [-8, 8], 4096 intervals per symbol */
  for (int i = 0; i <= 65536; i++) e += (i == 0 || i == 65536 ? 1 : i % 2 ? 4 : 2) * pow(rrcf(i / 4096.0 - 8), 2);
  k = 1 / sqrt(e / (3 * 4096.0));
  for (int mode = 0; mode < 3; mode++)
    for (int r = 2400; r <= 4800; r += 2400) test_symbols(mode, r), test_power(mode, r);
  test_noise();
  test_cw();
  test_stop();
  test_quant();
  printf("%s: %d failure(s)\n", fails ? "SELFTEST FAILED" : "SELFTEST PASSED", fails);
  return fails != 0;
}
