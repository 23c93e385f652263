#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "cbd_channel.h"
#include "cbd_curve_run.h"
#include "cbd_model.h"
#include "cbd_regs.h"

#define SCAN_CFG 0x04043050u /* four learning frames, default thresholds */
#define BAND_HZ 14400.0
#define LINE_REACH_HZ 13000.0 /* every preamble line of either burst lies within this of the band centre */
#define BIN_HZ 300.0
#define LINE_OFFSET_BINS 0.2
#define A_EBN0 12.0
#define A_PAYLOAD 16
#define B_PAYLOAD 64
#define A_FIRST 1024.0 /* earliest centre of A's first symbol */
#define A_SPREAD 256.0
#define LINE_SYMBOL 128 /* first alternating symbol */
#define FRAME_STEP 128
#define FIRST_STEP (-6)
#define LAST_STEP 8
#define STEP_FRAMES 2
#define SEEDS 12
#define ISSUE_SEEDS 400
#define ON_CARRIER_HZ 450.0
#define DETECT_TAIL 768
#define DRAIN_LIMIT 40000
#define SHOWN_FAILURES 6
#define SHOWN_RECORD_FAILURES 2 /* of the shown runs, those whose counts are right */
#define MAX_RECORDS 8

/* ONE RUN */

typedef struct layout {
  int mode, rate, upper;
  double a_hz, b_hz, a_first, b_first, a_phase, b_phase, b_ebn0;
} layout;

typedef struct record {
  int burst; /* 0 for A, 1 for B, -1 for none */
  int status, bit_errors;
  double offset_hz; /* from A's carrier */
} record;

typedef struct outcome {
  int detections, drops, records, stray, busy_at_end, error;
  int records_of[2], ok_right[2], ok_wrong[2]; /* wrong is more than a tenth of the bits */
  int stray_ok;
  record list[MAX_RECORDS];
} outcome;

/* Wrong or missing bits of an OK record against burst b */
static int bit_errors(int chan, int b) {
  int bits = cbd_chan_burst_nbits(chan, b), per_symbol = cbd_chan_burst_mode(chan, b) == 0 ? 1 : 2;
  int symbols = cbd_model_record_word(0, 1) & 0x1FFF, words = cbd_model_record_len(0), wrong = 0;

  if (symbols != bits / per_symbol) return bits;
  for (int k = 0; k < bits; k++) {
    int word = 8 + k / 8, sign;
    if (word >= words) {
      wrong++;
      continue;
    }
    sign = ((unsigned)cbd_model_record_word(0, word) >> (4 * (k % 8) + 3)) & 1u;
    wrong += sign != cbd_chan_burst_bit(chan, b, k);
  }
  return wrong;
}

/* A record belongs to the burst within 450 Hz of its frequency. The bursts lie at least 1,200 Hz
   apart, so a record under the other burst's interference is still told by its frequency. */
static int burst_of_record(const double *carrier_hz, double hz) {
  for (int b = 0; b < 2; b++)
    if (fabs(hz - carrier_hz[b]) <= ON_CARRIER_HZ) return b;
  return -1;
}

/* Bursts A and B in two segments of their mode and rate split midway between them. Records are
   released as soon as the model finishes them, and the run goes on until every context has ended. */
