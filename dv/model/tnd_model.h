#ifndef TND_MODEL_H
#define TND_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TND_M_CARRIERS 32
#define TND_M_MAX_ENTRIES (2 * 4095 + 32)
#define TND_M_MAX_SYMBOLS 4095
#define TND_M_MAX_BITS (64 * 64)
#define TND_M_HDR_BEATS 4
#define TND_M_MAX_PAYLOAD_BEATS 64
#define TND_M_UW_PLACES 8
#define TND_M_UW_UNSAVED (-1)

/* settings a burst takes with it, copied where the unit pages name the point */
typedef struct {
  int uw_threshold;
  int ring_ratio;
  int tr_kp_shift, tr_ki_shift;
  int tr_kp2_shift, tr_ki2_shift;
  int cr_kp_shift, cr_ki_shift;
  int max_iter, early_stop;
  int alpha[8], beta[8];
  uint64_t uw_bits[2];
  int long_code, short_rows, short_cols;
} tnd_m_settings_t;

/* one planned burst as the front end leaves it: plan fields, capture and detector result */
typedef struct {
  int carrier, bank, plan_idx;
  uint32_t slot;
  int start, length, modulation, code, uw;
  int n_data, n_symbols;

  int status;
  int cause;
  int spacing, step, step_entry;
  int sbe, dbe, loose;
  int gain;
  int notch_state[2];
  int notch_frac[2];

  int n_entries;
  int8_t ent_i[TND_M_MAX_ENTRIES];
  int8_t ent_q[TND_M_MAX_ENTRIES];

  int detected, offset, frac, coarse_freq;

  /* job granted at the open, -1 when the model predicts alone or none was granted */
  int job;

  /* place of carrier recovery's UW store that the correlator's take gave the burst: place + 1, 0 for no take,
     TND_M_UW_UNSAVED when the UW had no place */
  int uw_hold;

  tnd_m_settings_t set;
} tnd_m_burst_t;

/* timing and carrier recovery and the demapper: symbols, header figures, llr stream */
typedef struct {
  int n_symbols;
  int8_t sym_i[TND_M_MAX_SYMBOLS];
  int8_t sym_q[TND_M_MAX_SYMBOLS];
  int timing_offset;
  int freq_offset;
  int esn0;
  int n_csym;
  int16_t csym_i[TND_M_MAX_SYMBOLS];
  int16_t csym_q[TND_M_MAX_SYMBOLS];
  uint8_t csym_shift[TND_M_MAX_SYMBOLS];
  uint8_t csym_mant[TND_M_MAX_SYMBOLS];
  int n_llr;
  int8_t llr[TND_M_MAX_BITS + 4];
} tnd_m_demod_t;

/* one switch record: four header beats and the payload beats */
typedef struct {
  int carrier;
  uint64_t hdr[TND_M_HDR_BEATS];
  int n_beats;
  uint64_t beat[TND_M_MAX_PAYLOAD_BEATS];
  uint8_t last_keep;
} tnd_m_record_t;

/* unit boundaries, callable on their own */
void tnd_m_demod(const tnd_m_burst_t *burst, const int64_t bias_table[256], tnd_m_demod_t *out);

/* carrier recovery and the demapper again, from the timing recovery symbols and offset already in out */
void tnd_m_demod_symbols(const tnd_m_burst_t *burst, tnd_m_demod_t *out);
void tnd_m_back(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, tnd_m_record_t *rec);

/* the back end with stored LLRs changed as a double-bit error in an LLR tile leaves them: flip k inverts bit
   k % 5 of the 5-bit LLR at matrix position k / 5 (row x 64 + column) */
void tnd_m_back_flipped(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, const int *flips, int n_flips,
                        tnd_m_record_t *rec);

/* back end state of the last tnd_m_back call, for dumps and self-checks */
typedef struct {
  int decoded;
  int n, k, n_coded;
  int8_t llr[64][64];
  uint8_t hd[64][64];
  int iterations;
  int n_info, n_payload;
  uint8_t info[57 * 57];
  uint32_t crc;
  int crc_ok;
} tnd_m_back_t;

