#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cbd_model_int.h"

#define HEADER_WORDS 8
#define MAX_RECORD (HEADER_WORDS + 2 * 2048 / 8)
#define JOB 64
#define ID_VALUE 0xCBD00100u

enum { RO, RW, WO, W1C };

typedef struct reg_info {
  int addr, access;
  unsigned mask, reset;
} reg_info;

static const reg_info reg_map[] = {
    {REG_ID, RO, 0, ID_VALUE},
    {REG_BUILD, RO, 0, 0},
    {REG_CTRL, RW, 0x3, 0},
    {REG_STATUS, RO, 0, 0x1},
    {REG_IRQ_STATUS, W1C, 0xF, 0},
    {REG_IRQ_MASK, RW, 0xF, 0},
    {REG_BUSY, RO, 0, 0},
    {REG_LIVE, RO, 0, 0},
    {REG_SCAN_CFG, RW, 0xFF0FFFFF, 0x10043050},
    {REG_SCAN_FREEZE, RW, 0xFF, 48},
    {REG_MERGE, RW, 0x3FF, 384},
    {REG_GUARD, RW, 0x1FFF, 256},
    {REG_UW, RW, 0xFFFFFFFF, 0x1ACFFC1D},
    {REG_PILOT, RW, 0xFFFF, 0x396C},
    {REG_SYNC_THR, RW, 0xFFFFFF, 0x00183050},
    {REG_UW_LIMIT, RW, 0xFFF, 288},
    {0x040, RW, 0xFFFFFFFF, 0x02010322},
    {0x044, RW, 0xFFFFFFFF, 0x003B0112},
    {0x048, RW, 0xFFFFFFFF, 0x03DA0302},
    {0x04C, RW, 0xFFFFFFFF, 0x02010322},
    {0x050, RW, 0xFFFFFFFF, 0x00E7021E},
    {0x054, RW, 0xFFFFFFFF, 0x03DA0302},
    {REG_SEG_COMMIT, WO, 0, 0},
    {REG_CNT_CLEAR, WO, 0, 0},
};

/* Header words 0 to 6 of the OVERRUN record that an abort after a given number of jobs would send */
typedef struct overrun_point {
  unsigned words[7];
} overrun_point;

typedef struct context {
  cbd_demod *demod;
  int running, released, mode, status, slips;
  long long start, jobs;
  overrun_point *points;  /* one for every job count from 0 up to the finish */
  int points_used, points_size;
} context;

typedef struct record {
  int len;
  unsigned words[MAX_RECORD];
} record;

static struct {
  cbd_regs regs, snapshot;
  unsigned counters[CNT_NUM];
  int ring[CBD_RING][2];
  long long count;
  long long pending;   /* ticked frame waiting for processing, or -1 */
  long long snapped;   /* newest frame whose settings are fixed, or -1 */
  long long done;      /* newest frame handled, or -1 */
  int scan_on;         /* scanner ran in the frame before */
  context ctx[CBD_CONTEXTS];
  record *records;
  int records_used, records_size;
  int errors;
  char error[256];
} m;

/* ERRORS AND EVENTS */

void cbd_fail(const char *format, ...) {
  va_list args;
  if (m.errors++ == 0) {
    va_start(args, format);
    vsnprintf(m.error, sizeof m.error, format, args);
    va_end(args);
  }
}

void cbd_count(int counter, unsigned long long amount) {
  unsigned long long value = m.counters[counter] + amount;
  m.counters[counter] = value > 0xFFFFFFFFull ? 0xFFFFFFFFu : (unsigned)value;
}

void cbd_irq_event(int bit) { CBD_WORD(&m.regs, REG_IRQ_STATUS) |= 1u << bit; }

const cbd_regs *cbd_live_regs(void) { return &m.regs; }

/* REGISTER MAP */

static const reg_info *find(int addr, reg_info *segment) {
  for (size_t r = 0; r < sizeof reg_map / sizeof reg_map[0]; r++)
    if (reg_map[r].addr == addr) return &reg_map[r];
  if (addr >= REG_SEG_LOW && addr < REG_SEG_COMMIT && (addr & 0xF) != 0xC) {
    segment->addr = addr;
    segment->access = RW;
    segment->mask = (addr & 0xF) == 0x8 ? 0x0FFF000F : 0xFFFF;
    segment->reset = (addr & 0xF) == 0x8 ? 0x08000000 : 0;
    return segment;
  }
  if (addr >= REG_COUNTERS && addr < REG_COUNTERS + 4 * CNT_NUM) {
    segment->addr = addr;
    segment->access = RO;
    return segment;
  }
  return NULL;
}

