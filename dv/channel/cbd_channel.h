#ifndef CBD_CHANNEL_H
#define CBD_CHANNEL_H
#ifdef __cplusplus
extern "C" {
#endif

#define CBD_CHAN_FS 76800
#define CBD_CHAN_UW_DEFAULT 0x1ACFFC1D
#define CBD_CHAN_PILOT_DEFAULT 0x396C

/* FNV-1a 64-bit hash of a seed name (the channel seed). */
long long cbd_chan_hash(const char *name);

/* New channel; noise_sigma = complex noise rms in LSB (per component /sqrt2). */
int cbd_chan_new(const char *seed_name, double noise_sigma);
void cbd_chan_free(int h);

/* mode 0 BPSK, 1 QPSK, 2 OQPSK; rate 2400 or 4800; timing_frac in samples
 * [0, sps); payload_len 1..2048 data symbols; uw (32 bit) / pilot (low 16
 * bits): 0 selects the default; stop_symbol = burst symbol index, -1 none.
 * Returns the burst index (0, 1, ...).  Add bursts before generating them. */
int cbd_chan_add_burst(int h, int mode, int rate, long long start_sample,
                       double timing_frac, double rate_ppm, double freq_hz,
                       double ramp_hz_s, double phase_deg, double ebn0_db,
                       int payload_len, int uw, int pilot, int stop_symbol);
int cbd_chan_add_phase_step(int h, int burst, int symbol, double step_deg);
int cbd_chan_set_amp(int h, int burst, double amp);
/* CW: amp*exp(j*2*pi*f*(n-start)/fs) for start <= n < stop (stop < 0: no end). */
int cbd_chan_add_cw(int h, double freq_hz, double amplitude, long long start,
                    long long stop);

/* Next sample into *i, *q.  Returns 0, 1 if I or Q saturated, -1 bad handle. */
int cbd_chan_next(int h, int *i, int *q);
long long cbd_chan_index(int h);          /* index of the next sample */

/* Ground truth */
int cbd_chan_num_bursts(int h);
int cbd_chan_burst_mode(int h, int burst);        /* 0 BPSK, 1 QPSK, 2 OQPSK */
int cbd_chan_burst_rate(int h, int burst);        /* 2400 or 4800 */
int cbd_chan_burst_bit(int h, int burst, int k);  /* k-th payload bit, 0/1 */
int cbd_chan_burst_nbits(int h, int burst);       /* L * bits per symbol */
int cbd_chan_burst_nsym(int h, int burst);        /* total burst symbols */
int cbd_chan_burst_data_sym(int h, int burst, int d); /* burst sym of data d */
long long cbd_chan_burst_start(int h, int burst); /* start_sample as given */
long long cbd_chan_burst_end(int h, int burst);   /* last non-zero sample + 1 */
double cbd_chan_burst_sym_pos(int h, int burst, int symbol); /* centre (I) */
double cbd_chan_burst_uw_pos(int h, int burst);   /* centre of UW symbol 0 */
double cbd_chan_burst_amp(int h, int burst);      /* A in LSB */

#ifdef __cplusplus
}
#endif
#endif
