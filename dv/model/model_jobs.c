#include "model_jobs.h"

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
  int follow = facts->follow;
  memset(facts, 0, sizeof(*facts));
  facts->follow = follow;
}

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
  if (gnt) facts->grants++;
  else facts->refusals++;
}

void tnd_m_facts_report(tnd_m_facts_t *facts, int64_t cycle, int carrier, int job, int detected) {
  carrier &= 31;
  facts->reports++;
  if (facts->report_count[carrier] == TND_M_REPORTS) {
    mismatch(facts, "carrier %d: more than %d detection reports ahead of the model", carrier, TND_M_REPORTS);
    return;
  }
  int slot = (facts->report_head[carrier] + facts->report_count[carrier]++) % TND_M_REPORTS;
  facts->report[carrier][slot].cycle = cycle;
  facts->report[carrier][slot].job = job & (TND_M_JOBS - 1);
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
}
