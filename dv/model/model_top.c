#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model_front.h"
#include "model_jobs.h"
#include "model_probe.h"
#include "model_top.h"
#include "tnd_model.h"

#define INIT_CYCLES 1409

/* the model runs this many cycles behind its newest input, because the design's job grant, close and
   detection report of a sample are seen up to eight cycles after the sample's stage 1; it must not run
   further behind, because the header of a plan error can leave egress 11 cycles after that stage 1 */
#define LAG 8
#define VISIT_FAULTS 8
#define JOB_FAULTS 64
#define PAYLOAD_FAULTS 16

/* the correlator reads the first 160 entries of a capture, its first five words */
#define DET_WORDS 5

/* the contexts are read in stage 1 and the staging word in stage 6, and every visit writes the word back before
   the carrier's next visit reads it, so the first visit whose read lies in the cycle of the error or later meets it */
#define CTX_READ_STAGE 1
#define STAGING_READ_STAGE 6

/* context C sits in flip-flops, read in stage 2 and written in stage 9, and its read meets a flip at the same
   offset as a read of context A does. A visit in flight whose read came before the error writes the old row back
   over it seven cycles later */
#define CTX_C_READ_STAGE 1
#define CTX_C_WRITE_STAGE 8
#define TABLE_BASE 0x4000
#define TABLE_END 0x7000

static const uint32_t shadow_mask[TND_M_SHADOW_REGS] = {0x00FF0173, 0xFFFF, 0xFFFFFFFF, 0xFFFFFFF,
                                                        0x3FFFFFFF, 0x3FFFF, 0x3FFFFFFF, 0x3FFFF};
static const uint32_t shadow_reset[TND_M_SHADOW_REGS] = {0x40, 0, 0, 0x0D3D6D37, 0, 0, 0, 0};

enum { EVENT_WRITE, EVENT_TICK, EVENT_BEAT };

typedef struct {
  int64_t cycle;
  int kind;
  uint32_t addr, data, strb;
} event_t;

/* entry due in stage 1 */
typedef struct {
  int valid, token, ccfg_error, carrier, in_i, in_q;
  uint32_t ccfg;
} stage_entry_t;

typedef struct {
  uint32_t reg[TND_M_SHADOW_REGS];
  uint32_t code[8];
  uint64_t uw[8];
} shadowed_t;

typedef struct {
  tnd_m_item_t *items;
  int count, head, capacity;
} queue_t;

struct tnd_m_sink {
  int64_t release_cycle;
  int release_known;

  /* registers and tables */
  shadowed_t shadow, active, next;
  uint64_t plan[2][256];
  uint32_t plan_index[2][TND_M_CARRIERS];
  uint32_t ccfg[2][TND_M_CARRIERS];

  /* planted double-bit errors: the first cycle whose read sees the word, INT64_MAX for a sound word */
  int64_t plan_fault[2][256];
  int64_t ccfg_fault[2][TND_M_CARRIERS];
  int64_t bias[256];

  /* planted errors in a carrier's contexts and staging word, waiting for the visit that reads them */
  struct {
    int64_t cycle;
    int memory, n_bits;
  } visit_fault[TND_M_CARRIERS][VISIT_FAULTS];
  int n_visit_faults[TND_M_CARRIERS];
  int64_t last_visit[TND_M_CARRIERS];

  /* planted errors in words a burst reads after its capture opened, by the record they reach, and payload FIFO
     errors by the payload beat, counted from reset, that reads them */
  struct {
    int ticket, memory, job, capture_word, n_bits;
  } job_fault[JOB_FAULTS];
  int n_job_faults, opening_job;
  int64_t payload_fault[PAYLOAD_FAULTS];
  int n_payload_faults;
  uint32_t held_word;
  int bank, commit_pending;
  int64_t switch_cycle;

  /* superframe */
  uint32_t slot, next_slot, previous_slot;
  int64_t restart_cycle;

  /* inputs not yet run, in cycle order */
  event_t *fifo;
  int fifo_head, fifo_count, fifo_capacity;
  int64_t newest_cycle, horizon;

  /* cycle simulation */
  int64_t done_cycle;
  stage_entry_t stage[4];
  int spacing_pulse[4];
  int64_t last_sample_take[TND_M_CARRIERS];
  int64_t last_entry_stage1[TND_M_CARRIERS];
  int64_t last_beat[TND_M_CARRIERS];
  int scrub_ptr, idle_count;
  uint32_t visit_due;
  int enabled_once;

  /* side visit lane: the visit in its stages and the first cycle in which the next one may be chosen */
  int side_valid, side_carrier, side_enable;
  int64_t side_act, side_ready;

  /* carrier recovery's UW store: the place of every active UW, a UW left without one by a switch that found
     no free place, the symbols of every place and the bursts that hold it */
  int uw_place[4], uw_unsaved[4];
  uint64_t place_bits[TND_M_UW_PLACES][2];
  int place_holds[TND_M_UW_PLACES];
  int job_hold[TND_M_JOBS];

  tnd_m_stats_t stats;
  int64_t finished;
  tnd_m_facts_t facts;
  tnd_m_front_t front;
  queue_t queue[TND_M_CARRIERS];
  tnd_m_demod_t demod;
  tnd_m_item_t current;
};

typedef struct tnd_m_inputs {
  tnd_m_burst_t burst;
  tnd_m_demod_t demod;
} tnd_m_inputs_t;

static tnd_m_model_t *dpi_model;

/* record queues */

int tnd_m_sink_reserve(tnd_m_sink_t *model, int carrier) {
  queue_t *q = &model->queue[carrier];
  if (q->count == q->capacity) {
    int capacity = q->capacity ? 2 * q->capacity : 64;
    tnd_m_item_t *items = realloc(q->items, (size_t)capacity * sizeof(*items));
    if (!items) abort();
    q->items = items;
    q->capacity = capacity;
  }
  memset(&q->items[q->count], 0, sizeof(q->items[0]));

  /* errors told for a job the model had not yet opened */
  for (int k = 0; k < model->n_job_faults; k++)
    if (model->job_fault[k].ticket == -2 && model->job_fault[k].job == model->opening_job)
      model->job_fault[k].ticket = carrier << 24 | q->count;
  model->opening_job = -1;
  return carrier << 24 | q->count++;
}

