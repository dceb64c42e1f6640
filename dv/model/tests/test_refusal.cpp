// Short-integration refusals

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;
using model_test::kFrame0;
using model_test::read_cycle;
using model_test::run_frames;

namespace {

Descriptor short_descriptor(int code_len, int int_len, uint64_t start) {
  std::array<LfsrConfig, 2> lfsr{};
  lfsr[0] = LfsrConfig{0x3, 2, 0x1, 0, 0};
  lfsr[1] = LfsrConfig{0x9, 4, 0x5, 0, 0};
  Descriptor d;
  d.start = lfsr_start_group(lfsr, code_len, code_len - 1, 0x4000'0000u, 0, start);
  d.update.carr_rate = 0x00100000;
  d.update.code_rate = 0x0A000000u;
  d.update.int_len = uint8_t(int_len);
  d.update.spacing = 2;
  return d;
}

int count_dumps(const Block& b, int c, int int_len) {
  int number = 0;
  for (const Dump& d : b.dumps) number += d.channel == c && d.int_len == int_len;
  return number;
}

}  // namespace

MODEL_TEST(refusal_short_predicate) {
  CHECK(short_integration(1, 19));
  CHECK(!short_integration(1, 20));
  CHECK(!short_integration(20, 1));
  CHECK(short_integration(19, 1));
  CHECK(!short_integration(10, 2));
  CHECK(short_integration(9, 2));
  CHECK(short_integration(2, 7));
  CHECK(!short_integration(3, 7));
  CHECK(short_integration(0, 19));
  CHECK(!short_integration(0, 20));
  CHECK(!short_integration(1, 1023));
}

MODEL_TEST(refusal_short_start_at_load) {
  Block b;
  b.set_frame0_cycle(kFrame0);

  // Start each case with the start sample at frame 300
  struct Case {
    int channel;
    int code_len;
    int int_len;
    bool refused;
  };
  const Case cases[] = {{3, 19, 1, true},  {4, 20, 1, false}, {5, 1, 20, false}, {6, 2, 10, false},
                        {7, 7, 2, true},   {8, 7, 3, false},  {9, 19, 0, true},  {10, 20, 0, false},
                        {11, 1, 19, true}, {12, 2, 9, true}};
  for (const Case& item : cases) {
    b.set_descriptor(item.channel, short_descriptor(item.code_len, item.int_len, 300));
    Block::GoResult want = item.refused ? Block::GoResult::kRefused : Block::GoResult::kStarted;
    CHECK(b.go(item.channel, read_cycle(item.channel, 10) - 2) == want);
    CHECK_EQ(b.refused[item.channel], item.refused);
    CHECK(!b.late[item.channel]);
  }

  // Late and short sets both
  b.set_descriptor(13, short_descriptor(19, 1, 20));
  CHECK(b.go(13, read_cycle(13, 10) - 2) == Block::GoResult::kLate);
  CHECK(b.late[13] && b.refused[13]);

  // Late alone leaves CH_REFUSED clear
  b.set_descriptor(14, short_descriptor(20, 1, 20));
  CHECK(b.go(14, read_cycle(14, 10) - 2) == Block::GoResult::kLate);
  CHECK(b.late[14] && !b.refused[14]);

  // A short start without START_AT_COUNT still writes S into START_COUNT
  Descriptor own = short_descriptor(19, 1, 0);
  own.start.start_at_count = false;
  b.set_descriptor(15, own);
  CHECK(b.go(15, read_cycle(15, 10) - 2) == Block::GoResult::kRefused);
  CHECK_EQ(b.descriptor(15).start.start_count, 10u + kStartLeadMin);

  // A refused channel takes GO again
  b.set_descriptor(3, short_descriptor(19, 2, 400));
  CHECK(b.go(3, read_cycle(3, 20) - 2) == Block::GoResult::kStarted);

  run_frames(b, 0, 4000);
  for (const Case& item : cases) {
    int c = item.channel;
    if (c == 3) continue;
    CHECK(b.channel(c).state() == (item.refused ? ChannelState::kIdle : ChannelState::kActive));
    int dumps = count_dumps(b, c, item.int_len);
    if (item.refused) {
      CHECK_EQ(dumps, 0);
    } else {
      CHECK(dumps >= 6);
    }
  }
  CHECK(b.channel(3).state() == ChannelState::kActive);
  CHECK(count_dumps(b, 3, 2) >= 3);
  for (int c : {13, 14, 15}) CHECK(b.channel(c).state() == ChannelState::kIdle);
}

MODEL_TEST(refusal_short_arm) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  Descriptor d = short_descriptor(2, 10, 300);
  b.set_descriptor(8, d);
  CHECK(b.go(8, read_cycle(8, 10) - 2) == Block::GoResult::kStarted);
  run_frames(b, 0, 1200);

  // Loaded channel: INT_LEN 9 on L 2 is refused, 12 commits
  d.update.int_len = 9;
  b.set_descriptor(8, d);
  CHECK(!b.apb_write(read_cycle(8, 1200), descriptor_address(8, 0), 3));
  CHECK_EQ(b.refused_arms, 1u);
  CHECK(!b.refused[8]);
  run_frames(b, 1200, 2400);
  d.update.int_len = 12;
  b.set_descriptor(8, d);
  CHECK(b.apb_write(read_cycle(8, 2400), descriptor_address(8, 0), 3));
  run_frames(b, 2400, 5000);
  CHECK(b.channel(8).state() == ChannelState::kActive);
  CHECK(count_dumps(b, 8, 9) == 0);
  CHECK(count_dumps(b, 8, 10) >= 4);
  CHECK(count_dumps(b, 8, 12) >= 2);

  // Pending start: an ARM that reaches the take refuses the start at the load
  Descriptor p = short_descriptor(2, 10, 5500);
  b.set_descriptor(9, p);
  CHECK(b.go(9, read_cycle(9, 5000) - 10) == Block::GoResult::kStarted);
  p.update.int_len = 9;
  b.set_descriptor(9, p);
  CHECK(b.apb_write(read_cycle(9, 5000) - 3, descriptor_address(9, 0), 3));
  CHECK(b.refused[9]);
  run_frames(b, 5000, 6500);
  CHECK(b.channel(9).state() == ChannelState::kIdle);
  CHECK_EQ(count_dumps(b, 9, 10) + count_dumps(b, 9, 9), 0);
}
