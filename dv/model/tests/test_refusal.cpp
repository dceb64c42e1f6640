// Short-integration refusals

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;

namespace {

constexpr uint64_t kFrame0 = 100;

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

void run_frames(Block& b, uint64_t from, uint64_t to) {
  std::array<Sample, kNumBands> s{};
  s[0].i = 1;
  s[1].q = -1;
  for (uint64_t n = from; n < to; ++n) b.process_samples(n, s);
}

uint64_t read_cycle(int c, uint64_t frame) { return kFrame0 + 12 * frame + 24 + c % 12; }

}  // namespace

MODEL_TEST(refusal_short_start_at_load) {
  Block b;
  b.set_frame0_cycle(kFrame0);

  // Products of 3 are refused, 4 and above start
  b.set_descriptor(3, short_descriptor(3, 1, 300));
  CHECK(b.go(3, read_cycle(3, 10) - 2) == Block::GoResult::kRefused);
  CHECK(b.refused[3]);
  CHECK(!b.late[3]);
  b.set_descriptor(4, short_descriptor(4, 1, 300));
  CHECK(b.go(4, read_cycle(4, 10) - 2) == Block::GoResult::kStarted);
  b.set_descriptor(5, short_descriptor(1, 4, 300));
  CHECK(b.go(5, read_cycle(5, 10) - 2) == Block::GoResult::kStarted);
  b.set_descriptor(6, short_descriptor(1, 3, 300));
  CHECK(b.go(6, read_cycle(6, 10) - 2) == Block::GoResult::kRefused);
  CHECK(!b.refused[4] && !b.refused[5] && b.refused[6]);

  // Late and short sets both
  b.set_descriptor(7, short_descriptor(3, 1, 20));
  CHECK(b.go(7, read_cycle(7, 10) - 2) == Block::GoResult::kLate);
  CHECK(b.late[7] && b.refused[7]);

  // A refused channel takes GO again
  b.set_descriptor(3, short_descriptor(3, 2, 400));
  CHECK(b.go(3, read_cycle(3, 20) - 2) == Block::GoResult::kStarted);

  run_frames(b, 0, 2400);
  CHECK(b.channel(4).state() == ChannelState::kActive);
  CHECK(b.channel(5).state() == ChannelState::kActive);
  CHECK(b.channel(3).state() == ChannelState::kActive);
  CHECK(b.channel(6).state() == ChannelState::kIdle);
  CHECK(b.channel(7).state() == ChannelState::kIdle);
  int dumps4 = 0, dumps6 = 0, dumps3 = 0;
  for (const Dump& d : b.dumps) {
    if (d.channel == 4) ++dumps4;
    if (d.channel == 6) ++dumps6;
    if (d.channel == 3) {
      ++dumps3;
      CHECK_EQ(d.int_len, 2);
    }
  }
  CHECK(dumps4 > 10);
  CHECK(dumps3 > 5);
  CHECK_EQ(dumps6, 0);
}

MODEL_TEST(refusal_short_arm) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  Descriptor d = short_descriptor(2, 2, 300);
  b.set_descriptor(8, d);
  CHECK(b.go(8, read_cycle(8, 10) - 2) == Block::GoResult::kStarted);
  run_frames(b, 0, 600);

  // Loaded channel: INT_LEN 1 on L 2 is refused, 3 commits
  d.update.int_len = 1;
  b.set_descriptor(8, d);
  CHECK(!b.apb_write(read_cycle(8, 600), descriptor_address(8, 0), 3));
  CHECK_EQ(b.refused_arms, 1u);
  CHECK(!b.refused[8]);
  run_frames(b, 600, 900);
  d.update.int_len = 3;
  b.set_descriptor(8, d);
  CHECK(b.apb_write(read_cycle(8, 900), descriptor_address(8, 0), 3));
  run_frames(b, 900, 1500);
  CHECK(b.channel(8).state() == ChannelState::kActive);
  bool saw_one = false, saw_three = false;
  for (const Dump& dump : b.dumps) {
    saw_one = saw_one || dump.int_len == 1;
    saw_three = saw_three || dump.int_len == 3;
  }
  CHECK(!saw_one);
  CHECK(saw_three);

  // Pending start: an ARM that reaches the take refuses the start at the load
  Descriptor p = short_descriptor(2, 2, 2000);
  b.set_descriptor(9, p);
  CHECK(b.go(9, read_cycle(9, 1500) - 10) == Block::GoResult::kStarted);
  p.update.int_len = 1;
  b.set_descriptor(9, p);
  CHECK(b.apb_write(read_cycle(9, 1500) - 3, descriptor_address(9, 0), 3));
  CHECK(b.refused[9]);
  run_frames(b, 1500, 2400);
  CHECK(b.channel(9).state() == ChannelState::kIdle);
}
