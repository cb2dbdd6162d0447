#ifndef MODEL_DEMOD_H
#define MODEL_DEMOD_H

#include <stdint.h>

#include "tnd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* integer helpers, floor shifts without implementation-defined behaviour */
static inline int64_t tnd_m_asr(int64_t v, int s) { return v >= 0 ? v >> s : -((-(v + 1)) >> s) - 1; }

static inline int64_t tnd_m_wrap(int64_t v, int bits) {
  uint64_t mask = (bits >= 64) ? ~(uint64_t)0 : (((uint64_t)1 << bits) - 1);
  uint64_t u = (uint64_t)v & mask;
  uint64_t sign = (uint64_t)1 << (bits - 1);
  return (u & sign) ? (int64_t)(u | ~mask) : (int64_t)u;
}

static inline int64_t tnd_m_sat(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

static inline uint32_t tnd_m_phase(int64_t v) { return (uint32_t)((uint64_t)v & 0xffffffu); }

/* timing recovery */
int tnd_m_farrow(int a, int b, int c, int d, int mu);
int tnd_m_gardner(int yi, int yq, int prev_i, int prev_q, int mid_i, int mid_q);
int tnd_m_timing_bias(const int notch_state[2], const int notch_frac[2], const int64_t bias_table[256]);
int tnd_m_timing_gain(const int notch_state[2], const int64_t bias_table[256]);
int tnd_m_timing_delay(const int notch_state[2]);
int tnd_m_timing_window(int n_symbols);
void tnd_m_timing(const tnd_m_burst_t *burst, const int64_t bias_table[256], int8_t *sym_i, int8_t *sym_q,
                  int *timing_offset, int32_t *displacement);

/* carrier recovery output towards the demapper */
typedef struct {
  int i, q;
  int noise_shift, noise_mant;
} tnd_m_csym_t;

typedef struct {
  int esn0;
  int freq_offset;
  int noise_shift, noise_mant;
} tnd_m_carrier_result_t;

void tnd_m_sincos(int phase, int *cos_value, int *sin_value);
void tnd_m_cordic(int64_t x, int64_t y, int iterations, int width, int *angle, int64_t *magnitude);
void tnd_m_noise_estimate(int64_t se, int64_t sq, int length_log2, tnd_m_carrier_result_t *estimate);
int tnd_m_dd_error(int modulation, int ring_ratio, int oi, int oq);
int tnd_m_carrier(const tnd_m_burst_t *burst, const int8_t *sym_i, const int8_t *sym_q, tnd_m_csym_t *out,
                  tnd_m_carrier_result_t *result);

/* soft demapper */
int tnd_m_inner_radius(int ring_ratio);
int tnd_m_demap(int modulation, int ring_ratio, int i, int q, int noise_shift, int noise_mant, int8_t llr[4]);

#ifdef __cplusplus
}
#endif

#endif
