// Loop engine unit bench

#include "loop_bench.h"

#include <cstdio>

#include "verilated.h"

namespace loop_tb {

namespace {

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

}  // namespace

void pack_config(const olt_model::LoopConfig& c, uint8_t code_ms, uint32_t w[kCfgWords]) {
  w[0] = c.pll_k1 | (uint32_t(c.pll_k2) << 16);
  w[1] = c.pll_k3 | (uint32_t(c.fll_k1) << 16);
  w[2] = c.fll_k2 | (uint32_t(c.dll_k1) << 16);
  w[3] = c.dll_k2 | (uint32_t(c.aid_ratio) << 16);
  w[4] = c.pli_thresh | (uint32_t(c.cn0_on) << 16);
  w[5] = c.cn0_off | (uint32_t(c.cn0_window) << 16) | (uint32_t(c.lock_count) << 24);
  w[6] = c.fli_thresh | (uint32_t(code_ms & 0x1F) << 16);
}

bool same_config(const olt_model::LoopConfig& a, uint8_t code_ms_a, const olt_model::LoopConfig& b,
                 uint8_t code_ms_b) {
  uint32_t wa[kCfgWords], wb[kCfgWords];
  pack_config(a, code_ms_a, wa);
  pack_config(b, code_ms_b, wb);
  for (int k = 0; k < kCfgWords; k++)
    if (wa[k] != wb[k]) return false;
  return true;
}

Bench::Bench(const std::string& name) : top_(new Vtb_loop), name_(name) {
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->rec_ready_i = 1;
  top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::reset() {
  top_->rst_ni = 0;
  top_->srst_i = 0;
  top_->csr_valid_i = 0;
  top_->cfg_write_valid_i = 0;
  // Offer a dump throughout the reset, which must not be taken
  top_->dump_valid_i = 1;
  for (int i = 0; i < 4; i++) {
    top_->clk_i = 0;
    top_->eval();
    if (top_->dump_ready_o) {
      std::printf("%s: dump_ready_o high during reset\n", name_.c_str());
      mismatches++;
    }
    top_->clk_i = 1;
    top_->eval();
  }
  top_->dump_valid_i = 0;
  top_->rst_ni = 1;
  queue_.clear();
  inflight_.clear();
  scribble_queue_.clear();
  for (Entries& e : entries_) e = Entries();
  reference.reset();
}

void Bench::push(const olt_model::Dump& dump, bool commit) {
  Entries& e = entries_[dump.channel];
  if (!e.used || !e.valid[e.select] || !same_config(e.cfg[e.select], e.code_ms[e.select], dump.loop, dump.code_ms)) {
    uint8_t next = e.used ? uint8_t((e.select + 1) % Entries::kCount) : 0;
    Item w;
    w.write = true;
    w.channel = dump.channel;
    w.select = next;
    w.cfg = dump.loop;
    w.code_ms = dump.code_ms;
    queue_.push_back(w);
    e.used = true;
    e.select = next;
    e.valid[next] = true;
    e.cfg[next] = dump.loop;
    e.code_ms[next] = dump.code_ms;
  }
  Item d;
  d.dump = dump;
  d.channel = dump.channel;
  d.select = e.select;
  d.commit = commit;
  queue_.push_back(d);
}

void Bench::drive() {
  top_->cfg_write_valid_i = 0;
  top_->dump_valid_i = 0;
  scribble_now_ = false;
  if (!queue_.empty() && queue_.front().write) {
    const Item& w = queue_.front();
    uint32_t cfg[kCfgWords];
    pack_config(w.cfg, w.code_ms, cfg);
    top_->cfg_write_valid_i = 1;
    top_->cfg_write_channel_i = w.channel;
    top_->cfg_write_select_i = w.select;
    for (int k = 0; k < kCfgWords; k++) top_->cfg_write_cfg_i.data()[k] = cfg[k];
  } else if (!scribble_queue_.empty() && scribble_queue_.front()[0] <= cycle) {
    // Fill an entry whose dump has been taken with random words
    top_->cfg_write_valid_i = 1;
    top_->cfg_write_channel_i = uint32_t(scribble_queue_.front()[1]);
    top_->cfg_write_select_i = uint32_t(scribble_queue_.front()[2]);
    for (int k = 0; k < kCfgWords; k++) top_->cfg_write_cfg_i.data()[k] = uint32_t(scribble_rng_());
    top_->cfg_write_cfg_i.data()[kCfgWords - 1] &= 0x1FFFFFu;
    scribble_now_ = true;
  }
  if (!queue_.empty() && !queue_.front().write) {
    const Item& item = queue_.front();
    const olt_model::Dump& d = item.dump;
    top_->dump_valid_i = 1;
    top_->dump_channel_i = d.channel;
    top_->dump_count_i = d.count;
    for (int t = 0; t < olt_model::kNumTaps; t++) {
      set_bits(top_->dump_corr_i.data(), t * 48, 24, uint32_t(d.corr[t][0]));
      set_bits(top_->dump_corr_i.data(), t * 48 + 24, 24, uint32_t(d.corr[t][1]));
    }
    top_->dump_saturated_i = d.saturated;
    top_->dump_carr_gen_i = d.carr_gen;
    top_->dump_code_gen_i = d.code_gen;
    top_->dump_carr_rate_i = uint32_t(d.carr_rate);
    top_->dump_code_rate_i = d.code_rate;
    top_->dump_int_len_i = d.int_len;
    top_->dump_disc_i = d.disc_four_quadrant;
    top_->dump_carr_mode_i = d.carr_mode;
    top_->dump_code_mode_i = d.code_mode;
    top_->dump_cfg_select_i = item.select;
    top_->dump_commit_i = item.commit;
    top_->dump_first_i = d.first;
  }
  rec_ready_now_ = std::uniform_real_distribution<double>(0, 1)(ready_rng_) < rec_ready_rate_;
  top_->rec_ready_i = rec_ready_now_;
}

void Bench::sample() {
  // Retire the configuration write of this cycle
  if (top_->cfg_write_valid_i) {
    if (scribble_now_) {
      scribble_queue_.pop_front();
      scribbles++;
    } else {
      queue_.pop_front();
      cfg_writes++;
    }
  }

  // Take a dump on the handshake
  bool taken = top_->dump_valid_i && top_->dump_ready_o;
  bool commit = false;
  if (taken) {
    const Item& item = queue_.front();
    Sent s;
    s.dump = item.dump;
    s.cfg_select = item.select;
    s.commit = item.commit;
    s.accept_cycle = cycle;
    commit = item.commit;
    if (commit) commits_sent++;
    if (scribble_delay_ > 0) {
      scribble_queue_.push_back({cycle + uint64_t(scribble_delay_), item.channel, uint64_t(item.select)});
      entries_[item.channel].valid[item.select] = false;
    }
    queue_.pop_front();
    inflight_.push_back(s);
    accepted.push_back(s);
  }

  // Check the commit report against the accept
  if (top_->commit_taken_valid_o) commits_seen++;
  if (bool(top_->commit_taken_valid_o) != commit ||
      (commit && top_->commit_taken_channel_o != inflight_.back().dump.channel)) {
    mismatches++;
    std::printf("%s: commit_taken_o %d channel %d at cycle %lu, expected %d\n", name_.c_str(),
                int(top_->commit_taken_valid_o), int(top_->commit_taken_channel_o), (unsigned long)cycle,
                int(commit));
  }
  if (top_->drop_o) drops_seen++;

  // Check an update against the reference
  if (top_->update_valid_o) {
    Result r;
    r.cycle = cycle;
    r.update.channel = top_->update_channel_o;
    r.update.carr_rate = int32_t(top_->update_carr_rate_o);
    r.update.carr_apply = top_->update_carr_apply_o;
    r.update.code_rate = top_->update_code_rate_o;
    r.update.code_apply = top_->update_code_apply_o;
    r.update.carr_gen = top_->update_carr_gen_o;
    r.update.code_gen = top_->update_code_gen_o;
    r.update.lock.phase = top_->update_lock_o & 1;
    r.update.lock.freq = (top_->update_lock_o >> 1) & 1;
    r.update.lock.code = (top_->update_lock_o >> 2) & 1;
    r.update.cn0 = top_->update_cn0_o;
    std::array<uint64_t, 8> words{};
    for (int w = 0; w < 8; w++) words[w] = get_bits(top_->rec_o.data(), 64 * w, 64);
    r.record = olt_model::DumpRecord::unpack(words);
    if (!top_->rec_valid_o) {
      std::printf("%s: update without record offer at cycle %lu\n", name_.c_str(), (unsigned long)cycle);
      mismatches++;
    }
    if (!rec_ready_now_) records_not_ready++;
    if (inflight_.empty()) {
      std::printf("%s: update with no dump in flight at cycle %lu\n", name_.c_str(), (unsigned long)cycle);
      mismatches++;
    } else {
      Sent s = inflight_.front();
      inflight_.pop_front();
      uint64_t latency = cycle - s.accept_cycle;
      if (latency > max_latency) max_latency = latency;
      if (check_reference) {
        olt_model::LoopOutput expect = reference.process(s.dump);
        compared++;
        const olt_model::Update& u = r.update;
        const olt_model::Update& e = expect.update;
        bool same = u.channel == e.channel && u.carr_rate == e.carr_rate && u.carr_apply == e.carr_apply &&
                    u.code_rate == e.code_rate && u.code_apply == e.code_apply && u.carr_gen == e.carr_gen &&
                    u.code_gen == e.code_gen && u.lock == e.lock && u.cn0 == e.cn0;
        if (!same || r.record != expect.record) {
          mismatches++;
          if (mismatches <= 10) {
            std::printf("%s: mismatch on channel %d count %lu at cycle %lu\n", name_.c_str(), s.dump.channel,
                        (unsigned long)s.dump.count, (unsigned long)cycle);
            std::printf("  rtl   %s\n  model %s\n", r.record.to_string().c_str(),
                        expect.record.to_string().c_str());
            std::printf("  rtl   update carr %d/%d code %u/%d lock %d%d%d cn0 %u\n", u.carr_rate, u.carr_apply,
                        u.code_rate, u.code_apply, u.lock.phase, u.lock.freq, u.lock.code, u.cn0);
            std::printf("  model update carr %d/%d code %u/%d lock %d%d%d cn0 %u\n", e.carr_rate, e.carr_apply,
                        e.code_rate, e.code_apply, e.lock.phase, e.lock.freq, e.lock.code, e.cn0);
          }
        }
      }
    }
    results.push_back(r);
  }
}

void Bench::step() {
  drive();
  top_->clk_i = 0;
  top_->eval();
  sample();
  top_->clk_i = 1;
  top_->eval();
  top_->srst_i = 0;
  cycle++;
}

void Bench::soft_reset() {
  // The pulse keeps every dump; the loop state is forgotten 1,024 cycles later
  top_->srst_i = 1;
  step();
}

void Bench::idle(int cycles) {
  for (int i = 0; i < cycles; i++) step();
}

bool Bench::drain(uint64_t max_cycles) {
  uint64_t start = cycle;
  while (busy()) {
    if (cycle - start > max_cycles) {
      std::printf("%s: watchdog after %lu cycles with %zu queued and %zu in flight\n", name_.c_str(),
                  (unsigned long)max_cycles, queue_.size(), inflight_.size());
      return false;
    }
    step();
  }
  return true;
}

bool Bench::csr(bool write, uint32_t addr, uint32_t wdata, uint32_t* rdata, bool* err) {
  top_->csr_valid_i = 1;
  top_->csr_write_i = write;
  top_->csr_addr_i = addr;
  top_->csr_wdata_i = wdata;
  for (int i = 0; i < 64; i++) {
    drive();
    top_->clk_i = 0;
    top_->eval();
    bool ready = top_->csr_ready_o;
    *rdata = top_->csr_rdata_o;
    *err = top_->csr_err_o;
    sample();
    top_->clk_i = 1;
    top_->eval();
    cycle++;
    if (ready) {
      top_->csr_valid_i = 0;
      return true;
    }
  }
  top_->csr_valid_i = 0;
  return false;
}

}  // namespace loop_tb
