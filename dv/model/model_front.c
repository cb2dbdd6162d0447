#include "model_front.h"
#include "model_jobs.h"

#include <stddef.h>
#include <string.h>

#define COUNTER_MAX 0xFFFFFF
#define GAP_MAX 32
#define MAX_LENGTH 2560

enum { FCAUSE_NONE, FCAUSE_INVALID, FCAUSE_UNSORTED, FCAUSE_SHORT, FCAUSE_CONTROL };
enum { STATUS_DECODED = 0, STATUS_NOT_DETECTED = 2, STATUS_DROPPED = 3 };
enum { CAUSE_BUF_FULL = 1, CAUSE_NO_JOB = 2, CAUSE_OVERLAP = 3, CAUSE_UNSORTED = 4, CAUSE_SHORT = 5, CAUSE_CONTROL = 6, CAUSE_DISABLED = 7,
       CAUSE_INVALID = 8, CAUSE_NOT_REACHED = 9, CAUSE_NO_SAMPLE = 10, CAUSE_STALLED = 11 };

static const int cordic_angle[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

int64_t tnd_m_floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

static int64_t abs64(int64_t value) { return value < 0 ? -value : value; }

int tnd_m_agc_log(int64_t value) {
  if (value <= 0) return 0;
  int e = 63;
  while (!((value >> e) & 1)) e--;
  int64_t mantissa = e >= 3 ? value >> (e - 3) : value << (3 - e);
  return 8 * e + (int)(mantissa & 7);
}

/* plan entry fields */
static int entry_start(uint64_t entry) { return (int)((entry >> 5) & 0xFFFFFF); }
static int entry_length(uint64_t entry) { return (int)((entry >> 29) & 0xFFF); }
static int entry_modulation(uint64_t entry) { return (int)((entry >> 41) & 3); }
static int entry_code(uint64_t entry) { return (int)((entry >> 43) & 7); }
static int entry_uw(uint64_t entry) { return (int)((entry >> 46) & 3); }

int tnd_m_geometry(uint32_t code_entry, int modulation, int *n_data, int *n_symbols) {
  int short_cols = (int)(code_entry & 63);
  int short_rows = (int)((code_entry >> 6) & 63);
  int n = (code_entry >> 12) & 1 ? 64 : 32;
  *n_data = 0;
  *n_symbols = 0;
  if (modulation == 3 || short_rows >= n || short_cols >= n) return 0;
  int bits = (n - short_rows) * (n - short_cols);
  int per_symbol = modulation + 2;
  int data = (bits + per_symbol - 1) / per_symbol;
  *n_data = data;
  *n_symbols = 64 + data + 16 * (data / 256);
  return 1;
}

static int fetch_check(const tnd_m_view_t *view, uint64_t entry, int pos, int previous_start) {
  int n_data, n_symbols;
  int usable = tnd_m_geometry(view->code[entry_code(entry)], entry_modulation(entry), &n_data, &n_symbols);
  if (!usable || entry_length(entry) > MAX_LENGTH) return FCAUSE_INVALID;
  if (pos > 0 && entry_start(entry) <= previous_start) return FCAUSE_UNSORTED;
  if (entry_length(entry) < n_symbols) return FCAUSE_SHORT;
  return FCAUSE_NONE;
}

/* a plan word read in stage 2 of this sample has a double-bit error */
static int plan_broken(const tnd_m_view_t *view, int bank, int plan_idx, int64_t cycle) {
  return view->plan_fault[bank] && view->plan_fault[bank][plan_idx & 255] <= cycle + 1;
}

static int act_cause(int fcause) {
  switch (fcause) {
    case FCAUSE_INVALID: return CAUSE_INVALID;
    case FCAUSE_UNSORTED: return CAUSE_UNSORTED;
    case FCAUSE_SHORT: return CAUSE_SHORT;
    case FCAUSE_CONTROL: return CAUSE_CONTROL;
    default: return 0;
  }
}

static void copy_uw(tnd_m_settings_t *set, const tnd_m_view_t *view, int uw) {
  set->uw_threshold = (int)(view->reg[TND_M_DETECT] & 255);
  set->uw_bits[0] = view->uw[2 * uw];
  set->uw_bits[1] = view->uw[2 * uw + 1];
}

static void copy_settings(tnd_m_settings_t *set, const tnd_m_view_t *view, uint32_t code_entry, int uw) {
  const uint32_t *reg = view->reg;
  memset(set, 0, sizeof(*set));
  copy_uw(set, view, uw);
  set->ring_ratio = (int)((reg[TND_M_DETECT] >> 8) & 255);
  set->tr_kp_shift = (int)((reg[TND_M_LOOP] >> 4) & 15);
  set->tr_ki_shift = (int)((reg[TND_M_LOOP] >> 8) & 15);
  set->tr_kp2_shift = (int)((reg[TND_M_LOOP] >> 20) & 15);
  set->tr_ki2_shift = (int)((reg[TND_M_LOOP] >> 24) & 15);
  set->cr_kp_shift = (int)((reg[TND_M_LOOP] >> 12) & 15);
  set->cr_ki_shift = (int)((reg[TND_M_LOOP] >> 16) & 15);
  set->max_iter = (int)((reg[TND_M_CTRL] >> 4) & 7);
  set->early_stop = (int)((reg[TND_M_CTRL] >> 1) & 1);
  for (int h = 0; h < 8; h++) {
    uint32_t alpha = h < 5 ? reg[TND_M_ALPHA_LO] : reg[TND_M_ALPHA_HI];
    uint32_t beta = h < 5 ? reg[TND_M_BETA_LO] : reg[TND_M_BETA_HI];
    int shift = 6 * (h < 5 ? h : h - 5);
    set->alpha[h] = (int)((alpha >> shift) & 63);
    set->beta[h] = (int)((beta >> shift) & 63);
  }
  set->short_cols = (int)(code_entry & 63);
  set->short_rows = (int)((code_entry >> 6) & 63);
  set->long_code = (int)((code_entry >> 12) & 1);
}

/* fields every record of a plan entry carries */
static void plan_fields(tnd_m_burst_t *burst, int bank, uint32_t slot, int carrier, int plan_idx, uint64_t entry) {
  burst->carrier = carrier;
  burst->bank = bank;
  burst->plan_idx = plan_idx;
  burst->slot = slot;
  burst->start = entry_start(entry);
  burst->length = entry_length(entry);
  burst->modulation = entry_modulation(entry);
  burst->code = entry_code(entry);
  burst->uw = entry_uw(entry);
}

void tnd_m_front_reset(tnd_m_front_t *front) {
  memset(front, 0, sizeof(*front));
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    tnd_m_carrier_t *car = &front->carrier[c];
    tnd_notch_ctx_reset(&car->notch);
    car->k = GAP_MAX;
    car->ticket = -1;
    car->job_ok = 1;
    car->job = car->newest_job = -1;
    car->hold_until = INT64_MIN;
  }
  front->sweep_start = -1;
}