static int pilot_balanced(unsigned pilot) {
  int ones = 0, run = 1, alternating = 1;
  for (int b = 0; b < 16; b++) ones += (pilot >> b) & 1;
  for (int b = 1; b < 16; b++) {
    int same = ((pilot >> b) & 1) == ((pilot >> (b - 1)) & 1);
    run = same ? run + 1 : 1;
    alternating = same ? 1 : alternating + 1;
    if (run > 3 || alternating > 4) return 0;
  }
  return ones == 8;
}

static int value_legal(int addr, unsigned data) {
  if (addr == REG_PILOT) return pilot_balanced(data & 0xFFFF);
  if (addr >= REG_SEG_LOW && addr < REG_SEG_COMMIT) {
    unsigned payload = (data >> 16) & 0xFFF;
    if ((addr & 0xF) == 0x8) return payload != 0 && payload <= 2048 && ((data >> 1) & 3) != 3;
    return (data >> 16) == ((data & 0x8000) ? 0xFFFFu : 0);
  }
  return 1;
}

static unsigned status_word(void) {
  unsigned busy = cbd_alloc_busy(), finished = 0;
  unsigned scan_cfg = CBD_WORD(&m.regs, REG_SCAN_CFG);
  int learn_frames = (int)(scan_cfg >> 24) > 4 ? (int)(scan_cfg >> 24) : 4;
  int learning = (CBD_WORD(&m.regs, REG_CTRL) & 1) && (!m.scan_on || cbd_scan_next_learn() < learn_frames);
  for (int c = 0; c < CBD_CONTEXTS; c++)
    if (((busy >> c) & 1) && !m.ctx[c].running) finished |= 1u << c;
  return (busy == 0) | (finished != 0) << 1 | learning << 2;
}

static unsigned live_word(void) {
  unsigned live = 0;
  for (int c = 0; c < CBD_CONTEXTS; c++) live |= (unsigned)m.ctx[c].running << c;
  return live;
}

/* FRAMES */

static void take_snapshot(long long frame) {
  if (m.snapped >= frame) return;
  m.snapshot = m.regs;
  m.snapped = frame;
}

static void process_frame(void) {
  long long frame = m.pending, first = CBD_FRAME_STEP * frame;
  int iq[2 * CBD_FFT], peaks;

  m.pending = -1;
  m.done = frame;
  take_snapshot(frame);
  if (!(CBD_WORD(&m.snapshot, REG_CTRL) & 1)) {
    m.scan_on = 0;
    return;
  }
  if (!m.scan_on) cbd_scan_restart();
  m.scan_on = 1;

  for (int n = 0; n < CBD_FFT; n++) {
    iq[2 * n] = m.ring[(first + n) % CBD_RING][0];
    iq[2 * n + 1] = m.ring[(first + n) % CBD_RING][1];
  }
  peaks = cbd_scan_run(iq, CBD_WORD(&m.snapshot, REG_SCAN_CFG), CBD_WORD(&m.snapshot, REG_SCAN_FREEZE), frame);
  cbd_count(CNT_FRAMES, 1);

  cbd_alloc_marker(frame, &m.snapshot);
  for (int p = 0; p < peaks; p++) cbd_alloc_peak(frame, (int)cbd_model_scan_peak(p, CBD_PEAK_TONE), cbd_model_scan_peak(p, CBD_PEAK_POWER));
}

/* CONTEXTS AND RECORDS */

static void add_overrun_point(context *c) {
  unsigned words[8];
  if (c->points_used == c->points_size) {
    c->points_size = c->points_size ? 2 * c->points_size : 256;
    c->points = realloc(c->points, c->points_size * sizeof *c->points);
    if (!c->points) abort();
  }
  cbd_demod_header(c->demod, words);
  memcpy(c->points[c->points_used++].words, words, sizeof c->points[0].words);
}

