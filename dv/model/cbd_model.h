#ifndef CBD_MODEL_H
#define CBD_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* SCANNER BIN FIELDS */
enum {
  CBD_BIN_XR,           /* FFT output, real */
  CBD_BIN_XI,           /* FFT output, imaginary */
  CBD_BIN_POWER,        /* P */
  CBD_BIN_SUM,          /* S, moving sum of four frames */
  CBD_BIN_FLOOR,        /* F as used by the tests, before the update */
  CBD_BIN_FLOOR_NEXT,   /* F after the load or update */
  CBD_BIN_HOT,          /* H after the update */
  CBD_BIN_ALPHA,        /* alpha test passed */
  CBD_BIN_NEAR,         /* alpha test passed within two bins */
  CBD_BIN_PEAK,         /* bin reported as a peak */
  CBD_BIN_TONE          /* interpolated tone, 1/256 bin, valid on a peak */
};

/* SCANNER PEAK FIELDS */
enum { CBD_PEAK_BIN, CBD_PEAK_TONE, CBD_PEAK_POWER, CBD_PEAK_FRAME };

/* ALLOCATOR OUTCOMES OF A PEAK */
enum {
  CBD_ALLOC_OUT_OF_BAND,
  CBD_ALLOC_MERGED,
  CBD_ALLOC_ALLOCATED,   /* merged, confirmed and given a context */
  CBD_ALLOC_DROPPED,     /* merged, confirmed, no free context */
  CBD_ALLOC_IGNORED,     /* merged, confirmed while disabled or out of band */
  CBD_ALLOC_NEW,         /* new PENDING entry */
  CBD_ALLOC_NEW_IGNORED, /* new IGNORED entry */
  CBD_ALLOC_TONE_FULL,
  CBD_ALLOC_SCREENED     /* under a busy context's tone, takes no further part */
};

/* TONE TABLE ENTRY FIELDS AND STATES */
enum { CBD_ENTRY_STATE, CBD_ENTRY_TONE, CBD_ENTRY_FIRST, CBD_ENTRY_LAST, CBD_ENTRY_START, CBD_ENTRY_RATE, CBD_ENTRY_CTX };
enum { CBD_TONE_FREE, CBD_TONE_PENDING, CBD_TONE_TRACKED, CBD_TONE_DROPPED, CBD_TONE_IGNORED };

/* INIT TOKEN FIELDS */
enum {
  CBD_TOKEN_FRAME,      /* frame of the confirmation */
  CBD_TOKEN_CTX,
  CBD_TOKEN_START,
  CBD_TOKEN_FREQ,       /* coarse DDS word */
  CBD_TOKEN_MODE,
  CBD_TOKEN_RATE,
  CBD_TOKEN_SEGMENT,
  CBD_TOKEN_PAYLOAD,
  CBD_TOKEN_UW,
  CBD_TOKEN_PILOT,
  CBD_TOKEN_UW_THR,
  CBD_TOKEN_PILOT_THR,
  CBD_TOKEN_LOSS_THR,
  CBD_TOKEN_UW_LIMIT,
  CBD_TOKEN_CAR_ACQ_KP,
  CBD_TOKEN_CAR_ACQ_KI,
  CBD_TOKEN_CAR_TRK_KP,
  CBD_TOKEN_CAR_TRK_KI,
  CBD_TOKEN_TIM_KP,
  CBD_TOKEN_TIM_KI
};

/* BLOCK */

/* A stamp is the number of samples accepted before the cycle of the event, and calls must come in
   cycle order. The model checks the order and counts a late call as an error. */
void cbd_model_reset(int enable_qpsk, int enable_esn0);           /* reset of the block, with the build options */
int cbd_model_apb_write(int addr, int data, long long stamp, int in_tick_cycle); /* write with all strobes, returns pslverr */
int cbd_model_apb_write_strb(int addr, int data, int strb, long long stamp, int in_tick_cycle); /* write with strobes, returns pslverr */
int cbd_model_apb_read(int addr, int *pslverr);                   /* read, counters included */
int cbd_model_read_mask(int addr);                                /* bits of a read that are fixed at quiescence, not by cycle timing */
void cbd_model_sample(int i, int q);                              /* next input sample, runs frames and jobs */
long long cbd_model_sample_count(void);                           /* samples pushed since reset */
void cbd_model_flush(void);                                       /* processes a ticked frame now, at the end of a stream */
void cbd_model_release(int ctx, long long stamp);                 /* last word of ctx's record accepted */
int cbd_model_busy(void);                                         /* busy set of the allocator, one bit per context */
int cbd_model_irq(void);                                          /* level of irq_o */
int cbd_model_errors(void);                                       /* inconsistent calls or results seen so far */
const char *cbd_model_error_text(void);                           /* text of the first error, empty without one */

/* OVERRUNS, WHICH DEPEND ON THE CYCLE TIMING AND COME FROM THE TESTBENCH. Point n of a context is
   the OVERRUN record of its burst after n jobs, for every n below the job that finished it. */
int cbd_model_overrun_points(int ctx);                            /* points of the burst that ctx holds */
int cbd_model_overrun_len(int ctx, int point);                    /* words of the record at a point */
int cbd_model_overrun_word(int ctx, int point, int w);            /* word w of it, catch-up samples 0 */
long long cbd_model_context_start(int ctx);                       /* start sample of the burst that ctx holds */
void cbd_model_overrun(int ctx);                                  /* the block ended ctx as OVERRUN, before its release */

/* RECORDS, IN FINISH ORDER */
int cbd_model_record_count(void);                                 /* records waiting in the queue */
int cbd_model_record_len(int n);                                  /* words of record n, 0 is the oldest */
int cbd_model_record_word(int n, int w);                          /* word w of record n */
void cbd_model_record_pop(void);                                  /* removes the oldest record */
void cbd_model_record_remove(int n);                              /* removes record n, for matching out of order */

/* SCANNER */
void cbd_model_scan_reset(void);                                  /* clears history, floor and hot counts */
int cbd_model_scan_frame(const int *iq, int scan_cfg, int scan_freeze); /* one frame of 256 I,Q pairs, returns its peak count */
long long cbd_model_scan_bin(int k, int field);                   /* CBD_BIN_* of bin k in the last processed frame */
int cbd_model_scan_learn_count(void);                             /* L of the last processed frame */
int cbd_model_scan_peak_count(void);                              /* peaks of the last processed frame */
long long cbd_model_scan_peak(int n, int field);                  /* CBD_PEAK_* of peak n of the last processed frame */

/* ALLOCATOR, FOR A UNIT TESTBENCH AFTER cbd_model_reset */
void cbd_model_alloc_marker(long long frame);                     /* frame marker, settings from the registers as written */
int cbd_model_alloc_peak(long long frame, int tone, long long power); /* one peak, returns CBD_ALLOC_* */
void cbd_model_alloc_release(int ctx, long long stamp);           /* release, applied by the release rule at a marker */
long long cbd_model_alloc_entry(int entry, int field);            /* CBD_ENTRY_* of a tone table entry */
int cbd_model_token_count(void);                                  /* init tokens issued and not popped */
long long cbd_model_token(int n, int field);                      /* CBD_TOKEN_* of token n, 0 is the oldest */
void cbd_model_token_pop(void);                                   /* removes the oldest token */

#ifdef __cplusplus
}
#endif

#endif
