// Front-end unit testbench driver

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "Volt_dfe.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 6;
constexpr int kSamplePeriod = 12;
constexpr uint64_t kWatchdogCycles = 100000000;

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Volt_dfe> dut;
  FILE* out = nullptr;
  uint64_t cycle = 0;
  uint64_t samples = 0;
  int64_t pending_sample = -1;
  int failures = 0;

  void tick() {
    dut->clk_i = 0;
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
    cycle++;
    if (cycle > kWatchdogCycles) {
      std::fprintf(stderr, "tb_dfe: watchdog expired at cycle %llu\n",
                   static_cast<unsigned long long>(cycle));
      std::exit(2);
    }
  }

  // Sample the outputs in the cycle before the clock edge
  void observe() {
    dut->clk_i = 0;
    dut->eval();
    if (dut->hist_o) {
      std::fprintf(out, "H %llu\n", static_cast<unsigned long long>(samples));
    }
    if (dut->sample_valid_o) {
      int64_t expected_cycle = pending_sample;
      if (expected_cycle < 0 || cycle != static_cast<uint64_t>(expected_cycle)) {
        std::fprintf(stderr, "tb_dfe: sample_valid at cycle %llu, expected %lld\n",
                     static_cast<unsigned long long>(cycle),
                     static_cast<long long>(expected_cycle));
        failures++;
      }
      pending_sample = -1;
      int i = dut->sample_o & 7;
      int q = (dut->sample_o >> 3) & 7;
      if (i & 4) i -= 8;
      if (q & 4) q -= 8;
      std::fprintf(out, "O %d %d\n", i, q);
    } else if (pending_sample >= 0 && cycle > static_cast<uint64_t>(pending_sample)) {
      std::fprintf(stderr, "tb_dfe: no sample_valid at cycle %lld\n",
                   static_cast<long long>(pending_sample));
      failures++;
      pending_sample = -1;
    }
  }

  void step() {
    observe();
    tick();
    dut->raw_valid_i = 0;
  }

  void idle(int cycles) {
    for (int k = 0; k < cycles; k++) step();
  }

  void sample(int i, int q) {
    dut->raw_valid_i = 1;
    dut->raw_sample_i = static_cast<uint8_t>(((q & 0xF) << 4) | (i & 0xF));
    pending_sample = static_cast<int64_t>(cycle) + kLatency;
    step();
    samples++;
    idle(kSamplePeriod - 1);
  }

  void access(bool write, uint32_t addr, uint32_t data) {
    uint64_t request = (uint64_t{1} << 53) | (uint64_t{write} << 52) |
                       (uint64_t{addr & 0xFFFFF} << 32) | data;
    dut->csr_req_i = request;
    int waited = 0;
    for (;;) {
      observe();
      bool ready = (dut->csr_rsp_o >> 33) & 1;
      if (ready) {
        bool err = (dut->csr_rsp_o >> 32) & 1;
        uint32_t rdata = static_cast<uint32_t>(dut->csr_rsp_o & 0xFFFFFFFFu);
        if (write) {
          std::fprintf(out, "W %d\n", err ? 1 : 0);
        } else {
          std::fprintf(out, "R %08x %d\n", rdata, err ? 1 : 0);
        }
        tick();
        dut->csr_req_i = 0;
        return;
      }
      tick();
      if (++waited > 64) {
        std::fprintf(stderr, "tb_dfe: register access not answered in 64 cycles\n");
        std::exit(2);
      }
    }
  }

  // Start a sample in the ready cycle of a write (late false) or in its first cycle (late true)
  void timed_write(uint32_t addr, uint32_t data, int i, int q, bool late, bool chained,
                   uint32_t next_addr, uint32_t next_data) {
    dut->csr_req_i = (uint64_t{1} << 53) | (uint64_t{1} << 52) |
                     (uint64_t{addr & 0xFFFFF} << 32) | data;
    for (int k = 0; k < 2; k++) {
      bool strobe = late ? (k == 0) : (k == 1);
      if (strobe) {
        dut->raw_valid_i = 1;
        dut->raw_sample_i = static_cast<uint8_t>(((q & 0xF) << 4) | (i & 0xF));
        pending_sample = static_cast<int64_t>(cycle) + kLatency;
      }
      observe();
      bool ready = (dut->csr_rsp_o >> 33) & 1;
      if (ready != (k == 1)) {
        std::fprintf(stderr, "tb_dfe: write not answered in its second cycle\n");
        failures++;
      }
      if (ready) {
        std::fprintf(out, "W %d\n", static_cast<int>((dut->csr_rsp_o >> 32) & 1));
      }
      tick();
      dut->raw_valid_i = 0;
      if (strobe) samples++;
    }
    dut->csr_req_i = 0;
    int remaining = late ? kSamplePeriod - 2 : kSamplePeriod - 1;
    // Follow with a second write right away, while the sample is in flight
    if (chained) {
      access(true, next_addr, next_data);
      remaining -= 2;
    }
    idle(remaining);
  }

  void reset(int cycles) {
    dut->rst_ni = 0;
    dut->raw_valid_i = 0;
    dut->csr_req_i = 0;
    dut->eval();
    idle(cycles);
    pending_sample = -1;
    dut->rst_ni = 1;
    dut->eval();
  }
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: tb_dfe COMMANDS RESULTS [+verilator+...]\n");
    return 2;
  }
  Bench bench;
  bench.context = std::make_unique<VerilatedContext>();
  bench.context->commandArgs(argc, argv);
  bench.context->assertOn(true);
  bench.dut = std::make_unique<Volt_dfe>(bench.context.get());
  FILE* in = std::fopen(argv[1], "r");
  bench.out = std::fopen(argv[2], "w");
  if (!in || !bench.out) {
    std::fprintf(stderr, "tb_dfe: cannot open files\n");
    return 2;
  }

  bench.dut->rst_ni = 1;
  bench.dut->eval();
  bench.reset(4);

  char line[128];
  while (std::fgets(line, sizeof line, in)) {
    char op = line[0];
    if (op == 'S') {
      int i, q;
      if (std::sscanf(line + 1, "%d %d", &i, &q) != 2) goto bad;
      bench.sample(i, q);
    } else if (op == 'W') {
      unsigned addr, data;
      if (std::sscanf(line + 1, "%x %x", &addr, &data) != 2) goto bad;
      bench.access(true, addr, data);
    } else if (op == 'R') {
      unsigned addr;
      if (std::sscanf(line + 1, "%x", &addr) != 1) goto bad;
      bench.access(false, addr, 0);
    } else if (op == 'T' || op == 'U') {
      unsigned addr, data, next_addr = 0, next_data = 0;
      int i, q;
      int fields = std::sscanf(line + 1, "%x %x %d %d %x %x", &addr, &data, &i, &q, &next_addr,
                               &next_data);
      if (fields != 4 && fields != 6) goto bad;
      bench.timed_write(addr, data, i, q, op == 'U', fields == 6, next_addr, next_data);
    } else if (op == 'I') {
      int cycles;
      if (std::sscanf(line + 1, "%d", &cycles) != 1) goto bad;
      bench.idle(cycles);
    } else if (op == 'X') {
      int cycles;
      if (std::sscanf(line + 1, "%d", &cycles) != 1) goto bad;
      bench.reset(cycles);
      std::fprintf(bench.out, "X\n");
    } else if (op == '\n' || op == '#') {
      continue;
    } else {
      goto bad;
    }
    continue;
  bad:
    std::fprintf(stderr, "tb_dfe: cannot parse command: %s", line);
    return 2;
  }
  bench.idle(kSamplePeriod);
  bench.dut->final();
  std::fclose(bench.out);
  std::fclose(in);
  if (bench.failures) {
    std::fprintf(stderr, "tb_dfe: %d timing failures\n", bench.failures);
    return 1;
  }
  return 0;
}
