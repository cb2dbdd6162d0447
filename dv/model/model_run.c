#define _POSIX_C_SOURCE 200809L

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model_top.h"

#define MAX_PLAN 256
#define APB_CYCLES 3
#define SLOT_FIRST 0x1001u

/* the traffic tests' planned bursts, for the checks */
#define MAX_PAYLOAD 1024

typedef struct {
  int carrier, start, length, modulation, code, uw, n_bytes;
  uint8_t payload[MAX_PAYLOAD];
} planned_t;

typedef struct {
  planned_t plan[MAX_PLAN];
  int n_plan;
  uint32_t code[8];
  uint64_t uw_lo[4], uw_hi[4];
  uint64_t ccfg[TND_M_CARRIERS];
  int shift[TND_M_CARRIERS];
  int have_shift[TND_M_CARRIERS];
} case_t;

typedef struct {
  tnd_m_model_t *model;
  FILE *trace_out;
  int64_t cycle;
  int tr_kp, tr_ki, tr_kp2, tr_ki2;
  const char *bias_path;
} feed_t;

static void feed_write(feed_t *feed, uint32_t addr, uint32_t data) {
  feed->cycle += APB_CYCLES;
  if (feed->trace_out) fprintf(feed->trace_out, "w %" PRId64 " %x %x f\n", feed->cycle, addr, data);
  tnd_m_model_write(feed->model, feed->cycle, addr, data, 0xF);
}

static void feed_table(feed_t *feed, int table, int entry, uint64_t value) {
  uint32_t addr = 0x4000u + (uint32_t)table * 0x800u + (uint32_t)entry * 8u;
  feed_write(feed, addr + 4, (uint32_t)(value >> 32));
  feed_write(feed, addr, (uint32_t)value);
}

static void feed_tick(feed_t *feed, uint32_t slot) {
  if (feed->trace_out) fprintf(feed->trace_out, "t %" PRId64 " %x\n", feed->cycle, slot);
  tnd_m_model_tick(feed->model, feed->cycle, slot);
}

static int read_case(const char *dir, case_t *cs) {
  char path[4096], line[65536];
  snprintf(path, sizeof(path), "%s/plan.txt", dir);
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "model_run: cannot open %s\n", path);
    return 0;
  }
  memset(cs, 0, sizeof(*cs));
  for (int c = 0; c < TND_M_CARRIERS; c++) cs->ccfg[c] = 1 | (7 << 7) | (32 << 11) | (90 << 19);
  int ended = 0;
  while (fgets(line, sizeof(line), f)) {
    char kind[16];
    if (sscanf(line, "%15s", kind) != 1) continue;
    int idx, a, b, c;
    if (!strcmp(kind, "code") && sscanf(line, "code %d %d %d %d", &idx, &a, &b, &c) == 4) {
      cs->code[idx & 7] = (uint32_t)((a & 1) << 12 | (b & 63) << 6 | (c & 63));
    } else if (!strcmp(kind, "uw")) {
      char hex[64];
      if (sscanf(line, "uw %d %63s", &idx, hex) != 2 || strlen(hex) != 32) goto bad;
      cs->uw_lo[idx & 3] = strtoull(hex + 16, NULL, 16);
      hex[16] = 0;
      cs->uw_hi[idx & 3] = strtoull(hex, NULL, 16);
    } else if (!strcmp(kind, "ccfg")) {
      char hex[64];
      if (sscanf(line, "ccfg %d %63s", &idx, hex) != 2) goto bad;
      cs->ccfg[idx & 31] = strtoull(hex, NULL, 16);
    } else if (!strcmp(kind, "shift") && sscanf(line, "shift %d %d", &idx, &a) == 2) {
      cs->shift[idx & 31] = a;
      cs->have_shift[idx & 31] = 1;
    } else if (!strcmp(kind, "notch")) {
    } else if (!strcmp(kind, "burst")) {
      planned_t *p = &cs->plan[cs->n_plan];
      if (cs->n_plan == MAX_PLAN || sscanf(line, "burst %d %d %d %d %d %d %d", &p->carrier, &p->start, &p->length,
                                           &p->modulation, &p->code, &p->uw, &p->n_bytes) != 7)
        goto bad;
      cs->n_plan++;
      if (!fgets(line, sizeof(line), f) || p->n_bytes > MAX_PAYLOAD) goto bad;
      char *cursor = line;
      for (int k = 0; k < p->n_bytes; k++) {
        char *end;
        p->payload[k] = (uint8_t)strtoul(cursor, &end, 16);
        if (end == cursor) goto bad;
        cursor = end;
      }
    } else if (!strcmp(kind, "end")) {
      ended = 1;
    } else {
      goto bad;
    }
  }
  fclose(f);
  if (!ended) fprintf(stderr, "model_run: %s has no end line\n", path);
  return ended;
