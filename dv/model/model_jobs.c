#include "model_jobs.h"

#include "model_front.h"

#include <inttypes.h>
#include <stdarg.h>
#include <stdio.h>
#include <string.h>

/* a request seen more than this many cycles away from the model's own belongs to another act */
#define REQUEST_SLACK 3

static void mismatch(tnd_m_facts_t *facts, const char *format, ...) {
  facts->errors++;
  int slot = facts->errors - 1;
  if (slot >= 8) return;
  va_list args;
  va_start(args, format);
  vsnprintf(facts->message[slot], sizeof(facts->message[slot]), format, args);
  va_end(args);
}

void tnd_m_facts_reset(tnd_m_facts_t *facts) {
  int follow = facts->follow, mem_flags_off = facts->mem_flags_off;
  memset(facts, 0, sizeof(*facts));
  facts->follow = follow;
  facts->mem_flags_off = mem_flags_off;
}

void tnd_m_facts_mem_flags(tnd_m_facts_t *facts, int on) { facts->mem_flags_off = !on; }

void tnd_m_facts_job(tnd_m_facts_t *facts, int64_t cycle, int carrier, int bank, int plan_idx, int drop, int gnt,
                     int job) {
  carrier &= 31;
  if (facts->request_count[carrier] == TND_M_JOB_FACTS) {
    mismatch(facts, "carrier %d: more than %d job requests ahead of the model", carrier, TND_M_JOB_FACTS);
    return;
  }
  int slot = (facts->request_head[carrier] + facts->request_count[carrier]++) % TND_M_JOB_FACTS;
  tnd_m_job_fact_t *fact = &facts->request[carrier][slot];
  fact->cycle = cycle;
  fact->bank = bank;
  fact->plan_idx = plan_idx;
  fact->drop = drop;
  fact->gnt = gnt;
  fact->job = job & (TND_M_JOBS - 1);
  if (gnt) {
    facts->grants++;
    facts->grant_cycle[fact->job] = cycle;
    facts->det_flags[fact->job] = 0;
  } else {
    facts->refusals++;
  }
}

/* detection requests */

static tnd_m_det_request_t *det_at(tnd_m_facts_t *facts, int k) {
  return &facts->det[(facts->det_head + k) % TND_M_DET_REQUESTS];
}

/* settled requests leave the head of the queue */
static void det_drop_settled(tnd_m_facts_t *facts) {
  while (facts->det_count > 0 && !det_at(facts, 0)->waiting) {
    facts->det_head = (facts->det_head + 1) % TND_M_DET_REQUESTS;
    facts->det_count--;
  }
}

/* a request whose request and tag words are both lost gets no answer, so it waits for no report */
static void uw_words_lost(tnd_m_facts_t *facts, tnd_m_det_request_t *request, int words) {
  request->lost |= words;
  if (request->lost == 3) {
    request->waiting = 0;
    facts->det_lost[request->job] = TND_M_DET_UNANSWERED;
  } else if (request->lost & 1) {
    facts->det_lost[request->job] = TND_M_DET_LOST;
  }
}

void tnd_m_facts_det_request(tnd_m_facts_t *facts, int64_t cycle, int carrier, int bank, int plan_idx, int job,
                             const int8_t *ent_i, const int8_t *ent_q, int threshold, const uint64_t uw_bits[2]) {
  if (!facts->follow || job < 0) return;
  job &= TND_M_JOBS - 1;
  det_drop_settled(facts);
  if (facts->det_count == TND_M_DET_REQUESTS) {
    mismatch(facts, "carrier %d: more than %d detection requests without a report", carrier, TND_M_DET_REQUESTS);
    return;
  }
  tnd_m_det_request_t *request = det_at(facts, facts->det_count++);
  request->cycle = cycle;
  request->carrier = carrier;
  request->bank = bank;
  request->plan_idx = plan_idx;
  request->job = job;
  request->threshold = threshold;
  request->uw_bits[0] = uw_bits[0];
  request->uw_bits[1] = uw_bits[1];
  memcpy(request->ent_i, ent_i, TND_M_DET_WINDOW);
  memcpy(request->ent_q, ent_q, TND_M_DET_WINDOW);
  request->waiting = 1;
  request->closed = 0;
  request->lost = 0;
  facts->det_lost[job] = 0;
  if (facts->det_state[job] != TND_M_DET_PASSED) facts->det_state[job] = TND_M_DET_NONE;

  /* errors planted before the model ran this far */
  for (int k = 0; k < facts->n_uw_faults;) {
    if (facts->uw_fault[k] != cycle + TND_M_UW_QUEUE_WRITE) {
      k++;
      continue;
    }
    uw_words_lost(facts, request, facts->uw_fault_words[k]);
    facts->n_uw_faults--;
    facts->uw_fault[k] = facts->uw_fault[facts->n_uw_faults];
    facts->uw_fault_words[k] = facts->uw_fault_words[facts->n_uw_faults];
  }
}

