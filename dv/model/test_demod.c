#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model_demod.h"
#include "tnd_model.h"

#define MAX_SCURVE 16

typedef struct {
  char name[64];
  int expect_toff, expect_freq;
  double esn0_db;
  int n_bits;
  uint8_t bits[TND_M_MAX_BITS + 4];
} expect_t;

static int failures;

static void check(int ok, const char *name, const char *what, double seen, double want) {
  printf("%-20s %-28s seen %10.2f  expected %10.2f  %s\n", name, what, seen, want, ok ? "ok" : "FAIL");
  if (!ok) failures++;
}

static int expect_word(FILE *f, const char *word) {
  char got[64];
  if (fscanf(f, "%63s", got) != 1 || strcmp(got, word) != 0) {
    fprintf(stderr, "vector file: expected '%s', got '%s'\n", word, got);
    exit(2);
  }
  return 1;
}

static int read_burst(FILE *f, tnd_m_burst_t *b, expect_t *x) {
  unsigned long long lo, hi;
  memset(b, 0, sizeof *b);
  if (fscanf(f, "%63s", x->name) != 1) return 0;
  expect_word(f, "plan");
  if (fscanf(f, "%d %d %d", &b->modulation, &b->n_data, &b->n_symbols) != 3) return 0;
  b->length = b->n_symbols;
  expect_word(f, "det");
  if (fscanf(f, "%d %d", &b->offset, &b->coarse_freq) != 2) return 0;
  b->detected = 1;
  expect_word(f, "set");
  if (fscanf(f, "%d %d %d %d %d", &b->set.ring_ratio, &b->set.tr_kp_shift, &b->set.tr_ki_shift,
             &b->set.cr_kp_shift, &b->set.cr_ki_shift) != 5)
    return 0;
  b->set.tr_kp2_shift = b->set.tr_kp_shift;
  b->set.tr_ki2_shift = b->set.tr_ki_shift;
  expect_word(f, "uw");
  if (fscanf(f, "%llx %llx", &lo, &hi) != 2) return 0;
  b->set.uw_bits[0] = lo;
  b->set.uw_bits[1] = hi;
  expect_word(f, "step");
  if (fscanf(f, "%d %d", &b->step, &b->step_entry) != 2) return 0;
  expect_word(f, "code");
  if (fscanf(f, "%d %d %d %d", &b->code, &b->set.long_code, &b->set.short_rows, &b->set.short_cols) != 4) return 0;
  expect_word(f, "expect");
  if (fscanf(f, "%d %d %lf", &x->expect_toff, &x->expect_freq, &x->esn0_db) != 3) return 0;
  expect_word(f, "entries");
  if (fscanf(f, "%d", &b->n_entries) != 1 || b->n_entries > TND_M_MAX_ENTRIES) return 0;
  for (int k = 0; k < b->n_entries; k++) {
    int i, q;
    if (fscanf(f, "%d %d", &i, &q) != 2) return 0;
    b->ent_i[k] = (int8_t)i;
    b->ent_q[k] = (int8_t)q;
  }
  expect_word(f, "bits");
  if (fscanf(f, "%d", &x->n_bits) != 1 || x->n_bits > TND_M_MAX_BITS + 4) return 0;
  for (int k = 0; k < x->n_bits; k++) {
    int c;
    do c = fgetc(f);
    while (c == ' ' || c == '\n');
    if (c != '0' && c != '1') return 0;
    x->bits[k] = (uint8_t)(c - '0');
  }
  return 1;
}

/* a zero llr counts as bit 1, the unfavoured choice */
static int bit_errors(const tnd_m_demod_t *d, const expect_t *x) {
  int errors = 0;
  for (int k = 0; k < x->n_bits && k < d->n_llr; k++)
    if ((d->llr[k] <= 0) != (x->bits[k] != 0)) errors++;
  return errors + abs(d->n_llr - x->n_bits);
}

