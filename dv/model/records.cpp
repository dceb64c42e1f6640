// Records and descriptor words

#include <cstdio>
#include <sstream>

#include "olt_model.h"

namespace olt_model {

namespace {

uint64_t field(uint64_t word, int lsb, int width) {
  uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (word >> lsb) & mask;
}

uint64_t place(uint64_t value, int lsb, int width) {
  uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (value & mask) << lsb;
}

int32_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  value &= (1ull << width) - 1;
  return static_cast<int32_t>(static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign));
}

uint64_t lock_bits(const Lock& lock, int lsb) {
  return place(lock.phase, lsb, 1) | place(lock.freq, lsb + 1, 1) | place(lock.code, lsb + 2, 1);
}

Lock unpack_lock(uint64_t word, int lsb) {
  Lock lock;
  lock.phase = field(word, lsb, 1);
  lock.freq = field(word, lsb + 1, 1);
  lock.code = field(word, lsb + 2, 1);
  return lock;
}

}  // namespace

// Dump record

std::array<uint64_t, 8> DumpRecord::pack() const {
  std::array<uint64_t, 8> w{};
  w[0] = count;
  w[1] = place(channel, 0, 7) | place(saturated, 7, 1) | lock_bits(lock, 8) | place(zero_power, 11, 1) |
         place(carr_gen, 12, 4) | place(code_gen, 16, 4) | place(int_len, 20, 5) | place(carr_mode, 25, 1) |
         place(code_mode, 26, 1) | place(cn0, 32, 16);

  // Pack ten 24-bit values from bit 0 of word 2
  for (int k = 0; k < 2 * kNumTaps; ++k) {
    uint64_t value = static_cast<uint32_t>(corr[k / 2][k % 2]) & 0xFFFFFFu;
    int bit = 24 * k;
    for (int b = 0; b < 24; ++b, ++bit) {
      if ((value >> b) & 1) w[2 + bit / 64] |= 1ull << (bit % 64);
    }
  }

  w[6] = place(static_cast<uint16_t>(phase_disc), 0, 16) | place(static_cast<uint16_t>(freq_disc), 16, 16) |
         place(static_cast<uint16_t>(code_disc), 32, 16);
  w[7] = place(static_cast<uint32_t>(carr_rate), 0, 32) | place(code_rate, 32, 32);
  return w;
}

DumpRecord DumpRecord::unpack(const std::array<uint64_t, 8>& w) {
  DumpRecord r;
  r.count = w[0];
  r.channel = field(w[1], 0, 7);
  r.saturated = field(w[1], 7, 1);
  r.lock = unpack_lock(w[1], 8);
  r.zero_power = field(w[1], 11, 1);
  r.carr_gen = field(w[1], 12, 4);
  r.code_gen = field(w[1], 16, 4);
  r.int_len = field(w[1], 20, 5);
  r.carr_mode = field(w[1], 25, 1);
  r.code_mode = field(w[1], 26, 1);
  r.cn0 = field(w[1], 32, 16);
  for (int k = 0; k < 2 * kNumTaps; ++k) {
    uint64_t value = 0;
    int bit = 24 * k;
    for (int b = 0; b < 24; ++b, ++bit) value |= ((w[2 + bit / 64] >> (bit % 64)) & 1) << b;
    r.corr[k / 2][k % 2] = sign_extend(value, 24);
  }
  r.phase_disc = static_cast<int16_t>(field(w[6], 0, 16));
  r.freq_disc = static_cast<int16_t>(field(w[6], 16, 16));
  r.code_disc = static_cast<int16_t>(field(w[6], 32, 16));
  r.carr_rate = static_cast<int32_t>(field(w[7], 0, 32));
  r.code_rate = static_cast<uint32_t>(field(w[7], 32, 32));
  return r;
}

bool DumpRecord::operator==(const DumpRecord& o) const { return pack() == o.pack(); }

