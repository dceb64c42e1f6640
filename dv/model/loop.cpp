// Loop engine, fixed point

#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "olt_model.h"

namespace olt_model {

namespace {

constexpr int32_t kAtanTable[16] = {32768, 19344, 10221, 5188, 2604, 1303, 652, 326,
                                    163,   81,    41,    20,   10,   5,    3,    1};
constexpr int64_t kInt40Max = (int64_t(1) << 39) - 1;
constexpr int64_t kInt40Min = -(int64_t(1) << 39);

int64_t sat(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

// Arithmetic right shift (floor division by 2^n)
int64_t asr(int64_t v, int n) { return v >> n; }

int64_t wrap40(int64_t v) {
  uint64_t u = static_cast<uint64_t>(v) & ((uint64_t(1) << 40) - 1);
  return static_cast<int64_t>(u << 24) >> 24;
}

// Right shift that brings the largest magnitude to 15 bits; a negative shift is a left shift
int normal_shift(uint64_t peak) { return bitlen(peak) - 15; }

int64_t shift_to_normal(int64_t v, int shift) { return shift >= 0 ? asr(v, shift) : v * (int64_t(1) << -shift); }

}  // namespace

int bitlen(uint64_t v) {
  int n = 0;
  while (v) {
    ++n;
    v >>= 1;
  }
  return n;
}

CordicResult cordic_vector(int32_t x_in, int32_t y_in, bool four_quadrant) {
  CordicResult r;
  if (x_in == 0 && y_in == 0) return r;
  int64_t x = 4 * int64_t(x_in);
  int64_t y = 4 * int64_t(y_in);
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    if (four_quadrant) z = -(int64_t(1) << 17);
  }
  for (int i = 0; i < 16; ++i) {
    int64_t xs = asr(x, i);
    int64_t ys = asr(y, i);
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += kAtanTable[i];
    } else {
      x -= ys;
      y += xs;
      z -= kAtanTable[i];
    }
  }
  uint32_t zu = static_cast<uint32_t>((z + 2) & 0x3FFFF);
  r.angle = static_cast<int16_t>(static_cast<uint16_t>(zu >> 2));
  r.magnitude = static_cast<int32_t>(asr(x, 2));
  return r;
}

int64_t cordic_linear(int64_t x, int64_t y) {
  int64_t z = 0;
  for (int i = 0; i < 16; ++i) {
    if (y >= 0) {
      y -= asr(x, i);
      z += int64_t(1) << (16 - i);
    } else {
      y += asr(x, i);
      z -= int64_t(1) << (16 - i);
    }
  }
  return z;
}

void normalize_pair(int64_t* x, int64_t* y) {
  uint64_t peak = static_cast<uint64_t>(std::max<int64_t>(std::llabs(*x), std::llabs(*y)));
  if (peak == 0) return;
  int s = normal_shift(peak);
  *x = shift_to_normal(*x, s);
  *y = shift_to_normal(*y, s);
}

int64_t loop_gain(uint16_t k, int64_t d) { return asr(d * (k & 0xFFF), ((k >> 12) & 0xF) + 4); }

int32_t loop_log(uint64_t v) {
  static int32_t e[64];
  static int32_t f[64];
  static bool ready = false;
  if (!ready) {
    for (int k = 0; k < 64; ++k) e[k] = static_cast<int32_t>(std::round(2560.0 * k * std::log10(2.0)));
    for (int j = 0; j < 64; ++j) f[j] = static_cast<int32_t>(std::round(2560.0 * std::log10(1.0 + j / 64.0)));
    ready = true;
  }
  int k = bitlen(v) - 1;
  int frac = static_cast<int>(((v << 6) >> k) & 63);
  return e[k] + f[frac];
}

int32_t loop_cn0_offset(int ms) {
  int n = ms == 0 ? 1 : ms;
  return static_cast<int32_t>(std::round(256.0 * (30.0 - 10.0 * std::log10(static_cast<double>(n)))));
}

