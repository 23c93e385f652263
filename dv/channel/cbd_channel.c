#include "cbd_channel.h"
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define FS 76800.0
#define SPAN 8        /* RRC truncation, symbols each side */
#define TAB 2048      /* RRC table points per symbol (linear interp, <1e-6) */
#define BETA 0.35
#define MAXH 64
#define PI 3.14159265358979323846

typedef struct { long long n; double rad; } step_t;
typedef struct {
  int mode, sps, nsym, nbits, nsteps;
  long long start, n0, n1;
  double t0, spsp, amp, phi0, f0, ramp;
  double *sre, *sim;
  unsigned char *bits;
  step_t *steps;
} burst_t;
typedef struct { double f, a; long long start, stop; } cw_t;
typedef struct {
  uint64_t seed, rng[4];
  double sigma;
  long long n;
  burst_t *b;
  int nb, ncw;
  cw_t *cw;
} chan_t;

static chan_t *H[MAXH];
static double rrc_tab[2 * SPAN * TAB + 2];
static int rrc_ready;

/* ---- PRNG: splitmix64 seeding, xoshiro256** ---- */
static uint64_t splitmix(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}
static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
static uint64_t xo_next(uint64_t *s) {
  uint64_t r = rotl(s[1] * 5, 7) * 9, t = s[1] << 17;
  s[2] ^= s[0]; s[3] ^= s[1]; s[1] ^= s[2]; s[0] ^= s[3];
  s[2] ^= t; s[3] = rotl(s[3], 45);
  return r;
}
static void xo_seed(uint64_t *s, uint64_t seed) {
  for (int i = 0; i < 4; i++) s[i] = splitmix(&seed);
}

long long cbd_chan_hash(const char *name) {
  uint64_t h = 0xcbf29ce484222325ull;
  for (const unsigned char *p = (const unsigned char *)(name ? name : ""); *p; p++)
    h = (h ^ *p) * 0x100000001b3ull;
  return (long long)h;
}

/* ---- RRC pulse, argument in symbols, normalised to unit energy ---- */
static double rrc_raw(double t) {
  double d = 1 - 16 * BETA * BETA * t * t;
  if (fabs(t) < 1e-12) return 1 - BETA + 4 * BETA / PI;
  if (fabs(d) < 1e-9)
    return BETA / sqrt(2) * ((1 + 2 / PI) * sin(PI / (4 * BETA)) +
                             (1 - 2 / PI) * cos(PI / (4 * BETA)));
  return (sin(PI * t * (1 - BETA)) + 4 * BETA * t * cos(PI * t * (1 + BETA))) /
         (PI * t * d);
}
static void rrc_init(void) {
  int n = 2 * SPAN * TAB;
  double e = 0, k;
  for (int i = 0; i <= n; i++) {
    rrc_tab[i] = rrc_raw((double)(i - SPAN * TAB) / TAB);
    e += rrc_tab[i] * rrc_tab[i];
  }
  e = (e - 0.5 * (rrc_tab[0] * rrc_tab[0] + rrc_tab[n] * rrc_tab[n])) / TAB;
  k = 1 / sqrt(e);
  for (int i = 0; i <= n; i++) rrc_tab[i] *= k;
  rrc_tab[n + 1] = 0;
  rrc_ready = 1;
}
static double rrc(double u) {
  double x, f;
  int i;
  if (u <= -SPAN || u >= SPAN) return 0;
  x = (u + SPAN) * TAB;
  i = (int)x;
  f = x - i;
  return rrc_tab[i] + f * (rrc_tab[i + 1] - rrc_tab[i]);
}

/* ---- handles ---- */
static chan_t *get(int h) { return (h >= 0 && h < MAXH) ? H[h] : NULL; }
static burst_t *getb(int h, int b) {
  chan_t *c = get(h);
  return (c && b >= 0 && b < c->nb) ? &c->b[b] : NULL;
}

int cbd_chan_new(const char *seed_name, double noise_sigma) {
  if (!rrc_ready) rrc_init();
  if (!(noise_sigma >= 0)) return -1;
  for (int h = 0; h < MAXH; h++)
    if (!H[h]) {
      chan_t *c = calloc(1, sizeof *c);
      if (!c) return -1;
      c->seed = (uint64_t)cbd_chan_hash(seed_name);
      c->sigma = noise_sigma;
      xo_seed(c->rng, c->seed);
      H[h] = c;
      return h;
    }
  return -1;
}

void cbd_chan_free(int h) {
  chan_t *c = get(h);
  if (!c) return;
  for (int i = 0; i < c->nb; i++) {
    free(c->b[i].sre); free(c->b[i].sim); free(c->b[i].bits); free(c->b[i].steps);
  }
  free(c->b); free(c->cw); free(c);
  H[h] = NULL;
}

