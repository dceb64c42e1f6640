// Olot-GNSS reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace olt_model {

// Sizes and constants
constexpr int kNumLanes = 8;
constexpr int kNumSlots = 12;
constexpr int kNumChannels = 96;
constexpr int kNumBands = 2;
constexpr int kNumTaps = 5;
constexpr int kAccWidth = 24;
constexpr int32_t kAccMax = (1 << 23) - 1;
constexpr int32_t kAccMin = -(1 << 23);
constexpr int kCodeLead = 21;
constexpr int kHistoryLength = 2 * kCodeLead + 1;
constexpr int kMaxSpacing = 40;
constexpr uint32_t kMaxCodeRate = 0x428F5C28u;
constexpr int kStartLeadMin = 128;
constexpr int kFrameLatency = 24;
constexpr int kCtrlLatency = 2;

// Descriptor rows are cleared one per bank and cycle after reset, so accesses wait this long
constexpr int kDescriptorClearCycles = 48;

// A start's fields load at most this many cycles after the read stage that took GO. START_COUNT
// reads S, and a refused late start reads idle with CH_LATE set, by then.
constexpr int kStartLoadCycles = 200;

// A start or ARM whose INT_LEN x L is below this many chips is refused, INT_LEN 0 taken as 1
constexpr int kMinIntegrationChips = 20;
bool short_integration(int int_len, int code_len);

// ARM stays set until the loop engine has taken the dump that ends the committed integration,
// which is at most this many cycles after that sample's read stage (96 queued dumps at 8 cycles)
constexpr int kArmClearCycles = 800;
// A dump whose last sample's read stage is at or before cycle W - kSoftResetKeep of a tracking soft
// reset whose write completes in cycle W produces its record
constexpr int kSoftResetKeep = 5;
constexpr int kSoftResetCycles = 12;

// The loop engine sends an update at most this many cycles after it took the dump
constexpr int kLoopUpdateCycles = 150;

constexpr int kCyclesPerFrame = 12;
constexpr int kCodeWords = 16384;
constexpr int kPrimarySlotWords = 320;
constexpr int kSecondaryBase = 15360;
constexpr int kSecondarySlotWords = 32;
constexpr double kSampleRate = 40.0e6;
constexpr double kCoreClock = 480.0e6;
constexpr double kCarrierL1 = 1575.42e6;
constexpr double kCarrierL5 = 1176.45e6;
constexpr uint32_t kDescBase = 0x1000;
constexpr uint32_t kDescStride = 0x80;

// Samples
struct RawSample {
  int8_t i = 0;  // -8 to 7
  int8_t q = 0;
};

struct Sample {
  int8_t i = 0;  // -4 to 3
  int8_t q = 0;
};

// Records in memory

struct Lock {
  bool phase = false;
  bool freq = false;
  bool code = false;
  bool operator==(const Lock& o) const { return phase == o.phase && freq == o.freq && code == o.code; }
  bool operator!=(const Lock& o) const { return !(*this == o); }
};

struct DumpRecord {
  uint64_t count = 0;
  uint8_t channel = 0;
  bool saturated = false;
  Lock lock;
  bool zero_power = false;
  uint8_t carr_gen = 0;
  uint8_t code_gen = 0;
  uint8_t int_len = 0;
  bool carr_mode = false;  // true: firmware
  bool code_mode = false;
  bool first = false;
  uint16_t cn0 = 0;
  std::array<std::array<int32_t, 2>, kNumTaps> corr{};  // [tap][0 = I, 1 = Q]
  int16_t phase_disc = 0;
  int16_t freq_disc = 0;
  int16_t code_disc = 0;
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;

  std::array<uint64_t, 8> pack() const;
  static DumpRecord unpack(const std::array<uint64_t, 8>& words);
  bool operator==(const DumpRecord& o) const;
  bool operator!=(const DumpRecord& o) const { return !(*this == o); }
  std::string to_string() const;
};

struct MeasHeader {
  uint64_t count = 0;
  uint32_t sequence = 0;
  uint32_t dropped = 0;
  std::array<bool, kNumChannels> valid{};

  std::array<uint64_t, 8> pack() const;
  static MeasHeader unpack(const std::array<uint64_t, 8>& words);
  bool operator==(const MeasHeader& o) const;
  bool operator!=(const MeasHeader& o) const { return !(*this == o); }
  std::string to_string() const;
};

struct MeasEntry {
  uint32_t code_frac = 0;
  uint16_t chip = 0;
  uint8_t epoch_count = 0;
  uint32_t carr_phase = 0;
  int32_t carr_cycles = 0;
  uint16_t sec_index = 0;
  uint8_t channel = 0;
  bool valid = false;
  Lock lock;
  uint16_t cn0 = 0;
  uint8_t carr_gen = 0;
  uint8_t code_gen = 0;
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;

  std::array<uint64_t, 4> pack() const;
  static MeasEntry unpack(const std::array<uint64_t, 4>& words);
  bool operator==(const MeasEntry& o) const;
  bool operator!=(const MeasEntry& o) const { return !(*this == o); }
  std::string to_string() const;
};

// Header followed by 96 entries, 392 words in all
struct MeasRecord {
  MeasHeader header;
  std::array<MeasEntry, kNumChannels> entries{};

  std::vector<uint64_t> pack() const;
  static MeasRecord unpack(const std::vector<uint64_t>& words);
  bool operator==(const MeasRecord& o) const;
  bool operator!=(const MeasRecord& o) const { return !(*this == o); }
};

// Channel descriptor

struct LfsrConfig {
  uint16_t taps = 0;
  uint8_t stages = 0;
  uint16_t init = 0;
  uint16_t reset_chip = 0;
  uint16_t state = 0;  // state of chip (START_CHIP - 21) mod L
};