void tnd_m_facts_det_flags(tnd_m_facts_t *facts, int job, int flags) {
  facts->det_flags[job & (TND_M_JOBS - 1)] |= flags;
}

void tnd_m_facts_uw_fault(tnd_m_facts_t *facts, int64_t cycle, int words) {
  if (!facts->follow) return;
  for (int k = 0; k < facts->det_count; k++) {
    tnd_m_det_request_t *request = det_at(facts, k);
    if (request->cycle + TND_M_UW_QUEUE_WRITE != cycle) continue;
    if (!request->waiting) continue;
    uw_words_lost(facts, request, words);
    return;
  }
  if (facts->n_uw_faults == TND_M_UW_FAULTS) {
    mismatch(facts, "more than %d planted request word errors without a model request", TND_M_UW_FAULTS);
    return;
  }
  facts->uw_fault[facts->n_uw_faults] = cycle;
  facts->uw_fault_words[facts->n_uw_faults++] = words;
}

int tnd_m_facts_det_lost(const tnd_m_facts_t *facts, int job) {
  return job >= 0 ? facts->det_lost[job & (TND_M_JOBS - 1)] : TND_M_DET_ANSWERED;
}

void tnd_m_facts_det_settings(tnd_m_facts_t *facts, int job, int threshold, const uint64_t uw_bits[2]) {
  for (int k = 0; k < facts->det_count; k++) {
    tnd_m_det_request_t *request = det_at(facts, k);
    if (!request->waiting || request->job != (job & (TND_M_JOBS - 1))) continue;
    request->threshold = threshold;
    request->uw_bits[0] = uw_bits[0];
    request->uw_bits[1] = uw_bits[1];
  }
}

static void det_not_seen(tnd_m_facts_t *facts, const tnd_m_det_request_t *request, const char *why) {
  mismatch(facts,
           "carrier %d: model detection report for plan %d bank %d job %d (request in cycle %" PRId64
           ") not seen in the design, %s",
           request->carrier, request->plan_idx, request->bank, request->job, request->cycle, why);
}

/* a request passed over by a later report must have been cancelled by an abort, which its close will show */
static void det_pass(tnd_m_facts_t *facts, tnd_m_det_request_t *request) {
  int job = request->job;
  request->waiting = 0;
  if (request->closed) {
    det_not_seen(facts, request, "and the capture closed without an abort");
    return;
  }
  if (facts->det_state[job] == TND_M_DET_PASSED)
    det_not_seen(facts, &facts->det_left[job], "and its job was granted again");
  facts->det_left[job] = *request;
  facts->det_state[job] = TND_M_DET_PASSED;
}

