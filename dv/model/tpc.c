#include "tpc.h"

#include <string.h>

#define N_LRP 4
#define N_PATTERNS 16

typedef struct {
  int n_full;
  int n_hamming;
  int m;
  int column[TND_TPC_MAX_N];
  int error_at[TND_TPC_MAX_N];
} code_t;

static int clamp(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

static int floor_shift(int v, int s) { return v >= 0 ? v >> s : -((-v + (1 << s) - 1) >> s); }

/* column j of the hamming part is x^(n-1-j) mod g(x) */
static void code_init(code_t *code, int long_code) {
  int generator = long_code ? 0x43 : 0x25;
  code->m = long_code ? 6 : 5;
  code->n_full = 1 << code->m;
  code->n_hamming = code->n_full - 1;
  int power = 1;
  memset(code->error_at, -1, sizeof(code->error_at));
  for (int e = 0; e < code->n_hamming; e++) {
    int j = code->n_hamming - 1 - e;
    code->column[j] = power;
    code->error_at[power] = j;
    power <<= 1;
    if (power & code->n_full) power ^= generator;
  }
}

int tnd_tpc_is_codeword(int long_code, const uint8_t *bits, int stride) {
  code_t code;
  code_init(&code, long_code);
  int syndrome = 0;
  int parity = 0;
  for (int j = 0; j < code.n_full; j++) {
    if (!bits[j * stride]) continue;
    if (j < code.n_hamming) syndrome ^= code.column[j];
    parity ^= 1;
  }
  return syndrome == 0 && parity == 0;
}

/* one row or column: rin in, extrinsic and decision out */
static void siso(const code_t *code, const int *rin, int beta, int *w, uint8_t *decision) {
  int n = code->n_full;
  int hard[TND_TPC_MAX_N];
  int rel[TND_TPC_MAX_N];
  int syndrome = 0;
  int parity = 0;
  for (int j = 0; j < n; j++) {
    hard[j] = rin[j] < 0;
    rel[j] = rin[j] < 0 ? -rin[j] : rin[j];
    if (hard[j] && j < code->n_hamming) syndrome ^= code->column[j];
    parity ^= hard[j];
  }

  /* least reliable positions, ties by position */
  int lrp[N_LRP];
  int taken[TND_TPC_MAX_N] = {0};
  for (int i = 0; i < N_LRP; i++) {
    int best = -1;
    for (int j = 0; j < n; j++)
      if (!taken[j] && (best < 0 || rel[j] < rel[best])) best = j;
    lrp[i] = best;
    taken[best] = 1;
  }

  /* candidates as flip sets */
  uint64_t flips[N_PATTERNS];
  int metric[N_PATTERNS];
  for (int t = 0; t < N_PATTERNS; t++) {
    uint64_t set = 0;
    int s = syndrome;
    int p = parity;
    for (int i = 0; i < N_LRP; i++) {
      if (!((t >> i) & 1)) continue;
      set ^= 1ull << lrp[i];
      if (lrp[i] < code->n_hamming) s ^= code->column[lrp[i]];
      p ^= 1;
    }
    if (s) {
      set ^= 1ull << code->error_at[s];
      p ^= 1;
    }
    if (p) set ^= 1ull << (n - 1);
    flips[t] = set;
    metric[t] = 0;
    for (int j = 0; j < n; j++)
      if ((set >> j) & 1) metric[t] += rel[j];
  }

  int best = 0;
  for (int t = 1; t < N_PATTERNS; t++)
    if (metric[t] < metric[best]) best = t;

  for (int j = 0; j < n; j++) {
    int d_bit = hard[j] ^ (int)((flips[best] >> j) & 1);
    int sign = d_bit ? -1 : 1;
    int competitor = -1;
    for (int t = 0; t < N_PATTERNS; t++)
      if ((((flips[t] ^ flips[best]) >> j) & 1) && (competitor < 0 || metric[t] < competitor))
        competitor = metric[t];
    if (competitor >= 0)
      w[j] = clamp(sign * (competitor - metric[best]) - rin[j], -31, 31);
    else
      w[j] = sign * (beta > 31 ? 31 : beta);
    decision[j] = (uint8_t)d_bit;
  }
}

static int all_codewords(const code_t *code, uint8_t hd[][TND_TPC_MAX_N]) {
  int n = code->n_full;
  for (int v = 0; v < n; v++) {
    int row_s = 0, row_p = 0, col_s = 0, col_p = 0;
    for (int j = 0; j < n; j++) {
      if (hd[v][j]) {
        row_p ^= 1;
        if (j < code->n_hamming) row_s ^= code->column[j];
      }
      if (hd[j][v]) {
        col_p ^= 1;
        if (j < code->n_hamming) col_s ^= code->column[j];
      }
    }
    if (row_s || row_p || col_s || col_p) return 0;
  }
  return 1;
}

tnd_tpc_result_t tnd_tpc_decode(const tnd_tpc_cfg_t *cfg, const int8_t llr[][TND_TPC_MAX_N],
                                uint8_t hd[][TND_TPC_MAX_N]) {
  static int w[TND_TPC_MAX_N][TND_TPC_MAX_N];
  static int w_next[TND_TPC_MAX_N][TND_TPC_MAX_N];
  code_t code;
  code_init(&code, cfg->long_code);
  int n = code.n_full;
  int iterations = cfg->max_iter < 1 ? 1 : (cfg->max_iter > 4 ? 4 : cfg->max_iter);
  tnd_tpc_result_t result = {0, 0};
  memset(w, 0, sizeof(w));

  for (int h = 0; h < 2 * iterations; h++) {
    int column_pass = h & 1;
    for (int v = 0; v < n; v++) {
      int rin[TND_TPC_MAX_N];
      int out[TND_TPC_MAX_N];
      uint8_t decision[TND_TPC_MAX_N];
      for (int j = 0; j < n; j++) {
        int r = column_pass ? j : v;
        int c = column_pass ? v : j;
        int value = llr[r][c];
        if (h > 0) {
          int magnitude = w[r][c] < 0 ? -w[r][c] : w[r][c];
          int q = floor_shift(cfg->alpha[h] * magnitude + 16, 5);
          int scaled = w[r][c] > 0 ? q : (w[r][c] < 0 ? -q : 0);
          value = clamp(value + scaled, -31, 31);
        }
        rin[j] = value;
      }
      siso(&code, rin, cfg->beta[h], out, decision);
      for (int j = 0; j < n; j++) {
        int r = column_pass ? j : v;
        int c = column_pass ? v : j;
        w_next[r][c] = out[j];
        hd[r][c] = decision[j];
      }
    }
    memcpy(w, w_next, sizeof(w));
    result.half_iterations = h + 1;
    result.iterations = h / 2 + 1;
    if (cfg->early_stop && all_codewords(&code, hd)) break;
  }
  return result;
}

int tnd_tpc_decode_flat(int long_code, int max_iter, int early_stop, const int *alpha, const int *beta,
                        const int8_t *llr, uint8_t *hd) {
  static int8_t in[TND_TPC_MAX_N][TND_TPC_MAX_N];
  static uint8_t out[TND_TPC_MAX_N][TND_TPC_MAX_N];
  tnd_tpc_cfg_t cfg;
  int n = long_code ? 64 : 32;
  cfg.long_code = long_code;
  cfg.max_iter = max_iter;
  cfg.early_stop = early_stop;
  for (int h = 0; h < TND_TPC_HALF_ITERATIONS; h++) {
    cfg.alpha[h] = alpha[h];
    cfg.beta[h] = beta[h];
  }
  for (int r = 0; r < n; r++)
    for (int c = 0; c < n; c++) in[r][c] = llr[r * n + c];
  tnd_tpc_result_t result = tnd_tpc_decode(&cfg, (const int8_t(*)[TND_TPC_MAX_N])in, out);
  for (int r = 0; r < n; r++)
    for (int c = 0; c < n; c++) hd[r * n + c] = out[r][c];
  return result.iterations;
}

static int8_t dpi_llr[TND_TPC_MAX_N][TND_TPC_MAX_N];
static uint8_t dpi_hd[TND_TPC_MAX_N][TND_TPC_MAX_N];
static int dpi_half_iterations;

void tnd_tpc_dpi_set_llr(int row, int col, int value) { dpi_llr[row][col] = (int8_t)value; }

int tnd_tpc_dpi_decode(int long_code, int max_iter, int early_stop, int64_t alpha, int64_t beta) {
  tnd_tpc_cfg_t cfg;
  cfg.long_code = long_code;
  cfg.max_iter = max_iter;
  cfg.early_stop = early_stop;
  for (int h = 0; h < TND_TPC_HALF_ITERATIONS; h++) {
    cfg.alpha[h] = (int)((alpha >> (6 * h)) & 63);
    cfg.beta[h] = (int)((beta >> (6 * h)) & 63);
  }
  tnd_tpc_result_t result = tnd_tpc_decode(&cfg, (const int8_t(*)[TND_TPC_MAX_N])dpi_llr, dpi_hd);
  dpi_half_iterations = result.half_iterations;
  return result.iterations;
}

int tnd_tpc_dpi_half_iterations(void) { return dpi_half_iterations; }

int tnd_tpc_dpi_hd(int row, int col) { return dpi_hd[row][col]; }
