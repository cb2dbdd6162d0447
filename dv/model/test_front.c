#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model_top.h"

#define CCFG_ON (1u | 7u << 7 | 32u << 11 | 90u << 19)
#define SLOT 0x5000u
#define MAX_ENTRIES 64

enum { NOISE, UW_BURST, SILENT };

/* a fact of the unit boundary, given to the model in its cycle */
typedef struct {
  int64_t cycle;
  int kind, carrier, plan_idx, gnt, job, detected, cause, offset, coarse_freq, frac;
} fact_t;

enum { FACT_JOB, FACT_CLOSE, FACT_REPORT };

typedef struct {
  tnd_m_model_t *model;
  fact_t fact[16];
  int n_facts, next_fact;
  int64_t cycle;
  uint64_t uw[2];
  uint32_t seed;
  int kind[TND_M_CARRIERS];
  int uw_start[TND_M_CARRIERS];
  int counter[TND_M_CARRIERS];
  int errors;
} bench_t;

static void write_reg(bench_t *b, uint32_t addr, uint32_t data) {
  b->cycle += 3;
  tnd_m_model_write(b->model, b->cycle, addr, data, 0xF);
}

static void write_table(bench_t *b, int table, int entry, uint64_t value) {
  uint32_t addr = 0x4000u + (uint32_t)table * 0x800u + (uint32_t)entry * 8u;
  write_reg(b, addr + 4, (uint32_t)(value >> 32));
  write_reg(b, addr, (uint32_t)value);
}

static uint64_t plan_entry(int carrier, int start, int length, int modulation, int code) {
  return (uint64_t)carrier | (uint64_t)start << 5 | (uint64_t)length << 29 | (uint64_t)modulation << 41 |
         (uint64_t)code << 43;
}

static uint32_t next_random(bench_t *b) {
  b->seed = b->seed * 1664525u + 1013904223u;
  return b->seed >> 16;
}

/* QPSK at two samples a symbol with amplitude 256, the UW where it is placed */
static uint32_t sample(bench_t *b, int carrier) {
  int n = b->counter[carrier];
  int i, q;
  if (b->kind[carrier] == UW_BURST) {
    int m = (n - b->uw_start[carrier]) / 2;
    int bits = (int)(next_random(b) & 3);
    if (n >= b->uw_start[carrier] && m < 64) bits = (int)((b->uw[m / 32] >> (2 * (m % 32))) & 3);
    i = bits & 1 ? -256 : 256;
    q = bits & 2 ? -256 : 256;
  } else if (b->kind[carrier] == SILENT) {
    i = q = 0;
  } else {
    i = (int)(next_random(b) % 401) - 200;
    q = (int)(next_random(b) % 401) - 200;
  }
  return ((uint32_t)q & 0xFFF) << 16 | ((uint32_t)i & 0xFFF);
}

/* reset, code 0 = (64,57)^2 and code 1 = (32,26)^2, UW 0, run with the given scrub and threshold */
static void start(bench_t *b, int threshold, uint32_t scrub) {
  memset(b->kind, 0, sizeof(b->kind));
  memset(b->counter, 0, sizeof(b->counter));
  b->seed = 7;
  b->uw[0] = 0x0123456789ABCDEFull;
  b->uw[1] = 0xFEDCBA9876543210ull;
  b->cycle = 16;
  tnd_m_model_reset(b->model, b->cycle, 1);
  b->cycle = 1600;
  write_table(b, 2, 0, 1u << 12);
  write_table(b, 2, 1, 0);
  write_table(b, 3, 0, b->uw[0]);
  write_table(b, 3, 1, b->uw[1]);
  write_reg(b, 0x010, 0x43 | scrub);
  write_reg(b, 0x014, 182u << 8 | (uint32_t)threshold);
  write_reg(b, 0x018, 64u << 24 | 2 << 20 | 3 << 16 | 200 << 8 | 230);
  write_reg(b, 0x01C, 11u << 24 | 6 << 20 | 11 << 16 | 5 << 12 | 11 << 8 | 6 << 4 | 6);
}

/* entries of several carriers into the shadow bank, carriers in order */
static void program(bench_t *b, const uint64_t *entries, int n, uint32_t enable_mask) {
  int first[TND_M_CARRIERS] = {0}, count[TND_M_CARRIERS] = {0};
  for (int k = 0; k < n; k++) {
    int c = (int)(entries[k] & 31);
    if (!count[c]) first[c] = k;
    count[c]++;
    write_table(b, 0, k, entries[k]);
  }
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    write_table(b, 1, c, (uint64_t)count[c] << 8 | (uint64_t)first[c]);
    write_table(b, 5, c, (enable_mask >> c) & 1 ? CCFG_ON : 0);
  }
}