static void det_compare(tnd_m_facts_t *facts, const tnd_m_det_request_t *request, int64_t cycle, int detected,
                        int offset, int frac, int coarse_freq, int sbe, int dbe, int lost) {
  int model_detected, model_offset, model_frac, model_freq;

  /* a broken request word is answered in its turn without buffer reads, so no latency bound holds */
  if (request->lost & 1) {
    if (detected || offset || frac || coarse_freq || !lost || !dbe || sbe)
      mismatch(facts,
               "carrier %d: model detection report for plan %d bank %d job %d lost to a request word error, design "
               "detected %d offset %d coarse_freq %d sbe %d dbe %d lost %d in cycle %" PRId64,
               request->carrier, request->plan_idx, request->bank, request->job, detected, offset, coarse_freq, sbe,
               dbe, lost, cycle);
    return;
  }
  if (lost)
    mismatch(facts,
             "carrier %d: design detection report for plan %d bank %d job %d lost in cycle %" PRId64
             ", no request word error was planted",
             request->carrier, request->plan_idx, request->bank, request->job, cycle);
  tnd_m_uw_detect(request->ent_i, request->ent_q, request->uw_bits, request->threshold, &model_detected,
                  &model_offset, &model_frac, &model_freq, NULL, NULL);
  if (cycle < request->cycle + TND_M_DET_LATENCY)
    mismatch(facts,
             "carrier %d: design detection report for plan %d bank %d job %d in cycle %" PRId64
             ", %" PRId64 " cycles after the model's request, at least %d expected",
             request->carrier, request->plan_idx, request->bank, request->job, cycle, cycle - request->cycle,
             TND_M_DET_LATENCY);
  if (facts->mem_flags_off && dbe) return;
  if (detected != model_detected || offset != model_offset || frac != model_frac || coarse_freq != model_freq)
    mismatch(facts,
             "carrier %d: model detection report for plan %d bank %d job %d: detected %d offset %d frac %d "
             "coarse_freq %d, design detected %d offset %d frac %d coarse_freq %d in cycle %" PRId64,
             request->carrier, request->plan_idx, request->bank, request->job, model_detected, model_offset,
             model_frac, model_freq, detected, offset, frac, coarse_freq, cycle);
  int allowed = facts->det_flags[request->job & (TND_M_JOBS - 1)];
  if (!facts->mem_flags_off && ((sbe && !(allowed & 1)) || (dbe && !(allowed & 2))))
    mismatch(facts,
             "carrier %d: model detection report for plan %d bank %d job %d without memory errors, design sbe %d "
             "dbe %d in cycle %" PRId64,
             request->carrier, request->plan_idx, request->bank, request->job, sbe, dbe, cycle);
}

/* results leave the correlator in request order, so the design's report pairs with the oldest waiting request
   of its job, and every older waiting request has been cancelled */
static void det_pair(tnd_m_facts_t *facts, int64_t cycle, int carrier, int job, int detected, int offset, int frac,
                     int coarse_freq, int sbe, int dbe, int lost) {
  /* the design's close of the job may be seen before the model has run it; a close from before the job's
     last grant belongs to an earlier capture */
  const tnd_m_close_fact_t *close = &facts->close[job];
  if (close->valid && close->cause != 0 && close->cycle < cycle && close->cycle > facts->grant_cycle[job]) {
    mismatch(facts, "carrier %d: design detection report of job %d in cycle %" PRId64 " follows its aborted close",
             carrier, job, cycle);
    return;
  }
  /* a request made before the job's last grant belongs to an earlier capture, whose report never came */
  int found = -1;
  for (int k = 0; k < facts->det_count && found < 0; k++) {
    tnd_m_det_request_t *request = det_at(facts, k);
    if (!request->waiting || request->job != job || request->carrier != carrier) continue;
    if (request->cycle < facts->grant_cycle[job]) {
      request->waiting = 0;
      det_not_seen(facts, request, "and its job was granted again");
    } else {
      found = k;
    }
  }
  if (found < 0) {
    if (facts->det_state[job] == TND_M_DET_CANCELLED)
      mismatch(facts, "carrier %d: design detection report of job %d in cycle %" PRId64 " follows its aborted close",
               carrier, job, cycle);
    else if (facts->det_state[job] == TND_M_DET_PASSED)
      mismatch(facts, "carrier %d: design detection report of job %d in cycle %" PRId64 " out of request order",
               carrier, job, cycle);
    else
      mismatch(facts, "carrier %d: design detection report of job %d in cycle %" PRId64 " has no model request",
               carrier, job, cycle);
    return;
  }
  for (int k = 0; k < found; k++)
    if (det_at(facts, k)->waiting) det_pass(facts, det_at(facts, k));
  tnd_m_det_request_t *request = det_at(facts, found);
  det_compare(facts, request, cycle, detected, offset, frac, coarse_freq, sbe, dbe, lost);
  request->waiting = 0;
  facts->det_state[job] = TND_M_DET_REPORTED;
  facts->paired++;
  det_drop_settled(facts);
}

