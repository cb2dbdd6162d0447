#ifndef TND_MODEL_JOBS_H
#define TND_MODEL_JOBS_H

#include <stdint.h>

#include "tnd_model.h"

#define TND_M_JOBS 128
#define TND_M_JOB_FACTS 256
#define TND_M_REPORTS 64
#define TND_M_DET_REQUESTS 128
#define TND_M_DET_WINDOW 160
#define TND_M_UW_FAULTS 16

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

/* a detection request the model made, waiting for the design's report */
typedef struct {
  int64_t cycle;
  int carrier, bank, plan_idx, job;
  int threshold;
  uint64_t uw_bits[2];
  int8_t ent_i[TND_M_DET_WINDOW], ent_q[TND_M_DET_WINDOW];
  int waiting, closed, lost;
} tnd_m_det_request_t;

/* what became of a job's last request once it left the queue */
enum { TND_M_DET_NONE, TND_M_DET_REPORTED, TND_M_DET_PASSED, TND_M_DET_CANCELLED };

typedef struct {
  int follow;

  tnd_m_job_fact_t request[TND_M_CARRIERS][TND_M_JOB_FACTS];
  int request_head[TND_M_CARRIERS], request_count[TND_M_CARRIERS];
  tnd_m_report_t report[TND_M_CARRIERS][TND_M_REPORTS];
  int report_head[TND_M_CARRIERS], report_count[TND_M_CARRIERS];
  tnd_m_close_fact_t close[TND_M_JOBS];
  int64_t grant_cycle[TND_M_JOBS];

  /* model requests in request order, and the outcome of each job's last one */
  tnd_m_det_request_t det[TND_M_DET_REQUESTS];
  int det_head, det_count;
  tnd_m_det_request_t det_left[TND_M_JOBS];
  int det_state[TND_M_JOBS];
  int det_lost[TND_M_JOBS];
  int mem_flags_off;

  /* flags a job's detection report may carry for planted errors in the words the correlator reads (bit 0 sbe,
     bit 1 dbe) */
  int det_flags[TND_M_JOBS];

  /* planted request and tag word errors not yet matched with a model request, by the cycle of the queue write,
     with the words hit (bit 0 request, bit 1 tag) */
  int64_t uw_fault[TND_M_UW_FAULTS];
  int uw_fault_words[TND_M_UW_FAULTS];
  int n_uw_faults;

  int64_t grants, refusals, reports, closes, paired;
  int errors, reported;
  char message[8][256];
} tnd_m_facts_t;

/* cycles between a sample's stage 1 and its job request, its detection flag read and its capture close */
#define TND_M_REQUEST_STAGE 6
#define TND_M_AGC_STAGE 4
#define TND_M_CLOSE_STAGE 8
#define TND_M_DET_STAGE 8

void tnd_m_facts_reset(tnd_m_facts_t *facts);
void tnd_m_facts_job(tnd_m_facts_t *facts, int64_t cycle, int carrier, int bank, int plan_idx, int drop, int gnt,
                     int job);
void tnd_m_facts_report(tnd_m_facts_t *facts, int64_t cycle, int carrier, int job, int detected, int offset,
                        int frac, int coarse_freq, int sbe, int dbe, int lost);
void tnd_m_facts_close(tnd_m_facts_t *facts, int64_t cycle, int job, int aborted, int cause);

/* the request the model makes in stage 7 against the one the design made; returns the grant */
int tnd_m_facts_take_job(tnd_m_facts_t *facts, int carrier, int64_t cycle, int drop, int bank, int plan_idx,
                         int *job);

/* a drop request the design may make in any cycle from the given one on */

/* cause of the design's close of a job, -1 when none was seen near the model's close */
int tnd_m_facts_take_sweep(tnd_m_facts_t *facts, int carrier, int64_t after, int bank, int plan_idx, int64_t *cycle);
void tnd_m_facts_sweep_missing(tnd_m_facts_t *facts, int carrier, int bank, int plan_idx, int64_t cycle);
int tnd_m_facts_close_cause(tnd_m_facts_t *facts, int job, int64_t cycle, int *aborted);

/* the same, also giving the cycle of the design's close */
int tnd_m_facts_close_at(tnd_m_facts_t *facts, int job, int64_t cycle, int64_t *sent);

/* reports of a carrier that arrived before the given cycle are consumed; returns 1 when one of them
   set the detection flag, that is it was detected and belongs to the carrier's newest job */
int tnd_m_facts_reports(tnd_m_facts_t *facts, int carrier, int64_t before, int job);

/* shortest time from a detection request leaving the sequencer to its report: the correlator takes it in the
   next cycle at the earliest and streams its 160 entries two a cycle after the first word arrives */
#define TND_M_DET_LATENCY 81

/* the model's detection request in its stage-9 cycle, with the window and the UW settings of the cycle an idle
   correlator takes it; a switch seen by that cycle replaces the settings */
void tnd_m_facts_det_request(tnd_m_facts_t *facts, int64_t cycle, int carrier, int bank, int plan_idx, int job,
                             const int8_t *ent_i, const int8_t *ent_q, int threshold, const uint64_t uw_bits[2]);
void tnd_m_facts_det_settings(tnd_m_facts_t *facts, int job, int threshold, const uint64_t uw_bits[2]);

/* the close of a job as the model paired it; a close with a cause cancels a report still due */
void tnd_m_facts_det_close(tnd_m_facts_t *facts, int job, int64_t cycle, int cause);

/* the request word leaves the sequencer's stage-8 register and is written to the correlator queue this many
   cycles later */
#define TND_M_UW_QUEUE_WRITE 1

/* a double-bit error planted in the request word (words 1) or the tag word (words 2) the correlator queue wrote in
   the given cycle. A request word alone is answered without reads as lost and not detected, and its burst is
   dropped with cause 6 and dbe. Both words leave no answer at all, and the timing watchdog ends the burst with
   cause 11 */
void tnd_m_facts_uw_fault(tnd_m_facts_t *facts, int64_t cycle, int words);
void tnd_m_facts_det_flags(tnd_m_facts_t *facts, int job, int flags);

/* what the job's detection request came to: 0 answered, 1 answered as lost, 2 never answered */
enum { TND_M_DET_ANSWERED, TND_M_DET_LOST, TND_M_DET_UNANSWERED };
int tnd_m_facts_det_lost(const tnd_m_facts_t *facts, int job);

/* with memory flags off (tests that plant errors the model does not know) a report's sbe and dbe are not
   compared, and a report with dbe is held to its carrier, job and order only */
void tnd_m_facts_mem_flags(tnd_m_facts_t *facts, int on);

/* requests and closes of the design older than the given cycle that the model never paired */
void tnd_m_facts_finish(tnd_m_facts_t *facts, int64_t before);

#endif