static void commit_tick(bench_t *b, uint32_t slot) {
  write_reg(b, 0x008, 1);
  b->cycle += 3;
  tnd_m_model_tick(b->model, b->cycle, slot);
  memset(b->counter, 0, sizeof(b->counter));
  b->cycle += 8;
}

static void give_facts(bench_t *b) {
  tnd_m_facts_t *facts = tnd_m_model_facts(b->model);
  for (; b->next_fact < b->n_facts && b->fact[b->next_fact].cycle <= b->cycle; b->next_fact++) {
    const fact_t *f = &b->fact[b->next_fact];
    if (f->kind == FACT_JOB) tnd_m_facts_job(facts, f->cycle, f->carrier, 1, f->plan_idx, 0, f->gnt, f->job);
    if (f->kind == FACT_CLOSE) tnd_m_facts_close(facts, f->cycle, f->job, f->cause != 0, f->cause);
    if (f->kind == FACT_REPORT)
      tnd_m_facts_report(facts, f->cycle, f->carrier, f->job, f->detected, f->offset, f->frac, f->coarse_freq, 0, 0,
                         0);
  }
}

/* beats of the listed carriers, each every eight cycles, for a number of rounds */
static void run(bench_t *b, const int *carriers, int n_carriers, int rounds) {
  for (int r = 0; r < rounds; r++) {
    for (int k = 0; k < 8; k++) {
      b->cycle++;
      give_facts(b);
      if (k < n_carriers) {
        int c = carriers[k];
        tnd_m_model_beat(b->model, b->cycle, c, sample(b, c));
        b->counter[c]++;
      }
    }
  }
}

/* let the last entries through the pipeline and the model's lag behind its inputs */
static void settle(bench_t *b) {
  b->cycle += 48;
  tnd_m_model_advance(b->model, b->cycle);
}

typedef struct {
  int plan_idx, status, cause, spacing;
} expect_t;

static void check_carrier(bench_t *b, const char *name, int carrier, const expect_t *expect, int n) {
  settle(b);
  int got = tnd_m_model_pending(b->model, carrier);
  if (got != n) {
    printf("FAIL %s carrier %d: %d records, expected %d\n", name, carrier, got, n);
    b->errors++;
  }
  for (int k = 0; k < n && k < got; k++) {
    const tnd_m_item_t *item = tnd_m_model_pop(b->model, carrier);
    if (item->plan_idx != expect[k].plan_idx || item->status != expect[k].status || item->cause != expect[k].cause ||
        item->spacing != expect[k].spacing) {
      printf("FAIL %s carrier %d record %d: plan %d status %d cause %d spacing %d, expected %d %d %d %d\n", name,
             carrier, k, item->plan_idx, item->status, item->cause, item->spacing, expect[k].plan_idx,
             expect[k].status, expect[k].cause, expect[k].spacing);
      b->errors++;
    }
  }
}

static void check_detection(bench_t *b, const char *name, int carrier, int detected, int offset, int gain,
                            int coarse_freq, int tolerance) {
  settle(b);
  if (tnd_m_model_pending(b->model, carrier) != 1) {
    printf("FAIL %s carrier %d: %d records, expected 1\n", name, carrier, tnd_m_model_pending(b->model, carrier));
    b->errors++;
    return;
  }
  const tnd_m_item_t *item = tnd_m_model_pop(b->model, carrier);
  int coarse_ok = !detected || (item->coarse_freq >= coarse_freq - tolerance &&
                                 item->coarse_freq <= coarse_freq + tolerance);
  if (item->detected != detected || (detected && item->offset != offset) || item->gain != gain || !coarse_ok) {
    printf("FAIL %s carrier %d: detected %d offset %d coarse_freq %d gain %d, expected %d %d %d %d\n", name, carrier,
           item->detected, item->offset, item->coarse_freq, item->gain, detected, offset, coarse_freq, gain);
    b->errors++;
  }
}

/* each plan error once, in plan order behind the open capture, and a spacing drop inside a capture */
static void test_causes(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(2, 100, 608, 0, 1), plan_entry(2, 100, 608, 0, 1), plan_entry(2, 1340, 608, 0, 1),
                     plan_entry(2, 3000, 600, 0, 1), plan_entry(2, 3100, 608, 3, 1), plan_entry(2, 3200, 608, 0, 1)};
  program(b, plan, 6, 1u << 2);
  commit_tick(b, SLOT);
  int carriers[] = {2};
  run(b, carriers, 1, 3300);
  tnd_m_model_beat(b->model, b->cycle - 4, 2, 0);
  run(b, carriers, 1, 1200);
  expect_t expect[] = {{0, 2, 0, 0}, {1, 3, 4, 0}, {2, 3, 3, 0}, {3, 3, 5, 0}, {4, 3, 8, 0}, {5, 2, 0, 1}};
  check_carrier(b, "causes", 2, expect, 6);
}

