#include "cbd_model_demod.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cbd_tables.h"

#define JOB_SAMPLES 64
#define JOB_DECIMATED 16
#define DECIM_TAPS 32
#define Z_RING 128
#define W_RING 256
#define UW_LENGTH 32
#define BEAT_RING 64
#define PILOT_LENGTH 16
#define PILOT_SPACING 256
#define UW_RATIO 10 /* sixteenths of the window magnitude */
#define SLIP_BOUND 98304 /* tau units, 1.5 MF samples */
#define MAX_PAYLOAD 2048
#define FREQ_SYMBOLS 32
#define FREQ_LAGS 16
#define FREQ_FIRST_TERM 16
#define MF_KEPT 8
#define STEPS_PER_JOB 8
#define PHASE_SYMBOLS 8
#define OBS_CAPACITY 32
#define GAIN_NUMERATOR 3536390726LL
#define GAIN_MAX ((1LL << 24) - 1)
#define OQPSK_TRANSITION 1830 /* mean of a rail half a symbol from its own strobe, times its decision */
#define TIMING_WINDOW 16 /* steps */

enum { MODE_BPSK, MODE_QPSK, MODE_OQPSK };
enum { STATUS_OK, STATUS_LOST, STATUS_NO_UW, STATUS_OVERRUN };

/* the two magnitudes of a window of preamble at the nominal amplitude, halved, by mode */
static const int64_t TIMING_THRESHOLD[3] = {107921, 107921, 76314};
/* where the alternating component belongs after derotation, 2^-20 turn */
static const int64_t TIMING_DIRECTION[3] = {0, 1 << 17, 0};

/* WINDOWS PER RATE, IN SYMBOLS FROM THE START SAMPLE */
typedef struct rate_plan {
  int freq_first;
  int phase_first;
  int loop_start;
  int freq_gain;
  int mf_delay_q8;  /* filter delay, 1/256 input sample */
  int sample_shift; /* tau to 1/256 input sample */
} rate_plan;

static const rate_plan PLAN_2400 = {38, 80, 90, 3855, 34944, 5};
static const rate_plan PLAN_4800 = {66, 111, 120, 7710, 19584, 6};

typedef struct obs_record {
  long long field[CBD_OBS_FIELDS];
} obs_record;

struct cbd_demod {
  int ctx;
  long long start;
  cbd_burst_cfg cfg;
  int mode;
  const rate_plan *plan;

  /* front */
  uint32_t phase;
  uint32_t word;
  uint32_t pending_delta;
  int pending;
  int mix_i[DECIM_TAPS];
  int mix_q[DECIM_TAPS];
  long long mix_count;

  /* matched filter */
  int z_i[Z_RING];
  int z_q[Z_RING];
  long long z_count;
  int w_i[W_RING];
  int w_q[W_RING];
  long long w_count;
  long long w_job_first; /* first MF sample of the current job */
  int job_steps;

  /* estimates */
  int v_i[FREQ_SYMBOLS];
  int v_q[FREQ_SYMBOLS];
  int64_t p_i;
  int64_t p_q;
  long long gain;
  int loops_running;

  /* loops */
  uint32_t theta;
  int32_t nu;
  int32_t iota;
  uint32_t tau;
  int step;
  int tracking;
  int lock_pending;
  int ui_prev;
  int uq_prev;
  int di_prev;
  int dq_prev;

  /* timing acquisition */
  int timed;
  int timing_close; /* a step with k mod 16 = 15 ran in this job */
  int32_t timing_ci;
  int32_t timing_cq;
  int32_t timing_si;
  int32_t timing_sq;
  int32_t nu_saved; /* nu at the previous close */

  /* frame sync */
  int finished;
  int finished_now;
  int status;
  long long seen;
  int beat_a[BEAT_RING]; /* soft I and Q of each symbol beat */
  int beat_b[BEAT_RING];
  int beat_di[BEAT_RING]; /* derotated I and Q of each symbol beat */
  int beat_dq[BEAT_RING];
  int locked;
  int held; /* UW candidate waiting for the next symbol beat */
  int held_final; /* held at or above the search limit, so the next symbol beat takes it */
  int held_c;
  int held_alignment;
  int held_rotation;
  uint32_t held_tau;
  long long held_index;
  int alignment;
  int rotation;
  int lock_rotation;
  int slips;
  int data_count;
  int pilot_count;
  int pilot_wait;
  uint32_t slip_reference; /* tau - 2^18 index at lock or the last passed pilot check */
  long long timestamp;
  int fraction;
  int esn0;
  unsigned char record[MAX_PAYLOAD];

  /* observations of the last job */
  int obs_count[CBD_OBS_KINDS];
  obs_record obs[CBD_OBS_KINDS][OBS_CAPACITY];
};

/* ARITHMETIC */

static int64_t asr(int64_t x, int n) {
  return x >= 0 ? x >> n : -((-x - 1) >> n) - 1;
}