bad:
  fprintf(stderr, "model_run: cannot parse in %s: %s", path, line);
  fclose(f);
  return 0;
}

/* plan, index and carrier configuration into the shadow bank, as program_plan does */
static void program_plan(feed_t *feed, const case_t *cs) {
  int first[TND_M_CARRIERS] = {0}, count[TND_M_CARRIERS] = {0};
  for (int k = 0; k < cs->n_plan; k++) {
    const planned_t *p = &cs->plan[k];
    if (count[p->carrier] == 0) first[p->carrier] = k;
    count[p->carrier]++;
    uint64_t e = (uint64_t)(p->carrier & 31) | (uint64_t)(p->start & 0xFFFFFF) << 5 |
                 (uint64_t)(p->length & 0xFFF) << 29 | (uint64_t)(p->modulation & 3) << 41 |
                 (uint64_t)(p->code & 7) << 43 | (uint64_t)(p->uw & 3) << 46;
    feed_table(feed, 0, k, e);
  }
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    feed_table(feed, 1, c, (uint64_t)(count[c] & 511) << 8 | (uint64_t)(first[c] & 255));
    feed_table(feed, 5, c, count[c] > 0 ? cs->ccfg[c] : 0);
  }
}

/* BIAS table from a hex file of 128 entries, comment lines starting with // */
static int feed_bias(feed_t *feed) {
  char line[256];
  FILE *f = fopen(feed->bias_path, "r");
  if (!f) {
    fprintf(stderr, "model_run: cannot open %s\n", feed->bias_path);
    return 0;
  }
  int n = 0;
  while (fgets(line, sizeof(line), f)) {
    unsigned long long value;
    if (!strncmp(line, "//", 2)) continue;
    if (sscanf(line, "%llx", &value) != 1 || n >= 128) {
      fprintf(stderr, "model_run: cannot parse in %s: %s", feed->bias_path, line);
      fclose(f);
      return 0;
    }
    feed_table(feed, 4, n++, value);
  }
  fclose(f);
  if (n != 128) fprintf(stderr, "model_run: %s has %d entries, 128 needed\n", feed->bias_path, n);
  return n == 128;
}

