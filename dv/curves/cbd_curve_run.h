#ifndef CBD_CURVE_RUN_H
#define CBD_CURVE_RUN_H

#include <math.h>
#include <stdint.h>

#include "cbd_channel.h"
#include "cbd_model.h"

enum { STATUS_OK, STATUS_LOST, STATUS_NO_UW, STATUS_OVERRUN };

/* RANDOM STREAM */

/* Splitmix64 seeded from the FNV-1a hash of a run's name */
static uint64_t draw_state;

static inline void draw_seed(const char *name) { draw_state = (uint64_t)cbd_chan_hash(name); }

static inline uint64_t next64(void) {
  uint64_t z = draw_state += 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static inline unsigned range(unsigned high) { return (unsigned)((next64() >> 32) % ((uint64_t)high + 1)); }

static inline double uniform(double low, double high) {
  return low + (high - low) * (double)(next64() >> 11) / 9007199254740992.0;
}

/* MODEL ACCESS */

static inline int tone_of_hz(double hz) { return (int)floor(hz * 256.0 / 300.0 + 0.5); }

static inline int read_reg(int addr) {
  int error;
  return cbd_model_apb_read(addr, &error);
}

#endif