static int64_t rnd(int64_t x, int n) {
  return asr(x + (1LL << (n - 1)), n);
}

static int64_t sat(int64_t x, int width) {
  int64_t high = (1LL << (width - 1)) - 1;
  int64_t low = -(1LL << (width - 1));
  return x > high ? high : x < low ? low : x;
}

static int64_t wrap(int64_t x, int width) {
  uint64_t mask = (1ULL << width) - 1;
  uint64_t value = (uint64_t)x & mask;
  return (value >> (width - 1)) ? (int64_t)(value | ~mask) : (int64_t)value;
}

static int sinq(unsigned p) {
  unsigned index = p & 0xFF;
  switch ((p >> 8) & 3) {
  case 0: return CBD_SINE_QUARTER[index];
  case 1: return CBD_SINE_QUARTER[255 - index];
  case 2: return -CBD_SINE_QUARTER[index];
  default: return -CBD_SINE_QUARTER[255 - index];
  }
}

static int cosq(unsigned p) {
  return sinq(p + 256);
}

static int hard(int64_t x) {
  return x >= 0 ? 1 : -1;
}

static void cordic(int64_t x, int64_t y, uint32_t *angle, int64_t *magnitude) {
  uint32_t a = 0;
  x = wrap(x, 24);
  y = wrap(y, 24);
  if (x < 0) {
    x = -x;
    y = -y;
    a = 1u << 19;
  }
  for (int i = 0; i < 16; i++) {
    int64_t dx = asr(y, i);
    int64_t dy = asr(x, i);
    if (y >= 0) {
      x = wrap(x + dx, 27);
      y = wrap(y - dy, 27);
      a += CBD_CORDIC_ATAN[i];
    } else {
      x = wrap(x - dx, 27);
      y = wrap(y + dy, 27);
      a -= CBD_CORDIC_ATAN[i];
    }
  }
  *angle = a & 0xFFFFF;
  *magnitude = x;
}

static void rotate(int r, int i, int q, int *ri, int *rq) {
  switch (r & 3) {
  case 0: *ri = i; *rq = q; break;
  case 1: *ri = q; *rq = -i; break;
  case 2: *ri = -i; *rq = -q; break;
  default: *ri = -q; *rq = i; break;
  }
}

static int soft(int64_t x) {
  int64_t s = asr(x, 10);
  return (int)(s > 7 ? 7 : s < -8 ? -8 : s);
}

/* A soft value s stands for s + 1/2, so a record value is negated as ~s. Plain -s would turn -8 into 8, which
   does not fit, and would leave the sign of 0 unchanged. */
static void rotate_soft(int r, int i, int q, int *ri, int *rq) {
  switch (r & 3) {
  case 0: *ri = i; *rq = q; break;
  case 1: *ri = q; *rq = ~i; break;
  case 2: *ri = ~i; *rq = ~q; break;
  default: *ri = ~q; *rq = i; break;
  }
}

/* OBSERVATIONS */

static obs_record *obs_add(cbd_demod *d, int kind) {
  if (d->obs_count[kind] >= OBS_CAPACITY) {
    fprintf(stderr, "cbd_model_demod: observation list %d full\n", kind);
    abort();
  }
  obs_record *record = &d->obs[kind][d->obs_count[kind]++];
  memset(record, 0, sizeof *record);
  return record;
}

static void obs_clear(cbd_demod *d, int first, int last) {
  for (int kind = first; kind <= last; kind++) d->obs_count[kind] = 0;
}

int cbd_demod_obs_count(const cbd_demod *d, int kind) {
  if (kind < 0 || kind >= CBD_OBS_KINDS) return -1;
  return d->obs_count[kind];
}

long long cbd_demod_obs(const cbd_demod *d, int kind, int n, int field) {
  if (kind < 0 || kind >= CBD_OBS_KINDS || n < 0 || n >= d->obs_count[kind] || field < 0 ||
      field >= CBD_OBS_FIELDS) {
    fprintf(stderr, "cbd_model_demod: no observation kind %d entry %d field %d\n", kind, n, field);
    abort();
  }
  return d->obs[kind][n].field[field];
}

/* CONTEXT */

cbd_demod *cbd_demod_new(void) {
  return calloc(1, sizeof(cbd_demod));
}

void cbd_demod_free(cbd_demod *d) {
  free(d);
}

void cbd_demod_init(cbd_demod *d, int ctx, long long start, unsigned coarse_word, const cbd_burst_cfg *cfg) {
  memset(d, 0, sizeof *d);
  d->ctx = ctx;
  d->start = start;
  d->cfg = *cfg;
  d->mode = cfg->enable_qpsk ? cfg->mode : MODE_BPSK;
  d->plan = cfg->rate ? &PLAN_4800 : &PLAN_2400;
  d->word = coarse_word;
  d->status = STATUS_OVERRUN;
}

/* FRONT */