static int agc_scale(int x, int gain) {
  int exponent = gain >> 3;
  int64_t product = (int64_t)x * (8 + (gain & 7));
  int64_t y;
  if (exponent >= 19)
    y = product * ((int64_t)1 << (exponent - 19));
  else
    y = tnd_m_floor_shift(product + ((int64_t)1 << (18 - exponent)), 19 - exponent);
  return (int)clamp64(y, -127, 127);
}

/* parabola through the peak and its neighbours, (hi - lo) / (2 (2 peak - lo - hi)) sample in 2^-8 sample,
   truncated towards zero and held to +-127; 0 at the first and last offset */
static int peak_fraction(const int64_t *magnitude, int d) {
  if (d == 0 || d == TND_M_OFFSETS - 1) return 0;
  int64_t lo = magnitude[d - 1], hi = magnitude[d + 1];
  int64_t den = 2 * magnitude[d] - lo - hi;
  int64_t q = (hi > lo ? hi - lo : lo - hi) * 128 / den;
  if (q > 127) q = 127;
  return (int)(hi < lo ? -q : q);
}

void tnd_m_uw_detect(const int8_t *ent_i, const int8_t *ent_q, const uint64_t uw_bits[2], int threshold,
                     int *detected, int *offset, int *frac, int *coarse_freq, int64_t *peak, int64_t *energy) {
  int64_t yr[TND_M_DET_ENTRIES], yi[TND_M_DET_ENTRIES];
  int64_t window = 0;
  for (int n = 0; n < TND_M_DET_ENTRIES; n++) window += ent_i[n] * ent_i[n] + ent_q[n] * ent_q[n];
  for (int n = 2; n < TND_M_DET_ENTRIES; n++) {
    yr[n] = ent_i[n] * ent_i[n - 2] + ent_q[n] * ent_q[n - 2];
    yi[n] = ent_q[n] * ent_i[n - 2] - ent_i[n] * ent_q[n - 2];
  }

  /* differential uw */
  static const int phase_of_bits[4] = {0, 1, 3, 2};
  int phase[64], step[64];
  for (int m = 0; m < 64; m++) phase[m] = phase_of_bits[(uw_bits[m / 32] >> (2 * (m % 32))) & 3];
  for (int m = 1; m < 64; m++) step[m] = (phase[m] - phase[m - 1]) & 3;

  /* correlation and peak */
  int64_t best = -1, best_r = 0, best_i = 0;
  int64_t magnitude_of[TND_M_OFFSETS];
  int best_d = 0;
  for (int d = 0; d < TND_M_OFFSETS; d++) {
    int64_t cr = 0, ci = 0;
    for (int m = 1; m < 64; m++) {
      int n = d + 2 * m;
      switch (step[m]) {
        case 0: cr += yr[n]; ci += yi[n]; break;
        case 1: cr += yi[n]; ci -= yr[n]; break;
        case 2: cr -= yr[n]; ci -= yi[n]; break;
        default: cr -= yi[n]; ci += yr[n]; break;
      }
    }
    int64_t a = abs64(cr), b = abs64(ci);
    int64_t hi = a > b ? a : b, lo = a > b ? b : a;
    int64_t magnitude = hi + (lo >> 2) + (lo >> 3);
    magnitude_of[d] = magnitude;
    if (magnitude > best) {
      best = magnitude;
      best_d = d;
      best_r = cr;
      best_i = ci;
    }
  }

  /* coarse frequency by vectoring */
  int64_t x = best_r, y = best_i;
  uint32_t z = 0;
  if (x < 0) {
    x = -best_r;
    y = -best_i;
    z = 32768;
  }
  for (int i = 0; i < 14; i++) {
    int64_t dx = tnd_m_floor_shift(y, i), dy = tnd_m_floor_shift(x, i);
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += (uint32_t)cordic_angle[i];
    } else {
      x -= dx;
      y += dy;
      z -= (uint32_t)cordic_angle[i];
    }
    z &= 0xFFFF;
  }

  *detected = window > 0 && 256 * best >= (int64_t)threshold * window;
  *offset = best_d - 16;
  *frac = peak_fraction(magnitude_of, best_d);
  *coarse_freq = z >= 32768 ? (int)z - 65536 : (int)z;
  if (peak) *peak = best;
  if (energy) *energy = window;
}

