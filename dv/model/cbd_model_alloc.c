#include <stdlib.h>
#include <string.h>

#include "cbd_model_int.h"

#define MAX_AGE 2
#define MAX_AGE_TRACKED 6 /* bridges a carrier hidden for a few frames */
#define CONFIRM_4800 10
#define CONFIRM_2400 16
#define CONFIRM_NEAR_2400 14 /* 4,800-baud entry that can be a 2,400-baud preamble line */
#define CONFIRM_WINDOW 24
#define LINE_REACH 1024 /* 1,200 Hz, half the 2,400-baud symbol rate */
#define SCREEN_4800 2816 /* 3,300 Hz, 11/16 of the symbol rate */
#define SCREEN_2400 1408
#define SCREEN_SHIFT 2 /* a peak below a quarter of a screen's S is screened */
#define SCREEN_TAIL 6 /* frames after the burst's last symbol, from its first sighting */
#define BURST_HEAD 192 /* carrier, preamble and UW symbols */
#define LONGEST_PAYLOAD 2048
#define BACKLOG 7424

typedef struct tone_entry {
  int state, tone, rate, ctx, confirm_after, seen; /* seen: frames with a sighting */
  int screened;                                     /* has reached C sightings */
  long long first, last, start, power;
} tone_entry;

/* A screen lasts to the end frame of the burst of a confirmed tone */
typedef struct screen_slot {
  int used, tone, rate;
  long long power, end;
} screen_slot;

typedef struct token {
  long long frame, start;
  int ctx;
  unsigned word;
  cbd_burst_cfg cfg;
} token;

static struct {
  tone_entry table[CBD_TONES];
  screen_slot screens[CBD_TONES];
  unsigned busy;
  int ctx_of_release[CBD_CONTEXTS];
  long long stamp_of_release[CBD_CONTEXTS];
  int releases;
  cbd_regs settings; /* snapshot of the current frame */
  token *tokens;
  int tokens_used, tokens_size;
} alloc;

void cbd_alloc_clear(void) {
  free(alloc.tokens);
  memset(&alloc, 0, sizeof alloc);
}

unsigned cbd_alloc_busy(void) { return alloc.busy; }

static int lookup(int tone) {
  for (int s = 0; s < CBD_SEGMENTS; s++) {
    const unsigned *segment = alloc.settings.active[s];
    int low = (short)(segment[0] & 0xFFFF), high = (short)(segment[1] & 0xFFFF);
    if ((segment[2] & 1) && low <= tone && tone <= high) return s;
  }
  return -1;
}

/* An enabled 2,400-baud segment within half its symbol rate and the radius of the tone */
static int near_2400(int tone, int radius) {
  for (int s = 0; s < CBD_SEGMENTS; s++) {
    const unsigned *segment = alloc.settings.active[s];
    int low = (short)(segment[0] & 0xFFFF), high = (short)(segment[1] & 0xFFFF), reach = LINE_REACH + radius;
    if ((segment[2] & 1) && !((segment[2] >> 3) & 1) && low - reach <= tone && tone <= high + reach) return 1;
  }
  return 0;
}

static cbd_burst_cfg burst_settings(int segment) {
  const cbd_regs *regs = &alloc.settings;
  unsigned cfg = regs->active[segment][2], sync = CBD_WORD(regs, REG_SYNC_THR);
  cbd_burst_cfg burst;
  int rate = (cfg >> 3) & 1;
  int gains = (rate ? REG_CAR_ACQ_4800 : REG_CAR_ACQ_2400) >> 2;
  unsigned acq = regs->word[gains], trk = regs->word[gains + 1], tim = regs->word[gains + 2];

  burst.mode = (cfg >> 1) & 3;
  burst.rate = rate;
  burst.segment = segment;
  burst.payload_len = (cfg >> 16) & 0xFFF;
  burst.uw = CBD_WORD(regs, REG_UW);
  burst.pilot = CBD_WORD(regs, REG_PILOT) & 0xFFFF;
  burst.uw_thr = sync & 0xFF;
  burst.pilot_thr = (sync >> 8) & 0xFF;
  burst.loss_thr = (sync >> 16) & 0xFF;
  burst.uw_limit = CBD_WORD(regs, REG_UW_LIMIT) & 0xFFF;
  burst.car_acq_kp = acq & 0xFFFF;
  burst.car_acq_ki = acq >> 16;
  burst.car_trk_kp = trk & 0xFFFF;
  burst.car_trk_ki = trk >> 16;
  burst.tim_kp = tim & 0xFFFF;
  burst.tim_ki = tim >> 16;
  burst.enable_qpsk = regs->enable_qpsk;
  burst.enable_esn0 = regs->enable_esn0;
  return burst;
}