int cbd_demod_front_job(cbd_demod *d, const int iq[2 * JOB_SAMPLES], int z[2 * JOB_DECIMATED]) {
  int produced = 0;

  obs_clear(d, CBD_OBS_Z, CBD_OBS_Z);
  obs_clear(d, CBD_OBS_DDS, CBD_OBS_DDS);
  if (d->pending) {
    d->word += d->pending_delta;
    d->pending_delta = 0;
    d->pending = 0;
  }
  obs_add(d, CBD_OBS_DDS)->field[CBD_OBS_WORD] = d->word;

  for (int n = 0; n < JOB_SAMPLES; n++) {
    unsigned p = d->phase >> 22;
    int64_t c = cosq(p);
    int64_t s = sinq(p);
    int64_t xi = iq[2 * n];
    int64_t xq = iq[2 * n + 1];
    int slot = (int)(d->mix_count % DECIM_TAPS);
    d->mix_i[slot] = (int)rnd(xi * c + xq * s, 13);
    d->mix_q[slot] = (int)rnd(xq * c - xi * s, 13);
    d->phase += d->word;
    d->mix_count++;

    if ((n & 3) == 3) {
      int64_t acc_i = 0;
      int64_t acc_q = 0;
      for (int i = 0; i < DECIM_TAPS; i++) {
        long long index = d->mix_count - 1 - i;
        if (index < 0) break;
        acc_i += (int64_t)CBD_DECIM[i] * d->mix_i[index % DECIM_TAPS];
        acc_q += (int64_t)CBD_DECIM[i] * d->mix_q[index % DECIM_TAPS];
      }
      z[2 * produced] = (int)sat(rnd(acc_i, 15), 16);
      z[2 * produced + 1] = (int)sat(rnd(acc_q, 15), 16);
      obs_record *record = obs_add(d, CBD_OBS_Z);
      record->field[CBD_OBS_I] = z[2 * produced];
      record->field[CBD_OBS_Q] = z[2 * produced + 1];
      produced++;
    }
  }
  return produced;
}

void cbd_demod_front_correct(cbd_demod *d, int delta) {
  d->pending_delta += (uint32_t)delta;
  d->pending = 1;
}

/* FRAME SYNC */

static void finish(cbd_demod *d, int status) {
  d->status = status;
  d->finished = 1;
  d->finished_now = 1;
}

static int uw_sign(const cbd_demod *d, int i) {
  return ((d->cfg.uw >> (31 - i)) & 1) ? -1 : 1;
}

static int pilot_sign(const cbd_demod *d, int i) {
  return ((d->cfg.pilot >> (15 - i)) & 1) ? -1 : 1;
}

static int projection(const cbd_demod *d, int i, int q) {
  return d->mode == MODE_BPSK ? i : i + q;
}

static int scaled(const cbd_demod *d, int threshold) {
  return d->mode == MODE_BPSK ? threshold : threshold + (threshold >> 1);
}

static int log2_fixed(uint64_t x) {
  int e = 63;
  if (x == 0) return 0;
  while (!((x >> e) & 1)) e--;
  unsigned m = e >= 8 ? (unsigned)(x >> (e - 8)) & 0xFF : (unsigned)(x << (8 - e)) & 0xFF;
  return 256 * e + CBD_LOG2_FRAC[m];
}

/* Soft and derotated pair of beat m in an alignment. Alignment 1 is used by OQPSK only and pairs the Q of the
   beat before with the negated I of this one, because a half-symbol shift reflects the constellation. A soft
   value is negated as -1 - s to keep its mid-rise meaning. */
static void beat_pair(const cbd_demod *d, int alignment, long long m, int *si, int *sq, int *di, int *dq) {
  int slot = (int)(m % BEAT_RING);
  int before = (int)((m + BEAT_RING - 1) % BEAT_RING);
  if (alignment == 0) {
    *si = d->beat_a[slot];
    *sq = d->beat_b[slot];
    *di = d->beat_di[slot];
    *dq = d->beat_dq[slot];
  } else {
    *si = m > 0 ? d->beat_b[before] : 0;
    *sq = -1 - d->beat_a[slot];
    *di = m > 0 ? d->beat_dq[before] : 0;
    *dq = -d->beat_di[slot];
  }
}

static void estimate_esn0(cbd_demod *d, long long first) {
  int64_t sum = 0;
  int64_t energy = 0;
  for (int i = 0; i < UW_LENGTH; i++) {
    int si, sq, ui, uq, di, dq;
    beat_pair(d, d->alignment, first + i, &si, &sq, &ui, &uq);
    rotate(d->rotation, ui, uq, &di, &dq);
    int64_t u = uw_sign(d, i);
    sum += d->mode == MODE_BPSK ? u * di : asr(u * (di + dq) * 181, 8);
    energy += (int64_t)di * di + (int64_t)dq * dq;
  }
  int64_t num = sum * sum;
  int64_t den = 32 * energy - num;
  if (den <= 0) den = 1;
  int64_t db = rnd((int64_t)(log2_fixed((uint64_t)num) - log2_fixed((uint64_t)den)) * 771, 12);
  d->esn0 = d->cfg.enable_esn0 ? (int)sat(db, 16) : 0;
}