static outcome run(const char *seed, const layout *setup) {
  outcome out = {0};
  int chan, split = tone_of_hz((setup->a_hz + setup->b_hz) / 2.0);
  int a_below = setup->upper, segment_cfg = ((setup->rate == 4800) << 3) | (setup->mode << 1) | 1;
  double carrier_hz[2] = {setup->a_hz, setup->b_hz};
  long long start, end;

  chan = cbd_chan_new(seed, 40.0);
  cbd_model_reset(1, 1);
  cbd_model_apb_write((int)CBD_SCAN_CFG_ADDR, (int)SCAN_CFG, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(0), tone_of_hz(-BAND_HZ), 0, 0);
  cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(0), split - 1, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(0), ((a_below ? A_PAYLOAD : B_PAYLOAD) << 16) | segment_cfg, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_LOW_ADDR(1), split, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_HIGH_ADDR(1), tone_of_hz(BAND_HZ), 0, 0);
  cbd_model_apb_write((int)CBD_SEG_CFG_ADDR(1), ((a_below ? B_PAYLOAD : A_PAYLOAD) << 16) | segment_cfg, 0, 0);
  cbd_model_apb_write((int)CBD_SEG_COMMIT_ADDR, 1, 0, 0);
  cbd_model_apb_write((int)CBD_CTRL_ADDR, 3, 0, 0);

  start = (long long)floor(setup->a_first);
  cbd_chan_add_burst(chan, setup->mode, setup->rate, start, setup->a_first - (double)start, 0.0, setup->a_hz, 0.0,
                     setup->a_phase, A_EBN0, A_PAYLOAD, 0, 0, -1);
  start = (long long)floor(setup->b_first);
  cbd_chan_add_burst(chan, setup->mode, setup->rate, start, setup->b_first - (double)start, 0.0, setup->b_hz, 0.0,
                     setup->b_phase, setup->b_ebn0, B_PAYLOAD, 0, 0, -1);
  end = cbd_chan_burst_end(chan, 1) > cbd_chan_burst_end(chan, 0) ? cbd_chan_burst_end(chan, 1) : cbd_chan_burst_end(chan, 0);

  for (long long n = 0; n < end + DETECT_TAIL || (cbd_model_busy() != 0 && n < end + DRAIN_LIMIT); n++) {
    int i, q;
    cbd_chan_next(chan, &i, &q);
    cbd_model_sample(i, q);
    while (cbd_model_record_count() > 0) {
      unsigned word0 = (unsigned)cbd_model_record_word(0, 0);
      double hz = (double)(int)cbd_model_record_word(0, 5) * 76800.0 / 4294967296.0;
      record found = {burst_of_record(carrier_hz, hz), (int)((word0 >> 20) & 0xF), 0,
                      hz - setup->a_hz};

      if (found.status == STATUS_OK && found.burst >= 0) {
        found.bit_errors = bit_errors(chan, found.burst);
        out.ok_right[found.burst] += found.bit_errors == 0;
        out.ok_wrong[found.burst] += found.bit_errors * 10 > cbd_chan_burst_nbits(chan, found.burst);
      }
      out.stray_ok += found.status == STATUS_OK && found.burst < 0;
      if (found.burst < 0)
        out.stray++;
      else
        out.records_of[found.burst]++;
      if (out.records < MAX_RECORDS) out.list[out.records] = found;
      out.records++;
      cbd_model_record_pop();
      cbd_model_release((int)((word0 >> 8) & 0x1F), cbd_model_sample_count());
    }
  }
  cbd_model_flush();
  out.busy_at_end = cbd_model_busy() != 0;
  out.detections = read_reg((int)CBD_CNT_DETECT_ADDR);
  out.drops = read_reg((int)CBD_CNT_DROP_ADDR);
  out.error = cbd_model_errors() != 0;
  cbd_chan_free(chan);
  return out;
}

/* CHECKS */

/* One detection and one record for each burst, with no stray record, drop or busy context left.
   B at -6 dB may give no record. */
static int counts_right(const outcome *out, int weak) {
  int common = out->records_of[0] == 1 && out->stray == 0 && out->drops == 0 && !out->busy_at_end && !out->error;
  if (weak) return common && out->records_of[1] <= 1 && out->detections == out->records;
  return common && out->records_of[1] == 1 && out->detections == 2 && out->records == 2;
}

/* Each burst's carrier lies in the other's band while the other is on, so the records' status and
   payload are reported and not checked */
static int passes(const outcome *out, int weak) { return counts_right(out, weak); }

static void describe(const char *seed, const layout *setup, const outcome *out) {
  static const char *names[] = {"OK", "LOST", "NO_UW", "OVERRUN"};
  static const char *bursts[] = {"A", "B"};
  double line_first = setup->a_first + LINE_SYMBOL * 76800.0 / setup->rate;

  printf("    %s: A %.1f Hz, B %.1f Hz, B from A's line %+.2f frames, %d detections, %d records", seed, setup->a_hz,
         setup->b_hz, (setup->b_first - line_first) / FRAME_STEP, out->detections, out->records);
  for (int r = 0; r < out->records && r < MAX_RECORDS; r++) {
    const record *found = &out->list[r];
    printf(", %s %s at %+.1f Hz", found->burst < 0 ? "stray" : bursts[found->burst], names[found->status & 3],
           found->offset_hz);
    if (found->bit_errors != 0) printf(" with %d bits wrong", found->bit_errors);
  }
  if (out->drops) printf(", %d drops", out->drops);
  if (out->busy_at_end) printf(", a context still busy");
  if (out->error) printf(", model error: %s", cbd_model_error_text());
  printf("\n");
}

/* CASES */

typedef struct tally {
  int runs, passed, counts_wrong, more, fewer, a_wrong, b_wrong, stray, ok_wrong, shown, shown_records;
  outcome shown_out[SHOWN_FAILURES];
  layout shown_setup[SHOWN_FAILURES];
  char shown_seed[SHOWN_FAILURES][80];
} tally;