void cbd_start_context(int ctx, long long start, unsigned word, const cbd_burst_cfg *cfg) {
  context *c = &m.ctx[ctx];
  c->running = 1;
  c->released = 0;
  c->mode = cfg->mode;
  c->start = start;
  c->jobs = 0;
  c->slips = 0;
  c->points_used = 0;
  cbd_demod_init(c->demod, ctx, start, word, cfg);
  add_overrun_point(c);
}

static void finish(int ctx) {
  context *c = &m.ctx[ctx];
  int status = cbd_demod_status(c->demod), symbols = cbd_demod_symbols(c->demod);
  int per_symbol = c->mode ? 2 : 1, values;
  record *r;

  if (symbols < 0 || symbols > 2048) {
    cbd_fail("context %d: %d symbols", ctx, symbols);
    symbols = 0;
  }
  values = symbols * per_symbol;

  if (m.records_used == m.records_size) {
    m.records_size = m.records_size ? 2 * m.records_size : 16;
    m.records = realloc(m.records, m.records_size * sizeof *m.records);
    if (!m.records) abort();
  }
  r = &m.records[m.records_used++];
  memset(r, 0, sizeof *r);
  cbd_demod_header(c->demod, r->words);
  r->words[7] = 0;

  /* soft values, first in the low nibble */
  for (int v = 0; v < values; v++) {
    int byte = cbd_demod_soft(c->demod, v / per_symbol);
    unsigned nibble = (unsigned)(per_symbol == 2 && (v & 1) ? byte >> 4 : byte) & 0xF;
    r->words[HEADER_WORDS + v / 8] |= nibble << (4 * (v % 8));
  }
  r->len = HEADER_WORDS + (values + 7) / 8;

  if (status < 0 || status > 3 || r->words[0] >> 24 != 0xCB ||
      (int)((r->words[0] >> 20) & 0xF) != status || (int)((r->words[0] >> 18) & 3) != c->mode ||
      (int)((r->words[0] >> 8) & 0x1F) != ctx || (r->words[0] & 0xFF) != HEADER_WORDS ||
      (int)(r->words[1] & 0x1FFF) != symbols)
    cbd_fail("context %d: header words 0x%08x 0x%08x disagree with status %d and %d symbols", ctx,
             r->words[0], r->words[1], status, symbols);

  c->running = 0;
  c->status = status;
  c->slips = cbd_demod_slips(c->demod);
}

static void run_jobs(void) {
  int iq[2 * JOB];
  for (int ctx = 0; ctx < CBD_CONTEXTS; ctx++) {
    context *c = &m.ctx[ctx];
    while (c->running && m.count >= c->start + JOB * (c->jobs + 1)) {
      long long first = c->start + JOB * c->jobs;
      if (first < m.count - CBD_RING) {
        cbd_fail("context %d: job at sample %lld is no longer in the ring", ctx, first);
        c->running = 0;
        break;
      }
      for (int n = 0; n < JOB; n++) {
        iq[2 * n] = m.ring[(first + n) % CBD_RING][0];
        iq[2 * n + 1] = m.ring[(first + n) % CBD_RING][1];
      }
      c->jobs++;
      if (cbd_demod_job(c->demod, iq)) finish(ctx);
      else add_overrun_point(c);
    }
  }
}

/* BLOCK */

void cbd_model_reset(int enable_qpsk, int enable_esn0) {
  cbd_demod *demods[CBD_CONTEXTS];

  for (int c = 0; c < CBD_CONTEXTS; c++) {
    demods[c] = m.ctx[c].demod ? m.ctx[c].demod : cbd_demod_new();
    free(m.ctx[c].points);
  }
  free(m.records);
  memset(&m, 0, sizeof m);
  for (int c = 0; c < CBD_CONTEXTS; c++) m.ctx[c].demod = demods[c];

  m.pending = m.snapped = m.done = -1;
  m.regs.enable_qpsk = enable_qpsk != 0;
  m.regs.enable_esn0 = enable_esn0 != 0;
  for (size_t r = 0; r < sizeof reg_map / sizeof reg_map[0]; r++)
    if (reg_map[r].access != WO) m.regs.word[reg_map[r].addr >> 2] = reg_map[r].reset;
  CBD_WORD(&m.regs, REG_BUILD) = (unsigned)m.regs.enable_qpsk | (unsigned)m.regs.enable_esn0 << 1 |
                                 CBD_CONTEXTS << 8 | (CBD_RING / 256) << 16;
  for (int s = 0; s < CBD_SEGMENTS; s++) {
    m.regs.word[(REG_SEG_CFG >> 2) + 4 * s] = 0x08000000;
    m.regs.active[s][2] = 0x08000000;
  }

  cbd_scan_clear();
  cbd_alloc_clear();
}