void tnd_m_sink_finish(tnd_m_sink_t *model, int ticket, tnd_m_burst_t *burst) {
  tnd_m_item_t *item = &model->queue[ticket >> 24].items[ticket & 0xFFFFFF];
  item->ready = 1;
  item->job = burst->job;
  item->order = model->finished++;
  item->carrier = burst->carrier;
  item->bank = burst->bank;
  item->plan_idx = burst->plan_idx;
  item->slot = burst->slot;
  item->start = burst->start;
  item->length = burst->length;
  item->modulation = burst->modulation;
  item->code = burst->code;
  item->uw = burst->uw;
  item->n_symbols = burst->n_symbols;
  item->status = burst->status;
  item->cause = burst->cause;
  item->spacing = burst->spacing;
  item->step = burst->step;
  item->step_entry = burst->step_entry;
  item->gain = burst->gain;
  item->notch_state[0] = burst->notch_state[0];
  item->notch_state[1] = burst->notch_state[1];
  item->detected = burst->detected;
  item->offset = burst->offset;
  item->frac = burst->frac;
  item->coarse_freq = burst->coarse_freq;
  item->loose = burst->loose;
  item->uw_hold = burst->uw_hold;
#ifndef TND_M_FRONT_ONLY
  memset(&model->demod, 0, sizeof(model->demod));
  if (burst->status == 0) tnd_m_demod(burst, model->bias, &model->demod);
  tnd_m_back(burst, &model->demod, &item->record);
  if (burst->status == 0) {
    item->inputs = malloc(sizeof(*item->inputs));
    if (!item->inputs) abort();
    item->inputs->burst = *burst;
    item->inputs->demod = model->demod;
  }
  tnd_m_probe_expect(burst, &model->demod, tnd_m_back_last());
#else
  item->record.carrier = burst->carrier;
#endif
}

/* UW store */

static int place_mapped(const tnd_m_model_t *model, const int *map, int place) {
  for (int u = 0; u < 4; u++)
    if (map[u] == place || model->uw_place[u] == place) return 1;
  return 0;
}

/* a UW changed by a switch, or left without a place, takes the lowest free place; at a switch the places mapped
   before it are not free yet */
static void uw_store_map(tnd_m_model_t *model, int switched) {
  int before[4];
  memcpy(before, model->uw_place, sizeof(before));
  for (int u = 0; u < 4; u++) {
    const uint64_t *bits = &model->active.uw[2 * u];
    const uint64_t *mapped = model->place_bits[model->uw_place[u]];
    if (switched) model->uw_unsaved[u] = mapped[0] != bits[0] || mapped[1] != bits[1];
    if (!model->uw_unsaved[u]) continue;
    for (int p = 0; p < TND_M_UW_PLACES; p++) {
      if (place_mapped(model, before, p) || model->place_holds[p] > 0) continue;
      model->place_bits[p][0] = bits[0];
      model->place_bits[p][1] = bits[1];
      model->uw_place[u] = p;
      model->uw_unsaved[u] = 0;
      break;
    }
  }
}

static void uw_store_reset(tnd_m_model_t *model) {
  memset(model->place_bits, 0, sizeof(model->place_bits));
  memset(model->place_holds, 0, sizeof(model->place_holds));
  memset(model->job_hold, 0, sizeof(model->job_hold));
  for (int u = 0; u < 4; u++) {
    model->uw_place[u] = u;
    model->uw_unsaved[u] = 0;
    model->place_bits[u][0] = model->active.uw[2 * u];
    model->place_bits[u][1] = model->active.uw[2 * u + 1];
  }
}

static void uw_place_release(tnd_m_model_t *model, int hold) {
  if (hold <= 0) return;
  if (model->place_holds[hold - 1] > 0) model->place_holds[hold - 1]--;
  uw_store_map(model, 0);
}

int tnd_m_sink_uw_take(tnd_m_sink_t *model, int job, int uw) {
  int hold = model->uw_unsaved[uw & 3] ? TND_M_UW_UNSAVED : model->uw_place[uw & 3] + 1;
  if (hold > 0) model->place_holds[hold - 1]++;
  if (job >= 0) {
    uw_place_release(model, model->job_hold[job & (TND_M_JOBS - 1)]);
    model->job_hold[job & (TND_M_JOBS - 1)] = hold;
  }
  return hold;
}

void tnd_m_sink_uw_release(tnd_m_sink_t *model, int job, int hold) {
  if (job >= 0) {
    if (model->job_hold[job & (TND_M_JOBS - 1)] != hold) return;
    model->job_hold[job & (TND_M_JOBS - 1)] = 0;
  }
  uw_place_release(model, hold);
}

/* reset */

static void reset_model(tnd_m_model_t *model) {
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    for (int k = 0; k < model->queue[c].count; k++) free(model->queue[c].items[k].inputs);
    free(model->queue[c].items);
    model->queue[c].items = NULL;
    model->queue[c].count = model->queue[c].head = model->queue[c].capacity = 0;
  }

  /* registers reset, tables keep their contents apart from the plan index */
  memcpy(model->shadow.reg, shadow_reset, sizeof(shadow_reset));
  memcpy(model->active.reg, shadow_reset, sizeof(shadow_reset));
  memset(model->plan_index, 0, sizeof(model->plan_index));
  memset(model->n_visit_faults, 0, sizeof(model->n_visit_faults));
  for (int c = 0; c < TND_M_CARRIERS; c++) model->last_visit[c] = INT64_MIN / 2;
  model->n_job_faults = model->n_payload_faults = 0;
  model->opening_job = -1;
  for (int b = 0; b < 2; b++)
    for (int e = 0; e < 256; e++) model->plan_fault[b][e] = INT64_MAX;
  model->held_word = 0;
  model->bank = 0;
  model->commit_pending = 0;
  model->switch_cycle = -1;
  model->slot = model->next_slot = model->previous_slot = 0;
  model->restart_cycle = -1;

  model->release_cycle = 0;
  model->release_known = 0;
  model->fifo_head = model->fifo_count = 0;
  model->newest_cycle = model->horizon = INT64_MIN;
  model->done_cycle = INT64_MIN;
  tnd_m_facts_reset(&model->facts);
  memset(model->stage, 0, sizeof(model->stage));
  memset(model->spacing_pulse, 0, sizeof(model->spacing_pulse));
  for (int c = 0; c < TND_M_CARRIERS; c++)
    model->last_sample_take[c] = model->last_entry_stage1[c] = model->last_beat[c] = INT64_MIN / 2;
  model->scrub_ptr = 0;
  model->idle_count = 0;
  model->finished = 0;
  uw_store_reset(model);
  model->visit_due = 0;
  model->enabled_once = 0;
  model->side_valid = model->side_carrier = model->side_enable = 0;
  model->side_act = model->side_ready = INT64_MIN / 2;
  memset(&model->stats, 0, sizeof(model->stats));
  free(model->current.inputs);
  memset(&model->current, 0, sizeof(model->current));
  tnd_m_front_reset(&model->front);
}

tnd_m_model_t *tnd_m_model_new(void) {
  tnd_m_model_t *model = calloc(1, sizeof(*model));
  if (!model) abort();
  for (int b = 0; b < 2; b++)
    for (int c = 0; c < TND_M_CARRIERS; c++) model->ccfg_fault[b][c] = INT64_MAX;
  reset_model(model);
  return model;
}

void tnd_m_model_free(tnd_m_model_t *model) {
  if (!model) return;
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    for (int k = 0; k < model->queue[c].count; k++) free(model->queue[c].items[k].inputs);
    free(model->queue[c].items);
  }
  free(model->fifo);
  free(model);
}

void tnd_m_model_reset(tnd_m_model_t *model, int64_t release_cycle, int known) {
  reset_model(model);
  model->release_cycle = release_cycle;
  model->release_known = known;
  if (known) model->done_cycle = release_cycle - 1;
}

/* cycle simulation */

