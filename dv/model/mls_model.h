#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <string>
#include <tuple>
#include <vector>

namespace mls {

// BUILD PARAMETERS
struct Build {
  unsigned fft_points = 65536;
  unsigned channels = 32;
  unsigned sample_width = 4;
  unsigned code_chips = 10230;
  unsigned acc_width = 28;
};

// SAMPLE LEVELS
struct Sample {
  int i = 0;
  int q = 0;
  bool bad = true;
};

int code_to_level(unsigned code, unsigned width, unsigned format);
bool is_saturated(const Sample& sample, unsigned width);

// CARRIER TABLE
struct Carrier {
  int c;
  int s;
};

Carrier carrier_entry(uint32_t phase);
void wipe(const Sample& sample, uint32_t phase, int64_t& out_i, int64_t& out_q);

// PROGRAMMABLE LFSR
struct Lfsr {
  uint32_t taps = 0;
  uint32_t init = 0;
  uint32_t length = 0;  // short cycle K, 0 for none
  uint32_t state = 0;
  uint32_t count = 0;

  void reset();
  int chip() const { return static_cast<int>(state & 1u); }
  void step();
};

std::vector<uint8_t> lfsr_sequence(uint32_t taps, uint32_t init, uint32_t length, size_t chips);

// CHANNEL CODES AND SETTINGS
struct ChannelCode {
  std::vector<uint8_t> pilot;  // L1C primary bits
  std::vector<uint8_t> data;
  std::vector<uint8_t> secondary;
};

struct ChannelConfig {
  unsigned signal = 0;  // 0 L1C, 1 L2C, 2 E1
  unsigned band = 0;
  unsigned arm_s1 = 4;
  unsigned arm_s2 = 8;
  unsigned code_len = 0;
  unsigned dump_chips = 0;
  unsigned sec_len = 0;
  uint32_t cm_taps = 0;
  uint32_t cm_init = 0;
  uint32_t cl_taps = 0;
  uint32_t cl_init = 0;
  uint32_t cl_len = 0;
  bool auto_handover = false;
  unsigned paired = 0;  // L1C channel of an L2C handover target
};

// ACQUISITION JOB
struct AcqJob {
  unsigned id = 0;
  unsigned channel = 0;
  unsigned band = 0;
  unsigned signal = 0;  // 0 pilot, 1 CM, 2 CL, 3 E1C
  bool half_bin = false;
  bool reuse = false;
  bool confirm = false;
  unsigned cap_shift = 0;
  uint32_t carr_word = 0;
  uint32_t code_rate = 0;
  uint32_t dwell = 0;
  uint64_t step = 0;  // 40 bits, points per sample x 2^32
  unsigned bin_count = 1;
  int bin_first = 0;
  unsigned thr_floor = 0;
  unsigned thr_second = 0;
  unsigned window = 0;
  unsigned confirm_m = 0;
  unsigned confirm_n = 0;
  unsigned confirm_thr = 0;
  uint32_t cl_chip = 0;  // word 8, CL jobs only