/* the register and table sequence of the traffic tests, then the beat file */
static int feed_case(feed_t *feed, const char *dir, const case_t *cs) {
  feed->cycle = 16;
  if (feed->trace_out) fprintf(feed->trace_out, "r %" PRId64 "\n", feed->cycle);
  tnd_m_model_reset(feed->model, feed->cycle, 1);
  feed->cycle += 1500;

  for (int i = 0; i < 8; i++) feed_table(feed, 2, i, cs->code[i]);
  for (int u = 0; u < 4; u++) {
    feed_table(feed, 3, 2 * u, cs->uw_lo[u]);
    feed_table(feed, 3, 2 * u + 1, cs->uw_hi[u]);
  }
  program_plan(feed, cs);
  if (feed->bias_path && !feed_bias(feed)) return 0;
  for (int c = 0; c < TND_M_CARRIERS; c++) feed_table(feed, 1, c, 0);
  feed_write(feed, 0x010, 0x43);
  feed_write(feed, 0x014, 182 << 8 | 40);
  feed_write(feed, 0x018, 64u << 24 | 2 << 20 | 3 << 16 | 200 << 8 | 230);
  feed_write(feed, 0x01C, (uint32_t)feed->tr_ki2 << 24 | (uint32_t)feed->tr_kp2 << 20 | 11 << 16 | 5 << 12 |
                              (uint32_t)feed->tr_ki << 8 | (uint32_t)feed->tr_kp << 4 | 6);
  feed_write(feed, 0x020, 16u << 24 | 13 << 18 | 10 << 12 | 8 << 6 | 0);
  feed_write(feed, 0x024, 26 << 12 | 22 << 6 | 19);
  feed_write(feed, 0x028, 14u << 24 | 12 << 18 | 10 << 12 | 8 << 6 | 6);
  feed_write(feed, 0x02C, 20 << 12 | 18 << 6 | 16);
  feed_write(feed, 0x008, 1);
  feed->cycle += 3;
  feed_tick(feed, SLOT_FIRST);
  feed->cycle += 6;
  program_plan(feed, cs);
  feed_write(feed, 0x008, 1);
  feed->cycle += 4;

  char path[4096], line[256];
  snprintf(path, sizeof(path), "%s/beats.hex", dir);
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "model_run: cannot open %s\n", path);
    return 0;
  }
  while (fgets(line, sizeof(line), f)) {
    unsigned tick, valid, carrier, data;
    if (sscanf(line, "%x %x %x %x", &tick, &valid, &carrier, &data) != 4) {
      fprintf(stderr, "model_run: cannot parse in %s: %s", path, line);
      fclose(f);
      return 0;
    }
    feed->cycle++;
    if (tick) feed_tick(feed, SLOT_FIRST + 1);
    if (valid) {
      if (feed->trace_out) fprintf(feed->trace_out, "b %" PRId64 " %u %x\n", feed->cycle, carrier, data);
      tnd_m_model_beat(feed->model, feed->cycle, (int)carrier, data);
    }
  }
  fclose(f);
  feed->cycle += 100;
  tnd_m_model_advance(feed->model, feed->cycle);
  return 1;
}

static int feed_trace(tnd_m_model_t *model, const char *path) {
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "model_run: cannot open %s\n", path);
    return 0;
  }
  char line[256];
  int64_t last = 0;
  long number = 0;
  while (fgets(line, sizeof(line), f)) {
    number++;
    char kind;
    int64_t cycle;
    unsigned a = 0, b = 0, c = 0;
    int n = sscanf(line, " %c %" SCNd64 " %x %x %x", &kind, &cycle, &a, &b, &c);
    if (n < 2) {
      if (sscanf(line, " %c", &kind) == 1) goto bad;
      continue;
    }
    if (kind == 'r' && n == 2) {
      tnd_m_model_reset(model, cycle, 1);
    } else if (kind == 'w' && n == 5) {
      tnd_m_model_write(model, cycle, a, b, c);
    } else if (kind == 't' && n == 3) {
      tnd_m_model_tick(model, cycle, a);
    } else if (kind == 'f') {
      tnd_m_model_facts(model)->follow = 1;
    } else if (kind == 'j') {
      int carrier, bank, plan_idx, drop, gnt, job;
      unsigned slot;
      if (sscanf(line, " j %*d %d %d %d %x %d %d %d", &carrier, &bank, &plan_idx, &slot, &drop, &gnt, &job) != 7)
        goto bad;
      tnd_m_facts_job(tnd_m_model_facts(model), cycle, carrier, bank, plan_idx, drop, gnt, job);
    } else if (kind == 'c') {
      int job, aborted, cause;
      if (sscanf(line, " c %*d %d %d %d", &job, &aborted, &cause) != 3) goto bad;
      tnd_m_facts_close(tnd_m_model_facts(model), cycle, job, aborted, cause);
    } else if (kind == 'd') {
      int carrier, job, detected, offset, coarse_freq, sbe, dbe, lost = 0, frac = 0;
      if (sscanf(line, " d %*d %d %d %d %d %d %d %d %d %d", &carrier, &job, &detected, &offset, &coarse_freq, &sbe,
                 &dbe, &lost, &frac) < 7)
        goto bad;
      tnd_m_facts_report(tnd_m_model_facts(model), cycle, carrier, job, detected, offset, frac, coarse_freq, sbe,
                         dbe, lost);
    } else if (kind == 'm') {
      int on;
      if (sscanf(line, " m %*d %d", &on) != 1) goto bad;
      tnd_m_facts_mem_flags(tnd_m_model_facts(model), on);
    } else if (kind == 'e') {
      int memory, word, n_bits;
      if (sscanf(line, " e %*d %d %d %d", &memory, &word, &n_bits) != 3) goto bad;
      tnd_m_model_fault(model, cycle, memory, word, n_bits);
    } else if (kind == 'b' && n == 4) {
      /* carrier is decimal in the trace */
      unsigned carrier;
      if (sscanf(line, " b %*d %u %x", &carrier, &b) != 2) goto bad;
      tnd_m_model_beat(model, cycle, (int)carrier, b);
    } else {
      goto bad;
    }
    if (cycle > last) last = cycle;
  }
  fclose(f);
  tnd_m_model_advance(model, last + 100);
  tnd_m_facts_finish(tnd_m_model_facts(model), last - 64);
  return 1;
