#ifndef TND_MODEL_FRONT_H
#define TND_MODEL_FRONT_H

#include <stdint.h>

#include "notch.h"
#include "tnd_model.h"

#define TND_M_RING 32
#define TND_M_DET_ENTRIES 160
#define TND_M_OFFSETS 33

/* register indices of the shadowed block at 0x010 */
enum { TND_M_CTRL, TND_M_DETECT, TND_M_NOTCH, TND_M_LOOP, TND_M_ALPHA_LO, TND_M_ALPHA_HI, TND_M_BETA_LO,
       TND_M_BETA_HI, TND_M_SHADOW_REGS };

/* registers and tables as the pipeline sees them in one cycle */
typedef struct {
  int bank;
  uint32_t slot, previous_slot;
  const uint64_t *plan[2];
  const int64_t *plan_fault[2];
  const uint32_t *plan_index[2];
  const uint32_t *code;
  const uint64_t *uw;
  const uint32_t *reg;
} tnd_m_view_t;

typedef struct {
  tnd_notch_ctx_t notch;

  /* agc context and detection flag */
  int64_t agc_pow;
  int gain, base, step_done, eng_last, settle;
  int det;

  /* sequencer context and restart flag */
  int restart;
  int counter, bank, more, pos, start, k, open, fetched, fcause;
  int fetched_broken;
  int ring_pos;
  int8_t ring_i[TND_M_RING], ring_q[TND_M_RING];
  int length, step_off, engaged_open, spacing, snapped;
  int spacing_pending;

  /* open capture and the job the design granted it */
  int job_ok, job, newest_job;

  /* sweep after a tick: entries left, their records, and the last stage-3 cycle the carrier is held */
  int sweep_cause, sweep_bank, sweep_first, sweep_done, sweep_count;
  uint32_t sweep_slot;
  int sweep_ticket[256];
  uint64_t sweep_entry[256];
  int64_t hold_until;
  int ticket;
  int ctx_error_pending, ctx_c_lost;

  /* the open capture's job ended by a watchdog, a link of its chain left as the poison page, and no sample
     from one tick to the next (ended at the carrier's first entry after the second tick) */
  int stalled, link_lost, unserved;
  int det_pending;
  int64_t det_due;
  tnd_m_burst_t burst;
} tnd_m_carrier_t;

typedef struct {
  tnd_m_carrier_t carrier[TND_M_CARRIERS];
  tnd_m_burst_t drop;
  int64_t sweep_start;
  int sweep_pending;
  int64_t n_samples, n_tokens, n_side_visits, n_acts, n_opens, n_plan_errors, n_disabled_closes;
} tnd_m_front_t;

/* record sink, provided by the model top */
typedef struct tnd_m_sink tnd_m_sink_t;
int tnd_m_sink_reserve(tnd_m_sink_t *sink, int carrier);
void tnd_m_sink_finish(tnd_m_sink_t *sink, int ticket, tnd_m_burst_t *burst);

/* facts seen at the unit boundary, provided by the model top; without them every request is granted, no
   capture runs out of pages and a detected capture reports before its close */
int tnd_m_sink_follows(const tnd_m_sink_t *sink);
int tnd_m_sink_job(tnd_m_sink_t *sink, int carrier, int64_t cycle, int drop, int bank, int plan_idx, int *job);
int tnd_m_sink_close_cause(tnd_m_sink_t *sink, int job, int64_t cycle);

/* cause of the design's close of a job that a side visit ended, near the given cycle, and the cycle of that
   close; -1 when the design sent none there */
int tnd_m_sink_side_close(tnd_m_sink_t *sink, int job, int64_t cycle, int64_t *sent);
int tnd_m_sink_reports(tnd_m_sink_t *sink, int carrier, int64_t before, int job);

/* the design's drop request for a swept entry, in any cycle: 1 granted, 0 refused, -1 not seen yet */
int tnd_m_sink_sweep_job(tnd_m_sink_t *sink, int carrier, int64_t after, int bank, int plan_idx, int64_t *cycle);
void tnd_m_sink_sweep_missing(tnd_m_sink_t *sink, int carrier, int bank, int plan_idx, int64_t cycle);