static void issue(long long frame, int ctx, long long start, int tone, int segment) {
  token *t;
  if (alloc.tokens_used == alloc.tokens_size) {
    alloc.tokens_size = alloc.tokens_size ? 2 * alloc.tokens_size : 64;
    alloc.tokens = realloc(alloc.tokens, alloc.tokens_size * sizeof *alloc.tokens);
    if (!alloc.tokens) abort();
  }
  t = &alloc.tokens[alloc.tokens_used++];
  t->frame = frame;
  t->ctx = ctx;
  t->start = start;
  t->word = (unsigned)tone << 16;
  t->cfg = burst_settings(segment);
  cbd_start_context(ctx, start, t->word, &t->cfg);
}

void cbd_alloc_marker(long long frame, const cbd_regs *snapshot) {
  long long limit = CBD_FRAME_STEP * frame + 2 * CBD_FRAME_STEP;
  int kept = 0;

  /* releases by the release rule */
  for (int r = 0; r < alloc.releases; r++) {
    if (alloc.stamp_of_release[r] < limit) {
      int ctx = alloc.ctx_of_release[r];
      alloc.busy &= ~(1u << ctx);
      for (int e = 0; e < CBD_TONES; e++)
        if (alloc.table[e].state == CBD_TONE_TRACKED && alloc.table[e].ctx == ctx) alloc.table[e].state = CBD_TONE_DROPPED;
    } else {
      alloc.ctx_of_release[kept] = alloc.ctx_of_release[r];
      alloc.stamp_of_release[kept++] = alloc.stamp_of_release[r];
    }
  }
  alloc.releases = kept;

  /* ageing */
  for (int e = 0; e < CBD_TONES; e++) {
    tone_entry *entry = &alloc.table[e];
    if (entry->state == CBD_TONE_FREE || frame - entry->last <= (entry->state == CBD_TONE_TRACKED ? MAX_AGE_TRACKED : MAX_AGE))
      continue;
    if (entry->state == CBD_TONE_PENDING) cbd_count(CNT_EXPIRED, 1);
    entry->state = CBD_TONE_FREE;
  }

  for (int k = 0; k < CBD_TONES; k++)
    if (alloc.screens[k].used && frame > alloc.screens[k].end) alloc.screens[k].used = 0;

  alloc.settings = *snapshot;
}

/* The screen lasts to the end of the burst that the confirmation's segment describes, or of the
   longest burst at the first sighting's rate when the tone has left every segment. It takes the
   lowest free slot, and with none free there is no screen. */
static void load_screen(tone_entry *entry, int segment) {
  long long payload = LONGEST_PAYLOAD, symbols;
  int rate = entry->rate, k = 0;

  entry->screened = 1;
  while (k < CBD_TONES && alloc.screens[k].used) k++;
  if (k == CBD_TONES) return;
  if (segment >= 0) {
    unsigned cfg = alloc.settings.active[segment][2];
    payload = (cfg >> 16) & 0xFFF;
    rate = (cfg >> 3) & 1;
  }
  symbols = BURST_HEAD + payload + 16 * ((payload - 1) >> 8);
  alloc.screens[k].used = 1;
  alloc.screens[k].tone = entry->tone;
  alloc.screens[k].power = entry->power;
  alloc.screens[k].rate = rate;
  alloc.screens[k].end = entry->first + (rate ? (symbols + 7) >> 3 : (symbols + 3) >> 2) + SCREEN_TAIL;
}