int cbd_model_apb_write(int addr, int data, long long stamp, int in_tick_cycle) {
  return cbd_model_apb_write_strb(addr, data, 0xF, stamp, in_tick_cycle);
}

int cbd_model_apb_write_strb(int addr, int data, int strb, long long stamp, int in_tick_cycle) {
  reg_info segment;
  unsigned value = (unsigned)data;
  int a = addr & 0xFFC;
  const reg_info *reg = find(a, &segment);
  long long blind = -1;

  /* Frames up to blind tick before the write: sample 128 f + 255 before it or in its cycle */
  if (stamp >= 2 * CBD_FRAME_STEP - 1) {
    blind = (stamp - 2 * CBD_FRAME_STEP + 1) / CBD_FRAME_STEP;
    if ((stamp - 2 * CBD_FRAME_STEP + 1) % CBD_FRAME_STEP == 0 && !in_tick_cycle) blind--;
  }
  if (blind < m.snapped)
    cbd_fail("write to 0x%03x stamped %lld arrived after the settings of frame %lld were taken", a, stamp, m.snapped);
  else
    take_snapshot(blind);

  if (!reg || reg->access == RO || (strb & 0xF) != 0xF || !value_legal(a, value)) return 1;

  switch (reg->access) {
    case W1C:
      CBD_WORD(&m.regs, a) &= ~value;
      break;
    case WO:
      if (!(value & 1)) break;
      if (a == REG_CNT_CLEAR) {
        memset(m.counters, 0, sizeof m.counters);
        break;
      }
      for (int s = 0; s < CBD_SEGMENTS; s++)
        for (int w = 0; w < 3; w++) m.regs.active[s][w] = m.regs.word[(REG_SEG_LOW >> 2) + 4 * s + w];
      break;
    default:
      value &= reg->mask;
      if (a >= REG_SEG_LOW && a < REG_SEG_COMMIT && (a & 0xF) == 0x8 && !m.regs.enable_qpsk) value &= ~6u;
      CBD_WORD(&m.regs, a) = value;
  }
  return 0;
}

int cbd_model_apb_read(int addr, int *pslverr) {
  reg_info segment;
  int a = addr & 0xFFC;
  const reg_info *reg = find(a, &segment);
  unsigned value;

  *pslverr = !reg || reg->access == WO;
  if (*pslverr) return 0;
  if (a >= REG_COUNTERS) return (int)m.counters[(a - REG_COUNTERS) >> 2];
  switch (a) {
    case REG_STATUS: value = status_word(); break;
    case REG_BUSY: value = cbd_alloc_busy(); break;
    case REG_LIVE: value = live_word(); break;
    default: value = CBD_WORD(&m.regs, a);
  }
  /* segment edges read back sign-extended, so a value read can be written back */
  if (a >= REG_SEG_LOW && a < REG_SEG_COMMIT && (a & 0xF) < 0x8 && (value & 0x8000)) value |= 0xFFFF0000u;
  return (int)value;
}

int cbd_model_read_mask(int addr) {
  int a = addr & 0xFFC;
  if (a == REG_STATUS) return 0x4;
  if (a == REG_LIVE || a == REG_COUNTERS + 4 * CNT_WORST_CATCHUP) return 0;
  return -1;
}

void cbd_model_sample(int i, int q) {
  long long n = m.count;

  if (m.pending >= 0 && n == CBD_FRAME_STEP * m.pending + 2 * CBD_FRAME_STEP) process_frame();

  /* 12-bit fields, upper bits ignored */
  m.ring[n % CBD_RING][0] = ((i & 0xFFF) ^ 0x800) - 0x800;
  m.ring[n % CBD_RING][1] = ((q & 0xFFF) ^ 0x800) - 0x800;
  m.count = n + 1;
  if (m.count >= 2 * CBD_FRAME_STEP && m.count % CBD_FRAME_STEP == 0) m.pending = m.count / CBD_FRAME_STEP - 2;

  run_jobs();
}

long long cbd_model_sample_count(void) { return m.count; }

void cbd_model_flush(void) {
  if (m.pending >= 0) process_frame();
  run_jobs();
}