const tnd_m_back_t *tnd_m_back_last(void);

/* matrix positions (row * 64 + column) in transmission order; returns their number */
int tnd_m_interleave(int long_code, int short_rows, int short_cols, int16_t *position);
uint32_t tnd_m_crc32(const uint8_t *bits, int n);

/* per-burst dump at the unit boundaries, written by tnd_m_back once a folder is set */
void tnd_m_dump(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, const tnd_m_record_t *rec);
void tnd_model_dump_dir(const char *dir);

/* DPI: the testbench feeds what it sees at the block's input ports */
void tnd_model_reset(void);
void tnd_model_apb_write(int64_t cycle, int addr, int data, int strb);
void tnd_model_tick(int64_t cycle, int slot);
void tnd_model_beat(int64_t cycle, int carrier, int tdata);

/* DPI: reset released in this cycle (tnd_model_reset leaves INIT_DONE timing open), and every event up to
   this cycle has been given */
void tnd_model_reset_release(int64_t cycle);
void tnd_model_advance(int64_t cycle);

/* DPI: what the sequencer and the buffer agreed at the unit boundary, given in the cycle it is seen; once
   tnd_model_follow is called the model takes job grants, buffer-full aborts and detection reports from these */
void tnd_model_follow(int on);
void tnd_model_job(int64_t cycle, int carrier, int bank, int plan_idx, int slot, int drop, int gnt, int job);
void tnd_model_job_close(int64_t cycle, int job, int aborted, int cause);
void tnd_model_det(int64_t cycle, int carrier, int job, int detected, int offset, int frac, int coarse_freq, int sbe,
                   int dbe, int lost);

/* DPI: whether reports' memory-error flags are compared, and an error the testbench planted (memory 0 plan,
   word bank x 256 + entry; memory 1 carrier configuration, word bank x 32 + carrier; memory 2 and 3 the UW
   correlator's request and tag word written in that cycle; memories 4 to 7 the ingress, notch and sequencer A
   contexts and the staging word of the carrier given as word) */
void tnd_model_mem_flags(int on);
void tnd_model_fault(int64_t cycle, int memory, int word, int n_bits);
int tnd_model_boundary_errors(void);
void tnd_model_boundary_finish(void);
int tnd_model_open_captures(void);
const char *tnd_model_boundary_message(void);

/* DPI: values seen at the unit boundaries, compared with the model's values of the same burst */
void tnd_unit_enable(int on);
void tnd_unit_word(int carrier, const uint32_t *data);
void tnd_unit_symbol(int job, int i, int q, int noise_shift, int noise_mant, int last);
void tnd_unit_llr(int job, int n_bits, int llrs, int last);
void tnd_unit_done(int job);
void tnd_unit_tile(int addr, int bits);
void tnd_unit_release(void);
int tnd_unit_errors(void);
int tnd_unit_bursts(void);
int tnd_unit_compared(int unit);
const char *tnd_unit_message(void);

/* DPI: expected records in plan order per carrier */
int tnd_model_pending(int carrier);
int tnd_model_pop(int carrier);
int64_t tnd_model_hdr(int beat);
int tnd_model_n_beats(void);
int64_t tnd_model_beat_data(int beat);
int tnd_model_last_keep(void);
int tnd_model_plan_id(void);

/* header fields of the record just popped that no rule fixes (bit 0: modulation, code and uw; bit 1: the
   fields a job row holds) */
int tnd_model_loose_fields(void);

/* first of payload beats first to first + n - 1, counted on the stream from reset, that a planted payload FIFO
   error reaches, so that it and every later beat of its record carry the uncorrectable error bit, or -1 */
int tnd_model_payload_error(int64_t first, int n);

#ifdef __cplusplus
}
#endif

#endif