static int confirm(tone_entry *entry, long long frame) {
  int segment = lookup(entry->tone), ctx = 0;
  long long start = entry->start, earliest = CBD_FRAME_STEP * frame - BACKLOG;

  load_screen(entry, segment);

  if (!(CBD_WORD(&alloc.settings, REG_CTRL) & 2) || segment < 0) {
    entry->state = CBD_TONE_IGNORED;
    cbd_count(CNT_IGNORED, 1);
    return CBD_ALLOC_IGNORED;
  }

  cbd_count(CNT_DETECT, 1);
  while (ctx < CBD_CONTEXTS && ((alloc.busy >> ctx) & 1)) ctx++;
  if (ctx == CBD_CONTEXTS) {
    entry->state = CBD_TONE_DROPPED;
    cbd_count(CNT_DROP, 1);
    cbd_irq_event(IRQ_DROP);
    return CBD_ALLOC_DROPPED;
  }

  entry->state = CBD_TONE_TRACKED;
  entry->ctx = ctx;
  alloc.busy |= 1u << ctx;
  if (start < earliest) start = earliest;
  if (start < 0) start = 0;
  issue(frame, ctx, start, entry->tone, segment);
  return CBD_ALLOC_ALLOCATED;
}

static int takes_merge(const tone_entry *entry, int tone, long long radius) {
  return entry->state != CBD_TONE_FREE && llabs((long long)tone - entry->tone) <= radius;
}

/* A confirmed burst's own preamble lines and data spectrum lie within 11/16 of its symbol rate and
   well below its S */
static int screened(int tone, long long power) {
  for (int k = 0; k < CBD_TONES; k++) {
    const screen_slot *screen = &alloc.screens[k];
    int reach = screen->rate ? SCREEN_4800 : SCREEN_2400;
    if (screen->used && llabs((long long)tone - screen->tone) <= reach && (power << SCREEN_SHIFT) < screen->power)
      return 1;
  }
  return 0;
}

static int peak(long long frame, int tone, long long power) {
  int segment, free_entry = -1;
  long long radius = CBD_WORD(&alloc.settings, REG_MERGE) & 0x3FF;

  cbd_count(CNT_PEAKS, 1);

  segment = lookup(tone);
  if (segment < 0) {
    cbd_count(CNT_OOB, 1);
    return CBD_ALLOC_OUT_OF_BAND;
  }

  /* A screened peak keeps the entry the merge would pick from ageing and does nothing else, so a
     carrier that dips under the screen while it beats with another burst's line keeps its entry */
  if (screened(tone, power)) {
    for (int e = 0; e < CBD_TONES; e++) {
      tone_entry *entry = &alloc.table[e];
      if (takes_merge(entry, tone, radius)) {
        entry->last = frame;
        break;
      }
    }
    return CBD_ALLOC_SCREENED;
  }

  /* merge */
  for (int e = 0; e < CBD_TONES; e++) {
    tone_entry *entry = &alloc.table[e];
    if (entry->state == CBD_TONE_FREE) {
      if (free_entry < 0) free_entry = e;
      continue;
    }
    if (!takes_merge(entry, tone, radius)) continue;
    cbd_count(CNT_MERGE, 1);
    /* an IGNORED first sighting is counted as a pending one, for its screen only */
    int unscreened_ignored = entry->state == CBD_TONE_IGNORED && !entry->screened;
    if (entry->state != CBD_TONE_PENDING && !unscreened_ignored) {
      entry->last = frame;
      return CBD_ALLOC_MERGED;
    }
    if (power > entry->power) {
      entry->tone = tone;
      entry->power = power;
    }
    /* one sighting a frame, however many peaks merge */
    if (entry->last != frame && entry->seen < 31) entry->seen++;
    entry->last = frame;
    if (entry->seen >= entry->confirm_after && frame - entry->first < CONFIRM_WINDOW) {
      if (unscreened_ignored) {
        load_screen(entry, lookup(entry->tone));
        return CBD_ALLOC_MERGED;
      }
      return confirm(entry, frame);
    }
    return CBD_ALLOC_MERGED;
  }

  /* new tone */
  if (free_entry < 0) {
    cbd_count(CNT_TONE_FULL, 1);
    return CBD_ALLOC_TONE_FULL;
  }
  tone_entry *entry = &alloc.table[free_entry];
  memset(entry, 0, sizeof *entry);
  entry->tone = tone;
  entry->power = power;
  entry->first = frame;
  entry->last = frame;
  entry->seen = 1;
  entry->start = CBD_FRAME_STEP * (frame - 3) - (CBD_WORD(&alloc.settings, REG_GUARD) & 0x1FFF);
  entry->rate = (alloc.settings.active[segment][2] >> 3) & 1;
  entry->confirm_after = !entry->rate ? CONFIRM_2400 : near_2400(tone, (int)radius) ? CONFIRM_NEAR_2400 : CONFIRM_4800;
  entry->ctx = -1;
  if (CBD_WORD(&alloc.settings, REG_CTRL) & 2) {
    entry->state = CBD_TONE_PENDING;
    return CBD_ALLOC_NEW;
  }
  entry->state = CBD_TONE_IGNORED;
  cbd_count(CNT_IGNORED, 1);
  return CBD_ALLOC_NEW_IGNORED;
}