static int enabled(const tnd_m_model_t *model, int64_t cycle) {
  if (model->release_known && cycle < model->release_cycle + INIT_CYCLES + 1) return 0;
  return model->active.reg[TND_M_CTRL] & 1;
}

static void make_view(const tnd_m_model_t *model, tnd_m_view_t *view) {
  view->bank = model->bank;
  view->slot = model->slot;
  view->previous_slot = model->previous_slot;
  for (int b = 0; b < 2; b++) {
    view->plan[b] = model->plan[b];
    view->plan_fault[b] = model->plan_fault[b];
    view->plan_index[b] = model->plan_index[b];
  }
  view->code = model->active.code;
  view->uw = model->active.uw;
  view->reg = model->active.reg;
}

/* values a tick made visible from the second cycle after it */
static void apply_timed(tnd_m_model_t *model, int64_t cycle) {
  if (model->restart_cycle == cycle) {
    model->previous_slot = model->slot;
    model->slot = model->next_slot;
    model->restart_cycle = -1;
    model->visit_due = 0xFFFFFFFFu;
    tnd_m_view_t view;
    make_view(model, &view);
    tnd_m_front_tick(&model->front, model, &view, cycle);
  }
  if (model->switch_cycle == cycle) {
    model->active = model->next;
    uw_store_map(model, 1);
    model->bank ^= 1;
    model->switch_cycle = -1;
    model->stats.switches++;
    tnd_m_view_t view;
    make_view(model, &view);
    tnd_m_front_switch(&model->front, model, &view, cycle);
  }
}

/* errors this visit reads; returns 1 when it meets a context error, 2 when that error is in context C */
static int visit_faults(tnd_m_model_t *model, int64_t cycle, const stage_entry_t *entry) {
  int carrier = entry->carrier, broken = 0;
  for (int k = 0; k < model->n_visit_faults[carrier];) {
    int memory = model->visit_fault[carrier][k].memory, n_bits = model->visit_fault[carrier][k].n_bits;
    int64_t at = model->visit_fault[carrier][k].cycle;
    int ctx_c = memory == TND_M_FAULT_CTX_C || memory == TND_M_FAULT_CTX_C_SECOND;
    int stage = memory == TND_M_FAULT_STAGING ? STAGING_READ_STAGE : ctx_c ? CTX_C_READ_STAGE : CTX_READ_STAGE;
    if (cycle + stage < at) {
      k++;
      continue;
    }
    int64_t previous = model->last_visit[carrier];
    int erased = ctx_c && previous + CTX_C_READ_STAGE < at && previous + CTX_C_WRITE_STAGE >= at;
    if (erased) model->stats.faults_erased++;
    else if (memory == TND_M_FAULT_STAGING) tnd_m_front_staging_error(&model->front, carrier, n_bits);
    else if (memory == TND_M_FAULT_CTX_C && n_bits == 2) broken = 2;
    else if (!ctx_c && n_bits == 2 && !broken) broken = 1;
    model->visit_fault[carrier][k] = model->visit_fault[carrier][--model->n_visit_faults[carrier]];
  }
  return broken;
}

static void run_stage1(tnd_m_model_t *model, int64_t cycle) {
  stage_entry_t *entry = &model->stage[cycle & 3];
  int broken = 0;
  if (entry->valid && !entry->ccfg_error && model->n_visit_faults[entry->carrier] > 0)
    broken = visit_faults(model, cycle, entry);
  if (entry->valid) model->last_visit[entry->carrier] = cycle;
  if (broken == 2)
    tnd_m_front_ctx_c_error(&model->front, model, cycle, entry->carrier, entry->token);
  else if (broken)
    tnd_m_front_ctx_error(&model->front, model, cycle, entry->carrier, entry->token);
  else if (entry->valid && !entry->ccfg_error && !entry->token &&
           model->front.carrier[entry->carrier].ctx_error_pending)
    tnd_m_front_ctx_error(&model->front, model, cycle, entry->carrier, 0);
  if (entry->valid) {
    if (entry->ccfg_error) {
      tnd_m_front_ccfg_error(&model->front, model, cycle, entry->carrier);
    } else if (entry->token) {
      tnd_m_front_token(&model->front, model, cycle, entry->carrier, entry->ccfg);
    } else {
      tnd_m_view_t view;
      make_view(model, &view);
      tnd_m_front_sample(&model->front, model, &view, cycle, entry->carrier, entry->in_i, entry->in_q,
                         entry->ccfg);
    }
    entry->valid = 0;
    entry->ccfg_error = 0;
  }
  if (model->spacing_pulse[cycle & 3]) {
    tnd_m_front_spacing(&model->front, model->spacing_pulse[cycle & 3] - 1);
    model->spacing_pulse[cycle & 3] = 0;
  }
}

/* an entry whose configuration was read in this cycle reaches stage 1 two cycles later and settles the carrier's
   visit */
static void enter(tnd_m_model_t *model, int64_t cycle, int carrier) {
  model->last_entry_stage1[carrier] = cycle + 2;
  model->visit_due &= ~(1u << carrier);
}

/* an entry of the carrier in stages 0 to 6 of a launch in this cycle, which are stages 1 to 7 of a beat's check */
static int busy(const tnd_m_model_t *model, int64_t cycle, int carrier) {
  return model->last_entry_stage1[carrier] >= cycle - 5;
}

/* carrier configuration read in this cycle; a word with a double-bit error closes the carrier's open capture
   at a visit of its own and is rewritten as zero, so the carrier reads as disabled from then on */
static uint32_t read_ccfg(tnd_m_model_t *model, int64_t cycle, int carrier, int *broken) {
  int bank = model->bank;
  *broken = model->ccfg_fault[bank][carrier] <= cycle;
  if (!*broken) return model->ccfg[bank][carrier];
  model->ccfg_fault[bank][carrier] = INT64_MAX;
  model->ccfg[bank][carrier] = 0;
  model->stats.ccfg_errors++;
  stage_entry_t *entry = &model->stage[(cycle + 2) & 3];
  entry->valid = 1;
  entry->token = 1;
  entry->ccfg_error = 1;
  entry->carrier = carrier;
  entry->ccfg = 0;
  enter(model, cycle, carrier);
  return 0;
}

static int sign12(uint32_t value) { return (int)((value & 0xFFF) ^ 0x800) - 0x800; }

static int take_beat(tnd_m_model_t *model, int64_t cycle, const event_t *event, int *beat_carrier) {
  int carrier = (int)(event->addr & 31);
  *beat_carrier = carrier;
  if (!enabled(model, cycle)) {
    model->stats.ignored++;
    return 0;
  }
  int broken;
  uint32_t ccfg = read_ccfg(model, cycle, carrier, &broken);
  model->stats.beats++;
  model->last_beat[carrier] = cycle;
  if (broken) return 1;
  if (!(ccfg & 1)) {
    /* the visit a disabled carrier is owed takes the place of its dropped beat */
    model->stats.disabled++;
    if ((model->visit_due >> carrier) & 1 && !busy(model, cycle, carrier)) {
      stage_entry_t *entry = &model->stage[(cycle + 2) & 3];
      entry->valid = 1;
      entry->token = 1;
      entry->carrier = carrier;
      entry->ccfg = ccfg;
      enter(model, cycle, carrier);
    }
  } else if (model->last_sample_take[carrier] >= cycle - 7) {
    model->stats.spacing++;
    model->spacing_pulse[(cycle + 2) & 3] = carrier + 1;
  } else {
    stage_entry_t *entry = &model->stage[(cycle + 2) & 3];
    entry->valid = 1;
    entry->token = 0;
    entry->carrier = carrier;
    entry->in_i = sign12(event->data);
    entry->in_q = sign12(event->data >> 16);
    entry->ccfg = ccfg;
    model->last_sample_take[carrier] = cycle;
    enter(model, cycle, carrier);
  }
  return 1;
}