bad:
  fprintf(stderr, "model_run: %s line %ld cannot be parsed: %s", path, number, line);
  fclose(f);
  return 0;
}

static const char *status_name(int status) {
  static const char *names[] = {"decoded", "crc_fail", "not_detected", "dropped"};
  return status >= 0 && status < 4 ? names[status] : "?";
}

static void print_item(const tnd_m_item_t *item, int debug, int front_only) {
  const tnd_m_record_t *rec = &item->record;
  uint64_t h0 = rec->hdr[0];
  if (front_only) {
    printf("carrier %2d bank %d plan %3d slot %08x mod %d code %d uw %d status %s cause %d spacing %d step %d\n",
           item->carrier, item->bank, item->plan_idx, (unsigned)item->slot, item->modulation, item->code, item->uw,
           status_name(item->status), item->cause, item->spacing, item->step);
  } else {
    int status = (int)((h0 >> 24) & 7);
    printf("carrier %2d bank %d plan %3d slot %08x mod %d code %d uw %d status %s cause %d iter %d crc_ok %d "
           "step %d spacing %d bytes %d timing %d freq %d esn0 %d gain %d notch %03x %03x\n",
           (int)(h0 & 31), (int)((h0 >> 16) & 1), (int)((h0 >> 8) & 255), (unsigned)(rec->hdr[1] & 0xFFFFFFFF),
           (int)((h0 >> 17) & 3), (int)((h0 >> 19) & 7), (int)((h0 >> 22) & 3), status_name(status),
           (int)((h0 >> 28) & 15), (int)((h0 >> 32) & 7), (int)((h0 >> 35) & 1), (int)((h0 >> 36) & 1),
           (int)((h0 >> 37) & 1), (int)((h0 >> 44) & 0xFFF), (int)(int16_t)(rec->hdr[2] & 0xFFFF),
           (int)(int16_t)((rec->hdr[2] >> 16) & 0xFFFF), (int)(int8_t)((rec->hdr[2] >> 32) & 0xFF),
           (int)((rec->hdr[2] >> 40) & 0xFF), (unsigned)(rec->hdr[3] & 0x1FF), (unsigned)((rec->hdr[3] >> 16) & 0x1FF));
    int bytes = (int)((h0 >> 44) & 0xFFF);
    if (bytes) {
      printf("  payload");
      for (int k = 0; k < bytes; k++) printf(" %02x", (unsigned)((rec->beat[k / 8] >> (8 * (k % 8))) & 0xFF));
      printf("\n");
    }
  }
  if (debug)
    printf("  front start %d length %d n_symbols %d detected %d offset %d coarse_freq %d gain %d notch %03x %03x "
           "step_entry %d\n",
           item->start, item->length, item->n_symbols, item->detected, item->offset, item->coarse_freq, item->gain,
           item->notch_state[0], item->notch_state[1], item->step_entry);
}