static void count(tally *t, const char *seed, const layout *setup, int weak) {
  outcome out = run(seed, setup);

  t->runs++;
  t->counts_wrong += !counts_right(&out, weak);
  t->more += out.detections > 2;
  t->fewer += out.detections < 2;
  t->a_wrong += out.ok_right[0] != 1;
  t->b_wrong += weak ? out.ok_wrong[1] != 0 : out.ok_right[1] != 1;
  t->stray += out.stray;
  t->ok_wrong += out.ok_wrong[0] + out.ok_wrong[1] + out.stray_ok;
  if (passes(&out, weak)) {
    t->passed++;
  } else if (t->shown < SHOWN_FAILURES && (!counts_right(&out, weak) || t->shown_records < SHOWN_RECORD_FAILURES)) {
    t->shown_records += counts_right(&out, weak);
    t->shown_out[t->shown] = out;
    t->shown_setup[t->shown] = *setup;
    snprintf(t->shown_seed[t->shown++], sizeof t->shown_seed[0], "%s", seed);
  }
}

static void report(const tally *t, const char *name, int weak) {
  printf("  %s  %s: %d of %d runs pass, %d with wrong counts (%d with more than two detections, %d with fewer), "
         "A not OK and right in %d, B %s in %d, %d stray records, %d OK records with a wrong payload\n",
         t->passed == t->runs ? "PASS" : "FAIL", name, t->passed, t->runs, t->counts_wrong, t->more, t->fewer, t->a_wrong,
         weak ? "OK with a wrong payload" : "not OK and right", t->b_wrong, t->stray, t->ok_wrong);
  for (int f = 0; f < t->shown; f++) describe(t->shown_seed[f], &t->shown_setup[f], &t->shown_out[f]);
}

int main(void) {
  static const char *mode_names[] = {"BPSK", "QPSK", "OQPSK"};
  static const int rates[] = {4800, 2400};
  static const char *rate_names[] = {"4,800", "2,400"};
  static const double levels_db[] = {0.0, 6.0, 10.0, -6.0};
  layout fixed = {0, 4800, 1, -144.5, 2293.9, 1126.4, 2448.0, 0.0, 0.0, A_EBN0 + 10.0};
  int cases = 0, failed_cases = 0, failed_runs = 0, runs = 0;
  tally first = {0};
  char seed[80];

  /* one fixed layout on many noise seeds, B 5.7 frames before A's upper line */
  for (int s = 0; s < ISSUE_SEEDS; s++) {
    snprintf(seed, sizeof seed, s ? "top_busy_line_%d" : "top_busy_line", s);
    count(&first, seed, &fixed, 0);
  }
  report(&first, "BPSK 4,800 baud, A at -144.5 Hz and sample 1,126.4, B at 2,293.9 Hz and sample 2,448.0, +10 dB", 0);
  cases++;
  runs += first.runs;
  failed_cases += first.passed != first.runs;
  failed_runs += first.runs - first.passed;

  for (unsigned r = 0; r < sizeof rates / sizeof rates[0]; r++)
    for (int mode = 0; mode < 3; mode++)
      for (unsigned l = 0; l < sizeof levels_db / sizeof levels_db[0]; l++) {
        int sps = 76800 / rates[r], weak = levels_db[l] < 0.0;
        double half_rate = rates[r] / 2.0;
        double lowest = -LINE_REACH_HZ + half_rate, highest = LINE_REACH_HZ - 2.0 * half_rate - LINE_OFFSET_BINS * BIN_HZ;
        tally t = {0};
        char name[96];

        for (int upper = 0; upper < 2; upper++)
          for (int step = FIRST_STEP; step <= LAST_STEP; step += STEP_FRAMES)
            for (int s = 0; s < SEEDS; s++) {
              layout setup = {mode, rates[r], upper, 0, 0, 0, 0, 0, 0, A_EBN0 + levels_db[l]};
              double side = upper ? 1.0 : -1.0;

              snprintf(seed, sizeof seed, "busy_line_%s_%d_%s_%+.0f_%+d_%d", mode_names[mode], rates[r],
                       upper ? "upper" : "lower", levels_db[l], step, s);
              draw_seed(seed);

              /* A's line away from B and B's line away from A both stay within reach of the centre */
              setup.a_hz = side * uniform(lowest, highest);
              setup.b_hz = setup.a_hz + side * half_rate + uniform(-LINE_OFFSET_BINS, LINE_OFFSET_BINS) * BIN_HZ;
              setup.a_first = A_FIRST + uniform(0.0, A_SPREAD);
              setup.b_first = setup.a_first + LINE_SYMBOL * sps + step * FRAME_STEP;
              setup.a_phase = uniform(0.0, 360.0);
              setup.b_phase = uniform(0.0, 360.0);
              count(&t, seed, &setup, weak);
            }

        snprintf(name, sizeof name, "%s %s baud, B at %+.0f dB", mode_names[mode], rate_names[r], levels_db[l]);
        report(&t, name, weak);
        cases++;
        runs += t.runs;
        failed_cases += t.passed != t.runs;
        failed_runs += t.runs - t.passed;
      }

  printf("model busy line: %d of %d runs failed in %d of %d cases\n", failed_runs, runs, failed_cases, cases);
  return failed_runs != 0;
}
