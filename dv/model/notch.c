#include "notch.h"

#include <math.h>
#include <string.h>

#define THETA_MASK 0xffffffu
#define POWER_MAX ((1u << 28) - 1u)
#define TWO_PI 6.283185307179586

static int64_t asr(int64_t v, int s) { return v >> s; }

static int64_t clamp64(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

static int imax(int a, int b) { return a > b ? a : b; }

static int32_t fl14(int64_t p) { return (int32_t)asr(p, 14); }

static int32_t sat17(int64_t v) { return (int32_t)clamp64(v, -65536, 65535); }

static int32_t sat14(int64_t v) { return (int32_t)clamp64(v, -8192, 8191); }

static int32_t wrap10(int32_t v) { return (int32_t)((uint32_t)v << 22) >> 22; }

uint32_t tnd_fe_key(uint64_t value) {
  if (value == 0) return 0;
  int e = 63;
  while (!((value >> e) & 1)) e--;
  uint64_t m = e <= 11 ? value << (11 - e) : value >> (e - 11);
  return (uint32_t)(e * 2048 + (m & 2047));
}

void tnd_sincos(int phase, int *cos_value, int *sin_value) {
  static int quarter[1024];
  static int ready = 0;
  if (!ready) {
    for (int i = 0; i < 1024; i++) quarter[i] = (int)lround(8191.0 * sin(TWO_PI * (i + 0.5) / 4096.0));
    ready = 1;
  }
  int p[2] = {(phase + 1024) & 4095, phase & 4095};
  int v[2];
  for (int k = 0; k < 2; k++) {
    int h = p[k];
    int quadrant = h >> 10;
    int index = h & 1023;
    int magnitude = (quadrant & 1) ? quarter[1023 - index] : quarter[index];
    v[k] = quadrant >= 2 ? -magnitude : magnitude;
  }
  *cos_value = v[0];
  *sin_value = v[1];
}

void tnd_notch_zero(uint32_t theta, int32_t *zc, int32_t *zs) {
  int c, s;
  int h = (int)((theta >> 12) & 4095);
  int d = (int)(theta & 4095) - 2048;
  tnd_sincos(h, &c, &s);
  int delta = (int)asr(201 * d, 12);
  int c8 = (int)asr(c, 6);
  int s8 = (int)asr(s, 6);
  *zc = 2 * c - (int32_t)asr(delta * s8, 10);
  *zs = 2 * s + (int32_t)asr(delta * c8, 10);
}

/* both power estimates start at full scale */
void tnd_notch_ctx_reset(tnd_notch_ctx_t *ctx) {
  memset(ctx, 0, sizeof(*ctx));
  ctx->in_pow = POWER_MAX;
  for (int n = 0; n < TND_NOTCH_COUNT; n++) {
    tnd_notch_zero(0, &ctx->notch[n].zc, &ctx->notch[n].zs);
    ctx->notch[n].pout = POWER_MAX;
  }
}

int tnd_fe_in_power(tnd_notch_ctx_t *ctx, int in_i, int in_q) {
  int key = (int)tnd_fe_key(ctx->in_pow);
  int64_t p = (int64_t)in_i * in_i + (int64_t)in_q * in_q;
  ctx->in_pow = (uint32_t)((int64_t)ctx->in_pow + asr(16 * p - (int64_t)ctx->in_pow, 5));
  return key;
}

static void zmul(const tnd_notch_t *n, int64_t x_i, int64_t x_q, int32_t *y_i, int32_t *y_q) {
  *y_i = fl14(n->zc * x_i) - fl14(n->zs * x_q);
  *y_q = fl14(n->zc * x_q) + fl14(n->zs * x_i);
}

static int conv_measure(const tnd_notch_t *n) {
  int z8_i = (int)clamp64(asr(n->zavg_i, 1), -127, 127);
  int z8_q = (int)clamp64(asr(n->zavg_q, 1), -127, 127);
  return 4 * (z8_i * z8_i + z8_q * z8_q);
}

static uint32_t power_update(uint32_t pout, int32_t x_i, int32_t x_q) {
  int eo = (int)(tnd_fe_key(pout) >> 11);
  int t = imax(0, eo / 2 - 3);
  int64_t c_i = clamp64(asr(x_i, t), -128, 127);
  int64_t c_q = clamp64(asr(x_q, t), -128, 127);
  int64_t pn = asr((c_i * c_i + c_q * c_q) << (2 * t), 4);
  return (uint32_t)clamp64((int64_t)pout + asr(pn - (int64_t)pout, 5), 0, POWER_MAX);
}

tnd_notch_out_t tnd_notch_entry(tnd_notch_ctx_t *ctx, const tnd_notch_cfg_t *cfg, int token, int in_i, int in_q,
                                int in_power_key, int capture_open) {
  tnd_notch_out_t out;
  memset(&out, 0, sizeof(out));
  if (token) return out;

  tnd_notch_t *n1 = &ctx->notch[0];
  tnd_notch_t *n2 = &ctx->notch[1];
  int en[2] = {cfg->notch_enable & 1, (cfg->notch_enable >> 1) & 1};
  int ksel[2] = {cfg->notch_ksel & 3, (cfg->notch_ksel >> 2) & 3};
  int eng[2] = {n1->engaged && en[0], n2->engaged && en[1]};
  int64_t r_i = 16 * (int64_t)in_i;
  int64_t r_q = 16 * (int64_t)in_q;

  /* filters */
  int32_t zr_i[2], zr_q[2], zk_i[2], zk_q[2];
  zmul(n1, 16 * (int64_t)n1->rp_i, 16 * (int64_t)n1->rp_q, &zr_i[0], &zr_q[0]);
  zmul(n1, n1->kx_i, n1->kx_q, &zk_i[0], &zk_q[0]);
  zmul(n2, n2->rp_i, n2->rp_q, &zr_i[1], &zr_q[1]);
  zmul(n2, n2->kx_i, n2->kx_q, &zk_i[1], &zk_q[1]);
  int64_t xf1u_i = r_i - zr_i[0] + zk_i[0];
  int64_t xf1u_q = r_q - zr_q[0] + zk_q[0];
  int32_t xf_i[2], xf_q[2];
  xf_i[0] = sat17(xf1u_i);
  xf_q[0] = sat17(xf1u_q);
  int64_t in2_i = en[0] ? xf_i[0] : r_i;
  int64_t in2_q = en[0] ? xf_q[0] : r_q;
  xf_i[1] = sat17((en[0] ? xf1u_i : r_i) - zr_i[1] + zk_i[1]);
  xf_q[1] = sat17((en[0] ? xf1u_q : r_q) - zr_q[1] + zk_q[1]);

  /* output */
  int64_t v_i = eng[1] ? xf_i[1] : (eng[0] ? xf_i[0] : r_i);
  int64_t v_q = eng[1] ? xf_q[1] : (eng[0] ? xf_q[0] : r_q);
  out.out_i = (int)asr(v_i, 3);
  out.out_q = (int)asr(v_q, 3);
  out.engaged = (eng[1] << 1) | eng[0];
  out.engage_event = ctx->event && (eng[0] || eng[1]);
  for (int k = 0; k < 2; k++) {
    out.state[k] = (eng[k] << 8) | (ksel[k] << 6) | (int)(ctx->notch[k].theta >> 18);
    out.frac[k] = (int)((ctx->notch[k].theta >> 8) & 1023);
    out.xf_i[k] = xf_i[k];
    out.xf_q[k] = xf_q[k];
  }

  /* keys and tests from the context as read */
  int key[2] = {in_power_key, en[0] ? (int)tnd_fe_key(n1->pout) : in_power_key};
  int engage_cond[2], release_cond[2];
  for (int k = 0; k < 2; k++) {
    tnd_notch_t *n = &ctx->notch[k];
    int conv = conv_measure(n);
    int key_out = (int)tnd_fe_key(n->pout);
    engage_cond[k] = conv > cfg->conv_engage * cfg->conv_engage && key_out + 2048 * cfg->pwr_engage < key[k];
    release_cond[k] = conv < cfg->conv_release * cfg->conv_release || key_out + 2048 * cfg->pwr_release >= key[k];
  }
  engage_cond[1] = engage_cond[1] && (n1->engaged || !en[0]);

  /* adaptation */
  int64_t a_in_i[2] = {r_i, in2_i};
  int64_t a_in_q[2] = {r_q, in2_q};
  uint32_t theta_next[2];
  for (int k = 0; k < 2; k++) {
    tnd_notch_t *n = &ctx->notch[k];
    int e = key[k] >> 11;
    int sh = imax(0, e / 2 - 9);
    int64_t a_i = sat14(asr(a_in_i[k], sh));
    int64_t a_q = sat14(asr(a_in_q[k], sh));
    int64_t b_i = sat14(asr(zr_i[k], sh));
    int64_t b_q = sat14(asr(zr_q[k], sh));
    int64_t g = a_i * b_q - a_q * b_i;
    int s = imax(0, cfg->mu_shift + e - 2 * sh - 18);
    theta_next[k] = (uint32_t)((int64_t)n->theta - asr(g, s)) & THETA_MASK;
  }

  /* engage and release */
  int hold_limit = cfg->hold < 1 ? 1 : cfg->hold;
  int engaged_next[2], hold_next[2];
  int event = 0;
  for (int k = 0; k < 2; k++) {
    tnd_notch_t *n = &ctx->notch[k];
    int h = n->hold + 1 > 255 ? 255 : n->hold + 1;
    if (!en[k]) {
      engaged_next[k] = 0;
      hold_next[k] = 0;
    } else if (!n->engaged) {
      engaged_next[k] = 0;
      hold_next[k] = 0;
      if (engage_cond[k]) {
        if (h >= hold_limit) {
          engaged_next[k] = 1;
          event = 1;
        } else {
          hold_next[k] = h;
        }
      }
    } else if (k == 1 && en[0] && !engaged_next[0]) {
      engaged_next[k] = 0;
      hold_next[k] = 0;
    } else {
      engaged_next[k] = 1;
      hold_next[k] = 0;
      if (release_cond[k]) {
        if (h >= hold_limit && !capture_open)
          engaged_next[k] = 0;
        else
          hold_next[k] = h;
      }
    }
  }

  /* context write-back */
  for (int k = 0; k < 2; k++) {
    tnd_notch_t *n = &ctx->notch[k];
    int m = 2 + ksel[k];
    int32_t zq_i = (int32_t)asr(n->zc, 6);
    int32_t zq_q = (int32_t)asr(n->zs, 6);
    n->zavg_i = wrap10(n->zavg_i + (int32_t)asr(zq_i - n->zavg_i + 8, 4));
    n->zavg_q = wrap10(n->zavg_q + (int32_t)asr(zq_q - n->zavg_q + 8, 4));
    n->pout = power_update(n->pout, xf_i[k], xf_q[k]);
    tnd_notch_zero(n->theta, &n->zc, &n->zs);
    n->theta = theta_next[k];
    n->kx_i = xf_i[k] - (int32_t)asr(xf_i[k], m);
    n->kx_q = xf_q[k] - (int32_t)asr(xf_q[k], m);
    n->engaged = engaged_next[k];
    n->hold = hold_next[k];
  }
  n1->rp_i = in_i;
  n1->rp_q = in_q;
  n2->rp_i = (int32_t)in2_i;
  n2->rp_q = (int32_t)in2_q;
  ctx->event = event;
  return out;
}

/* the filter datapath of one notch with its zero held at ZERO(theta), driven by a quantized tone */
void tnd_notch_response(int ksel, uint32_t theta, double freq, double amplitude, int samples, int settle,
                        double *gain_re, double *gain_im) {
  tnd_notch_t n;
  memset(&n, 0, sizeof(n));
  tnd_notch_zero(theta & THETA_MASK, &n.zc, &n.zs);
  int m = 2 + (ksel & 3);
  double sum_re = 0.0, sum_im = 0.0;
  for (int k = 0; k < samples; k++) {
    double angle = TWO_PI * freq * k;
    int in_i = (int)lround(amplitude * cos(angle));
    int in_q = (int)lround(amplitude * sin(angle));
    int32_t zr_i, zr_q, zk_i, zk_q;
    zmul(&n, 16 * (int64_t)n.rp_i, 16 * (int64_t)n.rp_q, &zr_i, &zr_q);
    zmul(&n, n.kx_i, n.kx_q, &zk_i, &zk_q);
    int32_t xf_i = sat17(16 * (int64_t)in_i - zr_i + zk_i);
    int32_t xf_q = sat17(16 * (int64_t)in_q - zr_q + zk_q);
    n.kx_i = xf_i - (int32_t)asr(xf_i, m);
    n.kx_q = xf_q - (int32_t)asr(xf_q, m);
    n.rp_i = in_i;
    n.rp_q = in_q;
    if (k >= settle) {
      sum_re += (xf_i * cos(angle) + xf_q * sin(angle)) / 16.0;
      sum_im += (xf_q * cos(angle) - xf_i * sin(angle)) / 16.0;
    }
  }
  *gain_re = sum_re / (amplitude * (samples - settle));
  *gain_im = sum_im / (amplitude * (samples - settle));
}

static tnd_notch_ctx_t dpi_ctx[TND_NOTCH_CARRIERS];

void tnd_notch_dpi_reset(void) {
  for (int c = 0; c < TND_NOTCH_CARRIERS; c++) tnd_notch_ctx_reset(&dpi_ctx[c]);
}

int tnd_notch_dpi_in_power(int carrier, int in_i, int in_q) {
  return tnd_fe_in_power(&dpi_ctx[carrier & 31], in_i, in_q);
}

void tnd_notch_dpi_entry(int carrier, int token, int in_i, int in_q, int notch_enable, int notch_ksel, int mu_shift,
                         int conv_engage, int conv_release, int pwr_engage, int pwr_release, int hold,
                         int in_power_key, int capture_open, int *out_i, int *out_q, int *engaged, int *engage_event,
                         int *state0, int *state1) {
  tnd_notch_cfg_t cfg = {notch_enable, notch_ksel, mu_shift, conv_engage, conv_release, pwr_engage, pwr_release, hold};
  tnd_notch_out_t out = tnd_notch_entry(&dpi_ctx[carrier & 31], &cfg, token, in_i, in_q, in_power_key, capture_open);
  *out_i = out.out_i;
  *out_q = out.out_q;
  *engaged = out.engaged;
  *engage_event = out.engage_event;
  *state0 = out.state[0];
  *state1 = out.state[1];
}

int tnd_notch_dpi_zero(int carrier, int notch, int *zc, int *zs) {
  const tnd_notch_t *n = &dpi_ctx[carrier & 31].notch[notch & 1];
  *zc = n->zc;
  *zs = n->zs;
  return (int)n->theta;
}

int tnd_notch_dpi_field(int carrier, int notch, int field) {
  const tnd_notch_ctx_t *ctx = &dpi_ctx[carrier & 31];
  const tnd_notch_t *n = &ctx->notch[notch & 1];
  switch (field) {
    case 0: return (int)n->theta;
    case 1: return (int)n->pout;
    case 2: return n->zavg_i;
    case 3: return n->zavg_q;
    case 4: return n->hold;
    case 5: return n->engaged;
    case 6: return conv_measure(n);
    case 7: return (int)tnd_fe_key(n->pout);
    default: return (int)ctx->in_pow;
  }
}

/* every theta: zero radius within 1e-3 of 2*8191/16384 and the pole k*z inside the unit circle */
int tnd_notch_check_zero_table(int ksel_count, double *worst_radius_error, double *worst_pole_radius) {
  double nominal = 2.0 * 8191.0 / 16384.0;
  double worst_error = 0.0;
  double worst_radius = 0.0;
  for (uint32_t theta = 0; theta <= THETA_MASK; theta++) {
    int32_t zc, zs;
    tnd_notch_zero(theta, &zc, &zs);
    double radius = sqrt((double)zc * zc + (double)zs * zs) / 16384.0;
    double error = fabs(radius - nominal);
    if (error > worst_error) worst_error = error;
    if (radius > worst_radius) worst_radius = radius;
  }
  double k_max = 1.0 - ldexp(1.0, -(2 + ksel_count - 1));
  *worst_radius_error = worst_error;
  *worst_pole_radius = k_max * worst_radius;
  return worst_error <= 1e-3 && *worst_pole_radius < 1.0;
}