struct LoopConfig {
  uint16_t pll_k1 = 0;
  uint16_t pll_k2 = 0;
  uint16_t pll_k3 = 0;
  uint16_t fll_k1 = 0;
  uint16_t fll_k2 = 0;
  uint16_t dll_k1 = 0;
  uint16_t dll_k2 = 0;
  uint16_t aid_ratio = 0;
  uint16_t pli_thresh = 0;
  uint16_t cn0_on = 0;
  uint16_t cn0_off = 0;
  uint8_t cn0_window = 0;
  uint8_t lock_count = 0;
  uint16_t fli_thresh = 0;
};

struct StartGroup {
  bool band = false;
  bool code_memory = false;
  bool boc = false;
  bool disc_four_quadrant = false;
  bool start_at_count = false;
  uint8_t mem_slot = 0;
  uint8_t sec_slot = 0;
  uint16_t code_len = 0;
  uint16_t sec_len = 0;
  std::array<LfsrConfig, 2> lfsr{};
  uint16_t start_chip = 0;
  uint8_t start_epoch = 0;
  uint16_t start_sec = 0;
  uint32_t start_frac = 0;
  uint32_t start_phase = 0;
  uint64_t start_count = 0;
};

struct UpdateGroup {
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;
  bool load_carr = false;
  bool load_code = false;
  uint8_t int_len = 1;
  uint8_t spacing = 1;
  bool carr_mode = false;  // true: firmware
  bool code_mode = false;
  uint8_t code_ms = 0;  // code period in ms, 0 taken as 1
  LoopConfig loop;
};

// Integration time in ms, CODE_MS x INT_LEN with either 0 taken as 1
inline int integration_ms(int int_len, int code_ms) { return (int_len == 0 ? 1 : int_len) * (code_ms == 0 ? 1 : code_ms); }

// UPD_CTRL writes outside these limits are refused
bool upd_ctrl_allowed(uint32_t value);

struct Descriptor {
  StartGroup start;
  UpdateGroup update;

  // Words 0 to 31 of the channel's descriptor block; word 0 (CH_CTRL) is zero
  std::array<uint32_t, 32> words() const;
  static Descriptor from_words(const std::array<uint32_t, 32>& words);
};

// Byte address of descriptor word `word` of channel `channel`
constexpr uint32_t descriptor_address(int channel, int word) {
  return kDescBase + kDescStride * static_cast<uint32_t>(channel) + 4u * static_cast<uint32_t>(word);
}

// LFSR functions

// One step of an N-stage LFSR: f = ^(s & taps), s = {s[N-2:0], f}, on the low N bits only
constexpr int kMaxLfsrStages = 14;
uint16_t lfsr_step(uint16_t state, uint16_t taps, int stages);

// Output s[N-1]; an LFSR of 0 or more than 14 stages outputs 0
inline int lfsr_output(uint16_t state, int stages) {
  if (stages < 1 || stages > kMaxLfsrStages) return 0;
  return (state >> (stages - 1)) & 1;
}

// State of chip `chip` of a code period, with chip 0 and RESET_CHIP at INIT
uint16_t lfsr_state_at(const LfsrConfig& cfg, int code_len, int chip);

// GPS C/A. LFSR 1 is G1 (taps 0x204, INIT 0x3FF). LFSR 2 is G2 (taps 0x3A6)
// with INIT set to the G2 state 1023 - delay steps after all ones, so that
// its output is G2 delayed by the PRN's delay in chips.
constexpr int kCaLength = 1023;
constexpr uint16_t kCaG1Taps = 0x204;
constexpr uint16_t kCaG2Taps = 0x3A6;
int ca_g2_delay(int prn);                // PRN 1 to 32
uint16_t ca_g2_init(int prn);
struct CaStates {
  uint16_t g1 = 0;
  uint16_t g2 = 0;
};
CaStates ca_states_at(int prn, int chip);   // states used for chip `chip`
std::vector<uint8_t> ca_code(int prn);      // 1023 chips, 0 or 1
std::array<LfsrConfig, 2> ca_lfsr_config(int prn, int start_chip);

// Start group for an LFSR code with the prompt at (chip, frac) at start_count
StartGroup lfsr_start_group(const std::array<LfsrConfig, 2>& lfsr, int code_len, int chip, uint32_t frac,
                            uint32_t phase, uint64_t start_count);

// Hand-off descriptor from a search result
struct HandoffInput {
  StartGroup search;        // BAND, CODE_SRC, BOC, MEM_SLOT, L and LFSR taps, stages, INIT, RESET_CHIP
  bool disc_four_quadrant = false;  // from HO_SIGNAL
  uint16_t sec_len = 0;
  uint8_t sec_slot = 0;
  uint32_t p = 0;           // peak 0 code phase in half-chips
  int32_t u = 0;            // peak 0 frequency index
  uint64_t compute_count = 0;  // C, frame in which the hand-off computation begins
  uint64_t capture_count = 0;  // C0
  uint32_t capture_frac = 0;   // F0
  uint32_t code_rate = 0;   // HO_CODE_RATE
  uint32_t code_step = 0;   // HO_CODE_STEP
  uint32_t carr_rate = 0;   // HO_CARR_RATE
  uint32_t carr_step = 0;   // HO_CARR_STEP
  UpdateGroup update;       // INT_LEN, SPACING, modes, CODE_MS from HO_UPD and HO_LOOP_CFG0 to 6
};
constexpr uint64_t kHandoffLead = 4096;
Descriptor handoff_descriptor(const HandoffInput& in);
// A search hands off when HO_EN and DETECT are set and no time base restart came before the hand-off began
bool handoff_runs(bool handoff_enabled, bool detect, bool restart_before_handoff);