static void uw_lock(cbd_demod *d, uint32_t tau, long long index, int correlation, long long first) {
  uint32_t symbols = d->mode != MODE_OQPSK ? 124u : d->alignment ? 130u : 128u;
  int64_t delta = (int64_t)((tau - (symbols << 16)) >> d->plan->sample_shift) - d->plan->mf_delay_q8;

  d->locked = 1;
  d->lock_rotation = d->rotation;
  d->lock_pending = 1;
  d->timestamp = d->start + asr(delta, 8);
  d->fraction = (int)(delta & 0xFF);
  estimate_esn0(d, first);

  obs_record *record = obs_add(d, CBD_OBS_LOCK);
  record->field[CBD_OBS_INDEX] = index;
  record->field[CBD_OBS_ROTATION] = d->rotation;
  record->field[CBD_OBS_CORRELATION] = correlation;
  record->field[CBD_OBS_ALIGNMENT] = d->alignment;
}

/* Magnitude of a soft value, the same for s and ~s */
static int soft_magnitude(int s) {
  return s >= 0 ? s : -1 - s;
}

static int pattern_corr(const cbd_demod *d, int alignment, long long first, int r, int length) {
  int c = 0;
  for (int i = 0; i < length; i++) {
    int si, sq, di, dq, ri, rq;
    beat_pair(d, alignment, first + i, &si, &sq, &di, &dq);
    rotate(r, si, sq, &ri, &rq);
    c += (length == UW_LENGTH ? uw_sign(d, i) : pilot_sign(d, i)) * projection(d, ri, rq);
  }
  return c;
}

/* Returns 1 when the UW is taken on this beat, which is then the first data beat */
static int uw_search(cbd_demod *d, long long index, uint32_t tau) {
  int alignments = d->mode == MODE_OQPSK ? 2 : 1;
  int best_alignment = 0;
  int best = 0;
  int best_c = 0;
  int magnitude = 0;

  if (d->seen < UW_LENGTH) return 0;

  /* ties go to the lower alignment, then the lower rotation */
  for (int alignment = 0; alignment < alignments; alignment++) {
    for (int r = 0; r < 4; r++) {
      int c = pattern_corr(d, alignment, d->seen - UW_LENGTH, r, UW_LENGTH);
      if ((alignment == 0 && r == 0) || c > best_c) {
        best_alignment = alignment;
        best = r;
        best_c = c;
      }
    }
  }
  for (int i = 0; i < UW_LENGTH; i++) {
    int slot = (int)((d->seen - UW_LENGTH + i) % BEAT_RING);
    magnitude += soft_magnitude(d->beat_a[slot]) + soft_magnitude(d->beat_b[slot]);
  }

  /* The ratio test makes the lock independent of the gain G, so a preamble sidelobe cannot pass it with an
     amplitude estimate that came out high. */
  int found = best_c >= scaled(d, d->cfg.uw_thr) && 16 * best_c >= UW_RATIO * magnitude;

  /* A candidate is taken only when the next symbol beat does not beat it. In OQPSK with the timing half a symbol
     off, alignment 0 reaches the thresholds one beat before alignment 1 reaches the full UW. At or above the limit
     a candidate is replaced once at most, so the search always ends. */
  if (d->held && (d->held_final || !(found && best_c > d->held_c))) {
    d->alignment = d->held_alignment;
    d->rotation = d->held_rotation;
    uw_lock(d, d->held_tau, d->held_index, d->held_c, d->seen - 1 - UW_LENGTH);
    return 1;
  }
  if (found) {
    d->held = 1;
    d->held_final = index >= d->cfg.uw_limit;
    d->held_c = best_c;
    d->held_alignment = best_alignment;
    d->held_rotation = best;
    d->held_tau = tau;
    d->held_index = index;
  }
  return 0;
}

static unsigned char record_byte(const cbd_demod *d, long long m) {
  int si, sq, ui, uq;
  beat_pair(d, d->alignment, m, &si, &sq, &ui, &uq);
  rotate_soft(d->rotation, si, sq, &ui, &uq);
  return (unsigned char)(((uq & 0xF) << 4) | (ui & 0xF));
}

static void write_data(cbd_demod *d, long long m) {
  d->record[d->data_count++] = record_byte(d, m);
  if (d->data_count >= d->cfg.payload_len || d->data_count >= MAX_PAYLOAD) {
    finish(d, STATUS_OK);
  } else if (d->data_count % PILOT_SPACING == 0) {
    d->pilot_count = PILOT_LENGTH;
  }
}

