#ifndef TND_MODEL_JOBS_H
#define TND_MODEL_JOBS_H

#include <stdint.h>

#include "tnd_model.h"

#define TND_M_JOBS 128
#define TND_M_JOB_FACTS 256
#define TND_M_REPORTS 64

/* one job request and its answer, seen in the request's stage-7 cycle */
typedef struct {
  int64_t cycle;
  int bank, plan_idx, drop, gnt, job;
} tnd_m_job_fact_t;

/* one detection report on its way to the front end */
typedef struct {
  int64_t cycle;
  int job, detected;
} tnd_m_report_t;

typedef struct {
  int64_t cycle;
  int valid, aborted, cause;
} tnd_m_close_fact_t;

typedef struct {
  int follow;

  tnd_m_job_fact_t request[TND_M_CARRIERS][TND_M_JOB_FACTS];
  int request_head[TND_M_CARRIERS], request_count[TND_M_CARRIERS];
  tnd_m_report_t report[TND_M_CARRIERS][TND_M_REPORTS];
  int report_head[TND_M_CARRIERS], report_count[TND_M_CARRIERS];
  tnd_m_close_fact_t close[TND_M_JOBS];

  int64_t grants, refusals, reports, closes;
  int errors, reported;
  char message[8][256];
} tnd_m_facts_t;

/* cycles between a sample's stage 1 and its job request, its detection flag read and its capture close */
#define TND_M_REQUEST_STAGE 6
#define TND_M_AGC_STAGE 4
#define TND_M_CLOSE_STAGE 8

void tnd_m_facts_reset(tnd_m_facts_t *facts);
void tnd_m_facts_job(tnd_m_facts_t *facts, int64_t cycle, int carrier, int bank, int plan_idx, int drop, int gnt,
                     int job);
void tnd_m_facts_report(tnd_m_facts_t *facts, int64_t cycle, int carrier, int job, int detected);
void tnd_m_facts_close(tnd_m_facts_t *facts, int64_t cycle, int job, int aborted, int cause);

/* the request the model makes in stage 7 against the one the design made; returns the grant */
int tnd_m_facts_take_job(tnd_m_facts_t *facts, int carrier, int64_t cycle, int drop, int bank, int plan_idx,
                         int *job);

/* cause of the design's close of a job, -1 when none was seen near the model's close */
int tnd_m_facts_close_cause(tnd_m_facts_t *facts, int job, int64_t cycle, int *aborted);

/* reports of a carrier that arrived before the given cycle are consumed; returns 1 when one of them
   set the detection flag, that is it was detected and belongs to the carrier's newest job */
int tnd_m_facts_reports(tnd_m_facts_t *facts, int carrier, int64_t before, int job);

/* requests and closes of the design older than the given cycle that the model never paired */
void tnd_m_facts_finish(tnd_m_facts_t *facts, int64_t before);

#endif