/* a visit read while CTRL.RUN is clear sees the carrier as disabled */
static void launch_token(tnd_m_model_t *model, int64_t cycle, int carrier, int run) {
  int broken;
  uint32_t ccfg = read_ccfg(model, cycle, carrier, &broken);
  if (broken) return;
  stage_entry_t *entry = &model->stage[(cycle + 2) & 3];
  entry->valid = 1;
  entry->token = 1;
  entry->carrier = carrier;
  entry->ccfg = run ? ccfg : ccfg & ~1u;
  enter(model, cycle, carrier);
}

static void scrub(tnd_m_model_t *model, int64_t cycle, int taken) {
  uint32_t ctrl = model->active.reg[TND_M_CTRL];
  int interval = (int)((ctrl >> 16) & 255);

  /* a cycle without a beat visits the lowest-numbered carrier still owed one after the tick and not in the
     pipeline, where a beat in stage 0 counts also when it is dropped; visits go on while CTRL.RUN is clear
     once the front end has been enabled */
  int run = enabled(model, cycle);
  if (run) model->enabled_once = 1;
  int sweep = 0;
  if (!taken && model->visit_due && model->enabled_once) {
    for (int c = 0; c < TND_M_CARRIERS && !sweep; c++) {
      if (!((model->visit_due >> c) & 1) || busy(model, cycle, c) || model->last_beat[c] == cycle - 1) continue;
      sweep = 1;
      launch_token(model, cycle, c, run);
    }
  }

  if (!enabled(model, cycle) || !(ctrl & 0x100)) {
    model->idle_count = 0;
  } else if (taken) {
  } else if (sweep) {
    if (model->idle_count < 255) model->idle_count++;
  } else if (model->idle_count >= interval) {
    int carrier = model->scrub_ptr;
    model->scrub_ptr = (model->scrub_ptr + 1) & 31;
    model->idle_count = 0;
    if (busy(model, cycle, carrier)) {
      /* the launch reads the configuration word before the cancel */
      int broken;
      read_ccfg(model, cycle, carrier, &broken);
      model->stats.tokens_cancelled++;
    } else {
      launch_token(model, cycle, carrier, 1);
    }
  } else if (model->idle_count < 255) {
    model->idle_count++;
  }
}

/* a cycle with a taken beat gives a side visit to the lowest-numbered carrier still owed one, free of the
   pipeline as for a visit of an idle cycle and not the carrier of the beat, while the lane is free. It reads
   the enable bit as written into the active bank, so a double-bit error not yet found in the word does not
   reach it. It acts before every later entry of its carrier, which reaches stage 1 three cycles after the
   choice at the earliest, so the model runs it two cycles after the choice. Its job close reaches the buffer
   six cycles after the choice. The lane takes the next visit five cycles after the choice, or in the cycle
   after the close */
#define SIDE_ACT 2
#define SIDE_CLOSE 6
#define SIDE_LANE 5

static void side_choose(tnd_m_model_t *model, int64_t cycle, int beat_carrier) {
  if (model->side_valid || cycle < model->side_ready || !model->visit_due) return;
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    if (!((model->visit_due >> c) & 1) || c == beat_carrier || busy(model, cycle, c) ||
        model->last_beat[c] == cycle - 1)
      continue;
    model->visit_due &= ~(1u << c);
    model->side_valid = 1;
    model->side_carrier = c;
    model->side_enable = (int)(model->ccfg[model->bank][c] & 1) && enabled(model, cycle);
    model->side_act = cycle + SIDE_ACT;
    model->side_ready = cycle + SIDE_LANE;
    model->stats.side_visits++;
    return;
  }
}

static void side_act(tnd_m_model_t *model, int64_t cycle) {
  if (!model->side_valid || model->side_act != cycle) return;
  model->side_valid = 0;
  int64_t sent = tnd_m_front_side(&model->front, model, cycle, model->side_carrier, model->side_enable,
                                  cycle - SIDE_ACT + SIDE_CLOSE);
  if (sent >= 0 && sent + 1 > model->side_ready) model->side_ready = sent + 1;
}

static void table_write(tnd_m_model_t *model, int64_t cycle, uint32_t addr, uint32_t data, uint32_t strb) {
  uint32_t offset = addr - TABLE_BASE;
  int table = (int)(offset >> 11);
  int entry = (int)((offset & 0x7FF) >> 3);
  if (strb != 0xF) return;
  if ((offset >> 2) & 1) {
    model->held_word = data;
    return;
  }
  uint64_t value = (uint64_t)model->held_word << 32 | data;
  model->held_word = 0;
  int shadow = model->bank ^ 1;
  switch (table) {
    case 0:
      model->plan[shadow][entry] = value & 0xFFFFFFFFFFFFull;
      if (model->plan_fault[shadow][entry] <= cycle) model->plan_fault[shadow][entry] = INT64_MAX;
      break;
    case 1: if (entry < 32) model->plan_index[shadow][entry] = (uint32_t)(value & 0x1FFFF); break;
    case 2: if (entry < 8) model->shadow.code[entry] = (uint32_t)(value & 0x1FFF); break;
    case 3: if (entry < 8) model->shadow.uw[entry] = value; break;
    case 4: if (entry < 128) model->bias[entry] = (int64_t)(value & 0x3FFFFFFFFFFFull); break;
    case 5:
      if (entry < 32) {
        model->ccfg[shadow][entry] = (uint32_t)(value & 0x7FFFFFF);
        if (model->ccfg_fault[shadow][entry] <= cycle) model->ccfg_fault[shadow][entry] = INT64_MAX;
      }
      break;
    default: break;
  }
}

static void apb_write(tnd_m_model_t *model, int64_t cycle, uint32_t addr, uint32_t data, uint32_t strb) {
  uint32_t bytes = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) bytes |= 0xFFu << (8 * b);
  addr &= 0xFFFC;
  model->stats.writes++;
  if (addr >= TABLE_BASE && addr < TABLE_END) {
    table_write(model, cycle, addr, data, strb);
  } else if (addr == 0x008) {
    if ((strb & 1) && (data & 1)) model->commit_pending = 1;
  } else if (addr >= 0x010 && addr <= 0x02C) {
    int index = (int)(addr - 0x010) / 4;
    uint32_t mask = bytes & shadow_mask[index];
    model->shadow.reg[index] = (model->shadow.reg[index] & ~mask) | (data & mask);
  }
}