/* Pilot block of beats first to first + 15, checked on the symbol beat after it. Returns 0 when it passes. */
static int pilot_failed(cbd_demod *d, long long first) {
  int alignments = d->mode == MODE_OQPSK ? 2 : 1;
  int best = 0;
  int best_c = 0;
  int off_c = 0;
  int off_valid = 0;

  for (int r = 0; r < 4; r++) {
    int c = pattern_corr(d, d->alignment, first, (d->rotation + r) & 3, PILOT_LENGTH);
    if (r == 0 || c > best_c) {
      best = r;
      best_c = c;
    }
  }

  /* one beat either side, and for OQPSK the other alignment too */
  for (int a = 0; a < alignments; a++) {
    for (int o = -1; o <= 1; o++) {
      if (a == 0 && o == 0) continue;
      for (int r = 0; r < 4; r++) {
        int c = pattern_corr(d, d->alignment ^ a, first + o, (d->rotation + r) & 3, PILOT_LENGTH);
        if (!off_valid || c > off_c) off_c = c;
        off_valid = 1;
      }
    }
  }

  if (off_c > best_c && off_c >= scaled(d, d->cfg.pilot_thr)) return 1;
  if (best_c < scaled(d, d->cfg.loss_thr)) return 1;
  if (best != 0) {
    d->slips = 1;
    return 1;
  }
  return 0;
}

/* SLIP WATCH */

static void slip_reference(cbd_demod *d, long long index, uint32_t tau) {
  d->slip_reference = tau - ((uint32_t)index << 18);
}

static int slipped(const cbd_demod *d, long long index, uint32_t tau) {
  int32_t deviation = (int32_t)(tau - ((uint32_t)index << 18) - d->slip_reference);
  return deviation > SLIP_BOUND || deviation < -SLIP_BOUND;
}

/* On its trigger beat the check precedes the write, and a failed block ends the burst before that symbol is written */
static void data_beat(cbd_demod *d, long long m, long long index, uint32_t tau) {
  if (d->pilot_wait) {
    d->pilot_wait = 0;
    if (pilot_failed(d, m - PILOT_LENGTH)) {
      finish(d, STATUS_LOST);
      return;
    }
    slip_reference(d, index, tau);
  }
  if (d->pilot_count > 0) {
    if (--d->pilot_count == 0) d->pilot_wait = 1;
    return;
  }
  write_data(d, m);
}

/* BPSK takes only di for its soft values, the UW and the pilots. Its dq enters the Es/N0 estimate alone. */
static void frame_sync(cbd_demod *d, long long index, int di, int dq, uint32_t tau, int timed) {
  int slot = (int)(d->seen % BEAT_RING);

  if (d->finished) return;
  if (!d->locked && !d->held && index >= d->cfg.uw_limit) {
    finish(d, STATUS_NO_UW);
    return;
  }

  d->beat_a[slot] = soft(di);
  d->beat_b[slot] = d->mode == MODE_BPSK ? 0 : soft(dq);
  d->beat_di[slot] = di;
  d->beat_dq[slot] = dq;
  d->seen++;
  if (!d->locked) {
    if (!timed || !uw_search(d, index, tau)) return;
    slip_reference(d, index, tau);
  } else if (slipped(d, index, tau)) {
    finish(d, STATUS_LOST);
    return;
  }
  data_beat(d, d->seen - 1, index, tau);
}

/* BACK */

/* Only the job's own MF samples and the ones kept from before it can be read, others read as zero */
static int w_at(const cbd_demod *d, long long j, int q) {
  if (j < 0 || j < d->w_job_first - MF_KEPT) return 0;
  if (j >= d->w_count || d->w_count - j > W_RING) {
    fprintf(stderr, "cbd_model_demod: MF sample %lld outside the history\n", j);
    abort();
  }
  return q ? d->w_q[j % W_RING] : d->w_i[j % W_RING];
}

static int64_t farrow(const cbd_demod *d, long long n, int mu, int q) {
  int64_t xm = w_at(d, n - 1, q);
  int64_t x0 = w_at(d, n, q);
  int64_t x1 = w_at(d, n + 1, q);
  int64_t x2 = w_at(d, n + 2, q);
  int64_t c3 = -xm + 3 * x0 - 3 * x1 + x2;
  int64_t c2 = 3 * xm - 6 * x0 + 3 * x1;
  int64_t c1 = -2 * xm - 3 * x0 + 6 * x1 - x2;
  int64_t t = asr(c3 * mu, 16);
  t = asr((t + c2) * mu, 16);
  t = asr((t + c1) * mu, 16);
  return sat(rnd((t + 6 * x0) * 10923, 16), 16);
}

static void derotate(int64_t ai, int64_t aq, uint32_t angle, int *di, int *dq) {
  unsigned p = angle >> 22;
  int64_t c = cosq(p);
  int64_t s = sinq(p);
  *di = (int)sat(rnd(ai * c + aq * s, 15), 16);
  *dq = (int)sat(rnd(aq * c - ai * s, 15), 16);
}

