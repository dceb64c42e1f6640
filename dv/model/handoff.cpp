// Hand-off descriptor

#include "olt_model.h"

namespace olt_model {

// The start count of the hand-off belongs to the running time base, so a restart cancels it
bool handoff_runs(bool handoff_enabled, bool detect, bool restart_before_handoff) {
  return handoff_enabled && detect && !restart_before_handoff;
}

Descriptor handoff_descriptor(const HandoffInput& in) {
  const uint64_t length = in.search.code_len;
  uint64_t start = in.compute_count + kHandoffLead;

  // Propagate the snapshot code phase to the start sample
  uint32_t rate = in.code_rate + static_cast<uint32_t>(static_cast<int64_t>(in.u) * in.code_step >> 1);
  uint32_t delta = static_cast<uint32_t>(start - in.capture_count);
  uint64_t half_chips = (2 * length - in.p % (2 * length)) % (2 * length);
  unsigned __int128 x = static_cast<unsigned __int128>(half_chips) << 31;
  x += in.capture_frac / 2;
  x += static_cast<unsigned __int128>(delta) * rate;

  Descriptor d;
  StartGroup& s = d.start;
  s = in.search;
  s.disc_four_quadrant = in.disc_four_quadrant;
  s.sec_len = in.sec_len;
  s.sec_slot = in.sec_slot;
  s.start_at_count = true;
  s.start_count = start;
  s.start_frac = static_cast<uint32_t>(x);
  s.start_chip = static_cast<uint16_t>(static_cast<uint64_t>(x >> 32) % length);
  s.start_epoch = 0;
  s.start_sec = 0;
  s.start_phase = 0;
  int preroll = static_cast<int>((s.start_chip + length - kCodeLead % length) % length);
  for (auto& l : s.lfsr) l.state = l.stages ? lfsr_state_at(l, static_cast<int>(length), preroll) : 0;

  d.update = in.update;
  d.update.carr_rate =
      static_cast<int32_t>(in.carr_rate + static_cast<uint32_t>(static_cast<int64_t>(in.u) * in.carr_step >> 1));
  d.update.code_rate = rate;
  d.update.load_carr = true;
  d.update.load_code = true;
  return d;
}

}  // namespace olt_model
