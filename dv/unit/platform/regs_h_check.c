/* Register header check: record layouts and correlation unpacking */

#include <stddef.h>
#include <stdio.h>
#include <string.h>

#include "olt_regs.h"

static int errors;

static void expect(int cond, const char *what) {
  if (!cond) {
    printf("ERROR %s\n", what);
    errors++;
  }
}

int main(void) {
  olt_dump_rec_t rec;
  uint8_t bytes[64];
  int32_t values[10] = {0, -1, 8388607, -8388608, 12345, -54321, 1, -2, 4660, -4660};

  printf("regs_h: record offsets\n");
  expect(offsetof(olt_dump_rec_t, info) == 8, "dump word 1");
  expect(offsetof(olt_dump_rec_t, corr) == 16, "dump word 2");
  expect(offsetof(olt_dump_rec_t, phase_disc) == 48, "dump word 6");
  expect(offsetof(olt_dump_rec_t, carr_rate) == 56, "dump word 7");
  expect(offsetof(olt_meas_rec_t, entry) == 64, "first entry at byte 64");
  expect(offsetof(olt_meas_rec_t, entry[95]) == 64 + 32 * 95, "entry 95");
  expect(offsetof(olt_meas_entry_t, carr_phase) == 8, "entry word 1");
  expect(offsetof(olt_meas_entry_t, status) == 16, "entry word 2");
  expect(offsetof(olt_meas_hdr_t, valid_lo) == 16, "header word 2");
  expect(offsetof(olt_meas_hdr_t, valid_hi) == 24, "header word 3");

  /* Pack ten 24-bit values little-endian, byte by byte, from byte 16 */
  printf("regs_h: correlation unpacking\n");
  memset(bytes, 0, sizeof(bytes));
  for (unsigned k = 0; k < 10; k++) {
    uint32_t v = (uint32_t)values[k] & 0xFFFFFFu;
    for (unsigned b = 0; b < 24; b++) {
      unsigned bit = 128u + 24u * k + b;
      if ((v >> b) & 1u) bytes[bit / 8u] |= (uint8_t)(1u << (bit % 8u));
    }
  }
  memcpy(&rec, bytes, sizeof(rec));
  for (unsigned k = 0; k < 10; k++) {
    char what[64];
    snprintf(what, sizeof(what), "correlation %u", k);
    expect(olt_dump_corr(&rec, k) == values[k], what);
  }

  printf("regs_h: addresses\n");
  expect(OLT_DESC(95) + 0x7Cu == 0x3FFCu, "last descriptor word");
  expect(OLT_CODE_WORD(OLT_CODE_WORDS - 1u) == 0x1FFFCu, "last code word");
  expect(OLT_DFE_BASE(1) == OLT_DFE1_BASE, "band 1 front end");

  if (errors) {
    printf("FAIL: regs_h, %d errors\n", errors);
    return 1;
  }
  printf("PASS: regs_h\n");
  return 0;
}
