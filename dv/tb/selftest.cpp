// Testbench self-test without the design

#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>

#include "apb_driver.h"
#include "axi_memory.h"
#include "env.h"

namespace {

struct MasterBurst {
  uint64_t addr = 0;
  std::vector<uint64_t> data;
  uint8_t wstrb = 0xFF;
  bool data_first = false;
};

// C++ stand-ins for the design's APB subordinate and AXI manager
class LoopbackBench : public Bench {
 public:
  // APB subordinate: registers at 0x000 (read only) and 0x004 to 0x03c
  std::map<uint32_t, uint32_t> regs{{0x000, 0x4F4C5401}};
  int apb_stall = 0;

  // AXI manager
  std::deque<MasterBurst> to_send;
  int max_outstanding = 8;
  bool ignore_outstanding_limit = false;
  // Faulty manager that raises wvalid only after a cycle with wready high
  bool wvalid_waits_for_wready = false;

  void eval_pre(Pins& pins) override {
    pins.pready = false;
    pins.pslverr = false;
    pins.prdata = 0;
    if (pins.psel && pins.penable && access_cycles_ > apb_stall) {
      pins.pready = true;
      bool mapped = pins.paddr < 0x40 && (pins.paddr & 3) == 0;
      bool refused = !mapped || (pins.pwrite && (pins.paddr == 0 || pins.pstrb != 0xF));
      pins.pslverr = refused;
      if (!pins.pwrite && !refused) pins.prdata = regs[pins.paddr];
    }

    // Address of the next burst
    bool room = ignore_outstanding_limit || outstanding_ < max_outstanding;
    pins.awvalid = !to_send.empty() && room && !to_send.front().data_first;
    if (pins.awvalid) {
      const MasterBurst& burst = to_send.front();
      pins.awaddr = burst.addr;
      pins.awlen = uint8_t(burst.data.size() - 1);
      pins.awsize = 3;
      pins.awburst = 1;
      pins.awcache = 3;
    }

    // Data of the oldest burst whose address went out, or a faulty early one
    pins.wvalid = false;
    const MasterBurst* current = nullptr;
    if (!sent_.empty()) current = &sent_.front();
    else if (!to_send.empty() && to_send.front().data_first) current = &to_send.front();
    if (current) {
      pins.wvalid = !wvalid_waits_for_wready || wready_seen_;
      pins.wdata = current->data[beat_];
      pins.wstrb = current->wstrb;
      pins.wlast = beat_ + 1 == current->data.size();
    }
    pins.bready = true;
  }

  void edge(Pins& pins) override {
    if (pins.psel && pins.penable) {
      if (pins.pready) {
        if (pins.pwrite && !pins.pslverr) regs[pins.paddr] = pins.pwdata;
        access_cycles_ = 0;
      } else {
        access_cycles_++;
      }
    }

    bool early = sent_.empty() && !to_send.empty() && to_send.front().data_first;
    if (pins.wvalid && pins.wready) {
      std::deque<MasterBurst>& queue = early ? to_send : sent_;
      beat_++;
      if (beat_ == queue.front().data.size()) {
        beat_ = 0;
        if (early) {
          // An early burst still sends its address afterwards, with no data
          to_send.front().data_first = false;
          done_early_ = true;
        } else {
          queue.pop_front();
        }
      }
    }
    if (pins.awvalid && pins.awready) {
      if (done_early_) {
        to_send.pop_front();
        done_early_ = false;
      } else {
        sent_.push_back(to_send.front());
        to_send.pop_front();
      }
      outstanding_++;
    }
    if (pins.bvalid && pins.bready) outstanding_--;
    wready_seen_ = pins.wready;
  }

  bool idle() const { return to_send.empty() && sent_.empty() && outstanding_ == 0; }