/* detection requests as the model makes them, and the closes that settle them */
void tnd_m_sink_det_request(tnd_m_sink_t *sink, int64_t cycle, const tnd_m_burst_t *burst);
void tnd_m_sink_det_settings(tnd_m_sink_t *sink, const tnd_m_burst_t *burst);
void tnd_m_sink_det_close(tnd_m_sink_t *sink, int job, int64_t cycle, int cause);

/* carrier recovery's UW store: a take holds the place of the UW's active symbols for the job (TND_M_UW_UNSAVED
   when the UW has none) and gives back the job's earlier hold, and a release gives the job's hold back */
int tnd_m_sink_uw_take(tnd_m_sink_t *sink, int job, int uw);
void tnd_m_sink_uw_release(tnd_m_sink_t *sink, int job, int hold);

/* 1 when the job's last detection request was lost to a request word error */
int tnd_m_sink_det_lost(tnd_m_sink_t *sink, int job);


void tnd_m_front_reset(tnd_m_front_t *front);

/* one pipeline entry in its stage-1 cycle; ccfg was read in the cycle the beat or token was taken */
void tnd_m_front_sample(tnd_m_front_t *front, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle,
                        int carrier, int in_i, int in_q, uint32_t ccfg);
void tnd_m_front_token(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, uint32_t ccfg);

/* a side visit with the enable bit it read, ahead of every later entry of its carrier; ends the open capture
   of a disabled or cut carrier as a token does, with its job close in cycle close_at, and returns the cycle in
   which the design sent that close, -1 when it ended nothing or the cycle is not known */
int64_t tnd_m_front_side(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int enable,
                         int64_t close_at);

/* a beat or token whose carrier configuration read found a double-bit error: the open capture ends as for a
   disabled carrier, with cause 6 and dbe */
void tnd_m_front_ccfg_error(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier);

/* a visit of the carrier that reads its context (ingress, notch or sequencer A) with a double-bit error; the
   sample that finds it, or the next one after a token, ends the open capture with cause 6 and dbe */
void tnd_m_front_ctx_error(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int token);

/* the same for context C, whose lost row takes the capture's step, spacing and staging flags with it while
   context A keeps the walk going */
void tnd_m_front_ctx_c_error(tnd_m_front_t *front, tnd_m_sink_t *sink, int64_t cycle, int carrier, int token);

/* a visit of the carrier whose staging word read finds an error flags the capture it holds */
void tnd_m_front_staging_error(tnd_m_front_t *front, int carrier, int n_bits);

/* the open capture of the carrier whose job a watchdog ends (cause 11), or whose chain holds a link lost with its
   key words (cause 6 and dbe when timing recovery reads it); returns 0 when no capture of the job or carrier is
   open */
int tnd_m_front_stall_job(tnd_m_front_t *front, int job);
int tnd_m_front_link_lost(tnd_m_front_t *front, int carrier);

/* a tick seen in this cycle (two after the tick's own): every carrier restarts at its next sample visit, and
   the walk positions are kept for the sweep, which starts six cycles later in the bank of the view */
void tnd_m_front_tick(tnd_m_front_t *front, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle);

/* the sweep in one cycle: its start, and the swept entries whose drop requests the design has sent */
void tnd_m_front_sweep(tnd_m_front_t *front, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle);

/* a spacing drop reported in its stage-1 cycle */
void tnd_m_front_spacing(tnd_m_front_t *front, int carrier);

/* a switch made new UW and threshold values visible from this cycle on */
void tnd_m_front_switch(tnd_m_front_t *front, tnd_m_sink_t *sink, const tnd_m_view_t *view, int64_t cycle);

/* helpers usable on their own */
int tnd_m_geometry(uint32_t code_entry, int modulation, int *n_data, int *n_symbols);
void tnd_m_uw_detect(const int8_t *ent_i, const int8_t *ent_q, const uint64_t uw_bits[2], int threshold,
                     int *detected, int *offset, int *frac, int *coarse_freq, int64_t *peak, int64_t *energy);
int tnd_m_agc_log(int64_t value);
int64_t tnd_m_floor_shift(int64_t value, int shift);

#endif