void cbd_model_release(int ctx, long long stamp) {
  context *c;
  if (ctx < 0 || ctx >= CBD_CONTEXTS) {
    cbd_fail("release of context %d", ctx);
    return;
  }
  c = &m.ctx[ctx];
  if (m.done >= 0 && stamp < CBD_FRAME_STEP * m.done + 2 * CBD_FRAME_STEP)
    cbd_fail("release of context %d stamped %lld arrived after frame %lld", ctx, stamp, m.done);
  if (!((cbd_alloc_busy() >> ctx) & 1) || c->running || c->released) {
    cbd_fail("release of context %d without a finished record", ctx);
    return;
  }
  /* records count when their last word is accepted */
  c->released = 1;
  cbd_count(CNT_REC_OK + (c->status & 3), 1);
  cbd_count(CNT_SLIP, (unsigned long long)c->slips);
  cbd_irq_event(IRQ_RECORD);
  if (c->status == 3) cbd_irq_event(IRQ_OVERRUN);
  cbd_model_alloc_release(ctx, stamp);
}

int cbd_model_busy(void) { return (int)cbd_alloc_busy(); }

/* OVERRUNS */

static context *overrun_context(int ctx, int point) {
  if (ctx < 0 || ctx >= CBD_CONTEXTS || !((cbd_alloc_busy() >> ctx) & 1) || m.ctx[ctx].released) {
    cbd_fail("overrun of context %d, which holds no burst", ctx);
    return NULL;
  }
  if (point < 0 || point >= m.ctx[ctx].points_used) return NULL;
  return &m.ctx[ctx];
}

int cbd_model_overrun_points(int ctx) {
  context *c = overrun_context(ctx, 0);
  return c ? c->points_used : 0;
}

int cbd_model_overrun_len(int ctx, int point) {
  context *c = overrun_context(ctx, point);
  int symbols;
  if (!c) return 0;
  symbols = (int)(c->points[point].words[1] & 0x1FFF);
  return HEADER_WORDS + (symbols * (c->mode ? 2 : 1) + 7) / 8;
}

int cbd_model_overrun_word(int ctx, int point, int w) {
  context *c = overrun_context(ctx, point);
  int per_symbol, symbols;
  unsigned word = 0;
  if (!c || w < 0) return 0;
  if (w < 7) return (int)c->points[point].words[w];
  if (w == 7) return 0;

  /* soft values are those of the burst so far, which later jobs only extend */
  per_symbol = c->mode ? 2 : 1;
  symbols = (int)(c->points[point].words[1] & 0x1FFF);
  for (int v = 8 * (w - HEADER_WORDS); v < 8 * (w - HEADER_WORDS + 1) && v < symbols * per_symbol; v++) {
    int byte = cbd_demod_soft(c->demod, v / per_symbol);
    unsigned nibble = (unsigned)(per_symbol == 2 && (v & 1) ? byte >> 4 : byte) & 0xF;
    word |= nibble << (4 * (v % 8));
  }
  return (int)word;
}

long long cbd_model_context_start(int ctx) {
  context *c = overrun_context(ctx, 0);
  return c ? c->start : -1;
}

void cbd_model_overrun(int ctx) {
  context *c = overrun_context(ctx, 0);
  if (!c) return;
  c->running = 0;
  c->status = 3;
  c->slips = 0;
}

int cbd_model_irq(void) { return (CBD_WORD(&m.regs, REG_IRQ_STATUS) & CBD_WORD(&m.regs, REG_IRQ_MASK)) != 0; }

int cbd_model_errors(void) { return m.errors; }

const char *cbd_model_error_text(void) { return m.error; }

/* RECORDS */

int cbd_model_record_count(void) { return m.records_used; }

int cbd_model_record_len(int n) { return n >= 0 && n < m.records_used ? m.records[n].len : 0; }

int cbd_model_record_word(int n, int w) {
  if (n < 0 || n >= m.records_used || w < 0 || w >= m.records[n].len) return 0;
  return (int)m.records[n].words[w];
}

void cbd_model_record_remove(int n) {
  if (n < 0 || n >= m.records_used) return;
  memmove(&m.records[n], &m.records[n + 1], (m.records_used - n - 1) * sizeof *m.records);
  m.records_used--;
}

void cbd_model_record_pop(void) { cbd_model_record_remove(0); }
