#include "model_demod.h"
#include "tr_delay_table.h"

#define LOOP_DELAY 3

typedef struct {
  const tnd_m_burst_t *burst;
  int n_e;
} capture_t;

typedef struct {
  int kp_shift, ki_shift, gain;
  int64_t integrator;
} loop_t;

static int sample_i(const capture_t *cap, int64_t s) {
  if (s < 0 || s >= cap->n_e || s >= cap->burst->n_entries) return 0;
  return cap->burst->ent_i[s];
}

static int sample_q(const capture_t *cap, int64_t s) {
  if (s < 0 || s >= cap->n_e || s >= cap->burst->n_entries) return 0;
  return cap->burst->ent_q[s];
}

int tnd_m_farrow(int a, int b, int c, int d, int mu) {
  int64_t b3 = -a + 3 * b - 3 * c + d;
  int64_t b2 = 2 * a - 5 * b + 4 * c - d;
  int64_t b1 = c - a;
  int64_t b0 = 2 * b;

  int64_t h2 = 16 * b2 + tnd_m_asr(b3 * mu, 8);
  int64_t h1 = 16 * b1 + tnd_m_asr(h2 * mu, 12);
  int64_t y2 = 16 * b0 + tnd_m_asr(h1 * mu, 12);
  return (int)tnd_m_sat(tnd_m_asr(y2 + 16, 5), -128, 127);
}

int tnd_m_gardner(int yi, int yq, int prev_i, int prev_q, int mid_i, int mid_q) {
  return (yi - prev_i) * mid_i + (yq - prev_q) * mid_q;
}

static int64_t gain_round(int64_t e, int shift) {
  if (shift == 0) return e;
  return tnd_m_asr(e + ((int64_t)1 << (shift - 1)), shift);
}

/* v uses the integrator from before this error; only the proportional path carries the job gain */
static int64_t loop_update(loop_t *loop, int64_t e) {
  int shift = 5 + loop->kp_shift;
  int64_t proportional = tnd_m_asr(e * loop->gain + ((int64_t)1 << (shift - 1)), shift);
  int64_t v = tnd_m_sat(proportional + loop->integrator, -4096, 4096);
  loop->integrator = tnd_m_sat(loop->integrator + gain_round(e, loop->ki_shift), -4096, 4095);
  return v;
}

/* entry {ksel, bin}: the bias over the bin as E + L t + Q t^2 in 2^-14 symbol, E 12:0, L 25:13, Q 37:26 signed, and
   the gain code g in 45:38 */
static int64_t entry_field(int64_t entry, int low, int width) {
  int64_t v = (entry >> low) & (((int64_t)1 << width) - 1);
  return v >= ((int64_t)1 << (width - 1)) ? v - ((int64_t)1 << width) : v;
}

/* entries hold bins 0 to 31; a notch at -f has the bias of one at +f, so bin b of the upper half reads entry
   {ksel, 63 - b} at fraction 1023 - f */
static int bias_address(int ksel, int bin) { return 32 * ksel + (bin < 32 ? bin : 63 - bin); }

/* the quadratic at the middle of the cell of the 10-bit fraction, t = (2f + 1) / 2048 */
static int64_t notch_bias(const int64_t bias_table[256], int ksel, int bin, int frac) {
  int64_t entry = bias_table[bias_address(ksel, bin)];
  if (bin >= 32) frac = 1023 - frac;
  int64_t u = 2 * frac + 1;
  int64_t s = (u * u) >> 11;
  int64_t linear = entry_field(entry, 13, 13) * u;
  int64_t square = entry_field(entry, 26, 12) * s;
  return entry_field(entry, 0, 13) + tnd_m_asr(linear + square + 1024, 11);
}

int tnd_m_timing_bias(const int notch_state[2], const int notch_frac[2], const int64_t bias_table[256]) {
  int64_t sum = 0;
  for (int n = 0; n < 2; n++) {
    int state = notch_state[n];
    if (!((state >> 8) & 1)) continue;
    sum += notch_bias(bias_table, (state >> 6) & 3, state & 63, notch_frac[n] & 1023);
  }
  return (int)tnd_m_asr(sum + 2, 2);
}

/* gain code of each engaged notch's entry, not interpolated, 32 is unity */
int tnd_m_timing_gain(const int notch_state[2], const int64_t bias_table[256]) {
  int factor[2];
  for (int n = 0; n < 2; n++) {
    int state = notch_state[n];
    int g = ((state >> 8) & 1) ? (int)((bias_table[bias_address((state >> 6) & 3, state & 63)] >> 38) & 0xFF) : 0;
    factor[n] = 32 + g;
  }
  int gain = (factor[0] * factor[1]) >> 5;
  return gain > 511 ? 511 : gain;
}

