#include <stdlib.h>
#include <string.h>

#include "model_demod.h"

static void demod(const tnd_m_burst_t *burst, const int64_t bias_table[256], tnd_m_demod_t *out) {
  tnd_m_burst_t *clip = malloc(sizeof *clip);
  tnd_m_csym_t *sym = malloc(TND_M_MAX_SYMBOLS * sizeof *sym);
  if (!clip || !sym) abort();

  /* keep a malformed plan inside the arrays */
  *clip = *burst;
  if (clip->n_symbols < 0) clip->n_symbols = 0;
  if (clip->n_symbols > TND_M_MAX_SYMBOLS) clip->n_symbols = TND_M_MAX_SYMBOLS;
  if (clip->n_entries > TND_M_MAX_ENTRIES) clip->n_entries = TND_M_MAX_ENTRIES;
  if (clip->n_data < 0) clip->n_data = 0;
  if (clip->n_data > clip->n_symbols) clip->n_data = clip->n_symbols;

  out->n_symbols = clip->n_symbols;
  if (bias_table) tnd_m_timing(clip, bias_table, out->sym_i, out->sym_q, &out->timing_offset, NULL);
  out->n_csym = out->n_llr = 0;

  tnd_m_carrier_result_t cr;
  int n = tnd_m_carrier(clip, out->sym_i, out->sym_q, sym, &cr);
  out->esn0 = cr.esn0;
  out->freq_offset = cr.freq_offset;

  out->n_csym = n;
  for (int k = 0; k < n; k++) {
    int8_t llr[4];
    out->csym_i[k] = (int16_t)sym[k].i;
    out->csym_q[k] = (int16_t)sym[k].q;
    out->csym_shift[k] = (uint8_t)sym[k].noise_shift;
    out->csym_mant[k] = (uint8_t)sym[k].noise_mant;
    int n_bits = tnd_m_demap(clip->modulation, clip->set.ring_ratio, sym[k].i, sym[k].q, sym[k].noise_shift,
                             sym[k].noise_mant, llr);
    for (int j = 0; j < n_bits && out->n_llr < TND_M_MAX_BITS + 4; j++) out->llr[out->n_llr++] = llr[j];
  }

  free(sym);
  free(clip);
}

void tnd_m_demod(const tnd_m_burst_t *burst, const int64_t bias_table[256], tnd_m_demod_t *out) {
  memset(out, 0, sizeof *out);
  demod(burst, bias_table, out);
}

void tnd_m_demod_symbols(const tnd_m_burst_t *burst, tnd_m_demod_t *out) { demod(burst, NULL, out); }