  std::array<uint32_t, 8> words() const;
  static AcqJob from_words(const std::array<uint32_t, 8>& words);
};

uint64_t grid_step(unsigned points, uint32_t dwell);

constexpr unsigned kSignalE1 = 2;
constexpr unsigned kJobE1c = 3;

// Code phase at the capture start of code point p, in 2^-32 chip. An E1C dwell holds two
// periods over the N points, so its points are 2 CODE_LEN / N chips wide.
unsigned __int128 code_point_phase(unsigned job_signal, unsigned code_point, unsigned code_len, unsigned points);

// FFT BUFFERS
struct Word {
  int i = 0;
  int q = 0;
};

struct Buffer {
  std::vector<Word> words;
  int exponent = 0;
};

int bit_length(uint64_t value);
int sat8(int64_t value);
int64_t round_shift(int64_t value, unsigned shift);

Buffer capture(const std::vector<Sample>& samples, const AcqJob& job, uint32_t half_bin_word,
               unsigned points, bool& bad);
Buffer replica(const AcqJob& job, const ChannelConfig& config, const ChannelCode& code,
               uint64_t tmboc_mask, unsigned points);
int replica_scale(uint32_t dwell, unsigned points);

struct Twiddle {
  int re;
  int im;
};

Twiddle twiddle(unsigned e);
void fft_forward(Buffer& buffer, uint64_t* saturated = nullptr);
unsigned digit_reverse(unsigned position, unsigned log2_points);

// One bin of the inverse search: the last pass outputs in stream order.
struct BinOutput {
  int exponent = 0;
  std::vector<Word> last_pass;  // position p holds lag digit_reverse(p)
};

BinOutput inverse_bin(const Buffer& spectrum, const Buffer& replica_spectrum, int bin,
                      uint64_t* saturated = nullptr);

// PEAK SEARCH
struct Entry {
  uint32_t power = 0;
  int exponent = 0;  // power exponent, 2 E
  unsigned lag = 0;
  int bin = 0;
};

int compare_power(uint64_t a, int ea, uint64_t b, int eb);

class PeakSearch {
 public:
  // An E1C search takes only the lags below N/2, and its window wraps modulo N/2.
  PeakSearch(unsigned points, unsigned window, bool half_lags = false);
  void bin_start(int bin, int block_exponent);
  void point(unsigned list, unsigned lag, const Word& word);
  void bin_end();
  std::vector<Entry> merge() const;
  const std::array<std::vector<Entry>, 4>& lists() const { return lists_; }
  uint64_t floor_sum() const { return floor_sum_; }
  int floor_exponent() const { return 2 * reference_; }

 private:
  bool within(unsigned a, unsigned b) const;
  void offer(std::vector<Entry>& list, const Entry& entry);

  unsigned points_;
  unsigned window_;
  unsigned span_;  // lags searched, N or N/2
  std::array<std::vector<Entry>, 4> lists_;
  bool first_bin_ = true;
  int reference_ = 0;
  int bin_ = 0;
  int block_exponent_ = 0;
  uint64_t bin_sum_ = 0;
  uint64_t floor_sum_ = 0;
};

struct AcqResult {
  unsigned id = 0;
  unsigned channel = 0;
  uint64_t start = 0;
  bool capture_bad = false;
  bool aborted = false;
  bool pass_floor = false;
  bool pass_second = false;
  uint64_t floor_sum = 0;
  int floor_exponent = 0;
  uint64_t saturated = 0;  // clamped components of the job's transforms
  std::vector<Entry> candidates;
  std::vector<unsigned> code_points;

  std::array<uint64_t, 16> record() const;
};

struct AcqRun {
  Buffer capture;
  Buffer replica;
  AcqResult result;
};

// Full job: capture (or the previous one), replica, transforms, bins and peak search.
AcqRun run_job(const std::vector<Sample>& dwell_samples, const Buffer* previous_capture,
               const AcqJob& job, const ChannelConfig& config, const ChannelCode& code,
               uint64_t tmboc_mask, uint32_t half_bin_word, unsigned points, uint64_t start);

std::string describe_record(const std::array<uint64_t, 16>& record);

// Result of a job aborted by the host, wherever the abort came: its id, its channel and the
// aborted flag, with every other field 0.
AcqResult aborted_result(const AcqJob& job);

// REGISTER BLOCK
struct RegResult {
  bool error = false;
  bool known = true;  // false when the model cannot predict the read data
  uint32_t data = 0;
};

class RegModel {
 public:
  explicit RegModel(const Build& build);
  void reset();
  RegResult read(uint16_t address);
  RegResult write(uint16_t address, uint32_t data, unsigned strobe);
  bool mapped(uint16_t address) const;
  unsigned queued() const { return static_cast<unsigned>(queue_.size()); }
  void job_taken();
  uint32_t params() const;

  std::deque<AcqJob> queue_;
  std::array<uint32_t, 8> staging_{};
  std::map<uint16_t, uint32_t> rw_;