static void emit_symbol(cbd_demod *d, long long index, int di, int dq, uint32_t tau) {
  obs_record *record = obs_add(d, CBD_OBS_SYMBOL);
  record->field[CBD_OBS_INDEX] = index;
  record->field[CBD_OBS_I] = di;
  record->field[CBD_OBS_Q] = dq;
  record->field[CBD_OBS_TAU] = tau;
  record->field[CBD_OBS_THETA] = d->theta;
  record->field[CBD_OBS_NU] = d->nu;
  record->field[CBD_OBS_TIMED] = d->timed;
  frame_sync(d, index, di, dq, tau, d->timed);
}

static void back_step(cbd_demod *d) {
  long long n = d->tau >> 16;
  int mu = (int)(d->tau & 0xFFFF);
  int k = d->step;
  long long symbol = d->plan->loop_start + k;
  int di, dq, mdi, mdq, ui, uq;
  int64_t et = 0;
  int64_t ec = 0;

  /* interpolation and normalization */
  int64_t on_i = sat(rnd(farrow(d, n, mu, 0) * d->gain, 16), 16);
  int64_t on_q = sat(rnd(farrow(d, n, mu, 1) * d->gain, 16), 16);
  int64_t mid_i = sat(rnd(farrow(d, n - 2, mu, 0) * d->gain, 16), 16);
  int64_t mid_q = sat(rnd(farrow(d, n - 2, mu, 1) * d->gain, 16), 16);

  derotate(on_i, on_q, d->theta, &di, &dq);
  derotate(mid_i, mid_q, d->theta - (uint32_t)asr(d->nu, 1), &mdi, &mdq);

  /* decisions and detectors */
  ui = hard(di);
  switch (d->mode) {
  case MODE_BPSK:
    uq = 0;
    if (k > 0) et = (int64_t)mdi * ((d->ui_prev - ui) / 2);
    ec = (int64_t)dq * ui;
    break;
  case MODE_QPSK:
    uq = hard(dq);
    if (k > 0) et = (int64_t)mdi * ((d->ui_prev - ui) / 2) + (int64_t)mdq * ((d->uq_prev - uq) / 2);
    ec = asr(((int64_t)dq * ui - (int64_t)di * uq) * 181, 8);
    break;
  default:
    uq = hard(mdq); /* uQ(k - 1) */
    if (k > 1) et = (int64_t)mdi * ((d->ui_prev - ui) / 2) + (int64_t)d->dq_prev * ((d->uq_prev - uq) / 2);
    /* The expected value of the other rail in transition is taken off before each product, because it
       carries no phase and would otherwise dominate the error at lock. */
    if (k > 0) {
      int64_t on_term = ((int64_t)d->dq_prev - OQPSK_TRANSITION * (d->uq_prev + uq)) * d->ui_prev;
      int64_t mid_term = ((int64_t)mdi - OQPSK_TRANSITION * (d->ui_prev + ui)) * uq;
      ec = asr((on_term - mid_term) * 181, 8);
    }
    break;
  }
  et = sat(et, 16);
  ec = sat(ec, 16);

  /* symbols out */
  if (d->mode == MODE_OQPSK) {
    if (k > 0) emit_symbol(d, symbol - 1, d->di_prev, mdq, d->tau);
  } else {
    emit_symbol(d, symbol, di, dq, d->tau);
  }
  d->ui_prev = ui;
  d->uq_prev = uq;
  d->di_prev = di;
  d->dq_prev = dq;

  /* timing window */
  if (!d->timed) {
    int sign = (k & 1) ? -1 : 1;
    d->timing_ci = (int32_t)wrap((int64_t)d->timing_ci + sign * di, 24);
    d->timing_cq = (int32_t)wrap((int64_t)d->timing_cq + sign * dq, 24);
    d->timing_si = (int32_t)wrap((int64_t)d->timing_si + sign * mdi, 24);
    d->timing_sq = (int32_t)wrap((int64_t)d->timing_sq + sign * mdq, 24);
    if (k % TIMING_WINDOW == TIMING_WINDOW - 1) d->timing_close = 1;
  }

  /* loop update */
  int64_t kp = (d->tracking ? d->cfg.car_trk_kp : d->cfg.car_acq_kp) & 0xFFFF;
  int64_t ki = (d->tracking ? d->cfg.car_trk_ki : d->cfg.car_acq_ki) & 0xFFFF;
  int64_t kpt = d->cfg.tim_kp & 0xFFFF;
  int64_t kit = d->cfg.tim_ki & 0xFFFF;
  d->nu = (int32_t)sat((int64_t)d->nu + ec * ki, 32);
  d->theta += (uint32_t)d->nu + (uint32_t)((uint64_t)(ec * kp) << 4);
  /* The timing integrator is held at zero until the UW is found. A pull-in from half a symbol off charged it to
     several percent of a symbol per step, and the timing then slid a whole symbol within the UW. */
  if (d->tracking && d->timed) d->iota = (int32_t)sat((int64_t)d->iota + rnd(et * kit, 16), 24);
  if (d->timed)
    d->tau += (4u << 16) + (uint32_t)asr(et * kpt, d->tracking ? 10 : 8) + (uint32_t)d->iota;
  else
    d->tau += 4u << 16;
  d->step++;
  d->job_steps++;
}