static void check_burst(const tnd_m_burst_t *b, const expect_t *x, const int64_t *bias) {
  static tnd_m_demod_t d;
  tnd_m_demod(b, bias, &d);

  /* timing within 0.1 symbol, 0.2 symbol below 12 db where the loop jitter grows, and its sign */
  int terr = d.timing_offset - x->expect_toff;
  check(abs(terr) <= (x->esn0_db >= 12.0 ? 410 : 820), x->name, "timing_offset (2^-12 sym)", d.timing_offset, x->expect_toff);
  if (abs(x->expect_toff) > 410)
    check((d.timing_offset > 0) == (x->expect_toff > 0), x->name, "timing_offset sign", d.timing_offset,
          x->expect_toff);

  /* frequency within 2e-4 cycle a symbol */
  int ferr = d.freq_offset - x->expect_freq;
  check(abs(ferr) <= 13, x->name, "freq_offset (2^-16 cyc/sym)", d.freq_offset, x->expect_freq);

  /* es/n0 within 2 db up to 20 db, above that the 8-bit capture sets the floor; without a pilot block the
     estimate comes from the unique word, which timing recovery is still pulling in */
  double esn0_db = d.esn0 / 4.0;
  double residual = x->expect_toff / 2048.0 - b->offset;
  if (b->n_data < 256 && fabs(residual) > 0.15)
    printf("%-20s esn0 not checked, %.2f sample from the detector offset: %.2f dB for %.2f dB\n", x->name,
           residual, esn0_db, x->esn0_db);
  else if (x->esn0_db <= 20.0)
    check(fabs(esn0_db - x->esn0_db) <= 2.0, x->name, "esn0 (dB)", esn0_db, x->esn0_db);
  else
    check(esn0_db >= 22.0, x->name, "esn0 (dB), floor 22", esn0_db, x->esn0_db);

  check(d.n_llr == x->n_bits, x->name, "llr count", d.n_llr, x->n_bits);
  int zeros = 0;
  for (int k = 0; k < x->n_bits && k < d.n_llr; k++)
    if (d.llr[k] == 0) zeros++;
  int errors = bit_errors(&d, x);
  if (x->esn0_db >= 20.0) {
    check(errors == 0 && zeros == 0, x->name, "hard decision errors", errors + zeros, 0);
  } else {
    /* qpsk bound: twice the uncoded bit error rate, plus a few */
    double ber = 0.5 * erfc(sqrt(pow(10.0, x->esn0_db / 10.0) / 2.0));
    double limit = 2.0 * ber * x->n_bits + 4.0;
    check(errors <= limit, x->name, "hard decision errors", errors, limit);
  }
  printf("%-20s llr zeros %d, symbols %d, timing %d, freq %d, esn0 %d\n", x->name, zeros, d.n_symbols,
         d.timing_offset, d.freq_offset, d.esn0);

  /* the llr stream through the back end decodes with a good crc */
  static const int alpha[8] = {0, 8, 10, 13, 16, 19, 22, 26};
  static const int beta[8] = {6, 8, 10, 12, 14, 16, 18, 20};
  static tnd_m_burst_t decoded;
  tnd_m_record_t rec;
  decoded = *b;
  decoded.set.max_iter = 4;
  decoded.set.early_stop = 1;
  memcpy(decoded.set.alpha, alpha, sizeof alpha);
  memcpy(decoded.set.beta, beta, sizeof beta);
  tnd_m_back(&decoded, &d, &rec);
  int crc_ok = tnd_m_back_last()->crc_ok;
  if (x->esn0_db >= 12.0)
    check(crc_ok, x->name, "crc after the back end", crc_ok, 1);
  else
    printf("%-20s crc after the back end %d (not checked below 12 dB)\n", x->name, crc_ok);
}

/* a burst cut to its unique word gives figures and no llr, and its timing offset is the mean displacement of
   strobes 32 to 63, which the full burst shares */
static void check_uw_only(const tnd_m_burst_t *b, const expect_t *x, const int64_t *bias) {
  static tnd_m_burst_t cut;
  static tnd_m_demod_t d;
  static int8_t sym_i[TND_M_MAX_SYMBOLS], sym_q[TND_M_MAX_SYMBOLS];
  static int32_t displacement[TND_M_MAX_SYMBOLS];
  cut = *b;
  cut.n_data = 0;
  cut.n_symbols = 64;
  tnd_m_demod(&cut, bias, &d);
  int full_offset;
  tnd_m_timing(b, bias, sym_i, sym_q, &full_offset, displacement);
  int64_t sum = 0;
  for (int k = 32; k < 64; k++) sum += displacement[k];
  int want = (int)(b->offset * 2048 + floor(sum / 64.0));
  check(d.n_llr == 0 && d.n_symbols == 64, x->name, "uw only: no llr", d.n_llr, 0);
  check(d.timing_offset == want, x->name, "uw only: mean of strobes 32 to 63", d.timing_offset, want);
  check(abs(d.freq_offset - x->expect_freq) <= 40, x->name, "uw only: uw frequency", d.freq_offset, x->expect_freq);
}

