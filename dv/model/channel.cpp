// Tracking channel

#include <stdexcept>

#include "olt_model.h"

namespace olt_model {

namespace {

constexpr int kCosTable[8] = {2, 1, -1, -2, -2, -1, 1, 2};
constexpr int kSinTable[8] = {1, 2, 2, 1, -1, -2, -2, -1};

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
  return q;
}

int64_t floor_mod(int64_t a, int64_t b) { return a - b * floor_div(a, b); }

// Secondary index steps: wrap to zero on reaching SEC_LEN, and at 1,024
int next_secondary(int index, int length) {
  int next = index + 1;
  return (next == length || next >= 1024) ? 0 : next;
}

int previous_secondary(int index, int length) {
  if (index > 0) return index - 1;
  return length > 0 ? length - 1 : 1023;
}

int secondary_before(int index, int length, int periods) {
  for (int k = 0; k < periods; ++k) index = previous_secondary(index, length);
  return index;
}

const Options& default_options() {
  static const Options options;
  return options;
}

}  // namespace

// Carrier table, mixer and accumulator

int carrier_cos(uint32_t theta) { return kCosTable[theta >> 29]; }
int carrier_sin(uint32_t theta) { return kSinTable[theta >> 29]; }

void mix(const Sample& s, uint32_t theta, int* y_i, int* y_q) {
  int c = carrier_cos(theta);
  int n = carrier_sin(theta);
  *y_i = s.i * c + s.q * n;
  *y_q = s.q * c - s.i * n;
}

int32_t saturating_add(int32_t acc, int32_t value, bool* saturated) {
  int64_t sum = static_cast<int64_t>(acc) + value;
  if (sum > kAccMax) {
    *saturated = true;
    return kAccMax;
  }
  if (sum < kAccMin) {
    *saturated = true;
    return kAccMin;
  }
  return static_cast<int32_t>(sum);
}

// Channel

bool short_integration(int int_len, int code_len) {
  return (int_len == 0 ? 1 : int_len) * code_len < kMinIntegrationChips;
}

Channel::Channel(int index, const CodeMemory* memory, const Options* options)
    : index_(index), memory_(memory), options_(options ? options : &default_options()) {}

void Channel::start(const Descriptor& desc, uint64_t start_sample) {
  desc_ = desc;
  active_ = desc.update;
  armed_ = false;
  start_sample_ = start_sample;
  first_pending_ = true;
  state_ = ChannelState::kWaiting;
  carr_gen_ = (carr_gen_ + 1) & 0xF;
  code_gen_ = (code_gen_ + 1) & 0xF;
  carr_rate_ = desc.update.carr_rate;
  code_rate_ = desc.update.code_rate;
  lock_ = Lock();
  cn0_ = 0;
  theta_ = desc.start.start_phase;
  carr_cycles_ = 0;
  chip_ = desc.start.start_chip;
  frac_ = desc.start.start_frac;
  epoch_count_ = desc.start.start_epoch;
  sec_index_ = desc.start.start_sec;
  for (auto& tap : acc_) tap = {0, 0};
  saturated_ = false;
  history_.clear();
}

void Channel::stop() {
  state_ = ChannelState::kIdle;
  armed_ = false;
  history_.clear();
}

void Channel::arm(const UpdateGroup& update, uint64_t first_boundary_frame) {
  armed_group_ = update;
  arm_frame_ = first_boundary_frame;
  armed_ = true;
}

void Channel::post_update(const Update& update, uint64_t merge_frame) { pending_.emplace(merge_frame, update); }

// Generate the chip at the generator position, then step the position
int Channel::generate_chip() {
  const StartGroup& s = desc_.start;
  int primary;
  if (s.code_memory) {
    if (!memory_) throw std::logic_error("memory code without code memory");
    primary = memory_->primary_chip(s.mem_slot, gen_chip_);
  } else {
    primary = lfsr_output(gen_state_[0], s.lfsr[0].stages) ^ lfsr_output(gen_state_[1], s.lfsr[1].stages);
  }
  int secondary = 0;
  if (s.sec_len > 0) secondary = memory_ ? memory_->secondary_bit(s.sec_slot, gen_sec_) : 0;

  // Step position and LFSR states
  ++gen_chip_;
  if (gen_chip_ >= s.code_len) {
    gen_chip_ = 0;
    // Count the rewound periods back up to START_SEC, which may sit at or above SEC_LEN
    if (gen_periods_before_ > 0) {
      --gen_periods_before_;
      gen_sec_ = secondary_before(s.start_sec & 0x3FF, s.sec_len, gen_periods_before_);
    } else {
      gen_sec_ = next_secondary(gen_sec_, s.sec_len);
    }
  }
  for (int k = 0; k < 2; ++k) {
    const LfsrConfig& l = s.lfsr[k];
    if (l.stages < 1 || l.stages > kMaxLfsrStages) continue;
    bool reload = gen_chip_ == 0 || (l.reset_chip != 0 && gen_chip_ == l.reset_chip);
    gen_state_[k] = reload ? l.init : lfsr_step(gen_state_[k], l.taps, l.stages);
  }
  return primary ^ secondary;
}