static void estimate_frequency(cbd_demod *d) {
  int64_t re = 0;
  int64_t im = 0;
  int shift = 0;
  uint32_t angle;
  int64_t magnitude;
  const int64_t limit = 1LL << 22;

  for (int m = 1; m <= FREQ_LAGS; m++) {
    for (int k = FREQ_FIRST_TERM; k < FREQ_SYMBOLS; k++) {
      int64_t a = d->v_i[k], b = d->v_q[k], c = d->v_i[k - m], e = d->v_q[k - m];
      re += a * c + b * e;
      im += b * c - a * e;
    }
  }
  while (asr(re, shift) < -limit || asr(re, shift) >= limit || asr(im, shift) < -limit ||
         asr(im, shift) >= limit)
    shift++;
  cordic(asr(re, shift), asr(im, shift), &angle, &magnitude);

  int64_t a = wrap(angle, 20);
  int64_t delta = rnd(a * d->plan->freq_gain, 8);
  cbd_demod_front_correct(d, (int)delta);

  obs_record *record = obs_add(d, CBD_OBS_CORRECTION);
  record->field[CBD_OBS_WORD] = delta;
  record->field[CBD_OBS_ANGLE] = a;
  record->field[CBD_OBS_SHIFT] = shift;
}

static void estimate_phase(cbd_demod *d) {
  uint32_t angle;
  int64_t magnitude;

  cordic(d->p_i, d->p_q, &angle, &magnitude);
  d->theta = angle << 12;
  if (d->mode != MODE_BPSK) d->theta -= 1u << 29;
  d->gain = GAIN_NUMERATOR / (magnitude > 1 ? magnitude : 1);
  if (d->gain > GAIN_MAX) d->gain = GAIN_MAX;

  d->tau = (uint32_t)(4 * d->plan->loop_start) << 16;
  d->nu = 0;
  d->iota = 0;
  d->step = 0;
  d->loops_running = 1;

  obs_record *record = obs_add(d, CBD_OBS_ESTIMATE);
  record->field[CBD_OBS_GAIN] = d->gain;
  record->field[CBD_OBS_MAGNITUDE] = magnitude;
  record->field[CBD_OBS_ANGLE] = angle;
  record->field[CBD_OBS_THETA] = d->theta;
}

/* With C = c u and S = s u, C + jS and C - jS turn by +-atan(s / c) about u. The difference of their angles is
   twice the timing phase and the sum twice the direction of u, both modulo a turn, so the timing is taken modulo a
   symbol and the carrier modulo half a turn. */
static void estimate_timing(cbd_demod *d) {
  uint32_t alpha, beta;
  int64_t m1, m2;
  int64_t correction = 0;
  int64_t turn = 0;
  int32_t nu_close = d->nu;

  cordic((int64_t)d->timing_ci - d->timing_sq, (int64_t)d->timing_cq + d->timing_si, &alpha, &m1);
  cordic((int64_t)d->timing_ci + d->timing_sq, (int64_t)d->timing_cq - d->timing_si, &beta, &m2);
  if (m1 + m2 >= TIMING_THRESHOLD[d->mode]) {
    int64_t difference = wrap((int64_t)alpha - beta, 20);
    int64_t sum = wrap((int64_t)alpha + beta, 20);
    correction = asr(difference, 2);
    turn = wrap(asr(sum, 1) - TIMING_DIRECTION[d->mode], 19);
    d->tau -= (uint32_t)correction;
    d->theta += (uint32_t)turn << 12;
    d->nu = d->nu_saved;
    d->timed = 1;
  }
  d->nu_saved = nu_close;

  obs_record *record = obs_add(d, CBD_OBS_TIMING);
  record->field[CBD_OBS_I] = d->timing_ci;
  record->field[CBD_OBS_Q] = d->timing_cq;
  record->field[CBD_OBS_INDEX] = d->timing_si;
  record->field[CBD_OBS_WORD] = d->timing_sq;
  record->field[CBD_OBS_ANGLE] = alpha;
  record->field[CBD_OBS_SHIFT] = beta;
  record->field[CBD_OBS_MAGNITUDE] = m1 + m2;
  record->field[CBD_OBS_TIMED] = d->timed;
  record->field[CBD_OBS_TAU] = correction;
  record->field[CBD_OBS_THETA] = turn;

  d->timing_ci = 0;
  d->timing_cq = 0;
  d->timing_si = 0;
  d->timing_sq = 0;
  d->timing_close = 0;
}