/* decision-directed loop: every setting is stable, ki below 2 kp + 1 is raised to it, and above 15 there is no
   integral term */
static void check_dd_loop(const tnd_m_burst_t *b, const expect_t *x, const int64_t *bias) {
  static const int shifts[8][2] = {{0, 0}, {8, 0}, {6, 13}, {4, 9}, {6, 3}, {8, 1}, {7, 1}, {7, 15}};
  static tnd_m_burst_t variant;
  static tnd_m_demod_t d;
  int errors[8], freq[8];
  for (int v = 0; v < 8; v++) {
    variant = *b;
    variant.set.cr_kp_shift = shifts[v][0];
    variant.set.cr_ki_shift = shifts[v][1];
    tnd_m_demod(&variant, bias, &d);
    errors[v] = bit_errors(&d, x);
    freq[v] = d.freq_offset;
  }
  printf("%-20s bit errors: loop off %d, kp 8 %d, kp 6 ki 13 %d, kp 4 ki 9 %d, kp 6 ki 3 %d\n", x->name, errors[0],
         errors[1], errors[2], errors[3], errors[4]);
  check(errors[1] <= errors[0] + errors[0] / 10 + 4, x->name, "dd loop kp 8 against off", errors[1], errors[0]);
  check(errors[2] <= errors[0] + errors[0] / 10 + 4, x->name, "dd loop reset values against off", errors[2],
        errors[0]);
  check(errors[3] <= errors[0] + errors[0] / 2, x->name, "dd loop kp 4 ki 9 stable", errors[3], errors[0]);
  check(errors[4] == errors[2] && freq[4] == freq[2], x->name, "dd loop kp 6 ki 3 used as 13", errors[4], errors[2]);
  check(freq[5] == freq[1] && errors[5] == errors[1], x->name, "dd loop kp 8 without integral", freq[5], freq[1]);
  check(freq[6] == freq[7] && errors[6] == errors[7], x->name, "dd loop kp 7 ki 1 used as 15", freq[6], freq[7]);
  check(freq[7] != freq[1], x->name, "dd loop kp 7 ki 15 moves dd_freq", freq[7], freq[1]);
}

/* notch bias: the quadratic of the notch's own entry at the middle of the cell of its 10-bit fraction, the sum of
   both notches divided by 4 with rounding, nothing from a released notch; the gain code of each engaged notch scales
   the proportional path, and the first strobe sits at twice the bias, moved by the uw peak fraction less the peak
   delay of the engaged notches and kept within the correlator's offsets */
static int64_t bias_entry(int e, int l, int q, int g) {
  return (int64_t)g << 38 | (int64_t)(q & 0xFFF) << 26 | (int64_t)(l & 0x1FFF) << 13 | (int64_t)(e & 0x1FFF);
}