int Channel::history_chip(int offset) const {
  if (offset < -kCodeLead || offset > kCodeLead) throw std::out_of_range("tap outside the chip history");
  return history_.at(offset + kCodeLead);
}

int Channel::tap_chip_offset(int tap) const {
  int64_t s = static_cast<int64_t>(frac_) +
              static_cast<int64_t>(2 - tap) * active_.spacing * static_cast<int64_t>(code_rate_);
  return static_cast<int>(floor_div(s, int64_t(1) << 32));
}

int Channel::replica_bit(int tap) const {
  int64_t s = static_cast<int64_t>(frac_) +
              static_cast<int64_t>(2 - tap) * active_.spacing * static_cast<int64_t>(code_rate_);
  int offset = static_cast<int>(floor_div(s, int64_t(1) << 32));
  int boc = static_cast<int>((s >> 31) & 1);
  int bit = history_chip(offset);
  if (desc_.start.boc) bit ^= boc;
  return bit;
}

// Advance code NCO and history by one sample
void Channel::advance_code() {
  uint64_t sum = static_cast<uint64_t>(frac_) + code_rate_;
  frac_ = static_cast<uint32_t>(sum);
  if (sum >> 32) {
    ++chip_;
    history_.pop_front();
    history_.push_back(static_cast<uint8_t>(generate_chip()));
  }
}

