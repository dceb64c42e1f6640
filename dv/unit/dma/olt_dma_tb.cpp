// DMA unit testbench

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Volt_dma_tb.h"
#include "verilated.h"

namespace {

// Ring register map
constexpr uint32_t kDmaBase = 0x200;
constexpr uint32_t kRingStride = 0x40;
constexpr uint32_t kBaseLo = 0x00;
constexpr uint32_t kBaseHi = 0x04;
constexpr uint32_t kSize = 0x08;
constexpr uint32_t kWrIdx = 0x0C;
constexpr uint32_t kRdIdx = 0x10;
constexpr uint32_t kCtrl = 0x14;
constexpr uint32_t kIrqTimeout = 0x18;
constexpr uint32_t kStatus = 0x1C;
constexpr uint32_t kDropCount = 0x20;

constexpr int kDump = 0;
constexpr int kMeas = 1;
constexpr uint64_t kRecordBytes[2] = {64, 3136};
constexpr int kChannels = 96;
constexpr int kMeasWords = 392;
constexpr int kMaxOutstanding = 8;
constexpr uint64_t kMeasBudget = 4800;

uint32_t reg(int ring, uint32_t offset) { return kDmaBase + kRingStride * ring + offset; }

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

template <std::size_t N>
void set_bits(VlWide<N>& wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

// Dump record fields, as the loop engine produces them
struct DumpRec {
  uint64_t count;
  unsigned channel;
  unsigned saturated;
  unsigned lock;  // bit 0 phase, 1 frequency, 2 code
  unsigned zero_power;
  unsigned carr_gen;
  unsigned code_gen;
  unsigned int_len;
  unsigned carr_mode;
  unsigned code_mode;
  unsigned cn0;
  uint32_t corr_i[5];
  uint32_t corr_q[5];
  unsigned phase_disc;
  unsigned freq_disc;
  unsigned code_disc;
  uint32_t carr_rate;
  uint32_t code_rate;
};

DumpRec make_dump(uint64_t seq) {
  uint64_t h = mix(seq * 7 + 1);
  DumpRec r{};
  r.count = (mix(seq) & 0xFFFFFF0000000000ull) | seq;
  r.channel = h % 96;
  r.saturated = (h >> 8) & 1;
  r.lock = (h >> 9) & 7;
  r.zero_power = (h >> 12) & 1;
  r.carr_gen = (h >> 13) & 15;
  r.code_gen = (h >> 17) & 15;
  r.int_len = 1 + (h >> 21) % 20;
  r.carr_mode = (h >> 26) & 1;
  r.code_mode = (h >> 27) & 1;
  r.cn0 = (h >> 28) & 0xFFFF;
  for (int t = 0; t < 5; t++) {
    uint64_t c = mix(seq * 11 + t);
    r.corr_i[t] = c & 0xFFFFFF;
    r.corr_q[t] = (c >> 24) & 0xFFFFFF;
  }
  uint64_t d = mix(seq * 13 + 5);
  r.phase_disc = d & 0xFFFF;
  r.freq_disc = (d >> 16) & 0xFFFF;
  r.code_disc = (d >> 32) & 0xFFFF;
  uint64_t n = mix(seq * 17 + 3);
  r.carr_rate = n & 0xFFFFFFFF;
  r.code_rate = n >> 32;
  return r;
}

// Dump record in memory, per the interface specification
std::vector<uint64_t> format_dump(const DumpRec& r) {
  std::vector<uint64_t> w(8, 0);
  w[0] = r.count;
  w[1] = uint64_t(r.channel) | uint64_t(r.saturated) << 7 | uint64_t(r.lock & 1) << 8 |
         uint64_t((r.lock >> 1) & 1) << 9 | uint64_t((r.lock >> 2) & 1) << 10 |
         uint64_t(r.zero_power) << 11 | uint64_t(r.carr_gen) << 12 | uint64_t(r.code_gen) << 16 |
         uint64_t(r.int_len) << 20 | uint64_t(r.carr_mode) << 25 | uint64_t(r.code_mode) << 26 |
         uint64_t(r.cn0) << 32;
  // Ten 24-bit correlations from bit 0 of word 2
  uint32_t corr[10];
  for (int t = 0; t < 5; t++) {
    corr[2 * t] = r.corr_i[t];
    corr[2 * t + 1] = r.corr_q[t];
  }
  for (int k = 0; k < 10; k++) {
    for (int b = 0; b < 24; b++) {
      int bit = 128 + 24 * k + b;
      if ((corr[k] >> b) & 1) w[bit / 64] |= 1ull << (bit % 64);
    }
  }
  w[6] = uint64_t(r.phase_disc) | uint64_t(r.freq_disc) << 16 | uint64_t(r.code_disc) << 32;
  w[7] = uint64_t(r.carr_rate) | uint64_t(r.code_rate) << 32;
  return w;
}

// Measurement latch contents
struct Entry {
  uint32_t code_frac;
  unsigned chip;
  unsigned epoch;
  uint32_t carr_phase;
  uint32_t carr_cycles;
  unsigned sec;
  unsigned channel;
  unsigned valid;
  unsigned lock;
  unsigned cn0;
  unsigned carr_gen;
  unsigned code_gen;
  uint32_t carr_rate;
  uint32_t code_rate;
};

struct Header {
  uint64_t count;
  uint32_t seq;
  uint32_t dropped;
  uint64_t valid_lo;
  uint32_t valid_hi;
};

Header make_header(uint32_t seq) {
  Header h{};
  uint64_t x = mix(0xABCD0000ull + seq);
  h.count = x;
  h.seq = seq;
  h.dropped = mix(x) & 0xFFFF;
  h.valid_lo = mix(x + 1);
  h.valid_hi = mix(x + 2) & 0xFFFFFFFF;
  return h;
}

Entry make_entry(uint32_t seq, int channel) {
  uint64_t a = mix((uint64_t(seq) << 8) + channel);
  uint64_t b = mix(a);
  uint64_t c = mix(b);
  Entry e{};
  e.code_frac = a & 0xFFFFFFFF;
  e.chip = (a >> 32) & 0x3FFF;
  e.epoch = (a >> 46) & 0x1F;
  e.carr_phase = b & 0xFFFFFFFF;
  e.carr_cycles = b >> 32;
  e.sec = c & 0x3FF;
  e.channel = channel;
  e.valid = (c >> 10) & 1;
  e.lock = (c >> 11) & 7;
  e.cn0 = (c >> 14) & 0xFFFF;
  e.carr_gen = (c >> 30) & 15;
  e.code_gen = (c >> 34) & 15;
  uint64_t d = mix(c);
  e.carr_rate = d & 0xFFFFFFFF;
  e.code_rate = d >> 32;
  return e;
}

// Measurement record in memory, per the interface specification
std::vector<uint64_t> format_meas(uint32_t seq) {
  std::vector<uint64_t> w(kMeasWords, 0);
  Header h = make_header(seq);
  w[0] = h.count;
  w[1] = uint64_t(h.seq) | uint64_t(h.dropped) << 32;
  w[2] = h.valid_lo;
  w[3] = h.valid_hi;
  for (int c = 0; c < kChannels; c++) {
    Entry e = make_entry(seq, c);
    int base = 8 + 4 * c;
    w[base + 0] = uint64_t(e.code_frac) | uint64_t(e.chip) << 32 | uint64_t(e.epoch) << 48;
    w[base + 1] = uint64_t(e.carr_phase) | uint64_t(e.carr_cycles) << 32;
    w[base + 2] = uint64_t(e.sec) | uint64_t(e.channel) << 16 | uint64_t(e.valid) << 23 |
                  uint64_t(e.lock & 1) << 24 | uint64_t((e.lock >> 1) & 1) << 25 |
                  uint64_t((e.lock >> 2) & 1) << 26 | uint64_t(e.cn0) << 32 |
                  uint64_t(e.carr_gen) << 48 | uint64_t(e.code_gen) << 52;
    w[base + 3] = uint64_t(e.carr_rate) | uint64_t(e.code_rate) << 32;
  }
  return w;
}

struct Burst {
  uint64_t addr;
  unsigned len;
  std::vector<uint64_t> data;
  uint64_t due;
  int resp;
};

struct RingCfg {
  uint64_t base = 0;
  uint32_t size = 0;
  bool enable = false;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : ctx_(context), rng_(seed) {
    top_ = new Volt_dma_tb{ctx_};
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  Volt_dma_tb* top_;
  VerilatedContext* ctx_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t limit_ = 2000000;
  int errors_ = 0;

  // Memory model knobs
  int latency_ = 20;
  double aw_ready_p_ = 1.0;
  double w_ready_p_ = 1.0;
  bool ready_after_valid_ = false;
  bool aw_offer_ = false;
  bool w_offer_ = false;
  uint64_t error_addr_ = ~0ull;
  int error_resp_ = 0;

  // Memory model state
  std::deque<Burst> aw_q_;
  std::deque<Burst> b_q_;
  std::map<uint64_t, uint64_t> mem_;
  int outstanding_ = 0;
  uint64_t aw_count_ = 0;
  bool meas_open_ = false;
  int dump_inside_meas_ = 0;
  bool aw_held_ = false;
  uint64_t aw_held_addr_ = 0;
  unsigned aw_held_len_ = 0;
  bool w_held_ = false;
  uint64_t w_held_data_ = 0;
  bool w_held_last_ = false;
  uint64_t aw_stalls_ = 0;
  uint64_t w_stalls_ = 0;
  std::map<uint64_t, uint64_t> b_cycle_;  // burst end address to response cycle
  RingCfg ring_[2];

  // Loop engine model
  double rec_p_ = 0.0;
  int rec_gap_ = 4;
  int since_rec_ = 1000;
  uint64_t rec_seq_ = 0;
  std::map<uint64_t, DumpRec> taken_;  // by count
  uint64_t taken_count_ = 0;
  uint64_t loop_drops_ = 0;

  // Measurement latch model
  bool latch_valid_ = false;
  uint32_t latch_seq_ = 0;
  int latch_reads_ = 0;
  int latch_next_ = 0;
  uint64_t latch_rise_ = 0;
  uint64_t latch_release_ = 0;
  int releases_ = 0;
  int full_releases_ = 0;
  bool entry_pending_ = false;
  int entry_idx_ = 0;

  // Firmware view
  uint32_t fw_rd_[2] = {0, 0};
  uint64_t published_[2] = {0, 0};
  uint64_t last_seen_[2] = {0, 0};
  bool seen_any_[2] = {false, false};
  uint64_t floor_seq_[2] = {0, 0};

  // Event counts
  int irq_[2] = {0, 0};
  int err_pulse_[2] = {0, 0};
  uint64_t irq_cycle_[2] = {0, 0};

  // Register access
  bool csr_done_ = false;
  uint32_t csr_rdata_ = 0;
  bool csr_err_ = false;

  void fail(const char* what) {
    errors_++;
    if (errors_ < 20) {
      std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle_, what);
    }
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  void drive_record(bool valid) {
    top_->rec_valid_i = valid;
    if (!valid) return;
    DumpRec r = make_dump(rec_seq_);
    top_->rec_count_i = r.count;
    top_->rec_channel_i = r.channel;
    top_->rec_saturated_i = r.saturated;
    top_->rec_lock_i = r.lock;
    top_->rec_zero_power_i = r.zero_power;
    top_->rec_carr_gen_i = r.carr_gen;
    top_->rec_code_gen_i = r.code_gen;
    top_->rec_int_len_i = r.int_len;
    top_->rec_carr_mode_i = r.carr_mode;
    top_->rec_code_mode_i = r.code_mode;
    top_->rec_cn0_i = r.cn0;
    for (int t = 0; t < 5; t++) {
      set_bits(top_->rec_corr_i_i, 24 * t, 24, r.corr_i[t]);
      set_bits(top_->rec_corr_q_i, 24 * t, 24, r.corr_q[t]);
    }
    top_->rec_phase_disc_i = r.phase_disc;
    top_->rec_freq_disc_i = r.freq_disc;
    top_->rec_code_disc_i = r.code_disc;
    top_->rec_carr_rate_i = r.carr_rate;
    top_->rec_code_rate_i = r.code_rate;
  }

  void drive_entry(int idx) {
    Entry e = make_entry(latch_seq_, idx);
    top_->ent_code_frac_i = e.code_frac;
    top_->ent_chip_i = e.chip;
    top_->ent_epoch_i = e.epoch;
    top_->ent_carr_phase_i = e.carr_phase;
    top_->ent_carr_cycles_i = e.carr_cycles;
    top_->ent_sec_i = e.sec;
    top_->ent_channel_i = e.channel;
    top_->ent_valid_i = e.valid;
    top_->ent_lock_i = e.lock;
    top_->ent_cn0_i = e.cn0;
    top_->ent_carr_gen_i = e.carr_gen;
    top_->ent_code_gen_i = e.code_gen;
    top_->ent_carr_rate_i = e.carr_rate;
    top_->ent_code_rate_i = e.code_rate;
  }

  // Latch a new epoch
  void epoch(uint32_t seq) {
    if (latch_valid_) {
      std::printf("latch seq %u read %d entries\n", latch_seq_, latch_reads_);
      fail("epoch while the latch is held");
    }
    Header h = make_header(seq);
    latch_valid_ = true;
    latch_seq_ = seq;
    latch_reads_ = 0;
    latch_next_ = 0;
    latch_rise_ = cycle_;
    top_->meas_valid_i = 1;
    top_->hdr_count_i = h.count;
    top_->hdr_seq_i = h.seq;
    top_->hdr_dropped_i = h.dropped;
    set_bits(top_->hdr_valid_i, 0, 64, h.valid_lo);
    set_bits(top_->hdr_valid_i, 64, 32, h.valid_hi);
  }

  bool in_ring(uint64_t addr, uint64_t bytes) {
    for (int r = 0; r < 2; r++) {
      uint64_t end = ring_[r].base + ring_[r].size * kRecordBytes[r];
      if (addr >= ring_[r].base && addr + bytes <= end) return true;
    }
    return false;
  }

  void reset_models() {
    aw_q_.clear();
    b_q_.clear();
    outstanding_ = 0;
    aw_held_ = false;
    w_held_ = false;
    latch_valid_ = false;
    entry_pending_ = false;
    top_->meas_valid_i = 0;
    top_->m_axi_bvalid_i = 0;
    top_->rec_valid_i = 0;
    top_->csr_valid_i = 0;
    top_->srst_req_i = 0;
  }

  void hw_reset(int cycles) {
    top_->rst_ni = 0;
    reset_models();
    for (int i = 0; i < cycles; i++) {
      step();
      if (top_->m_axi_awvalid_o || top_->m_axi_wvalid_o || top_->m_axi_bready_o ||
          top_->csr_ready_o || top_->rec_ready_o || top_->meas_rd_en_o) {
        fail("output active during reset");
      }
    }
    top_->rst_ni = 1;
    for (int r = 0; r < 2; r++) {
      fw_rd_[r] = 0;
      ring_[r] = RingCfg{};
    }
  }

  void step() {
    if (cycle_ >= limit_) {
      fail("cycle watchdog expired");
      std::printf("FAIL watchdog\n");
      std::exit(1);
    }
    top_->clk_i = 0;
    top_->eval();

    // Raise each ready only beside its valid
    if (ready_after_valid_) {
      top_->m_axi_awready_i = aw_offer_ && top_->m_axi_awvalid_o;
      top_->m_axi_wready_i = w_offer_ && top_->m_axi_wvalid_o;
      top_->eval();
    }

    // Sample the handshakes of this cycle
    bool aw_hs = top_->m_axi_awvalid_o && top_->m_axi_awready_i;
    bool w_hs = top_->m_axi_wvalid_o && top_->m_axi_wready_i;
    bool b_hs = top_->m_axi_bvalid_i && top_->m_axi_bready_o;
    bool rec_offer = top_->rec_valid_i;
    bool rec_take = rec_offer && top_->rec_ready_o;
    bool rd_en = top_->meas_rd_en_o;
    int rd_idx = top_->meas_rd_idx_o;
    bool release = top_->meas_release_o;
    bool csr_ready = top_->csr_valid_i && top_->csr_ready_o;
    uint64_t aw_addr = top_->m_axi_awaddr_o;
    unsigned aw_len = top_->m_axi_awlen_o;
    uint64_t w_data = top_->m_axi_wdata_o;
    bool w_last = top_->m_axi_wlast_o;
    unsigned w_strb = top_->m_axi_wstrb_o;

    if (top_->rst_ni) check_axi(aw_hs, w_hs);

    if (csr_ready) {
      csr_done_ = true;
      csr_rdata_ = top_->csr_rdata_o;
      csr_err_ = top_->csr_err_o;
    }
    bool running = top_->rst_ni && cycle_ > 0;
    if (running && top_->dump_irq_o) {
      irq_[kDump]++;
      irq_cycle_[kDump] = cycle_;
    }
    if (running && top_->meas_irq_o) {
      irq_[kMeas]++;
      irq_cycle_[kMeas] = cycle_;
    }
    if (running && top_->dump_error_o) err_pulse_[kDump]++;
    if (running && top_->meas_error_o) {
      err_pulse_[kMeas]++;
      meas_open_ = false;
    }

    top_->clk_i = 1;
    top_->eval();
    cycle_++;
    if (!top_->rst_ni) return;

    // Memory model
    if (aw_hs) {
      Burst b{aw_addr, aw_len, {}, 0, 0};
      if (!in_ring(b.addr, (b.len + 1) * 8ull)) fail("burst outside the enabled rings");
      aw_q_.push_back(b);
      aw_count_++;
      // No dump burst may pass a measurement record that has started
      const RingCfg& m = ring_[kMeas];
      bool is_meas = b.addr >= m.base && b.addr < m.base + m.size * kRecordBytes[kMeas];
      if (is_meas) {
        uint64_t offset = (b.addr - m.base) % kRecordBytes[kMeas];
        if (offset == 0) meas_open_ = true;
        if (offset + (b.len + 1) * 8 == kRecordBytes[kMeas]) meas_open_ = false;
      } else if (meas_open_) {
        dump_inside_meas_++;
        fail("dump burst between the bursts of a measurement record");
      }
      outstanding_++;
      if (outstanding_ > kMaxOutstanding) fail("more than 8 bursts outstanding");
    }
    if (w_hs) {
      Burst* cur = nullptr;
      size_t pos = 0;
      for (; pos < aw_q_.size(); pos++) {
        if (aw_q_[pos].data.size() <= aw_q_[pos].len) {
          cur = &aw_q_[pos];
          break;
        }
      }
      if (cur == nullptr) {
        fail("write data without an accepted address");
      } else {
        cur->data.push_back(w_data);
        bool last = cur->data.size() == cur->len + 1;
        if (w_last != last) fail("wlast on the wrong beat");
        if (w_strb != 0xFF) fail("partial write strobe");
        if (last) {
          cur->due = cycle_ + latency_;
          cur->resp = 0;
          if (error_addr_ >= cur->addr && error_addr_ < cur->addr + (cur->len + 1) * 8) {
            cur->resp = error_resp_;
            error_addr_ = ~0ull;
          }
          b_q_.push_back(*cur);
          aw_q_.erase(aw_q_.begin() + pos);
        }
      }
    }
    if (b_hs) {
      Burst& b = b_q_.front();
      if (b.resp == 0) {
        for (unsigned k = 0; k < b.data.size(); k++) mem_[b.addr + 8 * k] = b.data[k];
      }
      b_cycle_[b.addr + 8 * (b.len + 1)] = cycle_;
      b_q_.pop_front();
      outstanding_--;
    }
    aw_offer_ = chance(aw_ready_p_);
    w_offer_ = chance(w_ready_p_);
    top_->m_axi_awready_i = aw_offer_ && !ready_after_valid_;
    top_->m_axi_wready_i = w_offer_ && !ready_after_valid_;
    if (!top_->m_axi_bvalid_i || b_hs) {
      bool ready = !b_q_.empty() && b_q_.front().due <= cycle_;
      top_->m_axi_bvalid_i = ready;
      top_->m_axi_bresp_i = ready ? b_q_.front().resp : 0;
      top_->m_axi_bid_i = 0;
    }

    // Loop engine model
    if (rec_offer) {
      if (rec_take) {
        DumpRec r = make_dump(rec_seq_);
        taken_[r.count] = r;
        taken_count_++;
      } else {
        loop_drops_++;
      }
      rec_seq_++;
    }
    since_rec_ = rec_offer ? 1 : since_rec_ + 1;
    drive_record(since_rec_ >= rec_gap_ && chance(rec_p_));

    // Measurement latch model
    if (entry_pending_) {
      entry_pending_ = false;
    }
    if (rd_en) {
      if (!latch_valid_) fail("latch read while not held");
      if (rd_idx != latch_next_) fail("latch entries read out of order");
      latch_next_ = rd_idx + 1;
      latch_reads_++;
      drive_entry(rd_idx);
      entry_pending_ = true;
    }
    if (release) {
      if (!latch_valid_) fail("release while the latch is not held");
      releases_++;
      if (latch_reads_ == kChannels) full_releases_++;
      latch_valid_ = false;
      latch_release_ = cycle_;
      top_->meas_valid_i = 0;
    }
    if (csr_done_) top_->csr_valid_i = 0;
  }

  void check_axi(bool aw_hs, bool w_hs) {
    if (top_->m_axi_awvalid_o) {
      if (aw_held_ && (top_->m_axi_awaddr_o != aw_held_addr_ || top_->m_axi_awlen_o != aw_held_len_))
        fail("address changed while stalled");
      if (top_->m_axi_awid_o != 0 || top_->m_axi_awsize_o != 3 || top_->m_axi_awburst_o != 1 ||
          top_->m_axi_awlock_o != 0 || top_->m_axi_awcache_o != 3 || top_->m_axi_awprot_o != 0 ||
          top_->m_axi_awqos_o != 0)
        fail("fixed address attribute wrong");
      if (top_->m_axi_awlen_o > 15) fail("burst longer than 16 beats");
      uint64_t a = top_->m_axi_awaddr_o;
      if ((a & 7) != 0) fail("unaligned burst");
      if ((a >> 12) != ((a + 8ull * top_->m_axi_awlen_o) >> 12)) fail("burst crosses 4 KB");
    } else if (aw_held_) {
      fail("address withdrawn while stalled");
    }
    aw_held_ = top_->m_axi_awvalid_o && !aw_hs;
    aw_held_addr_ = top_->m_axi_awaddr_o;
    aw_held_len_ = top_->m_axi_awlen_o;

    if (top_->m_axi_wvalid_o) {
      if (w_held_ && (top_->m_axi_wdata_o != w_held_data_ || bool(top_->m_axi_wlast_o) != w_held_last_))
        fail("write data changed while stalled");
      bool pending = false;
      for (auto& b : aw_q_) pending |= b.data.size() <= b.len;
      if (!pending) fail("write data ahead of its address");
    } else if (w_held_) {
      fail("write data withdrawn while stalled");
    }
    w_held_ = top_->m_axi_wvalid_o && !w_hs;
    aw_stalls_ += aw_held_;
    w_stalls_ += w_held_;
    w_held_data_ = top_->m_axi_wdata_o;
    w_held_last_ = top_->m_axi_wlast_o;
    if (!top_->m_axi_bready_o && top_->m_axi_bvalid_i) fail("bready low with a response waiting");
  }

  uint32_t csr(bool write, uint32_t addr, uint32_t data, bool* err = nullptr) {
    top_->csr_valid_i = 1;
    top_->csr_write_i = write;
    top_->csr_addr_i = addr;
    top_->csr_wdata_i = data;
    csr_done_ = false;
    uint64_t start = cycle_;
    while (!csr_done_) {
      step();
      if (cycle_ - start > 20000) {
        fail("register access never answered");
        break;
      }
    }
    csr_done_ = false;
    if (err != nullptr) *err = csr_err_;
    else if (csr_err_) fail("register access refused");
    return csr_rdata_;
  }
  uint32_t rd(uint32_t addr) { return csr(false, addr, 0); }
  void wr(uint32_t addr, uint32_t data) { csr(true, addr, data); }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void setup_ring(int r, uint64_t base, uint32_t size, unsigned irq_count, uint32_t timeout) {
    wr(reg(r, kCtrl), 0);
    wr(reg(r, kBaseLo), uint32_t(base));
    wr(reg(r, kBaseHi), uint32_t(base >> 32));
    wr(reg(r, kSize), size);
    wr(reg(r, kIrqTimeout), timeout);
    // A SIZE write sets WR_IDX and RD_IDX to zero
    fw_rd_[r] = 0;
    ring_[r].base = base;
    ring_[r].size = size;
    ring_[r].enable = true;
    wr(reg(r, kCtrl), 1 | (irq_count << 8));
  }

  // Check one published record against the formatted expectation
  void check_record(int r, uint32_t idx) {
    uint64_t addr = ring_[r].base + idx * kRecordBytes[r];
    int words = kRecordBytes[r] / 8;
    std::vector<uint64_t> got(words);
    for (int k = 0; k < words; k++) {
      auto it = mem_.find(addr + 8 * k);
      if (it == mem_.end()) {
        fail("published record not in memory");
        return;
      }
      got[k] = it->second;
    }
    std::vector<uint64_t> want;
    uint64_t key;
    if (r == kDump) {
      key = got[0];
      auto it = taken_.find(key);
      if (it == taken_.end()) {
        fail("dump record matches no record handed to the DMA");
        return;
      }
      want = format_dump(it->second);
      key &= 0xFFFFFFFFFFull;
    } else {
      key = got[1] & 0xFFFFFFFF;
      want = format_meas(uint32_t(key));
    }
    if (seen_any_[r] && key <= last_seen_[r]) fail("records published out of order");
    if (key < floor_seq_[r]) fail("record from before the soft reset published");
    seen_any_[r] = true;
    last_seen_[r] = key;
    for (int k = 0; k < words; k++) {
      if (got[k] != want[k]) {
        char msg[160];
        std::snprintf(msg, sizeof msg, "ring %d record %u word %d: got %016" PRIx64 " want %016" PRIx64, r,
                      idx, k, got[k], want[k]);
        fail(msg);
        return;
      }
    }
    // Scrub so that a stale copy cannot pass later
    for (int k = 0; k < words; k++) mem_.erase(addr + 8 * k);
    published_[r]++;
  }

  void service(int r) {
    uint32_t wr_idx = rd(reg(r, kWrIdx));
    if (std::getenv("DMA_TRACE")) {
      std::printf("cycle %" PRIu64 " ring %d WR_IDX %u fw RD %u drops %u status %x\n", cycle_, r, wr_idx, fw_rd_[r],
                  rd(reg(r, kDropCount)), rd(reg(r, kStatus)));
    }
    while (fw_rd_[r] != wr_idx) {
      check_record(r, fw_rd_[r]);
      fw_rd_[r] = (fw_rd_[r] + 1) % ring_[r].size;
    }
    wr(reg(r, kRdIdx), fw_rd_[r]);
  }

  // Drain every record while the firmware keeps reading
  void settle(uint64_t limit = 200000) {
    rec_p_ = 0;
    uint64_t start = cycle_;
    int quiet = 0;
    while (quiet < 3) {
      uint64_t bursts = aw_count_;
      idle(100);
      if (ring_[kDump].enable) service(kDump);
      if (ring_[kMeas].enable) service(kMeas);
      bool busy = bursts != aw_count_ || !aw_q_.empty() || !b_q_.empty() || latch_valid_;
      quiet = busy ? 0 : quiet + 1;
      if (cycle_ - start > limit) {
        fail("traffic never drained");
        break;
      }
    }
  }

  // Let traffic run while the firmware reads both rings
  void run(int cycles, int every) {
    for (int done = 0; done < cycles; done += every) {
      idle(every);
      if (ring_[kDump].enable) service(kDump);
      if (ring_[kMeas].enable) service(kMeas);
    }
  }

  void expect_eq(const char* what, uint64_t got, uint64_t want) {
    if (got != want) {
      char msg[200];
      std::snprintf(msg, sizeof msg, "%s: got %" PRIu64 " want %" PRIu64, what, got, want);
      fail(msg);
    }
  }

  void soft_reset(int r, uint64_t* busy_end) {
    top_->srst_req_i = 1u << r;
    if (r == kMeas) meas_open_ = false;
    step();
    top_->srst_req_i = 0;
    top_->clk_i = 0;
    top_->eval();
    if (!((top_->srst_busy_o >> r) & 1)) fail("soft reset not busy in the next cycle");
    uint64_t start = cycle_;
    while ((top_->srst_busy_o >> r) & 1) {
      step();
      if (cycle_ - start > 20000) {
        fail("soft reset never ended");
        break;
      }
    }
    if (busy_end) *busy_end = cycle_;
    fw_rd_[r] = 0;
  }
};

// Ordinary traffic on both rings with room to spare
int test_basic(Bench& tb) {
  tb.latency_ = 20;
  tb.setup_ring(kDump, 0x10000000, 64, 1, 0);
  tb.setup_ring(kMeas, 0x2000FC0, 4, 1, 0);
  tb.rec_p_ = 0.05;
  uint32_t seq = 0;
  for (int round = 0; round < 40; round++) {
    if (round % 10 == 0) tb.epoch(seq++);
    tb.idle(200);
    tb.service(kDump);
    tb.service(kMeas);
  }
  tb.settle();
  tb.service(kDump);
  tb.service(kMeas);
  std::printf("basic: %" PRIu64 " dump and %" PRIu64 " measurement records checked\n", tb.published_[kDump],
              tb.published_[kMeas]);
  tb.expect_eq("dump records published", tb.published_[kDump], tb.taken_count_);
  tb.expect_eq("measurement records published", tb.published_[kMeas], seq);
  tb.expect_eq("dump drops", tb.rd(reg(kDump, kDropCount)), 0);
  tb.expect_eq("loop drops", tb.loop_drops_, 0);
  tb.expect_eq("latch releases after all entries", tb.full_releases_, seq);
  tb.expect_eq("dump interrupts", tb.irq_[kDump], tb.published_[kDump]);

  // The engine clock stops while both rings are idle
  uint32_t edges = tb.top_->engine_edges_o;
  tb.idle(2000);
  uint32_t idle_edges = tb.top_->engine_edges_o - edges;
  std::printf("basic: engine clock ran %u of %" PRIu64 " cycles, %u edges in 2000 idle cycles\n", edges,
              tb.cycle_ - 2000, idle_edges);
  tb.expect_eq("engine clock edges while both rings are idle", idle_edges, 0);
  if (edges == 0) tb.fail("engine clock never ran");
  return 0;
}

// A memory that holds awready and wready low until it sees the matching valid, as AXI4 allows
int test_ready_after_valid(Bench& tb) {
  tb.latency_ = 30;
  tb.ready_after_valid_ = true;
  tb.aw_ready_p_ = 0.7;
  tb.w_ready_p_ = 0.7;
  std::printf("ready_after_valid: latency 30, awready and wready 0.7 only while valid is high\n");
  tb.setup_ring(kDump, 0xA0000000, 256, 1, 0);
  tb.setup_ring(kMeas, 0xA1000FC0, 4, 1, 0);
  tb.rec_p_ = 0.05;
  uint32_t seq = 0;
  for (int round = 0; round < 16; round++) {
    if (round % 8 == 0 && !tb.latch_valid_) tb.epoch(seq++);
    tb.idle(250);
    tb.service(kDump);
    tb.service(kMeas);
  }

  // Check the rings after a fixed drain, so that a manager stuck waiting for ready fails on its missing records
  tb.rec_p_ = 0;
  tb.run(4000, 250);
  std::printf("ready_after_valid: %" PRIu64 " of %" PRIu64 " dump and %" PRIu64
              " of %u measurement records in memory and checked\n",
              tb.published_[kDump], tb.taken_count_, tb.published_[kMeas], seq);
  std::printf("ready_after_valid: awvalid stalled %" PRIu64 " cycles, wvalid %" PRIu64 "\n", tb.aw_stalls_,
              tb.w_stalls_);
  tb.expect_eq("dump records published", tb.published_[kDump], tb.taken_count_);
  tb.expect_eq("measurement records published", tb.published_[kMeas], seq);
  tb.expect_eq("dump drops", tb.rd(reg(kDump, kDropCount)), 0);
  tb.expect_eq("measurement drops", tb.rd(reg(kMeas, kDropCount)), 0);
  tb.expect_eq("loop drops", tb.loop_drops_, 0);
  tb.expect_eq("latch releases after all entries", tb.full_releases_, seq);
  tb.expect_eq("dump interrupts", tb.irq_[kDump], tb.published_[kDump]);
  tb.expect_eq("measurement interrupts", tb.irq_[kMeas], tb.published_[kMeas]);
  if (tb.taken_count_ == 0) tb.fail("no dump record handed to the unit");
  tb.expect_eq("epochs taken", seq, 2);
  if (tb.aw_stalls_ == 0 || tb.w_stalls_ == 0) tb.fail("no valid was held against a low ready");
  tb.settle(20000);
  return 0;
}

// Backpressure, long latency, small rings and a slow reader
int test_stress(Bench& tb) {
  tb.latency_ = 1 + tb.rng_() % 300;
  tb.aw_ready_p_ = 0.4;
  tb.w_ready_p_ = 0.6;
  tb.rec_gap_ = 1;
  std::printf("stress: latency %d, awready 0.4, wready 0.6\n", tb.latency_);
  tb.setup_ring(kDump, 0x4000000 + 64 * (tb.rng_() % 64), 7, 3, 400);
  tb.setup_ring(kMeas, 0x8000000 + 64 * (tb.rng_() % 64), 3, 1, 0);
  uint32_t seq = 0;
  for (int round = 0; round < 60; round++) {
    tb.rec_p_ = (round % 7 == 3) ? 0.3 : 0.04;
    if (round % 6 == 0 && !tb.latch_valid_) tb.epoch(seq++);
    tb.idle(100 + tb.rng_() % 400);
    if (round % 3 != 0) tb.service(kDump);
    if (round % 4 == 0) tb.service(kMeas);
  }
  tb.settle();
  tb.service(kDump);
  tb.service(kMeas);
  uint32_t dump_drops = tb.rd(reg(kDump, kDropCount));
  uint32_t meas_drops = tb.rd(reg(kMeas, kDropCount));
  std::printf("stress: dump %" PRIu64 " taken, %" PRIu64 " published, %u ring drops, %" PRIu64
              " refused at the staging RAM\n",
              tb.taken_count_, tb.published_[kDump], dump_drops, tb.loop_drops_);
  std::printf("stress: measurement %u epochs, %" PRIu64 " published, %u drops\n", seq, tb.published_[kMeas],
              meas_drops);
  tb.expect_eq("dump published plus dropped", tb.published_[kDump] + dump_drops, tb.taken_count_);
  tb.expect_eq("measurement published plus dropped", tb.published_[kMeas] + meas_drops, seq);
  tb.expect_eq("latch released once per epoch", tb.releases_, seq);
  if (tb.published_[kDump] < tb.taken_count_ / 10) tb.fail("stress run published too few dump records");
  if (tb.published_[kMeas] == 0) tb.fail("stress run published no measurement record");
  if (dump_drops == 0) tb.fail("stress run never filled the dump ring");
  if (tb.loop_drops_ == 0) tb.fail("stress run never filled the staging RAM");
  return 0;
}

// Measurement record time from the epoch at 200 cycles of write latency
int test_meas_timing(Bench& tb) {
  tb.latency_ = 200;
  tb.setup_ring(kDump, 0x30000000, 1024, 16, 0);
  tb.setup_ring(kMeas, 0x40000FC0, 8, 1, 0);
  uint64_t worst = 0;
  for (int trial = 0; trial < 3; trial++) {
    // Build a backlog of dump records, then take the epoch
    tb.rec_p_ = (trial == 0) ? 0.05 : 0.25;
    tb.idle(trial == 2 ? 600 : 2000);
    tb.rec_p_ = 0.05;
    tb.epoch(trial);
    uint64_t rise = tb.cycle_;
    uint64_t end_addr = tb.ring_[kMeas].base + (trial + 1) * kRecordBytes[kMeas];
    while (tb.b_cycle_.find(end_addr) == tb.b_cycle_.end() || tb.b_cycle_[end_addr] < rise) {
      tb.step();
      if (tb.cycle_ - rise > 20000) {
        tb.fail("measurement record never completed");
        break;
      }
    }
    uint64_t took = tb.b_cycle_[end_addr] - rise;
    std::printf("meas_timing: trial %d, dump load %.2f, record in memory %" PRIu64
                " cycles after meas_valid rose (latch released after %" PRIu64 ")\n",
                trial, trial == 0 ? 0.05 : 0.25, took, tb.latch_release_ - rise);
    worst = std::max(worst, took);
    tb.service(kDump);
    tb.service(kMeas);
  }
  tb.settle();
  tb.service(kDump);
  tb.service(kMeas);
  std::printf("meas_timing: worst %" PRIu64 " cycles, budget %" PRIu64 "\n", worst, kMeasBudget);
  if (worst > kMeasBudget) tb.fail("measurement record later than 4,800 cycles");
  tb.expect_eq("measurement records published", tb.published_[kMeas], 3);
  tb.expect_eq("dump published", tb.published_[kDump], tb.taken_count_);
  return 0;
}

// A measurement ring long enough that record addresses pass 4 MB above BASE
int test_large_ring(Bench& tb) {
  tb.latency_ = 8;
  const uint32_t size = 1400;
  tb.setup_ring(kDump, 0x70000000, 64, 1, 0);
  tb.setup_ring(kMeas, 0x80000000, size, 1, 0);
  tb.rec_p_ = 0;
  uint32_t seq = 0;
  for (; seq < size - 1; seq++) {
    tb.epoch(seq);
    uint64_t start = tb.cycle_;
    while (tb.latch_valid_) {
      tb.step();
      if (tb.cycle_ - start > 20000) {
        tb.fail("measurement latch never released");
        return 0;
      }
    }
    tb.idle(4);
    if (seq % 100 == 99) {
      tb.idle(2000);
      tb.service(kMeas);
      std::printf("large_ring: %u records placed and checked\n", seq + 1);
    }
  }
  tb.settle();
  tb.service(kMeas);
  tb.expect_eq("measurement records published", tb.published_[kMeas], size - 1);
  tb.expect_eq("measurement drops", tb.rd(reg(kMeas, kDropCount)), 0);
  return 0;
}

// Error responses halt one ring, the soft reset restarts it
int test_error(Bench& tb) {
  tb.latency_ = 40;
  tb.aw_ready_p_ = 0.8;
  tb.w_ready_p_ = 0.8;
  tb.setup_ring(kDump, 0x50000000, 16, 1, 0);
  tb.setup_ring(kMeas, 0x60000000, 4, 1, 0);
  const uint32_t fail_slot = 5;
  tb.error_addr_ = 0x50000000 + fail_slot * 64 + 16;
  tb.error_resp_ = 2;
  tb.rec_p_ = 0.02;
  for (int i = 0; i < 30; i++) {
    tb.idle(200);
    tb.service(kDump);
  }
  tb.epoch(0);
  tb.idle(3000);
  tb.service(kMeas);
  tb.settle();
  tb.service(kDump);
  uint32_t status = tb.rd(reg(kDump, kStatus));
  uint32_t drops = tb.rd(reg(kDump, kDropCount));
  std::printf("error: dump STATUS 0x%x, WR_IDX %u, DROP_COUNT %u, %" PRIu64 " taken\n", status,
              tb.rd(reg(kDump, kWrIdx)), drops, tb.taken_count_);
  tb.expect_eq("dump STATUS after SLVERR", status, 0xB);
  tb.expect_eq("dump error pulses", tb.err_pulse_[kDump], 1);
  tb.expect_eq("dump WR_IDX stops at the failed record", tb.rd(reg(kDump, kWrIdx)), fail_slot);
  tb.expect_eq("records after the failure dropped", drops, tb.taken_count_ - fail_slot - 1);
  tb.expect_eq("measurement ring kept running", tb.published_[kMeas], 1);

  // Restart the dump ring
  uint64_t end;
  tb.soft_reset(kDump, &end);
  uint32_t wr_after = tb.rd(reg(kDump, kWrIdx));
  std::printf("error: dump soft reset ended at cycle %" PRIu64 ", first access read WR_IDX %u\n", end,
              wr_after);
  tb.expect_eq("WR_IDX after soft reset", wr_after, 0);
  tb.expect_eq("RD_IDX after soft reset", tb.rd(reg(kDump, kRdIdx)), 0);
  tb.expect_eq("STATUS after soft reset", tb.rd(reg(kDump, kStatus)), 0);
  tb.expect_eq("DROP_COUNT kept", tb.rd(reg(kDump, kDropCount)), drops);
  uint64_t before = tb.published_[kDump];
  tb.floor_seq_[kDump] = tb.rec_seq_;
  tb.seen_any_[kDump] = false;
  uint64_t taken_before = tb.taken_count_;
  tb.rec_p_ = 0.02;
  tb.run(2000, 200);
  tb.settle();
  tb.service(kDump);
  tb.expect_eq("dump records after restart", tb.published_[kDump] - before, tb.taken_count_ - taken_before);
  tb.expect_eq("no drops after restart", tb.rd(reg(kDump, kDropCount)), drops);

  // Measurement ring error in the middle of a record
  tb.error_addr_ = 0x60000000 + kRecordBytes[kMeas] + 1024;
  tb.error_resp_ = 3;
  tb.rec_p_ = 0.02;
  tb.epoch(1);
  tb.idle(3000);
  tb.expect_eq("latch released after the abandoned record", tb.latch_valid_, 0);
  uint32_t meas_status = tb.rd(reg(kMeas, kStatus));
  std::printf("error: measurement STATUS 0x%x after DECERR\n", meas_status);
  tb.expect_eq("measurement STATUS after DECERR", meas_status, 0xF);
  tb.expect_eq("measurement error pulses", tb.err_pulse_[kMeas], 1);
  tb.epoch(2);
  tb.idle(200);
  tb.expect_eq("epoch at a halted ring released", tb.latch_valid_, 0);
  tb.expect_eq("measurement drops", tb.rd(reg(kMeas, kDropCount)), 1);
  tb.service(kDump);
  tb.soft_reset(kMeas, &end);
  tb.expect_eq("measurement WR_IDX after soft reset", tb.rd(reg(kMeas, kWrIdx)), 0);
  tb.seen_any_[kMeas] = false;
  tb.epoch(3);
  tb.settle();
  tb.service(kMeas);
  tb.service(kDump);
  tb.expect_eq("measurement records", tb.published_[kMeas], 2);
  tb.expect_eq("dump error pulses at the end", tb.err_pulse_[kDump], 1);
  return 0;
}

// Soft resets in mid-traffic, then a hardware reset in mid-traffic
int test_reset(Bench& tb) {
  tb.latency_ = 200;
  tb.aw_ready_p_ = 0.9;
  tb.w_ready_p_ = 0.9;
  tb.setup_ring(kDump, 0x70000000, 32, 4, 300);
  tb.setup_ring(kMeas, 0x71000000, 4, 1, 0);
  tb.rec_p_ = 0.1;
  tb.run(1000, 100);
  tb.epoch(0);
  tb.idle(300);

  // Measurement ring mid-record
  if (tb.outstanding_ == 0) tb.fail("no bursts in flight at the soft reset");
  uint64_t end;
  tb.soft_reset(kMeas, &end);
  tb.expect_eq("measurement WR_IDX in the first cycle after the reset", tb.rd(reg(kMeas, kWrIdx)), 0);
  tb.expect_eq("latch released by the soft reset", tb.latch_valid_, 0);
  tb.seen_any_[kMeas] = false;

  // Dump ring in traffic
  tb.idle(500);
  tb.soft_reset(kDump, &end);
  tb.floor_seq_[kDump] = tb.rec_seq_;
  tb.seen_any_[kDump] = false;
  uint64_t taken_before = tb.taken_count_;
  tb.expect_eq("dump WR_IDX in the first cycle after the reset", tb.rd(reg(kDump, kWrIdx)), 0);
  tb.expect_eq("dump RD_IDX after the reset", tb.rd(reg(kDump, kRdIdx)), 0);
  uint64_t published_before = tb.published_[kDump];
  uint32_t drops_before = tb.rd(reg(kDump, kDropCount));
  tb.epoch(1);
  tb.run(3000, 100);
  tb.settle();
  tb.service(kDump);
  tb.service(kMeas);
  std::printf("reset: %" PRIu64 " dump records after the soft reset, measurement %" PRIu64 "\n",
              tb.published_[kDump] - published_before, tb.published_[kMeas]);
  tb.expect_eq("dump records after the soft reset", tb.published_[kDump] - published_before,
               tb.taken_count_ - taken_before);
  tb.expect_eq("no drops after the soft reset", tb.rd(reg(kDump, kDropCount)), drops_before);
  tb.expect_eq("measurement records after the soft reset", tb.published_[kMeas], 1);

  // Hardware reset in mid-traffic
  tb.rec_p_ = 0.1;
  tb.epoch(2);
  tb.idle(400);
  tb.rec_p_ = 0;
  tb.hw_reset(3);
  bool err = false;
  uint32_t size = tb.csr(false, reg(kDump, kSize), 0, &err);
  tb.expect_eq("SIZE in the first access after reset", size, 0);
  tb.expect_eq("WR_IDX after reset", tb.rd(reg(kDump, kWrIdx)), 0);
  tb.expect_eq("CTRL after reset", tb.rd(reg(kMeas, kCtrl)), 0);
  tb.taken_.clear();
  tb.taken_count_ = 0;
  tb.seen_any_[kDump] = tb.seen_any_[kMeas] = false;
  tb.published_[kDump] = tb.published_[kMeas] = 0;
  tb.mem_.clear();
  tb.rec_p_ = 0;
  tb.idle(10);
  tb.taken_.clear();
  tb.taken_count_ = 0;
  tb.expect_eq("drops before the rings are enabled", tb.rd(reg(kDump, kDropCount)), 0);
  tb.setup_ring(kDump, 0x72000000, 32, 1, 0);
  tb.setup_ring(kMeas, 0x73000000, 4, 1, 0);
  tb.rec_p_ = 0.05;
  tb.epoch(3);
  tb.run(2000, 100);
  tb.settle();
  tb.service(kDump);
  tb.service(kMeas);
  tb.expect_eq("dump records after reset", tb.published_[kDump], tb.taken_count_);
  tb.expect_eq("no drops after reset", tb.rd(reg(kDump, kDropCount)), 0);
  tb.expect_eq("measurement records after reset", tb.published_[kMeas], 1);
  return 0;
}

// Interrupt coalescing by count and by timeout
int test_coalesce(Bench& tb) {
  tb.latency_ = 30;
  tb.setup_ring(kDump, 0x20000000, 64, 4, 0);
  tb.setup_ring(kMeas, 0x21000000, 4, 1, 0);
  for (int i = 0; i < 10; i++) {
    tb.drive_record(true);
    tb.step();
    tb.drive_record(false);
    tb.idle(150);
  }
  tb.settle();
  tb.expect_eq("count interrupts for 10 records at IRQ_COUNT 4", tb.irq_[kDump], 2);
  tb.service(kDump);

  // Timeout from the oldest unnotified record
  const uint32_t timeout = 500;
  tb.wr(reg(kDump, kCtrl), 1 | (8 << 8));
  tb.wr(reg(kDump, kIrqTimeout), timeout);
  tb.idle(2000);
  int before = tb.irq_[kDump];
  uint64_t end_addr = tb.ring_[kDump].base + 11 * 64;
  tb.drive_record(true);
  tb.step();
  tb.drive_record(false);
  tb.idle(1500);
  uint64_t b_cycle = tb.b_cycle_[end_addr];
  uint64_t waited = tb.irq_cycle_[kDump] - b_cycle;
  std::printf("coalesce: timeout %u, interrupt %" PRIu64 " cycles after the record's response\n", timeout,
              waited);
  tb.expect_eq("timeout interrupts", tb.irq_[kDump] - before, 1);
  if (waited < timeout || waited > timeout + 3) tb.fail("timeout interrupt outside its window");
  tb.service(kDump);
  tb.expect_eq("records published", tb.published_[kDump], 11);

  // The count still fires with a timeout set, and a timeout of 0 never fires
  tb.wr(reg(kDump, kIrqTimeout), 0);
  before = tb.irq_[kDump];
  for (int i = 0; i < 3; i++) {
    tb.drive_record(true);
    tb.step();
    tb.drive_record(false);
    tb.idle(100);
  }
  tb.idle(5000);
  tb.expect_eq("no interrupt below the count without a timeout", tb.irq_[kDump] - before, 0);
  return 0;
}

// A full measurement ring freed by a RD_IDX write, with the record decided around the write's completion
int test_room_edge(Bench& tb) {
  tb.latency_ = 20;
  uint32_t seq = 0;
  for (int offset = -3; offset <= 2; offset++) {
    tb.setup_ring(kMeas, 0x90000000, 3, 1, 0);

    // Fill the ring with two records and read only the first
    for (int k = 0; k < 2; k++) {
      tb.epoch(seq++);
      tb.idle(1500);
    }
    tb.expect_eq("WR_IDX of the full ring", tb.rd(reg(kMeas, kWrIdx)), 2);
    tb.check_record(kMeas, 0);
    tb.fw_rd_[kMeas] = 1;
    uint32_t drops = tb.rd(reg(kMeas, kDropCount));

    // The unit answers one cycle after it takes the write, and the block's pready_o follows one cycle later
    uint64_t take = tb.cycle_ + 4;
    uint64_t complete = take + 2;
    uint64_t decide = complete + offset;
    uint64_t answered = 0;
    while (tb.cycle_ <= complete + 4) {
      if (tb.cycle_ == decide) tb.epoch(seq++);
      if (tb.cycle_ == take) {
        tb.top_->csr_valid_i = 1;
        tb.top_->csr_write_i = 1;
        tb.top_->csr_addr_i = reg(kMeas, kRdIdx);
        tb.top_->csr_wdata_i = 1;
        tb.csr_done_ = false;
      }
      uint64_t now = tb.cycle_;
      tb.step();
      if (tb.csr_done_ && answered == 0) answered = now;
    }
    tb.csr_done_ = false;
    tb.expect_eq("RD_IDX write answered one cycle after the take", answered, take + 1);
    if (tb.csr_err_) tb.fail("RD_IDX write refused");
    tb.idle(1500);

    bool written = offset >= 0;
    uint32_t wr_idx = tb.rd(reg(kMeas, kWrIdx));
    uint32_t drops_after = tb.rd(reg(kMeas, kDropCount));
    std::printf("room_edge: record decided %+d cycles from the completion, WR_IDX %u, drops %u, expected %s\n",
                offset, wr_idx, drops_after - drops, written ? "written" : "dropped");
    tb.expect_eq("WR_IDX after the decision", wr_idx, written ? 0 : 2);
    tb.expect_eq("drops at the decision", drops_after - drops, written ? 0 : 1);
    tb.expect_eq("latch released", tb.latch_valid_, 0);
    tb.service(kMeas);
  }
  tb.expect_eq("measurement records published", tb.published_[kMeas], 2 * 6 + 3);
  return 0;
}

// Register rules
int test_regs(Bench& tb) {
  bool err = false;
  const uint32_t refused[] = {0x224, 0x228, 0x23C, 0x264, 0x280, 0x2FC};
  for (uint32_t a : refused) {
    tb.csr(false, a, 0, &err);
    if (!err) tb.fail("unmapped read accepted");
    tb.csr(true, a, 1, &err);
    if (!err) tb.fail("unmapped write accepted");
  }
  tb.wr(reg(kDump, kBaseLo), 0x12345678);
  tb.expect_eq("BASE_LO reads bits 5:0 as zero", tb.rd(reg(kDump, kBaseLo)), 0x12345640);
  tb.wr(reg(kDump, kBaseHi), 0xFFFFFFAB);
  tb.expect_eq("BASE_HI", tb.rd(reg(kDump, kBaseHi)), 0xAB);
  tb.csr(true, reg(kDump, kSize), 1, &err);
  if (!err) tb.fail("SIZE 1 accepted");
  tb.csr(true, reg(kDump, kSize), 65536, &err);
  if (!err) tb.fail("SIZE 65536 accepted");
  tb.wr(reg(kDump, kSize), 65535);
  tb.expect_eq("SIZE", tb.rd(reg(kDump, kSize)), 65535);
  tb.wr(reg(kDump, kSize), 10);
  tb.csr(true, reg(kDump, kRdIdx), 10, &err);
  if (!err) tb.fail("RD_IDX equal to SIZE accepted");
  tb.wr(reg(kDump, kRdIdx), 9);
  tb.expect_eq("RD_IDX", tb.rd(reg(kDump, kRdIdx)), 9);
  tb.wr(reg(kDump, kRdIdx), 0);
  tb.csr(true, reg(kDump, kWrIdx), 1, &err);
  if (!err) tb.fail("WR_IDX write accepted");
  tb.csr(true, reg(kDump, kStatus), 1, &err);
  if (!err) tb.fail("STATUS write accepted");
  tb.csr(true, reg(kDump, kDropCount), 1, &err);
  if (!err) tb.fail("DROP_COUNT write accepted");
  tb.wr(reg(kDump, kCtrl), 0xFFFFFFFF);
  tb.expect_eq("CTRL reserved bits", tb.rd(reg(kDump, kCtrl)), 0xFF01);
  tb.csr(true, reg(kDump, kBaseLo), 0, &err);
  if (!err) tb.fail("BASE write while enabled accepted");
  tb.csr(true, reg(kDump, kSize), 20, &err);
  if (!err) tb.fail("SIZE write while enabled accepted");
  tb.expect_eq("BASE_LO unchanged", tb.rd(reg(kDump, kBaseLo)), 0x12345640);
  tb.wr(reg(kMeas, kIrqTimeout), 0xDEADBEEF);
  tb.expect_eq("IRQ_TIMEOUT", tb.rd(reg(kMeas, kIrqTimeout)), 0xDEADBEEF);
  tb.expect_eq("dump IRQ_TIMEOUT untouched", tb.rd(reg(kDump, kIrqTimeout)), 0);
  tb.wr(reg(kDump, kCtrl), 0);

  // A SIZE write sets both indices to zero
  tb.wr(reg(kDump, kSize), 10);
  tb.wr(reg(kDump, kRdIdx), 7);
  tb.wr(reg(kDump, kSize), 12);
  tb.expect_eq("RD_IDX after a SIZE write", tb.rd(reg(kDump, kRdIdx)), 0);
  tb.expect_eq("WR_IDX after a SIZE write", tb.rd(reg(kDump, kWrIdx)), 0);

  // The layout is held while records are in flight, even with the ring disabled
  tb.latency_ = 400;
  tb.setup_ring(kDump, 0x7000000, 8, 1, 0);
  for (int i = 0; i < 3; i++) {
    tb.drive_record(true);
    tb.step();
    tb.drive_record(false);
    tb.idle(10);
  }
  uint64_t waited = 0;
  while (tb.outstanding_ < 3 && waited++ < 300) tb.step();
  if (tb.outstanding_ < 3) tb.fail("dump bursts not in flight for the layout check");
  tb.wr(reg(kDump, kCtrl), 0);
  tb.ring_[kDump].enable = false;
  tb.csr(true, reg(kDump, kSize), 16, &err);
  if (!err) tb.fail("SIZE write with records in flight accepted");
  tb.csr(true, reg(kDump, kBaseLo), 0x8000000, &err);
  if (!err) tb.fail("BASE write with records in flight accepted");
  tb.idle(1500);
  tb.expect_eq("WR_IDX after the records in flight", tb.rd(reg(kDump, kWrIdx)), 3);
  tb.service(kDump);
  tb.wr(reg(kDump, kSize), 16);
  tb.ring_[kDump].size = 16;
  tb.fw_rd_[kDump] = 0;
  tb.expect_eq("WR_IDX after the ring went idle and SIZE was written", tb.rd(reg(kDump, kWrIdx)), 0);
  tb.latency_ = 20;

  // A disabled ring drops and counts
  tb.ring_[kMeas].base = 0;
  tb.ring_[kMeas].size = 0;
  tb.epoch(0);
  tb.idle(50);
  tb.expect_eq("epoch at a disabled ring released", tb.latch_valid_, 0);
  tb.expect_eq("disabled ring drop", tb.rd(reg(kMeas, kDropCount)), 1);
  for (int i = 0; i < 5; i++) {
    tb.drive_record(true);
    tb.step();
    tb.drive_record(false);
    tb.idle(10);
  }
  tb.idle(50);
  tb.expect_eq("disabled dump ring drops", tb.rd(reg(kDump, kDropCount)), 5);

  // A full measurement ring drops the epoch and frees the latch
  tb.setup_ring(kMeas, 0x1000000, 2, 1, 0);
  tb.epoch(1);
  tb.idle(1500);
  tb.expect_eq("first epoch published", tb.rd(reg(kMeas, kWrIdx)), 1);
  tb.epoch(2);
  tb.idle(100);
  tb.expect_eq("epoch at a full ring released", tb.latch_valid_, 0);
  tb.expect_eq("full ring drop", tb.rd(reg(kMeas, kDropCount)), 2);
  tb.service(kMeas);
  tb.epoch(3);
  tb.idle(1500);
  tb.service(kMeas);
  tb.expect_eq("measurement records after the full ring", tb.published_[kMeas], 2);
  tb.expect_eq("full releases", tb.full_releases_, 2);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "basic";
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) test = argv[++i];
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
  }
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->randReset(2);
  ctx->randSeed(int(seed));
  ctx->commandArgs(argc, argv);
  Bench tb(ctx.get(), seed);
  std::printf("olt_dma unit test %s, seed %" PRIu64 "\n", test.c_str(), seed);

  tb.hw_reset(5);
  tb.idle(3);
  if (test == "basic") test_basic(tb);
  else if (test == "ready_after_valid") test_ready_after_valid(tb);
  else if (test == "stress") test_stress(tb);
  else if (test == "meas_timing") test_meas_timing(tb);
  else if (test == "error") test_error(tb);
  else if (test == "reset") test_reset(tb);
  else if (test == "coalesce") test_coalesce(tb);
  else if (test == "regs") test_regs(tb);
  else if (test == "large_ring") test_large_ring(tb);
  else if (test == "room_edge") test_room_edge(tb);
  else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  if (tb.errors_ != 0) {
    std::printf("FAIL %s: %d errors after %" PRIu64 " cycles\n", test.c_str(), tb.errors_, tb.cycle_);
    return 1;
  }
  std::printf("PASS %s after %" PRIu64 " cycles\n", test.c_str(), tb.cycle_);
  return 0;
}
