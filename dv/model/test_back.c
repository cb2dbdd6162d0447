#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tnd_model.h"

static int n_errors;

static void expect(int cond, const char *name, const char *what, long long got, long long want) {
  if (cond) return;
  n_errors++;
  printf("ERROR: %s: %s is %lld, expected %lld\n", name, what, got, want);
}

static long long bits(uint64_t word, int low, int width) { return (long long)((word >> low) & ((1ull << width) - 1)); }

static long long signed_bits(uint64_t word, int low, int width) {
  long long v = bits(word, low, width);
  return v >= (1ll << (width - 1)) ? v - (1ll << width) : v;
}

static void settings(tnd_m_burst_t *burst, int long_code, int sr, int sc, int early, int max_iter) {
  static const int alpha[8] = {0, 8, 10, 13, 16, 19, 22, 26};
  static const int beta[8] = {6, 8, 10, 12, 14, 16, 18, 20};
  burst->set.long_code = long_code;
  burst->set.short_rows = sr;
  burst->set.short_cols = sc;
  burst->set.early_stop = early;
  burst->set.max_iter = max_iter;
  memcpy(burst->set.alpha, alpha, sizeof(alpha));
  memcpy(burst->set.beta, beta, sizeof(beta));
}

/* fields copied from the plan and the front end, against the header table */
static void check_plan_fields(const char *name, const tnd_m_burst_t *b, const tnd_m_record_t *r) {
  expect(bits(r->hdr[0], 0, 5) == b->carrier, name, "carrier", bits(r->hdr[0], 0, 5), b->carrier);
  expect(bits(r->hdr[0], 8, 8) == b->plan_idx, name, "plan_idx", bits(r->hdr[0], 8, 8), b->plan_idx);
  expect(bits(r->hdr[0], 16, 1) == b->bank, name, "bank", bits(r->hdr[0], 16, 1), b->bank);
  expect(bits(r->hdr[0], 17, 2) == b->modulation, name, "modulation", bits(r->hdr[0], 17, 2), b->modulation);
  expect(bits(r->hdr[0], 19, 3) == b->code, name, "code", bits(r->hdr[0], 19, 3), b->code);
  expect(bits(r->hdr[0], 22, 2) == b->uw, name, "uw", bits(r->hdr[0], 22, 2), b->uw);
  expect(bits(r->hdr[0], 36, 1) == b->step, name, "step", bits(r->hdr[0], 36, 1), b->step);
  expect(bits(r->hdr[0], 37, 1) == b->spacing, name, "spacing", bits(r->hdr[0], 37, 1), b->spacing);
  expect(bits(r->hdr[0], 38, 3) == 0, name, "sbe, dbe, lost", bits(r->hdr[0], 38, 3), 0);
  expect(bits(r->hdr[0], 56, 8) == 0xA5, name, "magic", bits(r->hdr[0], 56, 8), 0xA5);
  expect(bits(r->hdr[1], 0, 32) == b->slot, name, "slot", bits(r->hdr[1], 0, 32), b->slot);
  expect(bits(r->hdr[2], 40, 8) == b->gain, name, "gain", bits(r->hdr[2], 40, 8), b->gain);
  expect(bits(r->hdr[3], 0, 9) == b->notch_state[0], name, "notch0", bits(r->hdr[3], 0, 9), b->notch_state[0]);
  expect(bits(r->hdr[3], 16, 9) == b->notch_state[1], name, "notch1", bits(r->hdr[3], 16, 9), b->notch_state[1]);

  /* reserved bits */
  expect((r->hdr[0] & 0x00000E00080000E0ull) == 0, name, "reserved bits of beat 0", 0, 0);
  expect((r->hdr[1] >> 32) == 0 && (r->hdr[2] >> 48) == 0, name, "reserved bits of beats 1 and 2", 0, 0);
  expect((r->hdr[3] & ~0x01FF01FFull) == 0, name, "reserved bits of beat 3", 0, 0);
}