/* a beat seven cycles after its carrier's last sample is dropped and flags the capture, one eight cycles after is taken */
static void test_spacing_edge(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(12, 100, 608, 0, 1), plan_entry(13, 100, 608, 0, 1)};
  program(b, plan, 2, 1u << 12 | 1u << 13);
  commit_tick(b, SLOT);
  int carriers[] = {12, 13};
  run(b, carriers, 2, 500);
  int64_t last = b->cycle;
  tnd_m_model_beat(b->model, last, 12, 0);
  tnd_m_model_beat(b->model, last + 2, 13, 0);
  b->cycle = last + 9;
  run(b, carriers, 2, 1000);
  expect_t twelve[] = {{0, 2, 0, 1}};
  expect_t thirteen[] = {{1, 2, 0, 0}};
  check_carrier(b, "spacing edge", 12, twelve, 1);
  check_carrier(b, "spacing edge", 13, thirteen, 1);
  if (tnd_m_model_stats(b->model)->spacing != 1) {
    printf("FAIL spacing edge: %" PRId64 " beats dropped for spacing, expected 1\n", tnd_m_model_stats(b->model)->spacing);
    b->errors++;
  }
}

/* the previous capture's last sample is 1,331: a window from 1,332 opens, one from 1,331 overlaps */
static void test_overlap_edge(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(3, 100, 608, 0, 1), plan_entry(3, 1348, 608, 0, 1), plan_entry(4, 100, 608, 0, 1),
                     plan_entry(4, 1347, 608, 0, 1)};
  program(b, plan, 4, 1u << 3 | 1u << 4);
  commit_tick(b, SLOT);
  int carriers[] = {3, 4};
  run(b, carriers, 2, 2700);
  expect_t three[] = {{0, 2, 0, 0}, {1, 2, 0, 0}};
  expect_t four[] = {{2, 2, 0, 0}, {3, 3, 3, 0}};
  check_carrier(b, "overlap edge", 3, three, 2);
  check_carrier(b, "overlap edge", 4, four, 2);
}

/* a run of invalid entries one sample apart delays each act by one more sample; a lateness of 16 overlaps */
static void test_lateness(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[40];
  int n = 0;
  for (int j = 0; j < 15; j++) plan[n++] = plan_entry(5, 1000 + j, 608, 3, 1);
  plan[n++] = plan_entry(5, 1015, 608, 0, 1);
  for (int j = 0; j < 16; j++) plan[n++] = plan_entry(6, 1000 + j, 608, 3, 1);
  plan[n++] = plan_entry(6, 1016, 608, 0, 1);
  program(b, plan, n, 1u << 5 | 1u << 6);
  commit_tick(b, SLOT);
  int carriers[] = {5, 6};
  run(b, carriers, 2, 2400);
  expect_t five[16], six[17];
  for (int j = 0; j < 15; j++) five[j] = (expect_t){j, 3, 8, 0};
  five[15] = (expect_t){15, 2, 0, 0};
  for (int j = 0; j < 16; j++) six[j] = (expect_t){16 + j, 3, 8, 0};
  six[16] = (expect_t){32, 3, 3, 0};
  check_carrier(b, "lateness", 5, five, 16);
  check_carrier(b, "lateness", 6, six, 17);
}

/* a clean UW of constant amplitude gives 256 M / E = 256 x 63 / 160, so 100 detects and 101 does not */
static void test_threshold(bench_t *b, int threshold, int detected) {
  start(b, threshold, 0);
  uint64_t plan[] = {plan_entry(7, 2000, 608, 0, 1)};
  program(b, plan, 1, 1u << 7);
  commit_tick(b, SLOT);
  b->kind[7] = UW_BURST;
  b->uw_start[7] = 2000;
  int carriers[] = {7};
  run(b, carriers, 1, 3300);
  check_detection(b, threshold == 100 ? "threshold 100" : "threshold 101", 7, detected, 0, 90, 0, 2);
}

/* a window of zeros has M = E = 0, and a window without energy is not detected whatever the threshold */
static void test_silent(bench_t *b, int threshold) {
  start(b, threshold, 0);
  uint64_t plan[] = {plan_entry(8, 300, 608, 0, 1)};
  program(b, plan, 1, 1u << 8);
  commit_tick(b, SLOT);
  b->kind[8] = SILENT;
  int carriers[] = {8};
  run(b, carriers, 1, 1600);
  check_detection(b, threshold ? "silent" : "silent at threshold 0", 8, 0, 0, 90, 0, 0);
}

