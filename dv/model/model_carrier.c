#include "model_demod.h"
#include "notch.h"

#define UW_SYMBOLS 64
#define PILOT_SYMBOLS 16
#define GROUP 256
#define PERIOD (GROUP + PILOT_SYMBOLS)
#define ESTIMATE_BUBBLES 4
#define DD_DELAY 21
#define PENDING_SIZE 64

static const int cordic_step[16] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0};

static const int gain_table[64] = {
    45982, 45280, 44599, 43938, 43297, 42674, 42068, 41480, 40908, 40351, 39810, 39282, 38769, 38269, 37781, 37306,
    36842, 36390, 35949, 35519, 35098, 34688, 34287, 33895, 33512, 33138, 32772, 32413, 32063, 31720, 31384, 31056,
    30734, 30419, 30110, 29807, 29511, 29220, 28935, 28655, 28381, 28112, 27848, 27589, 27335, 27085, 26840, 26599,
    26363, 26131, 25902, 25678, 25458, 25241, 25028, 24819, 24613, 24410, 24211, 24015, 23822, 23632, 23445, 23261};

static const int log_table[32] = {0,  1,  2,  2,  3,  4,  4,  5,  5,  6,  7,  7,  8,  8,  9,  9,
                                  10, 10, 11, 11, 11, 12, 12, 13, 13, 14, 14, 14, 15, 15, 15, 16};

typedef struct {
  int64_t ci, cq, energy;
} reference_t;

typedef struct {
  int angle;
  int64_t mc;
} estimate_t;

typedef struct {
  int mant, shift;
} gain_t;

typedef struct {
  int64_t slot;
  int error;
  uint32_t phase;
} dd_update_t;

typedef struct {
  const tnd_m_burst_t *burst;
  const int8_t *x_i, *x_q;
  int n_chain;
  int modulation, ring_ratio, kp_shift, ki_shift;

  int64_t slot;
  int64_t se, sq;
  int noise_shift, noise_mant, esn0;

  uint32_t dd_phase, dd_freq;
  dd_update_t pending[PENDING_SIZE];
  int pending_head, pending_count;

  tnd_m_csym_t *out;
  int n_out;
} carrier_t;

static int leading_one(int64_t v) {
  int e = 0;
  while (e < 62 && (v >> (e + 1)) != 0) e++;
  return e;
}

static int log2_exact(int n) { return leading_one(n); }

void tnd_m_sincos(int phase, int *cos_value, int *sin_value) { tnd_sincos(phase & 4095, cos_value, sin_value); }

void tnd_m_cordic(int64_t x, int64_t y, int iterations, int width, int *angle, int64_t *magnitude) {
  int64_t z = 0;
  x = tnd_m_wrap(x, width);
  y = tnd_m_wrap(y, width);
  if (x < 0) {
    x = tnd_m_wrap(-x, width);
    y = tnd_m_wrap(-y, width);
    z = 32768;
  }

  for (int i = 0; i < iterations; i++) {
    int64_t xs = tnd_m_asr(x, i), ys = tnd_m_asr(y, i);
    int64_t nx, ny;
    if (y >= 0) {
      nx = x + ys;
      ny = y - xs;
      z += cordic_step[i];
    } else {
      nx = x - ys;
      ny = y + xs;
      z -= cordic_step[i];
    }
    x = tnd_m_wrap(nx, width);
    y = tnd_m_wrap(ny, width);
    z = tnd_m_wrap(z, 16);
  }

  *angle = (int)tnd_m_wrap(z, 16);
  *magnitude = x;
}

/* uw symbol m: bit 2m gives the sign of I, bit 2m+1 the sign of Q */
static void known_symbol(const tnd_m_burst_t *burst, int m, int *s_i, int *s_q) {
  uint64_t word = burst->set.uw_bits[m / 32];
  int pos = 2 * (m % 32);
  *s_i = ((word >> pos) & 1) ? -1 : 1;
  *s_q = ((word >> (pos + 1)) & 1) ? -1 : 1;
}

static void chain_symbol(const carrier_t *c, int n, int *x_i, int *x_q) {
  if (n < 0 || n >= c->n_chain) {
    *x_i = 0;
    *x_q = 0;
    return;
  }
  *x_i = c->x_i[n];
  *x_q = c->x_q[n];
}