static void header_only(int index, int status, int cause) {
  static tnd_m_burst_t burst;
  static tnd_m_demod_t demod;
  tnd_m_record_t rec;
  char name[64];
  snprintf(name, sizeof(name), "header_only_status%d", status);
  memset(&burst, 0, sizeof(burst));
  memset(&demod, 0, sizeof(demod));
  settings(&burst, 1, 0, 0, 1, 4);
  burst.carrier = 31 - index;
  burst.bank = 1;
  burst.plan_idx = 255 - index;
  burst.slot = 0xFEDC0000u + (uint32_t)index;
  burst.modulation = 3;
  burst.code = 7;
  burst.uw = 3;
  burst.status = status;
  burst.cause = cause;
  burst.spacing = 1;
  burst.gain = 255;
  burst.notch_state[0] = 0x1FF;
  burst.notch_state[1] = 0x100;
  demod.timing_offset = 100;
  demod.freq_offset = 200;
  demod.esn0 = 30;
  tnd_m_back(&burst, &demod, &rec);
  check_plan_fields(name, &burst, &rec);
  expect(bits(rec.hdr[0], 24, 3) == status, name, "status", bits(rec.hdr[0], 24, 3), status);
  expect(bits(rec.hdr[0], 28, 4) == cause, name, "cause", bits(rec.hdr[0], 28, 4), cause);
  expect(bits(rec.hdr[0], 32, 4) == 0, name, "iterations and crc_ok", bits(rec.hdr[0], 32, 4), 0);
  expect(bits(rec.hdr[0], 44, 12) == 0, name, "payload_bytes", bits(rec.hdr[0], 44, 12), 0);
  expect(bits(rec.hdr[2], 0, 40) == 0, name, "offsets and esn0 without results", bits(rec.hdr[2], 0, 40), 0);
  expect(rec.n_beats == 0, name, "payload beats", rec.n_beats, 0);
}