std::string DumpRecord::to_string() const {
  std::ostringstream s;
  s << "dump ch " << int(channel) << " count " << count << " sat " << saturated << " lock " << lock.phase
    << lock.freq << lock.code << " zp " << zero_power << " gen " << int(carr_gen) << "/" << int(code_gen)
    << " int " << int(int_len) << " modes " << carr_mode << code_mode << " cn0 " << cn0 << " corr";
  for (int t = 0; t < kNumTaps; ++t) s << " (" << corr[t][0] << "," << corr[t][1] << ")";
  s << " disc " << phase_disc << "/" << freq_disc << "/" << code_disc << " rates " << carr_rate << "/"
    << code_rate;
  return s.str();
}

// Measurement header

std::array<uint64_t, 8> MeasHeader::pack() const {
  std::array<uint64_t, 8> w{};
  w[0] = count;
  w[1] = place(sequence, 0, 32) | place(dropped, 32, 32);
  for (int c = 0; c < kNumChannels; ++c) {
    if (valid[c]) w[2 + c / 64] |= 1ull << (c % 64);
  }
  return w;
}

MeasHeader MeasHeader::unpack(const std::array<uint64_t, 8>& w) {
  MeasHeader h;
  h.count = w[0];
  h.sequence = field(w[1], 0, 32);
  h.dropped = field(w[1], 32, 32);
  for (int c = 0; c < kNumChannels; ++c) h.valid[c] = (w[2 + c / 64] >> (c % 64)) & 1;
  return h;
}

bool MeasHeader::operator==(const MeasHeader& o) const { return pack() == o.pack(); }

std::string MeasHeader::to_string() const {
  std::ostringstream s;
  char valid_hex[64];
  std::array<uint64_t, 8> w = pack();
  std::snprintf(valid_hex, sizeof(valid_hex), "%08llx%016llx", static_cast<unsigned long long>(w[3]),
                static_cast<unsigned long long>(w[2]));
  s << "meas count " << count << " seq " << sequence << " dropped " << dropped << " valid " << valid_hex;
  return s.str();
}

// Measurement entry

std::array<uint64_t, 4> MeasEntry::pack() const {
  std::array<uint64_t, 4> w{};
  w[0] = place(code_frac, 0, 32) | place(chip, 32, 14) | place(epoch_count, 48, 5);
  w[1] = place(carr_phase, 0, 32) | place(static_cast<uint32_t>(carr_cycles), 32, 32);
  w[2] = place(sec_index, 0, 10) | place(channel, 16, 7) | place(valid, 23, 1) | lock_bits(lock, 24) |
         place(cn0, 32, 16) | place(carr_gen, 48, 4) | place(code_gen, 52, 4);
  w[3] = place(static_cast<uint32_t>(carr_rate), 0, 32) | place(code_rate, 32, 32);
  return w;
}

MeasEntry MeasEntry::unpack(const std::array<uint64_t, 4>& w) {
  MeasEntry e;
  e.code_frac = field(w[0], 0, 32);
  e.chip = field(w[0], 32, 14);
  e.epoch_count = field(w[0], 48, 5);
  e.carr_phase = field(w[1], 0, 32);
  e.carr_cycles = static_cast<int32_t>(field(w[1], 32, 32));
  e.sec_index = field(w[2], 0, 10);
  e.channel = field(w[2], 16, 7);
  e.valid = field(w[2], 23, 1);
  e.lock = unpack_lock(w[2], 24);
  e.cn0 = field(w[2], 32, 16);
  e.carr_gen = field(w[2], 48, 4);
  e.code_gen = field(w[2], 52, 4);
  e.carr_rate = static_cast<int32_t>(field(w[3], 0, 32));
  e.code_rate = static_cast<uint32_t>(field(w[3], 32, 32));
  return e;
}

bool MeasEntry::operator==(const MeasEntry& o) const { return pack() == o.pack(); }

std::string MeasEntry::to_string() const {
  std::ostringstream s;
  s << "entry ch " << int(channel) << " valid " << valid << " chip " << chip << " frac " << code_frac
    << " epoch " << int(epoch_count) << " sec " << sec_index << " phase " << carr_phase << " cycles "
    << carr_cycles << " lock " << lock.phase << lock.freq << lock.code << " cn0 " << cn0 << " gen "
    << int(carr_gen) << "/" << int(code_gen) << " rates " << carr_rate << "/" << code_rate;
  return s.str();
}

// Measurement record