static void finish_capture(tnd_m_carrier_t *car, tnd_m_sink_t *sink) {
  tnd_m_burst_t *burst = &car->burst;
  burst->spacing = car->spacing;
  burst->step = car->step_off != 0;
  burst->step_entry = car->step_off;
  tnd_m_sink_finish(sink, car->ticket, burst);
  car->ticket = -1;
  car->open = 0;
  car->unserved = 0;
  car->det_pending = 0;
  car->k = 1;
}

/* a capture without a job stored nothing and sent no snapshot or close, so its header is the drop run's */
static void no_job_fields(tnd_m_carrier_t *car) {
  tnd_m_burst_t *burst = &car->burst;
  burst->status = STATUS_DROPPED;
  burst->cause = CAUSE_NO_JOB;
  burst->gain = 0;
  burst->notch_state[0] = burst->notch_state[1] = 0;
  burst->detected = burst->offset = burst->frac = burst->coarse_freq = 0;
  burst->sbe = 0;
  car->spacing = 0;
  car->step_off = 0;
}

static void close_capture(tnd_m_carrier_t *car, tnd_m_sink_t *sink, int64_t cycle) {
  tnd_m_burst_t *burst = &car->burst;

  /* the last word is completed with the older ring contents */
  int entries = 2 * car->length + 32;
  int rounded = (entries + 31) / 32 * 32;
  burst->n_entries = entries;
  for (int n = entries; n < rounded && n < TND_M_MAX_ENTRIES; n++) {
    burst->ent_i[n] = burst->ent_i[n - 32];
    burst->ent_q[n] = burst->ent_q[n - 32];
  }

  if (!car->job_ok) {
    no_job_fields(car);
    finish_capture(car, sink);
    return;
  }
  int close_cause = tnd_m_sink_close_cause(sink, car->job, cycle + TND_M_CLOSE_STAGE);
  tnd_m_sink_det_close(sink, car->job, cycle + TND_M_CLOSE_STAGE, close_cause > 0 ? close_cause : 0);
  if (close_cause == CAUSE_BUF_FULL) {
    burst->status = STATUS_DROPPED;
    burst->cause = CAUSE_BUF_FULL;
    finish_capture(car, sink);
    return;
  }

  /* a lost answer frees the chain as for a burst not detected, and the header is the drop's */
  if (tnd_m_sink_det_lost(sink, car->job) == TND_M_DET_LOST) {
    burst->status = STATUS_DROPPED;
    burst->cause = CAUSE_CONTROL;
    burst->dbe = 1;
    burst->detected = burst->offset = burst->frac = burst->coarse_freq = 0;
    finish_capture(car, sink);
    return;
  }

  /* no answer at all: the timing watchdog ends the job, and the header keeps the flags collected so far */
  if (tnd_m_sink_det_lost(sink, car->job) == TND_M_DET_UNANSWERED) {
    burst->status = STATUS_DROPPED;
    burst->cause = CAUSE_STALLED;
    burst->detected = burst->offset = burst->coarse_freq = 0;
    finish_capture(car, sink);
    return;
  }

  tnd_m_uw_detect(burst->ent_i, burst->ent_q, burst->set.uw_bits, burst->set.uw_threshold, &burst->detected,
                  &burst->offset, &burst->frac, &burst->coarse_freq, NULL, NULL);
  burst->status = burst->detected ? STATUS_DECODED : STATUS_NOT_DETECTED;
  burst->cause = 0;
  if (!burst->detected) tnd_m_sink_uw_release(sink, car->job, burst->uw_hold);

  /* timing recovery walks the chain of a detected burst only, and meets the poison page there */
  if (car->link_lost && burst->detected) {
    burst->status = STATUS_DROPPED;
    burst->cause = CAUSE_CONTROL;
    burst->dbe = 1;
  } else if (car->stalled) {
    burst->status = STATUS_DROPPED;
    burst->cause = CAUSE_STALLED;
  } else if (burst->uw_hold == TND_M_UW_UNSAVED) {
    /* taken while its UW had no place in carrier recovery's store */
    burst->status = STATUS_DROPPED;
    burst->cause = CAUSE_CONTROL;
    burst->dbe = 1;
  }

  /* alone, the model lets the correlator report before the close, so the next sample commits */
  if (burst->detected && !tnd_m_sink_follows(sink)) car->det = 1;
  finish_capture(car, sink);
}