int main(int argc, char **argv) {
  static tnd_m_burst_t burst;
  static tnd_m_demod_t demod;
  static char line[65536];
  tnd_m_record_t rec;
  int n_cases = 0;
  if (argc != 2) {
    fprintf(stderr, "usage: %s VECTORS\n", argv[0]);
    return 2;
  }
  FILE *f = fopen(argv[1], "r");
  if (!f) {
    fprintf(stderr, "cannot open %s\n", argv[1]);
    return 2;
  }

  while (fgets(line, sizeof(line), f)) {
    char name[64];
    int long_code, sr, sc, modulation, code, uw, early, max_iter, status, n_bytes, iterations;
    if (sscanf(line, "case %63s %d %d %d %d %d %d %d %d %d %d %d", name, &long_code, &sr, &sc, &modulation, &code,
               &uw, &early, &max_iter, &status, &n_bytes, &iterations) != 12) {
      printf("ERROR: unparsed line %.60s\n", line);
      n_errors++;
      break;
    }
    memset(&burst, 0, sizeof(burst));
    memset(&demod, 0, sizeof(demod));
    settings(&burst, long_code, sr, sc, early, max_iter);
    burst.carrier = n_cases % 32;
    burst.bank = n_cases & 1;
    burst.plan_idx = 3 * n_cases + 1;
    burst.slot = 0x80001000u + (uint32_t)n_cases;
    burst.modulation = modulation;
    burst.code = code;
    burst.uw = uw;
    burst.step = n_cases & 1;
    burst.spacing = (n_cases >> 1) & 1;
    burst.gain = 93 + n_cases;
    burst.notch_state[0] = 0x1C5;
    burst.notch_state[1] = 0x0AA;
    demod.timing_offset = -123 - n_cases;
    demod.freq_offset = -32768 + n_cases;
    demod.esn0 = -5;

    char *cursor;
    if (!fgets(line, sizeof(line), f) || strncmp(line, "llr ", 4) != 0) {
      printf("ERROR: %s: llr line missing\n", name);
      n_errors++;
      break;
    }
    demod.n_llr = (int)strtol(line + 4, &cursor, 10);
    for (int k = 0; k < demod.n_llr; k++) demod.llr[k] = (int8_t)strtol(cursor, &cursor, 10);

    uint8_t payload[512];
    if (!fgets(line, sizeof(line), f) || strncmp(line, "payload", 7) != 0) {
      printf("ERROR: %s: payload line missing\n", name);
      n_errors++;
      break;
    }
    cursor = line + 7;
    for (int k = 0; k < n_bytes; k++) payload[k] = (uint8_t)strtol(cursor, &cursor, 16);

    tnd_m_back(&burst, &demod, &rec);
    check_plan_fields(name, &burst, &rec);
    expect(bits(rec.hdr[0], 24, 3) == status, name, "status", bits(rec.hdr[0], 24, 3), status);
    expect(bits(rec.hdr[0], 28, 4) == 0, name, "cause", bits(rec.hdr[0], 28, 4), 0);
    expect(bits(rec.hdr[0], 35, 1) == (status == 0), name, "crc_ok", bits(rec.hdr[0], 35, 1), status == 0);
    expect(bits(rec.hdr[0], 44, 12) == n_bytes, name, "payload_bytes", bits(rec.hdr[0], 44, 12), n_bytes);
    long long iter = bits(rec.hdr[0], 32, 3);
    if (iterations >= 0)
      expect(iter == iterations, name, "iterations", iter, iterations);
    else
      expect(iter >= 1 && iter <= max_iter, name, "iterations", iter, max_iter);
    expect(signed_bits(rec.hdr[2], 0, 16) == demod.timing_offset, name, "timing_offset",
           signed_bits(rec.hdr[2], 0, 16), demod.timing_offset);
    expect(signed_bits(rec.hdr[2], 16, 16) == demod.freq_offset, name, "freq_offset",
           signed_bits(rec.hdr[2], 16, 16), demod.freq_offset);
    expect(signed_bits(rec.hdr[2], 32, 8) == demod.esn0, name, "esn0", signed_bits(rec.hdr[2], 32, 8),
           demod.esn0);

    /* payload beats, keep of the last beat */
    int n_beats = (n_bytes + 7) / 8;
    expect(rec.n_beats == n_beats, name, "payload beats", rec.n_beats, n_beats);
    int bad = -1;
    for (int k = 0; k < n_bytes && k < 8 * rec.n_beats; k++)
      if (bad < 0 && ((rec.beat[k / 8] >> (8 * (k % 8))) & 0xFF) != payload[k]) bad = k;
    if (bad >= 0)
      expect(0, name, "first wrong payload byte", (long long)((rec.beat[bad / 8] >> (8 * (bad % 8))) & 0xFF),
             payload[bad]);
    if (n_beats > 0) {
      int keep = n_bytes % 8 ? (1 << (n_bytes % 8)) - 1 : 0xFF;
      expect(rec.last_keep == keep, name, "last keep", rec.last_keep, keep);
      uint64_t tail = n_bytes % 8 ? rec.beat[n_beats - 1] >> (8 * (n_bytes % 8)) : 0;
      expect(tail == 0, name, "bytes past the payload", (long long)tail, 0);
    }
    printf("%-18s long %d short %2d/%2d mod %d: status %lld iterations %lld bytes %lld\n", name, long_code, sr, sc,
           modulation, bits(rec.hdr[0], 24, 3), iter, bits(rec.hdr[0], 44, 12));
    n_cases++;
  }
  fclose(f);

  header_only(0, 2, 0);
  header_only(1, 3, 5);

  if (n_cases == 0) {
    printf("ERROR: no case in %s\n", argv[1]);
    n_errors++;
  }
  if (n_errors) {
    printf("FAIL test_back %d errors\n", n_errors);
    return 1;
  }
  printf("PASS test_back %d codewords, 2 header-only records\n", n_cases);
  return 0;
}