/* a beat in the tick cycle is sample 0 of the new superframe, one in the cycle before is the old one's last */
static void test_tick_edge(bench_t *b, int before) {
  start(b, 40, 0);
  program(b, NULL, 0, 1u << 9);
  commit_tick(b, SLOT);
  uint64_t plan[] = {plan_entry(9, 40, 608, 0, 1)};
  program(b, plan, 1, 1u << 9);
  write_reg(b, 0x008, 1);
  b->kind[9] = UW_BURST;
  b->uw_start[9] = 40;
  int carriers[] = {9};
  run(b, carriers, 1, 30);
  b->cycle += 7;
  if (before) run(b, carriers, 1, 1);
  int64_t tick_cycle = before ? b->cycle - 6 : b->cycle + 1;
  tnd_m_model_tick(b->model, tick_cycle, SLOT + 1);
  memset(b->counter, 0, sizeof(b->counter));
  run(b, carriers, 1, 1400);
  check_detection(b, before ? "beat before the tick" : "beat in the tick cycle", 9, 1, 0, 90, 0, 2);
}

/* a switch that disables the carrier ends its capture at the next scrub token with cause 7 */
static void test_disable(bench_t *b) {
  start(b, 40, 1u << 8 | 4u << 16);
  uint64_t plan[] = {plan_entry(10, 500, 608, 0, 1), plan_entry(11, 500, 608, 0, 1)};
  program(b, plan, 2, 1u << 10 | 1u << 11);
  commit_tick(b, SLOT);
  program(b, NULL, 0, 1u << 11);
  int carriers[] = {10, 11};
  run(b, carriers, 2, 900);
  commit_tick(b, SLOT + 1);
  run(b, carriers, 2, 1200);
  expect_t ten[] = {{0, 3, 7, 0}};
  expect_t eleven[] = {{1, 2, 0, 0}};
  check_carrier(b, "disable", 10, ten, 1);
  check_carrier(b, "disable", 11, eleven, 1);
}

/* a plan entry read with a double-bit error is dropped at its act with cause 6 and dbe, a single-bit error changes
   nothing, and a configuration word read with a double-bit error ends the open capture with cause 6 and dbe and
   leaves the carrier disabled, the beat that found it not counted */
static void test_faults(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(14, 100, 608, 0, 1), plan_entry(14, 1400, 608, 0, 1), plan_entry(14, 2700, 608, 0, 1),
                     plan_entry(16, 100, 608, 0, 1)};
  program(b, plan, 4, 1u << 14 | 1u << 16);
  commit_tick(b, SLOT);
  tnd_m_model_fault(b->model, b->cycle, TND_M_FAULT_PLAN, 256 + 1, 2);
  tnd_m_model_fault(b->model, b->cycle, TND_M_FAULT_PLAN, 256 + 2, 1);
  int carriers[] = {14, 16};
  run(b, carriers, 2, 600);
  settle(b);
  int64_t disabled = tnd_m_model_stats(b->model)->disabled;
  tnd_m_model_fault(b->model, b->cycle, TND_M_FAULT_CCFG, 32 + 16, 2);
  run(b, carriers, 2, 3400);
  settle(b);

  const int want[4][4] = {{0, 2, 0, 0}, {1, 3, 6, 1}, {2, 2, 0, 0}, {3, 3, 6, 1}};
  const int carrier_of[4] = {14, 14, 14, 16};
  for (int k = 0; k < 4; k++) {
    const tnd_m_item_t *item = tnd_m_model_pop(b->model, carrier_of[k]);
    int dbe = item ? (int)((item->record.hdr[0] >> 39) & 1) : -1;
    if (!item || item->plan_idx != want[k][0] || item->status != want[k][1] || item->cause != want[k][2] ||
        dbe != want[k][3]) {
      printf("FAIL memory errors record %d: plan %d status %d cause %d dbe %d, expected %d %d %d %d\n", k,
             item ? item->plan_idx : -1, item ? item->status : -1, item ? item->cause : -1, dbe, want[k][0],
             want[k][1], want[k][2], want[k][3]);
      b->errors++;
    }
  }
  const tnd_m_stats_t *stats = tnd_m_model_stats(b->model);
  if (stats->ccfg_errors != 1 || stats->disabled - disabled != 3400 - 1) {
    printf("FAIL memory errors: %" PRId64 " configuration errors found, %" PRId64 " beats disabled, expected 1 and %d\n",
           stats->ccfg_errors, stats->disabled - disabled, 3400 - 1);
    b->errors++;
  }
}

/* mid-capture errors in the front-end words: a single-bit staging error flags the open capture with sbe, a
   single-bit context error changes nothing, and a double-bit context error ends the capture at the next sample with
   cause 6 and dbe, also with scrub tokens sent between the error and that sample */