 private:
  Build build_;
  bool dma_fresh_ = true;  // DMA window untouched since reset
};

// CORRELATOR LANE CHANNEL
struct Dump {
  uint64_t sample = 0;
  std::array<int64_t, 12> acc{};  // VE, E, P, L, VL, D; I then Q
  bool bad = false;       // front-end fault, parity or reload
  bool fe_fault = false;  // a bad sample of the band
  bool parity = false;
  bool reload = false;  // a code reload of the channel was pending
  bool saturated = false;
  uint32_t chip = 0;
  uint32_t epoch = 0;
};

struct ChannelState {
  int32_t carr_cycles = 0;
  uint32_t carr_frac = 0;
  uint32_t carr_rate = 0;
  uint32_t epoch = 0;
  uint32_t chip = 0;
  uint32_t code_frac = 0;
  uint32_t code_rate = 0;
  uint32_t sec_index = 0;
  bool sync = false;
  bool sec_invert = false;
  uint32_t cm_state = 0;  // L2C generator states of a load
  uint32_t cl_state = 0;
  uint32_t cl_count = 0;  // CL position of the CM chip floor(chip / 2)
  bool cl_history = false;  // CL chip before the current one is known
};

class LaneChannel {
 public:
  LaneChannel(const ChannelConfig& config, const ChannelCode& code, uint64_t tmboc_mask,
              unsigned acc_width);
  void load(const ChannelState& state);
  std::optional<Dump> process(const Sample& sample, uint64_t time);
  const ChannelState& state() const { return state_; }
  int arm_value(unsigned arm, const ChannelState& at) const;
  uint32_t arm_chip(unsigned arm, const ChannelState& at) const;  // L1C primary chip of the arm

 private:
  int arm_sixteenths(unsigned arm) const;
  int pilot_value(uint32_t chip, uint32_t frac) const;
  int e1_value(unsigned arm, uint32_t chip, uint32_t frac, const ChannelState& at) const;
  int composite_value(const ChannelState& at, int sixteenths, bool want_cl) const;
  uint32_t period() const;
  void accumulate(unsigned index, int64_t value);

