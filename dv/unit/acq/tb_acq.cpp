// Acquisition unit testbench harness

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_acq.h"
#include "verilated.h"

namespace {

struct CodeResponse {
  uint64_t due;
  uint32_t tag;
  uint32_t data;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t frame_cycles)
      : top_(new Vtb_acq{context}), frame_cycles_(frame_cycles) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  bool LoadSamples(const std::string& path) {
    std::ifstream in(path, std::ios::binary);
    if (!in) return false;
    in.seekg(0, std::ios::end);
    size_t size = in.tellg();
    in.seekg(0);
    samples_.resize(size);
    in.read(reinterpret_cast<char*>(samples_.data()), size);
    return true;
  }

  bool LoadCodeMemory(const std::string& path) {
    std::ifstream in(path);
    if (!in) return false;
    code_memory_.assign(16384, 0);
    uint32_t address = 0;
    uint32_t value = 0;
    while (in >> std::hex >> address >> value) code_memory_.at(address) = value;
    return true;
  }

  void Reset() {
    top_->rst_ni = 0;
    for (int i = 0; i < 4; ++i) Tick();
    top_->rst_ni = 1;
    Tick();
  }

  // Advance one clock with the frame, code port and hand-off models
  void Tick() {
    // Feed zero samples past the end of the file, which no capture may use
    size_t index = 2 * sample_index_;
    bool have_sample = index + 1 < samples_.size();
    if (top_->rst_ni && !have_sample && !exhausted_) {
      std::printf("note: samples end at frame %llu, zeros follow\n",
                  static_cast<unsigned long long>(sample_index_));
      exhausted_ = true;
    }

    // A stopped time base sends no frames, and its count starts again at zero
    bool running = top_->rst_ni && pause_left_ == 0;
    if (pause_left_ > 0 && --pause_left_ == 0) {
      count_base_ = sample_index_;
      slot_ = 0;
      std::printf("restart sample=%llu cycle=%llu\n",
                  static_cast<unsigned long long>(sample_index_),
                  static_cast<unsigned long long>(cycle_));
    }
    top_->frame_valid_i = running;
    top_->slot_i = running ? slot_ : 0;
    top_->frame_count_i = sample_index_ - count_base_;
    top_->band0_i_i = (top_->rst_ni && have_sample) ? (samples_[index] & 7) : 0;
    top_->band0_q_i = (top_->rst_ni && have_sample) ? (samples_[index + 1] & 7) : 0;
    top_->band1_i_i = 0;
    top_->band1_q_i = 0;

    // Code port, one cycle in eight as under APB contention, answers in order three cycles later
    top_->code_ready_i = (cycle_ % 8) == 7;
    top_->code_rsp_valid_i = 0;
    if (!code_queue_.empty() && code_queue_.front().due <= cycle_) {
      top_->code_rsp_valid_i = 1;
      top_->code_rsp_tag_i = code_queue_.front().tag;
      top_->code_rsp_data_i = code_queue_.front().data;
      code_queue_.pop_front();
    }

    // Hand-off pool answers after a few cycles
    top_->ho_done_i = 0;
    handoff_presented_ = top_->ho_valid_o;
    if (top_->ho_valid_o) {
      if (handoff_wait_ == 0) {
        std::printf("handoff chip=%u frac=%u count=%llu carr=%u code=%u lfsr1=%u lfsr2=%u "
                    "at_count=%u int_len=%u\n",
                    top_->ho_start_chip_o, top_->ho_start_frac_o,
                    static_cast<unsigned long long>(top_->ho_start_count_o), top_->ho_carr_rate_o,
                    top_->ho_code_rate_o, top_->ho_lfsr1_state_o, top_->ho_lfsr2_state_o,
                    top_->ho_start_at_count_o, top_->ho_int_len_o);
        handoff_start_count_ = top_->ho_start_count_o;
        handoff_frame_ = sample_index_ - count_base_;
      }
      ++handoff_wait_;
      if (handoff_wait_ == 6) {
        ++handoffs_answered_;
        top_->ho_done_i = 1;
        top_->ho_ok_i = pool_channel_ >= 0;
        top_->ho_channel_i = pool_channel_ >= 0 ? pool_channel_ : 0;
        handoff_wait_ = 0;
      }
    }

    top_->clk_i = 0;
    top_->eval();
    bool request_taken = top_->code_req_valid_o && top_->code_ready_i;
    uint32_t request_address = top_->code_req_addr_o;
    uint32_t request_tag = top_->code_req_tag_o;
    top_->clk_i = 1;
    top_->eval();
    if (request_taken) {
      uint32_t data = code_memory_.empty() ? 0 : code_memory_.at(request_address);
      code_queue_.push_back({cycle_ + 3, request_tag, data});
    }
    if (running && ++slot_ == frame_cycles_) {
      slot_ = 0;
      ++sample_index_;
    }
    ++cycle_;

    if (top_->cap_done_o) {
      std::printf("capture count=%llu frac=%u cycle=%llu\n",
                  static_cast<unsigned long long>(top_->cap_count_o), top_->cap_frac_o,
                  static_cast<unsigned long long>(cycle_));
      last_capture_cycle_ = cycle_;
      ++captures_;
      if (first_capture_cycle_ == 0) first_capture_cycle_ = cycle_;
    }
    if (top_->drain_valid_o && top_->drain_index_o == 0) {
      ++(top_->drain_refine_o ? refine_drains_ : grid_drains_);
    }
    if (top_->array_clock_en_o) ++array_clock_cycles_;
    if (top_->done_o) done_seen_ = true;
    if (top_->handoff_fail_o) handoff_fail_seen_ = true;
  }