void tnd_m_facts_det_close(tnd_m_facts_t *facts, int job, int64_t cycle, int cause) {
  (void)cycle;
  if (!facts->follow || job < 0) return;
  job &= TND_M_JOBS - 1;
  if (facts->det_state[job] == TND_M_DET_PASSED && cause == 0)
    det_not_seen(facts, &facts->det_left[job], "and the capture closed without an abort");
  for (int k = 0; k < facts->det_count; k++) {
    tnd_m_det_request_t *request = det_at(facts, k);
    if (!request->waiting || request->job != job) continue;
    if (cause == 0) request->closed = 1;
    else request->waiting = 0;
  }
  if (cause != 0) facts->det_state[job] = TND_M_DET_CANCELLED;
  else if (facts->det_state[job] == TND_M_DET_PASSED) facts->det_state[job] = TND_M_DET_NONE;
  det_drop_settled(facts);
}

void tnd_m_facts_report(tnd_m_facts_t *facts, int64_t cycle, int carrier, int job, int detected, int offset,
                        int frac, int coarse_freq, int sbe, int dbe, int lost) {
  carrier &= 31;
  job &= TND_M_JOBS - 1;
  facts->reports++;
  if (facts->follow) det_pair(facts, cycle, carrier, job, detected, offset, frac, coarse_freq, sbe, dbe, lost);
  if (facts->report_count[carrier] == TND_M_REPORTS) {
    mismatch(facts, "carrier %d: more than %d detection reports ahead of the model", carrier, TND_M_REPORTS);
    return;
  }
  int slot = (facts->report_head[carrier] + facts->report_count[carrier]++) % TND_M_REPORTS;
  facts->report[carrier][slot].cycle = cycle;
  facts->report[carrier][slot].job = job;
  facts->report[carrier][slot].detected = detected;
}

void tnd_m_facts_close(tnd_m_facts_t *facts, int64_t cycle, int job, int aborted, int cause) {
  tnd_m_close_fact_t *fact = &facts->close[job & (TND_M_JOBS - 1)];
  facts->closes++;
  fact->cycle = cycle;
  fact->valid = 1;
  fact->aborted = aborted;
  fact->cause = cause;
}

int tnd_m_facts_take_job(tnd_m_facts_t *facts, int carrier, int64_t cycle, int drop, int bank, int plan_idx,
                         int *job) {
  *job = -1;
  if (!facts->follow) return 1;

  /* requests the model never made */
  while (facts->request_count[carrier] > 0) {
    tnd_m_job_fact_t *fact = &facts->request[carrier][facts->request_head[carrier]];
    if (fact->cycle >= cycle - REQUEST_SLACK) break;
    mismatch(facts, "carrier %d: design job request for plan %d bank %d in cycle %" PRId64 " has no model request",
             carrier, fact->plan_idx, fact->bank, fact->cycle);
    facts->request_head[carrier] = (facts->request_head[carrier] + 1) % TND_M_JOB_FACTS;
    facts->request_count[carrier]--;
  }

  tnd_m_job_fact_t *fact = &facts->request[carrier][facts->request_head[carrier]];
  if (facts->request_count[carrier] == 0 || fact->cycle > cycle + REQUEST_SLACK) {
    mismatch(facts, "carrier %d: model job request for plan %d bank %d in cycle %" PRId64 " not seen in the design",
             carrier, plan_idx, bank, cycle);
    return 1;
  }
  facts->request_head[carrier] = (facts->request_head[carrier] + 1) % TND_M_JOB_FACTS;
  facts->request_count[carrier]--;
  if (fact->drop != drop || fact->bank != bank || fact->plan_idx != plan_idx || fact->cycle != cycle)
    mismatch(facts,
             "carrier %d: model job request plan %d bank %d drop %d in cycle %" PRId64
             ", design plan %d bank %d drop %d in cycle %" PRId64,
             carrier, plan_idx, bank, drop, cycle, fact->plan_idx, fact->bank, fact->drop, fact->cycle);
  if (fact->gnt) *job = fact->job;
  return fact->gnt;
}

/* a swept entry's drop request comes when the sweep finds the ports free, so it is taken in any cycle after the
   sweep's start; requests of the carrier from before the start are left for the walk to pair */