static void open_capture(tnd_m_carrier_t *car, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle,
                         int carrier, int plan_idx, uint64_t entry) {
  tnd_m_burst_t *burst = &car->burst;
  uint32_t code_entry = view->code[entry_code(entry)];
  burst->step = burst->step_entry = burst->spacing = 0;
  burst->sbe = burst->dbe = 0;
  burst->gain = 0;
  burst->notch_state[0] = burst->notch_state[1] = 0;
  burst->notch_frac[0] = burst->notch_frac[1] = 0;
  burst->detected = burst->offset = burst->frac = burst->coarse_freq = 0;
  burst->status = STATUS_DECODED;
  burst->cause = 0;
  burst->uw_hold = 0;
  plan_fields(burst, view->bank, view->slot, carrier, plan_idx, entry);
  tnd_m_geometry(code_entry, burst->modulation, &burst->n_data, &burst->n_symbols);
  copy_settings(&burst->set, view, code_entry, burst->uw);
  burst->n_entries = 0;
  car->job_ok = tnd_m_sink_job(sink, carrier, cycle + TND_M_REQUEST_STAGE, 0, view->bank, plan_idx, &car->job);
  burst->job = car->job;
  car->ticket = tnd_m_sink_reserve(sink, carrier);
  car->open = 1;
  car->length = burst->length;
  car->step_off = 0;
  car->spacing = 0;
  car->snapped = 0;
  car->det_pending = 0;
  car->stalled = car->link_lost = car->unserved = 0;
  car->ctx_c_lost = 0;
}

static void drop_entry(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int bank, uint32_t slot, int carrier,
                       int plan_idx, uint64_t entry, int cause) {
  int job;
  tnd_m_burst_t *burst = &front->drop;
  memset(burst, 0, offsetof(tnd_m_burst_t, ent_i));
  memset(&burst->set, 0, sizeof(burst->set));
  burst->detected = burst->offset = burst->frac = burst->coarse_freq = 0;
  plan_fields(burst, bank, slot, carrier, plan_idx, entry);
  burst->status = STATUS_DROPPED;
  burst->job = -1;

  /* a drop that finds no job joins a drop run, whose headers say no job */
  if (!tnd_m_sink_job(sink, carrier, cycle + TND_M_REQUEST_STAGE, 1, bank, plan_idx, &job))
    cause = CAUSE_NO_JOB;
  burst->cause = cause;
  burst->dbe = burst->cause == CAUSE_CONTROL;
  burst->loose = burst->dbe;
  front->n_plan_errors++;
  tnd_m_sink_finish(sink, tnd_m_sink_reserve(sink, carrier), burst);
}