std::vector<uint64_t> MeasRecord::pack() const {
  std::vector<uint64_t> w;
  w.reserve(8 + 4 * kNumChannels);
  for (uint64_t v : header.pack()) w.push_back(v);
  for (const MeasEntry& e : entries) {
    for (uint64_t v : e.pack()) w.push_back(v);
  }
  return w;
}

MeasRecord MeasRecord::unpack(const std::vector<uint64_t>& w) {
  MeasRecord r;
  std::array<uint64_t, 8> h{};
  for (int k = 0; k < 8; ++k) h[k] = w.at(k);
  r.header = MeasHeader::unpack(h);
  for (int c = 0; c < kNumChannels; ++c) {
    std::array<uint64_t, 4> e{};
    for (int k = 0; k < 4; ++k) e[k] = w.at(8 + 4 * c + k);
    r.entries[c] = MeasEntry::unpack(e);
  }
  return r;
}

bool MeasRecord::operator==(const MeasRecord& o) const { return pack() == o.pack(); }

// Descriptor words

std::array<uint32_t, 32> Descriptor::words() const {
  std::array<uint32_t, 32> w{};
  const StartGroup& s = start;
  const UpdateGroup& u = update;
  w[0x04 / 4] = place(s.band, 0, 1) | place(s.code_memory, 1, 1) | place(s.boc, 2, 1) |
                place(s.disc_four_quadrant, 3, 1) | place(s.start_at_count, 4, 1) | place(s.mem_slot, 8, 6) |
                place(s.sec_slot, 16, 5);
  w[0x08 / 4] = place(s.code_len, 0, 14) | place(s.sec_len, 16, 11);
  for (int k = 0; k < 2; ++k) {
    int base = (0x0C + 0x0C * k) / 4;
    w[base] = place(s.lfsr[k].taps, 0, 14) | place(s.lfsr[k].stages, 16, 4);
    w[base + 1] = place(s.lfsr[k].init, 0, 14) | place(s.lfsr[k].reset_chip, 16, 14);
    w[base + 2] = place(s.lfsr[k].state, 0, 14);
  }
  w[0x24 / 4] = place(s.start_chip, 0, 14) | place(s.start_epoch, 16, 5);
  w[0x28 / 4] = place(s.start_sec, 0, 10);
  w[0x2C / 4] = s.start_frac;
  w[0x30 / 4] = s.start_phase;
  w[0x34 / 4] = static_cast<uint32_t>(s.start_count);
  w[0x38 / 4] = static_cast<uint32_t>(s.start_count >> 32);

  w[0x40 / 4] = static_cast<uint32_t>(u.carr_rate);
  w[0x44 / 4] = u.code_rate;
  w[0x48 / 4] = place(u.load_carr, 0, 1) | place(u.load_code, 1, 1) | place(u.int_len, 8, 5) |
                place(u.spacing, 16, 6) | place(u.carr_mode, 24, 1) | place(u.code_mode, 25, 1) | place(u.code_ms, 27, 5);
  const LoopConfig& l = u.loop;
  w[0x4C / 4] = place(l.pll_k1, 0, 16) | place(l.pll_k2, 16, 16);
  w[0x50 / 4] = place(l.pll_k3, 0, 16) | place(l.fll_k1, 16, 16);
  w[0x54 / 4] = place(l.fll_k2, 0, 16) | place(l.dll_k1, 16, 16);
  w[0x58 / 4] = place(l.dll_k2, 0, 16) | place(l.aid_ratio, 16, 16);
  w[0x5C / 4] = place(l.pli_thresh, 0, 16) | place(l.cn0_on, 16, 16);
  w[0x60 / 4] = place(l.cn0_off, 0, 16) | place(l.cn0_window, 16, 8) | place(l.lock_count, 24, 8);
  w[0x64 / 4] = place(l.fli_thresh, 0, 16);
  return w;
}

bool upd_ctrl_allowed(uint32_t value) {
  int int_len = static_cast<int>(field(value, 8, 5));
  int spacing = static_cast<int>(field(value, 16, 6));
  int code_ms = static_cast<int>(field(value, 27, 5));
  if (int_len == 0 || int_len > 20 || spacing == 0 || spacing > kMaxSpacing) return false;
  return integration_ms(int_len, code_ms) <= 20;
}