  ChannelConfig config_;
  ChannelCode code_;
  std::vector<uint8_t> cm_;
  std::vector<uint8_t> cl_;
  uint64_t tmboc_mask_;
  unsigned acc_width_;
  ChannelState state_;
  Dump dump_;
  uint32_t boundary_chips_ = 0;  // chips since the last dump boundary
};

// L2C CODE POSITIONS
uint32_t lfsr_state_at(uint32_t taps, uint32_t init, uint32_t length, uint64_t position);
int64_t floor_div(int64_t value, int64_t divisor);
void apply_l2c_step(ChannelState& phase, const ChannelConfig& config, int sixteenths);
void advance_code(ChannelState& phase, const ChannelConfig& config, bool& carried);
void fill_generator_states(ChannelState& phase, const ChannelConfig& config);

// VERIFICATION CL STAGE
// Q at sample T is base + code_rate (T - reference) + offset 2^28, the carrier phase is
// carr_rate (T - reference).
struct ClStageSetup {
  ChannelConfig config;
  uint64_t reference = 0;
  unsigned __int128 base = 0;
  uint32_t code_rate = 0;
  int offset = 0;
  uint32_t carr_rate = 0;
  uint64_t start = 0;  // T_cl
  uint32_t dwell = 0;
  unsigned confirm_m = 0;
  unsigned confirm_n = 0;
  unsigned threshold = 0;
  uint32_t update_delay = 400;
};

struct ClStageResult {
  bool found = false;
  unsigned sweeps = 0;
  unsigned detections = 0;
  unsigned bad_sweeps = 0;
  unsigned cell = 0;
  unsigned candidate = 0;
  uint32_t detection_mask = 0;
  uint32_t bad_mask = 0;
  int64_t acc_i = 0;
  int64_t acc_q = 0;
  uint64_t apply = 0;
  ChannelState load;
  std::vector<uint64_t> powers;  // strongest cell power of every dwell
};

ClStageResult cl_stage(const ClStageSetup& setup, const std::function<Sample(uint64_t)>& sample_at);

// VERIFICATION CM STAGE
// One CM or CL candidate with eight cells half a composite chip apart. Dwell j uses
// rates[j mod 3], and the carrier phase at the first dwell is rates[0] (T_0 - reference).
struct CmStageSetup {
  ChannelConfig config;
  uint64_t reference = 0;
  unsigned __int128 base = 0;
  uint32_t code_rate = 0;
  std::array<uint32_t, 3> rates{};  // bins m - 1, m and m + 1
  uint64_t start = 0;  // T_0
  uint32_t dwell = 0;
  unsigned confirm_m = 0;
  unsigned confirm_n = 0;
  unsigned threshold = 0;
  unsigned signal = 1;  // 1 CM, 2 CL
  uint32_t cl_chip = 0;     // c0 of a CL job
  uint32_t code_point = 0;  // p of the candidate
  unsigned points = 0;      // N
  uint32_t update_delay = 400;
};

struct CmStageResult {
  bool confirmed = false;
  unsigned rounds = 0;
  unsigned detections = 0;
  unsigned bad_rounds = 0;
  unsigned cell = 0;
  bool lean = false;  // cell + 1 stronger than cell - 1 in the dwell of cell
  int bin_step = 0;
  uint32_t detection_mask = 0;
  uint32_t bad_mask = 0;
  int64_t acc_i = 0;
  int64_t acc_q = 0;
  uint64_t apply = 0;  // state load of a confirmed CL candidate
  ChannelState load;
};

// CL position z(n) of CM chip n for a CL job's candidate
uint32_t cl_job_position(const CmStageSetup& setup, uint64_t cm_chip);
CmStageResult cm_stage(const CmStageSetup& setup, const std::function<Sample(uint64_t)>& sample_at);
uint32_t cl_candidate(unsigned dwell, unsigned cell);

// LOOP ENGINE SETTINGS
struct LoopProfile {
  int32_t pll_k0 = 0;
  int32_t pll_k1 = 0;
  int32_t pll_k2 = 0;
  int32_t fll_k = 0;
  int32_t dll_k0 = 0;
  int32_t dll_k1 = 0;
  int32_t aid_ratio = 0;
  bool third_order = false;
};

struct LoopSettings {
  std::array<LoopProfile, 4> profiles{};
  int32_t lock_pli = 26214;
  int32_t loss_pli = 16384;
  uint32_t prompt_min = 0;
  unsigned lock_dumps = 20;
  unsigned loss_dumps = 20;
  unsigned cn0_window = 5;
  int32_t cn0_offset = 0;
  int32_t cn0_offset_e1 = 1019;
  uint32_t slip_thr = 0;
  unsigned coast_window = 50;
  unsigned return_dumps = 5;
  unsigned pullin_limit = 100;
  unsigned reacq_timeout = 500;
  unsigned reacq_attempts = 3;
  unsigned bump_limit = 0;
  unsigned sync_mismatch = 2;
  uint32_t update_delay = 400;
  unsigned handover_retry = 50;  // L1C dumps from a failed handover to its retry
};

// LOOP ARITHMETIC
int32_t sat32(int64_t value);
int32_t wrap32(int64_t value);
int64_t multiply_round(int64_t a, int64_t b, unsigned shift);
int32_t multiply_word(int64_t a, int64_t b, unsigned shift);
int64_t multiply_wide(int64_t a, int64_t b, unsigned shift);

struct Vectoring {
  int64_t magnitude = 0;  // raw, with the CORDIC gain
  int32_t angle = 0;
};

Vectoring cordic_vector(int32_t x, int32_t y, bool full_angle);
int32_t cordic_divide(int64_t numerator, int64_t divisor);
int64_t mitchell_log2(uint64_t value);

struct Discriminators {
  int32_t pll = 0;
  int32_t fll = 0;
  int32_t dll = 0;
  int32_t prompt = 0;  // m
  int32_t pli = 0;
};

// RECOVERY HELPERS
// Bump-jump counters of one channel. Returns the code step of a good TRACK dump in sixteenths.
struct BumpJump {
  unsigned early = 0;
  unsigned late = 0;
  void clear() { early = late = 0; }
  int update(int64_t very_early, int64_t prompt, int64_t very_late, unsigned limit);
};

void apply_code_step(ChannelState& phase, int sixteenths, const ChannelConfig& config);

// Secondary-code match of a window of 32 prompt signs, bit i the i-th oldest.
struct SyncMatch {
  bool unique = false;
  unsigned offset = 0;
  bool inverted = false;
  unsigned shift = 0;
  unsigned mismatches = 0;
};

SyncMatch match_secondary(uint32_t window, unsigned last_index, const std::vector<uint8_t>& table, unsigned length,
                          unsigned limit);

// Reacquisition request of the loop engine: the dump's channel and phase after it, stated at
// the dump sample plus one.
struct ReacqRequest {
  unsigned channel = 0;
  uint64_t sample = 0;
  ChannelState phase;
};

struct ReacqSettings {
  uint32_t dwell = 163680;
  uint32_t dwell_e1 = 65472;
  uint32_t step = 13120;
  unsigned m = 2;
  unsigned n = 3;
  unsigned threshold = 0x80;  // Q4.4
  uint32_t update_delay = 400;
  uint32_t start_lead = 16;
};

struct ReacqOutcome {
  std::array<uint64_t, 16> event{};
  bool found = false;
  uint64_t apply = 0;
  uint64_t end = 0;  // last sample of the last dwell, the fine dwell of a found estimate
  uint64_t fine_start = 0;  // T_f
  unsigned fine_cell = 0;
  int offset = 0;  // sixteenths of a chip of the loaded cell
  ChannelState load;
};

// L1C pilot reacquisition task started at the reported first dwell sample. The last round
// is taken as decided in the sample after its last dwell, which sets T_m of the fine dwell.
class SampleSource {
 public:
  virtual ~SampleSource() = default;
  virtual Sample at(uint64_t time) const = 0;
};

ReacqOutcome run_reacq(const ReacqRequest& request, const ReacqSettings& settings, const ChannelConfig& config,
                       const ChannelCode& code, uint64_t tmboc_mask, uint64_t first_dwell, const SampleSource& source);

// VERIFICATION PILOT STAGE
// One L1C pilot candidate on eight cells cell_step sixteenths of a chip apart. Q at sample T
// is base + code_rate (T - reference) + d 2^28, and the carrier phase is carrier +
// rate (T - reference). Dwell j uses rates[j mod 3].
struct PilotStageSetup {
  ChannelConfig config;
  uint64_t reference = 0;
  unsigned __int128 base = 0;
  uint64_t carrier = 0;  // 2^-32 cycle, at the reference
  uint32_t code_rate = 0;
  std::array<uint32_t, 3> rates{};  // bins m - 1, m and m + 1
  int cell_step = 1;                // 1 for a confirmation, 4 for a reacquisition
  bool e1 = false;                  // E1C replica and E1 threshold
  uint64_t start = 0;               // T_0
  uint32_t dwell = 0;
  unsigned confirm_m = 0;
  unsigned confirm_n = 0;
  unsigned threshold = 0;
  uint32_t update_delay = 400;

