// Lock detector replay

#include "lock_check.h"

#include <algorithm>
#include <cstdlib>

using olt_model::DumpRecord;
using olt_model::LoopConfig;

namespace {

constexpr uint64_t kMergeBoundFrames = 100;

int window_size(const LoopConfig& loop) {
  int window = std::max<int>(loop.cn0_window, 2);
  int size = 2;
  while (size * 2 <= window && size < 128) size *= 2;
  return size;
}

// Up and down counter with hysteresis
void count_lock(bool pass, int limit, int& count, bool& flag) {
  if (pass) {
    count = std::min(count + 1, limit);
    if (count == limit) flag = true;
  } else {
    count = std::max(count - 1, 0);
    if (count == 0) flag = false;
  }
}

}  // namespace

LockWindows lock_windows(const LoopConfig& loop) {
  int limit = loop.lock_count ? loop.lock_count : 1;
  return {limit, limit + 1, window_size(loop)};
}

std::vector<LockStep> replay_lock(Harness& harness, int channel, const LoopConfig& loop,
                                  const std::vector<DumpRecord>& records) {
  const int limit = loop.lock_count ? loop.lock_count : 1;
  const int window = window_size(loop);
  std::vector<LockStep> steps;
  LockStep state;
  int phase_count = 0;
  int freq_count = 0;
  int window_count = 0;
  bool history = false;
  const DumpRecord* previous = nullptr;

  for (const DumpRecord& record : records) {
    // Reseed on the first dump and on a generation change of a loop in hardware mode
    bool carrier_reseed = !record.carr_mode &&
                          (!previous || record.carr_gen != previous->carr_gen || previous->carr_mode);
    bool code_reseed = !record.code_mode &&
                       (!previous || record.code_gen != previous->code_gen || previous->code_mode);
    bool first = !previous;
    if (first || carrier_reseed || code_reseed) {
      state = LockStep{};
      phase_count = freq_count = window_count = 0;
      history = false;
    } else if (record.int_len != previous->int_len) {
      phase_count = freq_count = window_count = 0;
      history = false;
    }
    state.count = record.count;
    bool completed = false;

    // The first dump after the start counts in no detector and leaves the FLL history clear
    if (first) {
      state.lock = olt_model::Lock{};
    } else if (record.zero_power) {
      phase_count = freq_count = 0;
      history = false;
      state.lock = olt_model::Lock{};
    } else {
      // Phase and frequency counters
      count_lock(std::abs(int(record.phase_disc)) <= loop.pli_thresh, limit, phase_count, state.lock.phase);
      state.phase_dumps++;
      if (history) {
        count_lock(std::abs(int(record.freq_disc)) <= loop.fli_thresh, limit, freq_count, state.lock.freq);
        state.freq_dumps++;
      }
      history = true;

      // C/N0 window and code lock
      window_count++;
      state.window_dumps++;
      if (window_count >= window) {
        window_count = 0;
        completed = true;
        state.windows++;
        state.cn0 = record.cn0;
        if (state.cn0 >= loop.cn0_on) {
          state.lock.code = true;
        } else if (state.cn0 < loop.cn0_off) {
          state.lock.code = false;
        }
      }
    }

    // Compare the record with the replay
    if (!completed && record.cn0 != state.cn0) {
      harness.log.error("channel %d dump at %llu: C/N0 %u changed outside a window completion (expected %u)", channel,
                        (unsigned long long)record.count, record.cn0, state.cn0);
    }
    if (record.lock != state.lock) {
      harness.log.error("channel %d dump at %llu: lock %d%d%d, the detector rules give %d%d%d", channel,
                        (unsigned long long)record.count, record.lock.phase, record.lock.freq, record.lock.code,
                        state.lock.phase, state.lock.freq, state.lock.code);
    }
    steps.push_back(state);
    previous = &record;
  }
  return steps;
}

std::vector<const LockStep*> lock_at_epoch(const std::vector<LockStep>& steps, uint64_t epoch) {
  static const LockStep before_first;
  const LockStep* settled = &before_first;
  std::vector<const LockStep*> open;
  for (const LockStep& step : steps) {
    if (step.count + kMergeBoundFrames <= epoch) {
      settled = &step;
    } else if (step.count < epoch) {
      open.push_back(&step);
    }
  }
  open.insert(open.begin(), settled);
  return open;
}