/* one record a planned burst, in plan order; sent bursts detected at their shift, empty slots not */
static int check_case(const case_t *cs, tnd_m_item_t *const items[], const int n_items[], int check_payload) {
  int errors = 0;
  int used[TND_M_CARRIERS] = {0};
  for (int k = 0; k < cs->n_plan; k++) {
    const planned_t *p = &cs->plan[k];
    if (used[p->carrier] >= n_items[p->carrier]) {
      printf("CHECK plan %d carrier %d: no record\n", k, p->carrier);
      errors++;
      continue;
    }
    const tnd_m_item_t *item = &items[p->carrier][used[p->carrier]++];
    int expected_offset = 2 * cs->shift[p->carrier];
    if (item->plan_idx != k || item->bank != 0 || item->slot != SLOT_FIRST + 1) {
      printf("CHECK plan %d carrier %d: record of bank %d plan %d slot %08x\n", k, p->carrier, item->bank,
             item->plan_idx, (unsigned)item->slot);
      errors++;
    } else if (p->n_bytes == 0 && item->status != 2) {
      printf("CHECK plan %d carrier %d: empty slot gave status %d\n", k, p->carrier, item->status);
      errors++;
    } else if (p->n_bytes > 0 && (item->status != 0 || !item->detected)) {
      printf("CHECK plan %d carrier %d: sent burst gave status %d cause %d\n", k, p->carrier, item->status,
             item->cause);
      errors++;
    } else if (p->n_bytes > 0 && (item->offset < expected_offset - 1 || item->offset > expected_offset + 1)) {
      printf("CHECK plan %d carrier %d: offset %d, sent at %d\n", k, p->carrier, item->offset, expected_offset);
      errors++;
    } else if (check_payload && p->n_bytes > 0) {
      const tnd_m_record_t *rec = &item->record;
      int bytes = (int)((rec->hdr[0] >> 44) & 0xFFF);
      int same = bytes == p->n_bytes;
      for (int b = 0; same && b < bytes; b++) same = ((rec->beat[b / 8] >> (8 * (b % 8))) & 0xFF) == p->payload[b];
      if (!same) {
        printf("CHECK plan %d carrier %d: payload of %d bytes differs from the %d sent\n", k, p->carrier, bytes,
               p->n_bytes);
        errors++;
      }
    }
  }
  for (int c = 0; c < TND_M_CARRIERS; c++)
    if (used[c] != n_items[c]) {
      printf("CHECK carrier %d: %d records for %d planned bursts\n", c, n_items[c], used[c]);
      errors++;
    }
  return errors;
}

static void usage(void) {
  fprintf(stderr,
          "usage: model_run [-d] [-f] [-D DUMP_DIR] TRACE\n"
          "       model_run [-d] [-f] [-D DUMP_DIR] [-w TRACE_OUT] [-t KP KI] [-u KP2 KI2] [-b BIAS_HEX] -c CASE_DIR\n"
          "  -d  front-end figures under every record\n"
          "  -f  front end only (no demodulation or decoding)\n"
          "  -c  a terminal-model case run with the traffic tests' settings, checked against its plan\n"
          "  -t  timing loop shifts of the case run (3 and 13, as the traffic tests)\n"
          "  -u  timing loop shifts of the averaging window (those of -t by default)\n"
          "  -b  BIAS table of the case run, as dv/tests/cases/bias_table.hex (none by default)\n"
          "  -D  one file a burst with the back end's intermediate values, in this folder\n");
}