static void check_bias(const tnd_m_burst_t *b, const expect_t *x) {
  static int64_t table[256];
  static tnd_m_burst_t with_notch;
  static int8_t sym_i[TND_M_MAX_SYMBOLS], sym_q[TND_M_MAX_SYMBOLS];
  static int32_t displacement[TND_M_MAX_SYMBOLS];
  int offset;
  memset(table, 0, sizeof table);
  /* entries 15, 16 and 112 of the generated table */
  table[15] = 0x08da182e1805;
  table[16] = 0x0925f1cf6005;
  table[32 * 3 + 16] = 0x013f1c2b7fff;
  with_notch = *b;
  with_notch.frac = 0;

  /* E -2043, L 368, Q 1670 at f 1023: u 2047, s 2046, -2043 + floor((753296 + 3416820 + 1024) / 2048) = -7,
     B = floor(-5 / 4); gain code 35 */
  with_notch.notch_state[0] = 0x100 | 15;
  with_notch.notch_frac[0] = 1023;
  with_notch.notch_state[1] = (3 << 6) | 16;
  with_notch.notch_frac[1] = 512;
  int bias = tnd_m_timing_bias(with_notch.notch_state, with_notch.notch_frac, table);
  int gain = tnd_m_timing_gain(with_notch.notch_state, table);
  check(bias == -2, x->name, "bias of one notch, second released", bias, -2);
  check(gain == 67, x->name, "gain, second notch released", gain, 67);
  int delay = tnd_m_timing_delay(with_notch.notch_state);
  check(delay == 202, x->name, "peak delay of ksel 0 bin 15", delay, 202);
  tnd_m_timing(&with_notch, table, sym_i, sym_q, &offset, displacement);
  check(displacement[0] == -4 - 4 * 202, x->name, "first strobe at twice the bias less the delay", displacement[0],
        -812);

  /* fraction 127 of a sample adds 2032, -128 takes 2048 */
  with_notch.frac = 127;
  tnd_m_timing(&with_notch, table, sym_i, sym_q, &offset, displacement);
  check(displacement[0] == -812 + 2032, x->name, "first strobe after the peak fraction", displacement[0], 1220);
  with_notch.frac = -128;
  tnd_m_timing(&with_notch, table, sym_i, sym_q, &offset, displacement);
  check(displacement[0] == -812 - 2048, x->name, "first strobe before the peak fraction", displacement[0], -2860);

  /* a start beyond either end of the offsets is held at the end */
  int saved_offset = with_notch.offset;
  with_notch.offset = -16;
  tnd_m_timing(&with_notch, table, sym_i, sym_q, &offset, displacement);
  check(displacement[0] == 0, x->name, "start held at the first offset", displacement[0], 0);
  with_notch.offset = 16;
  with_notch.frac = 0;
  with_notch.notch_state[0] = 0x100;
  with_notch.notch_frac[0] = 0;
  tnd_m_timing(&with_notch, table, sym_i, sym_q, &offset, displacement);
  check(displacement[0] == 0, x->name, "start held at the last offset", displacement[0], 0);
  with_notch.offset = saved_offset;
  with_notch.notch_state[0] = 0x100 | 15;
  with_notch.notch_frac[0] = 1023;

  /* bin 16 at f 0 gives 7, ksel 3 bin 16 at f 512 gives 158, B = floor(167 / 4); (68 x 36) >> 5 = 76 */
  with_notch.notch_state[0] = 0x100 | 16;
  with_notch.notch_frac[0] = 0;
  with_notch.notch_state[1] = 0x100 | (3 << 6) | 16;
  bias = tnd_m_timing_bias(with_notch.notch_state, with_notch.notch_frac, table);
  gain = tnd_m_timing_gain(with_notch.notch_state, table);
  check(bias == 41, x->name, "bias of two engaged notches", bias, 41);
  check(gain == 76, x->name, "gain of two engaged notches", gain, 76);

  /* least fields in bin 0, read by bin 63 at f 0 as bin 0 at f 1023: -1 + floor((-8384512 - 4190208 + 1024) / 2048)
     = -6141, B = floor(-6139 / 4) */
  table[32 * 1] = bias_entry(-1, -4096, -2048, 0);
  with_notch.notch_state[0] = 0x100 | (1 << 6) | 63;
  with_notch.notch_frac[0] = 0;
  with_notch.notch_state[1] = 0;
  bias = tnd_m_timing_bias(with_notch.notch_state, with_notch.notch_frac, table);
  tnd_m_timing(&with_notch, table, sym_i, sym_q, &offset, displacement);
  check(bias == -1535, x->name, "bias of the least entry", bias, -1535);
  delay = tnd_m_timing_delay(with_notch.notch_state);
  check(delay == -141, x->name, "peak delay of ksel 1 bin 63, as bin 0", delay, -141);
  check(displacement[0] == -3070 + 564, x->name, "first strobe below the start", displacement[0], -2506);

  /* greatest fields on both notches: 4095 + floor((8382465 + 4188162 + 1024) / 2048) = 10233 each, B = 5117 starts
     at 2 x 2047, and (287 x 287) >> 5 saturates at 511 */
  table[32 * 2 + 5] = bias_entry(4095, 4095, 2047, 255);
  table[32 * 3 + 9] = bias_entry(4095, 4095, 2047, 255);
  with_notch.notch_state[0] = 0x100 | (2 << 6) | 5;
  with_notch.notch_frac[0] = 1023;
  with_notch.notch_state[1] = 0x100 | (3 << 6) | 9;
  with_notch.notch_frac[1] = 1023;
  bias = tnd_m_timing_bias(with_notch.notch_state, with_notch.notch_frac, table);
  gain = tnd_m_timing_gain(with_notch.notch_state, table);
  tnd_m_timing(&with_notch, table, sym_i, sym_q, &offset, displacement);
  check(bias == 5117, x->name, "bias of the greatest entries", bias, 5117);
  check(gain == 511, x->name, "gain saturated", gain, 511);
  delay = tnd_m_timing_delay(with_notch.notch_state);
  check(delay == -60 - 16, x->name, "peak delay of two notches", delay, -76);
  check(displacement[0] == 4094 + 304, x->name, "start bias saturated", displacement[0], 4398);

  /* f 0 has u 1 and s 0: 100 + floor((-2000 + 1024) / 2048) = 99, B = floor(101 / 4) */
  table[32 * 2 + 5] = bias_entry(100, -2000, 1000, 16);
  with_notch.notch_frac[0] = 0;
  with_notch.notch_state[1] = 0;
  bias = tnd_m_timing_bias(with_notch.notch_state, with_notch.notch_frac, table);
  check(bias == 25, x->name, "bias at the first cell", bias, 25);
}

