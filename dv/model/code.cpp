// LFSR codes, Gold codes and code memory

#include <algorithm>
#include <stdexcept>

#include "olt_model.h"

namespace olt_model {

uint16_t lfsr_step(uint16_t state, uint16_t taps, int stages) {
  if (stages < 1 || stages > kMaxLfsrStages) return 0;
  uint32_t mask = (1u << stages) - 1;
  uint32_t s = state & mask;
  uint32_t f = __builtin_parity(s & taps & mask);
  return static_cast<uint16_t>(((s << 1) | f) & mask);
}

uint16_t lfsr_state_at(const LfsrConfig& cfg, int code_len, int chip) {
  if (chip < 0 || chip >= code_len) throw std::out_of_range("lfsr_state_at: chip outside the code");
  // The state has as many bits as the LFSR has stages, so INIT's upper bits never reach it
  const uint16_t init = static_cast<uint16_t>(cfg.init & ((1u << std::min<int>(cfg.stages, 16)) - 1));
  uint16_t s = init;
  for (int k = 1; k <= chip; ++k) {
    if (cfg.reset_chip != 0 && k == cfg.reset_chip) {
      s = init;
    } else {
      s = lfsr_step(s, cfg.taps, cfg.stages);
    }
  }
  return s;
}

// GPS C/A

int ca_g2_delay(int prn) {
  static const int kDelay[32] = {5,   6,   7,   8,   17,  18,  139, 140, 141, 251, 252,
                                 254, 255, 256, 257, 258, 469, 470, 471, 472, 473, 474,
                                 509, 512, 513, 514, 515, 516, 859, 860, 861, 862};
  if (prn < 1 || prn > 32) throw std::out_of_range("ca_g2_delay: PRN outside 1 to 32");
  return kDelay[prn - 1];
}

uint16_t ca_g2_init(int prn) {
  uint16_t s = 0x3FF;
  for (int k = 0; k < kCaLength - ca_g2_delay(prn); ++k) s = lfsr_step(s, kCaG2Taps, 10);
  return s;
}

static LfsrConfig ca_g1() {
  LfsrConfig c;
  c.taps = kCaG1Taps;
  c.stages = 10;
  c.init = 0x3FF;
  return c;
}

static LfsrConfig ca_g2(int prn) {
  LfsrConfig c;
  c.taps = kCaG2Taps;
  c.stages = 10;
  c.init = ca_g2_init(prn);
  return c;
}

CaStates ca_states_at(int prn, int chip) {
  CaStates st;
  int k = ((chip % kCaLength) + kCaLength) % kCaLength;
  st.g1 = lfsr_state_at(ca_g1(), kCaLength, k);
  st.g2 = lfsr_state_at(ca_g2(prn), kCaLength, k);
  return st;
}

std::vector<uint8_t> ca_code(int prn) {
  std::vector<uint8_t> code(kCaLength);
  uint16_t g1 = 0x3FF;
  uint16_t g2 = ca_g2_init(prn);
  for (int k = 0; k < kCaLength; ++k) {
    code[k] = static_cast<uint8_t>(lfsr_output(g1, 10) ^ lfsr_output(g2, 10));
    g1 = lfsr_step(g1, kCaG1Taps, 10);
    g2 = lfsr_step(g2, kCaG2Taps, 10);
  }
  return code;
}

std::array<LfsrConfig, 2> ca_lfsr_config(int prn, int start_chip) {
  std::array<LfsrConfig, 2> cfg{ca_g1(), ca_g2(prn)};
  int preroll = ((start_chip - kCodeLead) % kCaLength + kCaLength) % kCaLength;
  for (auto& c : cfg) c.state = lfsr_state_at(c, kCaLength, preroll);
  return cfg;
}

StartGroup lfsr_start_group(const std::array<LfsrConfig, 2>& lfsr, int code_len, int chip, uint32_t frac,
                            uint32_t phase, uint64_t start_count) {
  StartGroup s;
  s.code_len = static_cast<uint16_t>(code_len);
  s.lfsr = lfsr;
  int preroll = ((chip - kCodeLead) % code_len + code_len) % code_len;
  for (auto& c : s.lfsr) c.state = lfsr_state_at(c, code_len, preroll);
  s.start_chip = static_cast<uint16_t>(chip);
  s.start_frac = frac;
  s.start_phase = phase;
  s.start_count = start_count;
  s.start_at_count = true;
  return s;
}

// Code memory

int CodeMemory::primary_chip(int slot, int chip) const {
  return (read(kPrimarySlotWords * slot + chip / 32) >> (chip % 32)) & 1;
}

int CodeMemory::secondary_bit(int slot, int index) const {
  return (read(kSecondaryBase + kSecondarySlotWords * slot + index / 32) >> (index % 32)) & 1;
}

void CodeMemory::load_primary(int slot, const std::vector<uint8_t>& chips) {
  if (chips.size() > 32u * kPrimarySlotWords) throw std::length_error("primary code longer than a slot");
  for (int w = 0; w < kPrimarySlotWords; ++w) {
    uint32_t v = 0;
    for (int b = 0; b < 32; ++b) {
      size_t k = 32u * w + b;
      if (k < chips.size() && chips[k]) v |= 1u << b;
    }
    write(kPrimarySlotWords * slot + w, v);
  }
}

void CodeMemory::load_secondary(int slot, const std::vector<uint8_t>& bits) {
  if (bits.size() > 32u * kSecondarySlotWords) throw std::length_error("secondary code longer than a slot");
  for (int w = 0; w < kSecondarySlotWords; ++w) {
    uint32_t v = 0;
    for (int b = 0; b < 32; ++b) {
      size_t k = 32u * w + b;
      if (k < bits.size() && bits[k]) v |= 1u << b;
    }
    write(kSecondaryBase + kSecondarySlotWords * slot + w, v);
  }
}

}  // namespace olt_model
