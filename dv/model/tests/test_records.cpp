// Record and descriptor layout tests

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;

MODEL_TEST(dump_record_words) {
  DumpRecord r;
  r.count = 0x0123456789ABCDEFull;
  r.channel = 95;
  r.saturated = true;
  r.lock.phase = true;
  r.lock.code = true;
  r.carr_gen = 0xA;
  r.code_gen = 0x5;
  r.int_len = 20;
  r.carr_mode = true;
  r.cn0 = 0xBEEF;
  r.corr[0][0] = 1;
  r.corr[0][1] = -1;
  r.corr[1][0] = 0x123456;
  r.corr[4][1] = -(1 << 23);
  r.phase_disc = -1;
  r.freq_disc = 0x1234;
  r.code_disc = -16384;
  r.carr_rate = -2;
  r.code_rate = 0x428F5C28;

  std::array<uint64_t, 8> w = r.pack();
  CHECK_EQ(w[0], 0x0123456789ABCDEFull);
  CHECK_EQ(w[1], 0x0000BEEF0345A5DFull);
  CHECK_EQ(w[2], 0x3456FFFFFF000001ull);
  CHECK_EQ(w[3], 0x0000000000000012ull);
  CHECK_EQ(w[4], 0x0000000000000000ull);
  CHECK_EQ(w[5], 0x0000800000000000ull);
  CHECK_EQ(w[6], 0x0000C0001234FFFFull);
  CHECK_EQ(w[7], 0x428F5C28FFFFFFFEull);
  CHECK(DumpRecord::unpack(w) == r);
  CHECK_EQ(DumpRecord::unpack(w).corr[4][1], -(1 << 23));
  CHECK_EQ(DumpRecord::unpack(w).code_disc, -16384);
}

MODEL_TEST(meas_entry_words) {
  MeasEntry e;
  e.code_frac = 0xDEADBEEF;
  e.chip = 10229;
  e.epoch_count = 19;
  e.carr_phase = 0x80000000u;
  e.carr_cycles = -3;
  e.sec_index = 1023;
  e.channel = 64;
  e.valid = true;
  e.lock.freq = true;
  e.lock.code = true;
  e.cn0 = 0x2D00;
  e.carr_gen = 3;
  e.code_gen = 15;
  e.carr_rate = 0x01020304;
  e.code_rate = 0x0A0B0C0D;
  std::array<uint64_t, 4> w = e.pack();
  CHECK_EQ(w[0], 0x001327F5DEADBEEFull);
  CHECK_EQ(w[1], 0xFFFFFFFD80000000ull);
  CHECK_EQ(w[2], 0x00F32D0006C003FFull);
  CHECK_EQ(w[3], 0x0A0B0C0D01020304ull);
  CHECK(MeasEntry::unpack(w) == e);
  CHECK_EQ(MeasEntry::unpack(w).carr_cycles, -3);
}

MODEL_TEST(meas_header_and_record_words) {
  MeasRecord rec;
  rec.header.count = 7;
  rec.header.sequence = 5;
  rec.header.dropped = 2;
  for (int c : {0, 63, 64, 95}) rec.header.valid[c] = true;
  std::array<uint64_t, 8> h = rec.header.pack();
  CHECK_EQ(h[0], 7ull);
  CHECK_EQ(h[1], 0x0000000200000005ull);
  CHECK_EQ(h[2], 0x8000000000000001ull);
  CHECK_EQ(h[3], 0x0000000080000001ull);
  for (int k = 4; k < 8; ++k) CHECK_EQ(h[k], 0ull);

  rec.entries[95].channel = 95;
  rec.entries[95].chip = 3;
  std::vector<uint64_t> words = rec.pack();
  CHECK_EQ(words.size(), size_t(392));
  CHECK_EQ(words[8 + 4 * 95 + 2], 0x00000000005F0000ull);
  CHECK_EQ(words[8 + 4 * 95], 0x0000000300000000ull);
  CHECK(MeasRecord::unpack(words) == rec);
}

MODEL_TEST(descriptor_words) {
  Descriptor d;
  d.start.band = true;
  d.start.code_memory = true;
  d.start.boc = true;
  d.start.disc_four_quadrant = true;
  d.start.start_at_count = true;
  d.start.mem_slot = 47;
  d.start.sec_slot = 31;
  d.start.code_len = 10230;
  d.start.sec_len = 1024;
  d.start.lfsr[0] = {0x1B00, 13, 0x1FFF, 8190, 0x0ABC};
  d.start.lfsr[1] = {0x3A6, 10, 0x2C4, 0, 0x155};
  d.start.start_chip = 1000;
  d.start.start_epoch = 19;
  d.start.start_sec = 700;
  d.start.start_frac = 0x80000001u;
  d.start.start_phase = 0x12345678u;
  d.start.start_count = 0x0000000100000200ull;
  d.update.carr_rate = -123456;
  d.update.code_rate = 0x01A2F3B4u;
  d.update.load_carr = true;
  d.update.int_len = 20;
  d.update.spacing = 40;
  d.update.code_mode = true;
  d.update.code_ms = 1;
  d.update.loop = {1, 2, 3, 4, 5, 6, 7, 2723, 9, 10, 11, 12, 13, 14};

  std::array<uint32_t, 32> w = d.words();
  CHECK_EQ(w[0], 0u);
  CHECK_EQ(w[1], 0x001F2F1Fu);
  CHECK_EQ(w[2], 0x040027F6u);
  CHECK_EQ(w[3], 0x000D1B00u);
  CHECK_EQ(w[4], 0x1FFE1FFFu);
  CHECK_EQ(w[5], 0x00000ABCu);
  CHECK_EQ(w[9], 0x001303E8u);
  CHECK_EQ(w[10], 700u);
  CHECK_EQ(w[13], 0x00000200u);
  CHECK_EQ(w[14], 0x00000001u);
  CHECK_EQ(w[15], 0u);
  CHECK_EQ(w[16], static_cast<uint32_t>(-123456));
  CHECK_EQ(w[18], 0x0A281401u);
  CHECK_EQ(w[19], 0x00020001u);
  CHECK_EQ(w[22], (2723u << 16) | 7u);
  CHECK_EQ(w[24], 0x0D0C000Bu);
  CHECK_EQ(w[25], 14u);
  CHECK(Descriptor::from_words(w).words() == w);
  CHECK_EQ(descriptor_address(95, 18), 0x1000u + 0x80u * 95 + 0x48u);
}