static void mf_sample(cbd_demod *d, int wi, int wq) {
  long long j = d->w_count;
  d->w_i[j % W_RING] = wi;
  d->w_q[j % W_RING] = wq;
  d->w_count++;

  obs_record *record = obs_add(d, CBD_OBS_MF);
  record->field[CBD_OBS_INDEX] = j;
  record->field[CBD_OBS_I] = wi;
  record->field[CBD_OBS_Q] = wq;

  if (j % 4 == 0) {
    long long symbol = j / 4;
    int freq_offset = (int)(symbol - d->plan->freq_first);
    int phase_offset = (int)(symbol - d->plan->phase_first);
    if (freq_offset >= 0 && freq_offset < FREQ_SYMBOLS) {
      d->v_i[freq_offset] = wi;
      d->v_q[freq_offset] = wq;
      if (freq_offset == FREQ_SYMBOLS - 1) estimate_frequency(d);
    }
    if (phase_offset >= 0 && phase_offset < PHASE_SYMBOLS) {
      d->p_i += wi;
      d->p_q += wq;
      if (phase_offset == PHASE_SYMBOLS - 1) estimate_phase(d);
    }
  }

  while (d->loops_running && d->job_steps < STEPS_PER_JOB && (long long)(d->tau >> 16) + 2 < d->w_count)
    back_step(d);
}

static int z_at(const cbd_demod *d, long long m, int q) {
  if (m < 0) return 0;
  return q ? d->z_q[m % Z_RING] : d->z_i[m % Z_RING];
}

int cbd_demod_job_decimated(cbd_demod *d, const int z[2 * JOB_DECIMATED]) {
  if (d->finished) return 1;
  obs_clear(d, CBD_OBS_Z, CBD_OBS_SYMBOL);
  obs_clear(d, CBD_OBS_CORRECTION, CBD_OBS_TIMING);
  if (d->lock_pending) d->tracking = 1;
  d->w_job_first = d->w_count;
  d->job_steps = 0;

  for (int m = 0; m < JOB_DECIMATED; m++) {
    long long index = d->z_count++;
    d->z_i[index % Z_RING] = z[2 * m];
    d->z_q[index % Z_RING] = z[2 * m + 1];
    obs_record *record = obs_add(d, CBD_OBS_Z);
    record->field[CBD_OBS_I] = z[2 * m];
    record->field[CBD_OBS_Q] = z[2 * m + 1];

    int64_t acc_i = 0;
    int64_t acc_q = 0;
    if (d->cfg.rate) {
      for (int i = 0; i < CBD_RRC4_LEN; i++) {
        acc_i += (int64_t)CBD_RRC4[i] * z_at(d, index - i, 0);
        acc_q += (int64_t)CBD_RRC4[i] * z_at(d, index - i, 1);
      }
    } else if (index & 1) {
      for (int i = 0; i < CBD_RRC8_LEN; i++) {
        acc_i += (int64_t)CBD_RRC8[i] * z_at(d, index - i, 0);
        acc_q += (int64_t)CBD_RRC8[i] * z_at(d, index - i, 1);
      }
    } else {
      continue;
    }
    mf_sample(d, (int)sat(rnd(acc_i, 15), 16), (int)sat(rnd(acc_q, 15), 16));
  }
  if (d->timing_close) estimate_timing(d);

  if (d->finished_now) {
    d->finished_now = 0;
    return 1;
  }
  return 0;
}

int cbd_demod_job(cbd_demod *d, const int iq[2 * JOB_SAMPLES]) {
  int z[2 * JOB_DECIMATED];
  if (d->finished) return 1;
  cbd_demod_front_job(d, iq, z);
  return cbd_demod_job_decimated(d, z);
}

/* RESULTS */

int cbd_demod_status(const cbd_demod *d) {
  return d->status;
}

int cbd_demod_symbols(const cbd_demod *d) {
  return d->data_count;
}

int cbd_demod_soft(const cbd_demod *d, int n) {
  return n >= 0 && n < d->data_count ? d->record[n] : -1;
}

int cbd_demod_slips(const cbd_demod *d) {
  return d->slips;
}

void cbd_demod_header(const cbd_demod *d, unsigned words[8]) {
  uint64_t timestamp = d->locked ? (uint64_t)d->timestamp : 0;

  words[0] = 0xCBu << 24 | (unsigned)d->status << 20 | (unsigned)d->mode << 18 |
             (unsigned)(d->cfg.rate & 1) << 17 | (unsigned)(d->cfg.segment & 3) << 15 |
             (unsigned)(d->ctx & 31) << 8 | 8u;
  words[1] = (unsigned)d->data_count | (unsigned)d->slips << 16 | (unsigned)(d->locked ? d->lock_rotation : 0) << 24;
  words[2] = (unsigned)(timestamp & 0xFFFFFFFFu);
  words[3] = (unsigned)(timestamp >> 32);
  words[4] = d->locked ? (unsigned)d->fraction : 0;
  words[5] = d->word + (d->pending ? d->pending_delta : 0);
  words[6] = d->locked ? (unsigned)d->esn0 & 0xFFFF : 0;
  words[7] = 0;
}
