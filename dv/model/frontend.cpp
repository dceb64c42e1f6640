// Front end

#include <cmath>
#include <cstdlib>

#include "olt_model.h"

namespace olt_model {

namespace {

int32_t sat(int32_t v, int32_t m) { return v > m ? m : (v < -m ? -m : v); }

const std::array<int32_t, 1025>& sine_table() {
  static std::array<int32_t, 1025> table{};
  static bool ready = false;
  if (!ready) {
    for (int k = 0; k <= 1024; ++k) {
      table[k] = static_cast<int32_t>(std::lround(32767.0 * std::sin(2.0 * M_PI * k / 1024.0)));
    }
    ready = true;
  }
  return table;
}

int32_t interpolate(uint32_t t) {
  const auto& table = sine_table();
  uint32_t k = t >> 10;
  int32_t base = table[k];
  int32_t delta = table[k + 1] - base;
  return base + ((delta * static_cast<int32_t>(t & 1023) + 512) >> 10);
}

}  // namespace

std::array<int32_t, 2> notch_coefficient(uint32_t phase) {
  uint32_t u = (phase & 0xFFFFFF) >> 4;
  return {interpolate((u + (1u << 18)) & 0xFFFFF), interpolate(u)};
}

FrontEnd::FrontEnd(int band) : band_(band) { reset(); }

void FrontEnd::reset() {
  config_ = FrontEndConfig();
  dc_ = {};
  holdoff_count_ = 0;
  blank_count_ = 0;
  notch_ = {};
  hist_live_ = {};
  hist_read_ = {};
  hist_pos_ = 0;
  hist_seq_ = 0;
  blanked_ = false;
  hist_event_ = false;
}

bool FrontEnd::write_reg(uint32_t offset, uint32_t value) {
  offset &= 0xFC;
  switch (offset) {
    case 0x00: {
      int shift = (value >> 8) & 0x1F;
      if (shift > 24) return false;
      config_.dc_enable = value & 1;
      config_.dc_shift = shift;
      return true;
    }
    case 0x10:
      config_.blank_enable = value & 1;
      config_.blank_thresh = (value >> 16) & 0xFFF;
      return true;
    case 0x14:
      config_.holdoff = value & 0xFFFF;
      return true;
    case 0x20:
    case 0x30: {
      int k = offset == 0x20 ? 0 : 1;
      int rho = (value >> 8) & 0xF;
      if (rho < 1 || rho > 8) return false;
      config_.notch[k].enable = value & 1;
      config_.notch[k].adapt = (value >> 1) & 1;
      config_.notch[k].rho_shift = rho;
      return true;
    }
    case 0x24:
    case 0x34:
      config_.notch[offset == 0x24 ? 0 : 1].step = value & 0xFFFF;
      return true;
    case 0x28:
    case 0x38: {
      int k = offset == 0x28 ? 0 : 1;
      if (config_.notch[k].enable) return false;
      notch_[k].phase = value & 0xFFFFFF;
      return true;
    }
    case 0x40:
      config_.req_thresh = {static_cast<int>(value & 0x3FF), static_cast<int>((value >> 10) & 0x3FF),
                            static_cast<int>((value >> 20) & 0x3FF)};
      return true;
    case 0x50:
      config_.hist_enable = value & 1;
      return true;
    default:
      return false;
  }
}

uint32_t FrontEnd::read_reg(uint32_t offset) const {
  offset &= 0xFC;
  switch (offset) {
    case 0x00: return (config_.dc_enable ? 1u : 0u) | (uint32_t(config_.dc_shift) << 8);
    case 0x04: return static_cast<uint32_t>(static_cast<int32_t>(dc_[0]));
    case 0x08: return static_cast<uint32_t>(static_cast<int32_t>(dc_[1]));
    case 0x10: return (config_.blank_enable ? 1u : 0u) | (uint32_t(config_.blank_thresh) << 16);
    case 0x14: return uint32_t(config_.holdoff);
    case 0x18: return blank_count_;
    case 0x20:
    case 0x30: {
      const auto& n = config_.notch[offset == 0x20 ? 0 : 1];
      return (n.enable ? 1u : 0u) | (n.adapt ? 2u : 0u) | (uint32_t(n.rho_shift) << 8);
    }
    case 0x24: return uint32_t(config_.notch[0].step);
    case 0x34: return uint32_t(config_.notch[1].step);
    case 0x28: return notch_[0].phase;
    case 0x38: return notch_[1].phase;
    case 0x2C:
    case 0x3C: {
      const NotchState& n = notch_[offset == 0x2C ? 0 : 1];
      return (static_cast<uint32_t>(n.c) & 0xFFFF) | (static_cast<uint32_t>(n.s) << 16);
    }
    case 0x40:
      return uint32_t(config_.req_thresh[0]) | (uint32_t(config_.req_thresh[1]) << 10) |
             (uint32_t(config_.req_thresh[2]) << 20);
    case 0x50: return config_.hist_enable ? 1u : 0u;
    case 0x54: return hist_seq_;
    default:
      if (offset >= 0x60 && offset <= 0x7C) {
        int b = (offset - 0x60) / 4;
        return (hist_read_[0][b] & 0xFFFF) | (hist_read_[1][b] << 16);
      }
      return 0;
  }
}

Sample FrontEnd::process(const RawSample& raw_in, bool present, uint64_t count) {
  (void)count;
  RawSample raw = present ? raw_in : RawSample();
  int32_t in[2] = {raw.i, raw.q};

  // Count the raw codes
  hist_event_ = false;
  if (config_.hist_enable) {
    for (int k = 0; k < 2; ++k) {
      int bin = in[k] >= 0 ? in[k] : -1 - in[k];
      ++hist_live_[k][bin];
    }
    if (++hist_pos_ == 40000) {
      hist_read_ = hist_live_;
      hist_live_ = {};
      hist_pos_ = 0;
      ++hist_seq_;
      hist_event_ = true;
    }
  } else {
    hist_live_ = {};
    hist_pos_ = 0;
  }

  // Remove DC
  int32_t x[2];
  for (int k = 0; k < 2; ++k) {
    if (config_.dc_enable) {
      int64_t diff = int64_t(in[k]) * (int64_t(1) << 24) - dc_[k];
      x[k] = static_cast<int32_t>((diff + (int64_t(1) << 17)) >> 18);
      dc_[k] += diff >> config_.dc_shift;
    } else {
      x[k] = 64 * in[k];
      dc_[k] = 0;
    }
  }

  // Blank pulses
  bool blank = false;
  if (config_.blank_enable) {
    int32_t m = std::abs(x[0]) + std::abs(x[1]);
    if (m >= config_.blank_thresh) {
      blank = true;
      holdoff_count_ = config_.holdoff;
    } else if (holdoff_count_ > 0) {
      blank = true;
      --holdoff_count_;
    }
  } else {
    holdoff_count_ = 0;
  }
  if (blank) {
    x[0] = 0;
    x[1] = 0;
    ++blank_count_;
  }
  blanked_ = blank;

  // Run both notch sections
  std::array<std::array<int64_t, 2>, 2> feedback{};
  for (int k = 0; k < 2; ++k) {
    NotchState& n = notch_[k];
    const FrontEndConfig::Notch& cfg = config_.notch[k];
    uint32_t held_phase = n.phase;
    int32_t y[2] = {x[0], x[1]};
    if (cfg.enable) {
      int64_t k_i = (int64_t(n.c) * n.w_i - int64_t(n.s) * n.w_q + (1 << 17)) >> 18;
      int64_t k_q = (int64_t(n.c) * n.w_q + int64_t(n.s) * n.w_i + (1 << 17)) >> 18;
      y[0] = sat(static_cast<int32_t>(x[0] + k_i), 2047);
      y[1] = sat(static_cast<int32_t>(x[1] + k_q), 2047);
      feedback[k] = {k_i, k_q};
      int32_t r = cfg.rho_shift;
      n.w_i = 8 * y[0] - ((8 * y[0]) >> r) - 8 * x[0];
      n.w_q = 8 * y[1] - ((8 * y[1]) >> r) - 8 * x[1];
    } else {
      n.w_i = 0;
      n.w_q = 0;
    }
    std::array<int32_t, 2> cs = notch_coefficient(held_phase);
    n.c = cs[0];
    n.s = cs[1];
    n.y = {y[0], y[1]};
    x[0] = y[0];
    x[1] = y[1];
  }

  // Adapt both sections on the output of the cascade
  for (int k = 0; k < 2; ++k) {
    const FrontEndConfig::Notch& cfg = config_.notch[k];
    if (!cfg.enable || !cfg.adapt || blank) continue;
    NotchState& n = notch_[k];
    int64_t g = int64_t(x[1]) * feedback[k][0] - int64_t(x[0]) * feedback[k][1];
    if (g > 0) n.phase = (n.phase - uint32_t(cfg.step)) & 0xFFFFFF;
    if (g < 0) n.phase = (n.phase + uint32_t(cfg.step)) & 0xFFFFFF;
  }

  // Requantize to three bits
  Sample out;
  if (!blank) {
    int8_t v[2];
    for (int k = 0; k < 2; ++k) {
      int32_t mag = std::abs(x[k]);
      int m = (mag >= config_.req_thresh[0]) + (mag >= config_.req_thresh[1]) + (mag >= config_.req_thresh[2]);
      v[k] = static_cast<int8_t>(x[k] < 0 ? -m : m);
    }
    out.i = v[0];
    out.q = v[1];
  }
  (void)band_;
  return out;
}

}  // namespace olt_model