static void end_capture(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int cause);

/* a set restart flag: the walk starts again in the bank of the entry */
static void restart(tnd_m_carrier_t *car, const tnd_m_view_t *view) {
  car->counter = 0;
  car->fetched = 0;
  car->pos = 0;
  car->bank = view->bank;
}

void tnd_m_front_sample(tnd_m_front_t *front, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle,
                        int carrier, int in_i, int in_q, uint32_t ccfg) {
  tnd_m_carrier_t *car = &front->carrier[carrier];
  const uint32_t *reg = view->reg;
  front->n_samples++;

  /* a capture left without samples from one tick to the next ends before the sample */
  if (car->unserved && car->open) end_capture(front, sink, cycle, carrier, CAUSE_NO_SAMPLE);

  /* superframe restart and sample count */
  if (car->restart) restart(car, view);
  car->restart = 0;
  car->unserved = 0;
  int counter = car->counter;
  if (car->counter < COUNTER_MAX) car->counter++;
  int spacing = car->spacing_pending;
  car->spacing_pending = 0;

  /* plan walk */
  int opening = 0, lateness = 0;
  {
    uint32_t index = view->plan_index[view->bank][carrier];
    const uint64_t *plan = view->plan[view->bank];
    int first = (int)(index & 255);
    int count = (int)((index >> 8) & 511);
    int plan_idx = (first + car->pos) & 255;
    if (!car->fetched && car->pos < count) {
      uint64_t entry = plan[plan_idx];
      car->fetched_broken = plan_broken(view, view->bank, plan_idx, cycle);
      car->fcause = car->fetched_broken ? FCAUSE_CONTROL : fetch_check(view, entry, car->pos, car->start);
      /* a broken entry keeps the previous start for the next entry's order check and acts at once */
      if (!car->fetched_broken) car->start = entry_start(entry);
      car->fetched = 1;
    } else if (car->fetched && (counter >= car->start || car->fcause == FCAUSE_CONTROL) &&
               cycle + 2 > car->hold_until) {
      uint64_t entry = plan[plan_idx];
      lateness = counter - car->start;
      int cause = act_cause(car->fcause);
      if (!cause && plan_broken(view, view->bank, plan_idx, cycle)) cause = CAUSE_CONTROL;
      if (!cause && (car->open || car->k <= 16 + lateness || lateness > 15)) cause = CAUSE_OVERLAP;
      car->pos++;
      car->fetched = 0;
      front->n_acts++;
      if (cause) {
        drop_entry(front, sink, cycle, view->bank, view->slot, carrier, plan_idx, entry, cause);
      } else {
        open_capture(car, sink, view, cycle, carrier, plan_idx, entry);
        opening = 1;
        front->n_opens++;
      }
    }
    car->more = car->pos < count;
  }
  int capture_open = car->open;

  /* notch bank */
  tnd_notch_cfg_t notch_cfg;
  notch_cfg.notch_enable = (int)((ccfg >> 1) & 3);
  notch_cfg.notch_ksel = (int)((ccfg >> 3) & 15);
  notch_cfg.mu_shift = (int)((ccfg >> 7) & 15);
  notch_cfg.conv_engage = (int)(reg[TND_M_NOTCH] & 255);
  notch_cfg.conv_release = (int)((reg[TND_M_NOTCH] >> 8) & 255);
  notch_cfg.pwr_engage = (int)((reg[TND_M_NOTCH] >> 16) & 15);
  notch_cfg.pwr_release = (int)((reg[TND_M_NOTCH] >> 20) & 15);
  notch_cfg.hold = (int)((reg[TND_M_NOTCH] >> 24) & 255);
  int key = tnd_fe_in_power(&car->notch, in_i, in_q);
  tnd_notch_out_t out = tnd_notch_entry(&car->notch, &notch_cfg, 0, in_i, in_q, key, capture_open);

  /* agc gain */
  int target = (int)((ccfg >> 11) & 255);
  int init_gain = (int)((ccfg >> 19) & 255);
  int loop_gain = (int)clamp64(144 + tnd_m_agc_log(target) - (tnd_m_agc_log(car->agc_pow) + 1) / 2, 1, 255);
  int base_gain = car->base ? car->base : init_gain;
  int gain;
  if (opening) {
    gain = base_gain;
    car->step_done = 0;
  } else if (capture_open && out.engage_event && !car->step_done) {
    gain = car->gain + 4 * notch_cfg.pwr_engage;
    if (gain > 255) gain = 255;
    car->step_done = 1;
  } else if (capture_open) {
    gain = car->gain;
  } else {
    gain = base_gain;
  }
  car->gain = gain;
  int y_i = agc_scale(out.out_i, gain);
  int y_q = agc_scale(out.out_q, gain);

  /* base gain of a detected capture; a report is taken while its job is the carrier's newest, and one that
     arrives in this sample's stage-5 cycle wins over the clear */
  int follow = tnd_m_sink_follows(sink);
  int64_t agc_cycle = cycle + TND_M_AGC_STAGE;
  if (follow && tnd_m_sink_reports(sink, carrier, agc_cycle, car->newest_job)) car->det = 1;
  if (opening) car->newest_job = car->job_ok ? car->job : -1;
  if (!capture_open && car->det) {
    car->base = loop_gain;
    car->det = 0;
  }
  if (opening) car->det = 0;
  if (follow && tnd_m_sink_reports(sink, carrier, agc_cycle + 1, car->newest_job)) car->det = 1;

  /* agc estimate */
  int64_t power = 16 * ((int64_t)out.out_i * out.out_i + (int64_t)out.out_q * out.out_q);
  if (out.engaged != car->eng_last) {
    car->agc_pow = power;
    car->settle = 31;
  } else {
    int settle = car->settle;
    int update = capture_open || settle > 0;
    if (settle > 0) car->settle = settle - 1;
    if (update && car->agc_pow == 0) {
      car->agc_pow = power;
    } else if (update) {
      int shift = settle > 0 ? 3 : (int)(reg[TND_M_LOOP] & 15);
      car->agc_pow += tnd_m_floor_shift(power - car->agc_pow, shift);
    }
  }
  car->eng_last = out.engaged;

  /* capture */
  if (capture_open) {
    tnd_m_burst_t *burst = &car->burst;
    int k = opening ? 16 + lateness : car->k + 1;
    if (opening) {
      for (int j = 0; j < k; j++) {
        int p = (car->ring_pos - k + j) & (TND_M_RING - 1);
        burst->ent_i[j] = car->ring_i[p];
        burst->ent_q[j] = car->ring_q[p];
      }
      car->engaged_open = out.engaged;
    }
    burst->ent_i[k] = (int8_t)y_i;
    burst->ent_q[k] = (int8_t)y_q;
    burst->n_entries = k + 1;
    if (k == 144 && car->job_ok) {
      burst->gain = gain;
      burst->notch_state[0] = out.state[0];
      burst->notch_state[1] = out.state[1];
      burst->notch_frac[0] = out.frac[0];
      burst->notch_frac[1] = out.frac[1];
      car->snapped = 1;
    }
    if (k == TND_M_DET_ENTRIES) {
      copy_uw(&burst->set, view, burst->uw);
      if (car->job_ok) burst->uw_hold = tnd_m_sink_uw_take(sink, car->job, burst->uw);
      car->det_pending = 1;
      /* the request leaves the sequencer 8 cycles after stage 1, and an idle correlator takes it one later */
      car->det_due = cycle + TND_M_DET_STAGE + 1;
      if (car->job_ok) tnd_m_sink_det_request(sink, cycle + TND_M_DET_STAGE, burst);
    }
    if (!car->step_off && !opening && out.engaged != car->engaged_open) car->step_off = k - 16;
    if (spacing) car->spacing = 1;
    car->k = k;
    if (k == 2 * car->length + 31) close_capture(car, sink, cycle);
  } else if (car->k < GAP_MAX) {
    car->k++;
  }

  /* staging ring */
  car->ring_i[car->ring_pos] = (int8_t)y_i;
  car->ring_q[car->ring_pos] = (int8_t)y_q;
  car->ring_pos = (car->ring_pos + 1) & (TND_M_RING - 1);
}