  // Register access through the unit's port
  uint32_t Access(bool write, uint32_t address, uint32_t data, bool* error) {
    top_->csr_valid_i = 1;
    top_->csr_write_i = write;
    top_->csr_addr_i = address;
    top_->csr_wdata_i = data;
    for (int i = 0; i < 64; ++i) {
      Tick();
      if (top_->csr_ready_o) {
        *error = top_->csr_err_o;
        uint32_t value = top_->csr_rdata_o;
        top_->csr_valid_i = 0;
        Tick();
        return value;
      }
    }
    std::printf("error: register access timed out at 0x%x\n", address);
    std::exit(2);
  }

  // Pulse the acquisition soft reset and wait for it to end
  void SoftReset() {
    uint64_t answered = handoffs_answered_;
    top_->srst_req_i = 1;
    Tick();
    top_->srst_req_i = 0;
    int guard = 0;
    do {
      Tick();
    } while (top_->srst_busy_o && ++guard < 100000);
    std::printf("srst done busy=%u cycle=%llu code_reads=%zu code_req=%u handoff=%u "
                "handoffs_answered=%llu\n",
                top_->srst_busy_o, static_cast<unsigned long long>(cycle_), code_queue_.size(),
                top_->code_req_valid_o, top_->ho_valid_o,
                static_cast<unsigned long long>(handoffs_answered_ - answered));
  }

  // Print the peak logic's result in the register layout
  void PrintResult(const char* label) {
    std::printf("%s 0x574 = 0x%08x\n", label, top_->result_floor_o);
    std::printf("%s 0x578 = 0x%08x\n", label, static_cast<uint32_t>(top_->result_count_o));
    std::printf("%s 0x57c = 0x%08x\n", label, static_cast<uint32_t>(top_->result_count_o >> 32));
    std::printf("%s 0x580 = 0x%08x\n", label, top_->result_frac_o);
    for (int k = 0; k < 4; ++k) {
      std::printf("%s 0x%03x = 0x%08x\n", label, 0x590 + 0x10 * k, top_->result_pos_o[k]);
      std::printf("%s 0x%03x = 0x%08x\n", label, 0x594 + 0x10 * k, top_->result_freq_o[k]);
      std::printf("%s 0x%03x = 0x%08x\n", label, 0x598 + 0x10 * k, top_->result_mag_o[k]);
    }
    std::printf("%s detect=%u run=%u\n", label, top_->result_detect_o, top_->result_run_o);
  }

