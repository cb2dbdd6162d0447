#include "model_demod.h"

static const int noise_table[16] = {32768, 31379, 30048, 28774, 27554, 26386, 25268, 24196,
                                    23170, 22188, 21247, 20347, 19484, 18658, 17867, 17109};

static const int psk8_point[8][2] = {{256, 0},   {181, 181},   {0, 256},  {-181, 181},
                                     {-256, 0},  {-181, -181}, {0, -256}, {181, -181}};

typedef struct {
  int n;
  int i[16], q[16], energy[16];
} constellation_t;

static int ratio(int ring_ratio) { return ring_ratio < 64 ? 64 : ring_ratio; }

int tnd_m_inner_radius(int ring_ratio) {
  int64_t rr = ratio(ring_ratio);
  return (int)((2 * 16384 + rr) / (2 * rr));
}

static int inner_component(int ring_ratio) {
  int64_t rr = ratio(ring_ratio);
  return (int)((2 * 11585 + rr) / (2 * rr));
}

static int inner_energy(int ring_ratio) {
  int64_t rr = ratio(ring_ratio);
  return (int)((((int64_t)1 << 29) + rr * rr) / (2 * rr * rr));
}

/* points indexed by label */
static void constellation(int modulation, int ring_ratio, constellation_t *c) {
  if (modulation == 1) {
    c->n = 8;
    for (int k = 0; k < 8; k++) {
      int label = k ^ (k >> 1);
      c->i[label] = psk8_point[k][0];
      c->q[label] = psk8_point[k][1];
      c->energy[label] = 65536;
    }
    return;
  }

  if (modulation == 2) {
    static const int outer[3][2] = {{181, 181}, {247, 66}, {66, 247}};
    int r1c = inner_component(ring_ratio);
    c->n = 16;
    for (int label = 0; label < 16; label++) {
      int select = (label >> 2) & 3;
      int pi = select == 3 ? r1c : outer[select][0];
      int pq = select == 3 ? r1c : outer[select][1];
      c->i[label] = (label & 1) ? -pi : pi;
      c->q[label] = (label & 2) ? -pq : pq;
      c->energy[label] = select == 3 ? inner_energy(ring_ratio) : 65536;
    }
    return;
  }

  c->n = 4;
  for (int label = 0; label < 4; label++) {
    c->i[label] = (label & 1) ? -181 : 181;
    c->q[label] = (label & 2) ? -181 : 181;
    c->energy[label] = 65536;
  }
}

static int bits_per_symbol(int n_points) { return n_points == 16 ? 4 : (n_points == 8 ? 3 : 2); }

static int scale_llr(int64_t d, int noise_shift, int noise_mant) {
  int s = 15 + noise_shift;
  int64_t v = tnd_m_asr(d * noise_table[noise_mant] + ((int64_t)1 << (s - 1)), s);
  return (int)tnd_m_sat(v, -15, 15);
}

int tnd_m_demap(int modulation, int ring_ratio, int i, int q, int noise_shift, int noise_mant, int8_t llr[4]) {
  constellation_t c;
  constellation(modulation, ring_ratio, &c);
  int n_bits = bits_per_symbol(c.n);

  int64_t metric[16];
  for (int p = 0; p < c.n; p++) metric[p] = 2 * ((int64_t)i * c.i[p] + (int64_t)q * c.q[p]) - c.energy[p];

  for (int j = 0; j < 4; j++) {
    llr[j] = 0;
    if (j >= n_bits) continue;
    int64_t best0 = INT64_MIN, best1 = INT64_MIN;
    for (int p = 0; p < c.n; p++) {
      if ((p >> j) & 1) {
        if (metric[p] > best1) best1 = metric[p];
      } else if (metric[p] > best0) {
        best0 = metric[p];
      }
    }
    llr[j] = (int8_t)scale_llr(best0 - best1, noise_shift, noise_mant);
  }
  return n_bits;
}
