#ifndef CBD_MODEL_INT_H
#define CBD_MODEL_INT_H

#include "cbd_model.h"
#include "cbd_model_demod.h"

#define CBD_CONTEXTS 32
#define CBD_SEGMENTS 4
#define CBD_TONES 48
#define CBD_RING 8192
#define CBD_FRAME_STEP 128
#define CBD_FFT 256

/* REGISTER ADDRESSES */
enum {
  REG_ID = 0x000,
  REG_BUILD = 0x004,
  REG_CTRL = 0x008,
  REG_STATUS = 0x00C,
  REG_IRQ_STATUS = 0x010,
  REG_IRQ_MASK = 0x014,
  REG_BUSY = 0x018,
  REG_LIVE = 0x01C,
  REG_SCAN_CFG = 0x020,
  REG_SCAN_FREEZE = 0x024,
  REG_MERGE = 0x028,
  REG_GUARD = 0x02C,
  REG_UW = 0x030,
  REG_PILOT = 0x034,
  REG_SYNC_THR = 0x038,
  REG_UW_LIMIT = 0x03C,
  REG_CAR_ACQ_4800 = 0x040,
  REG_CAR_ACQ_2400 = 0x04C,
  REG_SEG_LOW = 0x080,
  REG_SEG_HIGH = 0x084,
  REG_SEG_CFG = 0x088,
  REG_SEG_COMMIT = 0x0C0,
  REG_CNT_CLEAR = 0x0FC,
  REG_COUNTERS = 0x100
};

/* COUNTERS, IN ADDRESS ORDER */
enum {
  CNT_PEAKS, CNT_DETECT, CNT_MERGE, CNT_OOB, CNT_DROP, CNT_REC_OK, CNT_REC_LOST, CNT_REC_NOUW,
  CNT_REC_OVR, CNT_SLIP, CNT_IGNORED, CNT_EXPIRED, CNT_TONE_FULL, CNT_SCAN_LATE, CNT_FRAMES,
  CNT_WORST_CATCHUP, CNT_NUM
};

enum { IRQ_DROP, IRQ_OVERRUN, IRQ_RECORD, IRQ_LATE };

/* Register words up to 0x0FC by address / 4, and the active segment table */
typedef struct cbd_regs {
  unsigned word[64];
  unsigned active[CBD_SEGMENTS][3];  /* low, high, cfg */
  int enable_qpsk, enable_esn0;
} cbd_regs;

#define CBD_WORD(regs, addr) ((regs)->word[(addr) >> 2])

/* TOP */
void cbd_count(int counter, unsigned long long amount);
void cbd_irq_event(int bit);
void cbd_start_context(int ctx, long long start, unsigned word, const cbd_burst_cfg *cfg);
void cbd_fail(const char *format, ...);
const cbd_regs *cbd_live_regs(void);

/* SCANNER */
void cbd_scan_clear(void);
void cbd_scan_restart(void);
int cbd_scan_run(const int *iq, unsigned scan_cfg, unsigned scan_freeze, long long frame);
int cbd_scan_next_learn(void);

/* ALLOCATOR */
void cbd_alloc_clear(void);
void cbd_alloc_marker(long long frame, const cbd_regs *snapshot);
unsigned cbd_alloc_busy(void);
int cbd_alloc_peak(long long frame, int tone, long long power);

#endif
