#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cbd_channel.h"
#include "cbd_model.h"
#include "cbd_model_demod.h"

#define PI 3.14159265358979323846
#define FS 76800.0
#define TONE_HZ (300.0 / 256.0)
#define WORD_HZ (FS / 4294967296.0)
#define JOB 64
#define MAX_SYMBOLS 4096
#define MAX_JOBS 4096
#define MAX_BURST 2352
#define MAX_PAYLOAD 2048

/* Noise rms of the curve runs and of the high-SNR decode runs, LSB */
#define CURVE_SIGMA 256.0
#define DECODE_SIGMA 128.0
#define LAG_FIRST 300
#define CLOCK_LAG_LIMIT 0.01 /* MF samples */
#define CLOCK_PAYLOAD 2048
#define SLIP_BOUND 98304 /* tau units */

enum { MODE_BPSK, MODE_QPSK, MODE_OQPSK };
static const char *const MODE_NAME[] = {"bpsk", "qpsk", "oqpsk"};

/* RANDOM PARAMETERS */

typedef struct rng {
  uint64_t state;
} rng;

static uint64_t rng_next(rng *r) {
  uint64_t z = (r->state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform(rng *r, double low, double high) {
  return low + (high - low) * (double)(rng_next(r) >> 11) * 0x1p-53;
}

/* BURST RUN */

typedef struct burst_spec {
  char name[96];
  int mode;
  int baud;
  double ebn0;
  double sigma;
  int payload;
  int cfg_mode;    /* mode in the per-burst settings */
  int enable_qpsk;
  int enable_esn0;
  int stop_data;   /* data symbol at which the carrier stops, -1 for none */
  int step_data;   /* data symbol of a phase step, -1 for none */
  double step_deg;
  int step_pilot;  /* pilot symbol of the first block at which a phase step happens, -1 for none */
  int uw_early;    /* 1 when the UW of the settings starts with the last preamble symbol */
  int phase_settle; /* symbols after the lock before the phase error is taken, 0 for none */
  int uw_limit;
  double coarse_error; /* error of the coarse word, Hz; NAN to take the word and start from the scanner */
  double timing_error; /* symbol timing against the loop start, symbols, with a fixed coarse error; NAN for random */
  double rate_ppm;     /* symbol clock offset */
  int jump_data;       /* data symbol at which the signal jumps ahead in time, -1 for none */
  int jump_samples;
} burst_spec;

typedef struct burst_result {
  int detected;
  int status;
  int symbols;
  int slips;
  unsigned header[8];
  int locked;
  int lock_correct;
  double bits;
  double errors;    /* record errors, a missing bit counts one half */
  double hard_errors;
  int hard_valid;
  long bit_errors_exact; /* bits whose soft value has the wrong sign, or missing */
  unsigned char bad[2048]; /* data symbols with such a bit, or missing */
  double ts_error;  /* samples */
  double amplitude; /* normalized carrier amplitude over 4096 */
  double freq_hz;   /* estimate at the end of the correction */
  double freq_true; /* true frequency at the centre of the estimate window */
  double coarse_hz;
  int has_correction;
  double esn0_db;
  double esn0_true;
  double freq_word_error;
  double phase_sum;
  double phase_sumsq;
  long phase_count;
  int alignment;
  int lock_index;  /* index of the last UW beat, -1 without lock */
  int burst_symbols;
  unsigned char soft[MAX_PAYLOAD];
  signed char sent_i[MAX_BURST]; /* transmitted symbols from the preamble on, +-1 */
  signed char sent_q[MAX_BURST];
  double lag;       /* mean timing error of the BPSK data symbols from 300 on, MF samples */
  int lag_count;
} burst_result;

typedef struct symbol_obs {
  int valid;
  int i;
  int q;
  uint32_t tau;
  uint32_t theta;
} symbol_obs;

/* PER-BURST SETTINGS FROM THE REGISTER RESET VALUES */

enum { REG_CTRL = 0x008, REG_UW = 0x030, REG_PILOT = 0x034, REG_SYNC_THR = 0x038, REG_UW_LIMIT = 0x03C,
       REG_GAINS_4800 = 0x040, REG_GAINS_2400 = 0x04C, REG_SEG_LOW = 0x080, REG_SEG_HIGH = 0x084, REG_SEG_CFG = 0x088,
       REG_SEG_COMMIT = 0x0C0 };

static unsigned reset_value(int addr) {
  int error;
  unsigned value = (unsigned)cbd_model_apb_read(addr, &error);
  if (error) {
    fprintf(stderr, "cbd_curves: no register at 0x%03x\n", addr);
    exit(2);
  }
  return value;
}

static void default_cfg(cbd_burst_cfg *cfg, const burst_spec *spec) {
  int gains = spec->baud == 4800 ? REG_GAINS_4800 : REG_GAINS_2400;
  unsigned sync = reset_value(REG_SYNC_THR);
  unsigned acq = reset_value(gains), trk = reset_value(gains + 4), tim = reset_value(gains + 8);

  memset(cfg, 0, sizeof *cfg);
  cfg->mode = spec->cfg_mode;
  cfg->rate = spec->baud == 4800;
  cfg->segment = 2;
  cfg->payload_len = spec->payload;
  cfg->uw = reset_value(REG_UW);
  /* The last preamble symbol is +1, so this UW is found one beat before the sent one ends */
  if (spec->uw_early) cfg->uw >>= 1;
  cfg->pilot = reset_value(REG_PILOT) & 0xFFFF;
  cfg->uw_thr = sync & 0xFF;
  cfg->pilot_thr = (sync >> 8) & 0xFF;
  cfg->loss_thr = (sync >> 16) & 0xFF;
  cfg->uw_limit = spec->uw_limit ? spec->uw_limit : (int)(reset_value(REG_UW_LIMIT) & 0xFFF);
  cfg->car_acq_kp = acq & 0xFFFF;
  cfg->car_acq_ki = acq >> 16;
  cfg->car_trk_kp = trk & 0xFFFF;
  cfg->car_trk_ki = trk >> 16;
  cfg->tim_kp = tim & 0xFFFF;
  cfg->tim_ki = tim >> 16;
  cfg->enable_qpsk = spec->enable_qpsk;
  cfg->enable_esn0 = spec->enable_esn0;
}

static int nibble(int value) {
  return (value & 8) ? (value & 0xF) - 16 : value & 0xF;
}

static double wrap_turn(double x) {
  return x - floor(x + 0.5);
}

/* Transmitted symbol signs as the channel builds the burst */
static void fill_sent(burst_result *out, int h, int mode) {
  int k = 0, payload = cbd_chan_burst_nbits(h, 0) / (mode == MODE_BPSK ? 1 : 2);
  unsigned uw = CBD_CHAN_UW_DEFAULT, pilot = CBD_CHAN_PILOT_DEFAULT;

  for (int n = 0; n < 128; n++, k++) {
    out->sent_i[k] = 1;
    out->sent_q[k] = mode != MODE_BPSK;
  }
  for (int n = 0; n < 32; n++, k++) {
    out->sent_i[k] = (n & 1) ? 1 : -1;
    out->sent_q[k] = mode == MODE_OQPSK ? 1 : mode == MODE_QPSK ? out->sent_i[k] : 0;
  }
  for (int n = 0; n < 32; n++, k++) {
    out->sent_i[k] = (uw >> (31 - n)) & 1 ? -1 : 1;
    out->sent_q[k] = mode == MODE_BPSK ? 0 : out->sent_i[k];
  }
  for (int n = 0; n < payload; n++) {
    if (n && n % 256 == 0) {
      for (int p = 0; p < 16; p++, k++) {
        out->sent_i[k] = (pilot >> (15 - p)) & 1 ? -1 : 1;
        out->sent_q[k] = mode == MODE_BPSK ? 0 : out->sent_i[k];
      }
    }
    if (mode == MODE_BPSK) {
      out->sent_i[k] = cbd_chan_burst_bit(h, 0, n) ? -1 : 1;
      out->sent_q[k] = 0;
    } else {
      out->sent_i[k] = cbd_chan_burst_bit(h, 0, 2 * n) ? -1 : 1;
      out->sent_q[k] = cbd_chan_burst_bit(h, 0, 2 * n + 1) ? -1 : 1;
    }
    k++;
  }
  if (k != cbd_chan_burst_nsym(h, 0)) {
    fprintf(stderr, "cbd_curves: %d symbols built against %d sent\n", k, cbd_chan_burst_nsym(h, 0));
    exit(2);
  }
  out->burst_symbols = k;
}

static symbol_obs symbols_seen[MAX_SYMBOLS];
static uint32_t job_phase[MAX_JOBS];
static uint32_t job_word[MAX_JOBS];

/* SCANNER AND ALLOCATOR */

#define SCAN_START 4096
#define SCAN_FRAMES 64

typedef struct burst_wave {
  long long start;
  double frac, f0, ramp, phase_deg;
} burst_wave;

static int open_channel(const burst_spec *spec, const burst_wave *wave) {
  int h = cbd_chan_new(spec->name, spec->sigma);
  int stop = spec->stop_data < 0 ? -1 : 192 + spec->stop_data + 16 * (spec->stop_data / 256);
  if (h < 0 || cbd_chan_add_burst(h, spec->mode, spec->baud, wave->start, wave->frac, spec->rate_ppm, wave->f0,
                                  wave->ramp, wave->phase_deg, spec->ebn0, spec->payload, 0, 0, stop) != 0) {
    fprintf(stderr, "cbd_curves: no channel or burst for %s\n", spec->name);
    exit(2);
  }
  if (spec->step_data >= 0)
    cbd_chan_add_phase_step(h, 0, 192 + spec->step_data + 16 * (spec->step_data / 256), spec->step_deg);
  if (spec->step_pilot >= 0) cbd_chan_add_phase_step(h, 0, 192 + 256 + spec->step_pilot, spec->step_deg);
  return h;
}

/* Runs the model's scanner and allocator over the channel until the burst is given a context */
static int detect(const burst_spec *spec, const burst_wave *wave, long long *start, unsigned *word) {
  int h = open_channel(spec, wave), found;
  unsigned segment = 1u | (unsigned)spec->cfg_mode << 1 | (unsigned)(spec->baud == 4800) << 3 |
                     (unsigned)spec->payload << 16;

  cbd_model_reset(1, 1);
  cbd_model_apb_write(REG_SEG_LOW, (int)0xFFFF8000u, 0, 0);
  cbd_model_apb_write(REG_SEG_HIGH, 0x7FFF, 0, 0);
  cbd_model_apb_write(REG_SEG_CFG, (int)segment, 0, 0);
  cbd_model_apb_write(REG_SEG_COMMIT, 1, 0, 0);
  cbd_model_apb_write(REG_CTRL, 3, 0, 0);
  while (cbd_model_token_count() == 0 && cbd_model_sample_count() < wave->start + 128 * SCAN_FRAMES) {
    int i, q;
    cbd_chan_next(h, &i, &q);
    cbd_model_sample(i, q);
  }
  found = cbd_model_token_count() > 0;
  if (found) {
    *start = cbd_model_token(0, CBD_TOKEN_START);
    *word = (unsigned)cbd_model_token(0, CBD_TOKEN_FREQ);
  }
  if (cbd_model_errors()) {
    fprintf(stderr, "cbd_curves: model error in %s: %s\n", spec->name, cbd_model_error_text());
    exit(2);
  }
  cbd_chan_free(h);
  cbd_model_reset(1, 1);
  return found;
}

static void run_burst(const burst_spec *spec, burst_result *out) {
  rng r = {(uint64_t)cbd_chan_hash(spec->name) ^ 0x5DEECE66DULL};
  double sps = FS / spec->baud;
  int bps = spec->mode == MODE_BPSK ? 1 : 2;
  int mf_step = spec->baud == 4800 ? 4 : 8;
  double mf_delay = spec->baud == 4800 ? 76.5 : 136.5;
  int freq_first = spec->baud == 4800 ? 66 : 38;
  double ebn0 = spec->ebn0;
  cbd_burst_cfg cfg;
  int iq[2 * JOB];
  int lock_index = -1, alignment = 0;
  long long s0;
  unsigned word;
  burst_wave wave;

  memset(out, 0, sizeof *out);
  memset(symbols_seen, 0, sizeof symbols_seen);

  /* burst parameters */
  wave.f0 = uniform(&r, -14000.0, 14000.0);
  wave.phase_deg = uniform(&r, 0.0, 360.0);
  wave.frac = uniform(&r, 0.0, sps);
  wave.start = SCAN_START + (long long)uniform(&r, 0.0, 128.0);
  wave.ramp = uniform(&r, 0.0, 1.0) < 0.5 ? -100.0 : 100.0;

  if (isnan(spec->coarse_error)) {
    if (!isnan(spec->timing_error)) {
      fprintf(stderr, "cbd_curves: %s sets the timing without a fixed coarse word\n", spec->name);
      exit(2);
    }
    if (!detect(spec, &wave, &s0, &word)) {
      int h = open_channel(spec, &wave);
      out->bits = cbd_chan_burst_nbits(h, 0);
      out->status = -1;
      cbd_chan_free(h);
      out->errors = out->bits / 2;
      out->bit_errors_exact = (long)out->bits;
      memset(out->bad, 1, sizeof out->bad);
      return;
    }
  } else {
    /* first sighting within the first 64 carrier symbols, start as the allocator sets it */
    long long frame_low = (long long)ceil(((double)wave.start + sps - 255.0) / 128.0);
    long long frame_high = (long long)floor(((double)wave.start + 64.0 * sps - 255.0 - 1e-9) / 128.0);
    long long frame = frame_low + (long long)uniform(&r, 0.0, (double)(frame_high - frame_low + 1));
    s0 = 128 * (frame - 3) - 256;
    word = (unsigned)((uint32_t)lround((wave.f0 + spec->coarse_error) / TONE_HZ) << 16);
    if (!isnan(spec->timing_error)) {
      int loop_start = spec->baud == 4800 ? 120 : 90;
      double grid = (double)s0 + mf_step * 4.0 * loop_start - mf_delay - (double)wave.start;
      wave.frac = fmod(grid - spec->timing_error * sps, sps);
      if (wave.frac < 0) wave.frac += sps;
    }
  }
  out->detected = 1;

  double f0 = wave.f0, ramp = wave.ramp, phase_deg = wave.phase_deg;
  double t0 = (double)wave.start + wave.frac;
  int h = open_channel(spec, &wave);
  for (long long n = 0; n < s0; n++) cbd_chan_next(h, &iq[0], &iq[1]);

  default_cfg(&cfg, spec);
  cbd_demod *d = cbd_demod_new();
  cbd_demod_init(d, 17, s0, word, &cfg);

  /* jobs until the finish */
  long long end = cbd_chan_burst_end(h, 0);
  long long jump_at = -1;
  if (spec->jump_data >= 0)
    jump_at = (long long)ceil(cbd_chan_burst_sym_pos(h, 0, cbd_chan_burst_data_sym(h, 0, spec->jump_data)));
  int finished = 0;
  int job = 0;
  uint32_t dds_phase = 0;
  while (!finished) {
    if (job >= MAX_JOBS || s0 + (long long)JOB * job > end + 256LL * JOB) {
      fprintf(stderr, "cbd_curves: %s did not finish after %d jobs\n", spec->name, job);
      exit(2);
    }
    for (int n = 0; n < JOB; n++) {
      /* a timing step drops input samples, so the rest of the burst arrives early */
      if (cbd_chan_index(h) == jump_at) {
        int dropped[2];
        for (int k = 0; k < spec->jump_samples; k++) cbd_chan_next(h, &dropped[0], &dropped[1]);
      }
      cbd_chan_next(h, &iq[2 * n], &iq[2 * n + 1]);
    }
    finished = cbd_demod_job(d, iq);

    job_word[job] = (uint32_t)cbd_demod_obs(d, CBD_OBS_DDS, 0, CBD_OBS_WORD);
    job_phase[job] = dds_phase;
    dds_phase += job_word[job] * JOB;
    if (cbd_demod_obs_count(d, CBD_OBS_CORRECTION) > 0) {
      long long delta = cbd_demod_obs(d, CBD_OBS_CORRECTION, 0, CBD_OBS_WORD);
      double centre = (double)s0 + mf_step * 4.0 * (freq_first + 15.5) - mf_delay;
      out->has_correction = 1;
      out->freq_hz = (double)(int32_t)(word + (uint32_t)delta) * WORD_HZ;
      out->freq_true = f0 + ramp * (centre - t0) / FS;
      out->coarse_hz = (double)(int32_t)word * WORD_HZ;
    }
    for (int n = 0; n < cbd_demod_obs_count(d, CBD_OBS_SYMBOL); n++) {
      long long index = cbd_demod_obs(d, CBD_OBS_SYMBOL, n, CBD_OBS_INDEX);
      if (index < 0 || index >= MAX_SYMBOLS) continue;
      symbol_obs *s = &symbols_seen[index];
      s->valid = 1;
      s->i = (int)cbd_demod_obs(d, CBD_OBS_SYMBOL, n, CBD_OBS_I);
      s->q = (int)cbd_demod_obs(d, CBD_OBS_SYMBOL, n, CBD_OBS_Q);
      s->tau = (uint32_t)cbd_demod_obs(d, CBD_OBS_SYMBOL, n, CBD_OBS_TAU);
      s->theta = (uint32_t)cbd_demod_obs(d, CBD_OBS_SYMBOL, n, CBD_OBS_THETA);
    }
    if (cbd_demod_obs_count(d, CBD_OBS_ESTIMATE) > 0)
      out->amplitude = 4.0 * cbd_chan_burst_amp(h, 0) *
                       (double)cbd_demod_obs(d, CBD_OBS_ESTIMATE, 0, CBD_OBS_GAIN) / 65536.0 / 4096.0;
    if (cbd_demod_obs_count(d, CBD_OBS_LOCK) > 0) {
      lock_index = (int)cbd_demod_obs(d, CBD_OBS_LOCK, 0, CBD_OBS_INDEX);
      alignment = (int)cbd_demod_obs(d, CBD_OBS_LOCK, 0, CBD_OBS_ALIGNMENT);
    }
    job++;
  }

  out->status = cbd_demod_status(d);
  out->symbols = cbd_demod_symbols(d);
  out->slips = cbd_demod_slips(d);
  cbd_demod_header(d, out->header);
  out->locked = lock_index >= 0;
  out->lock_index = lock_index;
  out->alignment = alignment;
  for (int n = 0; n < out->symbols && n < MAX_PAYLOAD; n++) out->soft[n] = (unsigned char)cbd_demod_soft(d, n);
  fill_sent(out, h, spec->mode);

  /* lock position */
  if (out->locked) {
    unsigned long long integer = (unsigned long long)out->header[3] << 32 | out->header[2];
    double ts = (double)integer + (out->header[4] & 0xFF) / 256.0;
    out->ts_error = ts - cbd_chan_burst_sym_pos(h, 0, 160 - spec->uw_early);
    out->lock_correct = fabs(out->ts_error) < sps;
  }
  out->esn0_db = (int16_t)(out->header[6] & 0xFFFF) / 16.0;
  out->esn0_true = ebn0 + 10.0 * log10(bps);
  out->freq_word_error = (double)(int32_t)out->header[5] * WORD_HZ - out->freq_true;

  /* bit errors against the generator */
  {
    int nbits = cbd_chan_burst_nbits(h, 0);
    int hard_ok = out->locked && out->slips == 0;
    int rotation = (out->header[1] >> 24) & 3;
    out->bits = nbits;
    for (int b = 0; b < nbits; b++) {
      int symbol = b / bps;
      int bit = cbd_chan_burst_bit(h, 0, b);
      int value;
      if (symbol >= out->symbols) {
        out->errors += 0.5;
        out->bit_errors_exact++;
        out->bad[symbol] = 1;
        if (hard_ok) out->hard_errors += 0.5;
        continue;
      }
      int byte = cbd_demod_soft(d, symbol);
      value = nibble(bps == 1 || b % 2 == 0 ? byte & 0xF : byte >> 4);
      if ((value < 0) != bit) {
        out->errors += 1.0;
        out->bit_errors_exact++;
        out->bad[symbol] = 1;
      }
      if (hard_ok) {
        int index = lock_index + 1 + symbol + 16 * (symbol / 256);
        const symbol_obs *s = index < MAX_SYMBOLS ? &symbols_seen[index] : NULL;
        const symbol_obs *before = index - 1 < MAX_SYMBOLS ? &symbols_seen[index - 1] : NULL;
        if (!s || !s->valid || (alignment && !before->valid)) {
          out->hard_errors += 0.5;
          continue;
        }
        /* OQPSK in alignment 1 pairs the Q of the beat before with the I of this one */
        int i = alignment ? before->q : s->i, q = alignment ? s->i : s->q, ri, rq;
        switch (rotation) {
        case 0: ri = i; rq = q; break;
        case 1: ri = q; rq = -i; break;
        case 2: ri = -i; rq = -q; break;
        default: ri = -q; rq = i; break;
        }
        int component = bps == 1 || b % 2 == 0 ? ri : rq;
        if ((component < 0) != bit) out->hard_errors += 1.0;
      }
    }
    out->hard_valid = hard_ok;
  }

  /* timing error late in the burst, after the tracking loop has settled */
  if (spec->mode == MODE_BPSK && out->locked && out->status == 0) {
    for (int data = LAG_FIRST; data < out->symbols; data++) {
      int index = lock_index + 1 + data + 16 * (data / 256);
      if (index >= MAX_SYMBOLS || !symbols_seen[index].valid) continue;
      double x = (double)s0 + mf_step * (symbols_seen[index].tau / 65536.0) - mf_delay;
      double centre = cbd_chan_burst_sym_pos(h, 0, cbd_chan_burst_data_sym(h, 0, data));
      out->lag += (x - centre) / mf_step;
      out->lag_count++;
    }
    if (out->lag_count > 0) out->lag /= out->lag_count;
  }

  /* phase error of the tracking loop against the channel's carrier */
  if (spec->phase_settle > 0 && out->locked && out->status == 0) {
    double symmetry = spec->mode == MODE_BPSK ? 2.0 : 4.0;
    double sum_sin = 0, sum_cos = 0;
    static double error[MAX_SYMBOLS];
    int count = 0;
    for (int index = lock_index + spec->phase_settle; index < MAX_SYMBOLS; index++) {
      const symbol_obs *s = &symbols_seen[index];
      if (!s->valid) continue;
      double x = (double)s0 + mf_step * (s->tau / 65536.0) - mf_delay;
      double t = (x - t0) / FS;
      long long n = (long long)floor(x - (double)s0);
      double within = x - (double)s0 - (double)n;
      int j = (int)(n / JOB);
      uint32_t dds = job_phase[j] + job_word[j] * (uint32_t)(n % JOB);
      double carrier = phase_deg / 360.0 + f0 * t + 0.5 * ramp * t * t;
      double mixer = (dds + within * (int32_t)job_word[j]) / 4294967296.0;
      double e = wrap_turn(s->theta / 4294967296.0 - (carrier - mixer)) * 2 * PI;
      error[count++] = e;
      sum_sin += sin(symmetry * e);
      sum_cos += cos(symmetry * e);
    }
    double mean = atan2(sum_sin, sum_cos) / symmetry;
    for (int n = 0; n < count; n++) {
      double e = wrap_turn((error[n] - mean) * symmetry / (2 * PI)) * 2 * PI / symmetry;
      out->phase_sum += e;
      out->phase_sumsq += e * e;
    }
    out->phase_count = count;
  }

  cbd_demod_free(d);
  cbd_chan_free(h);
}

/* FAILED BURSTS */

/* A record symbol is matched against a transmitted component by arm: component m of the burst is
   symbol m / arms, I for even m and Q for odd m (BPSK has I only). A mapping takes record arm a of
   the symbol at burst position p from component arms * p + a + shift, times sign. For OQPSK a shift
   of one component is half a symbol. */

#define WINDOW 32
#define MAX_SHIFT 3 /* symbols */
#define FROM_LOCK 4 /* an error run starting this early is put down to the lock */

typedef struct mapping {
  int shift[2];
  int sign[2];
} mapping;

typedef struct verdict {
  int failed;
  int corrupt;      /* status OK with more than 10% of the bits wrong */
  int right_place;  /* locked within a quarter symbol with the payload the right way round */
  const char *kind; /* class */
  const char *cause;
  int onset;        /* first data symbol in error, -1 for none */
  char evidence[400];
} verdict;

static const char *const STATUS_NAME[] = {"OK", "LOST", "NO_UW", "OVERRUN"};

static int arms_of(int mode) {
  return mode == MODE_BPSK ? 1 : 2;
}

static int data_position(int n) {
  return 192 + n + 16 * (n / 256);
}

static int sent_component(const burst_result *r, int arms, long m) {
  long p = m >= 0 ? m / arms : -1;
  if (p < 0 || p >= r->burst_symbols) return 0;
  return (m % arms) ? r->sent_q[p] : r->sent_i[p];
}

static int record_component(const burst_result *r, int n, int arm) {
  int byte = r->soft[n];
  return nibble(arm ? byte >> 4 : byte & 0xF) < 0 ? -1 : 1;
}

/* Record components from first to last - 1 that disagree with the mapping in arm a */
static int mismatches(const burst_result *r, int arms, int arm, int shift, int sign, int first, int last) {
  int count = 0;
  for (int n = first; n < last; n++) {
    long m = (long)arms * data_position(n) + arm + shift;
    count += record_component(r, n, arm) != sign * sent_component(r, arms, m);
  }
  return count;
}

/* Best mapping of each arm over a range of the record, identity first on a tie */
static int best_mapping(const burst_result *r, int arms, int centre, int first, int last, mapping *best) {
  int total = 0;
  for (int arm = 0; arm < arms; arm++) {
    int limit = arms * MAX_SHIFT, least = -1;
    for (int k = 0; k <= 2 * limit; k++) {
      int shift = centre + (k + 1) / 2 * (k % 2 ? 1 : -1);
      for (int sign = 1; sign >= -1; sign -= 2) {
        int count = mismatches(r, arms, arm, shift, sign, first, last);
        if (least < 0 || count < least) {
          least = count;
          best->shift[arm] = shift;
          best->sign[arm] = sign;
        }
      }
    }
    total += least;
  }
  return total;
}

static int mapping_errors(const burst_result *r, int arms, const mapping *map, int first, int last) {
  int total = 0;
  for (int arm = 0; arm < arms; arm++)
    total += mismatches(r, arms, arm, map->shift[arm], map->sign[arm], first, last);
  return total;
}

/* Shift of the mapping in symbols, zero for a pure rotation */
static double mapping_delay(const mapping *map, int arms) {
  return arms == 1 ? map->shift[0] : (map->shift[0] + map->shift[1]) / 4.0;
}

static void describe_mapping(const mapping *map, int arms, char *text, size_t size) {
  static const char *const ARM[2] = {"I", "Q"};
  size_t used = 0;
  for (int arm = 0; arm < arms; arm++) {
    int source = arm + map->shift[arm];
    int from = ((source % arms) + arms) % arms;
    int offset = (source - from) / arms;
    used += (size_t)snprintf(text + used, size - used, "%s%s=%sT%s[n%+d]", arm ? "," : "", ARM[arm],
                             map->sign[arm] > 0 ? "+" : "-", ARM[from], offset);
    if (used >= size) break;
  }
}

static void classify(const burst_spec *spec, const burst_result *r, verdict *v) {
  int arms = arms_of(spec->mode);
  int count = r->symbols < MAX_PAYLOAD ? r->symbols : MAX_PAYLOAD;
  int windows = (count + WINDOW - 1) / WINDOW;
  double sps = FS / spec->baud;
  mapping identity = {{0, 0}, {1, 1}}, first_map = identity;
  int first_bad = -1, first_explained = -1, runs = 0, previous_bad = 0, run_end = -1;
  int first_errors = 0, first_total = 0, map_errors = 0;
  char text[48] = "none", context[160];

  memset(v, 0, sizeof *v);
  v->onset = -1;
  v->kind = "none";
  v->cause = "none";

  /* error runs, window by window */
  for (int w = 0; w < windows; w++) {
    int first = w * WINDOW, last = first + WINDOW < count ? first + WINDOW : count;
    int total = arms * (last - first);
    mapping best;
    if (last - first < 8) break;
    int errors = mapping_errors(r, arms, &identity, first, last);
    if (4 * errors <= total) {
      if (first_bad >= 0 && run_end < 0) run_end = first;
      previous_bad = 0;
      continue;
    }
    runs += !previous_bad;
    previous_bad = 1;
    if (first_bad < 0) {
      first_bad = w;
      first_errors = errors;
      first_total = total;
    }
    if (first_explained < 0 && run_end < 0 && 8 * best_mapping(r, arms, 0, first, last, &best) <= total) {
      first_explained = w;
      first_map = best;
      map_errors = mapping_errors(r, arms, &best, first, last);
    }
  }

  /* onset refined to the symbol */
  if (first_bad >= 0) {
    int low = first_bad > 0 ? (first_bad - 1) * WINDOW : 0;
    int high = (first_bad + 1) * WINDOW < count ? (first_bad + 1) * WINDOW : count;
    int best_score = -1;
    const mapping *after = first_explained >= 0 ? &first_map : NULL;
    for (int n0 = low; n0 <= high; n0++) {
      int score = arms * (n0 - low) - mapping_errors(r, arms, &identity, low, n0);
      if (after) score += arms * (high - n0) - mapping_errors(r, arms, after, n0, high);
      else score += mapping_errors(r, arms, &identity, n0, high);
      if (score > best_score) {
        best_score = score;
        v->onset = n0;
      }
    }
  }
  int from_lock = first_bad >= 0 && v->onset < FROM_LOCK;
  if (first_explained >= 0) describe_mapping(&first_map, arms, text, sizeof text);

  double delay = first_explained >= 0 ? mapping_delay(&first_map, arms) : 0.0;
  const char *explained = first_explained < 0 ? "unexplained" : delay != 0.0 ? "timing-slip" : "carrier-slip";
  double ts_symbols = r->ts_error / sps;
  int wrong_place = r->locked && fabs(r->ts_error) >= sps;

  v->corrupt = r->detected && r->status == 0 && r->bit_errors_exact * 10 > (long)r->bits;
  v->right_place = r->locked && fabs(r->ts_error) < sps / 4 && !from_lock;

  snprintf(context, sizeof context, "status %s, %d of %d symbols, %ld bit errors, ts %+.2f sym, rotation %d, "
           "alignment %d, slips %d",
           r->detected ? STATUS_NAME[r->status & 3] : "none", r->symbols, spec->payload, r->bit_errors_exact,
           ts_symbols, (r->header[1] >> 24) & 3, r->alignment, r->slips);

  /* the first thing to go wrong, then LOST on top of it */
  const char *root = "none";
  char story[300] = "";
  if (wrong_place) {
    int last = count < 2 * WINDOW ? count : 2 * WINDOW;
    mapping moved;
    root = "wrong-position";
    v->onset = 0;
    strcpy(text, "none");
    if (last > 0 && 8 * best_mapping(r, arms, arms * (int)lround(ts_symbols), 0, last, &moved) <= arms * last)
      describe_mapping(&moved, arms, text, sizeof text);
    snprintf(story, sizeof story, "UW taken %+.2f symbols from the truth, payload %s", ts_symbols, text);
  } else if (from_lock) {
    root = first_explained < 0 ? "unexplained" : fabs(delay) >= 1.0 ? "wrong-position" : "wrong-rotation";
    snprintf(story, sizeof story, "payload wrong from data symbol %d (%d of %d components as sent in the first "
             "window), explained by %s (%d wrong)", v->onset, first_errors, first_total, text, map_errors);
  } else if (first_bad >= 0) {
    root = explained;
    snprintf(story, sizeof story, "errors from data symbol %d (burst symbol %d), %d of %d components wrong in its "
             "window, explained by %s (%d wrong), %d error run%s, %s",
             v->onset, data_position(v->onset), first_errors, first_total, text, map_errors, runs,
             runs == 1 ? "" : "s", run_end < 0 ? "to the end" : "then recovered");
  }

  if (!r->detected) {
    v->kind = "not-detected";
    snprintf(v->evidence, sizeof v->evidence, "no init token within %d scanner frames of the burst start",
             SCAN_FRAMES);
  } else if (r->status == 2) {
    v->kind = "missed-lock";
    snprintf(v->evidence, sizeof v->evidence, "NO_UW, no UW correlation at threshold before symbol %d",
             spec->uw_limit ? spec->uw_limit : (int)(reset_value(REG_UW_LIMIT) & 0xFFF));
  } else if (r->status == 1) {
    v->kind = "pilot-loss";
    v->cause = root;
    snprintf(v->evidence, sizeof v->evidence, "LOST with %d data symbols, %s; %s", r->symbols,
             *story ? story : "no error run before it", context);
  } else if (strcmp(root, "none") != 0) {
    v->kind = root;
    snprintf(v->evidence, sizeof v->evidence, "%s; %s", story, context);
  }
  v->failed = strcmp(v->kind, "none") != 0;
}

static void print_failure(const char *run, const burst_spec *spec, const verdict *v) {
  if (!v->failed) return;
  printf("fail run=%s mode=%s rate=%d ebn0=%.2f id=%s class=%s cause=%s onset=%d evidence=%s\n", run,
         MODE_NAME[spec->mode], spec->baud, spec->ebn0, spec->name, v->kind, v->cause, v->onset, v->evidence);
}

/* BER */

static burst_spec curve_spec(const char *run, int mode, int baud, double ebn0, int payload, int index) {
  burst_spec spec = {.mode = mode, .baud = baud, .ebn0 = ebn0, .sigma = CURVE_SIGMA, .payload = payload,
                     .cfg_mode = mode, .enable_qpsk = 1, .enable_esn0 = 1, .stop_data = -1, .step_data = -1, .step_pilot = -1,
                     .jump_data = -1, .coarse_error = NAN, .timing_error = NAN};
  snprintf(spec.name, sizeof spec.name, "%s-%s-%d-eb%.2f-burst%d", run, MODE_NAME[mode], baud, ebn0, index);
  return spec;
}

static void ber_bursts(int mode, int baud, double ebn0, int first, int count) {
  static burst_result result;
  verdict v;
  for (int n = first; n < first + count; n++) {
    burst_spec spec = curve_spec("ber", mode, baud, ebn0, 2048, n);
    run_burst(&spec, &result);
    classify(&spec, &result, &v);
    printf("ber mode=%s rate=%d ebn0=%.2f burst=%d bits=%.0f errors=%.1f bit_errors=%ld locked=%d right=%d "
           "hard_valid=%d hard_errors=%.1f detected=%d status=%d slips=%d failed=%d corrupt=%d class=%s cause=%s\n",
           MODE_NAME[mode], baud, ebn0, n, result.bits, result.errors, result.bit_errors_exact, result.locked,
           v.right_place, result.hard_valid, result.hard_errors, result.detected, result.status, result.slips,
           v.failed, v.corrupt, v.kind, v.cause);
    print_failure("ber", &spec, &v);
  }
  fflush(stdout);
}

/* ACQUISITION AND FREQUENCY ESTIMATE */

static void acquisition_bursts(int baud, double ebn0, int first, int count) {
  static burst_result result;
  verdict v;
  for (int n = first; n < first + count; n++) {
    burst_spec spec = curve_spec("acq", MODE_BPSK, baud, ebn0, 16, n);
    run_burst(&spec, &result);
    classify(&spec, &result, &v);
    if (v.failed || !v.right_place) {
      if (!v.failed && result.locked) {
        v.kind = "timestamp-error";
        snprintf(v.evidence, sizeof v.evidence, "UW at the right symbol with the payload as sent, timestamp "
                 "%+.3f symbols from the truth; status %s", result.ts_error * baud / FS,
                 STATUS_NAME[result.status & 3]);
      }
      v.failed = 1;
    }
    printf("acq rate=%d ebn0=%.2f burst=%d detected=%d status=%d locked=%d right=%d ts_error=%.4f "
           "amplitude=%.6f estimate=%d error=%.6f residual=%.6f correction=%.6f class=%s cause=%s\n",
           baud, ebn0, n, result.detected, result.status, result.locked, v.right_place,
           result.ts_error * baud / FS, result.amplitude, result.has_correction,
           result.freq_hz - result.freq_true, result.freq_true - result.coarse_hz,
           result.freq_hz - result.coarse_hz, v.kind, v.cause);
    print_failure("acq", &spec, &v);
  }
  fflush(stdout);
}

/* SHORT PAYLOADS */

/* Bursts without a pilot block, so nothing after the UW can turn a wrong lock into LOST */
static void short_bursts(int mode, int baud, double ebn0, int payload, int first, int count) {
  static burst_result result;
  verdict v;
  char run[16];
  snprintf(run, sizeof run, "short%d", payload);
  for (int n = first; n < first + count; n++) {
    burst_spec spec = curve_spec(run, mode, baud, ebn0, payload, n);
    run_burst(&spec, &result);
    classify(&spec, &result, &v);
    printf("short mode=%s rate=%d ebn0=%.2f payload=%d burst=%d bits=%.0f bit_errors=%ld detected=%d status=%d "
           "locked=%d right=%d failed=%d corrupt=%d class=%s cause=%s\n",
           MODE_NAME[mode], baud, ebn0, payload, n, result.bits, result.bit_errors_exact, result.detected,
           result.status, result.locked, v.right_place, v.failed, v.corrupt, v.kind, v.cause);
    print_failure(run, &spec, &v);
  }
  fflush(stdout);
}

/* TRACKING PHASE ERROR */

static void phase_bursts(int mode, int baud, double ebn0, int first, int count) {
  static burst_result result;
  verdict v;
  for (int n = first; n < first + count; n++) {
    burst_spec spec = curve_spec("phase", mode, baud, ebn0, 2048, n);
    spec.phase_settle = baud == 4800 ? 300 : 150;
    run_burst(&spec, &result);
    classify(&spec, &result, &v);
    printf("phase mode=%s rate=%d ebn0=%.2f burst=%d locked=%d status=%d esn0_error=%.4f samples=%ld sum=%.9e "
           "sumsq=%.9e bits=%.0f bit_errors=%ld failed=%d corrupt=%d class=%s cause=%s\n",
           MODE_NAME[mode], baud, ebn0, n, result.locked, result.status, result.esn0_db - result.esn0_true,
           result.phase_count, result.phase_sum, result.phase_sumsq, result.bits, result.bit_errors_exact,
           v.failed, v.corrupt, v.kind, v.cause);
    print_failure("phase", &spec, &v);
  }
  fflush(stdout);
}

/* START TIMING SWEEP */

#define SWEEP_STEPS 16
#define SWEEP_EBN0 6.0
#define SWEEP_PAYLOAD 64
#define SWEEP_COARSE_HZ 35.0 /* bias bound of the scanner's interpolation */
#define SWEEP_TARGET 0.99

/* Start timing from -1/2 to 7/16 symbol in sixteenths, against the loop start grid. The share of right locks
   per mode and rate must reach the target, and the timing error at lock is taken from the timestamp. */
static int timing_sweep(int bursts) {
  static const int bauds[2] = {4800, 2400};
  static burst_result result;
  int misses = 0;

  for (int mode = 0; mode < 3; mode++) {
    for (int b = 0; b < 2; b++) {
      double mf_samples = FS / bauds[b] / 4.0;
      double sum = 0.0, sumsq = 0.0;
      int right = 0, total = 0;
      for (int step = 0; step < SWEEP_STEPS; step++) {
        double offset = -0.5 + (double)step / SWEEP_STEPS;
        int step_right = 0, step_locked = 0;
        double step_sum = 0.0;
        for (int n = 0; n < bursts; n++) {
          burst_spec spec = curve_spec("sweep", mode, bauds[b], SWEEP_EBN0, SWEEP_PAYLOAD, n);
          verdict v;
          snprintf(spec.name, sizeof spec.name, "sweep-%s-%d-step%d-burst%d", MODE_NAME[mode], bauds[b], step, n);
          rng r = {(uint64_t)cbd_chan_hash(spec.name) ^ 0x2545F4914F6CDD1DULL};
          spec.coarse_error = uniform(&r, -SWEEP_COARSE_HZ, SWEEP_COARSE_HZ);
          spec.timing_error = offset;
          run_burst(&spec, &result);
          classify(&spec, &result, &v);
          step_locked += result.locked;
          if (v.right_place) {
            double e = result.ts_error / mf_samples;
            step_right++;
            step_sum += e;
            sum += e;
            sumsq += e * e;
          }
          print_failure("sweep", &spec, &v);
        }
        printf("sweep mode=%s rate=%d offset=%+.4f bursts=%d locked=%d right=%d mean_error=%.4f\n", MODE_NAME[mode],
               bauds[b], offset, bursts, step_locked, step_right, step_right ? step_sum / step_right : 0.0);
        right += step_right;
        total += bursts;
      }
      double share = (double)right / total;
      double mean = right ? sum / right : 0.0;
      double rms = right ? sqrt(sumsq / right) : 0.0;
      int pass = share >= SWEEP_TARGET;
      misses += !pass;
      printf("sweep-total mode=%s rate=%d bursts=%d right=%d share=%.4f target=%.2f mean_error=%.4f "
             "rms_error=%.4f result=%s\n", MODE_NAME[mode], bauds[b], total, right, share, SWEEP_TARGET, mean, rms,
             pass ? "PASS" : "FAIL");
      fflush(stdout);
    }
  }
  return misses;
}

/* HIGH-SNR DECODE */

static int decode_failures;

static void expect(int condition, const char *name, const char *what) {
  if (!condition) {
    printf("decode case=%s check=\"%s\" result=FAIL\n", name, what);
    decode_failures++;
  }
}

/* Data symbols below good_until and from good_from on must decode exactly */
static double decode_case(const burst_spec *spec, int want_status, int want_symbols, int want_slips, int good_until,
                          int good_from) {
  static burst_result result;
  int failures = decode_failures;
  int bad = 0;
  run_burst(spec, &result);
  for (int n = 0; n < spec->payload; n++) bad += result.bad[n] && (n < good_until || n >= good_from);

  unsigned w0 = result.header[0];
  int mode = spec->enable_qpsk ? spec->cfg_mode : MODE_BPSK;
  expect(result.status == want_status, spec->name, "status");
  expect(result.symbols == want_symbols, spec->name, "data symbols");
  expect(result.slips == want_slips, spec->name, "pilot slips");
  expect(bad == 0, spec->name, "payload bits");
  expect(w0 >> 24 == 0xCB && ((w0 >> 20) & 0xF) == (unsigned)want_status && ((w0 >> 18) & 3) == (unsigned)mode &&
             ((w0 >> 17) & 1) == (spec->baud == 4800) && ((w0 >> 15) & 3) == 2 && ((w0 >> 13) & 3) == 0 &&
             ((w0 >> 8) & 31) == 17 && (w0 & 0xFF) == 8,
         spec->name, "header word 0");
  expect((result.header[1] & 0x1FFF) == (unsigned)want_symbols && ((result.header[1] >> 13) & 7) == 0 &&
             ((result.header[1] >> 16) & 0xFF) == (unsigned)want_slips && (result.header[1] >> 26) == 0,
         spec->name, "header word 1");
  expect((result.header[4] >> 8) == 0 && (result.header[6] >> 16) == 0 && result.header[7] == 0, spec->name,
         "reserved header bits");
  if (want_status == 2) {
    expect(result.header[2] == 0 && result.header[3] == 0 && result.header[4] == 0 && result.header[6] == 0,
           spec->name, "no-lock header fields zero");
  } else {
    expect(fabs(result.ts_error) < 19200.0 / spec->baud, spec->name, "timestamp within a quarter symbol");
    /* three standard deviations of an estimator at twice the bound, over the 32-symbol window */
    double esn0 = pow(10.0, spec->ebn0 / 10.0) * (spec->mode ? 2.0 : 1.0);
    double bound = 3.0 * spec->baud * spec->baud / (2.0 * PI * PI * 32.0 * (32.0 * 32.0 - 1.0) * esn0);
    expect(fabs(result.freq_word_error) < 3.0 * sqrt(2.0 * bound), spec->name, "frequency within 3 sigma at twice the bound");
    if (spec->enable_esn0)
      expect(result.esn0_db > 6.0, spec->name, "Es/N0 above 6 dB");
    else
      expect(result.header[6] == 0, spec->name, "Es/N0 zero without the estimator");
  }
  printf("decode case=%s status=%d symbols=%d slips=%d bad_symbols=%d bit_errors=%ld ts_error=%.3f "
         "freq_error=%.2f esn0=%.2f esn0_true=%.2f result=%s\n",
         spec->name, result.status, result.symbols, result.slips, bad, result.bit_errors_exact, result.ts_error,
         result.freq_word_error, result.esn0_db, result.esn0_true, decode_failures == failures ? "PASS" : "FAIL");
  return result.lag;
}

/* A curve burst whose loops slide half a symbol after a right lock must end as LOST before its last data symbol */
static void slid_curve_burst(const char *run, int mode, int baud, double ebn0, int payload, int index) {
  static burst_result result;
  int failures = decode_failures;
  burst_spec spec = curve_spec(run, mode, baud, ebn0, payload, index);
  run_burst(&spec, &result);
  expect(result.detected && result.status == 1, spec.name, "status");
  expect(result.symbols < payload && (int)(result.header[1] & 0x1FFF) == result.symbols, spec.name, "data symbols");
  expect(result.slips == 0, spec.name, "pilot slips");
  printf("decode case=%s status=%d symbols=%d slips=%d result=%s\n", spec.name, result.status, result.symbols,
         result.slips, decode_failures == failures ? "PASS" : "FAIL");
}

/* Largest |e| of the slip watch over the data beats of a burst without a pilot block, up to the first beat above
   the bound. The beat after the last UW beat takes the reference and holds data symbol 0. */
static long long largest_slip(const burst_result *r, int payload, int *trip) {
  long long take = r->lock_index + 1;
  long long largest = 0;
  *trip = -1;
  if (!r->locked || take + payload > MAX_SYMBOLS || !symbols_seen[take].valid) return -1;
  uint32_t reference = symbols_seen[take].tau - ((uint32_t)take << 18);
  for (long long k = take + 1; k < take + payload && symbols_seen[k].valid; k++) {
    int32_t e = (int32_t)(symbols_seen[k].tau - ((uint32_t)k << 18) - reference);
    long long size = e < 0 ? -(long long)e : e;
    if (size > largest) largest = size;
    if (size > SLIP_BOUND) {
      *trip = (int)(k - take);
      break;
    }
  }
  return largest;
}

/* A curve burst whose timing comes within a tenth of the slip bound must end where the watch trips, or as OK */
static void near_slip_curve_burst(const char *run, int mode, int baud, double ebn0, int payload, int index,
                                  int want_status) {
  static burst_result result;
  int failures = decode_failures;
  int trip;
  burst_spec spec = curve_spec(run, mode, baud, ebn0, payload, index);
  run_burst(&spec, &result);
  long long largest = largest_slip(&result, payload, &trip);
  expect(payload <= 256 && result.detected && result.status == want_status, spec.name, "status");
  if (want_status == 0)
    expect(result.symbols == payload && trip < 0, spec.name, "data symbols");
  else
    expect(trip > 0 && result.symbols == trip, spec.name, "data symbols before the trip");
  expect(largest > SLIP_BOUND * 9 / 10 && largest < SLIP_BOUND * 11 / 10, spec.name, "largest |e| near the bound");
  printf("decode case=%s status=%d symbols=%d largest_e=%lld bound=%d result=%s\n", spec.name, result.status,
         result.symbols, largest, SLIP_BOUND, decode_failures == failures ? "PASS" : "FAIL");
}

static burst_spec decode_spec(const char *name, int mode, int baud) {
  burst_spec spec = {.mode = mode, .baud = baud, .ebn0 = 20.0, .sigma = DECODE_SIGMA, .payload = 700,
                     .cfg_mode = mode, .enable_qpsk = 1, .enable_esn0 = 1, .stop_data = -1, .step_data = -1, .step_pilot = -1,
                     .jump_data = -1, .coarse_error = 0.0, .timing_error = 0.0};
  rng r = {(uint64_t)cbd_chan_hash(name)};
  spec.timing_error = uniform(&r, -0.25, 0.25);
  snprintf(spec.name, sizeof spec.name, "%s", name);
  return spec;
}

/* OQPSK with the symbol timing away from the loop start by the given amounts */
static int run_decode_oqpsk_timing(const double *offsets, int count) {
  static const int bauds[2] = {4800, 2400};
  char name[96];
  for (int n = 0; n < count; n++) {
    for (int b = 0; b < 2; b++) {
      snprintf(name, sizeof name, "decode-oqpsk-%d-timing-%.1f", bauds[b], offsets[n]);
      burst_spec spec = decode_spec(name, MODE_OQPSK, bauds[b]);
      spec.timing_error = offsets[n];
      decode_case(&spec, 0, 700, 0, 700, 700);
    }
  }
  return decode_failures;
}

/* OQPSK of 64 data symbols whose signal jumps half a symbol ahead at data symbol 20 */
static int run_decode_oqpsk_timing_step(void) {
  static const int bauds[2] = {4800, 2400};
  char name[96];
  for (int b = 0; b < 2; b++) {
    snprintf(name, sizeof name, "decode-oqpsk-%d-timing-step-half", bauds[b]);
    burst_spec spec = decode_spec(name, MODE_OQPSK, bauds[b]);
    spec.payload = 64;
    spec.jump_data = 20;
    spec.jump_samples = (int)FS / bauds[b] / 2;
    decode_case(&spec, 1, 0, 0, 0, 64);
  }
  return decode_failures;
}

static int run_decode(void) {
  static const int bauds[2] = {4800, 2400};
  char name[96];
  for (int mode = 0; mode < 3; mode++) {
    for (int b = 0; b < 2; b++) {
      snprintf(name, sizeof name, "decode-%s-%d", MODE_NAME[mode], bauds[b]);
      burst_spec spec = decode_spec(name, mode, bauds[b]);
      decode_case(&spec, 0, 700, 0, 700, 700);
    }
  }

  /* build options */
  burst_spec no_esn0 = decode_spec("decode-bpsk-4800-no-esn0", MODE_BPSK, 4800);
  no_esn0.enable_esn0 = 0;
  decode_case(&no_esn0, 0, 700, 0, 700, 700);
  burst_spec no_qpsk = decode_spec("decode-qpsk-setting-bpsk-build-2400", MODE_BPSK, 2400);
  no_qpsk.cfg_mode = MODE_QPSK;
  no_qpsk.enable_qpsk = 0;
  decode_case(&no_qpsk, 0, 700, 0, 700, 700);

  /* ends other than OK */
  burst_spec no_uw = decode_spec("decode-uw-limit-150-bpsk-4800", MODE_BPSK, 4800);
  no_uw.uw_limit = 150;
  decode_case(&no_uw, 2, 0, 0, 0, 700);
  burst_spec cut = decode_spec("decode-carrier-stops-qpsk-4800", MODE_QPSK, 4800);
  cut.stop_data = 300;
  decode_case(&cut, 1, 512, 0, 296, 700);

  /* carrier phase steps, found as a pilot slip at the next block; data between the step and the block not checked */
  burst_spec half_turn = decode_spec("decode-phase-step-180-bpsk-4800", MODE_BPSK, 4800);
  half_turn.step_data = 100;
  half_turn.step_deg = 180.0;
  decode_case(&half_turn, 1, 256, 1, 98, 700);
  burst_spec quarter_turn = decode_spec("decode-phase-step-90-qpsk-2400", MODE_QPSK, 2400);
  quarter_turn.step_data = 300;
  quarter_turn.step_deg = 90.0;
  decode_case(&quarter_turn, 1, 512, 1, 298, 700);
  burst_spec oqpsk_turn = decode_spec("decode-phase-step-180-oqpsk-4800", MODE_OQPSK, 4800);
  oqpsk_turn.step_data = 60;
  oqpsk_turn.step_deg = 180.0;
  decode_case(&oqpsk_turn, 1, 256, 1, 58, 700);

  /* A step after the third pilot symbol leaves c0 at r = 2 between the loss and the pilot threshold */
  burst_spec pilot_turn = decode_spec("decode-phase-step-180-in-pilot-bpsk-4800", MODE_BPSK, 4800);
  pilot_turn.step_pilot = 3;
  pilot_turn.step_deg = 180.0;
  decode_case(&pilot_turn, 1, 256, 1, 256, 700);

  /* no pilot block */
  burst_spec short_clean = decode_spec("decode-oqpsk-4800-payload-64", MODE_OQPSK, 4800);
  short_clean.payload = 64;
  decode_case(&short_clean, 0, 64, 0, 64, 64);
  slid_curve_burst("short256", MODE_OQPSK, 4800, 5.0, 256, 63);
  slid_curve_burst("short256", MODE_OQPSK, 2400, 5.0, 256, 295);
  near_slip_curve_burst("short256", MODE_BPSK, 4800, 4.0, 256, 6059, 0);
  near_slip_curve_burst("short256", MODE_OQPSK, 4800, 4.0, 256, 11519, 1);

  /* A UW of the settings that starts with the last preamble symbol matches in full one beat early and is taken
     there. The payload is then one symbol off and the first pilot block ends the burst. */
  burst_spec early = decode_spec("decode-uw-one-beat-early-bpsk-4800", MODE_BPSK, 4800);
  early.uw_early = 1;
  decode_case(&early, 1, 256, 0, 0, 700);

  /* Symbol clock off by the tolerance of the loops. Once the timing integrator has taken up the drift, the
     timing error late in the burst no longer depends on the sign of the offset. */
  burst_spec clock_fast = decode_spec("decode-bpsk-4800-clock-plus-100ppm", MODE_BPSK, 4800);
  clock_fast.rate_ppm = 100.0;
  burst_spec clock_slow = decode_spec("decode-bpsk-4800-clock-minus-100ppm", MODE_BPSK, 4800);
  clock_slow.rate_ppm = -100.0;
  clock_slow.timing_error = clock_fast.timing_error;
  clock_fast.payload = clock_slow.payload = CLOCK_PAYLOAD;
  double lag_fast = decode_case(&clock_fast, 0, CLOCK_PAYLOAD, 0, CLOCK_PAYLOAD, CLOCK_PAYLOAD);
  double lag_slow = decode_case(&clock_slow, 0, CLOCK_PAYLOAD, 0, CLOCK_PAYLOAD, CLOCK_PAYLOAD);
  printf("decode clock lag_plus=%.4f lag_minus=%.4f difference=%.4f limit=%.4f\n", lag_fast, lag_slow,
         lag_fast - lag_slow, CLOCK_LAG_LIMIT);
  expect(fabs(lag_fast - lag_slow) < CLOCK_LAG_LIMIT, "decode-bpsk-4800-clock",
         "timing error independent of the clock offset");
  return decode_failures;
}

/* MAIN */

static void usage(void) {
  fprintf(stderr, "usage: cbd_curves decode | decode-oqpsk-timing | decode-oqpsk-half-symbol | decode-oqpsk-timing-step\n"
                  "       cbd_curves timing-sweep BURSTS\n"
                  "       cbd_curves ber MODE RATE EBN0 FIRST COUNT\n"
                  "       cbd_curves acq RATE EBN0 FIRST COUNT\n"
                  "       cbd_curves phase MODE RATE EBN0 FIRST COUNT\n"
                  "       cbd_curves short MODE RATE EBN0 PAYLOAD FIRST COUNT\n");
  exit(2);
}

static int mode_number(const char *text) {
  for (int mode = 0; mode < 3; mode++)
    if (strcmp(text, MODE_NAME[mode]) == 0) return mode;
  usage();
  return 0;
}

static int number(const char *text, int low, int high) {
  char *end;
  long value = strtol(text, &end, 10);
  if (*text == 0 || *end != 0 || value < low || value > high) usage();
  return (int)value;
}

static int baud_number(const char *text) {
  int baud = number(text, 2400, 4800);
  if (baud != 2400 && baud != 4800) usage();
  return baud;
}

static double level(const char *text) {
  char *end;
  double value = strtod(text, &end);
  if (*text == 0 || *end != 0 || !(value > -10.0 && value < 40.0)) usage();
  return value;
}

int main(int argc, char **argv) {
  if (argc < 2) usage();
  cbd_model_reset(1, 1);
  if (strncmp(argv[1], "decode", 6) == 0) {
    static const double timing[1] = {0.4}, half_symbol[2] = {0.5, -0.5};
    int failures = 0;
    if (argc != 2)
      usage();
    else if (strcmp(argv[1], "decode") == 0)
      failures = run_decode();
    else if (strcmp(argv[1], "decode-oqpsk-timing") == 0)
      failures = run_decode_oqpsk_timing(timing, 1);
    else if (strcmp(argv[1], "decode-oqpsk-timing-step") == 0)
      failures = run_decode_oqpsk_timing_step();
    else if (strcmp(argv[1], "decode-oqpsk-half-symbol") == 0)
      failures = run_decode_oqpsk_timing(half_symbol, 2);
    else
      usage();
    printf("decode failures=%d\n", failures);
    return failures ? 1 : 0;
  }

  if (strcmp(argv[1], "timing-sweep") == 0) {
    if (argc != 3) usage();
    int misses = timing_sweep(number(argv[2], 1, 1 << 16));
    printf("timing-sweep misses=%d\n", misses);
    return misses ? 1 : 0;
  }

  /* one job of a curve run, bursts FIRST to FIRST + COUNT - 1 of a point */
  if (strcmp(argv[1], "ber") == 0 && argc == 7) {
    ber_bursts(mode_number(argv[2]), baud_number(argv[3]), level(argv[4]), number(argv[5], 0, 1 << 24),
               number(argv[6], 1, 1 << 20));
  } else if (strcmp(argv[1], "acq") == 0 && argc == 6) {
    acquisition_bursts(baud_number(argv[2]), level(argv[3]), number(argv[4], 0, 1 << 24),
                       number(argv[5], 1, 1 << 20));
  } else if (strcmp(argv[1], "short") == 0 && argc == 8) {
    short_bursts(mode_number(argv[2]), baud_number(argv[3]), level(argv[4]), number(argv[5], 1, 256),
                 number(argv[6], 0, 1 << 24), number(argv[7], 1, 1 << 20));
  } else if (strcmp(argv[1], "phase") == 0 && argc == 7) {
    phase_bursts(mode_number(argv[2]), baud_number(argv[3]), level(argv[4]), number(argv[5], 0, 1 << 24),
                 number(argv[6], 1, 1 << 20));
  } else {
    usage();
  }
  printf("job end\n");
  return 0;
}