// Code SRAM contents, shared by all channels
class CodeMemory {
 public:
  CodeMemory() : words_(kCodeWords, 0) {}
  uint32_t read(int word) const { return words_.at(word); }
  void write(int word, uint32_t value) { words_.at(word) = value; }
  int primary_chip(int slot, int chip) const;
  int secondary_bit(int slot, int index) const;
  void load_primary(int slot, const std::vector<uint8_t>& chips);
  void load_secondary(int slot, const std::vector<uint8_t>& bits);

 private:
  std::vector<uint32_t> words_;
};

// Signal generator

enum class CodeKind { kGpsCa, kMemory };

struct SatelliteConfig {
  int id = 1;                     // PRN for C/A, seed index for memory codes
  int band = 0;
  CodeKind kind = CodeKind::kGpsCa;
  int code_len = 1023;            // memory codes only
  double chip_rate = 1.023e6;     // memory codes only
  bool boc = false;
  uint64_t memory_seed = 1;       // memory codes only
  std::vector<uint8_t> chips;     // memory codes only: the primary code, drawn from memory_seed when empty
  std::vector<uint8_t> secondary; // optional secondary code bits
  double cn0_dbhz = 45.0;
  double doppler_hz = 0.0;
  double code_phase_chips = 0.0;  // at sample 0, in [0, code_len)
  double carrier_phase_cycles = 0.0;
  bool enabled = true;
};

struct CwTone {
  int band = 0;
  double offset_hz = 0.0;
  double power_db = 0.0;          // relative to the noise power of one component
};

struct PulseConfig {
  int band = 0;
  uint64_t period_samples = 40000;
  double duty = 0.0;
  double power_db = 20.0;         // pulse noise power relative to the thermal noise
};

struct GeneratorConfig {
  uint64_t seed = 1;
  bool noise = true;              // unit-variance Gaussian noise in I and in Q
  std::array<double, kNumBands> if_hz{{0.0, 0.0}};
  std::array<double, kNumBands> carrier_hz{{kCarrierL1, kCarrierL5}};
  double scale = 2.0;             // LSBs per unit of noise sigma at the 4-bit output
  double noise_free_amplitude = 0.0;  // if > 0, signal amplitude when noise is off
};

// Truth queries evaluate phase0 + n x rate in long double, so they stay
// exact to well below a sample over long runs.
class SignalGenerator {
 public:
  explicit SignalGenerator(const GeneratorConfig& config = GeneratorConfig());
  int add_satellite(const SatelliteConfig& sat);
  void add_cw(const CwTone& tone);
  void add_pulse(const PulseConfig& pulse);
  const SatelliteConfig& satellite(int index) const { return sats_.at(index); }
  int num_satellites() const { return static_cast<int>(sats_.size()); }

  // Next sample of both bands; the first call gives sample 0
  std::array<RawSample, kNumBands> next();
  uint64_t sample_count() const { return count_; }
  // Sample 0 has this sample count, the CountStart parameter of the build, and the truth and pulse
  // calls below take sample counts
  void set_count_start(uint64_t count) { count_start_ = count; }
  bool pulse_active(int band, uint64_t count) const;

  // Parts of the last sample before input quantization, in input steps
  struct AnalogParts {
    std::array<double, 2> clean{};  // satellites and thermal noise
    std::array<double, 2> cw{};
    std::array<double, 2> pulse{};
  };
  const AnalogParts& last_analog(int band) const { return analog_.at(band); }

  // Truth
  struct CodePhase {
    int64_t chip = 0;      // chip index in [0, code_len)
    double fraction = 0;   // in [0, 1)
    int64_t periods = 0;   // whole code periods elapsed since chip 0 of period 0
  };
  CodePhase code_phase(int index, uint64_t count) const;
  double carrier_phase(int index, uint64_t count) const;    // cycles, not wrapped
  double carrier_hz(int index) const;                   // IF plus Doppler
  double chip_rate_hz(int index) const;                 // with code Doppler
  double amplitude(int index) const;
  int chip_value(int index, int64_t chip_in_period, int64_t period) const;
  const std::vector<uint8_t>& primary_code(int index) const { return codes_.at(index); }

  // Descriptor fields that put the prompt on satellite `index` at sample n
  uint32_t carrier_rate_word(int index) const;
  uint32_t code_rate_word(int index) const;
  Descriptor descriptor_for(int index, uint64_t start_count, int mem_slot = 0, int sec_slot = 0) const;
  // Write a memory-code satellite's primary and secondary codes into the code SRAM
  void load_code_memory(int index, CodeMemory* memory, int mem_slot, int sec_slot) const;

  static std::vector<uint8_t> memory_code(uint64_t seed, int length);

 private:
  GeneratorConfig config_;
  std::vector<SatelliteConfig> sats_;
  std::vector<std::vector<uint8_t>> codes_;
  std::vector<CwTone> tones_;
  std::vector<PulseConfig> pulses_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  uint64_t count_ = 0;
  uint64_t count_start_ = 0;
  std::array<AnalogParts, kNumBands> analog_{};
};

// Front end, one per band
struct FrontEndConfig {
  bool dc_enable = true;
  int dc_shift = 16;
  bool blank_enable = false;
  int blank_thresh = 0xFFF;
  int holdoff = 0;
  struct Notch {
    bool enable = false;
    bool adapt = false;
    int rho_shift = 5;
    int step = 64;
  };
  std::array<Notch, 2> notch{};
  std::array<int, 3> req_thresh{{32, 96, 160}};
  bool hist_enable = false;
};