static void tick(tnd_m_model_t *model, int64_t cycle, uint32_t slot) {
  model->stats.ticks++;
  model->next_slot = slot;
  model->restart_cycle = cycle + 2;
  if (model->commit_pending) {
    model->commit_pending = 0;
    model->next = model->shadow;
    model->switch_cycle = cycle + 2;
  }
}

static void step(tnd_m_model_t *model, int64_t cycle) {
  apply_timed(model, cycle);
  if (model->front.sweep_pending) {
    tnd_m_view_t view;
    make_view(model, &view);
    tnd_m_front_sweep(&model->front, model, &view, cycle);
  }
  side_act(model, cycle);
  run_stage1(model, cycle);
  int taken = 0, ticked = 0, beat_carrier = -1;
  uint32_t slot = 0;
  for (; model->fifo_count > 0 && model->fifo[model->fifo_head].cycle == cycle;
       model->fifo_head = (model->fifo_head + 1) % model->fifo_capacity, model->fifo_count--) {
    const event_t *event = &model->fifo[model->fifo_head];
    if (event->kind == EVENT_WRITE) apb_write(model, cycle, event->addr, event->data, event->strb);
    if (event->kind == EVENT_BEAT && !taken) taken = take_beat(model, cycle, event, &beat_carrier);
    if (event->kind == EVENT_TICK) {
      ticked = 1;
      slot = event->data;
    }
  }
  if (taken) side_choose(model, cycle, beat_carrier);
  scrub(model, cycle, taken);
  if (ticked) tick(model, cycle, slot);
  model->done_cycle = cycle;
}

/* nothing but the scrub counter can change until the next event */
static int quiet(const tnd_m_model_t *model) {
  for (int s = 0; s < 4; s++)
    if (model->stage[s].valid || model->spacing_pulse[s]) return 0;
  if (model->restart_cycle >= 0 || model->switch_cycle >= 0 || model->front.sweep_pending) return 0;
  if (model->side_valid) return 0;
  if (model->visit_due && (model->active.reg[TND_M_CTRL] & 1)) return 0;
  uint32_t ctrl = model->active.reg[TND_M_CTRL];
  return !((ctrl & 1) && (ctrl & 0x100)) && model->idle_count == 0;
}

static void run_through(tnd_m_model_t *model, int64_t target) {
  if (model->done_cycle == INT64_MIN) model->done_cycle = target - 1;
  while (model->done_cycle < target) {
    int64_t cycle = model->done_cycle + 1;
    int64_t next = model->fifo_count ? model->fifo[model->fifo_head].cycle : INT64_MAX;
    if (next > cycle && quiet(model))
      model->done_cycle = next - 1 < target ? next - 1 : target;
    else
      step(model, cycle);
  }
}

/* every input up to the horizon has been given, so the model may run up to LAG cycles before it */
static void catch_up(tnd_m_model_t *model) {
  if (model->horizon != INT64_MIN) run_through(model, model->horizon - LAG);
}

static void push_event(tnd_m_model_t *model, int64_t cycle, int kind, uint32_t addr, uint32_t data, uint32_t strb) {
  if (cycle <= model->done_cycle) {
    model->stats.late_events++;
    cycle = model->done_cycle + 1;
  }
  if (cycle < model->newest_cycle) {
    model->stats.late_events++;
    cycle = model->newest_cycle;
  }
  if (model->fifo_count == model->fifo_capacity) {
    int capacity = model->fifo_capacity ? 2 * model->fifo_capacity : 1024;
    event_t *fifo = malloc((size_t)capacity * sizeof(*fifo));
    if (!fifo) abort();
    for (int k = 0; k < model->fifo_count; k++) fifo[k] = model->fifo[(model->fifo_head + k) % model->fifo_capacity];
    free(model->fifo);
    model->fifo = fifo;
    model->fifo_head = 0;
    model->fifo_capacity = capacity;
  }
  event_t *event = &model->fifo[(model->fifo_head + model->fifo_count++) % model->fifo_capacity];
  event->cycle = cycle;
  event->kind = kind;
  event->addr = addr;
  event->data = data;
  event->strb = strb;
  model->newest_cycle = cycle;
  if (cycle - 1 > model->horizon) model->horizon = cycle - 1;
  catch_up(model);
}

void tnd_m_model_write(tnd_m_model_t *model, int64_t cycle, uint32_t addr, uint32_t data, uint32_t strb) {
  push_event(model, cycle, EVENT_WRITE, addr, data, strb);
}

void tnd_m_model_tick(tnd_m_model_t *model, int64_t cycle, uint32_t slot) {
  push_event(model, cycle, EVENT_TICK, 0, slot, 0);
}

void tnd_m_model_beat(tnd_m_model_t *model, int64_t cycle, int carrier, uint32_t tdata) {
  push_event(model, cycle, EVENT_BEAT, (uint32_t)carrier, tdata, 0);
}

/* a symbol word is written after its capture closed, so the burst's record is already queued: the newest
   record of the job gets dbe, because the word reaches its page marked */
static void mark_symbol_word(tnd_m_model_t *model, int job) {
  tnd_m_item_t *newest = NULL;
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    queue_t *q = &model->queue[c];
    for (int k = q->head; k < q->count; k++)
      if (q->items[k].ready && q->items[k].job == job && (!newest || q->items[k].order > newest->order))
        newest = &q->items[k];
  }
  if (!newest) {
    model->stats.faults_unknown++;
    return;
  }
  newest->record.hdr[0] |= (uint64_t)1 << 39;
}

/* a record already made becomes a header-only drop, whose header keeps the plan fields, gain, notch state and
   flags, and gives zero figures and iterations */
static void redo_as_drop(tnd_m_item_t *item, int cause, int dbe) {
  tnd_m_record_t *record = &item->record;
  uint64_t mask = (0x7ull << 24) | (0xFull << 28) | (0xFull << 32) | (0xFFFull << 44);
  record->hdr[0] = (record->hdr[0] & ~mask) | (3ull << 24) | ((uint64_t)cause << 28);
  if (dbe) record->hdr[0] |= 1ull << 39;
  record->hdr[2] &= ~0xFFFFFFFFFFull;
  record->n_beats = 0;
  record->last_keep = 0xFF;
  item->status = 3;
  item->cause = cause;
}

/* a job's event lost with its key word ends the job at a watchdog bound, and a capture link write lost with its
   key words leaves the poison page for timing recovery to read; the open capture takes the fault at its close, and
   a record already made is changed in its queue. A drop already made stays as it is, because a control memory
   error keeps cause 6 and an aborted capture is skipped by the cursors */