Channel::Result Channel::step(uint64_t count, const Sample& sample, bool epoch) {
  Result r;
  if (state_ == ChannelState::kIdle) {
    pending_.erase(pending_.begin(), pending_.upper_bound(count));
    return r;
  }

  if (state_ == ChannelState::kWaiting && count > start_sample_) {
    throw std::logic_error("channel stepped past its start sample while waiting");
  }

  // Enter the start sample and fill the chip history
  if (state_ == ChannelState::kWaiting && count == start_sample_) {
    const StartGroup& s = desc_.start;
    if (s.code_len == 0) throw std::invalid_argument("code length of zero");
    int64_t first = static_cast<int64_t>(s.start_chip) - kCodeLead;
    gen_chip_ = static_cast<int>(floor_mod(first, s.code_len));
    gen_periods_before_ = static_cast<int>(-floor_div(first, s.code_len));
    gen_sec_ = secondary_before(s.start_sec & 0x3FF, s.sec_len, gen_periods_before_);
    gen_state_ = {s.lfsr[0].state, s.lfsr[1].state};
    history_.clear();
    for (int k = 0; k < kHistoryLength; ++k) history_.push_back(static_cast<uint8_t>(generate_chip()));
    state_ = ChannelState::kActive;
  }

  // Merge updates due in this slot
  uint32_t code_rate_taps = code_rate_;
  Lock lock_before = lock_;
  uint16_t cn0_before = cn0_;
  int32_t carr_rate_before = carr_rate_;
  uint32_t code_rate_before = code_rate_;
  auto due_end = pending_.upper_bound(count);

  // Drop updates that meet a waiting channel whole, lock and C/N0 included
  if (state_ != ChannelState::kActive) {
    pending_.erase(pending_.begin(), due_end);
    return r;
  }
  for (auto it = pending_.begin(); it != due_end; ++it) {
    const Update& u = it->second;
    lock_ = u.lock;
    cn0_ = u.cn0;
    if (u.carr_apply && u.carr_gen == carr_gen_) carr_rate_ = u.carr_rate;
    if (u.code_apply && u.code_gen == code_gen_) code_rate_ = u.code_rate;
    r.merged = true;
  }
  pending_.erase(pending_.begin(), due_end);
  if (options_->merge_rate_for_taps) code_rate_taps = code_rate_;

  r.correlated = true;

  // Latch the measurement entry
  if (epoch) {
    r.measured = true;
    MeasEntry& e = r.entry;
    e.code_frac = frac_;
    e.chip = static_cast<uint16_t>(chip_);
    e.epoch_count = static_cast<uint8_t>(epoch_count_);
    e.carr_phase = theta_;
    e.carr_cycles = carr_cycles_;
    e.sec_index = static_cast<uint16_t>(sec_index_);
    e.channel = static_cast<uint8_t>(index_);
    e.valid = true;
    bool after = options_->meas_after_merge;
    e.lock = after ? lock_ : lock_before;
    e.cn0 = after ? cn0_ : cn0_before;
    e.carr_gen = carr_gen_;
    e.code_gen = code_gen_;
    e.carr_rate = after ? carr_rate_ : carr_rate_before;
    e.code_rate = after ? code_rate_ : code_rate_before;
  }

  // Correlate five taps
  int y_i = 0;
  int y_q = 0;
  mix(sample, theta_, &y_i, &y_q);
  for (int t = 0; t < kNumTaps; ++t) {
    int64_t s = static_cast<int64_t>(frac_) +
                static_cast<int64_t>(2 - t) * active_.spacing * static_cast<int64_t>(code_rate_taps);
    int offset = static_cast<int>(floor_div(s, int64_t(1) << 32));
    int bit = history_chip(offset);
    if (desc_.start.boc) bit ^= static_cast<int>((s >> 31) & 1);
    int sign = bit ? -1 : 1;
    acc_[t][0] = saturating_add(acc_[t][0], sign * y_i, &saturated_);
    acc_[t][1] = saturating_add(acc_[t][1], sign * y_q, &saturated_);
  }

  // Advance the carrier NCO
  int64_t phase_sum = static_cast<int64_t>(theta_) + carr_rate_;
  if (phase_sum >= (int64_t(1) << 32)) carr_cycles_ = static_cast<int32_t>(static_cast<uint32_t>(carr_cycles_) + 1u);
  if (phase_sum < 0) carr_cycles_ = static_cast<int32_t>(static_cast<uint32_t>(carr_cycles_) - 1u);
  theta_ = static_cast<uint32_t>(phase_sum);

  // Advance the code NCO
  const StartGroup& s = desc_.start;
  int old_chip = chip_;
  advance_code();
  bool code_epoch = false;
  if (chip_ != old_chip && chip_ >= s.code_len) {
    chip_ = 0;
    code_epoch = true;
    if (s.sec_len > 0 || options_->sec_index_free_running) sec_index_ = next_secondary(sec_index_, s.sec_len);
  }

  // Count epochs and dump at the integration boundary
  if (code_epoch) {
    int next = epoch_count_ + 1;
    bool last = options_->dump_on_epoch_at_least ? next >= active_.int_len : next == active_.int_len;
    if (last) {
      r.dumped = true;
      Dump& d = r.dump;
      d.channel = static_cast<uint8_t>(index_);
      d.count = count;
      d.corr = acc_;
      d.saturated = saturated_;
      d.carr_gen = carr_gen_;
      d.code_gen = code_gen_;
      d.carr_rate = carr_rate_;
      d.code_rate = code_rate_;
      d.int_len = active_.int_len;
      d.code_ms = active_.code_ms;
      d.disc_four_quadrant = s.disc_four_quadrant;
      d.carr_mode = active_.carr_mode;
      d.code_mode = active_.code_mode;
      d.first = first_pending_;
      d.loop = active_.loop;
      first_pending_ = false;
      for (auto& tap : acc_) tap = {0, 0};
      saturated_ = false;
      epoch_count_ = 0;

      // Commit the armed update group at this boundary
      if (armed_ && count >= arm_frame_) {
        r.commit = true;
        const UpdateGroup& a = armed_group_;
        active_.int_len = a.int_len;
        active_.spacing = a.spacing;
        active_.carr_mode = a.carr_mode;
        active_.code_mode = a.code_mode;
        active_.code_ms = a.code_ms;
        active_.loop = a.loop;
        if (a.load_carr) {
          carr_rate_ = a.carr_rate;
          active_.carr_rate = a.carr_rate;
          carr_gen_ = (carr_gen_ + 1) & 0xF;
        }
        if (a.load_code) {
          code_rate_ = a.code_rate;
          active_.code_rate = a.code_rate;
          code_gen_ = (code_gen_ + 1) & 0xF;
        }
        armed_ = false;
        last_commit_ = count;
      }
    } else {
      epoch_count_ = next & 0x1F;
    }
  }
  return r;
}

}  // namespace olt_model