int tnd_m_facts_take_sweep(tnd_m_facts_t *facts, int carrier, int64_t after, int bank, int plan_idx, int64_t *cycle) {
  if (facts->request_count[carrier] == 0) return -1;
  tnd_m_job_fact_t *fact = &facts->request[carrier][facts->request_head[carrier]];
  if (fact->cycle < after) return -1;
  facts->request_head[carrier] = (facts->request_head[carrier] + 1) % TND_M_JOB_FACTS;
  facts->request_count[carrier]--;
  if (!fact->drop || fact->bank != bank || fact->plan_idx != plan_idx)
    mismatch(facts,
             "carrier %d: model sweep drop plan %d bank %d, design request plan %d bank %d drop %d in cycle %" PRId64,
             carrier, plan_idx, bank, fact->plan_idx, fact->bank, fact->drop, fact->cycle);
  *cycle = fact->cycle;
  return fact->gnt;
}

void tnd_m_facts_sweep_missing(tnd_m_facts_t *facts, int carrier, int bank, int plan_idx, int64_t cycle) {
  mismatch(facts, "carrier %d: model sweep drop of plan %d bank %d after the tick sweep of cycle %" PRId64
           " not seen in the design", carrier, plan_idx, bank, cycle);
}

int tnd_m_facts_close_cause(tnd_m_facts_t *facts, int job, int64_t cycle, int *aborted) {
  *aborted = 0;
  if (!facts->follow || job < 0) return -1;
  tnd_m_close_fact_t *fact = &facts->close[job & (TND_M_JOBS - 1)];
  if (!fact->valid || fact->cycle < cycle - REQUEST_SLACK || fact->cycle > cycle + REQUEST_SLACK) {
    mismatch(facts, "job %d: model close in cycle %" PRId64 " not seen in the design", job, cycle);
    return -1;
  }
  fact->valid = 0;
  *aborted = fact->aborted;
  return fact->cause;
}

int tnd_m_facts_close_at(tnd_m_facts_t *facts, int job, int64_t cycle, int64_t *sent) {
  int aborted;
  *sent = -1;
  if (!facts->follow || job < 0) return -1;
  int64_t at = facts->close[job & (TND_M_JOBS - 1)].cycle;
  int cause = tnd_m_facts_close_cause(facts, job, cycle, &aborted);
  if (cause >= 0) *sent = at;
  return cause;
}

int tnd_m_facts_reports(tnd_m_facts_t *facts, int carrier, int64_t before, int job) {
  int set = 0;
  while (facts->report_count[carrier] > 0) {
    tnd_m_report_t *report = &facts->report[carrier][facts->report_head[carrier]];
    if (report->cycle >= before) break;
    if (report->detected && job >= 0 && report->job == job) set = 1;
    facts->report_head[carrier] = (facts->report_head[carrier] + 1) % TND_M_REPORTS;
    facts->report_count[carrier]--;
  }
  return set;
}

void tnd_m_facts_finish(tnd_m_facts_t *facts, int64_t before) {
  if (!facts->follow) return;
  for (int c = 0; c < TND_M_CARRIERS; c++)
    while (facts->request_count[c] > 0 && facts->request[c][facts->request_head[c]].cycle < before) {
      tnd_m_job_fact_t *fact = &facts->request[c][facts->request_head[c]];
      mismatch(facts, "carrier %d: design job request for plan %d bank %d in cycle %" PRId64 " has no model request",
               c, fact->plan_idx, fact->bank, fact->cycle);
      facts->request_head[c] = (facts->request_head[c] + 1) % TND_M_JOB_FACTS;
      facts->request_count[c]--;
    }
  for (int j = 0; j < TND_M_JOBS; j++)
    if (facts->close[j].valid && facts->close[j].cycle < before) {
      mismatch(facts, "job %d: design close in cycle %" PRId64 " has no model close", j, facts->close[j].cycle);
      facts->close[j].valid = 0;
    }

  for (int k = 0; k < facts->n_uw_faults;) {
    if (facts->uw_fault[k] >= before) {
      k++;
      continue;
    }
    mismatch(facts, "request word error planted in cycle %" PRId64 " matches no model detection request",
             facts->uw_fault[k]);
    facts->uw_fault[k] = facts->uw_fault[--facts->n_uw_faults];
  }

  /* a capture that closed without an abort has had its report */
  for (int k = 0; k < facts->det_count; k++) {
    tnd_m_det_request_t *request = det_at(facts, k);
    if (request->waiting && request->closed && request->cycle < before) {
      det_not_seen(facts, request, "by the end of the run");
      request->waiting = 0;
    }
  }
}