class FrontEnd {
 public:
  explicit FrontEnd(int band = 0);
  void reset();
  // Register offset from the band's base; false: refused, nothing changed
  bool write_reg(uint32_t offset, uint32_t value);
  uint32_t read_reg(uint32_t offset) const;
  // One frame's raw sample; a frame without a strobe passes a zero sample
  Sample process(const RawSample& raw, bool present, uint64_t count);

  const FrontEndConfig& config() const { return config_; }
  bool blanked() const { return blanked_; }       // last sample
  bool hist_event() const { return hist_event_; } // last sample closed a window
  uint32_t notch_phase(int k) const { return notch_[k].phase; }
  std::array<int32_t, 2> last_notch_output(int k) const { return notch_[k].y; }

 private:
  struct NotchState {
    uint32_t phase = 0;  // 24 bits
    int32_t w_i = 0;
    int32_t w_q = 0;
    int32_t c = 32767;
    int32_t s = 0;
    std::array<int32_t, 2> y{};
  };
  int band_;
  FrontEndConfig config_;
  std::array<int64_t, 2> dc_{};
  int holdoff_count_ = 0;
  uint32_t blank_count_ = 0;
  std::array<NotchState, 2> notch_{};
  std::array<std::array<uint32_t, 8>, 2> hist_live_{};
  std::array<std::array<uint32_t, 8>, 2> hist_read_{};
  uint32_t hist_pos_ = 0;
  uint32_t hist_seq_ = 0;
  bool blanked_ = false;
  bool hist_event_ = false;
};

// Notch coefficient (c, s) for a 24-bit phase
std::array<int32_t, 2> notch_coefficient(uint32_t phase);

// Carrier table and mixer
int carrier_cos(uint32_t theta);
int carrier_sin(uint32_t theta);
void mix(const Sample& s, uint32_t theta, int* y_i, int* y_q);
int32_t saturating_add(int32_t acc, int32_t value, bool* saturated);

// Dump from a channel to the loop engine
struct Dump {
  uint8_t channel = 0;
  uint64_t count = 0;
  std::array<std::array<int32_t, 2>, kNumTaps> corr{};
  bool saturated = false;
  uint8_t carr_gen = 0;
  uint8_t code_gen = 0;
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;
  uint8_t int_len = 0;
  uint8_t code_ms = 0;
  bool disc_four_quadrant = false;
  bool carr_mode = false;
  bool code_mode = false;
  bool first = false;  // integration that began at the start sample
  LoopConfig loop;
};

// NCO update from the loop engine to a channel
struct Update {
  uint8_t channel = 0;
  int32_t carr_rate = 0;
  bool carr_apply = false;
  uint32_t code_rate = 0;
  bool code_apply = false;
  uint8_t carr_gen = 0;
  uint8_t code_gen = 0;
  Lock lock;
  uint16_t cn0 = 0;
};

// Switches for points the specification settled late; the defaults are the
// settled behaviour and the other settings are kept for experiments only
struct Options {
  // Epoch count dumps when count + 1 >= INT_LEN (true) or == INT_LEN (false)
  bool dump_on_epoch_at_least = true;
  // Secondary index without a secondary code: advances mod 1024 (true) or stays
  bool sec_index_free_running = true;
  // Measurement rates, lock and C/N0 after a merge in the epoch slot (true)
  bool meas_after_merge = true;
  // Tap offsets in a merge slot use the merged code rate (true) or the held one
  bool merge_rate_for_taps = false;
  // Update merge frame = last sample + merge_delay_frames, when fixed
  int merge_delay_frames = 99;
  // Channels of the build (12 per lane); measurement entries above them are zero
  int channels = kNumChannels;
};

enum class ChannelState { kIdle = 0, kWaiting = 1, kActive = 2 };

// One tracking channel at the frame level
class Channel {
 public:
  Channel(int index = 0, const CodeMemory* memory = nullptr, const Options* options = nullptr);
  void set_memory(const CodeMemory* memory) { memory_ = memory; }
  void set_options(const Options* options) { options_ = options; }

  // Control, each taking effect from the frame given
  void start(const Descriptor& desc, uint64_t start_sample);
  void stop();
  void arm(const UpdateGroup& update, uint64_t first_boundary_frame);
  // The lane's armed flag, which clears at the boundary; the ARM register bit follows it
  // within kArmClearCycles
  bool armed() const { return armed_; }
  static constexpr uint64_t kNoCommit = ~0ull;
  uint64_t last_commit() const { return last_commit_; }  // last sample of the integration before it
  void post_update(const Update& update, uint64_t merge_frame);
  void clear_pending() { pending_.clear(); }

  // Process frame `count` with this channel's band sample
  struct Result {
    bool correlated = false;
    bool dumped = false;
    Dump dump;
    bool merged = false;
    bool commit = false;
    bool measured = false;
    MeasEntry entry;
  };
  Result step(uint64_t count, const Sample& sample, bool epoch);

  // Inspection
  int index() const { return index_; }
  ChannelState state() const { return state_; }
  int band() const { return desc_.start.band ? 1 : 0; }
  uint64_t start_sample() const { return start_sample_; }
  uint32_t theta() const { return theta_; }
  int32_t carr_cycles() const { return carr_cycles_; }
  int32_t carr_rate() const { return carr_rate_; }
  uint32_t code_rate() const { return code_rate_; }
  int chip() const { return chip_; }
  uint32_t frac() const { return frac_; }
  int epoch_count() const { return epoch_count_; }
  int sec_index() const { return sec_index_; }
  uint8_t carr_gen() const { return carr_gen_; }
  uint8_t code_gen() const { return code_gen_; }
  Lock lock() const { return lock_; }
  uint16_t cn0() const { return cn0_; }
  const UpdateGroup& active_update() const { return active_; }
  int tap_chip_offset(int tap) const;                   // floor(s / 2^32)
  int replica_bit(int tap) const;                       // 0 (+1) or 1 (-1)
  int history_chip(int offset) const;                   // offset -21 to 21
  const std::array<std::array<int32_t, 2>, kNumTaps>& accumulators() const { return acc_; }

