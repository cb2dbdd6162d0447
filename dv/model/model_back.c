#define _POSIX_C_SOURCE 200809L

#include <stdio.h>
#include <string.h>
#include <sys/stat.h>

#include "tnd_model.h"
#include "tpc.h"

#define STATUS_DECODED 0
#define STATUS_CRC_FAIL 1
#define HDR_MAGIC 0xA5u
#define KNOWN_LLR 15
#define CRC_POLY 0xEDB88320u

static tnd_m_back_t last;
static char dump_dir[1024];
static long dump_count;

static int bit_reverse(int value, int bits) {
  int out = 0;
  for (int b = 0; b < bits; b++)
    if ((value >> b) & 1) out |= 1 << (bits - 1 - b);
  return out;
}

static int llr5(int value) { return ((value & 31) ^ 16) - 16; }

static uint64_t field(uint64_t value, int low, int width) {
  return (value & ((1ull << width) - 1)) << low;
}

int tnd_m_interleave(int long_code, int short_rows, int short_cols, int16_t *position) {
  int n = long_code ? 64 : 32;
  int tiles = n / 4;
  int bits = long_code ? 8 : 6;
  int count = 0;
  for (int i = 0; i < tiles * tiles; i++) {
    int t = bit_reverse(i, bits);
    for (int j = 0; j < 16; j++) {
      int r = j % 4;
      int c = (j / 4 + r) % 4;
      int row = 4 * (t / tiles) + r;
      int col = 4 * (t % tiles) + c;
      if (row < short_rows || col < short_cols) continue;
      position[count++] = (int16_t)(row * TND_TPC_MAX_N + col);
    }
  }
  return count;
}

uint32_t tnd_m_crc32(const uint8_t *bits, int n) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int k = 0; k < n; k++) {
    uint32_t feedback = (crc ^ bits[k]) & 1;
    crc >>= 1;
    if (feedback) crc ^= CRC_POLY;
  }
  return crc ^ 0xFFFFFFFFu;
}

static void assemble(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, tnd_m_back_t *back) {
  const tnd_m_settings_t *set = &burst->set;
  int16_t position[TND_M_MAX_BITS];
  back->n = set->long_code ? 64 : 32;
  back->k = set->long_code ? 57 : 26;
  memset(back->llr, 0, sizeof(back->llr));
  for (int r = 0; r < back->n; r++)
    for (int c = 0; c < back->n; c++)
      if (r < set->short_rows || c < set->short_cols) back->llr[r][c] = KNOWN_LLR;

  /* llrs past the last position are symbol padding, missing ones stay 0 */
  back->n_coded = tnd_m_interleave(set->long_code, set->short_rows, set->short_cols, position);
  int n_llr = demod ? demod->n_llr : 0;
  for (int b = 0; b < back->n_coded && b < n_llr; b++)
    back->llr[position[b] / TND_TPC_MAX_N][position[b] % TND_TPC_MAX_N] = (int8_t)llr5(demod->llr[b]);
}

static void decode(const tnd_m_burst_t *burst, tnd_m_back_t *back) {
  const tnd_m_settings_t *set = &burst->set;
  tnd_tpc_cfg_t cfg;
  cfg.long_code = set->long_code;
  cfg.max_iter = set->max_iter;
  cfg.early_stop = set->early_stop;
  for (int h = 0; h < TND_TPC_HALF_ITERATIONS; h++) {
    cfg.alpha[h] = set->alpha[h] & 63;
    cfg.beta[h] = set->beta[h] & 63;
  }
  tnd_tpc_result_t result = tnd_tpc_decode(&cfg, (const int8_t(*)[TND_TPC_MAX_N])back->llr, back->hd);
  back->iterations = result.iterations;

  /* info block row by row, payload first and crc field last */
  back->n_info = 0;
  for (int r = set->short_rows; r < back->k; r++)
    for (int c = set->short_cols; c < back->k; c++) back->info[back->n_info++] = back->hd[r][c];
  back->n_payload = back->n_info - 32;
  back->crc_ok = 0;
  back->crc = 0;
  if (back->n_payload <= 0) {
    back->n_payload = 0;
    return;
  }
  back->crc = tnd_m_crc32(back->info, back->n_payload);
  back->crc_ok = 1;
  for (int b = 0; b < 32; b++)
    if (back->info[back->n_payload + b] != ((back->crc >> b) & 1)) back->crc_ok = 0;
}