/* a visit that ends the open capture early: disabled carrier or broken configuration word. A pipeline visit
   sends its close from stage 9, a side visit in the cycle given by *close_cycle, which returns the cycle in
   which the design sent it (-1 when not known) */
static void end_capture_close(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int cause,
                              int side, int64_t *close_cycle);

static void end_capture(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int cause) {
  end_capture_close(front, sink, cycle, carrier, cause, 0, NULL);
}

static void end_capture_close(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int cause,
                              int side, int64_t *close_cycle) {
  tnd_m_carrier_t *car = &front->carrier[carrier];
  tnd_m_burst_t *burst = &car->burst;

  /* a context error a token found ends the capture first */
  if (car->ctx_error_pending) cause = CAUSE_CONTROL;
  car->ctx_error_pending = 0;
  if (car->ctx_c_lost && cause == CAUSE_CONTROL) {
    car->step_off = 0;
    car->spacing = 0;
    burst->sbe = 0;
  }
  car->ctx_c_lost = 0;
  burst->status = STATUS_DROPPED;
  burst->cause = cause;
  burst->dbe |= cause == CAUSE_CONTROL;
  if (!car->job_ok) {
    no_job_fields(car);
    burst->dbe = 0;
  } else if (side) {
    int64_t sent = -1;
    int close_cause = tnd_m_sink_side_close(sink, car->job, *close_cycle, &sent);
    tnd_m_sink_det_close(sink, car->job, sent >= 0 ? sent : *close_cycle, close_cause > 0 ? close_cause : cause);
    if (close_cause == CAUSE_BUF_FULL && cause == CAUSE_DISABLED) burst->cause = CAUSE_BUF_FULL;
    *close_cycle = sent;
  } else {
    int close_cause = tnd_m_sink_close_cause(sink, car->job, cycle + TND_M_CLOSE_STAGE);
    tnd_m_sink_det_close(sink, car->job, cycle + TND_M_CLOSE_STAGE, close_cause > 0 ? close_cause : cause);
    if (close_cause == CAUSE_BUF_FULL && cause == CAUSE_DISABLED) burst->cause = CAUSE_BUF_FULL;
  }
  front->n_disabled_closes++;
  finish_capture(car, sink);
}