 private:
  int generate_chip();
  void advance_code();

  int index_;
  const CodeMemory* memory_;
  const Options* options_;
  ChannelState state_ = ChannelState::kIdle;
  Descriptor desc_;
  UpdateGroup active_;
  UpdateGroup armed_group_;
  bool armed_ = false;
  uint64_t arm_frame_ = 0;
  uint64_t last_commit_ = kNoCommit;
  uint64_t start_sample_ = 0;
  bool first_pending_ = false;

  uint32_t theta_ = 0;
  int32_t carr_cycles_ = 0;
  int32_t carr_rate_ = 0;
  uint32_t code_rate_ = 0;
  int chip_ = 0;
  uint32_t frac_ = 0;
  int epoch_count_ = 0;
  int sec_index_ = 0;
  uint8_t carr_gen_ = 0;
  uint8_t code_gen_ = 0;
  Lock lock_;
  uint16_t cn0_ = 0;

  // Generator position, 21 chips ahead of the prompt
  int gen_chip_ = 0;
  int gen_sec_ = 0;
  int gen_periods_before_ = 0;  // code periods between the generator's and the start's
  std::array<uint16_t, 2> gen_state_{};
  std::deque<uint8_t> history_;  // front is prompt - 21

  std::array<std::array<int32_t, 2>, kNumTaps> acc_{};
  bool saturated_ = false;

  std::multimap<uint64_t, Update> pending_;
};

// Loop engine arithmetic
int bitlen(uint64_t v);
struct CordicResult {
  int32_t angle = 0;      // 2^-16 cycle
  int32_t magnitude = 0;  // length times the CORDIC gain
};
CordicResult cordic_vector(int32_t x, int32_t y, bool four_quadrant);
int64_t cordic_linear(int64_t x, int64_t y);          // about 2^16 y / x
void normalize_pair(int64_t* x, int64_t* y);           // to 16-bit signed, largest magnitude 2^14 or more
int64_t loop_gain(uint16_t k, int64_t d);              // (d x K[11:0]) >>> (K[15:12] + 4)
int32_t loop_log(uint64_t v);                          // 10 log10(v), 8.8
int32_t loop_cn0_offset(int ms);                        // C[n] for an integration of n ms

struct LoopState {
  bool valid = false;
  int64_t vel = 0;
  int64_t acc = 0;
  int64_t cint = 0;
  int32_t cref = 0;
  bool hvalid = false;
  int32_t h_i = 0;
  int32_t h_q = 0;
  int pcnt = 0;
  int fcnt = 0;
  Lock lock;
  uint16_t cn0 = 0;
  int wcnt = 0;
  int wshift = 0;
  int64_t sum_i = 0;
  int64_t sum_q = 0;
  uint64_t sum_w = 0;
  uint8_t cgen = 0;
  uint8_t kgen = 0;
  bool cmode = false;
  bool kmode = false;
  uint8_t ilen = 0;
};

struct LoopOutput {
  Update update;
  DumpRecord record;
};

class LoopEngine {
 public:
  LoopEngine();
  void reset();  // reset and tracking soft reset: clears valid of every channel
  LoopOutput process(const Dump& dump);
  const LoopState& state(int channel) const { return state_.at(channel); }
  void clear_channel(int channel) { state_.at(channel) = LoopState(); }

 private:
  std::array<LoopState, kNumChannels> state_{};
};

struct LoopDoubleOutput {
  double phase_disc = 0;  // cycles
  double freq_disc = 0;   // Hz
  double code_disc = 0;   // (E - L) / (E + L)
  double carr_rate = 0;   // cycles per sample
  double code_rate = 0;   // chips per sample
  bool carr_apply = false;
  bool code_apply = false;
  bool zero_power = false;
  Lock lock;
  double cn0_dbhz = 0;
};

// The loop equations in double precision, written from the same rules
class LoopDouble {
 public:
  LoopDouble();
  void reset();
  LoopDoubleOutput process(const Dump& dump);

 private:
  struct State {
    bool valid = false;
    double vel = 0;   // carrier rate units times 2^8
    double acc = 0;   // carrier rate units times 2^16
    double cint = 0;  // code rate units times 2^8
    double cref = 0;
    bool hvalid = false;
    double h_i = 0;
    double h_q = 0;
    int pcnt = 0;
    int fcnt = 0;
    Lock lock;
    double cn0 = 0;
    int wcnt = 0;
    double sum_i = 0;
    double sum_q = 0;
    double sum_w = 0;
    uint8_t cgen = 0;
    uint8_t kgen = 0;
    bool cmode = false;
    bool kmode = false;
    uint8_t ilen = 0;
  };
  std::array<State, kNumChannels> state_{};
};

// Acquisition

struct AcqConfig {
  bool band = false;
  bool code_memory = false;
  bool boc = false;
  bool handoff = false;
  int shift = 3;
  uint8_t mem_slot = 0;
  uint16_t code_len = 1023;
  std::array<LfsrConfig, 2> lfsr{};
  int32_t prewipe_rate = 0;
  uint32_t resample_rate = 0x0D182A99u;
  int32_t bin_centre = 0;
  int32_t bin_step = 0;
  int num_bins = 1;
  int coh_len = 1;
  int ncoh = 1;
  uint16_t thresh = 0;
  int excl = 2;