/* uw peak delay of the engaged notches in 2^-11 symbol; bin 63 - b shares the entry of bin b */
int tnd_m_timing_delay(const int notch_state[2]) {
  int delay = 0;
  for (int n = 0; n < 2; n++) {
    int state = notch_state[n];
    if (!((state >> 8) & 1)) continue;
    int bin = state & 63;
    delay += tr_peak_delay[32 * ((state >> 6) & 3) + (bin < 32 ? bin : 63 - bin)];
  }
  return delay;
}

/* m of the averaging window, W = 2^m symbols at the end of the burst */
int tnd_m_timing_window(int n_symbols) {
  int e = 0;
  while (n_symbols >> (e + 1)) e++;
  return e > 1 ? e - 1 : 0;
}

static int report_offset(int offset, int64_t sum, int m, int bias) {
  int64_t t = (int64_t)offset * 2048 + tnd_m_asr(sum, m + 1) - bias;
  return (int)tnd_m_sat(t, -32768, 32767);
}

void tnd_m_timing(const tnd_m_burst_t *burst, const int64_t bias_table[256], int8_t *sym_i, int8_t *sym_q,
                  int *timing_offset, int32_t *displacement) {
  capture_t cap = {burst, 2 * burst->n_symbols + 32};
  int bias = tnd_m_timing_bias(burst->notch_state, burst->notch_frac, bias_table);
  loop_t loop = {burst->set.tr_kp_shift, burst->set.tr_ki_shift, tnd_m_timing_gain(burst->notch_state, bias_table), 0};
  int late_shifts[2] = {burst->set.tr_kp2_shift, burst->set.tr_ki2_shift};
  int64_t v_hist[LOOP_DELAY] = {0, 0, 0};

  /* first strobe on the uw peak less the notches' peak delay, moved to the notch bias where the loop settles,
     and kept within the correlator's offsets */
  int64_t start = (int64_t)(16 + burst->offset) * 4096;
  int64_t p = start + 2 * tnd_m_sat(bias, -2048, 2047) + 16 * burst->frac - 4 * tnd_m_timing_delay(burst->notch_state);
  p = tnd_m_sat(p, 0, 32 * 4096);
  int m = tnd_m_timing_window(burst->n_symbols);
  int first_averaged = burst->n_symbols - (1 << m);
  int64_t sum = 0;
  int prev_i = 0, prev_q = 0;

  for (int k = 0; k < burst->n_symbols; k++) {
    int64_t d = p - start - 8192 * (int64_t)k;
    if (displacement) displacement[k] = (int32_t)d;
    if (k >= first_averaged) sum += tnd_m_sat(d, -131072, 131071);

    int64_t n = tnd_m_asr(p, 12);
    int mu = (int)(p - n * 4096);
    int x_i[5], x_q[5];
    for (int t = 0; t < 5; t++) {
      x_i[t] = sample_i(&cap, n - 2 + t);
      x_q[t] = sample_q(&cap, n - 2 + t);
    }

    int yi = tnd_m_farrow(x_i[1], x_i[2], x_i[3], x_i[4], mu);
    int yq = tnd_m_farrow(x_q[1], x_q[2], x_q[3], x_q[4], mu);
    int mi = tnd_m_farrow(x_i[0], x_i[1], x_i[2], x_i[3], mu);
    int mq = tnd_m_farrow(x_q[0], x_q[1], x_q[2], x_q[3], mu);
    sym_i[k] = (int8_t)yi;
    sym_q[k] = (int8_t)yq;

    int e = k == 0 ? 0 : tnd_m_gardner(yi, yq, prev_i, prev_q, mi, mq);
    prev_i = yi;
    prev_q = yq;

    /* the second pair from the first symbol of the averaging window, the integrator carried over */
    if (k == first_averaged) {
      loop.kp_shift = late_shifts[0];
      loop.ki_shift = late_shifts[1];
    }
    int64_t v = loop_update(&loop, e);

    /* v_{k-3} steers the step to p_{k+1} */
    int64_t delayed = v_hist[k % LOOP_DELAY];
    v_hist[k % LOOP_DELAY] = v;
    p += 8192 - delayed;
  }

  *timing_offset = report_offset(burst->offset, sum, m, bias);
}