/* mean gardner error at fixed strobe offsets against the floating-point S-curve */
static void check_scurve(FILE *f) {
  int n_off, n;
  double offset[MAX_SCURVE], ref[MAX_SCURVE], mean[MAX_SCURVE];
  if (fscanf(f, "%d %d", &n_off, &n) != 2 || n_off > MAX_SCURVE) exit(2);
  for (int k = 0; k < n_off; k++)
    if (fscanf(f, "%lf %lf", &offset[k], &ref[k]) != 2) exit(2);
  int *xi = malloc(n * sizeof *xi), *xq = malloc(n * sizeof *xq);
  for (int k = 0; k < n; k++)
    if (fscanf(f, "%d %d", &xi[k], &xq[k]) != 2) exit(2);

  double fit_num = 0, fit_den = 0;
  for (int o = 0; o < n_off; o++) {
    double sum = 0;
    int count = 0, prev_i = 0, prev_q = 0;
    int symbols = (n - 40) / 2;
    for (int k = 0; k < symbols; k++) {
      int64_t p = (int64_t)(16 + 2 * k) * 4096 + (int64_t)lround(offset[o] * 2 * 4096);
      int64_t s = p >> 12;
      int mu = (int)(p & 4095);
      if (s < 2 || s + 2 >= n) continue;
      int yi = tnd_m_farrow(xi[s - 1], xi[s], xi[s + 1], xi[s + 2], mu);
      int yq = tnd_m_farrow(xq[s - 1], xq[s], xq[s + 1], xq[s + 2], mu);
      int mi = tnd_m_farrow(xi[s - 2], xi[s - 1], xi[s], xi[s + 1], mu);
      int mq = tnd_m_farrow(xq[s - 2], xq[s - 1], xq[s], xq[s + 1], mu);
      if (k >= 20) {
        sum += tnd_m_gardner(yi, yq, prev_i, prev_q, mi, mq);
        count++;
      }
      prev_i = yi;
      prev_q = yq;
    }
    mean[o] = sum / count;
    fit_num += mean[o] * ref[o];
    fit_den += ref[o] * ref[o];
  }

  /* the cubic interpolant flattens the curve near the sample points, by about a tenth at 0.05 symbol */
  double gain = fit_num / fit_den;
  check(gain > 0, "scurve", "scale to the float model", gain, 0);
  for (int o = 0; o < n_off; o++) {
    char what[64];
    snprintf(what, sizeof what, "mean error at %+.2f sym", offset[o]);
    double want = gain * ref[o];
    check(fabs(mean[o] - want) <= 0.15 * fabs(want) + 2.0 && (mean[o] > 0) == (offset[o] > 0), "scurve", what,
          mean[o], want);
  }
  free(xi);
  free(xq);
}

/* noise estimate from the totals, worked by hand from the carrier page */
static void check_noise_estimate(void) {
  static const struct {
    int64_t se, sq;
    int length_log2, noise_shift, noise_mant, esn0;
    const char *what;
  } cases[] = {
      {1000, 900, 4, 12, 15, 37, "pilot totals"},
      {1000, 900, 5, 12, 14, 38, "unique word totals"},
      {500, 600, 4, 6, 12, 111, "SQ above SE, Pn of 1"},
      {10000, 100, 4, 29, 6, -128, "SQ under the correction"},
      {(int64_t)1 << 27, 0, 4, 31, 15, -128, "clamp above"},
  };
  for (size_t k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    tnd_m_carrier_result_t e;
    tnd_m_noise_estimate(cases[k].se, cases[k].sq, cases[k].length_log2, &e);
    int ok = e.noise_shift == cases[k].noise_shift && e.noise_mant == cases[k].noise_mant && e.esn0 == cases[k].esn0;
    check(ok, "noise", cases[k].what, 16 * e.noise_shift + e.noise_mant + e.esn0 / 1000.0,
          16 * cases[k].noise_shift + cases[k].noise_mant + cases[k].esn0 / 1000.0);
    if (!ok)
      printf("noise                %s: shift %d mant %d esn0 %d\n", cases[k].what, e.noise_shift, e.noise_mant,
             e.esn0);
  }
}