static void derotate(int x_i, int x_q, uint32_t theta, int64_t *y_i, int64_t *y_q) {
  int cs, sn;
  tnd_m_sincos((int)(theta >> 12), &cs, &sn);
  *y_i = tnd_m_asr((int64_t)x_i * cs + (int64_t)x_q * sn + 512, 10);
  *y_q = tnd_m_asr((int64_t)x_q * cs - (int64_t)x_i * sn + 512, 10);
}

static void reference_symbol(const carrier_t *c, reference_t *ref, int n, int m, uint32_t theta) {
  int x_i, x_q, s_i, s_q;
  int64_t y_i, y_q;
  chain_symbol(c, n, &x_i, &x_q);
  known_symbol(c->burst, m, &s_i, &s_q);
  derotate(x_i, x_q, theta, &y_i, &y_q);
  ref->ci += y_i * s_i + y_q * s_q;
  ref->cq += y_q * s_i - y_i * s_q;
  ref->energy += (int64_t)x_i * x_i + (int64_t)x_q * x_q;
}

static estimate_t reference_estimate(const reference_t *ref) {
  estimate_t est;
  int64_t m;
  tnd_m_cordic(ref->ci, ref->cq, 16, 24, &est.angle, &m);
  est.mc = tnd_m_asr(m * 19898 + 16384, 15);
  return est;
}

static int64_t signal_energy(int64_t mc, int n) {
  int s = 7 + log2_exact(n);
  return tnd_m_asr(mc * mc + ((int64_t)1 << (s - 1)), s);
}

static gain_t amplitude_gain(int64_t v, int n) {
  gain_t g;
  if (v <= 0) v = 1;
  int e = leading_one(v);
  int f = (int)(((v << 6) >> e) & 63);
  int shift = 7 + e - log2_exact(n);
  g.mant = gain_table[f];
  g.shift = shift < 1 ? 1 : (shift > 31 ? 31 : shift);
  return g;
}

static int log_approx(int64_t v) {
  int e = leading_one(v);
  return 16 * e + log_table[((v << 5) >> e) & 31];
}

void tnd_m_noise_estimate(int64_t se, int64_t sq, int length_log2, tnd_m_carrier_result_t *estimate) {
  /* the coherent term of each block holds about one symbol of noise */
  int64_t d = se > sq ? se - sq : 0;
  int64_t pn = d + (d >> length_log2);
  int64_t ps = sq > (d >> length_log2) ? sq - (d >> length_log2) : 1;
  if (pn < 1) pn = 1;
  int64_t l = log_approx(pn) - log_approx(ps);

  int64_t shift = tnd_m_asr(l, 4) + 16;
  int mant = (int)(l - tnd_m_asr(l, 4) * 16);
  if (shift < 0) {
    shift = 0;
    mant = 0;
  } else if (shift > 31) {
    shift = 31;
    mant = 15;
  }
  estimate->noise_shift = (int)shift;
  estimate->noise_mant = mant;
  estimate->esn0 = (int)tnd_m_sat(-tnd_m_asr(771 * l + 512, 10), -128, 127);
}

/* the unique word and pilot block 0 restart the totals, so a burst with pilots reports them alone */
static void noise_update(carrier_t *c, int64_t energy, int64_t signal, int restart, int length_log2) {
  const int64_t total_mask = ((int64_t)1 << 28) - 1;
  tnd_m_carrier_result_t estimate;
  c->se = ((restart ? 0 : c->se) + energy) & total_mask;
  c->sq = ((restart ? 0 : c->sq) + signal) & total_mask;
  tnd_m_noise_estimate(c->se, c->sq, length_log2, &estimate);
  c->noise_shift = estimate.noise_shift;
  c->noise_mant = estimate.noise_mant;
  c->esn0 = estimate.esn0;
}

int tnd_m_dd_error(int modulation, int ring_ratio, int oi, int oq) {
  int a;
  int64_t m;
  tnd_m_cordic(oi, oq, 12, 14, &a, &m);

  if (modulation == 1) return (int)tnd_m_wrap(a, 13);
  if (modulation == 2) {
    int r1 = tnd_m_inner_radius(ring_ratio);
    int64_t threshold = ((256 + r1) * 843 + 512) >> 10;
    if (m >= threshold) {
      int64_t w = tnd_m_wrap(12 * (int64_t)a - 32768, 16);
      return (int)(tnd_m_asr(w, 4) + tnd_m_asr(w, 6));
    }
  }
  return (int)tnd_m_wrap(a - 8192, 14);
}