static void pack_payload(const tnd_m_back_t *back, tnd_m_record_t *rec) {
  int n_bytes = (back->n_payload + 7) / 8;
  rec->n_beats = (n_bytes + 7) / 8;
  memset(rec->beat, 0, sizeof(rec->beat));
  for (int b = 0; b < back->n_payload; b++)
    if (back->info[b]) rec->beat[b / 64] |= 1ull << (b % 64);
  int tail = n_bytes % 8;
  rec->last_keep = (uint8_t)(tail ? (1u << tail) - 1 : 0xFFu);
}

static void build_header(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, const tnd_m_back_t *back,
                         int status, tnd_m_record_t *rec) {
  int decoded = status == STATUS_DECODED || status == STATUS_CRC_FAIL;
  int payload_bytes = status == STATUS_DECODED ? (back->n_payload + 7) / 8 : 0;
  int timing_offset = decoded && demod ? demod->timing_offset : 0;
  int freq_offset = decoded && demod ? demod->freq_offset : 0;
  int esn0 = decoded && demod ? demod->esn0 : 0;

  rec->hdr[0] = field((uint64_t)burst->carrier, 0, 5) | field((uint64_t)burst->plan_idx, 8, 8) |
                field((uint64_t)burst->bank, 16, 1) | field((uint64_t)burst->modulation, 17, 2) |
                field((uint64_t)burst->code, 19, 3) | field((uint64_t)burst->uw, 22, 2) |
                field((uint64_t)status, 24, 3) | field((uint64_t)(decoded ? 0 : burst->cause), 28, 4) |
                field((uint64_t)(decoded ? back->iterations : 0), 32, 3) |
                field((uint64_t)(decoded ? back->crc_ok : 0), 35, 1) | field((uint64_t)burst->step, 36, 1) |
                field((uint64_t)burst->spacing, 37, 1) | field((uint64_t)burst->sbe, 38, 1) |
                field((uint64_t)burst->dbe, 39, 1) |
                field((uint64_t)payload_bytes, 44, 12) |
                field(HDR_MAGIC, 56, 8);
  rec->hdr[1] = field(burst->slot, 0, 32);
  rec->hdr[2] = field((uint64_t)timing_offset, 0, 16) | field((uint64_t)freq_offset, 16, 16) |
                field((uint64_t)esn0, 32, 8) | field((uint64_t)burst->gain, 40, 8);
  rec->hdr[3] = field((uint64_t)burst->notch_state[0], 0, 9) | field((uint64_t)burst->notch_state[1], 16, 9);
}

void tnd_m_back(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, tnd_m_record_t *rec) {
  tnd_m_back_flipped(burst, demod, NULL, 0, rec);
}

void tnd_m_back_flipped(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, const int *flips, int n_flips,
                        tnd_m_record_t *rec) {
  memset(rec, 0, sizeof(*rec));
  rec->carrier = burst->carrier;
  rec->last_keep = 0xFF;
  memset(&last, 0, sizeof(last));

  /* not detected and dropped bursts end here with the front end's status and cause */
  int status = burst->status;
  if (status == STATUS_DECODED || status == STATUS_CRC_FAIL) {
    assemble(burst, demod, &last);
    for (int k = 0; k < n_flips; k++) {
      int position = flips[k] / 5, r = position / TND_TPC_MAX_N, c = position % TND_TPC_MAX_N;
      last.llr[r][c] = (int8_t)llr5(last.llr[r][c] ^ (1 << (flips[k] % 5)));
    }
    decode(burst, &last);
    last.decoded = 1;
    status = last.crc_ok ? STATUS_DECODED : STATUS_CRC_FAIL;
    if (status == STATUS_DECODED) pack_payload(&last, rec);
  }
  build_header(burst, demod, &last, status, rec);

  if (dump_dir[0]) tnd_m_dump(burst, demod, rec);
}

const tnd_m_back_t *tnd_m_back_last(void) { return &last; }

void tnd_model_dump_dir(const char *dir) {
  snprintf(dump_dir, sizeof(dump_dir), "%s", dir ? dir : "");
  dump_count = 0;
  if (dump_dir[0]) mkdir(dump_dir, 0777);
}

static void dump_pairs(FILE *f, const char *name, int n, const int8_t *i, const int8_t *q) {
  fprintf(f, "%s %d\n", name, n);
  for (int k = 0; k < n; k++) fprintf(f, "%d %d\n", i[k], q[k]);
}