  int RunScript(const std::string& path, uint64_t max_cycles) {
    std::ifstream in(path);
    if (!in) {
      std::printf("error: cannot read script %s\n", path.c_str());
      return 2;
    }
    std::string line;
    int failures = 0;
    while (std::getline(in, line)) {
      std::istringstream words(line);
      std::string op;
      if (!(words >> op) || op[0] == '#') continue;
      if (op == "w" || op == "werr") {
        uint32_t address = 0;
        uint32_t value = 0;
        words >> std::hex >> address >> value;
        bool error = false;
        Access(true, address, value, &error);
        if (error != (op == "werr")) {
          std::printf("FAIL: write 0x%x = 0x%x gave err=%d\n", address, value, error);
          ++failures;
        }
      } else if (op == "r") {
        uint32_t address = 0;
        words >> std::hex >> address;
        bool error = false;
        uint32_t value = Access(false, address, 0, &error);
        std::printf("reg 0x%03x = 0x%08x%s\n", address, value, error ? " err" : "");
      } else if (op == "pool") {
        words >> pool_channel_;
      } else if (op == "start") {
        done_seen_ = false;
        array_clock_cycles_ = 0;
        captures_ = 0;
        grid_drains_ = 0;
        refine_drains_ = 0;
        bool error = false;
        Access(true, 0x500, 1, &error);
        start_cycle_ = cycle_;
        std::printf("start cycle=%llu\n", static_cast<unsigned long long>(cycle_));
      } else if (op == "restart") {
        // Stop the frames after the given number of captures of this search, then restart the
        // count at zero on the same sample stream
        uint64_t after = 0;
        uint64_t pause = 0;
        words >> after >> pause;
        while (captures_ < after) {
          if (cycle_ >= max_cycles || done_seen_) {
            std::printf("FAIL: watchdog, no capture %llu for the restart\n",
                        static_cast<unsigned long long>(after));
            return 1;
          }
          Tick();
        }
        std::printf("stop sample=%llu cycle=%llu\n",
                    static_cast<unsigned long long>(sample_index_),
                    static_cast<unsigned long long>(cycle_));
        pause_left_ = pause;
      } else if (op == "wait_handoff") {
        while (!handoff_presented_) {
          if (cycle_ >= max_cycles || done_seen_) {
            std::printf("FAIL: watchdog, no hand-off presented\n");
            return 1;
          }
          Tick();
        }
        std::printf("handoff presented cycle=%llu\n", static_cast<unsigned long long>(cycle_));
      } else if (op == "run") {
        uint64_t count = 0;
        words >> count;
        for (uint64_t i = 0; i < count; ++i) Tick();
      } else if (op == "quiet") {
        // Let the clock gates close, then count the gated edges over an idle stretch
        uint64_t count = 0;
        words >> count;
        for (int i = 0; i < 32; ++i) Tick();
        uint32_t peak_edges = top_->peak_edges_o;
        uint32_t snap_edges = top_->snap_edges_o;
        for (uint64_t i = 0; i < count; ++i) Tick();
        std::printf("quiet cycles=%llu peak_edges=%u snapshot_edges=%u total_peak=%u total_snapshot=%u\n",
                    static_cast<unsigned long long>(count), top_->peak_edges_o - peak_edges,
                    top_->snap_edges_o - snap_edges, top_->peak_edges_o, top_->snap_edges_o);
      } else if (op == "srst_drain") {
        // Wait for the given grid or refinement drain to reach the peak logic, then take the reset
        // together with the given drain index
        std::string kind;
        uint64_t number = 0;
        uint64_t offset = 0;
        words >> kind >> number >> offset;
        bool refine = kind == "refine";
        if (!refine && kind != "grid") {
          std::printf("error: srst_drain takes grid or refine, not %s\n", kind.c_str());
          return 2;
        }
        while ((refine ? refine_drains_ : grid_drains_) <= number) {
          if (cycle_ >= max_cycles || done_seen_) {
            std::printf("FAIL: watchdog, no %s drain %llu for the soft reset\n", kind.c_str(),
                        static_cast<unsigned long long>(number));
            return 1;
          }
          Tick();
        }
        for (uint64_t i = 0; i < offset; ++i) Tick();
        std::printf("srst drain kind=%s number=%llu offset=%llu cycle=%llu valid=%u index=%u\n",
                    kind.c_str(), static_cast<unsigned long long>(number),
                    static_cast<unsigned long long>(offset), static_cast<unsigned long long>(cycle_),
                    top_->drain_valid_o, top_->drain_index_o);
        PrintResult("before");
        SoftReset();
      } else if (op == "srst" || op == "srst_code" || op == "srst_handoff") {
        // Wait for a code read or a hand-off in flight when asked
        bool code = op == "srst_code";
        bool handoff = op == "srst_handoff";
        while ((code && code_queue_.empty()) || (handoff && !handoff_presented_)) {
          if (cycle_ >= max_cycles || done_seen_) {
            std::printf("FAIL: watchdog, no %s in flight for the soft reset\n",
                        code ? "code read" : "hand-off");
            return 1;
          }
          Tick();
        }
        std::printf("srst request cycle=%llu code_reads=%zu code_req=%u handoff=%d\n",
                    static_cast<unsigned long long>(cycle_), code_queue_.size(),
                    top_->code_req_valid_o, handoff_presented_ ? 1 : 0);
        SoftReset();
      } else if (op == "wait_done") {
        while (!done_seen_ && cycle_ < max_cycles) Tick();
        Tick();
        Tick();
        if (!done_seen_) {
          std::printf("FAIL: watchdog, no done within %llu cycles\n",
                      static_cast<unsigned long long>(max_cycles));
          return 1;
        }
        std::printf("done cycle=%llu after_capture=%llu handoff_fail=%d\n",
                    static_cast<unsigned long long>(cycle_),
                    static_cast<unsigned long long>(cycle_ - first_capture_cycle_),
                    handoff_fail_seen_ ? 1 : 0);
        std::printf("array clock cycles=%llu running=%u\n",
                    static_cast<unsigned long long>(array_clock_cycles_), top_->array_clock_en_o);
        if (handoff_start_count_ != 0) {
          std::printf("handoff_lead frames=%lld\n",
                      static_cast<long long>(handoff_start_count_ - handoff_frame_));
        }
      } else {
        std::printf("error: unknown script op %s\n", op.c_str());
        return 2;
      }
    }
    return failures ? 1 : 0;
  }

