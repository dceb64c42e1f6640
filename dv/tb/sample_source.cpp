// Sample strobes for both bands

#include "sample_source.h"

uint64_t SampleSource::next_strobe(uint64_t cycle) const {
  uint64_t offset = (uint64_t(phase) + 12 - cycle % 12) % 12;
  return cycle + offset;
}

void SampleSource::drive(Pins& pins, uint64_t cycle) {
  for (int band = 0; band < 2; band++) {
    pins.band_valid[band] = false;
    pins.band_i[band] = 0;
    pins.band_q[band] = 0;
  }
  if (!running) return;

  int position = int(cycle % 12);
  bool strobe = position == phase;

  // Before frame 0 and after a stop the strobes carry zeros
  if (!started_ || cycle < frame0_cycle_ || cycle >= stop_cycle_) {
    pins.band_valid[0] = strobe;
    pins.band_valid[1] = strobe;
    return;
  }

  // Draw the frame's samples at its band-0 strobe
  if (strobe) {
    uint64_t count = count_start + (cycle - frame0_cycle_) / 12;
    current_ = Frame();
    current_.count = count;
    current_.reaches_engine = cycle + 12 < stop_cycle_;
    current_.raw = generator_.next();
    for (int band = 0; band < 2; band++) {
      current_.present[band] = !missing.count({band, count});
    }
    frames.push_back(current_);
    next_count_ = count + 1;
  }

  for (int band = 0; band < 2; band++) {
    uint64_t count = count_start + (cycle - frame0_cycle_) / 12;
    bool send = strobe && !missing.count({band, count});

    // A doubled strobe repeats six cycles later with other values
    bool extra = position == (phase + 6) % 12 && doubled.count({band, count});
    if (send || extra) {
      pins.band_valid[band] = true;
      pins.band_i[band] = uint8_t(current_.raw[band].i + (extra ? 1 : 0)) & 0xF;
      pins.band_q[band] = uint8_t(current_.raw[band].q) & 0xF;
    }
  }
}