static void test_visit_faults(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(17, 100, 608, 0, 1), plan_entry(18, 100, 608, 0, 1), plan_entry(19, 100, 608, 0, 1),
                     plan_entry(20, 100, 608, 0, 1)};
  program(b, plan, 4, 0xFu << 17);
  commit_tick(b, SLOT);
  int carriers[] = {17, 18, 19, 20};
  run(b, carriers, 4, 600);
  tnd_m_model_fault(b->model, b->cycle, TND_M_FAULT_STAGING, 17, 1);
  tnd_m_model_fault(b->model, b->cycle, TND_M_FAULT_NOTCH_CTX, 18, 1);
  tnd_m_model_fault(b->model, b->cycle, TND_M_FAULT_INGRESS_CTX, 19, 2);
  run(b, carriers, 4, 100);
  settle(b);
  tnd_m_model_fault(b->model, b->cycle, TND_M_FAULT_SEQ_CTX, 20, 2);
  write_reg(b, 0x010, 0x43 | 1u << 8 | 4u << 16);
  b->cycle += 200;
  write_reg(b, 0x010, 0x43);
  run(b, carriers, 4, 900);
  settle(b);

  const int want[4][4] = {{2, 0, 1, 0}, {2, 0, 0, 0}, {3, 6, 0, 1}, {3, 6, 0, 1}};
  for (int k = 0; k < 4; k++) {
    const tnd_m_item_t *item = tnd_m_model_pop(b->model, 17 + k);
    int sbe = item ? (int)((item->record.hdr[0] >> 38) & 1) : -1;
    int dbe = item ? (int)((item->record.hdr[0] >> 39) & 1) : -1;
    if (!item || item->status != want[k][0] || item->cause != want[k][1] || sbe != want[k][2] || dbe != want[k][3]) {
      printf("FAIL front-end errors carrier %d: status %d cause %d sbe %d dbe %d, expected %d %d %d %d\n", 17 + k,
             item ? item->status : -1, item ? item->cause : -1, sbe, dbe, want[k][0], want[k][1], want[k][2],
             want[k][3]);
      b->errors++;
    }
  }
}

/* context C errors: a double-bit error in the first code that the next visit reads ends the capture with cause 6
   and dbe, one told inside a visit's read-to-write window is written over, and an error in the second code alone
   or a single-bit error changes nothing */
static void test_ctx_c_faults(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(21, 100, 608, 0, 1), plan_entry(22, 100, 608, 0, 1), plan_entry(23, 100, 608, 0, 1),
                     plan_entry(24, 100, 608, 0, 1)};
  program(b, plan, 4, 0xFu << 21);
  commit_tick(b, SLOT);
  int carriers[] = {21, 22, 23, 24};
  run(b, carriers, 4, 600);

  /* carrier k's next beat is in cycle b->cycle + k + 1, so its stage 1 is two cycles later */
  int64_t erased = tnd_m_model_stats(b->model)->faults_erased;
  tnd_m_model_fault(b->model, b->cycle + 4, TND_M_FAULT_CTX_C, 21, 2);
  tnd_m_model_fault(b->model, b->cycle + 1, TND_M_FAULT_CTX_C, 22, 2);
  tnd_m_model_fault(b->model, b->cycle + 6, TND_M_FAULT_CTX_C_SECOND, 23, 2);
  tnd_m_model_fault(b->model, b->cycle + 7, TND_M_FAULT_CTX_C, 24, 1);
  run(b, carriers, 4, 1000);
  settle(b);

  const int want[4][4] = {{3, 6, 0, 1}, {2, 0, 0, 0}, {2, 0, 0, 0}, {2, 0, 0, 0}};
  for (int k = 0; k < 4; k++) {
    const tnd_m_item_t *item = tnd_m_model_pop(b->model, 21 + k);
    int dbe = item ? (int)((item->record.hdr[0] >> 39) & 1) : -1;
    int flags = item ? item->step + item->spacing : -1;
    if (!item || item->status != want[k][0] || item->cause != want[k][1] || flags != want[k][2] ||
        dbe != want[k][3]) {
      printf("FAIL context C errors carrier %d: status %d cause %d step and spacing %d dbe %d, expected %d %d %d %d\n",
             21 + k, item ? item->status : -1, item ? item->cause : -1, flags, dbe, want[k][0], want[k][1],
             want[k][2], want[k][3]);
      b->errors++;
    }
  }
  if (tnd_m_model_stats(b->model)->faults_erased != erased + 1) {
    printf("FAIL context C errors: %lld written over, expected 1\n",
           (long long)(tnd_m_model_stats(b->model)->faults_erased - erased));
    b->errors++;
  }
}

/* two entries past the end of the superframe are dropped with cause 9 by the sweep after the tick, with the old
   bank and slot, ahead of the new superframe's entry */
