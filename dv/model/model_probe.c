#include "model_probe.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define JOBS 128
#define DEPTH 4
#define MAX_WORDS (TND_M_MAX_ENTRIES / 32 + 1)
#define TILES 256
#define MESSAGES 64

enum { UNIT_BUFFER, UNIT_CARRIER, UNIT_DEMAPPER, UNIT_DECODER };
static const char *unit_name[] = {"buffer (stored samples)", "carrier recovery (symbols)", "demapper (llrs)",
                                  "decoder (decisions)"};

/* one granted job: the design's values as they pass and, from the model's close on, the model's */
typedef struct {
  int carrier, bank, plan_idx;
  uint32_t slot;
  int job;

  int have_model, model_decodes;
  int n_entries;
  int8_t *ent_i, *ent_q;
  int n_csym;
  int16_t *csym[4];
  int n_llr;
  int8_t *llr;
  int code_n;
  uint8_t hd[64][64];

  int n_words;
  uint8_t *words;
  int n_sym;
  int16_t *sym[4];
  int n_rtl_llr;
  int8_t *rtl_llr;
  uint16_t tile[TILES];
  uint8_t tile_read[TILES];

  int rtl_no_decode, sym_done, llr_done, hd_done;
  int compared_words, compared_sym, compared_llr;
  int failed;
} instance_t;

static struct {
  int enabled;
  instance_t *fifo[JOBS][DEPTH];
  int depth[JOBS];
  instance_t *last[TND_M_CARRIERS];
  instance_t *decoding;
  int errors, bursts, orphans;
  long compared[4];
  char message[MESSAGES][320];
  int message_head, message_count;
  char current[320];
} probe;

static void say(const char *format, ...) {
  if (probe.message_count == MESSAGES) return;
  va_list args;
  va_start(args, format);
  int slot = (probe.message_head + probe.message_count++) % MESSAGES;
  vsnprintf(probe.message[slot], sizeof(probe.message[slot]), format, args);
  va_end(args);
}

static void release(instance_t *inst) {
  if (!inst) return;
  free(inst->ent_i);
  free(inst->ent_q);
  for (int k = 0; k < 4; k++) {
    free(inst->csym[k]);
    free(inst->sym[k]);
  }
  free(inst->llr);
  free(inst->words);
  free(inst->rtl_llr);
  free(inst);
}

static void *grab(size_t bytes) {
  void *p = calloc(1, bytes);
  if (!p) abort();
  return p;
}

/* the first difference of a burst is reported, later units of that burst are not compared again */
static void differ(instance_t *inst, int unit, int element, const char *what, long model, long rtl) {
  if (inst->failed) return;
  inst->failed = 1;
  probe.errors++;
  say("unit mismatch, %s: carrier %d plan %d bank %d slot 0x%08x job %d element %d %s model %ld rtl %ld",
      unit_name[unit], inst->carrier, inst->plan_idx, inst->bank, (unsigned)inst->slot, inst->job, element, what,
      model, rtl);
}

static void compare(instance_t *inst) {
  if (!inst->have_model || inst->failed) return;

  /* stored samples, I in the upper byte of each entry */
  for (; inst->compared_words < inst->n_words && !inst->failed; inst->compared_words++) {
    const uint8_t *word = &inst->words[64 * inst->compared_words];
    for (int e = 0; e < 32 && !inst->failed; e++) {
      int n = 32 * inst->compared_words + e;
      int rtl_i = (int8_t)word[2 * e + 1], rtl_q = (int8_t)word[2 * e];
      probe.compared[UNIT_BUFFER]++;
      if (n >= TND_M_MAX_ENTRIES) {
        differ(inst, UNIT_BUFFER, n, "entries past the capture", 0, 1);
      } else if (inst->ent_i[n] != rtl_i) {
        differ(inst, UNIT_BUFFER, n, "I", inst->ent_i[n], rtl_i);
      } else if (inst->ent_q[n] != rtl_q) {
        differ(inst, UNIT_BUFFER, n, "Q", inst->ent_q[n], rtl_q);
      }
    }
  }

  /* symbols towards the demapper with their noise scale */
  static const char *sym_field[4] = {"I", "Q", "noise_shift", "noise_mant"};
  for (; inst->compared_sym < inst->n_sym && !inst->failed; inst->compared_sym++) {
    int n = inst->compared_sym;
    if (n >= inst->n_csym) {
      differ(inst, UNIT_CARRIER, n, "symbols past the model's", inst->n_csym, n + 1);
      break;
    }
    probe.compared[UNIT_CARRIER]++;
    for (int f = 0; f < 4; f++)
      if (inst->csym[f][n] != inst->sym[f][n]) {
        differ(inst, UNIT_CARRIER, n, sym_field[f], inst->csym[f][n], inst->sym[f][n]);
        break;
      }
  }

  for (; inst->compared_llr < inst->n_rtl_llr && !inst->failed; inst->compared_llr++) {
    int n = inst->compared_llr;
    if (n >= inst->n_llr) {
      differ(inst, UNIT_DEMAPPER, n, "llrs past the model's", inst->n_llr, n + 1);
      break;
    }
    probe.compared[UNIT_DEMAPPER]++;
    if (inst->llr[n] != inst->rtl_llr[n]) differ(inst, UNIT_DEMAPPER, n, "llr", inst->llr[n], inst->rtl_llr[n]);
  }

  /* decision tiles, bit 4r + c for matrix position (4 tile_row + r, 4 tile_col + c) */
  for (int t = 0; t < TILES && !inst->failed; t++) {
    if (!inst->tile_read[t]) continue;
    inst->tile_read[t] = 0;
    int row = 4 * (t >> 4), col = 4 * (t & 15);
    if (row >= inst->code_n || col >= inst->code_n) {
      differ(inst, UNIT_DECODER, t * 16, "tile outside the code", inst->code_n, row > col ? row : col);
      break;
    }
    probe.compared[UNIT_DECODER] += 16;
    for (int b = 0; b < 16; b++) {
      int model = inst->hd[row + b / 4][col + b % 4], rtl = (inst->tile[t] >> b) & 1;
      if (model != rtl) {
        differ(inst, UNIT_DECODER, (row + b / 4) * inst->code_n + col + b % 4, "decision", model, rtl);
        break;
      }
    }
  }
}