static void dump_matrix(FILE *f, const char *name, int n, const void *matrix, int is_llr) {
  fprintf(f, "%s %d\n", name, n);
  for (int r = 0; r < n; r++) {
    for (int c = 0; c < n; c++) {
      int value = is_llr ? ((const int8_t(*)[TND_TPC_MAX_N])matrix)[r][c]
                         : ((const uint8_t(*)[TND_TPC_MAX_N])matrix)[r][c];
      fprintf(f, c ? " %d" : "%d", value);
    }
    fprintf(f, "\n");
  }
}

void tnd_m_dump(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, const tnd_m_record_t *rec) {
  char path[1200];
  if (!dump_dir[0]) return;
  snprintf(path, sizeof(path), "%s/%05ld_c%02d_b%d_p%03d_s%08x.txt", dump_dir, dump_count++, burst->carrier,
           burst->bank, burst->plan_idx, (unsigned)burst->slot);
  FILE *f = fopen(path, "w");
  if (!f) {
    fprintf(stderr, "model: cannot write %s\n", path);
    return;
  }

  /* plan and front end */
  fprintf(f, "plan carrier %d bank %d plan_idx %d slot %08x start %d length %d modulation %d code %d uw %d\n",
          burst->carrier, burst->bank, burst->plan_idx, (unsigned)burst->slot, burst->start, burst->length,
          burst->modulation, burst->code, burst->uw);
  fprintf(f, "format n_data %d n_symbols %d long_code %d short_rows %d short_cols %d\n", burst->n_data,
          burst->n_symbols, burst->set.long_code, burst->set.short_rows, burst->set.short_cols);
  fprintf(f, "settings tr %d %d tr2 %d %d cr %d %d ring_ratio %d max_iter %d early_stop %d\n",
          burst->set.tr_kp_shift, burst->set.tr_ki_shift, burst->set.tr_kp2_shift, burst->set.tr_ki2_shift,
          burst->set.cr_kp_shift, burst->set.cr_ki_shift, burst->set.ring_ratio,
          burst->set.max_iter, burst->set.early_stop);
  fprintf(f, "front status %d cause %d spacing %d step %d step_entry %d gain %d notch %03x %03x frac %d %d\n",
          burst->status, burst->cause, burst->spacing, burst->step, burst->step_entry, burst->gain,
          burst->notch_state[0], burst->notch_state[1], burst->notch_frac[0], burst->notch_frac[1]);
  fprintf(f, "detector detected %d offset %d coarse_freq %d\n", burst->detected, burst->offset,
          burst->coarse_freq);
  dump_pairs(f, "entries", burst->n_entries, burst->ent_i, burst->ent_q);

  /* timing, carrier recovery and demapper */
  if (demod) {
    dump_pairs(f, "symbols", demod->n_symbols, demod->sym_i, demod->sym_q);
    fprintf(f, "demod timing_offset %d freq_offset %d esn0 %d\n", demod->timing_offset, demod->freq_offset,
            demod->esn0);
    fprintf(f, "llr %d\n", demod->n_llr);
    for (int k = 0; k < demod->n_llr; k++) fprintf(f, (k % 32 == 31 || k == demod->n_llr - 1) ? "%d\n" : "%d ",
                                                   demod->llr[k]);
  }

  /* assembly, decoder and egress */
  if (last.decoded) {
    dump_matrix(f, "assembled", last.n, last.llr, 1);
    fprintf(f, "decoder iterations %d\n", last.iterations);
    dump_matrix(f, "decisions", last.n, last.hd, 0);
    fprintf(f, "info %d\n", last.n_info);
    for (int k = 0; k < last.n_info; k++) fprintf(f, (k % 64 == 63 || k == last.n_info - 1) ? "%d\n" : "%d",
                                                  last.info[k]);
    fprintf(f, "crc computed %08x ok %d\n", (unsigned)last.crc, last.crc_ok);
  }
  fprintf(f, "header %016llx %016llx %016llx %016llx\n", (unsigned long long)rec->hdr[0],
          (unsigned long long)rec->hdr[1], (unsigned long long)rec->hdr[2], (unsigned long long)rec->hdr[3]);
  fprintf(f, "payload %d keep %02x\n", rec->n_beats, rec->last_keep);
  for (int k = 0; k < rec->n_beats; k++) fprintf(f, "%016llx\n", (unsigned long long)rec->beat[k]);
  fclose(f);
}