static void late_fault(tnd_m_model_t *model, int memory, int word) {
  if (memory == TND_M_FAULT_JOB_EVENT && tnd_m_front_stall_job(&model->front, word & (TND_M_JOBS - 1))) return;
  if (memory == TND_M_FAULT_LINK_WRITE && tnd_m_front_link_lost(&model->front, word)) return;
  tnd_m_item_t *found = NULL;
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    queue_t *q = &model->queue[c];
    if (memory == TND_M_FAULT_LINK_WRITE && c != (word & 31)) continue;
    for (int k = q->head; k < q->count; k++) {
      tnd_m_item_t *item = &q->items[k];
      if (!item->ready || item->job < 0) continue;
      if (memory == TND_M_FAULT_JOB_EVENT && item->job != (word & (TND_M_JOBS - 1))) continue;
      found = item;
    }
  }
  if (!found) {
    model->stats.faults_unknown++;
    return;
  }
  if (found->status == 3) return;
  if (memory == TND_M_FAULT_JOB_EVENT) redo_as_drop(found, 11, 0);
  else if (found->status != 2) redo_as_drop(found, 6, 1);
}

/* the record a job's burst will leave: its open capture, or else its newest record not yet compared */
static int job_ticket(tnd_m_model_t *model, int job) {
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    const tnd_m_carrier_t *car = &model->front.carrier[c];
    if (car->open && car->job_ok && car->job == job && car->ticket >= 0) return car->ticket;
  }
  int ticket = -1;
  int64_t newest = -1;
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    const queue_t *q = &model->queue[c];
    for (int k = q->head; k < q->count; k++)
      if (q->items[k].ready && q->items[k].job == job && q->items[k].order > newest) {
        newest = q->items[k].order;
        ticket = c << 24 | k;
      }
  }
  return ticket;
}

/* a data bit of a buffer word, as the capture entry (I in the high byte) or the symbol (I in the low byte) it
   holds */
static void flip_entry(int8_t *ent_i, int8_t *ent_q, int index, int symbol, int bit, int limit) {
  int n = 32 * index + (bit & 511) / 16, high = (bit % 16) >= 8;
  if (n >= limit) return;
  int8_t *value = (high != symbol) ? &ent_i[n] : &ent_q[n];
  *value = (int8_t)(*value ^ (1 << (bit % 8)));
}

static void job_fault(tnd_m_model_t *model, int memory, int word, int n_bits) {
  int job = word & (TND_M_JOBS - 1), capture_word = (word >> 8) - 1;

  /* a sample word of a capture still open is read after the flip, by the correlator too */
  if (memory == TND_M_FAULT_BUFFER_BIT) {
    capture_word = word >> 7;
    int index = capture_word & 511, symbol = (capture_word >> 9) & 1, bit = capture_word >> 10;
    for (int c = 0; c < TND_M_CARRIERS && !symbol; c++) {
      tnd_m_carrier_t *car = &model->front.carrier[c];
      if (!car->open || !car->job_ok || car->job != job) continue;
      flip_entry(car->burst.ent_i, car->burst.ent_q, index, 0, bit, TND_M_MAX_ENTRIES);
      return;
    }
  }

  /* a tile's data bit, as a flip of the matrix position it holds; check bits change nothing */
  if (memory == TND_M_FAULT_LLR_BIT) {
    int tile = (word >> 8) & 255, bit = word >> 16, index = bit / 5;
    if (bit >= 80) return;
    int row = 4 * (tile / 16) + index / 4, column = 4 * (tile % 16) + index % 4;
    capture_word = (row * 64 + column) * 5 + bit % 5;
  }
  if (n_bits == 0) {
    for (int k = model->n_job_faults - 1; k >= 0; k--)
      if (model->job_fault[k].memory == memory && model->job_fault[k].job == job &&
          model->job_fault[k].capture_word == capture_word) {
        model->job_fault[k] = model->job_fault[--model->n_job_faults];
        model->stats.faults_withdrawn++;
        return;
      }
    return;
  }
  int ticket = job_ticket(model, job);

  /* a grant the model has not run yet names the capture it will open */
  if (model->facts.follow && model->facts.grant_cycle[job] > model->done_cycle + TND_M_REQUEST_STAGE) ticket = -2;
  if (ticket == -1 || model->n_job_faults == JOB_FAULTS) {
    model->stats.faults_unknown++;
    return;
  }
  int k = model->n_job_faults++;
  model->job_fault[k].ticket = ticket;
  model->job_fault[k].memory = memory;
  model->job_fault[k].job = job;
  model->job_fault[k].capture_word = capture_word;
  model->job_fault[k].n_bits = n_bits;
  if (memory == TND_M_FAULT_DATA && capture_word >= 0 && capture_word < DET_WORDS)
    tnd_m_facts_det_flags(&model->facts, job, n_bits == 1 ? 1 : 2);
}

/* the errors that reach a record, applied when the scoreboard takes it. A sample word after the correlator's
   five is read by timing recovery only, which takes detected bursts, and so is every sample link. A corrected
   job row flags nothing, and a broken one drops the burst with fields as the row was read */
static void apply_job_faults(tnd_m_model_t *model, int ticket, tnd_m_item_t *item) {
  int flips[JOB_FAULTS], n_flips = 0, words[JOB_FAULTS], n_words = 0, samples = 0, symbols = 0;
  for (int k = 0; k < model->n_job_faults; k++) {
    if (model->job_fault[k].ticket != ticket) continue;
    int memory = model->job_fault[k].memory, code = model->job_fault[k].capture_word;
    if (memory == TND_M_FAULT_LLR_BIT) flips[n_flips++] = code;
    if (memory == TND_M_FAULT_BUFFER_BIT) {
      words[n_words++] = code;
      symbols |= (code >> 9) & 1;
      samples |= !((code >> 9) & 1);
    }
  }

  /* the stages behind a broken word run again on what it gives: timing recovery on the samples, carrier
     recovery on the symbols, the decoder on the LLRs */
#ifndef TND_M_FRONT_ONLY
  tnd_m_inputs_t *in = item->inputs;
  if ((n_flips > 0 || n_words > 0) && in && item->status <= 1) {
    uint64_t flags = item->record.hdr[0] & ((uint64_t)3 << 38);
    for (int k = 0; k < n_words; k++)
      if (!((words[k] >> 9) & 1)) flip_entry(in->burst.ent_i, in->burst.ent_q, words[k] & 511, 0, words[k] >> 10,
                                              TND_M_MAX_ENTRIES);
    if (samples) tnd_m_demod(&in->burst, model->bias, &in->demod);
    for (int k = 0; k < n_words; k++)
      if ((words[k] >> 9) & 1)
        flip_entry(in->demod.sym_i, in->demod.sym_q, words[k] & 511, 1, words[k] >> 10, in->demod.n_symbols);
    if (symbols) tnd_m_demod_symbols(&in->burst, &in->demod);
    tnd_m_back_flipped(&in->burst, &in->demod, flips, n_flips, &item->record);
    item->record.hdr[0] |= flags;
  }
#else
  (void)samples;
  (void)symbols;
#endif
  for (int k = 0; k < model->n_job_faults;) {
    if (model->job_fault[k].ticket != ticket) {
      k++;
      continue;
    }
    int memory = model->job_fault[k].memory, n_bits = model->job_fault[k].n_bits;
    int read = item->status != 2 || (memory == TND_M_FAULT_DATA && model->job_fault[k].capture_word >= 0 &&
                                     model->job_fault[k].capture_word < DET_WORDS);
    uint64_t flag = (uint64_t)1 << (n_bits == 1 ? 38 : 39);
    if (memory == TND_M_FAULT_LLR_BIT || memory == TND_M_FAULT_BUFFER_BIT) {
    } else if (memory == TND_M_FAULT_JOB_ROW) {
      if (n_bits == 2) {
        redo_as_drop(item, 6, 1);
        item->loose |= 2;
      }
    } else if (memory == TND_M_FAULT_DROP) {
      if (n_bits == 2 && item->status <= 1) redo_as_drop(item, 6, 1);
    } else if (read) {
      if (memory == TND_M_FAULT_LINK && n_bits == 2 && item->status != 3)
        redo_as_drop(item, 6, 1);
      else
        item->record.hdr[0] |= flag;
    }
    model->job_fault[k] = model->job_fault[--model->n_job_faults];
  }
}