  int half_chips() const { return 2 * code_len; }
  int coherent_samples() const { return coh_len * half_chips(); }
  int periods_per_capture() const { return 20480 / coherent_samples(); }
  bool refused() const;  // the CMD.START refusal rules
};

struct AcqSample {
  int8_t i = 0;
  int8_t q = 0;
};

// Capture path: pre-wipe, resampler to half-chips and 4-bit requantization
class AcqResampler {
 public:
  void reset();
  void quarter_step() { quarter_pending_ = true; }

  struct Output {
    bool valid = false;
    int index = 0;           // half-chip index h
    AcqSample sample;
    uint64_t first_count = 0;  // first frame added
    uint64_t last_count = 0;   // frame that closed it
    uint32_t first_frac = 0;   // phi before that frame's advance
    uint64_t first_arrival = 0;
    uint64_t last_arrival = 0;
  };
  // One frame; returns the output sample that this frame closed, if any. The arrival number counts the
  // frames in the order they reach the engine and goes on across a restart of the time base, whose count
  // starts again at zero. Without a restart it is the count.
  Output step(uint64_t count, uint64_t arrival, const Sample& sample, const AcqConfig& config);
  Output step(uint64_t count, const Sample& sample, const AcqConfig& config) {
    return step(count, count, sample, config);
  }

 private:
  uint32_t theta_ = 0;
  uint32_t phi_ = 0;
  int index_ = 0;
  int64_t sum_i_ = 0;
  int64_t sum_q_ = 0;
  bool open_ = false;
  uint64_t first_count_ = 0;
  uint64_t first_arrival_ = 0;
  uint32_t first_frac_ = 0;
  bool quarter_pending_ = false;
};

struct AcqCapture {
  uint64_t count = 0;  // C0
  uint32_t frac = 0;   // F0
  uint64_t last = 0;   // frame that closed the last sample
  uint64_t first_arrival = 0;
  uint64_t last_arrival = 0;
  std::vector<AcqSample> samples;
};

// Frames between the last frame of a capture and the first of the next one of the same run
constexpr uint64_t kAcqCaptureGap = 4096;

// Collects K x T output samples from the first index-0 output sample that opens at or after the frame of
// arrival number first_frame
class AcqCaptureBuilder {
 public:
  explicit AcqCaptureBuilder(const AcqConfig& config, uint64_t first_frame = 0)
      : length_(config.periods_per_capture() * config.coherent_samples()), first_frame_(first_frame) {}
  bool add(const AcqResampler::Output& out);  // true when the capture is complete
  const AcqCapture& capture() const { return capture_; }

 private:
  size_t length_;
  uint64_t first_frame_;
  bool started_ = false;
  AcqCapture capture_;
};

// Captures one run takes: one, or ceil(NCOH / K) per (pass, bin) and per refinement frequency
int acq_run_captures(const AcqConfig& config);
// Captures of one run from the output samples of one resampler time line, by the capture rules. The
// first capture opens at or after arrival number first_frame, and the gap before each later one is
// counted in arrivals.
std::vector<AcqCapture> acq_take_captures(const AcqConfig& config, const std::vector<AcqResampler::Output>& outputs,
                                          uint64_t first_frame);
// Replays of the first run's last capture that a BOC search waits out before its quarter-chip step
int acq_boc_step_replays(const AcqConfig& config);
// Arrival number of the frame whose advance takes the quarter-chip step, from the arrival number of the
// frame that closed the first run's last capture
uint64_t acq_boc_step_frame(const AcqConfig& config, uint64_t run0_last);

// Time base restart during a search, from the frames that reach the engine while BUSY is set
class AcqRestartWatch {
 public:
  void start(uint64_t first_count = 0);
  void frame(uint64_t count, uint64_t arrival);
  bool restart() const { return restart_; }
  uint64_t arrival() const { return restart_arrival_; }  // the first frame of the first count after another

 private:
  uint64_t first_count_ = 0;
  bool seen_ = false;
  bool restart_ = false;
  uint64_t restart_arrival_ = 0;
};

struct AcqPeak {
  uint32_t p = 0;
  int b = 0;
  int u = 0;
  uint32_t mag = 0;
};

struct AcqResult {
  std::vector<AcqPeak> peaks;  // up to four, peak 0 refined
  uint32_t floor = 0;
  bool detect = false;
  uint64_t capture_count = 0;
  uint32_t capture_frac = 0;
};

// Replica of 2L half-chips, +1 or -1
std::vector<int8_t> acq_replica(const AcqConfig& config, const CodeMemory* memory);
// Non-coherent sums N(p) of one pass at frequency index u over the first NCOH periods
std::vector<uint32_t> acq_pass(const AcqConfig& config, const std::vector<int8_t>& replica, const AcqCapture& capture,
                               int pass, int u);
bool acq_near(const AcqConfig& config, const AcqPeak& a, const AcqPeak& b);
void acq_insert(const AcqConfig& config, std::vector<AcqPeak>* list, const AcqPeak& cell);
// Non-coherent sums over the first NCOH periods of several captures in order
std::vector<uint32_t> acq_pass_captures(const AcqConfig& config, const std::vector<int8_t>& replica,
                                        const std::vector<const AcqCapture*>& captures, int pass, int u);
// One search run on one capture (NCOH no larger than the periods of a capture)
AcqResult acq_search(const AcqConfig& config, const AcqCapture& capture, const CodeMemory* memory);
// One search run on the captures of acq_run_captures, single or multi-capture
AcqResult acq_search_run(const AcqConfig& config, const std::vector<AcqCapture>& captures, const CodeMemory* memory);
// BOC searches keep the run with the larger refined peak 0, the first on a tie
const AcqResult& acq_pick_run(const AcqResult& first, const AcqResult& second, int* run);