 private:
  Vtb_acq* top_;
  std::vector<int8_t> samples_;
  std::vector<uint32_t> code_memory_;
  std::deque<CodeResponse> code_queue_;
  uint64_t sample_index_ = 0;
  uint64_t count_base_ = 0;
  uint64_t pause_left_ = 0;
  uint64_t captures_ = 0;
  uint32_t slot_ = 0;
  uint32_t frame_cycles_ = 1;
  uint64_t handoffs_answered_ = 0;
  uint64_t array_clock_cycles_ = 0;
  uint64_t grid_drains_ = 0;
  uint64_t refine_drains_ = 0;
  bool handoff_presented_ = false;
  uint64_t cycle_ = 0;
  uint64_t start_cycle_ = 0;
  uint64_t first_capture_cycle_ = 0;
  uint64_t last_capture_cycle_ = 0;
  uint64_t handoff_start_count_ = 0;
  uint64_t handoff_frame_ = 0;
  int pool_channel_ = 5;
  int handoff_wait_ = 0;
  bool done_seen_ = false;
  bool exhausted_ = false;
  bool handoff_fail_seen_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string samples;
  std::string script;
  std::string code_memory;
  uint64_t max_cycles = 100000000;
  uint32_t frame_cycles = 1;
  for (int i = 1; i + 1 < argc; ++i) {
    if (!std::strcmp(argv[i], "--samples")) samples = argv[++i];
    else if (!std::strcmp(argv[i], "--script")) script = argv[++i];
    else if (!std::strcmp(argv[i], "--codemem")) code_memory = argv[++i];
    else if (!std::strcmp(argv[i], "--max-cycles")) max_cycles = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--frame-cycles")) frame_cycles = std::strtoul(argv[++i], nullptr, 0);
  }
  if (frame_cycles < 1 || frame_cycles > 12) {
    std::printf("error: --frame-cycles must be 1 to 12\n");
    return 2;
  }
  std::printf("frame every %u cycles\n", frame_cycles);
  Bench bench(context.get(), frame_cycles);
  if (!bench.LoadSamples(samples)) {
    std::printf("error: cannot read samples %s\n", samples.c_str());
    return 2;
  }
  if (!code_memory.empty() && !bench.LoadCodeMemory(code_memory)) {
    std::printf("error: cannot read code memory %s\n", code_memory.c_str());
    return 2;
  }
  bench.Reset();
  int result = bench.RunScript(script, max_cycles);
  std::printf("exit %d\n", result);
  return result;
}
