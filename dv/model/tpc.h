#ifndef TND_TPC_H
#define TND_TPC_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TND_TPC_MAX_N 64
#define TND_TPC_HALF_ITERATIONS 8

typedef struct {
  int long_code;
  int max_iter;
  int early_stop;
  int alpha[TND_TPC_HALF_ITERATIONS];
  int beta[TND_TPC_HALF_ITERATIONS];
} tnd_tpc_cfg_t;

typedef struct {
  int iterations;
  int half_iterations;
} tnd_tpc_result_t;

/* llr and hd are N x N, row-major, row stride TND_TPC_MAX_N */
tnd_tpc_result_t tnd_tpc_decode(const tnd_tpc_cfg_t *cfg, const int8_t llr[][TND_TPC_MAX_N],
                                uint8_t hd[][TND_TPC_MAX_N]);

/* flat form for ctypes: llr and hd are n x n row-major with stride n */
int tnd_tpc_decode_flat(int long_code, int max_iter, int early_stop, const int *alpha, const int *beta,
                        const int8_t *llr, uint8_t *hd);

/* DPI form: one codeword held in the model */
void tnd_tpc_dpi_set_llr(int row, int col, int value);
int tnd_tpc_dpi_decode(int long_code, int max_iter, int early_stop, int64_t alpha, int64_t beta);
int tnd_tpc_dpi_hd(int row, int col);
int tnd_tpc_dpi_half_iterations(void);

int tnd_tpc_is_codeword(int long_code, const uint8_t *bits, int stride);

#ifdef __cplusplus
}
#endif

#endif