int cbd_chan_add_burst(int h, int mode, int rate, long long start_sample,
                       double timing_frac, double rate_ppm, double freq_hz,
                       double ramp_hz_s, double phase_deg, double ebn0_db,
                       int payload_len, int uw, int pilot, int stop_symbol) {
  chan_t *c = get(h);
  burst_t *b, *nb;
  int bps = mode ? 2 : 1, k = 0, L = payload_len;
  uint32_t uwp = uw ? (uint32_t)uw : CBD_CHAN_UW_DEFAULT;
  uint32_t pp = (pilot & 0xFFFF) ? (uint32_t)(pilot & 0xFFFF) : CBD_CHAN_PILOT_DEFAULT;
  double s0 = mode ? sqrt(0.5) : 1, end;
  uint64_t rs[4];
  if (!c || mode < 0 || mode > 2 || (rate != 2400 && rate != 4800) || L < 1 ||
      L > 2048 || !(timing_frac >= 0))
    return -1;
  if (!(nb = realloc(c->b, (c->nb + 1) * sizeof *nb))) return -1;
  c->b = nb;
  b = &c->b[c->nb];
  memset(b, 0, sizeof *b);
  b->mode = mode;
  b->sps = CBD_CHAN_FS / rate;
  b->nsym = 192 + L + 16 * ((L - 1) / 256);
  b->nbits = L * bps;
  b->start = start_sample;
  b->t0 = (double)start_sample + timing_frac;
  b->spsp = b->sps * (1 + rate_ppm * 1e-6);
  b->f0 = freq_hz;
  b->ramp = ramp_hz_s;
  b->phi0 = phase_deg * PI / 180;
  b->amp = c->sigma > 0 ? c->sigma * sqrt(pow(10, ebn0_db / 10) * bps / b->sps) : ebn0_db;
  b->sre = malloc(b->nsym * sizeof(double));
  b->sim = malloc(b->nsym * sizeof(double));
  b->bits = malloc(b->nbits);
  if (!b->sre || !b->sim || !b->bits) {
    free(b->sre); free(b->sim); free(b->bits);
    return -1;
  }
  /* the burst's own bit stream: seeded from the channel seed and burst index */
  xo_seed(rs, c->seed ^ (0xD1B54A32D192ED03ull * (uint64_t)(c->nb + 1)));
  for (int i = 0; i < b->nbits; i++) b->bits[i] = (unsigned char)(xo_next(rs) >> 63);
#define PUT(sg) (b->sre[k] = (sg) * s0, b->sim[k] = mode ? (sg) * s0 : 0, k++)
  for (int i = 0; i < 128; i++) PUT(1);
  for (int i = 0; i < 32; i++) {
    /* OQPSK alternates I only, so its preamble is not a single tone */
    b->sre[k] = ((i & 1) ? 1 : -1) * s0;
    b->sim[k++] = mode == 2 ? s0 : mode ? ((i & 1) ? 1 : -1) * s0 : 0;
  }
  for (int i = 0; i < 32; i++) PUT(1 - 2 * (int)((uwp >> (31 - i)) & 1));
  for (int d = 0; d < L; d++) {
    if (d && d % 256 == 0)
      for (int i = 0; i < 16; i++) PUT(1 - 2 * (int)((pp >> (15 - i)) & 1));
    if (mode == 0) {
      b->sre[k] = 1 - 2 * b->bits[d];
      b->sim[k++] = 0;
    } else {
      b->sre[k] = (1 - 2 * b->bits[2 * d]) * s0;
      b->sim[k++] = (1 - 2 * b->bits[2 * d + 1]) * s0;
    }
  }
#undef PUT
  b->n0 = (long long)ceil(b->t0 - SPAN * b->sps);
  end = b->t0 + (b->nsym - 1) * b->spsp + SPAN * b->sps + (mode == 2 ? b->spsp / 2 : 0);
  b->n1 = (long long)floor(end) + 1;
  if (stop_symbol >= 0 && stop_symbol < b->nsym) {
    long long nc = (long long)ceil(b->t0 + stop_symbol * b->spsp);
    if (nc < b->n1) b->n1 = nc;
  }
  return c->nb++;
}

int cbd_chan_add_phase_step(int h, int burst, int symbol, double step_deg) {
  burst_t *b = getb(h, burst);
  step_t *s;
  if (!b || symbol < 0 || !(s = realloc(b->steps, (b->nsteps + 1) * sizeof *s))) return -1;
  b->steps = s;
  s[b->nsteps].n = (long long)ceil(b->t0 + symbol * b->spsp);
  s[b->nsteps].rad = step_deg * PI / 180;
  return b->nsteps++;
}

int cbd_chan_set_amp(int h, int burst, double amp) {
  burst_t *b = getb(h, burst);
  if (!b) return -1;
  b->amp = amp;
  return 0;
}

int cbd_chan_add_cw(int h, double freq_hz, double amplitude, long long start,
                    long long stop) {
  chan_t *c = get(h);
  cw_t *w;
  if (!c || !(w = realloc(c->cw, (c->ncw + 1) * sizeof *w))) return -1;
  c->cw = w;
  w[c->ncw].f = freq_hz;
  w[c->ncw].a = amplitude;
  w[c->ncw].start = start;
  w[c->ncw].stop = stop;
  return c->ncw++;
}