// Time base: strobes to frames
class TimeBase {
 public:
  TimeBase() = default;
  void reset();
  void enable(uint64_t cycle);
  void disable();

  // Feed one core cycle's strobes; returns true when a frame completes
  struct Frame {
    uint64_t count = 0;
    uint64_t start_cycle = 0;  // cycle of the band-0 strobe that opened it
    std::array<RawSample, kNumBands> raw{};
    std::array<bool, kNumBands> present{};
    bool epoch = false;
  };
  bool cycle(uint64_t cycle, const std::array<bool, kNumBands>& valid,
             const std::array<RawSample, kNumBands>& raw, Frame* frame);

  bool locked() const { return locked_; }
  uint64_t frame0_cycle() const { return frame0_cycle_; }
  // Count of frame 0, the CountStart parameter of the build
  void set_count_start(uint64_t count) { count_start_ = count; }
  uint64_t count_start() const { return count_start_; }
  void set_frame0_cycle(uint64_t cycle) {
    frame0_cycle_ = cycle;
    frame0_known_ = true;
  }
  std::array<uint32_t, kNumBands> slips() const { return slips_; }

  // Epoch sequence without register timing: terms from START while enabled
  void set_epoch(uint64_t start, uint64_t period, bool enable);
  bool is_epoch(uint64_t count) const;

  // Frame and slot of a core cycle at the sample inputs
  uint64_t frame_of(uint64_t cycle) const { return count_start_ + (cycle - frame0_cycle_) / kCyclesPerFrame; }
  int slot_of(uint64_t cycle) const { return static_cast<int>((cycle - frame0_cycle_) % kCyclesPerFrame); }
  bool frame0_known() const { return frame0_known_; }

  // EPOCH_CTRL.ENABLE written, completing (pready high) in cycle `cycle`
  void write_epoch_enable(uint64_t cycle, bool enable);
  void set_epoch_sequence(uint64_t start, uint64_t period);

  // PPS: configuration writes and the level of pps_o in a cycle
  void set_pps_sequence(uint64_t start, uint64_t period, uint32_t width, int slot);
  void write_pps_enable(uint64_t cycle, bool enable);
  bool pps_high(uint64_t cycle) const;

  // Time mark: a rising edge first seen high at the end of cycle k
  struct TimeMark {
    bool valid = false;
    bool overrun = false;
    uint64_t frame = 0;
    int slot = 0;
  };
  void time_mark_edge(uint64_t k);
  void time_mark_release(uint64_t first_access_cycle);
  const TimeMark& time_mark() const { return mark_; }

  // Cycle of the read stage of channel slot `slot` for frame `count`
  uint64_t read_stage_cycle(uint64_t count, int slot) const;
  // First frame whose read stage for `slot` is at or after `cycle`
  uint64_t first_frame_at_or_after(uint64_t cycle, int slot) const;

 private:
  struct Era {
    uint64_t start;
    uint64_t period;
    uint64_t first;  // first term used
    uint64_t stop;   // first frame no longer flagged
  };
  uint64_t first_term(uint64_t start, uint64_t period, uint64_t cycle) const;

  bool enabled_ = false;
  bool locked_ = false;
  bool frame0_known_ = false;
  uint64_t frame0_cycle_ = 0;
  uint64_t count_start_ = 0;
  std::vector<Era> epoch_eras_;
  uint64_t pps_start_ = 0;
  uint64_t pps_period_ = 40000000;
  uint32_t pps_width_ = 480000;
  int pps_slot_ = 0;
  bool pps_enable_ = false;
  uint64_t pps_first_ = 0;
  uint64_t pps_stop_cycle_ = ~0ull;
  TimeMark mark_;
  uint64_t mark_release_cycle_ = ~0ull;
  uint64_t next_count_ = 0;
  Frame building_;
  bool building_valid_ = false;
  std::array<uint32_t, kNumBands> slips_{};
  uint64_t epoch_start_ = 0;
  uint64_t epoch_period_ = 40000000;
};

// Cycles from the band-0 strobe of an epoch frame to its measurement record's decision
constexpr uint64_t kMeasDecisionCycles = 38;

// Ring of records in memory
class Ring {
 public:
  explicit Ring(uint32_t size = 2) : size_(size) {}
  void configure(uint32_t size, bool enable);
  void set_read_index(uint32_t index) { rd_ = index; }
  bool full() const { return (wr_ + 1) % size_ == rd_; }
  bool offer();  // false: dropped and counted
  uint32_t write_index() const { return wr_; }
  uint32_t read_index() const { return rd_; }
  uint32_t drops() const { return drops_; }
  uint32_t size() const { return size_; }
  void soft_reset();

  // A RD_IDX write frees room for records decided in its completion cycle and later ones
  void write_read_index(uint32_t index, uint64_t done_cycle);
  bool offer_at(uint64_t decision_cycle);

 private:
  uint32_t size_;
  bool enable_ = true;
  uint32_t wr_ = 0;
  uint32_t rd_ = 0;
  uint32_t drops_ = 0;
  std::multimap<uint64_t, uint32_t> read_writes_;
};

// Dump-to-update latency of one merged update
struct LatencyEvent {
  int channel = 0;
  uint64_t dump_count = 0;   // integration's last sample
  uint64_t merge_count = 0;  // frame whose slot merged the update
  uint64_t frames() const { return merge_count + 1 - dump_count; }
  uint64_t cycles() const { return kCyclesPerFrame * frames(); }
};

// Whole block at the frame level. Control calls take the APB completion
// cycle and act on the frame whose read stage they reach, so the model can
// run behind the design.
class Block {
 public:
  Block();
  Block(const Block&) = delete;
  Block& operator=(const Block&) = delete;
  void reset();
  Options& options() { return options_; }
  CodeMemory& code_memory() { return memory_; }
  TimeBase& time_base() { return time_; }
  FrontEnd& front_end(int band) { return front_ends_.at(band); }
  Channel& channel(int c) { return channels_.at(c); }
  LoopEngine& loop() { return loop_; }