/* a header of cause 2 reads its modulation, code and uw from the plan entry when egress sends it, which is
   before the scoreboard takes it; writes to the entry are refused until then, so an error planted in it is
   still there */
static void drop_plan_fields(const tnd_m_model_t *model, tnd_m_item_t *item) {
  if (item->status != 3 || item->cause != 2) return;
  if (model->plan_fault[item->bank & 1][item->plan_idx & 255] > model->done_cycle) return;
  item->record.hdr[0] &= ~((uint64_t)0x7F << 17);
  item->record.hdr[0] |= (uint64_t)1 << 39;
}

int tnd_m_model_payload_error(const tnd_m_model_t *model, int64_t first, int n) {
  int64_t hit = INT64_MAX;
  for (int k = 0; k < model->n_payload_faults; k++)
    if (model->payload_fault[k] >= first && model->payload_fault[k] < first + n && model->payload_fault[k] < hit)
      hit = model->payload_fault[k];
  return hit == INT64_MAX ? -1 : (int)(hit - first);
}

static void payload_fault(tnd_m_model_t *model, int64_t beat, int n_bits) {
  if (n_bits == 1) return;
  for (int k = 0; k < model->n_payload_faults; k++)
    if (model->payload_fault[k] == beat) {
      if (n_bits == 0) {
        model->payload_fault[k] = model->payload_fault[--model->n_payload_faults];
        model->stats.faults_withdrawn++;
      }
      return;
    }
  if (n_bits == 0) return;
  if (model->n_payload_faults == PAYLOAD_FAULTS) {
    model->stats.faults_unknown++;
    return;
  }
  model->payload_fault[model->n_payload_faults++] = beat;
}

/* the model runs behind its inputs, so an error is recorded with its cycle at once and every read from that
   cycle on sees it; a single-bit error is corrected on read and flags no header in these memories */
void tnd_m_model_fault(tnd_m_model_t *model, int64_t cycle, int memory, int word, int n_bits) {
  int64_t *at = NULL;
  if (n_bits > 0) model->stats.faults++;
  if (memory == TND_M_FAULT_PLAN) at = &model->plan_fault[(word >> 8) & 1][word & 255];
  if (memory == TND_M_FAULT_CCFG) at = &model->ccfg_fault[(word >> 5) & 1][word & 31];
  if (memory == TND_M_FAULT_UW_REQ || memory == TND_M_FAULT_UW_TAG) {
    if (n_bits == 2) tnd_m_facts_uw_fault(&model->facts, cycle, memory == TND_M_FAULT_UW_REQ ? 1 : 2);
    return;
  }
  if (memory == TND_M_FAULT_JOB_EVENT || memory == TND_M_FAULT_LINK_WRITE) {
    late_fault(model, memory, word);
    return;
  }
  if (memory == TND_M_FAULT_DATA || memory == TND_M_FAULT_JOB_ROW || memory == TND_M_FAULT_LINK ||
      memory == TND_M_FAULT_DROP || memory == TND_M_FAULT_LLR_BIT || memory == TND_M_FAULT_BUFFER_BIT) {
    job_fault(model, memory, word, n_bits);
    return;
  }
  if (memory == TND_M_FAULT_PAYLOAD) {
    payload_fault(model, word, n_bits);
    return;
  }
  if (memory == TND_M_FAULT_SYM_WORD) {
    if (n_bits == 2) mark_symbol_word(model, word);
    return;
  }
  if ((memory >= TND_M_FAULT_INGRESS_CTX && memory <= TND_M_FAULT_STAGING) || memory == TND_M_FAULT_CTX_C ||
      memory == TND_M_FAULT_CTX_C_SECOND) {
    int carrier = word & 31;
    if (model->n_visit_faults[carrier] == VISIT_FAULTS) {
      model->stats.faults_unknown++;
      return;
    }
    int k = model->n_visit_faults[carrier]++;
    model->visit_fault[carrier][k].cycle = cycle;
    model->visit_fault[carrier][k].memory = memory;
    model->visit_fault[carrier][k].n_bits = n_bits;
    return;
  }
  if (!at) model->stats.faults_unknown++;
  if (at && n_bits == 2 && cycle < *at) *at = cycle;
}

void tnd_m_model_advance(tnd_m_model_t *model, int64_t cycle) {
  if (cycle > model->horizon) model->horizon = cycle;
  catch_up(model);
}

void tnd_m_model_sync(tnd_m_model_t *model) { catch_up(model); }

tnd_m_facts_t *tnd_m_model_facts(tnd_m_model_t *model) { return &model->facts; }

/* boundary facts for the front end */

int tnd_m_sink_follows(const tnd_m_sink_t *model) { return model->facts.follow; }

int tnd_m_sink_job(tnd_m_sink_t *model, int carrier, int64_t cycle, int drop, int bank, int plan_idx, int *job) {
  int granted = tnd_m_facts_take_job(&model->facts, carrier, cycle, drop, bank, plan_idx, job);
  model->opening_job = granted && !drop ? *job : -1;
  return granted;
}

int tnd_m_sink_sweep_job(tnd_m_sink_t *model, int carrier, int64_t after, int bank, int plan_idx, int64_t *cycle) {
  return tnd_m_facts_take_sweep(&model->facts, carrier, after, bank, plan_idx, cycle);
}

void tnd_m_sink_sweep_missing(tnd_m_sink_t *model, int carrier, int bank, int plan_idx, int64_t cycle) {
  tnd_m_facts_sweep_missing(&model->facts, carrier, bank, plan_idx, cycle);
}

int tnd_m_sink_close_cause(tnd_m_sink_t *model, int job, int64_t cycle) {
  int aborted;
  return tnd_m_facts_close_cause(&model->facts, job, cycle, &aborted);
}

int tnd_m_sink_side_close(tnd_m_sink_t *model, int job, int64_t cycle, int64_t *sent) {
  return tnd_m_facts_close_at(&model->facts, job, cycle, sent);
}

int tnd_m_sink_reports(tnd_m_sink_t *model, int carrier, int64_t before, int job) {
  return model->facts.follow ? tnd_m_facts_reports(&model->facts, carrier, before, job) : 0;
}

void tnd_m_sink_det_request(tnd_m_sink_t *model, int64_t cycle, const tnd_m_burst_t *burst) {
  tnd_m_facts_det_request(&model->facts, cycle, burst->carrier, burst->bank, burst->plan_idx, burst->job, burst->ent_i,
                          burst->ent_q, burst->set.uw_threshold, burst->set.uw_bits);
}