namespace {

// Lock counters, then the C/N0 window and, when it completes, the estimate and code lock
void lock_and_cn0(LoopState& st, const LoopConfig& cfg, const Dump& dump, int32_t pd, int32_t fd, bool fd_valid,
                  bool four, int t) {
  // Lock detectors
  int n = cfg.lock_count == 0 ? 1 : cfg.lock_count;
  if (std::abs(pd) <= cfg.pli_thresh) {
    st.pcnt = std::min(st.pcnt + 1, n);
    if (st.pcnt == n) st.lock.phase = true;
  } else {
    st.pcnt = std::max(st.pcnt - 1, 0);
    if (st.pcnt == 0) st.lock.phase = false;
  }
  if (fd_valid) {
    if (std::abs(fd) <= cfg.fli_thresh) {
      st.fcnt = std::min(st.fcnt + 1, n);
      if (st.fcnt == n) st.lock.freq = true;
    } else {
      st.fcnt = std::max(st.fcnt - 1, 0);
      if (st.fcnt == 0) st.lock.freq = false;
    }
  }

  // C/N0 window
  int window = std::max<int>(2, cfg.cn0_window);
  int m = bitlen(static_cast<uint64_t>(window)) - 1;
  if (m > 7) m = 7;
  int64_t ip = dump.corr[2][0];
  int64_t qp = dump.corr[2][1];
  if (st.wcnt == 0) st.wshift = std::max(0, bitlen(static_cast<uint64_t>(std::max<int64_t>(std::llabs(ip), std::llabs(qp)))) - 12);
  int64_t c_i = sat(asr(ip, st.wshift), -32767, 32767);
  int64_t c_q = sat(asr(qp, st.wshift), -32767, 32767);
  if (!four) {
    if (c_i < 0) {
      c_i = -c_i;
      c_q = -c_q;
    }
  }
  st.sum_i += c_i;
  st.sum_q += c_q;
  st.sum_w = std::min<uint64_t>(st.sum_w + uint64_t(c_i * c_i + c_q * c_q), 0xFFFFFFFFull);
  st.wcnt += 1;
  if (st.wcnt >= (1 << m)) {
    int64_t a_i = sat(asr(st.sum_i, m), -32767, 32767);
    int64_t a_q = sat(asr(st.sum_q, m), -32767, 32767);
    uint64_t nbp = uint64_t(a_i * a_i + a_q * a_q);
    uint64_t wbp = st.sum_w >> m;
    int s = std::max(0, bitlen(std::max(wbp, nbp)) - 18);
    int64_t x = static_cast<int64_t>(wbp >> s);
    int64_t y = static_cast<int64_t>(nbp >> s);
    int64_t q;
    if (x == 0) {
      q = 0;
    } else if (y >= x) {
      q = 65536;
    } else {
      q = sat(cordic_linear(x, y), 0, 65536);
    }
    int64_t a = (q << m) - 65536;
    int64_t b = (int64_t(1) << (m + 16)) - (q << m);
    if (a <= 0) {
      st.cn0 = 0;
    } else if (b <= 0) {
      st.cn0 = 65535;
    } else {
      int64_t v = int64_t(loop_log(uint64_t(a))) - loop_log(uint64_t(b)) + loop_cn0_offset(t);
      st.cn0 = static_cast<uint16_t>(sat(v, 0, 65535));
    }
    if (st.cn0 >= cfg.cn0_on) {
      st.lock.code = true;
    } else if (st.cn0 < cfg.cn0_off) {
      st.lock.code = false;
    }
    st.wcnt = 0;
    st.sum_i = 0;
    st.sum_q = 0;
    st.sum_w = 0;
  }
}

// Restart the history, the lock counters and the C/N0 window
void clear_windows(LoopState& st) {
  st.hvalid = false;
  st.pcnt = 0;
  st.fcnt = 0;
  st.wcnt = 0;
  st.sum_i = 0;
  st.sum_q = 0;
  st.sum_w = 0;
}

// Clear the windows, the lock state and the C/N0 estimate
void clear_detectors(LoopState& st) {
  clear_windows(st);
  st.lock = Lock();
  st.cn0 = 0;
}

}  // namespace

// Engine

LoopEngine::LoopEngine() { reset(); }

void LoopEngine::reset() {
  for (auto& s : state_) s = LoopState();
}