/* ki_used = max(ki, 2 kp + 1) keeps the loop damped, and above 15 there is no integral term */
static void dd_gains(const carrier_t *c, int64_t eps, int64_t *p, int64_t *i) {
  int64_t u = eps * 256;
  int kp = c->kp_shift, ki = c->ki_shift;
  int ki_used = ki > 2 * kp + 1 ? ki : 2 * kp + 1;
  *p = kp ? tnd_m_asr(u, kp) : 0;
  *i = kp && ki && ki_used <= 15 ? tnd_m_asr(u, ki_used) : 0;
}

/* errors arrive DD_DELAY slots after their symbol and are moved to the loop's present phase */
static void dd_apply(carrier_t *c, int64_t up_to_slot) {
  while (c->pending_count > 0 && c->pending[c->pending_head].slot <= up_to_slot) {
    const dd_update_t *u = &c->pending[c->pending_head];
    int64_t eps = tnd_m_wrap((int64_t)u->error + (u->phase >> 8) - (c->dd_phase >> 8), 16);
    int64_t p, i;
    dd_gains(c, eps, &p, &i);
    c->dd_phase = tnd_m_phase((int64_t)c->dd_phase + c->dd_freq + p);
    c->dd_freq = tnd_m_phase((int64_t)c->dd_freq + i);
    c->pending_head = (c->pending_head + 1) % PENDING_SIZE;
    c->pending_count--;
  }
}

static void dd_push(carrier_t *c, int error, uint32_t phase) {
  dd_update_t *slot = &c->pending[(c->pending_head + c->pending_count) % PENDING_SIZE];
  slot->slot = c->slot;
  slot->error = error;
  slot->phase = phase;
  c->pending_count++;
}

static void data_symbol(carrier_t *c, int n, uint32_t theta_i, gain_t gain) {
  int x_i, x_q;
  int64_t y_i, y_q;
  dd_apply(c, c->slot - DD_DELAY);
  uint32_t theta = tnd_m_phase((int64_t)theta_i + c->dd_phase);
  chain_symbol(c, n, &x_i, &x_q);
  derotate(x_i, x_q, theta, &y_i, &y_q);

  int64_t round = (int64_t)1 << (gain.shift - 1);
  int oi = (int)tnd_m_sat(tnd_m_asr(y_i * gain.mant + round, gain.shift), -511, 511);
  int oq = (int)tnd_m_sat(tnd_m_asr(y_q * gain.mant + round, gain.shift), -511, 511);
  tnd_m_csym_t *o = &c->out[c->n_out++];
  o->i = oi;
  o->q = oq;
  o->noise_shift = c->noise_shift;
  o->noise_mant = c->noise_mant;

  dd_push(c, tnd_m_dd_error(c->modulation, c->ring_ratio, oi, oq), c->dd_phase);
  c->slot++;
}

/* step_offset is a 13-bit unsigned job field, so a step ahead of the planned start lands past every block */
static int step_symbol(const tnd_m_burst_t *burst) { return (int)(((unsigned)burst->step_entry & 8191u) >> 1); }

/* first pilot block at or after the step, -1 when none */
static int rereference_block(const tnd_m_burst_t *burst, int n_pilots) {
  if (!burst->step) return -1;
  int n_s = step_symbol(burst);
  for (int k = 0; k < n_pilots; k++)
    if (UW_SYMBOLS + GROUP + PERIOD * k >= n_s) return k;
  return -1;
}

