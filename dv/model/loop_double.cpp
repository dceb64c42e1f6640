// Loop engine, double precision

#include <algorithm>
#include <cmath>

#include "olt_model.h"

namespace olt_model {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kTwo32 = 4294967296.0;

// Gain with the 12-bit mantissa and 4-bit shift, without truncation
double gain(uint16_t k, double d) { return d * (k & 0xFFF) / std::ldexp(1.0, ((k >> 12) & 0xF) + 4); }

// Angle in cycles, Costas in [-1/4, 1/4], four-quadrant in [-1/2, 1/2)
double angle(double x, double y, bool four_quadrant) {
  if (x == 0.0 && y == 0.0) return 0.0;
  if (!four_quadrant) {
    if (x == 0.0) return y > 0 ? 0.25 : -0.25;
    return std::atan(y / x) / (2 * kPi);
  }
  double a = std::atan2(y, x) / (2 * kPi);
  return a >= 0.5 ? a - 1.0 : a;
}

}  // namespace

LoopDouble::LoopDouble() { reset(); }

void LoopDouble::reset() {
  for (auto& s : state_) s = State();
}

LoopDoubleOutput LoopDouble::process(const Dump& dump) {
  State& st = state_.at(dump.channel);
  const LoopConfig& cfg = dump.loop;
  LoopDoubleOutput out;
  bool four = dump.disc_four_quadrant;
  int t = integration_ms(dump.int_len, dump.code_ms);

  // Reseed from the dump's rates
  bool carr_hw = !dump.carr_mode;
  bool code_hw = !dump.code_mode;
  bool carr_reseed = carr_hw && (!st.valid || dump.carr_gen != st.cgen || st.cmode);
  bool code_reseed = code_hw && (!st.valid || dump.code_gen != st.kgen || st.kmode);
  if (carr_reseed) {
    st.vel = 256.0 * dump.carr_rate;
    st.acc = 0;
  }
  if (code_reseed) {
    st.cint = 256.0 * dump.code_rate;
    st.cref = dump.carr_rate;
  }
  if (carr_reseed || code_reseed || !st.valid) {
    st.hvalid = false;
    st.pcnt = st.fcnt = 0;
    st.lock = Lock();
    st.wcnt = 0;
    st.sum_i = st.sum_q = st.sum_w = 0;
    st.cn0 = 0;
  }
  if (st.valid && t != st.ilen) {
    st.hvalid = false;
    st.pcnt = st.fcnt = 0;
    st.wcnt = 0;
    st.sum_i = st.sum_q = st.sum_w = 0;
  }

  // First dump after a start
  if (dump.first) {
    st.hvalid = false;
    st.pcnt = st.fcnt = 0;
    st.lock = Lock();
    st.wcnt = 0;
    st.sum_i = st.sum_q = st.sum_w = 0;
    st.cn0 = 0;
  }

  bool zero_power = true;
  for (const auto& tap : dump.corr) zero_power = zero_power && tap[0] == 0 && tap[1] == 0;
  out.zero_power = zero_power;
  double carr_units = dump.carr_rate;
  double code_units = dump.code_rate;

  if (zero_power) {
    st.hvalid = false;
    st.pcnt = st.fcnt = 0;
    st.lock = Lock();
  } else {
    double e_i = dump.corr[1][0], e_q = dump.corr[1][1];
    double p_i = dump.corr[2][0], p_q = dump.corr[2][1];
    double l_i = dump.corr[3][0], l_q = dump.corr[3][1];

    // Discriminators in the engine's units
    double pd_cycles = angle(p_i, p_q, four);
    double pd = pd_cycles * 65536.0;
    double fd = 0;
    bool fd_valid = st.hvalid;
    if (st.hvalid) {
      double cross = st.h_i * p_q - st.h_q * p_i;
      double dot = st.h_i * p_i + st.h_q * p_q;
      fd = angle(dot, cross, four) * 65536.0 / t;
    }
    double m_e = std::hypot(e_i, e_q);
    double m_l = std::hypot(l_i, l_q);
    double cd = m_e + m_l > 0 ? 16384.0 * (m_e - m_l) / (m_e + m_l) : 0.0;
    out.phase_disc = pd_cycles;
    out.freq_disc = fd * 1000.0 / 65536.0;
    out.code_disc = cd / 16384.0;

    // Lock detectors and C/N0, skipped for the first dump
    if (!dump.first) {
      st.hvalid = true;
      st.h_i = p_i;
      st.h_q = p_q;

      // Phase and frequency lock
      int n = cfg.lock_count == 0 ? 1 : cfg.lock_count;
      if (std::fabs(pd) <= cfg.pli_thresh) {
        st.pcnt = std::min(st.pcnt + 1, n);
        if (st.pcnt == n) st.lock.phase = true;
      } else {
        st.pcnt = std::max(st.pcnt - 1, 0);
        if (st.pcnt == 0) st.lock.phase = false;
      }
      if (fd_valid) {
        if (std::fabs(fd) <= cfg.fli_thresh) {
          st.fcnt = std::min(st.fcnt + 1, n);
          if (st.fcnt == n) st.lock.freq = true;
        } else {
          st.fcnt = std::max(st.fcnt - 1, 0);
          if (st.fcnt == 0) st.lock.freq = false;
        }
      }

      // Narrowband-to-wideband power ratio over M dumps
      int window = std::max<int>(2, cfg.cn0_window);
      int m = 1;
      while ((2 << m) <= window && m < 7) ++m;
      int len = 1 << m;
      double c_i = p_i, c_q = p_q;
      if (!four && c_i < 0) {
        c_i = -c_i;
        c_q = -c_q;
      }
      st.sum_i += c_i;
      st.sum_q += c_q;
      st.sum_w += c_i * c_i + c_q * c_q;
      if (++st.wcnt >= len) {
        double nbp = (st.sum_i * st.sum_i + st.sum_q * st.sum_q) / (len * double(len));
        double wbp = st.sum_w / len;
        double mu = wbp > 0 ? len * nbp / wbp : 0;
        if (mu <= 1.0) {
          st.cn0 = 0;
        } else if (mu >= len) {
          st.cn0 = 255.99;
        } else {
          st.cn0 = 10.0 * std::log10((mu - 1.0) / (len - mu) / (1e-3 * t));
          st.cn0 = std::min(std::max(st.cn0, 0.0), 255.99);
        }
        if (st.cn0 * 256.0 >= cfg.cn0_on) {
          st.lock.code = true;
        } else if (st.cn0 * 256.0 < cfg.cn0_off) {
          st.lock.code = false;
        }
        st.wcnt = 0;
        st.sum_i = st.sum_q = st.sum_w = 0;
      }
    }

    // Carrier loop, held on a first dump
    if (carr_hw && !dump.first) {
      st.acc += gain(cfg.pll_k3, pd) + gain(cfg.fll_k2, fd);
      st.vel += st.acc / 256.0 + gain(cfg.pll_k2, pd) + gain(cfg.fll_k1, fd);
      carr_units = (st.vel + gain(cfg.pll_k1, pd)) / 256.0;
      out.carr_apply = true;
    }

    // Carrier-aided code loop, held on a first dump
    if (code_hw && !dump.first) {
      double aid = (carr_units - st.cref) / 256.0 * cfg.aid_ratio / 64.0;
      st.cint += gain(cfg.dll_k2, cd);
      code_units = (st.cint + gain(cfg.dll_k1, cd) + aid) / 256.0;
      code_units = std::min(std::max(code_units, 0.0), double(kMaxCodeRate));
      out.code_apply = true;
    }
  }

  out.carr_rate = carr_units / kTwo32;
  out.code_rate = code_units / kTwo32;
  out.lock = st.lock;
  out.cn0_dbhz = st.cn0;

  st.cgen = dump.carr_gen;
  st.kgen = dump.code_gen;
  st.cmode = dump.carr_mode;
  st.kmode = dump.code_mode;
  st.ilen = static_cast<uint8_t>(t);
  st.valid = true;
  return out;
}

}  // namespace olt_model
