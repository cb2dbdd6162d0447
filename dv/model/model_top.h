#ifndef TND_MODEL_TOP_H
#define TND_MODEL_TOP_H

#include <stdint.h>

#include "model_jobs.h"
#include "tnd_model.h"

/* one expected record with the front-end figures it came from */
typedef struct {
  int ready;
  int job;
  int64_t order;
  int carrier, bank, plan_idx;
  uint32_t slot;
  int start, length, modulation, code, uw, n_symbols;
  int status, cause, spacing, step, step_entry, gain;
  int notch_state[2];
  int detected, offset, frac, coarse_freq;
  int loose;
  int uw_hold;
  tnd_m_record_t record;

  /* what the back end took, kept until the record is compared, so that a later error can be applied */
  struct tnd_m_inputs *inputs;
} tnd_m_item_t;

typedef struct {
  int64_t writes, ticks, switches, beats, ignored, disabled, spacing, late_events, tokens_cancelled, side_visits;
  int64_t faults, faults_unknown, faults_erased, faults_withdrawn, ccfg_errors;
  int64_t samples, tokens, opens, plan_errors, disabled_closes;
} tnd_m_stats_t;

typedef struct tnd_m_sink tnd_m_model_t;

tnd_m_model_t *tnd_m_model_new(void);
void tnd_m_model_free(tnd_m_model_t *model);
void tnd_m_model_reset(tnd_m_model_t *model, int64_t release_cycle, int known);
void tnd_m_model_write(tnd_m_model_t *model, int64_t cycle, uint32_t addr, uint32_t data, uint32_t strb);
void tnd_m_model_tick(tnd_m_model_t *model, int64_t cycle, uint32_t slot);
void tnd_m_model_beat(tnd_m_model_t *model, int64_t cycle, int carrier, uint32_t tdata);
void tnd_m_model_advance(tnd_m_model_t *model, int64_t cycle);

/* an error planted by the testbench in a word of a plan bank (bank x 256 + entry) or of the carrier
   configuration (bank x 32 + carrier), visible to reads from the given cycle on, or in the UW correlator's
   request or tag word written in the given cycle (word is the queue slot, not used), in the address of a
   queued symbol word of a job (word is the job), whose burst then carries dbe, in a job-table event lost
   with its key word (word is the job the key named), or in a capture link write lost with both key words
   (word is the carrier whose open capture wrote it). Context C errors name the carrier, split by code. Data
   errors (buffer words, LLR and extrinsic words), job rows and sample chain links name the job whose burst
   reads the word, a data word of the capture as job + 256 x (word of the capture + 1), and payload FIFO errors
   the payload beat counted from reset. A double-bit error in a symbol chain link or a decoder settings row drops
   the burst of the job it names once it has been decoded. Each bit of an LLR tile flipped with a double-bit
   error is told as job + 256 x tile address + 65536 x bit of the 88-bit word, and each data bit of a buffer
   word as job + 128 x word of the capture or of the symbol chain + 65536 for a symbol word + 131072 x bit; zero bits withdraws an earlier error of the same memory and word that
   no read met */
enum { TND_M_FAULT_PLAN, TND_M_FAULT_CCFG, TND_M_FAULT_UW_REQ, TND_M_FAULT_UW_TAG, TND_M_FAULT_INGRESS_CTX,
       TND_M_FAULT_NOTCH_CTX, TND_M_FAULT_SEQ_CTX, TND_M_FAULT_STAGING, TND_M_FAULT_SYM_WORD,
       TND_M_FAULT_JOB_EVENT, TND_M_FAULT_LINK_WRITE, TND_M_FAULT_CTX_C, TND_M_FAULT_CTX_C_SECOND,
       TND_M_FAULT_DATA, TND_M_FAULT_JOB_ROW, TND_M_FAULT_LINK, TND_M_FAULT_PAYLOAD, TND_M_FAULT_DROP,
       TND_M_FAULT_LLR_BIT, TND_M_FAULT_BUFFER_BIT };
void tnd_m_model_fault(tnd_m_model_t *model, int64_t cycle, int memory, int word, int n_bits);
void tnd_m_model_sync(tnd_m_model_t *model);
int tnd_m_model_pending(tnd_m_model_t *model, int carrier);
int tnd_m_model_waiting(const tnd_m_model_t *model, int carrier);
const tnd_m_item_t *tnd_m_model_pop(tnd_m_model_t *model, int carrier);
const tnd_m_stats_t *tnd_m_model_stats(tnd_m_model_t *model);

/* first beat of payload beats first to first + n - 1 (counted from reset) that a planted payload FIFO error
   reaches, or -1 */
int tnd_m_model_payload_error(const tnd_m_model_t *model, int64_t first, int n);
tnd_m_facts_t *tnd_m_model_facts(tnd_m_model_t *model);

#endif