static void test_not_reached(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(14, 100, 608, 0, 1), plan_entry(14, 5000, 608, 0, 1),
                     plan_entry(14, 6000, 608, 0, 1)};
  program(b, plan, 3, 1u << 14);
  commit_tick(b, SLOT);
  int carriers[] = {14};
  run(b, carriers, 1, 3000);
  uint64_t next[] = {plan_entry(14, 1, 608, 0, 1)};
  program(b, next, 1, 1u << 14);
  commit_tick(b, SLOT + 1);
  run(b, carriers, 1, 1500);
  settle(b);

  static const struct {
    int plan_idx, status, cause, bank;
    uint32_t slot;
  } expect[] = {{0, 2, 0, 1, SLOT}, {1, 3, 9, 1, SLOT}, {2, 3, 9, 1, SLOT}, {0, 2, 0, 0, SLOT + 1}};
  int got = tnd_m_model_pending(b->model, 14);
  if (got != 4) {
    printf("FAIL not reached: %d records, expected 4\n", got);
    b->errors++;
  }
  for (int k = 0; k < 4 && k < got; k++) {
    const tnd_m_item_t *item = tnd_m_model_pop(b->model, 14);
    if (item->plan_idx != expect[k].plan_idx || item->status != expect[k].status || item->cause != expect[k].cause ||
        item->bank != expect[k].bank || item->slot != expect[k].slot) {
      printf("FAIL not reached record %d: plan %d status %d cause %d bank %d slot %x, expected %d %d %d %d %x\n", k,
             item->plan_idx, item->status, item->cause, item->bank, item->slot, expect[k].plan_idx, expect[k].status,
             expect[k].cause, expect[k].bank, expect[k].slot);
      b->errors++;
    }
  }
}

/* constant-modulus samples of 256 leave agc_pow = 16 x 2 x 512^2 = 2^23 from the first capture sample on, so
   G_loop = 144 + LOG(32) - floor((184 + 1) / 2) = 92; the second capture opens with it only when the first was
   detected, and with agc_init_gain 90 otherwise */
static void test_agc_base(bench_t *b, int threshold, int second_gain) {
  start(b, threshold, 0);
  uint64_t plan[] = {plan_entry(15, 300, 608, 0, 1), plan_entry(15, 1700, 608, 0, 1)};
  program(b, plan, 2, 1u << 15);
  commit_tick(b, SLOT);
  b->kind[15] = UW_BURST;
  b->uw_start[15] = 300;
  int carriers[] = {15};
  run(b, carriers, 1, 3200);
  settle(b);
  int want[2] = {90, second_gain};
  int got = tnd_m_model_pending(b->model, 15);
  if (got != 2) {
    printf("FAIL agc base: %d records, expected 2\n", got);
    b->errors++;
  }
  for (int k = 0; k < 2 && k < got; k++) {
    const tnd_m_item_t *item = tnd_m_model_pop(b->model, 15);
    if (item->gain != want[k]) {
      printf("FAIL agc base, threshold %d, capture %d: gain %d, expected %d\n", threshold, k, item->gain, want[k]);
      b->errors++;
    }
  }
}

/* a carrier without samples for two superframes has every entry of each swept with cause 10 and the slot of its
   own superframe, and the next superframe's entry follows them */
static void test_silent_superframes(bench_t *b) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(14, 100, 608, 0, 1), plan_entry(14, 5000, 608, 0, 1)};
  program(b, plan, 2, 1u << 14);
  commit_tick(b, SLOT);
  b->cycle += 3000;
  tnd_m_model_tick(b->model, b->cycle, SLOT + 1);
  b->cycle += 3000;
  uint64_t next[] = {plan_entry(14, 2, 608, 0, 1)};
  program(b, next, 1, 1u << 14);
  commit_tick(b, SLOT + 2);
  int carriers[] = {14};
  run(b, carriers, 1, 1400);
  settle(b);

  static const struct {
    int plan_idx, status, cause, bank;
    uint32_t slot;
  } expect[] = {{0, 3, 10, 1, SLOT}, {1, 3, 10, 1, SLOT}, {0, 3, 10, 1, SLOT + 1}, {1, 3, 10, 1, SLOT + 1},
                {0, 2, 0, 0, SLOT + 2}};
  int got = tnd_m_model_pending(b->model, 14);
  if (got != 5) {
    printf("FAIL silent superframes: %d records, expected 5\n", got);
    b->errors++;
  }
  for (int k = 0; k < 5 && k < got; k++) {
    const tnd_m_item_t *item = tnd_m_model_pop(b->model, 14);
    if (item->plan_idx != expect[k].plan_idx || item->status != expect[k].status || item->cause != expect[k].cause ||
        item->bank != expect[k].bank || item->slot != expect[k].slot) {
      printf("FAIL silent superframes record %d: plan %d status %d cause %d bank %d slot %x, expected %d %d %d %d %x\n",
             k, item->plan_idx, item->status, item->cause, item->bank, item->slot, expect[k].plan_idx,
             expect[k].status, expect[k].cause, expect[k].bank, expect[k].slot);
      b->errors++;
    }
  }
}