int cbd_alloc_peak(long long frame, int tone, long long power) { return peak(frame, tone, power); }

/* DPI */

void cbd_model_alloc_marker(long long frame) { cbd_alloc_marker(frame, cbd_live_regs()); }

int cbd_model_alloc_peak(long long frame, int tone, long long power) {
  return peak(frame, (short)(tone & 0xFFFF), power);
}

void cbd_model_alloc_release(int ctx, long long stamp) {
  if (ctx < 0 || ctx >= CBD_CONTEXTS || alloc.releases == CBD_CONTEXTS) {
    cbd_fail("allocator: release of context %d cannot be queued", ctx);
    return;
  }
  alloc.ctx_of_release[alloc.releases] = ctx;
  alloc.stamp_of_release[alloc.releases++] = stamp;
}

long long cbd_model_alloc_entry(int e, int field) {
  if (e < 0 || e >= CBD_TONES) return 0;
  const tone_entry *entry = &alloc.table[e];
  switch (field) {
    case CBD_ENTRY_STATE: return entry->state;
    case CBD_ENTRY_TONE: return entry->tone;
    case CBD_ENTRY_FIRST: return entry->first;
    case CBD_ENTRY_LAST: return entry->last;
    case CBD_ENTRY_START: return entry->start;
    case CBD_ENTRY_RATE: return entry->rate;
    case CBD_ENTRY_CTX: return entry->ctx;
    default: return 0;
  }
}

int cbd_model_token_count(void) { return alloc.tokens_used; }

long long cbd_model_token(int n, int field) {
  if (n < 0 || n >= alloc.tokens_used) return 0;
  const token *t = &alloc.tokens[n];
  const cbd_burst_cfg *c = &t->cfg;
  switch (field) {
    case CBD_TOKEN_FRAME: return t->frame;
    case CBD_TOKEN_CTX: return t->ctx;
    case CBD_TOKEN_START: return t->start;
    case CBD_TOKEN_FREQ: return t->word;
    case CBD_TOKEN_MODE: return c->mode;
    case CBD_TOKEN_RATE: return c->rate;
    case CBD_TOKEN_SEGMENT: return c->segment;
    case CBD_TOKEN_PAYLOAD: return c->payload_len;
    case CBD_TOKEN_UW: return c->uw;
    case CBD_TOKEN_PILOT: return c->pilot;
    case CBD_TOKEN_UW_THR: return c->uw_thr;
    case CBD_TOKEN_PILOT_THR: return c->pilot_thr;
    case CBD_TOKEN_LOSS_THR: return c->loss_thr;
    case CBD_TOKEN_UW_LIMIT: return c->uw_limit;
    case CBD_TOKEN_CAR_ACQ_KP: return c->car_acq_kp;
    case CBD_TOKEN_CAR_ACQ_KI: return c->car_acq_ki;
    case CBD_TOKEN_CAR_TRK_KP: return c->car_trk_kp;
    case CBD_TOKEN_CAR_TRK_KI: return c->car_trk_ki;
    case CBD_TOKEN_TIM_KP: return c->tim_kp;
    case CBD_TOKEN_TIM_KI: return c->tim_ki;
    default: return 0;
  }
}

void cbd_model_token_pop(void) {
  if (alloc.tokens_used == 0) return;
  memmove(alloc.tokens, alloc.tokens + 1, (alloc.tokens_used - 1) * sizeof *alloc.tokens);
  alloc.tokens_used--;
}