  // Frame 0's band-0 strobe cycle and count, for cycle-to-frame conversion
  void set_frame0_cycle(uint64_t cycle);
  void set_count_start(uint64_t count) { time_.set_count_start(count); }

  // Descriptor shadow and channel control
  void set_descriptor(int c, const Descriptor& desc) { shadow_.at(c) = desc; }
  const Descriptor& descriptor(int c) const { return shadow_.at(c); }
  enum class GoResult { kStarted, kLate, kRefused, kIgnored };
  GoResult go(int c, uint64_t cycle);
  bool stop(int c, uint64_t cycle);
  bool arm(int c, uint64_t cycle);
  bool apb_write(uint64_t cycle, uint32_t addr, uint32_t data);  // false: refused
  // Tracking soft reset: each channel stops at its next read stage, its
  // pending updates are dropped and its loop state is cleared
  void track_soft_reset(uint64_t cycle);
  // Hand-off start: writes the descriptor and starts it as GO does
  GoResult handoff(int c, const Descriptor& desc, uint64_t cycle);
  uint64_t control_frame(int c, uint64_t cycle) const;           // frame a control write reaches
  uint64_t read_stage_cycle(int c, uint64_t frame) const;        // cycle of channel c's read stage for a frame
  // Cycles by which a register read must see a start's load and a commit's ARM clear
  uint64_t start_load_deadline(int c, uint64_t take_frame) const {
    return read_stage_cycle(c, take_frame) + kStartLoadCycles;
  }
  uint64_t arm_clear_deadline(int c, uint64_t boundary) const { return read_stage_cycle(c, boundary) + kArmClearCycles; }
  uint64_t front_end_frame(uint64_t cycle) const;                // first frame a front-end write applies to

  void set_epoch(uint64_t start, uint64_t period, bool enable) { time_.set_epoch(start, period, enable); }
  void set_latch_held(bool held) { latch_held_ = held; }

  // Frame whose slot merges the update answering channel c's dump at
  // dump_count, taken from the merge probe; without it the update merges
  // options().merge_delay_frames after the dump.
  void set_merge_frame(int c, uint64_t dump_count, uint64_t merge_frame);

  // Process one frame of raw samples through the front ends
  void process_frame(uint64_t count, const std::array<RawSample, kNumBands>& raw,
                     const std::array<bool, kNumBands>& present);
  // Process one frame of front-end outputs directly
  void process_samples(uint64_t count, const std::array<Sample, kNumBands>& samples);

  // Outputs. dumps and dump_records are in the order the channels dumped
  // (frame, then channel); the ring order of the design may interleave
  // channels of one frame differently, so compare them per channel.
  // meas_records are in epoch order.
  std::deque<Dump> dumps;
  std::deque<DumpRecord> dump_records;
  // Records of dumps that a tracking soft reset met on their way to the loop engine; each may be
  // written or discarded
  std::deque<DumpRecord> optional_dump_records;
  std::deque<MeasRecord> meas_records;
  std::vector<LatencyEvent> latencies;
  uint32_t epoch_sequence = 0;
  uint32_t epoch_drops = 0;
  std::array<bool, kNumChannels> late{};
  std::array<bool, kNumChannels> refused{};  // CH_REFUSED
  uint64_t refused_arms = 0;
  uint64_t merge_bound_violations = 0;  // merges later than 1,200 cycles after the dump

  // Rings, offered every record as it is produced
  Ring dump_ring;
  Ring meas_ring;
  std::deque<DumpRecord> dump_ring_written;
  std::deque<MeasRecord> meas_ring_written;

 private:
  struct Control {
    int kind;  // 0 go, 1 stop, 2 arm, 3 tracking soft reset
    Descriptor desc;
    uint64_t start_sample;
  };
  Options options_;
  CodeMemory memory_;
  TimeBase time_;
  std::vector<FrontEnd> front_ends_;
  std::vector<Channel> channels_;
  LoopEngine loop_;
  std::array<Descriptor, kNumChannels> shadow_{};
  std::array<bool, kNumChannels> running_{};
  std::array<uint64_t, kNumChannels> take_frame_{};
  std::array<uint64_t, kNumChannels> refusing_until_{};  // earliest load of a start refused there
  std::array<int, kNumChannels> loaded_len_{};
  std::array<std::multimap<uint64_t, Control>, kNumChannels> control_{};
  std::map<std::pair<int, uint64_t>, uint64_t> merge_frames_;
  std::array<std::map<uint64_t, uint64_t>, kNumChannels> merge_to_dump_{};
  std::vector<FrontEnd> front_end_view_;
  std::array<std::multimap<uint64_t, std::pair<uint32_t, uint32_t>>, kNumBands> front_end_writes_{};
  bool latch_held_ = false;
  std::vector<uint64_t> track_resets_;  // completion cycles of tracking soft reset writes
  enum class DumpFate { kKept, kOptional, kDiscarded };
  DumpFate dump_fate(uint64_t read_stage) const;
  bool update_discarded(uint64_t dump_stage, uint64_t merge_stage) const;
  uint64_t epoch_start_reg_ = 0;
  uint64_t epoch_period_reg_ = 40000000;
  bool epoch_enable_reg_ = false;
  uint64_t pps_start_reg_ = 0;
  uint32_t pps_period_reg_ = 40000000;
  uint32_t pps_width_reg_ = 480000;
  uint32_t pps_ctrl_reg_ = 0;
};

}  // namespace olt_model