int tnd_m_carrier(const tnd_m_burst_t *burst, const int8_t *sym_i, const int8_t *sym_q, tnd_m_csym_t *out,
                  tnd_m_carrier_result_t *result) {
  carrier_t c = {0};
  c.burst = burst;
  c.x_i = sym_i;
  c.x_q = sym_q;
  c.n_chain = burst->n_symbols;
  c.modulation = burst->modulation;
  c.ring_ratio = burst->set.ring_ratio;
  c.kp_shift = burst->set.cr_kp_shift;
  c.ki_shift = burst->set.cr_ki_shift;
  c.out = out;

  int n_data = burst->n_data;
  int n_pilots = n_data / GROUP;
  int reref = rereference_block(burst, n_pilots);
  int n_s = step_symbol(burst);

  /* unique word */
  uint32_t f0 = tnd_m_phase((int64_t)burst->coarse_freq * 256);
  reference_t ref = {0, 0, 0}, half1 = {0, 0, 0};
  for (int n = 0; n < UW_SYMBOLS; n++) {
    reference_symbol(&c, &ref, n, n, tnd_m_phase((int64_t)n * f0));
    if (n == UW_SYMBOLS / 2 - 1) {
      half1 = ref;
      ref.ci = 0;
      ref.cq = 0;
    }
  }
  c.slot = UW_SYMBOLS + ESTIMATE_BUBBLES;
  estimate_t e1 = reference_estimate(&half1), e2 = reference_estimate(&ref);
  int64_t d = tnd_m_wrap((int64_t)e2.angle - e1.angle, 16);
  uint32_t f_a = tnd_m_phase((int64_t)f0 + d * 8);
  uint32_t phi_a = tnd_m_phase(32 * (int64_t)f0 + (int64_t)e1.angle * 256 + d * 128);
  gain_t gain = amplitude_gain(e1.mc + e2.mc, UW_SYMBOLS);
  noise_update(&c, ref.energy, signal_energy(e1.mc, 32) + signal_energy(e2.mc, 32), 1, 5);
  uint32_t f_use = f_a;

  /* pilot blocks and the data segments ahead of them */
  for (int k = 0; k < n_pilots; k++) {
    int first = UW_SYMBOLS + GROUP + PERIOD * k;
    uint32_t psi0 = tnd_m_phase((int64_t)phi_a + (int64_t)(k == 0 ? 288 : 264) * f_a);
    reference_t pilot = {0, 0, 0};
    for (int m = 0; m < PILOT_SYMBOLS; m++)
      reference_symbol(&c, &pilot, first + m, m, tnd_m_phase((int64_t)psi0 + (int64_t)m * f_a));
    c.slot += PILOT_SYMBOLS + ESTIMATE_BUBBLES;

    estimate_t est = reference_estimate(&pilot);
    uint32_t phi_b = tnd_m_phase((int64_t)psi0 + 8 * (int64_t)f_a + (int64_t)est.angle * 256);
    uint32_t f_b = f_a;
    if (k != reref) {
      int64_t r = k == 0 ? 3542 : 3855;
      f_b = tnd_m_phase((int64_t)f_a + tnd_m_asr((int64_t)est.angle * r + 2048, 12));
    }
    noise_update(&c, pilot.energy, signal_energy(est.mc, PILOT_SYMBOLS), k == 0, 4);
    gain_t new_gain = k == reref ? amplitude_gain(est.mc, PILOT_SYMBOLS) : gain;

    int seg = UW_SYMBOLS + PERIOD * k;
    uint32_t theta_i = tnd_m_phase((int64_t)phi_a + (int64_t)(k == 0 ? 32 : 8) * f_b);
    for (int j = 0; j < GROUP; j++) {
      int n = seg + j;
      if (k == reref && n >= n_s) {
        uint32_t back = tnd_m_phase((int64_t)phi_b - 264 * (int64_t)f_a + (int64_t)(n - seg) * f_a);
        data_symbol(&c, n, back, new_gain);
      } else {
        data_symbol(&c, n, theta_i, gain);
      }
      theta_i = tnd_m_phase((int64_t)theta_i + f_b);
    }

    gain = new_gain;
    phi_a = phi_b;
    f_a = f_b;
    f_use = f_b;
  }

  /* final partial segment, extrapolated from the last anchor */
  int rest = n_data - GROUP * n_pilots;
  if (rest > 0) {
    int seg = UW_SYMBOLS + PERIOD * n_pilots;
    uint32_t theta_i = tnd_m_phase((int64_t)phi_a + (int64_t)(n_pilots == 0 ? 32 : 8) * f_a);
    for (int j = 0; j < rest; j++) {
      data_symbol(&c, seg + j, theta_i, gain);
      theta_i = tnd_m_phase((int64_t)theta_i + f_a);
    }
    f_use = f_a;
  }

  /* every update counts towards the reported frequency */
  dd_apply(&c, INT64_MAX);
  result->esn0 = c.esn0;
  result->noise_shift = c.noise_shift;
  result->noise_mant = c.noise_mant;
  result->freq_offset = (int)tnd_m_wrap(tnd_m_asr(tnd_m_wrap((int64_t)f_use + c.dd_freq, 24) + 128, 8), 16);
  return c.n_out;
}