static void drop_instance(int job, int index) {
  instance_t *inst = probe.fifo[job][index];
  for (int k = index; k + 1 < probe.depth[job]; k++) probe.fifo[job][k] = probe.fifo[job][k + 1];
  probe.depth[job]--;
  for (int c = 0; c < TND_M_CARRIERS; c++)
    if (probe.last[c] == inst) probe.last[c] = NULL;
  if (probe.decoding == inst) probe.decoding = NULL;
  release(inst);
}

/* a burst is done once the model has it and the design has sent everything the model expects of it */
static void retire_done(int job) {
  for (int k = 0; k < probe.depth[job];) {
    instance_t *inst = probe.fifo[job][k];
    int done = inst->have_model && (!inst->model_decodes || inst->rtl_no_decode || inst->failed || inst->hd_done);
    if (done && probe.last[inst->carrier] != inst) drop_instance(job, k);
    else k++;
  }
}

/* oldest burst of a job that can still take a stream of the design */
static instance_t *taker(int job, int stream) {
  for (int k = 0; k < probe.depth[job]; k++) {
    instance_t *inst = probe.fifo[job][k];
    int done = stream == 0 ? inst->sym_done : (stream == 1 ? inst->llr_done : inst->hd_done);
    if (done || inst->rtl_no_decode || (inst->have_model && !inst->model_decodes)) continue;
    return inst;
  }
  return NULL;
}

static void orphan(const char *what, int job) {
  probe.orphans++;
  probe.errors++;
  say("unit mismatch, %s of job %d with no burst of the model waiting for it", what, job);
}

void tnd_m_probe_reset(void) {
  for (int j = 0; j < JOBS; j++)
    while (probe.depth[j] > 0) drop_instance(j, 0);
  memset(probe.last, 0, sizeof(probe.last));
  probe.decoding = NULL;
}

void tnd_m_probe_grant(int job, int carrier, int bank, int plan_idx, uint32_t slot) {
  if (!probe.enabled) return;
  job &= JOBS - 1;
  if (probe.depth[job] == DEPTH) drop_instance(job, 0);
  instance_t *inst = grab(sizeof(*inst));
  inst->carrier = carrier & 31;
  inst->bank = bank;
  inst->plan_idx = plan_idx;
  inst->slot = slot;
  inst->job = job;
  inst->words = grab(64 * MAX_WORDS);
  for (int k = 0; k < 4; k++) inst->sym[k] = grab(sizeof(int16_t) * TND_M_MAX_SYMBOLS);
  inst->rtl_llr = grab(TND_M_MAX_BITS + 4);
  probe.fifo[job][probe.depth[job]++] = inst;
  instance_t *previous = probe.last[inst->carrier];
  probe.last[inst->carrier] = inst;
  if (previous) retire_done(previous->job);
  probe.bursts++;
}

void tnd_m_probe_close(int job, int aborted) {
  if (!probe.enabled) return;
  job &= JOBS - 1;
  if (!probe.depth[job]) return;
  instance_t *inst = probe.fifo[job][probe.depth[job] - 1];
  if (aborted) inst->rtl_no_decode = 1;
  retire_done(job);
}

void tnd_m_probe_report(int job, int detected) {
  if (!probe.enabled) return;
  job &= JOBS - 1;
  if (probe.depth[job] && !detected) probe.fifo[job][probe.depth[job] - 1]->rtl_no_decode = 1;
}