void tnd_m_sink_det_settings(tnd_m_sink_t *model, const tnd_m_burst_t *burst) {
  tnd_m_facts_det_settings(&model->facts, burst->job, burst->set.uw_threshold, burst->set.uw_bits);
}

void tnd_m_sink_det_close(tnd_m_sink_t *model, int job, int64_t cycle, int cause) {
  tnd_m_facts_det_close(&model->facts, job, cycle, cause);
}

int tnd_m_sink_det_lost(tnd_m_sink_t *model, int job) { return tnd_m_facts_det_lost(&model->facts, job); }

int tnd_m_model_pending(tnd_m_model_t *model, int carrier) {
  tnd_m_model_sync(model);
  const queue_t *q = &model->queue[carrier & 31];
  int n = 0;
  while (q->head + n < q->count && q->items[q->head + n].ready) n++;
  return n;
}

int tnd_m_model_waiting(const tnd_m_model_t *model, int carrier) {
  const queue_t *q = &model->queue[carrier & 31];
  return q->count - q->head;
}

const tnd_m_item_t *tnd_m_model_pop(tnd_m_model_t *model, int carrier) {
  if (!tnd_m_model_pending(model, carrier)) return NULL;
  queue_t *q = &model->queue[carrier & 31];
  int ticket = (carrier & 31) << 24 | q->head;
  free(model->current.inputs);
  model->current = q->items[q->head];
  q->items[q->head++].inputs = NULL;
  /* the design gives the place back at carrier recovery's result or when the job is freed, which the model
     does not time, so the model gives it back later, when the header leaves */
  tnd_m_sink_uw_release(model, model->current.job, model->current.uw_hold);
  if (model->n_job_faults > 0) apply_job_faults(model, ticket, &model->current);
  drop_plan_fields(model, &model->current);
  return &model->current;
}

const tnd_m_stats_t *tnd_m_model_stats(tnd_m_model_t *model) {
  model->stats.samples = model->front.n_samples;
  model->stats.tokens = model->front.n_tokens;
  model->stats.opens = model->front.n_opens;
  model->stats.plan_errors = model->front.n_plan_errors;
  model->stats.disabled_closes = model->front.n_disabled_closes;
  return &model->stats;
}

/* DPI */

static tnd_m_model_t *dpi(void) {
  if (!dpi_model) dpi_model = tnd_m_model_new();
  return dpi_model;
}

void tnd_model_reset(void) {
  tnd_m_model_reset(dpi(), 0, 0);
  tnd_m_probe_reset();
}

void tnd_model_reset_release(int64_t cycle) {
  tnd_m_model_reset(dpi(), cycle, 1);
  tnd_m_probe_reset();
}

void tnd_model_follow(int on) { dpi()->facts.follow = on; }

void tnd_model_job(int64_t cycle, int carrier, int bank, int plan_idx, int slot, int drop, int gnt, int job) {
  tnd_m_facts_job(&dpi()->facts, cycle, carrier, bank, plan_idx, drop, gnt, job);
  if (gnt && !drop) tnd_m_probe_grant(job, carrier, bank, plan_idx, (uint32_t)slot);
}

void tnd_model_job_close(int64_t cycle, int job, int aborted, int cause) {
  tnd_m_facts_close(&dpi()->facts, cycle, job, aborted, cause);
  tnd_m_probe_close(job, aborted);
}

void tnd_model_det(int64_t cycle, int carrier, int job, int detected, int offset, int frac, int coarse_freq, int sbe,
                   int dbe, int lost) {
  tnd_m_facts_report(&dpi()->facts, cycle, carrier, job, detected, offset, frac, coarse_freq, sbe, dbe, lost);
  tnd_m_probe_report(job, detected);
}

void tnd_model_mem_flags(int on) { tnd_m_facts_mem_flags(&dpi()->facts, on); }

void tnd_model_fault(int64_t cycle, int memory, int word, int n_bits) {
  tnd_m_model_fault(dpi(), cycle, memory, word, n_bits);
}

int tnd_model_boundary_errors(void) { return dpi()->facts.errors; }

void tnd_model_boundary_finish(void) {
  tnd_m_model_t *model = dpi();
  catch_up(model);
  if (model->done_cycle != INT64_MIN) tnd_m_facts_finish(&model->facts, model->done_cycle - 2 * LAG);
  if (model->facts.follow)
    printf("  model: %" PRId64 " detection reports, %" PRId64 " paired with the model's requests, %" PRId64
           " planted errors told, %" PRId64 " of them withdrawn, %" PRId64 " written over by a visit, %" PRId64
           " without a burst\n",
           model->facts.reports, model->facts.paired, model->stats.faults, model->stats.faults_withdrawn,
           model->stats.faults_erased, model->stats.faults_unknown);
  fflush(stdout);
}

int tnd_model_open_captures(void) {
  tnd_m_model_t *model = dpi();
  int n = 0;
  tnd_m_model_sync(model);
  for (int c = 0; c < TND_M_CARRIERS; c++)
    for (int k = model->queue[c].head; k < model->queue[c].count; k++) n += !model->queue[c].items[k].ready;
  return n;
}

const char *tnd_model_boundary_message(void) {
  tnd_m_facts_t *facts = &dpi()->facts;
  if (facts->reported >= facts->errors || facts->reported >= 8) return "";
  return facts->message[facts->reported++];
}

void tnd_model_apb_write(int64_t cycle, int addr, int data, int strb) {
  tnd_m_model_write(dpi(), cycle, (uint32_t)addr, (uint32_t)data, (uint32_t)strb);
}

void tnd_model_tick(int64_t cycle, int slot) { tnd_m_model_tick(dpi(), cycle, (uint32_t)slot); }

void tnd_model_beat(int64_t cycle, int carrier, int tdata) {
  tnd_m_model_beat(dpi(), cycle, carrier, (uint32_t)tdata);
}

void tnd_model_advance(int64_t cycle) { tnd_m_model_advance(dpi(), cycle); }

int tnd_model_pending(int carrier) { return tnd_m_model_pending(dpi(), carrier); }

int tnd_model_pop(int carrier) { return tnd_m_model_pop(dpi(), carrier) != NULL; }

int64_t tnd_model_hdr(int beat) { return (int64_t)dpi()->current.record.hdr[beat & 3]; }

int tnd_model_n_beats(void) { return dpi()->current.record.n_beats; }

int64_t tnd_model_beat_data(int beat) {
  const tnd_m_record_t *record = &dpi()->current.record;
  return beat >= 0 && beat < record->n_beats ? (int64_t)record->beat[beat] : 0;
}

int tnd_model_last_keep(void) { return dpi()->current.record.last_keep; }

int tnd_model_loose_fields(void) { return dpi()->current.loose; }

int tnd_model_plan_id(void) { return dpi()->current.bank << 8 | dpi()->current.plan_idx; }

int tnd_model_payload_error(int64_t first, int n) { return tnd_m_model_payload_error(dpi(), first, n); }