  unsigned __int128 phase(uint64_t time, int sixteenths) const;
  uint64_t carrier_at(uint32_t rate, uint64_t time) const;
  ChannelState state_at(uint64_t time, int sixteenths, uint32_t rate) const;
  int offset(unsigned cell) const;
};

struct PilotStageResult {
  bool confirmed = false;
  unsigned rounds = 0;
  unsigned detections = 0;
  unsigned bad_rounds = 0;
  unsigned cell = 0;
  int bin_step = 0;
  uint32_t detection_mask = 0;
  uint32_t bad_mask = 0;
  int64_t acc_i = 0;
  int64_t acc_q = 0;
  uint64_t end = 0;    // last sample of the last dwell
  uint64_t apply = 0;  // state load of a confirmed candidate
  ChannelState load;
};

PilotStageResult pilot_stage(const PilotStageSetup& setup, const ChannelCode& code, uint64_t tmboc_mask,
                             const std::function<Sample(uint64_t)>& sample_at);
PilotStageSetup confirm_setup(const AcqJob& job, const ChannelConfig& config, unsigned points, uint64_t capture_start,
                              unsigned code_point, int bin, uint32_t half_bin_word = 13120);
// E1 replica of the pilot arm and the verification cells: -c (3 sc_a - sc_b) / 2
int e1_pilot_value(bool code_bit, uint32_t frac);
PilotStageSetup reacq_setup(const ReacqRequest& request, const ReacqSettings& settings, const ChannelConfig& config);

// PARITY OF VERIFICATION READS
// A bad word ends the attempt that reads it. read is set when an attempt from T_0 that runs
// up to the end sample reads the word, and latest is the sample by which it must be read.
struct WordRead {
  bool read = false;
  bool start_word = false;  // read before T_0
  uint64_t latest = 0;
};

WordRead first_read(const PilotStageSetup& setup, uint64_t start, uint64_t end, unsigned word);
// First sample at or after from that starts a code period at d = 0
uint64_t period_start(const PilotStageSetup& setup, uint64_t from);

// TRACKING CHAIN
struct TrackStart {
  uint32_t carr_rate = 0;
  uint32_t code_rate = 0;
  uint32_t chip = 0;
  uint32_t code_frac = 0;
  uint32_t epoch = 0;
  uint32_t carr_frac = 0;
  uint32_t cl_count = 0;  // L2C only
};

// Source of a state load. Every kind changes the loop engine's channel at the lane's applied
// report.
enum class LoadKind { kStart, kConfirm, kHandover, kReacq };

using CorrRecord = std::array<uint64_t, 16>;
using MeasRecord = std::array<uint64_t, 8>;
using EventRecord = std::array<uint64_t, 16>;

EventRecord confirm_event(const AcqJob& job, unsigned rank, unsigned code_point, const PilotStageResult& result,
                          uint64_t start);
// EV_PARITY of a verification read, argument 0 = 1 and argument 1 = the word
EventRecord verify_parity_event(unsigned channel, uint64_t sample, unsigned word);
// EV_CONFIRM and EV_REACQ_DONE of a task ended by a code fault (argument 0 bit 15)
EventRecord code_fault_confirm(const AcqJob& job, unsigned rank, unsigned code_point, uint64_t sample);
EventRecord code_fault_reacq(unsigned channel, uint64_t sample);

class TrackModel {
 public:
  TrackModel(const Build& build, uint64_t tmboc_mask, const LoopSettings& settings);
  ~TrackModel();
  void add_channel(unsigned channel, const ChannelConfig& config, const ChannelCode& code, unsigned profile);
  // A start command served with the given stamp.
  void start(unsigned channel, uint64_t stamp, const TrackStart& start);
  // A state load from the verification unit, served before sample T and posted with its own
  // apply sample. A load that the lane refuses passes refused_at, the T of the lane's report.
  void load(unsigned channel, uint64_t apply, const ChannelState& phase, LoadKind kind = LoadKind::kConfirm,
            uint64_t refused_at = 0);
  // End of a handover task of the target, reported before sample T.
  void handover_end(unsigned target, bool loaded);
  // A shadow set committed with the given stamp. Without a profile the set keeps the
  // channel's loop profile.
  void commit(unsigned channel, uint64_t stamp, const ChannelConfig& config);
  void commit(unsigned channel, uint64_t stamp, const ChannelConfig& config, unsigned profile);
  // A code loaded into the memory of an IDLE channel, before sample T.
  void set_code(unsigned channel, const ChannelCode& code);
  void set_snapshots(uint64_t epoch, uint32_t period);
  // UPDATE_DELAY written before sample T, for the dumps of T on.
  void set_update_delay(uint32_t delay) { settings_.update_delay = delay; }
  // Parity and reload flags that the lane reports for a dump after a parity error. The
  // front-end fault comes from the model's own samples.
  void mark_dump(unsigned channel, uint64_t sample, bool parity, bool reload = false) {
    marked_dumps_.emplace(channel, std::make_tuple(sample, parity, reload));
  }
  // A word of the channel's primary code that holds a parity error. Its first read, in the
  // sample whose advance moves the prompt into the word before it, sets the parity flag of the
  // integration that holds that sample and the reload flag from the next sample on. With
  // reported set the reload stays pending up to the report given to reload_done, otherwise
  // the reload flags of later dumps come from mark_dump. With reported set the bad copy also
  // stays in the window up to sample T + 1 of the report, and every sample whose arms use a
  // chip of it reads that chip as zero and sets the parity flag. Sample T + 1 still uses the
  // bad copy because the model takes the slot's pass of T to come before the report's cycle.
  void corrupt_word(unsigned channel, unsigned word, bool reported = false);
  // A word with a parity error that the reloads never rewrite. It is read when it enters the
  // window and again in the sample after each reload report while it stays there, and the
  // model flags the reload from the sample after each read up to the report.
  void stick_word(unsigned channel, unsigned word);
  // A reload asked for by a verification task whose read found a parity error in sample T,
  // called before sample T + 1. The dumps carry the reload flag from there up to the report.
  void reload_requested(unsigned channel);
  // A failed reload report of the channel, served in sample T.
  void reload_failed(unsigned channel, uint64_t time);
  // A successful reload report of the channel, served in sample T. It arms the parity check
  // and, when the check was not armed, takes T as the reload sample. A report that finds
  // RELOAD_LIMIT reloads since the code was last clean for an epoch enters ERROR instead.
  void reload_done(unsigned channel, uint64_t time);
  // A stop command served with the given stamp, after the lane's updates of that sample.
  void stop(unsigned channel, uint64_t stamp);
  // Loop settings written before sample T, for the dumps of T on.
  void set_settings(const LoopSettings& settings) { settings_ = settings; }
  // Sample T of both bands.
  void step(const Sample& l1, const Sample& l2, uint64_t time);