/* add burst b's contribution at sample n */
static void burst_eval(const burst_t *b, long long n, double *re, double *im) {
  double x = (double)n - b->t0, t = x / FS, yr = 0, yi = 0, ph, cs, sn;
  int oq = b->mode == 2;
  for (int pass = 0; pass <= oq; pass++) { /* pass 1: OQPSK Q, T'/2 later */
    double xo = x - (pass ? b->spsp / 2 : 0);
    int k0 = (int)ceil((xo - SPAN * b->sps) / b->spsp);
    int k1 = (int)floor((xo + SPAN * b->sps) / b->spsp);
    if (k0 < 0) k0 = 0;
    if (k1 > b->nsym - 1) k1 = b->nsym - 1;
    for (int k = k0; k <= k1; k++) {
      double w = rrc((xo - k * b->spsp) / b->sps);
      if (pass) yi += w * b->sim[k];
      else {
        yr += w * b->sre[k];
        if (!oq) yi += w * b->sim[k];
      }
    }
  }
  ph = b->phi0 + 2 * PI * fmod(b->f0 * t + 0.5 * b->ramp * t * t, 1.0);
  for (int i = 0; i < b->nsteps; i++)
    if (n >= b->steps[i].n) ph += b->steps[i].rad;
  cs = b->amp * cos(ph);
  sn = b->amp * sin(ph);
  *re += cs * yr - sn * yi;
  *im += sn * yr + cs * yi;
}

static int quant(double v, int *o) {
  double r = floor(v + 0.5);
  int sat = r > 2047 || r < -2048;
  *o = r > 2047 ? 2047 : r < -2048 ? -2048 : (int)r;
  return sat;
}

int cbd_chan_next(int h, int *i, int *q) {
  chan_t *c = get(h);
  double re = 0, im = 0;
  long long n;
  if (!c) return -1;
  n = c->n++;
  if (c->sigma > 0) { /* Box-Muller, one complex Gaussian per sample */
    double u1 = ((xo_next(c->rng) >> 11) + 1) * 0x1p-53;
    double u2 = (xo_next(c->rng) >> 11) * 0x1p-53;
    double r = c->sigma * sqrt(-log(u1)); /* = sigma/sqrt2 * sqrt(-2 ln u1) */
    re = r * cos(2 * PI * u2);
    im = r * sin(2 * PI * u2);
  }
  for (int k = 0; k < c->nb; k++)
    if (n >= c->b[k].n0 && n < c->b[k].n1) burst_eval(&c->b[k], n, &re, &im);
  for (int k = 0; k < c->ncw; k++) {
    const cw_t *w = &c->cw[k];
    if (n >= w->start && (w->stop < 0 || n < w->stop)) {
      double ph = 2 * PI * fmod(w->f * (double)(n - w->start) / FS, 1.0);
      re += w->a * cos(ph);
      im += w->a * sin(ph);
    }
  }
  return quant(re, i) | quant(im, q);
}

long long cbd_chan_index(int h) { chan_t *c = get(h); return c ? c->n : -1; }
int cbd_chan_num_bursts(int h) { chan_t *c = get(h); return c ? c->nb : -1; }

int cbd_chan_burst_bit(int h, int burst, int k) {
  burst_t *b = getb(h, burst);
  return (b && k >= 0 && k < b->nbits) ? b->bits[k] : -1;
}
int cbd_chan_burst_mode(int h, int burst) { burst_t *b = getb(h, burst); return b ? b->mode : -1; }
int cbd_chan_burst_rate(int h, int burst) { burst_t *b = getb(h, burst); return b ? CBD_CHAN_FS / b->sps : -1; }
int cbd_chan_burst_nbits(int h, int burst) { burst_t *b = getb(h, burst); return b ? b->nbits : -1; }
int cbd_chan_burst_nsym(int h, int burst) { burst_t *b = getb(h, burst); return b ? b->nsym : -1; }
int cbd_chan_burst_data_sym(int h, int burst, int d) {
  burst_t *b = getb(h, burst);
  return (b && d >= 0 && d < b->nbits / (b->mode ? 2 : 1)) ? 192 + d + 16 * (d / 256) : -1;
}
long long cbd_chan_burst_start(int h, int burst) { burst_t *b = getb(h, burst); return b ? b->start : -1; }
long long cbd_chan_burst_end(int h, int burst) { burst_t *b = getb(h, burst); return b ? b->n1 : -1; }
double cbd_chan_burst_sym_pos(int h, int burst, int symbol) {
  burst_t *b = getb(h, burst);
  return b ? b->t0 + symbol * b->spsp : -1;
}
double cbd_chan_burst_uw_pos(int h, int burst) { return cbd_chan_burst_sym_pos(h, burst, 160); }
double cbd_chan_burst_amp(int h, int burst) { burst_t *b = getb(h, burst); return b ? b->amp : -1; }
