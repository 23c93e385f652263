#ifndef CBD_MODEL_DEMOD_H
#define CBD_MODEL_DEMOD_H

/* Per-burst settings copied into a context at allocation */
typedef struct cbd_burst_cfg {
  int mode, rate /*0:2400,1:4800*/, segment, payload_len;
  unsigned uw, pilot;
  int uw_thr, pilot_thr, loss_thr, uw_limit;
  int car_acq_kp, car_acq_ki, car_trk_kp, car_trk_ki, tim_kp, tim_ki;
  int enable_qpsk, enable_esn0;
} cbd_burst_cfg;

typedef struct cbd_demod cbd_demod; /* opaque per-context state */

cbd_demod *cbd_demod_new(void);
void cbd_demod_free(cbd_demod *d);
void cbd_demod_init(cbd_demod *d, int ctx, long long start, unsigned coarse_word, const cbd_burst_cfg *cfg);

/* One 64-sample job: samples start + 64n .. +63 as I,Q pairs.
   Returns 0 while running, 1 when the burst has finished in this job. */
int cbd_demod_job(cbd_demod *d, const int iq[128]);

/* Results, valid after the finish */
int cbd_demod_status(const cbd_demod *d);      /* 0 OK 1 LOST 2 NO_UW 3 OVERRUN */
int cbd_demod_symbols(const cbd_demod *d);     /* data symbols in the record */
int cbd_demod_soft(const cbd_demod *d, int n); /* byte of data symbol n: I nibble low, Q nibble high */
void cbd_demod_header(const cbd_demod *d, unsigned words[8]); /* words 0..6, word 7 (catch-up) left 0 */
int cbd_demod_slips(const cbd_demod *d);

/* UNIT TESTBENCH HOOKS */

/* Before the finish the results above describe the burst so far with status OVERRUN, as an abort
   would send it. */

/* Observation kinds, each cleared at the start of the job that produces it */
enum {
  CBD_OBS_Z,          /* decimated samples of the job: I, Q */
  CBD_OBS_MF,         /* matched-filter samples: INDEX, I, Q */
  CBD_OBS_SYMBOL,     /* symbols to frame sync: INDEX, I, Q, TAU, THETA, NU, TIMED of the step */
  CBD_OBS_DDS,        /* DDS word used by the job: WORD */
  CBD_OBS_CORRECTION, /* frequency correction made in the job: WORD (the delta), ANGLE, SHIFT */
  CBD_OBS_ESTIMATE,   /* phase and amplitude estimate made in the job: GAIN, MAGNITUDE, ANGLE, THETA */
  CBD_OBS_LOCK,       /* UW found in the job: INDEX of the last UW symbol, ROTATION, CORRELATION, ALIGNMENT */
  CBD_OBS_TIMING,     /* timing window closed at the job end: I (CI), Q (CQ), INDEX (SI), WORD (SQ), ANGLE (alpha),
                         SHIFT (beta), MAGNITUDE (m1 + m2), TIMED, TAU (the correction subtracted), THETA (the
                         turn added, in 2^-20 turn) */
  CBD_OBS_KINDS
};

/* Observation fields */
enum {
  CBD_OBS_I,
  CBD_OBS_Q,
  CBD_OBS_INDEX,
  CBD_OBS_TAU,
  CBD_OBS_THETA,
  CBD_OBS_NU,
  CBD_OBS_WORD,
  CBD_OBS_ANGLE,
  CBD_OBS_SHIFT,
  CBD_OBS_GAIN,
  CBD_OBS_MAGNITUDE,
  CBD_OBS_ROTATION,
  CBD_OBS_CORRELATION,
  CBD_OBS_ALIGNMENT,
  CBD_OBS_TIMED,
  CBD_OBS_FIELDS
};

int cbd_demod_obs_count(const cbd_demod *d, int kind);
long long cbd_demod_obs(const cbd_demod *d, int kind, int n, int field); /* aborts on an entry not recorded */

/* Front alone: 64 input samples in, 16 decimated I,Q pairs out, returns 16 */
int cbd_demod_front_job(cbd_demod *d, const int iq[128], int z[32]);
/* DDS correction for the front, added from its next job */
void cbd_demod_front_correct(cbd_demod *d, int delta);
/* Back and frame sync alone on 16 decimated I,Q pairs, returns as cbd_demod_job */
int cbd_demod_job_decimated(cbd_demod *d, const int z[32]);

#endif