/* the design's job grants, closes and detection reports decide the no-job and buffer-full drops and which
   captures train the base gain, and every report pairs with a request of the model; facts are placed by sample
   index, a sample's beat being 8 n + 1 cycles after the start of the run, its stage 1 two cycles later */
static int64_t stage1_of(int64_t run_start, int sample) { return run_start + 8 * sample + 3; }

/* capture A opens at sample 300 with job 5 and B at 1700 with job 6; A's request leaves with sample 444 and
   B's with sample 1844 */
enum { REPORT_RIGHT, REPORT_WRONG_OFFSET, REPORT_WRONG_FREQ, REPORT_NONE, REPORT_EARLY, REPORT_AFTER_CLOSE };

typedef struct {
  int gnt_a, cause_a, report_sample, report_late, kind;
  int offset[2], coarse_freq[2], frac[2];
} follow_t;

static int run_follow(bench_t *b, const follow_t *f, tnd_m_item_t *items, int *n_items, char *first, size_t size) {
  start(b, 40, 0);
  uint64_t plan[] = {plan_entry(15, 300, 608, 0, 1), plan_entry(15, 1700, 608, 0, 1)};
  program(b, plan, 2, 1u << 15);
  commit_tick(b, SLOT);
  tnd_m_facts_t *facts = tnd_m_model_facts(b->model);
  facts->follow = 1;
  int64_t t0 = b->cycle;
  int64_t report_a = stage1_of(t0, f->report_sample) + (f->report_late ? TND_M_AGC_STAGE + f->report_late - 1 : 0);
  if (f->kind == REPORT_EARLY) report_a = stage1_of(t0, 444) + TND_M_DET_STAGE + TND_M_DET_LATENCY - 1;
  if (f->kind == REPORT_AFTER_CLOSE) report_a = stage1_of(t0, 1531) + TND_M_CLOSE_STAGE + 1;
  int offset_a = f->offset[0] + (f->kind == REPORT_WRONG_OFFSET);
  int freq_a = f->coarse_freq[0] + (f->kind == REPORT_WRONG_FREQ);
  fact_t list[] = {
      {stage1_of(t0, 300) + TND_M_REQUEST_STAGE, FACT_JOB, 15, 0, f->gnt_a, 5, 0, 0, 0, 0, 0},
      {stage1_of(t0, 1531) + TND_M_CLOSE_STAGE, FACT_CLOSE, 15, 0, 1, 5, 0, f->cause_a, 0, 0, 0},
      {report_a, FACT_REPORT, 15, 0, 1, 5, 1, 0, offset_a, freq_a, f->frac[0]},
      {stage1_of(t0, 1700) + TND_M_REQUEST_STAGE, FACT_JOB, 15, 1, 1, 6, 0, 0, 0, 0, 0},
      {stage1_of(t0, 1864), FACT_REPORT, 15, 1, 1, 6, 0, 0, f->offset[1], f->coarse_freq[1], f->frac[1]},
      {stage1_of(t0, 2931) + TND_M_CLOSE_STAGE, FACT_CLOSE, 15, 1, 1, 6, 0, 0, 0, 0, 0},
  };
  int n = (int)(sizeof(list) / sizeof(list[0]));
  b->n_facts = b->next_fact = 0;
  for (int k = 0; k < n; k++) {
    if (list[k].job == 5 && list[k].kind != FACT_JOB && !f->gnt_a) continue;
    if (list[k].job == 5 && list[k].kind == FACT_REPORT && f->kind == REPORT_NONE) continue;
    b->fact[b->n_facts++] = list[k];
  }
  for (int k = 1; k < b->n_facts; k++)
    for (int j = k; j > 0 && b->fact[j].cycle < b->fact[j - 1].cycle; j--) {
      fact_t t = b->fact[j];
      b->fact[j] = b->fact[j - 1];
      b->fact[j - 1] = t;
    }
  b->kind[15] = UW_BURST;
  b->uw_start[15] = 300;
  int carriers[] = {15};
  run(b, carriers, 1, 3200);
  settle(b);
  tnd_m_facts_finish(facts, b->cycle);

  *n_items = tnd_m_model_pending(b->model, 15);
  for (int k = 0; k < *n_items && k < 2; k++) items[k] = *tnd_m_model_pop(b->model, 15);
  int errors = facts->errors;
  snprintf(first, size, "%s", errors ? facts->message[0] : "");
  facts->follow = 0;
  b->n_facts = b->next_fact = 0;
  return errors;
}

/* the first run takes the model's own report values, the second gives them back, with a planted fault where
   the case asks for one, and must see exactly the boundary mismatch named */
