#ifndef TND_MODEL_PROBE_H
#define TND_MODEL_PROBE_H

#include <stdint.h>

#include "tnd_model.h"

/* bursts followed at the unit boundaries, keyed by the job the design granted */
void tnd_m_probe_reset(void);
void tnd_m_probe_grant(int job, int carrier, int bank, int plan_idx, uint32_t slot);
void tnd_m_probe_close(int job, int aborted);
void tnd_m_probe_report(int job, int detected);
void tnd_m_probe_expect(const tnd_m_burst_t *burst, const tnd_m_demod_t *demod, const tnd_m_back_t *back);

#endif