void tnd_m_front_token(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, uint32_t ccfg) {
  tnd_m_carrier_t *car = &front->carrier[carrier];
  front->n_tokens++;
  if (!car->open) return;
  if (!(ccfg & 1)) end_capture(front, sink, cycle, carrier, CAUSE_DISABLED);
  else if (car->unserved) end_capture(front, sink, cycle, carrier, CAUSE_NO_SAMPLE);
}

int64_t tnd_m_front_side(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int enable,
                         int64_t close_at) {
  tnd_m_carrier_t *car = &front->carrier[carrier];
  int64_t close_cycle = close_at;
  front->n_side_visits++;
  if (!car->open) return -1;
  if (!enable) end_capture_close(front, sink, cycle, carrier, CAUSE_DISABLED, 1, &close_cycle);
  else if (car->unserved) end_capture_close(front, sink, cycle, carrier, CAUSE_NO_SAMPLE, 1, &close_cycle);
  else return -1;
  return close_cycle >= 0 ? close_cycle : close_at;
}

void tnd_m_front_ccfg_error(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier) {
  if (front->carrier[carrier].open) end_capture(front, sink, cycle, carrier, CAUSE_CONTROL);
}

void tnd_m_front_ctx_error(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int token) {
  tnd_m_carrier_t *car = &front->carrier[carrier];
  if (token) {
    car->ctx_error_pending = 1;
    return;
  }
  car->ctx_error_pending = 0;
  if (car->open) end_capture(front, sink, cycle, carrier, CAUSE_CONTROL);
}

void tnd_m_front_ctx_c_error(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int token) {
  tnd_m_carrier_t *car = &front->carrier[carrier];
  if (car->open) car->ctx_c_lost = 1;
  tnd_m_front_ctx_error(front, sink, cycle, carrier, token);
}

int tnd_m_front_stall_job(tnd_m_front_t *front, int job) {
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    tnd_m_carrier_t *car = &front->carrier[c];
    if (!car->open || !car->job_ok || car->job != job) continue;
    car->stalled = 1;
    return 1;
  }
  return 0;
}

int tnd_m_front_link_lost(tnd_m_front_t *front, int carrier) {
  tnd_m_carrier_t *car = &front->carrier[carrier & (TND_M_CARRIERS - 1)];
  if (!car->open || !car->job_ok) return 0;
  car->link_lost = 1;
  return 1;
}

void tnd_m_front_staging_error(tnd_m_front_t *front, int carrier, int n_bits) {
  tnd_m_carrier_t *car = &front->carrier[carrier];
  if (!car->open) return;
  if (n_bits == 1) car->burst.sbe = 1;
  else car->burst.dbe = 1;
}

void tnd_m_front_tick(tnd_m_front_t *front, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle) {
  /* a tick while a sweep runs breaks the rules, so its entries are given up at once */
  if (front->sweep_pending) tnd_m_front_sweep(front, sink, view, INT64_MAX);

  /* a flag still set means no sample since the previous tick */
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    tnd_m_carrier_t *car = &front->carrier[c];
    if (car->open && car->restart) car->unserved = 1;
    car->sweep_cause = car->restart ? CAUSE_NO_SAMPLE : (car->more ? CAUSE_NOT_REACHED : 0);
    car->sweep_first = car->restart ? 0 : car->pos;
    car->sweep_done = car->sweep_count = 0;
    car->sweep_bank = view->bank;
    car->sweep_slot = view->previous_slot;
    car->hold_until = INT64_MAX;
    car->restart = 1;
  }
  front->sweep_start = cycle + 6;
  front->sweep_pending = 1;
}

