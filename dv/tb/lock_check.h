// Lock detector replay
#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"

// Lock state after one dump record
struct LockStep {
  uint64_t count = 0;
  olt_model::Lock lock;
  uint16_t cn0 = 0;
  int phase_dumps = 0;  // dumps seen by the phase counter since the last reseed
  int freq_dumps = 0;   // dumps with a frequency discriminator since the last reseed
  int window_dumps = 0; // dumps added to C/N0 windows since the last reseed
  int windows = 0;      // windows completed since the last reseed
};

// Replay the lock detectors and the C/N0 window count over the records of one start of a channel, from the
// records' own discriminators, and report every record whose lock bits or C/N0 break the rules. The first
// record is the start's first dump.
std::vector<LockStep> replay_lock(Harness& harness, int channel, const olt_model::LoopConfig& loop,
                                  const std::vector<olt_model::DumpRecord>& records);

// Lock state that the measurement at `epoch` must hold: after the last dump whose update merged by then. A
// dump less than 100 frames (1,200 cycles) before the epoch may or may not have merged, so both are offered.
std::vector<const LockStep*> lock_at_epoch(const std::vector<LockStep>& steps, uint64_t epoch);

// Dumps after the first dump that a detector needs before its flag can be set
struct LockWindows {
  int phase = 0;
  int freq = 0;
  int code = 0;
};
LockWindows lock_windows(const olt_model::LoopConfig& loop);