 private:
  int access_cycles_ = 0;
  std::deque<MasterBurst> sent_;
  size_t beat_ = 0;
  int outstanding_ = 0;
  bool done_early_ = false;
  bool wready_seen_ = false;
};

// Counts readies raised while their valid is low
class ReadyProbe : public Agent {
 public:
  int alone = 0;
  void sample(const Pins& pins, uint64_t cycle) override {
    alone += int(pins.awready && !pins.awvalid) + int(pins.wready && !pins.wvalid);
  }
};

int failures = 0;

void expect(bool condition, const char* what) {
  std::printf("  %-58s %s\n", what, condition ? "ok" : "FAIL");
  if (!condition) failures++;
}

// APB driver against the register stand-in
void test_apb(uint64_t seed) {
  std::printf("selftest: apb driver\n");
  LoopbackBench bench;
  Log log;
  Env env(bench, log);
  env.pins.rst_n = true;
  ApbDriver apb(env);
  env.add(apb);
  env.set_limit(100000);

  expect(apb.read(0x000) == 0x4F4C5401, "read of the identification register");
  std::mt19937 rng(seed);
  std::map<uint32_t, uint32_t> written;
  for (int i = 0; i < 200; i++) {
    uint32_t addr = 4 + 4 * (rng() % 15);
    uint32_t data = rng();
    apb.write(addr, data);
    written[addr] = data;
  }
  int mismatches = 0;
  for (auto& [addr, data] : written) mismatches += apb.read(addr) != data;
  expect(mismatches == 0 && log.errors() == 0, "random writes read back");

  ApbResult result = apb.transfer(false, 0x004, 0);
  expect(result.access_cycles == 2, "register access completes in the second cycle");

  apb.write_refused(0x000, 1);
  apb.read_refused(0x800);
  apb.write_refused(0x008, 5, 0x7);
  expect(log.errors() == 0, "refused transfers seen as PSLVERR");

  // A refusal where none is expected must be reported
  int before = log.errors();
  apb.write(0x000, 1);
  expect(log.errors() == before + 1, "unexpected PSLVERR reported");

  // The mandatory wait state is checked
  bench.apb_stall = -1;
  before = log.errors();
  apb.read(0x004);
  expect(log.errors() == before + 1, "missing wait state reported");

  // A stall past the bound is fatal
  bench.apb_stall = 500;
  bool stalled = false;
  try {
    apb.read(0x004);
  } catch (const WatchdogExpired&) {
    stalled = true;
  }
  expect(stalled, "stall past the bound stops the test");
}

MasterBurst make_burst(std::mt19937_64& rng, uint64_t addr, int beats) {
  MasterBurst burst;
  burst.addr = addr;
  for (int i = 0; i < beats; i++) burst.data.push_back(rng());
  return burst;
}

// Run a faulty manager on a fresh memory and report whether the checks fired
bool run_fault(const std::vector<MasterBurst>& bursts, bool ignore_limit, int w_ready_percent) {
  LoopbackBench bench;
  Log log;
  log.max_printed = 0;
  Env env(bench, log);
  env.pins.rst_n = true;
  AxiMemory memory(env, 1);
  env.add(memory);
  env.set_limit(100000);
  memory.w_ready_percent = w_ready_percent;
  bench.ignore_outstanding_limit = ignore_limit;
  for (const MasterBurst& burst : bursts) bench.to_send.push_back(burst);
  env.run(3000);
  return log.errors() > 0;
}

struct ReadyRun {
  bool idle = false;
  int alone = 0;
  int errors = 0;
};

// Send 50 bursts to a memory whose readies wait for their valid
ReadyRun run_ready_after_valid(std::mt19937_64& rng, bool waits_for_wready) {
  LoopbackBench bench;
  Log log;
  log.max_printed = 0;
  Env env(bench, log);
  env.pins.rst_n = true;
  AxiMemory memory(env, rng());
  ReadyProbe probe;
  env.add(memory);
  env.add(probe);
  env.set_limit(1000000);
  memory.ready_after_valid = true;
  memory.aw_ready_percent = 50;
  memory.w_ready_percent = 70;
  bench.wvalid_waits_for_wready = waits_for_wready;
  for (int i = 0; i < 50; i++) bench.to_send.push_back(make_burst(rng, 0xC000'0000 + 0x80 * i, 1 + i % 16));
  ReadyRun run;
  run.idle = env.run_until([&] { return bench.idle(); }, 20000);
  run.alone = probe.alone;
  run.errors = log.errors();
  return run;
}

// AXI memory against the manager stand-in
void test_axi(uint64_t seed) {
  std::printf("selftest: axi memory\n");
  LoopbackBench bench;
  Log log;
  Env env(bench, log);
  env.pins.rst_n = true;
  AxiMemory memory(env, seed);
  env.add(memory);
  env.set_limit(2000000);
  memory.aw_ready_percent = 40;
  memory.w_ready_percent = 60;

  std::vector<AxiBurst> responses;
  memory.on_response = [&](const AxiBurst& burst) { responses.push_back(burst); };

  // Send random legal bursts
  std::mt19937_64 rng(seed);
  std::map<uint64_t, uint64_t> expected;
  uint64_t addr = 0x8000'0000;
  for (int i = 0; i < 300; i++) {
    int beats = 1 + rng() % 16;
    if ((addr & 0xFFF) + beats * 8 > 0x1000) beats = (0x1000 - (addr & 0xFFF)) / 8;
    MasterBurst burst = make_burst(rng, addr, beats);
    for (int beat = 0; beat < beats; beat++) expected[addr + beat * 8] = burst.data[beat];
    bench.to_send.push_back(burst);
    addr += beats * 8;
  }
  env.run_until([&] { return bench.idle(); }, 1000000);
  int mismatches = 0;
  for (auto& [word, data] : expected) mismatches += memory.read64(word) != data;
  expect(bench.idle() && responses.size() == 300, "300 bursts answered");
  expect(mismatches == 0, "memory holds every beat");
  expect(log.errors() == 0, "no protocol error on legal traffic");
  expect(memory.max_outstanding_seen() == 8, "eight bursts outstanding reached");
  bool late = true;
  for (const AxiBurst& burst : responses) late &= burst.b_cycle >= burst.last_w_cycle + 200;
  expect(late, "every response at least 200 cycles after its last beat");

  // Inject an error on one address range and one burst number
  responses.clear();
  memory.errors.push_back({0x9000'0040, 0x9000'0048, -1, 2});
  memory.errors.push_back({0, 0, int64_t(memory.bursts() + 3), 3});
  for (int i = 0; i < 6; i++) bench.to_send.push_back(make_burst(rng, 0x9000'0000 + 0x40 * i, 8));
  env.run_until([&] { return bench.idle(); }, 100000);
  bool pattern = responses.size() == 6;
  for (size_t i = 0; pattern && i < 6; i++) {
    uint8_t want = i == 1 ? 2 : i == 3 ? 3 : 0;
    pattern = responses[i].resp == want;
  }
  expect(pattern, "SLVERR and DECERR on the chosen address and burst");
  memory.errors.clear();

  // Every protocol rule must fire on a faulty manager
  struct Fault {
    const char* name;
    MasterBurst burst;
  };
  std::vector<Fault> faults;
  faults.push_back({"4 KB crossing reported", make_burst(rng, 0xA000'0FF8, 2)});
  faults.push_back({"17-beat burst reported", make_burst(rng, 0xA000'2000, 17)});
  faults.push_back({"partial strobe reported", make_burst(rng, 0xA000'3000, 4)});
  faults.back().burst.wstrb = 0x0F;
  faults.push_back({"data ahead of address reported", make_burst(rng, 0xA000'4000, 1)});
  faults.back().burst.data_first = true;
  for (Fault& fault : faults) {
    expect(run_fault({fault.burst}, false, 100), fault.name);
  }
  std::vector<MasterBurst> many;
  for (int i = 0; i < 12; i++) many.push_back(make_burst(rng, 0xB000'0000 + 0x80 * i, 1));
  expect(run_fault(many, true, 5), "nine outstanding bursts reported");

  // Readies that wait for their valid
  ReadyRun legal = run_ready_after_valid(rng, false);
  expect(legal.idle && legal.errors == 0, "legal bursts complete with readies after valid");
  ReadyRun waiting = run_ready_after_valid(rng, true);
  expect(legal.alone == 0 && waiting.alone == 0, "no ready raised without its valid");
  expect(!waiting.idle, "manager waiting for wready stalls");
}

// Watchdog
void test_watchdog() {
  std::printf("selftest: watchdog\n");
  LoopbackBench bench;
  Log log;
  Env env(bench, log);
  env.pins.rst_n = true;
  env.set_limit(1000);
  bool expired = false;
  try {
    env.run(5000);
  } catch (const WatchdogExpired&) {
    expired = env.cycle() == 1000;
  }
  expect(expired && log.errors() == 1, "cycle limit stops the run and counts as an error");
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i + 1 < argc; i++) {
    if (!std::strcmp(argv[i], "--seed")) seed = std::strtoull(argv[i + 1], nullptr, 0);
  }
  test_apb(seed);
  test_axi(seed);
  test_watchdog();
  std::printf("selftest: %s (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
