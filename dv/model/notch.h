#ifndef TND_NOTCH_H
#define TND_NOTCH_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TND_NOTCH_CARRIERS 32
#define TND_NOTCH_COUNT 2

typedef struct {
  uint32_t theta;
  int32_t zc, zs;
  int32_t rp_i, rp_q;
  int32_t kx_i, kx_q;
  int32_t zavg_i, zavg_q;
  uint32_t pout;
  int engaged;
  int hold;
} tnd_notch_t;

typedef struct {
  tnd_notch_t notch[TND_NOTCH_COUNT];
  int event;
  uint32_t in_pow;
} tnd_notch_ctx_t;

typedef struct {
  int notch_enable;
  int notch_ksel;
  int mu_shift;
  int conv_engage;
  int conv_release;
  int pwr_engage;
  int pwr_release;
  int hold;
} tnd_notch_cfg_t;

typedef struct {
  int out_i, out_q;
  int engaged;
  int engage_event;
  int state[TND_NOTCH_COUNT];
  int frac[TND_NOTCH_COUNT];
  int xf_i[TND_NOTCH_COUNT], xf_q[TND_NOTCH_COUNT];
} tnd_notch_out_t;

uint32_t tnd_fe_key(uint64_t value);
void tnd_sincos(int phase, int *cos_value, int *sin_value);
void tnd_notch_zero(uint32_t theta, int32_t *zc, int32_t *zs);
void tnd_notch_ctx_reset(tnd_notch_ctx_t *ctx);

/* one entry through the bank; in_power_key is o_s3_in_power of ingress */
tnd_notch_out_t tnd_notch_entry(tnd_notch_ctx_t *ctx, const tnd_notch_cfg_t *cfg, int token, int in_i, int in_q,
                                int in_power_key, int capture_open);

/* ingress input power: key of the estimate before this sample, then the update */
int tnd_fe_in_power(tnd_notch_ctx_t *ctx, int in_i, int in_q);

/* filter of one notch with a fixed zero: complex gain to a tone of freq cycles per sample */
void tnd_notch_response(int ksel, uint32_t theta, double freq, double amplitude, int samples, int settle,
                        double *gain_re, double *gain_im);

/* DPI form: 32 carrier contexts held in the model */
void tnd_notch_dpi_reset(void);
int tnd_notch_dpi_in_power(int carrier, int in_i, int in_q);
void tnd_notch_dpi_entry(int carrier, int token, int in_i, int in_q, int notch_enable, int notch_ksel, int mu_shift,
                         int conv_engage, int conv_release, int pwr_engage, int pwr_release, int hold,
                         int in_power_key, int capture_open, int *out_i, int *out_q, int *engaged, int *engage_event,
                         int *state0, int *state1);
int tnd_notch_dpi_zero(int carrier, int notch, int *zc, int *zs);
int tnd_notch_dpi_field(int carrier, int notch, int field);
int tnd_notch_check_zero_table(int ksel_count, double *worst_radius_error, double *worst_pole_radius);

#ifdef __cplusplus
}
#endif

#endif