static void follow_case(bench_t *b, const char *name, int gnt_a, int cause_a, int report_sample, int report_late,
                        int kind, int status_a, int gain_b, const char *mismatch) {
  follow_t f = {gnt_a, cause_a, report_sample, report_late, kind, {0, 0}, {0, 0}, {0, 0}};
  tnd_m_item_t items[2];
  int n_items;
  char first[256];
  run_follow(b, &f, items, &n_items, first, sizeof(first));
  for (int k = 0; k < 2 && k < n_items; k++) {
    f.offset[k] = items[k].offset;
    f.frac[k] = items[k].frac;
    f.coarse_freq[k] = items[k].coarse_freq;
  }
  int errors = run_follow(b, &f, items, &n_items, first, sizeof(first));

  const int want_status[2] = {status_a, 2};
  const int want_cause[2] = {status_a == 3 ? (gnt_a ? cause_a : 2) : 0, 0};
  const int want_gain[2] = {gnt_a ? 90 : 0, gain_b};
  if (n_items != 2) {
    printf("FAIL %s: %d records, expected 2\n", name, n_items);
    b->errors++;
  }
  for (int k = 0; k < 2 && k < n_items; k++) {
    const tnd_m_item_t *item = &items[k];
    if (item->status != want_status[k] || item->cause != want_cause[k] || item->gain != want_gain[k]) {
      printf("FAIL %s capture %d: status %d cause %d gain %d, expected %d %d %d\n", name, k, item->status,
             item->cause, item->gain, want_status[k], want_cause[k], want_gain[k]);
      b->errors++;
    }
  }
  if (!mismatch && errors) {
    printf("FAIL %s: %d boundary mismatches, first: %s\n", name, errors, first);
    b->errors++;
  }
  if (mismatch && (errors != 1 || !strstr(first, mismatch))) {
    printf("FAIL %s: %d boundary mismatches, first: %s; expected one with \"%s\"\n", name, errors, first, mismatch);
    b->errors++;
  }
}

int main(void) {
  bench_t bench;
  memset(&bench, 0, sizeof(bench));
  bench.model = tnd_m_model_new();
  test_causes(&bench);
  test_spacing_edge(&bench);
  test_overlap_edge(&bench);
  test_lateness(&bench);
  test_threshold(&bench, 100, 1);
  test_threshold(&bench, 101, 0);
  test_silent(&bench, 40);
  test_silent(&bench, 0);
  test_tick_edge(&bench, 0);
  test_tick_edge(&bench, 1);
  test_disable(&bench);
  test_faults(&bench);
  test_visit_faults(&bench);
  test_ctx_c_faults(&bench);
  test_not_reached(&bench);
  test_silent_superframes(&bench);
  test_agc_base(&bench, 40, 92);
  test_agc_base(&bench, 101, 90);
  follow_case(&bench, "report long before the next open", 1, 0, 800, 0, REPORT_RIGHT, 0, 92, NULL);
  follow_case(&bench, "report in the agc cycle of the second sample before the open", 1, 0, 1698, 1, REPORT_RIGHT, 0,
              92, NULL);
  follow_case(&bench, "report in the agc cycle of the sample before the open", 1, 0, 1699, 1, REPORT_RIGHT, 0, 90,
              NULL);
  follow_case(&bench, "report after the next open", 1, 0, 1700, 2, REPORT_RIGHT, 0, 90, NULL);
  follow_case(&bench, "report with a wrong offset", 1, 0, 800, 0, REPORT_WRONG_OFFSET, 0, 92, "offset");
  follow_case(&bench, "report with a wrong coarse frequency", 1, 0, 800, 0, REPORT_WRONG_FREQ, 0, 92, "coarse_freq");
  follow_case(&bench, "report before the correlator can answer", 1, 0, 800, 0, REPORT_EARLY, 0, 92, "at least");
  follow_case(&bench, "no report", 1, 0, 800, 0, REPORT_NONE, 0, 90, "not seen in the design");
  follow_case(&bench, "no job", 0, 0, 800, 0, REPORT_NONE, 3, 90, NULL);
  follow_case(&bench, "buffer full", 1, 1, 800, 0, REPORT_NONE, 3, 90, NULL);
  follow_case(&bench, "report after a buffer-full close", 1, 1, 800, 0, REPORT_AFTER_CLOSE, 3, 92, "aborted close");
  const tnd_m_stats_t *stats = tnd_m_model_stats(bench.model);
  if (stats->late_events) {
    printf("FAIL %" PRId64 " events out of cycle order\n", stats->late_events);
    bench.errors++;
  }
  tnd_m_model_free(bench.model);
  printf("%s test_front: %d errors\n", bench.errors ? "FAIL" : "PASS", bench.errors);
  return bench.errors ? 1 : 0;
}