LoopOutput LoopEngine::process(const Dump& dump) {
  LoopState& st = state_.at(dump.channel);
  const LoopConfig& cfg = dump.loop;
  LoopOutput out;
  bool four = dump.disc_four_quadrant;
  int t = integration_ms(dump.int_len, dump.code_ms);

  // Reseed
  bool carr_hw = !dump.carr_mode;
  bool code_hw = !dump.code_mode;
  bool carr_reseed = carr_hw && (!st.valid || dump.carr_gen != st.cgen || st.cmode);
  bool code_reseed = code_hw && (!st.valid || dump.code_gen != st.kgen || st.kmode);
  if (carr_reseed) {
    st.vel = wrap40(int64_t(dump.carr_rate) * 256);
    st.acc = 0;
  }
  if (code_reseed) {
    st.cint = wrap40(int64_t(dump.code_rate) * 256);
    st.cref = dump.carr_rate;
  }
  if (carr_reseed || code_reseed || !st.valid) clear_detectors(st);

  // Integration time change
  if (st.valid && t != st.ilen) clear_windows(st);

  // First dump after a start: clear as a reseed does, then leave the lock, C/N0 and loop filter state untouched
  if (dump.first) clear_detectors(st);

  // Zero power
  bool zero_power = true;
  for (const auto& tap : dump.corr) zero_power = zero_power && tap[0] == 0 && tap[1] == 0;

  int32_t pd = 0;
  int32_t fd = 0;
  int32_t cd = 0;
  int32_t carr_rate = dump.carr_rate;
  uint32_t code_rate = dump.code_rate;
  bool carr_apply = false;
  bool code_apply = false;

  if (zero_power) {
    st.hvalid = false;
    st.pcnt = 0;
    st.fcnt = 0;
    st.lock = Lock();
  } else {
    // Normalize early, prompt and late
    int64_t raw[6] = {dump.corr[1][0], dump.corr[1][1], dump.corr[2][0],
                      dump.corr[2][1], dump.corr[3][0], dump.corr[3][1]};
    int64_t peak = 0;
    for (int64_t v : raw) peak = std::max<int64_t>(peak, std::llabs(v));
    int shift = normal_shift(static_cast<uint64_t>(peak));
    int64_t e_i = shift_to_normal(raw[0], shift), e_q = shift_to_normal(raw[1], shift);
    int64_t p_i = shift_to_normal(raw[2], shift), p_q = shift_to_normal(raw[3], shift);
    int64_t l_i = shift_to_normal(raw[4], shift), l_q = shift_to_normal(raw[5], shift);

    // Phase discriminator
    pd = cordic_vector(static_cast<int32_t>(p_i), static_cast<int32_t>(p_q), four).angle;

    // Frequency discriminator
    bool fd_valid = st.hvalid;
    if (st.hvalid) {
      int64_t cross = int64_t(st.h_i) * p_q - int64_t(st.h_q) * p_i;
      int64_t dot = int64_t(st.h_i) * p_i + int64_t(st.h_q) * p_q;
      normalize_pair(&dot, &cross);
      int64_t dtheta = cordic_vector(static_cast<int32_t>(dot), static_cast<int32_t>(cross), four).angle;
      int64_t ratio = std::llround(65536.0 / t);
      fd = static_cast<int32_t>(asr(dtheta * ratio + (1 << 15), 16));
    }

    // Code discriminator
    int64_t m_e = cordic_vector(static_cast<int32_t>(e_i), static_cast<int32_t>(e_q), four).magnitude;
    int64_t m_l = cordic_vector(static_cast<int32_t>(l_i), static_cast<int32_t>(l_q), four).magnitude;
    if (m_e + m_l != 0) {
      int64_t z = cordic_linear(m_e + m_l, m_e - m_l);
      cd = static_cast<int32_t>(sat(asr(z + 2, 2), -16384, 16384));
    }

    // Lock detectors and C/N0 window, skipped for the first dump
    if (!dump.first) {
      st.hvalid = true;
      st.h_i = static_cast<int32_t>(p_i);
      st.h_q = static_cast<int32_t>(p_q);
      lock_and_cn0(st, cfg, dump, pd, fd, fd_valid, four, t);
    }

    // Carrier loop, held on a first dump
    if (carr_hw && !dump.first) {
      st.acc = sat(st.acc + loop_gain(cfg.pll_k3, pd) + loop_gain(cfg.fll_k2, fd), kInt40Min, kInt40Max);
      st.vel = sat(st.vel + asr(st.acc, 8) + loop_gain(cfg.pll_k2, pd) + loop_gain(cfg.fll_k1, fd), kInt40Min,
                   kInt40Max);
      carr_rate = static_cast<int32_t>(
          sat(asr(st.vel + loop_gain(cfg.pll_k1, pd), 8), INT32_MIN, INT32_MAX));
      carr_apply = true;
    }

    // Code loop, held on a first dump
    if (code_hw && !dump.first) {
      int64_t dc = sat(asr(int64_t(carr_rate) - st.cref, 8), -32768, 32767);
      int64_t aid = asr(dc * cfg.aid_ratio, 6);
      st.cint = sat(st.cint + loop_gain(cfg.dll_k2, cd), kInt40Min, kInt40Max);
      code_rate = static_cast<uint32_t>(
          sat(asr(st.cint + loop_gain(cfg.dll_k1, cd) + aid, 8), 0, int64_t(kMaxCodeRate)));
      code_apply = true;
    }
  }

  // Update and record
  Update& u = out.update;
  u.channel = dump.channel;
  u.carr_rate = carr_rate;
  u.carr_apply = carr_apply;
  u.code_rate = code_rate;
  u.code_apply = code_apply;
  u.carr_gen = dump.carr_gen;
  u.code_gen = dump.code_gen;
  u.lock = st.lock;
  u.cn0 = st.cn0;

  DumpRecord& rec = out.record;
  rec.count = dump.count;
  rec.channel = dump.channel;
  rec.saturated = dump.saturated;
  rec.lock = st.lock;
  rec.zero_power = zero_power;
  rec.carr_gen = dump.carr_gen;
  rec.code_gen = dump.code_gen;
  rec.int_len = dump.int_len;
  rec.carr_mode = dump.carr_mode;
  rec.code_mode = dump.code_mode;
  rec.first = dump.first;
  rec.cn0 = st.cn0;
  rec.corr = dump.corr;
  rec.phase_disc = static_cast<int16_t>(pd);
  rec.freq_disc = static_cast<int16_t>(fd);
  rec.code_disc = static_cast<int16_t>(cd);
  rec.carr_rate = carr_rate;
  rec.code_rate = code_rate;

  st.cgen = dump.carr_gen;
  st.kgen = dump.code_gen;
  st.cmode = dump.carr_mode;
  st.kmode = dump.code_mode;
  st.ilen = static_cast<uint8_t>(t);
  st.valid = true;
  return out;
}

}  // namespace olt_model