  std::vector<CorrRecord> corr_records;
  std::vector<MeasRecord> meas_records;
  std::vector<EventRecord> events;
  unsigned requests = 0;  // reacquisition requests raised
  unsigned cmd_drops = 0;  // state loads dropped by the loop engine
  unsigned refusals = 0;   // state loads refused by the lane
  std::vector<ReacqRequest> request_log;
  unsigned state(unsigned channel) const;
  struct Bump {
    unsigned channel;
    uint64_t sample;  // dump that posted the step
    int step;
  };
  std::vector<Bump> bumps;
  struct Handover {
    unsigned target;
    uint64_t sample;  // estimate sample, one after the dump of the paired channel
    ChannelState estimate;
    bool abort;  // an abort of the target rather than a request
    bool retry = false;
  };
  std::vector<Handover> handovers;

 private:
  struct Channel;
  void snapshot(uint64_t time);
  void serve_dump(unsigned index, const Dump& dump, const ChannelConfig& set, unsigned profile);
  void handover_requests(unsigned index, unsigned before, uint64_t sample, unsigned signal);
  void engine_load(unsigned channel, uint64_t apply, const ChannelState& phase, LoadKind kind);
  void serve_stop(unsigned channel, uint64_t stamp);
  void enter_error(unsigned channel, uint64_t sample);
  void report_error(unsigned channel, uint64_t time, unsigned cause);

  Build build_;
  uint64_t tmboc_mask_;
  LoopSettings settings_;
  std::vector<std::unique_ptr<Channel>> channels_;
  struct Commit {
    unsigned channel;
    uint64_t stamp;
    ChannelConfig config;
    std::optional<unsigned> profile;
  };
  std::vector<Commit> commits_;
  std::multimap<uint64_t, unsigned> stops_;  // stamp and channel
  std::multimap<unsigned, std::tuple<uint64_t, bool, bool>> marked_dumps_;
  bool snap_enable_ = false;
  uint64_t snap_next_ = 0;
  uint32_t snap_period_ = 0;
  uint32_t snap_number_ = 0;
};

}  // namespace mls