/* demapper corners that need no channel */
static void check_demapper(void) {
  int8_t llr[4];
  int n = tnd_m_demap(0, 182, -181, 181, 0, 0, llr);
  check(n == 2 && llr[0] == -15 && llr[1] == 15 && llr[2] == 0 && llr[3] == 0, "demapper", "qpsk point, saturated",
        llr[0], -15);
  n = tnd_m_demap(3, 182, 181, -181, 0, 0, llr);
  check(n == 2 && llr[0] == 15 && llr[1] == -15, "demapper", "reserved code as qpsk", llr[1], -15);

  /* qpsk bit 0: d = 4 x 181 x i, scaled by 2^-(15 + shift) with NT[0] */
  n = tnd_m_demap(0, 182, 3, 0, 16, 0, llr);
  int64_t d = 4 * 181 * 3;
  int want = (int)tnd_m_sat(tnd_m_asr(d * 32768 + ((int64_t)1 << 30), 31), -15, 15);
  check(llr[0] == want && llr[1] == 0, "demapper", "qpsk small value", llr[0], want);

  int r1 = tnd_m_inner_radius(182);
  check(r1 == 90, "demapper", "inner radius 256/2.84", r1, 90);
  int r64 = tnd_m_inner_radius(10);
  check(r64 == 256, "demapper", "ring ratio below 64", r64, 256);

  /* every 16apsk and 8psk point decodes to its own label */
  static const int outer[3][2] = {{181, 181}, {247, 66}, {66, 247}};
  int bad = 0;
  for (int label = 0; label < 16; label++) {
    int sel = (label >> 2) & 3;
    int pi = sel == 3 ? 64 : outer[sel][0], pq = sel == 3 ? 64 : outer[sel][1];
    tnd_m_demap(2, 182, (label & 1) ? -pi : pi, (label & 2) ? -pq : pq, 10, 0, llr);
    for (int j = 0; j < 4; j++)
      if ((llr[j] < 0) != ((label >> j) & 1) || llr[j] == 0) bad++;
  }
  check(bad == 0, "demapper", "16apsk labels", bad, 0);
  bad = 0;
  for (int k = 0; k < 8; k++) {
    double a = k * 3.141592653589793 / 4;
    int label = k ^ (k >> 1);
    tnd_m_demap(1, 182, (int)lround(256 * cos(a)), (int)lround(256 * sin(a)), 10, 0, llr);
    for (int j = 0; j < 3; j++)
      if ((llr[j] < 0) != ((label >> j) & 1) || llr[j] == 0) bad++;
  }
  check(bad == 0, "demapper", "8psk labels", bad, 0);
}

int main(int argc, char **argv) {
  if (argc != 2) {
    fprintf(stderr, "usage: %s vectors.txt\n", argv[0]);
    return 2;
  }
  FILE *f = fopen(argv[1], "r");
  if (!f) {
    perror(argv[1]);
    return 2;
  }

  static int64_t no_bias[256];
  static tnd_m_burst_t burst;
  static expect_t expect;
  int bursts = 0, scurves = 0;
  char word[64];
  while (fscanf(f, "%63s", word) == 1) {
    if (strcmp(word, "burst") == 0) {
      if (!read_burst(f, &burst, &expect)) {
        fprintf(stderr, "vector file: bad burst after %d\n", bursts);
        return 2;
      }
      check_burst(&burst, &expect, no_bias);
      if (bursts == 0) {
        check_bias(&burst, &expect);
        check_uw_only(&burst, &expect, no_bias);
      }
      if (strncmp(expect.name, "qpsk_dd", 7) == 0) check_dd_loop(&burst, &expect, no_bias);
      bursts++;
    } else if (strcmp(word, "scurve") == 0) {
      check_scurve(f);
      scurves++;
    } else if (strcmp(word, "done") == 0) {
      break;
    } else {
      fprintf(stderr, "vector file: unknown line '%s'\n", word);
      return 2;
    }
  }
  fclose(f);
  if (strcmp(word, "done") != 0 || bursts == 0 || scurves == 0) {
    fprintf(stderr, "vector file incomplete: %d bursts, %d S-curves\n", bursts, scurves);
    return 2;
  }

  check_demapper();
  check_noise_estimate();
  printf("%d bursts, %d failures\n", bursts, failures);
  return failures ? 1 : 0;
}