int main(int argc, char **argv) {
  int debug = 0, front_only = 0, tr_kp = 3, tr_ki = 13, tr_kp2 = -1, tr_ki2 = -1;
  const char *bias_path = NULL;
  const char *case_dir = NULL, *trace_out = NULL, *trace = NULL;
  for (int a = 1; a < argc; a++) {
    if (!strcmp(argv[a], "-d")) debug = 1;
    else if (!strcmp(argv[a], "-f")) front_only = 1;
    else if (!strcmp(argv[a], "-c") && a + 1 < argc) case_dir = argv[++a];
    else if (!strcmp(argv[a], "-w") && a + 1 < argc) trace_out = argv[++a];
    else if (!strcmp(argv[a], "-D") && a + 1 < argc) tnd_model_dump_dir(argv[++a]);
    else if (!strcmp(argv[a], "-b") && a + 1 < argc) bias_path = argv[++a];
    else if (!strcmp(argv[a], "-t") && a + 2 < argc) {
      tr_kp = atoi(argv[++a]);
      tr_ki = atoi(argv[++a]);
    }
    else if (!strcmp(argv[a], "-u") && a + 2 < argc) {
      tr_kp2 = atoi(argv[++a]);
      tr_ki2 = atoi(argv[++a]);
    }
    else if (argv[a][0] != '-' && !trace) trace = argv[a];
    else {
      usage();
      return 2;
    }
  }
  if (!case_dir == !trace) {
    usage();
    return 2;
  }
#ifdef TND_M_FRONT_ONLY
  front_only = 1;
#endif

  tnd_m_model_t *model = tnd_m_model_new();
  case_t *cs = NULL;
  int ok;
  if (case_dir) {
    cs = calloc(1, sizeof(*cs));
    feed_t feed = {model, NULL, 0, tr_kp, tr_ki, tr_kp2 < 0 ? tr_kp : tr_kp2, tr_ki2 < 0 ? tr_ki : tr_ki2, bias_path};
    if (trace_out && !(feed.trace_out = fopen(trace_out, "w"))) {
      fprintf(stderr, "model_run: cannot write %s\n", trace_out);
      return 2;
    }
    ok = cs && read_case(case_dir, cs) && feed_case(&feed, case_dir, cs);
    if (feed.trace_out) fclose(feed.trace_out);
  } else {
    ok = feed_trace(model, trace);
  }
  if (!ok) return 2;

  /* every expected record, carrier by carrier */
  static tnd_m_item_t *items[TND_M_CARRIERS];
  int n_items[TND_M_CARRIERS] = {0};
  int unfinished = 0;
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    int n = tnd_m_model_pending(model, c);
    items[c] = calloc((size_t)(n ? n : 1), sizeof(tnd_m_item_t));
    for (int k = 0; k < n; k++) items[c][n_items[c]++] = *tnd_m_model_pop(model, c);
    for (int k = 0; k < n; k++) print_item(&items[c][k], debug, front_only);
    if (tnd_m_model_waiting(model, c)) {
      printf("carrier %2d: %d captures still open at the end of the trace\n", c, tnd_m_model_waiting(model, c));
      unfinished++;
    }
  }

  const tnd_m_stats_t *st = tnd_m_model_stats(model);
  printf("beats %" PRId64 " ignored %" PRId64 " disabled %" PRId64 " spacing %" PRId64 " samples %" PRId64
         " tokens %" PRId64 " opens %" PRId64 " plan_errors %" PRId64 " disabled_closes %" PRId64 " ticks %" PRId64
         " switches %" PRId64 " late_events %" PRId64 "\n",
         st->beats, st->ignored, st->disabled, st->spacing, st->samples, st->tokens, st->opens, st->plan_errors,
         st->disabled_closes, st->ticks, st->switches, st->late_events);

  int errors = 0;
  if (cs) {
    errors = check_case(cs, items, n_items, !front_only);
    printf("%s: %d planned bursts, %d check errors\n", case_dir, cs->n_plan, errors);
  }
  for (int c = 0; c < TND_M_CARRIERS; c++) free(items[c]);
  free(cs);
  int late = st->late_events != 0;
  const tnd_m_facts_t *facts = tnd_m_model_facts(model);
  if (facts->follow) {
    printf("boundary: %" PRId64 " grants, %" PRId64 " refusals, %" PRId64 " closes, %" PRId64 " reports (%" PRId64
           " paired), %d mismatches\n",
           facts->grants, facts->refusals, facts->closes, facts->reports, facts->paired, facts->errors);
    for (int k = 0; k < facts->errors && k < 8; k++) printf("  %s\n", facts->message[k]);
  }
  late |= facts->errors != 0;
  tnd_m_model_free(model);
  return errors || late ? 1 : 0;
}