static void sweep_record(tnd_m_front_t *front, tnd_m_sink_t *sink, tnd_m_carrier_t *car, int carrier, int granted) {
  tnd_m_burst_t *burst = &front->drop;
  int k = car->sweep_done;
  memset(burst, 0, offsetof(tnd_m_burst_t, ent_i));
  memset(&burst->set, 0, sizeof(burst->set));
  plan_fields(burst, car->sweep_bank, car->sweep_slot, carrier, (car->sweep_first + k) & 255, car->sweep_entry[k]);
  burst->n_data = burst->n_symbols = 0;
  burst->status = STATUS_DROPPED;
  burst->cause = granted ? car->sweep_cause : CAUSE_NO_JOB;
  burst->job = -1;
  front->n_plan_errors++;
  tnd_m_sink_finish(sink, car->sweep_ticket[k], burst);
  car->sweep_done++;
}

/* the design sends a swept entry's request when the plan and request ports are free, so the model takes the
   request in whatever cycle it comes and releases the carrier the cycle after its last one */
void tnd_m_front_sweep(tnd_m_front_t *front, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle) {
  if (!front->sweep_pending || cycle < front->sweep_start) return;

  /* first cycle: carriers without entries left go free, the others reserve a record for each entry */
  if (front->sweep_pending == 1) {
    front->sweep_pending = 2;
    for (int c = 0; c < TND_M_CARRIERS; c++) {
      tnd_m_carrier_t *car = &front->carrier[c];
      uint32_t index = view->plan_index[car->sweep_bank][c];
      int first = (int)(index & 255);
      int count = (int)((index >> 8) & 511);
      car->sweep_first = first + car->sweep_first;
      car->sweep_done = 0;
      car->sweep_count = 0;
      if (car->sweep_cause) {
        for (int pos = car->sweep_first - first; pos < count && car->sweep_count < 256; pos++) {
          car->sweep_entry[car->sweep_count] = view->plan[car->sweep_bank][(first + pos) & 255];
          car->sweep_ticket[car->sweep_count] = tnd_m_sink_reserve(sink, c);
          car->sweep_count++;
        }
      }
      if (!car->sweep_count) car->hold_until = front->sweep_start;
    }
  }

  /* swept entries pair with the design's drop requests in plan order */
  int left = 0;
  int64_t taken_at = front->sweep_start;
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    tnd_m_carrier_t *car = &front->carrier[c];
    while (car->sweep_done < car->sweep_count) {
      int plan_idx = (car->sweep_first + car->sweep_done) & 255;
      int granted;
      if (!tnd_m_sink_follows(sink)) {
        granted = 1;
        taken_at += 3;
      } else if (cycle == INT64_MAX || cycle > front->sweep_start + 2048) {
        tnd_m_sink_sweep_missing(sink, c, car->sweep_bank, plan_idx, front->sweep_start);
        granted = 1;
      } else {
        granted = tnd_m_sink_sweep_job(sink, c, front->sweep_start, car->sweep_bank, plan_idx, &taken_at);
        if (granted < 0) break;
      }
      sweep_record(front, sink, car, c, granted);
      if (car->sweep_done == car->sweep_count) {
        car->hold_until = taken_at + 1;
        car->pos = 0;
        car->more = 1;
      }
    }
    left += car->sweep_count - car->sweep_done;
  }
  if (!left) front->sweep_pending = 0;
}

void tnd_m_front_spacing(tnd_m_front_t *front, int carrier) { front->carrier[carrier].spacing_pending = 1; }

void tnd_m_front_switch(tnd_m_front_t *front, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle) {
  for (int c = 0; c < TND_M_CARRIERS; c++) {
    tnd_m_carrier_t *car = &front->carrier[c];
    if (!car->open || !car->det_pending || car->det_due < cycle) continue;
    copy_uw(&car->burst.set, view, car->burst.uw);
    if (!car->job_ok) continue;
    tnd_m_sink_det_settings(sink, &car->burst);
    tnd_m_sink_uw_release(sink, car->job, car->burst.uw_hold);
    car->burst.uw_hold = tnd_m_sink_uw_take(sink, car->job, car->burst.uw);
  }
}