void tnd_m_probe_expect(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, const tnd_m_back_t *back) {
  if (!probe.enabled || burst->job < 0) return;
  int job = burst->job & (JOBS - 1);
  instance_t *inst = NULL;
  for (int k = 0; k < probe.depth[job] && !inst; k++)
    if (!probe.fifo[job][k]->have_model) inst = probe.fifo[job][k];
  if (!inst) return;

  inst->have_model = 1;
  inst->model_decodes = burst->status == 0 || burst->status == 1;
  int n = (burst->n_entries + 31) / 32 * 32;
  if (n > TND_M_MAX_ENTRIES) n = TND_M_MAX_ENTRIES;
  inst->n_entries = n;
  inst->ent_i = grab((size_t)n + 1);
  inst->ent_q = grab((size_t)n + 1);
  memcpy(inst->ent_i, burst->ent_i, (size_t)n);
  memcpy(inst->ent_q, burst->ent_q, (size_t)n);
  if (inst->model_decodes) {
    inst->n_csym = demod->n_csym;
    for (int k = 0; k < 4; k++) inst->csym[k] = grab(sizeof(int16_t) * ((size_t)demod->n_csym + 1));
    for (int s = 0; s < demod->n_csym; s++) {
      inst->csym[0][s] = demod->csym_i[s];
      inst->csym[1][s] = demod->csym_q[s];
      inst->csym[2][s] = demod->csym_shift[s];
      inst->csym[3][s] = demod->csym_mant[s];
    }
    inst->n_llr = demod->n_llr;
    inst->llr = grab((size_t)demod->n_llr + 1);
    memcpy(inst->llr, demod->llr, (size_t)demod->n_llr);
    inst->code_n = back->n;
    memcpy(inst->hd, back->hd, sizeof(inst->hd));
  }
  compare(inst);
  retire_done(job);
}

/* DPI */

void tnd_unit_enable(int on) { probe.enabled = on; }

void tnd_unit_word(int carrier, const uint32_t *data) {
  if (!probe.enabled) return;
  instance_t *inst = probe.last[carrier & 31];
  if (!inst) {
    orphan("buffer word", -1);
    return;
  }
  if (inst->n_words == MAX_WORDS) return;
  uint8_t *word = &inst->words[64 * inst->n_words++];
  for (int b = 0; b < 64; b++) word[b] = (uint8_t)(data[b / 4] >> (8 * (b % 4)));
  compare(inst);
}

void tnd_unit_symbol(int job, int i, int q, int noise_shift, int noise_mant, int last) {
  if (!probe.enabled) return;
  instance_t *inst = taker(job & (JOBS - 1), 0);
  if (!inst) {
    orphan("carrier recovery symbol", job);
    return;
  }
  if (inst->n_sym < TND_M_MAX_SYMBOLS) {
    inst->sym[0][inst->n_sym] = (int16_t)i;
    inst->sym[1][inst->n_sym] = (int16_t)q;
    inst->sym[2][inst->n_sym] = (int16_t)noise_shift;
    inst->sym[3][inst->n_sym] = (int16_t)noise_mant;
    inst->n_sym++;
  }
  compare(inst);
  if (last) {
    inst->sym_done = 1;
    if (inst->have_model && inst->n_sym != inst->n_csym)
      differ(inst, UNIT_CARRIER, inst->n_sym, "symbol count", inst->n_csym, inst->n_sym);
  }
}

void tnd_unit_llr(int job, int n_bits, int llrs, int last) {
  if (!probe.enabled) return;
  instance_t *inst = taker(job & (JOBS - 1), 1);
  if (!inst) {
    orphan("demapper llr beat", job);
    return;
  }
  for (int b = 0; b < n_bits && b < 4 && inst->n_rtl_llr < TND_M_MAX_BITS + 4; b++)
    inst->rtl_llr[inst->n_rtl_llr++] = (int8_t)((((llrs >> (5 * b)) & 31) ^ 16) - 16);
  compare(inst);
  if (last) {
    inst->llr_done = 1;
    if (inst->have_model && inst->n_rtl_llr != inst->n_llr)
      differ(inst, UNIT_DEMAPPER, inst->n_rtl_llr, "llr count", inst->n_llr, inst->n_rtl_llr);
  }
}

void tnd_unit_done(int job) {
  if (!probe.enabled) return;
  probe.decoding = taker(job & (JOBS - 1), 2);
  if (!probe.decoding) orphan("decoder result", job);
}

void tnd_unit_tile(int addr, int bits) {
  if (!probe.enabled || !probe.decoding) return;
  probe.decoding->tile[addr & (TILES - 1)] = (uint16_t)bits;
  probe.decoding->tile_read[addr & (TILES - 1)] = 1;
  compare(probe.decoding);
}

void tnd_unit_release(void) {
  if (!probe.enabled || !probe.decoding) return;
  instance_t *inst = probe.decoding;
  inst->hd_done = 1;
  probe.decoding = NULL;
  compare(inst);
  retire_done(inst->job);
}

int tnd_unit_errors(void) { return probe.errors; }

int tnd_unit_bursts(void) { return probe.bursts; }

int tnd_unit_compared(int unit) { return unit >= 0 && unit < 4 ? (int)probe.compared[unit] : 0; }

const char *tnd_unit_message(void) {
  if (!probe.message_count) return "";
  snprintf(probe.current, sizeof(probe.current), "%s", probe.message[probe.message_head]);
  probe.message_head = (probe.message_head + 1) % MESSAGES;
  probe.message_count--;
  return probe.current;
}