Descriptor Descriptor::from_words(const std::array<uint32_t, 32>& w) {
  Descriptor d;
  StartGroup& s = d.start;
  UpdateGroup& u = d.update;
  uint32_t sig = w[0x04 / 4];
  s.band = field(sig, 0, 1);
  s.code_memory = field(sig, 1, 1);
  s.boc = field(sig, 2, 1);
  s.disc_four_quadrant = field(sig, 3, 1);
  s.start_at_count = field(sig, 4, 1);
  s.mem_slot = field(sig, 8, 6);
  s.sec_slot = field(sig, 16, 5);
  s.code_len = field(w[0x08 / 4], 0, 14);
  s.sec_len = field(w[0x08 / 4], 16, 11);
  for (int k = 0; k < 2; ++k) {
    int base = (0x0C + 0x0C * k) / 4;
    s.lfsr[k].taps = field(w[base], 0, 14);
    s.lfsr[k].stages = field(w[base], 16, 4);
    s.lfsr[k].init = field(w[base + 1], 0, 14);
    s.lfsr[k].reset_chip = field(w[base + 1], 16, 14);
    s.lfsr[k].state = field(w[base + 2], 0, 14);
  }
  s.start_chip = field(w[0x24 / 4], 0, 14);
  s.start_epoch = field(w[0x24 / 4], 16, 5);
  s.start_sec = field(w[0x28 / 4], 0, 10);
  s.start_frac = w[0x2C / 4];
  s.start_phase = w[0x30 / 4];
  s.start_count = static_cast<uint64_t>(w[0x34 / 4]) | (static_cast<uint64_t>(w[0x38 / 4]) << 32);

  u.carr_rate = static_cast<int32_t>(w[0x40 / 4]);
  u.code_rate = w[0x44 / 4];
  uint32_t ctrl = w[0x48 / 4];
  u.load_carr = field(ctrl, 0, 1);
  u.load_code = field(ctrl, 1, 1);
  u.int_len = field(ctrl, 8, 5);
  u.spacing = field(ctrl, 16, 6);
  u.carr_mode = field(ctrl, 24, 1);
  u.code_mode = field(ctrl, 25, 1);
  u.code_ms = field(ctrl, 27, 5);
  LoopConfig& l = u.loop;
  l.pll_k1 = field(w[0x4C / 4], 0, 16);
  l.pll_k2 = field(w[0x4C / 4], 16, 16);
  l.pll_k3 = field(w[0x50 / 4], 0, 16);
  l.fll_k1 = field(w[0x50 / 4], 16, 16);
  l.fll_k2 = field(w[0x54 / 4], 0, 16);
  l.dll_k1 = field(w[0x54 / 4], 16, 16);
  l.dll_k2 = field(w[0x58 / 4], 0, 16);
  l.aid_ratio = field(w[0x58 / 4], 16, 16);
  l.pli_thresh = field(w[0x5C / 4], 0, 16);
  l.cn0_on = field(w[0x5C / 4], 16, 16);
  l.cn0_off = field(w[0x60 / 4], 0, 16);
  l.cn0_window = field(w[0x60 / 4], 16, 8);
  l.lock_count = field(w[0x60 / 4], 24, 8);
  l.fli_thresh = field(w[0x64 / 4], 0, 16);
  return d;
}

// Ring

void Ring::configure(uint32_t size, bool enable) {
  size_ = size < 2 ? 2 : size;
  enable_ = enable;
}

bool Ring::offer() {
  if (!enable_ || full()) {
    if (drops_ != 0xFFFFFFFFu) ++drops_;
    return false;
  }
  wr_ = (wr_ + 1) % size_;
  return true;
}

void Ring::write_read_index(uint32_t index, uint64_t done_cycle) { read_writes_.emplace(done_cycle, index); }

bool Ring::offer_at(uint64_t decision_cycle) {
  // Take the writes completed by the decision cycle, that cycle included
  while (!read_writes_.empty() && read_writes_.begin()->first <= decision_cycle) {
    rd_ = read_writes_.begin()->second;
    read_writes_.erase(read_writes_.begin());
  }
  return offer();
}

void Ring::soft_reset() {
  wr_ = 0;
  rd_ = 0;
  read_writes_.clear();
}

}  // namespace olt_model
