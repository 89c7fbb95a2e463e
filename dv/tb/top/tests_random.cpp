#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <type_traits>
#include <unistd.h>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

constexpr uint64_t kTmboc = 0x20000051u;
constexpr uint32_t kHalfBin = 13120;
constexpr uint32_t kHalfBinE1 = 16400;
constexpr uint16_t kJobWord8 = 0x234;
constexpr uint64_t kOtherImage = 0x0000'0000'9000'0000ull;
constexpr uint64_t kStreamSamples = 3'000'000;
constexpr unsigned kTrackChannel = 2;
constexpr unsigned kSpareChannel = 3;
constexpr uint32_t kUpdateDelay = 400;
constexpr uint32_t kDumpSamples = 4092;  // 1,023 chips at a quarter chip per sample
constexpr unsigned kDumpsRunning = 10;   // enough to reach TRACK from a start on the signal
constexpr uint32_t kSettled = 1600;      // samples after a dump that STATE is compared
constexpr uint32_t kCodeOffset = 0x20000000u;  // largest start error, 1/8 chip
constexpr uint32_t kLoadedSamples = 16000;  // tracking after a confirmed load
constexpr uint32_t kSnapPeriod = 16368;
constexpr uint16_t kSnapEpochLo = 0x040;
constexpr uint16_t kSnapEpochHi = 0x044;
constexpr uint16_t kSnapPeriodRegister = 0x048;
constexpr uint16_t kSnapCtrl = 0x04C;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kStartCl = 0x58;
constexpr unsigned kEventConfirm = 0x02;

unsigned flags_of(const std::vector<uint64_t>& record) { return (record[0] >> 32) & 0xFFu; }
uint32_t argument_of(const std::vector<uint64_t>& record, unsigned index) {
  return static_cast<uint32_t>(record[2 + index / 2] >> (32 * (index % 2)));
}
bool loop_event(unsigned code) {
  return code == 0x03 || code == 0x04 || code == 0x05 || code == 0x06 || code == 0x07 || code == 0x08 ||
         code == 0x09 || code == 0x10 || code == 0x11 || code == 0x12 || code == 0x13 || code == 0x16;
}

// BAND STREAMS
// Each band repeats the samples of one scenario, so the model knows every sample by index. Both
// files hold a whole number of code periods and carrier cycles, so a channel keeps its lock across
// the join (the code moves by about 0.1 chip there).
struct Band {
  mls::Scenario scenario;
  std::vector<mls::Sample> levels;
  uint64_t gap_end = 0;
  uint64_t length = 0;
  unsigned format = 0;

  mls::Sample at(uint64_t time) const { return levels[(time - gap_end) % levels.size()]; }
};

struct Expected {
  unsigned code = 0;
  unsigned channel = 0;
  uint32_t argument = 0;
  bool any_argument = false;
};

// Confirmation task that a job's result is expected to start
struct Task {
  mls::AcqJob job;
  std::vector<uint64_t> result;
  unsigned candidates = 0;
  unsigned next_rank = 0;
};

// Write to a frozen shadow set, judged once the model knows the channel's dumps
struct FrozenWrite {
  uint64_t stamp = 0;  // of the commit
  uint64_t after = 0;  // T read after the write
  unsigned resp = 0;
};

struct Pending {
  mls::AcqJob job;
  mls::ChannelCode code;
};

// Seeds the E1C draws from a copy of the harness's generator, which it leaves where it was.
// CFG word of a channel set, with signal bit 1 in bit 19
uint32_t cfg_of(const mls::ChannelConfig& config) {
  return (config.signal & 1u) | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6 | (config.signal >> 1) << 19;
}

// Seeds the E1 channel draws from a copy of the harness's generator, apart from the E1C draws.
uint32_t e1_track_seed(const Harness& h) {
  std::mt19937_64 copy = h.random;
  return static_cast<uint32_t>(copy()) ^ 0xE1E1u;
}

uint32_t e1c_seed(const Harness& h) {
  std::mt19937_64 copy = h.random;
  return static_cast<uint32_t>(copy() >> 32) ^ 0xE1C0u;
}

class Mix {
 public:
  Mix(Harness& h, bool fast) : h_(h), fast_(fast), e1c_random_(e1c_seed(h)), e1_random_(e1_track_seed(h)) {}
  virtual ~Mix() = default;
  void run();
  // The L1 band carries an E1 satellite beside the L1C one, and host starts draw E1 channels.
  void draw_e1_channels() { e1_mode_ = true; }

 protected:
  void open_bands();
  void setup_channels();
  mls::AcqJob draw_job(unsigned signal);
  bool draw_e1c(mls::AcqJob& job);
  void draw_confirm(mls::AcqJob& job, bool real);
  unsigned push(const mls::AcqJob& job);
  void load(unsigned channel, const mls::ChannelCode* code, uint64_t base, unsigned expect_reason);
  void failed_load(unsigned channel);
  virtual void process(const std::vector<uint64_t>& record);
  void drain();
  void check_result(const std::vector<uint64_t>& record);
  void check_confirm(const std::vector<uint64_t>& record);
  void settle(const std::string& when);
  void job_round(unsigned number, int reset_domain);
  void track_step();
  void configure_track_channel(bool l2c);
  bool draw_e1_start();
  void configure_e1_channel(bool e1);
  mls::TrackStart e1_truth(uint64_t apply) const;
  mls::TrackStart truth(bool l2c, uint64_t apply) const;
  bool check_track_state();
  uint64_t stamped_write(uint16_t address, uint32_t data);
  void stop_channel(unsigned channel);
  void quiet_phase();
  void refuse_fast_job();
  void overflow_ring();
  void ring_write_error();
  void reset_core();
  void reset_band(unsigned band);
  void at(uint64_t time, std::function<void()> action) { actions_.emplace(time, std::move(action)); }
  virtual void advance_model(uint64_t until);
  void compare_model(const std::string& when);

  Harness& h_;
  bool fast_ = false;  // replica rates up to one chip per sample
  std::mt19937 e1c_random_;  // E1C draws, apart from the harness's sequence
  std::mt19937 e1_random_;   // E1 channel draws, apart from the harness's sequence
  bool e1_mode_ = false;
  bool track_e1_ = false;
  unsigned starts_e1_ = 0;
  mls::Scenario e1_scenario_;  // E1 satellite of the L1 band
  mls::ChannelCode l1c_code_;
  Band bands_[2];
  mls::ChannelConfig config_[4];
  mls::ChannelCode code_[4];
  Ring events_;
  Ring corr_;
  Ring meas_;
  std::deque<Pending> pending_;
  std::deque<Expected> loads_;
  unsigned next_id_ = 1;
  unsigned dropped_ = 0;  // load events that the model says the ring dropped
  uint32_t drops_base_ = 0;
  bool held_ = false;
  uint64_t hold_end_ = 0;
  int fe_band_ = -1;  // band reset in this round, whose front-end events are allowed
  unsigned checked_ = 0;

  // Capture reuse
  bool have_capture_ = false;  // an accepted job has captured since the last reset
  mls::AcqJob last_job_;
  mls::Buffer last_capture_;
  uint64_t last_start_ = 0;
  unsigned reused_ = 0;

  // Confirmation
  std::map<unsigned, std::deque<Task>> tasks_;
  std::map<unsigned, uint64_t> loaded_;  // channel and apply sample of a confirmed load
  bool confirm_drawn_[2] = {false, false};
  unsigned confirms_ = 0;
  unsigned confirmed_ = 0;

  // Tracking model
  mls::LoopSettings settings_ = track_settings();
  FrameClock clock_;
  std::unique_ptr<mls::TrackModel> model_;
  uint64_t model_time_ = 0;
  std::multimap<uint64_t, std::function<void()>> actions_;
  std::vector<std::vector<uint64_t>> seen_corr_;
  std::vector<std::vector<uint64_t>> seen_meas_;
  std::vector<std::vector<uint64_t>> seen_loop_;
  std::vector<FrozenWrite> frozen_;
  unsigned master_errors_ = 0;

  // Host start and stop of the tracking channel
  enum class Track { kIdle, kStarted, kCommitted, kDone };
  Track track_ = Track::kIdle;
  bool track_l2c_ = false;
  unsigned starts_l2c_ = 0;
  uint64_t apply_ = 0;
  uint64_t stop_at_ = 0;
  uint64_t commit_at_ = 0;
  bool commit_pending_ = false;
  bool state_checked_ = false;
  unsigned track_states_ = 0;  // STATE compared while the model is in TRACK
};

void Mix::open_bands() {
  const char* names[2] = {e1_mode_ ? "e1_track_random/sat0" : "random_l1c", "random_l2c"};
  if (e1_mode_) e1_scenario_ = mls::load_scenario(case_folder("e1_track_random/sat1"));
  unsigned ctrl = 0;
  uint64_t longest = 0;
  for (unsigned b = 0; b < 2; b++) {
    Band& band = bands_[b];
    const std::string folder = case_folder(names[b]);
    band.scenario = mls::load_scenario(folder);
    h_.expect_eq(band.scenario.config.band, b, "scenario band");
    const unsigned width = static_cast<unsigned>(band.scenario.value("width"));
    band.format = static_cast<unsigned>(band.scenario.value("format"));
    h_.expect_eq(width, h_.build.sample_width, "scenario sample width matches the build");
    for (const auto& raw : band.scenario.samples) band.levels.push_back(mls::to_level(raw, width, band.format));

    // Repeated sample file
    std::ifstream file(folder + "/samples.bin", std::ios::binary);
    const std::vector<char> bytes((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
    h_.expect(bytes.size() == 2 * band.levels.size(), "sample file holds the scenario's samples");
    const uint64_t repeats = kStreamSamples / band.levels.size() + 1;
    band.length = repeats * band.levels.size();
    const std::string path = std::string(CASES_OUT) + "/random_mix_" + std::to_string(getpid()) + "_" +
                             std::to_string(b) + ".bin";
    {
      std::ofstream out(path, std::ios::binary);
      for (uint64_t k = 0; k < repeats; k++) out.write(bytes.data(), static_cast<std::streamsize>(bytes.size()));
    }
    h_.fe[b].load_file(path);
    std::remove(path.c_str());
    const uint64_t lead_in = 300 + h_.random() % 64;
    longest = std::max(longest, lead_in);
    h_.fe[b].set_lead_in(lead_in);
    ctrl |= (1u << b) | (band.format << (2 + b));
  }
  h_.lite_write_ok(kCtrl, ctrl);
  h_.cycles(22 * (longest + 200));
  for (unsigned b = 0; b < 2; b++) {
    h_.expect((h_.lite_read_ok(kStatus) >> b) & 1u, "band primed");
    bands_[b].gap_end = uint64_t{h_.lite_read_ok(fe_register(b, 0x14))} << 32 | h_.lite_read_ok(fe_register(b, 0x10));
    h_.expect(bands_[b].gap_end != 0, "GAP_END reports the first stream sample");
    h_.lite_write_ok(fe_register(b, 0x18), 0x7);
  }
}

// Channel 0 is the L1C pilot job channel, 1 the L2C job channel, 2 is started and stopped by the
// host on either band, and 3 takes shadow sets and failed loads while IDLE.
void Mix::setup_channels() {
  config_[0] = bands_[0].scenario.config;
  config_[1] = bands_[1].scenario.config;
  config_[kTrackChannel] = bands_[0].scenario.config;
  config_[kTrackChannel].sec_len = 0;
  config_[kSpareChannel] = bands_[0].scenario.config;
  for (unsigned c = 0; c < 4; c++) {
    config_[c].dump_chips = config_[c].code_len;
    program_channel(h_, c, config_[c]);
  }
  code_[0] = bands_[0].scenario.code;
  code_[kTrackChannel] = bands_[0].scenario.code;
  code_[1] = bands_[1].scenario.code;
  code_[kSpareChannel] = bands_[0].scenario.code;

  // Rings and loop
  ring_program(h_, events_, 2, kEventRingBase, 2 + h_.random() % 4);
  ring_program(h_, corr_, 1, kCorrRingBase, 8);
  ring_program(h_, meas_, 0, kMeasRingBase, 8);
  drops_base_ = h_.lite_read_ok(ring_register(2, kRingDrops));
  program_loop(h_, settings_);
  h_.lite_write_ok(kCoastCtrl, settings_.coast_window | settings_.return_dumps << 16);
  load(0, &code_[0], kImageBase, 0);
  load(kTrackChannel, &code_[kTrackChannel], kImageBase, 0);
  std::printf("event ring of %u records\n", 1u << events_.log2_records);

  // Model and snapshots
  calibrate(h_, clock_);
  model_ = std::make_unique<mls::TrackModel>(h_.build, kTmboc, settings_);
  for (unsigned c = 0; c < 4; c++) model_->add_channel(c, config_[c], code_[c], 0);
  model_time_ = h_.read_time();
  const uint64_t epoch = model_time_ + 2000;
  h_.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(epoch));
  h_.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(epoch >> 32));
  h_.lite_write_ok(kSnapPeriodRegister, kSnapPeriod);
  h_.lite_write_ok(kSnapCtrl, 1);
  model_->set_snapshots(epoch, kSnapPeriod);
}

// TRACKING MODEL
// Host commands and confirmed loads are handed to the model in time order, before the sample
// that serves them.
void Mix::advance_model(uint64_t until) {
  for (; model_time_ <= until; model_time_++) {
    while (!actions_.empty() && actions_.begin()->first <= model_time_) {
      auto action = std::move(actions_.begin()->second);
      actions_.erase(actions_.begin());
      action();
    }
    model_->step(bands_[0].at(model_time_), bands_[1].at(model_time_), model_time_);
  }
}

void Mix::compare_model(const std::string& when) {
  h_.cycles(22 * 200);
  drain();
  for (auto& record : ring_drain(h_, corr_)) seen_corr_.push_back(record);
  for (auto& record : ring_drain(h_, meas_)) seen_meas_.push_back(record);
  const uint64_t last = h_.read_time();
  advance_model(last);
  const mls::TrackModel& model = *model_;

  size_t corr = 0;
  size_t meas = 0;
  size_t loop = 0;
  for (const auto& record : model.corr_records) corr += record[1] + 50 < last;
  for (const auto& record : model.meas_records) meas += record[1] + 50 < last;
  for (const auto& record : model.events) loop += record[1] + 50 < last;
  std::printf("%s: correlator records %zu seen, %zu expected; measurement records %zu, %zu; loop events %zu, %zu\n",
              when.c_str(), seen_corr_.size(), corr, seen_meas_.size(), meas, seen_loop_.size(), loop);
  h_.expect(seen_corr_.size() >= corr, "every dump of the model has a correlator record " + when);
  h_.expect(seen_meas_.size() >= meas && meas > 0, "every snapshot of the model has its measurement records " + when);
  h_.expect(seen_loop_.size() >= loop, "every loop-engine event of the model is seen " + when);
  compare_records(h_, seen_corr_, model.corr_records, "correlator record");
  compare_records(h_, seen_meas_, model.meas_records, "measurement record");
  compare_records(h_, seen_loop_, model.events, "loop-engine event");
  for (unsigned c = 0; c < 4; c++) {
    h_.expect_eq(h_.lite_read_ok(channel_register(c, kChannelState)), model.state(c),
                 "channel " + std::to_string(c) + " STATE equal to the model's " + when);
  }

  // A write to the frozen set may land after the dump that applies the set
  for (const FrozenWrite& write : frozen_) {
    bool applied = false;
    for (const auto& record : model.corr_records) {
      const unsigned channel = (record[0] >> 8) & 0xFFu;
      applied = applied || (channel == kTrackChannel && record[1] > write.stamp && record[1] <= write.after);
    }
    if (!applied) h_.expect_eq(write.resp, 2, "a write to a frozen shadow set answers SLVERR");
    std::printf("write to the frozen set of commit %llu answered %u%s\n", static_cast<unsigned long long>(write.stamp),
                write.resp, applied ? ", after a dump that may have applied it" : "");
  }
  frozen_.clear();
}

uint64_t Mix::stamped_write(uint16_t address, uint32_t data) {
  const uint64_t stamp = h_.read_time() + 12;
  if (!write_in_sample(h_, clock_, stamp, address, data)) {
    std::printf("write 0x%04x answered after sample %llu\n", address, static_cast<unsigned long long>(stamp));
  }
  return stamp;
}

void Mix::stop_channel(unsigned channel) {
  const uint64_t stamp = stamped_write(channel_register(channel, kChannelCmd), 1);
  at(stamp, [this, channel, stamp]() { model_->stop(channel, stamp); });
  uint32_t seen = 1;
  for (unsigned k = 0; k < 16 && seen != 0; k++) seen = h_.lite_read_ok(channel_register(channel, kChannelState));
  h_.expect_eq(seen, 0, "a stopped channel is IDLE");
  std::printf("channel %u stopped at stamp %llu\n", channel, static_cast<unsigned long long>(stamp));
}

// JOBS
mls::AcqJob Mix::draw_job(unsigned signal) {
  const unsigned band = signal == 0 ? 0 : 1;
  const Band& stream = bands_[band];
  const double period = signal == 0 ? stream.scenario.config.code_len : 2.0 * stream.scenario.config.code_len;
  mls::AcqJob job;
  job.id = next_id_++ & 0xFFu;
  job.channel = band;
  job.band = band;
  job.signal = signal;
  job.half_bin = h_.random() % 4 == 0;
  job.cap_shift = h_.random() % 5;
  // Fewer samples than points is the fill case of the grid. Without fast_ the replica has at
  // least two samples per chip, with it up to the limit of 3/4 chip per sample.
  const bool fill = signal == 0 && h_.random() % 4 == 0;
  const uint32_t least = static_cast<uint32_t>(fast_ ? std::ceil(period * 4 / 3) : 2 * period);
  if (fill && fast_) {
    job.dwell = 600 + h_.random() % 400;
    job.code_rate = 0xB0000000u + static_cast<uint32_t>(h_.random() % 0x10000001u);
  } else if (fill) {
    job.dwell = 600 + h_.random() % 400;
    job.code_rate = 0x40000000u + static_cast<uint32_t>(h_.random() % 0x40000000u);
  } else {
    job.dwell = least + h_.random() % 2400;
    job.code_rate = static_cast<uint32_t>(std::llround(period / job.dwell * 4294967296.0));
  }
  job.step = mls::grid_step(h_.build.fft_points, job.dwell);
  const double offset = (static_cast<int>(h_.random() % 5) - 2 + (h_.random() % 100) / 100.0) / job.dwell;
  const double centre = stream.scenario.value("doppler_cycles_per_sample") + offset;
  job.carr_word = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre * 4294967296.0)));
  job.bin_count = 1 + h_.random() % 4;
  job.bin_first = -static_cast<int>(job.bin_count / 2) - static_cast<int>(h_.random() % 2);
  job.thr_floor = 0x0400 + h_.random() % 0x0C00;
  job.thr_second = 0x0100 + h_.random() % 0x0200;
  job.window = 1 + h_.random() % 16;
  if (signal == 2) job.cl_chip = static_cast<uint32_t>(h_.random() % stream.scenario.config.cl_len);
  return job;
}

// A real confirmation takes one or two rounds a candidate to bound its dwells, and its low
// threshold lets noise candidates confirm too, so that most tasks end in a load. A bad setting
// runs no dwell.
void Mix::draw_confirm(mls::AcqJob& job, bool real) {
  job.confirm = true;
  job.confirm_thr = real ? 0x08 + h_.random() % 0x28 : h_.random() % 0x100;
  if (real) {
    job.confirm_m = 1;
    job.confirm_n = 1 + h_.random() % 2;
  } else if (h_.random() % 2) {
    job.confirm_m = 0;
    job.confirm_n = h_.random() % 16;
  } else {
    job.confirm_m = 2 + h_.random() % 14;
    job.confirm_n = h_.random() % job.confirm_m;
  }
}

// An E1C job on the pilot channel's code, with two code periods in the dwell and no
// confirmation, because the channel is an L1C channel.
bool Mix::draw_e1c(mls::AcqJob& job) {
  if (job.signal != 0 || job.reuse || e1c_random_() % 3 != 0) return false;
  const double chips = 2.0 * config_[0].code_len;
  job.signal = mls::kJobE1c;
  job.confirm = false;
  job.confirm_m = 0;
  job.confirm_n = 0;
  job.confirm_thr = 0;
  job.dwell = static_cast<uint32_t>(2 * chips) + e1c_random_() % 2400;
  job.code_rate = static_cast<uint32_t>(std::llround(chips / job.dwell * 4294967296.0));
  job.step = mls::grid_step(h_.build.fft_points, job.dwell);
  job.window = 1 + e1c_random_() % 16;
  std::printf("job %u drawn as E1C\n", job.id);
  return true;
}

unsigned Mix::push(const mls::AcqJob& job) {
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h_.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
  if (job.signal == 2) h_.lite_write_ok(kJobWord8, job.cl_chip);
  const unsigned resp = h_.lite_write(kJobPush, 1);
  h_.expect(resp == 0 || resp == 2, "JOB_PUSH answers OKAY or SLVERR");
  if (resp == 0) {
    pending_.push_back(Pending{job, code_[job.channel]});
    last_job_ = job;
    have_capture_ = true;
  }
  return resp;
}

// CODE LOADS
// A reason of 0 expects the load to be accepted.
void Mix::load(unsigned channel, const mls::ChannelCode* code, uint64_t base, unsigned expect_reason) {
  if (code) write_image(h_, base, *code);
  const uint32_t status = start_load(h_, base, primary_words(h_), channel);
  const std::string what = "load into channel " + std::to_string(channel);
  if (expect_reason == 0) {
    h_.expect_eq(status & 0xEu, 0x2u, what + ": LOAD_STATUS done");
    loads_.push_back(Expected{kEventLoadDone, channel, primary_words(h_)});
  } else {
    h_.expect_eq(status & 0xEu, 0x8u, what + ": LOAD_STATUS refused");
    h_.expect((h_.lite_read_ok(kErrStatus) >> 2) & 1u, what + ": ERR_STATUS load refused");
    h_.lite_write_ok(kErrStatus, 0x4);
    loads_.push_back(Expected{kEventLoadRefused, channel, expect_reason});
  }
}

// A load that meets an error response on one beat of its image
void Mix::failed_load(unsigned channel) {
  const uint64_t beat = kOtherImage + 8 * (h_.random() % (primary_words(h_) + 32));
  const bool decode = h_.random() % 2;
  (decode ? h_.memory.decode_beats : h_.memory.error_beats).insert(beat);
  const uint32_t status = start_load(h_, kOtherImage, primary_words(h_), channel);
  h_.memory.decode_beats.clear();
  h_.memory.error_beats.clear();
  const std::string what = "load into channel " + std::to_string(channel) + " with " + (decode ? "DECERR" : "SLVERR");
  h_.expect_eq(status & 0xEu, 0x4u, what + ": LOAD_STATUS AXI error");
  h_.expect((h_.lite_read_ok(kErrStatus) >> 1) & 1u, what + ": ERR_STATUS code read error");
  h_.lite_write_ok(kErrStatus, 0x2);
  loads_.push_back(Expected{kEventLoadError, channel, 0, true});
  master_errors_++;
  std::printf("%s on image word %llu\n", what.c_str(), static_cast<unsigned long long>((beat - kOtherImage) / 8));
}

// EVENTS
void Mix::process(const std::vector<uint64_t>& record) {
  const unsigned code = (record[0] >> 16) & 0xFFu;
  const unsigned channel = (record[0] >> 8) & 0xFFu;
  const uint32_t argument = static_cast<uint32_t>(record[2]);
  if (code == kEventAcqResult) {
    check_result(record);
    return;
  }
  if (code == kEventConfirm) {
    check_confirm(record);
    return;
  }
  if (loop_event(code)) {
    seen_loop_.push_back(record);
    return;
  }
  if (code == kEventLoadDone || code == kEventLoadRefused || code == kEventLoadError) {
    // Load events of the drop buffer may be missing only where the ring had no room.
    while (!loads_.empty()) {
      const Expected head = loads_.front();
      loads_.pop_front();
      const bool same = head.code == code && (head.any_argument || head.argument == argument) &&
                        (head.argument == 3 || head.channel == channel);
      if (same) return;
      dropped_++;
    }
    h_.expect(false, "load event 0x" + std::to_string(code) + " of channel " + std::to_string(channel) +
                         " argument " + std::to_string(argument) + " matches a load of the test");
  }
  if ((code == 0x0E || code == 0x0F) && fe_band_ >= 0 && argument == static_cast<unsigned>(fe_band_)) return;
  char text[96];
  std::snprintf(text, sizeof(text), "unexpected event 0x%02x channel %u argument %u at T %llu", code, channel, argument,
                static_cast<unsigned long long>(record[1]));
  h_.expect(false, text);
}

void Mix::drain() {
  for (auto& record : ring_drain(h_, corr_)) seen_corr_.push_back(record);
  for (auto& record : ring_drain(h_, meas_)) seen_meas_.push_back(record);
  if (held_ && h_.now() < hold_end_) return;
  if (held_) std::printf("event ring released at cycle %llu\n", static_cast<unsigned long long>(h_.now()));
  held_ = false;
  for (auto& record : ring_drain(h_, events_)) process(record);
}

void Mix::check_result(const std::vector<uint64_t>& record) {
  h_.expect(!pending_.empty(), "EV_ACQ_RESULT of an accepted job");
  const Pending entry = pending_.front();
  pending_.pop_front();
  const mls::AcqJob& job = entry.job;
  h_.expect_eq((record[0] >> 24) & 0xFFu, job.id, "results in push order");
  const Band& band = bands_[job.band];
  const uint64_t start = record.at(1);
  h_.expect(start >= band.gap_end && start + job.dwell <= band.gap_end + band.length, "capture inside the stream");
  if (job.reuse) h_.expect_eq(start, last_start_, "job " + std::to_string(job.id) + " reports the reused capture start");
  std::vector<mls::Sample> dwell;
  for (uint32_t n = 0; n < job.dwell && !job.reuse; n++) dwell.push_back(band.at(start + n));
  const uint32_t half_bin_word = job.signal == mls::kJobE1c ? kHalfBinE1 : kHalfBin;
  const mls::AcqRun run = mls::run_job(dwell, job.reuse ? &last_capture_ : nullptr, job, config_[job.channel],
                                       entry.code, kTmboc, half_bin_word, h_.build.fft_points, start);
  if (!job.reuse) {
    last_capture_ = run.capture;
    last_start_ = start;
  }
  const auto expected = run.result.record();
  bool same = true;
  for (unsigned beat = 0; beat < 16; beat++) same = same && record[beat] == expected[beat];
  if (!same) {
    std::array<uint64_t, 16> seen{};
    std::copy(record.begin(), record.begin() + 16, seen.begin());
    std::printf("job %u signal %u band %u dwell %u bins %d+%u cap_shift %u half_bin %d window %u\n", job.id,
                job.signal, job.band, job.dwell, job.bin_first, job.bin_count, job.cap_shift, job.half_bin, job.window);
    std::printf("seen:\n%s", mls::describe_record(seen).c_str());
    std::printf("expected:\n%s", mls::describe_record(expected).c_str());

    // Nearby captures and the other half-bin setting, to tell a misplaced capture from a wrong result
    for (int shift = -6; shift <= 6 && !job.reuse; shift++) {
      for (int half = 0; half < 2; half++) {
        mls::AcqJob other = job;
        other.half_bin = half != 0;
        std::vector<mls::Sample> moved;
        for (uint32_t n = 0; n < job.dwell; n++) moved.push_back(band.at(start + shift + n));
        const auto record_other = mls::run_job(moved, nullptr, other, config_[job.channel], entry.code, kTmboc,
                                               half_bin_word, h_.build.fft_points, start).result.record();
        if (std::equal(record_other.begin() + 2, record_other.end(), record.begin() + 2)) {
          std::printf("the model matches with the capture %d samples later and half_bin %d\n", shift, half);
        }
      }
    }
  }
  std::printf("job %u signal %u dwell %u rate 0x%08x bins %d+%u cap_shift %u half_bin %d window %u%s%s: %s\n", job.id,
              job.signal, job.dwell, job.code_rate, job.bin_first, job.bin_count, job.cap_shift, job.half_bin, job.window,
              job.reuse ? " reuse" : "", job.confirm ? " confirm" : "", same ? "equal" : "differs");
  h_.expect(same, "job " + std::to_string(job.id) + " result equals the model's EV_ACQ_RESULT");
  checked_++;
  reused_ += job.reuse;

  // A confirmation task starts from a good, complete result with candidates
  const mls::AcqResult& result = run.result;
  if (job.confirm && !result.capture_bad && !result.aborted && !result.candidates.empty()) {
    Task task;
    task.job = job;
    task.result = record;
    task.candidates = static_cast<unsigned>(result.candidates.size());
    tasks_[job.channel].push_back(task);
  }
}

// EV_CONFIRM of a task. CL candidates are compared with the model's stage, and pilot candidates
// with the decision rules only. A confirmed load goes to the tracking model.
void Mix::check_confirm(const std::vector<uint64_t>& record) {
  const unsigned channel = (record[0] >> 8) & 0xFFu;
  auto& queue = tasks_[channel];
  h_.expect(!queue.empty(), "EV_CONFIRM of channel " + std::to_string(channel) + " belongs to a task");
  Task& task = queue.front();
  const mls::AcqJob& job = task.job;
  const unsigned flags = flags_of(record);
  const unsigned points = h_.build.fft_points;
  const std::string what = "EV_CONFIRM of job " + std::to_string(job.id);
  h_.expect_eq((record[0] >> 24) & 0xFFu, job.id, what + ": id");
  confirms_++;

  // Bad setting
  if (job.confirm_m == 0 || job.confirm_m > job.confirm_n || job.dwell < 16) {
    h_.expect_eq(flags & 0x7u, 0x4u, what + ": bad setting flag");
    h_.expect_eq(record[1], task.result[1], what + ": sample T_c");
    h_.expect_eq(argument_of(record, 0) & 0xFFFFu, 0, what + ": no round run");
    h_.expect_eq(argument_of(record, 1), 0, what + ": no round masks");
    std::printf("%s: bad setting M %u N %u\n", what.c_str(), job.confirm_m, job.confirm_n);
    queue.pop_front();
    return;
  }

  const unsigned rank = (flags >> 4) & 7u;
  h_.expect_eq(rank, task.next_rank, what + ": candidates in rank order");
  const uint64_t entry = task.result.at(4 + rank);
  const uint32_t point = (entry >> 32) & 0xFFFFu;
  const int bin = static_cast<int8_t>((entry >> 24) & 0xFFu);
  const uint32_t arg0 = argument_of(record, 0);
  h_.expect_eq(arg0 >> 16, point, what + ": code point of the candidate");
  const bool confirmed = flags & 1u;
  const uint64_t first = record[1];
  const unsigned rounds = arg0 & 0xFu;
  const uint32_t carrier = job.carr_word + (job.half_bin ? kHalfBin : 0u);
  auto rate_of = [&](int step) {
    const __int128 product = static_cast<__int128>(bin + step) * static_cast<__int128>(job.step);
    return carrier + static_cast<uint32_t>(product >> __builtin_ctz(points));
  };

  if (job.signal == 2) {
    mls::CmStageSetup setup;
    setup.config = config_[channel];
    setup.reference = task.result[1];
    setup.base = (static_cast<unsigned __int128>(point) * (2 * setup.config.code_len) << 32) / points;
    setup.code_rate = job.code_rate;
    for (int step = -1; step <= 1; step++) setup.rates[step + 1] = rate_of(step);
    setup.start = first;
    setup.dwell = job.dwell;
    setup.confirm_m = job.confirm_m;
    setup.confirm_n = job.confirm_n;
    setup.threshold = job.confirm_thr;
    setup.signal = 2;
    setup.cl_chip = job.cl_chip;
    setup.code_point = point;
    setup.points = points;
    setup.update_delay = kUpdateDelay;
    const mls::CmStageResult stage = mls::cm_stage(setup, [&](uint64_t time) { return bands_[1].at(time); });
    const unsigned expected_flags = uint32_t{stage.confirmed} | (stage.bin_step < 0 ? 8u : 0u) | rank << 4 |
                                    (stage.bin_step > 0 ? 0x80u : 0u);
    const uint32_t expected_arg0 =
        stage.rounds | stage.detections << 4 | stage.bad_rounds << 8 | stage.cell << 12 | point << 16;
    h_.expect_eq(flags, expected_flags, what + ": flags equal to the model's");
    h_.expect_eq(arg0, expected_arg0, what + ": rounds, detections and cell equal to the model's");
    h_.expect_eq(argument_of(record, 1), stage.detection_mask | stage.bad_mask, what + ": round masks");
    h_.expect_eq(argument_of(record, 2), static_cast<uint32_t>(stage.acc_i), what + ": I of the strongest cell");
    h_.expect_eq(argument_of(record, 3), static_cast<uint32_t>(stage.acc_q), what + ": Q of the strongest cell");
    if (stage.confirmed) {
      const mls::ChannelState phase = stage.load;
      at(stage.apply - kUpdateDelay, [this, channel, apply = stage.apply, phase]() { model_->load(channel, apply, phase); });
      loaded_[channel] = stage.apply;
    }
  } else {
    // Pilot decision rules
    const unsigned detections = (arg0 >> 4) & 0xFu;
    const unsigned bad = (arg0 >> 8) & 0xFu;
    const uint32_t masks = argument_of(record, 1);
    h_.expect(first >= task.result[1] + job.dwell, what + ": dwells after the capture");
    h_.expect(rounds >= 1 && rounds <= job.confirm_n, what + ": rounds within confirm_n");
    h_.expect_eq(static_cast<unsigned>(__builtin_popcount(masks & 0x7FFFu)), detections, what + ": detection mask");
    h_.expect_eq(static_cast<unsigned>(__builtin_popcount(masks >> 16)), bad, what + ": bad-round mask");
    h_.expect_eq((masks & 0x7FFFu) >> rounds, 0, what + ": no detection past the rounds run");
    if (confirmed) {
      h_.expect_eq(detections, job.confirm_m, what + ": confirmed at M detections");
      h_.expect(!((flags >> 3) & 1u && (flags >> 7) & 1u), what + ": one bin step");
      const uint64_t apply = first + 3ull * rounds * job.dwell - 1 + kUpdateDelay;
      const mls::ChannelState phase = confirmed_load(job, config_[channel], points, task.result, record, apply);
      at(apply - kUpdateDelay, [this, channel, apply, phase]() { model_->load(channel, apply, phase); });
      loaded_[channel] = apply;
    } else {
      h_.expect(detections + (job.confirm_n - rounds) < job.confirm_m, what + ": rejected when M cannot be reached");
    }
  }
  std::printf("%s rank %u point %u bin %d: %s after %u rounds, T_0 %llu\n", what.c_str(), rank, point, bin,
              confirmed ? "confirmed" : "rejected", rounds, static_cast<unsigned long long>(first));
  confirmed_ += confirmed;
  if (confirmed || rank + 1 == task.candidates) {
    queue.pop_front();
  } else {
    task.next_rank++;
  }
}

// Every load event that the ring did not write is counted in DROPS.
void Mix::settle(const std::string& when) {
  h_.cycles(4000);
  drain();
  dropped_ += static_cast<unsigned>(loads_.size());
  loads_.clear();
  const uint32_t drops = h_.lite_read_ok(ring_register(2, kRingDrops)) - drops_base_;
  h_.expect_eq(drops, dropped_, "event ring DROPS " + when + " equal to the load events not written");
}

// HOST START, COMMIT AND STOP OF THE TRACKING CHANNEL
// The IDLE channel takes the set of the band it is started on, which applies at once.
void Mix::configure_track_channel(bool l2c) {
  mls::ChannelConfig& config = config_[kTrackChannel];
  config = bands_[l2c ? 1 : 0].scenario.config;
  config.sec_len = 0;
  config.dump_chips = config.code_len;
  const uint32_t cfg = cfg_of(config);
  const uint32_t words[] = {cfg, config.code_len, config.dump_chips, config.sec_len, config.cm_taps,
                            config.cm_init, config.cl_taps, config.cl_init, config.cl_len};
  for (unsigned k = 0; k < 9; k++) h_.lite_write_ok(channel_register(kTrackChannel, static_cast<uint16_t>(4 * k)), words[k]);
  const uint64_t stamp = stamped_write(channel_register(kTrackChannel, kCommit), 1);
  model_->commit(kTrackChannel, stamp, config);
  h_.expect_eq(h_.lite_read_ok(channel_register(kTrackChannel, kCommit)), 0, "commit of an idle channel applies at once");
  track_l2c_ = l2c;
}

// Signal state at sample A from the scenario truth, taken inside the repeated file
mls::TrackStart Mix::truth(bool l2c, uint64_t apply) const {
  const Band& band = bands_[l2c ? 1 : 0];
  const mls::Scenario& scenario = band.scenario;
  const double elapsed = static_cast<double>((apply - band.gap_end) % band.levels.size());
  const double period = l2c ? 2.0 * scenario.config.code_len : scenario.config.code_len;
  const double first = scenario.value("chip_at_sample0");
  const double chips = first + scenario.value("code_rate") * elapsed;
  const double cycles = scenario.value("doppler_cycles_per_sample") * elapsed;
  mls::TrackStart start;
  start.chip = static_cast<uint32_t>(std::fmod(std::floor(chips), period));
  start.epoch = static_cast<uint32_t>(std::floor(chips / period)) & 0xFFFFu;
  start.code_frac = static_cast<uint32_t>((chips - std::floor(chips)) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  if (l2c) {
    const uint64_t moved = static_cast<uint64_t>(std::floor(chips / 2)) - static_cast<uint64_t>(std::floor(first / 2));
    start.cl_count = static_cast<uint32_t>((static_cast<uint64_t>(scenario.value("cl_count_at_sample0")) + moved) %
                                           scenario.config.cl_len);
  }
  return start;
}

// The model runs 1,000 samples behind T, because an EV_CONFIRM still on its way may hand it a
// load before that. STATE is compared only between kSettled after a dump and the next dump.
bool Mix::check_track_state() {
  drain();
  const uint64_t time = h_.read_time();
  advance_model(time - 1000);
  uint64_t last_dump = 0;
  for (const auto& record : model_->corr_records) {
    if (((record[0] >> 8) & 0xFFu) == kTrackChannel) last_dump = std::max<uint64_t>(last_dump, record[1]);
  }
  if (last_dump == 0 || time < last_dump + kSettled || time + 200 > last_dump + kDumpSamples) return false;
  const unsigned expected = model_->state(kTrackChannel);
  h_.expect_eq(h_.lite_read_ok(channel_register(kTrackChannel, kChannelState)), expected,
               "channel " + std::to_string(kTrackChannel) + " STATE equal to the model's before the stop");
  track_states_ += expected == 2;
  std::printf("channel %u in state %u before the stop, dump at %llu\n", kTrackChannel, expected,
              static_cast<unsigned long long>(last_dump));
  return true;
}

void Mix::track_step() {
  const uint16_t state = channel_register(kTrackChannel, kChannelState);
  const uint64_t time = h_.read_time();
  if (track_ == Track::kIdle) {
    const bool drawn_l2c = h_.random() % 2;
    const bool e1 = draw_e1_start();
    const bool l2c = drawn_l2c && !e1;
    if (l2c != track_l2c_ || e1 != track_e1_) configure_track_channel(l2c);
    if (e1 || track_e1_) configure_e1_channel(e1);
    // Start on the signal, up to 1/8 chip early or late
    const mls::ChannelConfig& config = config_[kTrackChannel];
    const uint64_t stamp = h_.read_time() + 20;
    mls::TrackStart start = e1 ? e1_truth(stamp + kUpdateDelay) : truth(l2c, stamp + kUpdateDelay);
    // An E1 start is placed within half that, because the BOC(1,1) peak is a third as wide
    const int64_t drawn = static_cast<int64_t>(h_.random() % (2ull * kCodeOffset + 1)) - kCodeOffset;
    const int64_t error = e1 ? drawn / 2 : drawn;
    const int64_t fraction = static_cast<int64_t>(start.code_frac) + error;
    const unsigned chips = l2c ? 2 * config.code_len : config.code_len;
    if (fraction < 0) start.chip = (start.chip + chips - 1) % chips;
    if (fraction >= 0x100000000ll) start.chip = (start.chip + 1) % chips;
    start.code_frac = static_cast<uint32_t>(fraction);
    const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
    for (unsigned k = 0; k < 6; k++) {
      h_.lite_write_ok(channel_register(kTrackChannel, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
    }
    if (l2c) h_.lite_write_ok(channel_register(kTrackChannel, kStartCl), start.cl_count);
    if (!write_in_sample(h_, clock_, stamp, channel_register(kTrackChannel, kChannelCmd), 2)) {
      std::printf("start command answered after sample %llu\n", static_cast<unsigned long long>(stamp));
    }
    const mls::ChannelCode code = code_[kTrackChannel];
    at(stamp, [this, stamp, start, code]() {
      model_->set_code(kTrackChannel, code);
      model_->start(kTrackChannel, stamp, start);
    });
    h_.expect_eq(h_.lite_read_ok(state), 0, "STATE reads IDLE until the start applies");
    apply_ = stamp + kUpdateDelay;
    commit_at_ = apply_ + 20 + h_.random() % kDumpSamples;
    stop_at_ = apply_ + (kDumpsRunning - 1) * kDumpSamples + h_.random() % kDumpSamples;
    track_ = Track::kStarted;
    state_checked_ = false;
    starts_l2c_ += l2c;
    starts_e1_ += e1;
    std::printf("channel %u started on %s at stamp %llu, chip %u, %lld/2^32 chip off the signal\n", kTrackChannel,
                e1 ? "E1" : (l2c ? "L2C" : "L1C"), static_cast<unsigned long long>(stamp), start.chip,
                static_cast<long long>(error));
    return;
  }
  if (track_ == Track::kDone) return;
  if (time < apply_ + 40) return;
  if (h_.random() % 2) load(kTrackChannel, nullptr, kOtherImage, 1);
  if (track_ == Track::kStarted && time >= commit_at_) {
    // Shadow set at a random point between dumps, then a write to the frozen set
    mls::ChannelConfig& config = config_[kTrackChannel];
    config.arm_s1 = 1 + h_.random() % 8;
    config.arm_s2 = config.arm_s1 + 1 + h_.random() % (16 - config.arm_s1);
    const uint32_t cfg = cfg_of(config);
    h_.lite_write_ok(channel_register(kTrackChannel, 0x00), cfg);
    commit_at_ = stamped_write(channel_register(kTrackChannel, kCommit), 1);
    model_->commit(kTrackChannel, commit_at_, config);
    commit_pending_ = true;
    track_ = Track::kCommitted;
    const uint16_t offset = static_cast<uint16_t>(4 * (h_.random() % 9));
    const uint32_t values[] = {cfg, config.code_len, config.dump_chips, config.sec_len, config.cm_taps,
                               config.cm_init, config.cl_taps, config.cl_init, config.cl_len};
    FrozenWrite write;
    write.stamp = commit_at_;
    write.resp = h_.lite_write(channel_register(kTrackChannel, offset), values[offset / 4]);
    write.after = h_.read_time();
    frozen_.push_back(write);
    std::printf("shadow set committed at stamp %llu, frozen write to 0x%02x\n",
                static_cast<unsigned long long>(commit_at_), offset);
    return;
  }
  if (commit_pending_) {
    const uint32_t commit = h_.lite_read_ok(channel_register(kTrackChannel, kCommit));
    if (commit == 0) {
      commit_pending_ = false;
    } else {
      h_.expect(h_.read_time() < commit_at_ + 2 * kDumpSamples + 200, "committed set applies at the next dump");
    }
  }
  if (track_ == Track::kCommitted && !commit_pending_ && time >= stop_at_) {
    // A channel with no dumps left (LOST) never meets the window, so the wait is bounded.
    if (!state_checked_) state_checked_ = check_track_state();
    if (!state_checked_ && time < stop_at_ + 2 * kDumpSamples) return;
    stop_channel(kTrackChannel);
    track_ = Track::kDone;
    load(kTrackChannel, &code_[kTrackChannel], kImageBase, 0);
  }
}

// E1 STARTS OF THE TRACKING CHANNEL
// In the E1 mode two starts in three go to the E1 satellite, drawn apart from the harness's
// sequence. The channel takes the E1 set and code for them, and the L1C code back after them.
bool Mix::draw_e1_start() { return e1_mode_ && e1_random_() % 3 != 0; }

void Mix::configure_e1_channel(bool e1) {
  mls::ChannelConfig& config = config_[kTrackChannel];
  if (e1) {
    config = e1_scenario_.config;
    config.sec_len = 0;
    config.dump_chips = config.code_len;
    for (unsigned k = 0; k < 3; k++) {
      const uint32_t words[] = {cfg_of(config), config.code_len, config.dump_chips};
      h_.lite_write_ok(channel_register(kTrackChannel, static_cast<uint16_t>(4 * k)), words[k]);
    }
    const uint64_t stamp = stamped_write(channel_register(kTrackChannel, kCommit), 1);
    model_->commit(kTrackChannel, stamp, config);
    h_.expect_eq(h_.lite_read_ok(channel_register(kTrackChannel, kCommit)), 0, "commit of an idle channel applies at once");
  }
  if (e1 != track_e1_) {
    if (!track_e1_) l1c_code_ = code_[kTrackChannel];
    code_[kTrackChannel] = e1 ? e1_scenario_.code : l1c_code_;
    load(kTrackChannel, &code_[kTrackChannel], kImageBase, 0);
  }
  track_e1_ = e1;
}

mls::TrackStart Mix::e1_truth(uint64_t apply) const {
  const Band& band = bands_[0];
  const mls::Scenario& scenario = e1_scenario_;
  const double elapsed = static_cast<double>((apply - band.gap_end) % band.levels.size());
  const double chips = scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed;
  const double cycles = scenario.value("doppler_cycles_per_sample") * elapsed;
  mls::TrackStart start;
  start.chip = static_cast<uint32_t>(std::fmod(std::floor(chips), scenario.config.code_len));
  start.epoch = static_cast<uint32_t>(std::floor(chips / scenario.config.code_len)) & 0xFFFFu;
  start.code_frac = static_cast<uint32_t>((chips - std::floor(chips)) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  return start;
}

// ROUNDS
// A round either holds the event ring or tracks, because a held ring drops loop-engine events.
// Reset rounds neither hold, track, confirm nor reuse.
void Mix::job_round(unsigned number, int reset_domain) {
  const unsigned quiet_band = reset_domain >= 1 ? static_cast<unsigned>(reset_domain - 1) : 2;
  const bool fill = reset_domain >= 0 || h_.random() % 2 != 0;
  const unsigned count = fill ? 9 : 2 + h_.random() % 6;
  const bool hold = reset_domain < 0 && h_.random() % 3 == 0;
  const bool tracking = reset_domain < 0 && !hold;
  std::printf("round %u: %u jobs%s%s\n", number, count, fill ? " driving the queue to full" : "",
              tracking ? " with tracking" : "");
  confirm_drawn_[0] = confirm_drawn_[1] = false;

  // Pushes, with a load into the pilot channel after each of its pushes
  unsigned refused = 0;
  for (unsigned k = 0; k < count + 4 && (k < count || (fill && refused == 0)); k++) {
    unsigned signal = h_.random() % 3;
    if (quiet_band == 0) signal = 1 + h_.random() % 2;
    if (quiet_band == 1) signal = 0;
    mls::AcqJob job = draw_job(signal);
    if (reset_domain < 0 && have_capture_ && last_job_.band == job.band && h_.random() % 4 == 0) {
      job.reuse = true;
      job.dwell = last_job_.dwell;
      job.code_rate = last_job_.code_rate;
      job.step = last_job_.step;
      job.carr_word = last_job_.carr_word;
      job.half_bin = last_job_.half_bin;
      job.cap_shift = last_job_.cap_shift;
    }

    // Real confirmations only on the pilot and CL, once a channel in a round. A wide window
    // keeps at most three candidates, and a pilot job is set on the signal's code rate and
    // bins so that its peak is likely to confirm.
    const bool real = tracking && signal != 1 && !job.reuse && !confirm_drawn_[job.channel] && h_.random() % 2;
    if (real) {
      draw_confirm(job, true);
      const unsigned points = h_.build.fft_points;
      job.window = points / 3 + h_.random() % (points / 6 + 1);
      if (signal == 0) {
        job.dwell = 4 * config_[0].code_len;
        job.code_rate = 0x40000000u;
        job.step = mls::grid_step(points, job.dwell);
        job.bin_first = -3;
        job.bin_count = 6;
        const double offset = (static_cast<int>(h_.random() % 3) - 1 + (h_.random() % 100) / 100.0) / job.dwell;
        const double centre = bands_[0].scenario.value("doppler_cycles_per_sample") + offset;
        job.carr_word = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre * 4294967296.0)));
      }
    } else if (reset_domain < 0 && h_.random() % 8 == 0) {
      draw_confirm(job, false);
    }
    const bool e1c = draw_e1c(job);
    const unsigned resp = push(job);
    if (resp != 0) {
      refused++;
      next_id_--;
      const uint32_t queued = h_.lite_read_ok(kJobStatus) & 0xFu;
      h_.expect(queued == 8 || queued == 7, "a refused push finds the queue full");
      std::printf("push %u refused with %u jobs queued after it\n", k, queued);
      break;
    }
    if (real && !e1c) confirm_drawn_[job.channel] = true;
    if (job.channel == 0 && !confirm_drawn_[0] && h_.random() % 3 == 0) load(0, nullptr, kOtherImage, 2);
  }
  if (fill) h_.expect(refused == 1, "a queue driven to full refuses a push");

  // Ring held for a while
  if (hold) {
    held_ = true;
    hold_end_ = h_.now() + h_.random() % 400'000;
    std::printf("event ring held until cycle %llu\n", static_cast<unsigned long long>(hold_end_));
  }
  if (track_ == Track::kDone) track_ = Track::kIdle;
  const bool track = tracking;
  if (track) track_step();
  const uint64_t reset_at = h_.now() + 10'000 + h_.random() % 150'000;
  bool reset_done = false;

  auto tasks_left = [this]() {
    for (const auto& entry : tasks_) {
      if (!entry.second.empty()) return true;
    }
    return false;
  };
  const uint64_t deadline = h_.now() + 40'000'000;
  while (!pending_.empty() || tasks_left() || !loaded_.empty() || (track && track_ != Track::kDone) ||
         (reset_domain >= 0 && !reset_done)) {
    h_.expect(h_.now() < deadline, "round ends before the deadline");
    h_.cycles(2000 + h_.random() % 4000);
    drain();
    if (track) track_step();
    for (auto entry = loaded_.begin(); entry != loaded_.end();) {
      if (h_.read_time() < entry->second + kLoadedSamples) {
        ++entry;
        continue;
      }
      stop_channel(entry->first);
      entry = loaded_.erase(entry);
    }
    if (reset_domain >= 0 && !reset_done && h_.now() >= reset_at) {
      reset_done = true;
      if (reset_domain == 0) {
        reset_core();
        return;
      }
      reset_band(static_cast<unsigned>(reset_domain - 1));
    }
    if (!held_ && h_.random() % 8 == 0) {
      load(h_.build.channels + h_.random() % (32 - h_.build.channels), nullptr, kOtherImage, 3);
    } else if (!held_ && h_.random() % 64 == 0) {
      failed_load(kSpareChannel);
    }
  }
  held_ = false;
  settle("after round " + std::to_string(number));
  h_.expect_eq(h_.lite_read_ok(kJobStatus), 0, "queue empty and no job running after the round");
  if (reset_domain < 0) compare_model("after round " + std::to_string(number));
  check_reads_against_model(h_);
}

// Accepted, failed and refused loads with no job queued, a shadow set of an IDLE channel and
// a record write that meets an error response.
void Mix::quiet_phase() {
  if (h_.random() % 2) {
    failed_load(0);
    for (auto& bit : code_[0].pilot) bit = h_.random() & 1u;
    load(0, &code_[0], kImageBase, 0);
    model_->add_channel(0, config_[0], code_[0], 0);
    std::printf("new pilot code loaded into channel 0 after a failed load\n");
  }
  if (h_.random() % 2) {
    mls::ChannelConfig& config = config_[kSpareChannel];
    config.arm_s1 = h_.random() % 16;
    config.arm_s2 = h_.random() % 17;
    config.cm_taps = static_cast<uint32_t>(h_.random());
    config.cm_init = static_cast<uint32_t>(h_.random());
    program_channel(h_, kSpareChannel, config);
  }
  if (h_.random() % 2) failed_load(kSpareChannel);
  const unsigned ring_case = h_.random() % 3;
  if (ring_case == 1) overflow_ring();
  if (ring_case == 2) ring_write_error();
  settle("after the quiet phase");
}

// An error response to one beat of the next event record stops the ring. The record after it
// is dropped, and a restart clears the indices.
void Mix::ring_write_error() {
  settle("before the ring write error");
  const uint32_t size = 1u << events_.log2_records;
  const uint32_t issued = h_.lite_read_ok(ring_register(2, kRingIssueIndex));
  const uint64_t slot = events_.base + 128ull * (issued % size);
  const bool decode = h_.random() % 2;
  (decode ? h_.memory.decode_beats : h_.memory.error_beats).insert(slot + 8 * (h_.random() % 16));
  const uint32_t drops_before = h_.lite_read_ok(ring_register(2, kRingDrops));
  const unsigned beyond = h_.build.channels + h_.random() % (32 - h_.build.channels);
  for (unsigned k = 0; k < 2; k++) {
    const uint32_t status = start_load(h_, kOtherImage, primary_words(h_), beyond);
    h_.expect_eq(status & 0xEu, 0x8u, "load beyond the build refused");
    h_.lite_write_ok(kErrStatus, 0x4);
    h_.cycles(1000);
  }
  const std::string what = std::string("event ring after a ") + (decode ? "DECERR" : "SLVERR") + " on a record write";
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingStatus)) & 1u, 1, what + ": STATUS stopped");
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingWriteIndex)), issued, what + ": WR_INDEX unchanged");
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingIssueIndex)), issued, what + ": ISSUE_INDEX set back");
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingDrops)) - drops_before, 1, what + ": the next record dropped");
  h_.expect(h_.lite_read_ok(kErrStatus) & 1u, what + ": ERR_STATUS record write error");
  dropped_++;
  h_.memory.decode_beats.clear();
  h_.memory.error_beats.clear();

  // Restart
  h_.lite_write_ok(kErrStatus, 0x1);
  h_.lite_write_ok(ring_register(2, kRingCtrl), events_.log2_records << 8);
  for (unsigned k = 0; k < 50 && (h_.lite_read_ok(ring_register(2, kRingStatus)) & 2u); k++) h_.cycles(100);
  ring_program(h_, events_, 2, kEventRingBase, events_.log2_records);
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingStatus)), 0, what + ": restart clears the stop");
  master_errors_++;
  std::printf("%s, ring restarted\n", what.c_str());
}

// The host holds the ring while more load events arrive than it has room for.
void Mix::overflow_ring() {
  drain();
  const uint32_t size = 1u << events_.log2_records;
  const uint32_t issued = h_.lite_read_ok(ring_register(2, kRingIssueIndex));
  const uint32_t room = size - (issued - events_.read);
  const uint32_t drops_before = h_.lite_read_ok(ring_register(2, kRingDrops));
  const unsigned count = room + 1 + h_.random() % 3;
  for (unsigned k = 0; k < count; k++) load(h_.build.channels + h_.random() % (32 - h_.build.channels), nullptr,
                                            kOtherImage, 3);
  h_.cycles(2000);
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingWriteIndex)) - events_.read, room, "held ring filled to its room");
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingDrops)) - drops_before, count - room,
               "held ring drops the load events beyond its room");
  std::printf("held ring: %u load events, room %u\n", count, room);
}

// DOMAIN RESETS
void Mix::reset_core() {
  const unsigned length = 2 + h_.random() % 30;
  std::printf("core reset for %u cycles with %zu jobs pending\n", length, pending_.size());
  const LiteResult first = h_.core_reset_then_read(length, kId);
  h_.expect_eq(first.resp, 0, "access in the first cycle after the core reset is OKAY");
  h_.expect_eq(first.data, 0x4D4C5331u, "access in the first cycle after the core reset reads ID");
  h_.expect_eq(h_.lite_read_ok(kJobStatus), 0, "job queue cleared by the core reset");
  h_.expect_eq(h_.lite_read_ok(kCtrl), 0, "CTRL cleared by the core reset");
  check_reads_against_model(h_);
  pending_.clear();
  have_capture_ = false;
}

void Mix::reset_band(unsigned band) {
  const unsigned samples = 8 + h_.random() % 60;
  std::printf("band %u sample-domain reset for %u samples with %zu jobs pending\n", band, samples, pending_.size());
  fe_band_ = static_cast<int>(band);
  h_.set_fe_reset(band, true);
  h_.cycles(22 * samples);
  h_.set_fe_reset(band, false);
  const LiteResult first = h_.lite_read(kStatus);
  h_.expect_eq(first.resp, 0, "access right after the band reset is OKAY");
  h_.cycles(22 * 300);
  const uint32_t status = h_.lite_read_ok(kStatus);
  h_.expect((status >> band) & 1u, "band primed again after its reset");
  h_.expect(!((status >> (2 + band)) & 1u), "band no longer down after its reset");
  h_.expect((h_.lite_read_ok(fe_register(band, 0x18)) >> 2) & 1u, "FAULT band down of the reset band");
  h_.expect_eq(h_.lite_read_ok(fe_register(1 - band, 0x18)), 0, "FAULT of the other band clean");
  h_.expect((h_.lite_read_ok(kErrStatus) >> 7) & 1u, "ERR_STATUS band down");
}

// A job above the replica rate limit is refused like a push to a full queue, and nothing is
// queued.
void Mix::refuse_fast_job() {
  mls::AcqJob job = draw_job(1 + h_.random() % 2);
  next_id_--;
  job.code_rate = 0xC0000001u + static_cast<uint32_t>(h_.random() % 0x3FFFFFFFu);
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h_.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
  h_.expect_eq(h_.lite_write(kJobPush, 1), 2, "a push above the replica rate limit answers SLVERR");
  h_.expect_eq(h_.lite_read_ok(kJobStatus), 0, "nothing queued by the refused push");
  std::printf("push at code_rate 0x%08x refused\n", job.code_rate);
}

void Mix::run() {
  open_bands();
  setup_channels();
  if (fast_) refuse_fast_job();
  const unsigned rounds = 2;
  for (unsigned r = 0; r < rounds; r++) {
    job_round(r, -1);
    quiet_phase();
  }
  // The model is not run through the reset round, whose snapshots are therefore stopped.
  h_.lite_write_ok(kSnapCtrl, 0);
  const int domain = static_cast<int>(h_.random() % 3);
  job_round(rounds, domain);
  unsigned tracks = 0;
  for (const auto& record : seen_loop_) tracks += ((record[0] >> 16) & 0xFFu) == kEventTrack;
  std::printf("%u results equal to the model's (%u reusing the capture), %u EV_CONFIRM (%u confirmed), %zu correlator "
              "and %zu measurement records, %zu loop-engine events (%u EV_TRACK), %u TRACK states compared, %u L2C "
              "starts, %u E1 starts, %u master-port errors, reset of %s\n",
              checked_, reused_, confirms_, confirmed_, seen_corr_.size(), seen_meas_.size(), seen_loop_.size(), tracks,
              track_states_, starts_l2c_, starts_e1_, master_errors_,
              domain == 0 ? "the core" : domain == 1 ? "the L1 sample domain" : "the L2 sample domain");
}

// LOSS OF LOCK UNDER RANDOM TRAFFIC
constexpr uint16_t kLossPli = 0x484;
constexpr uint16_t kPullinLimit = 0x4A4;
constexpr uint16_t kReacqLimits = 0x4A8;
constexpr uint16_t kReacqDwellL2 = 0x540;
constexpr uint16_t kReacqDwellE1 = 0x54C;
constexpr uint16_t kCmdDrops = 0x49C;
constexpr unsigned kStateLost = 5;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr uint64_t kFadeLead = 24000;    // stream samples before the first fade
constexpr uint64_t kModelLag = 1500;     // samples the model stays behind T between comparisons
constexpr uint64_t kStateMargin = 50;    // a STATE read is judged only where the model holds its state this long
constexpr uint32_t kL2Dwell = 2046;
constexpr uint64_t kTaskLength = 40000;  // longest reacquisition task, request to EV_REACQ_DONE

struct Fade {
  uint64_t first = 0;  // stream index
  uint64_t length = 0;
  double depth = 0;  // share of the samples replaced by noise
  std::string kind;
};

struct StateCheck {
  uint64_t time = 0;
  unsigned channel = 0;
  unsigned seen = 0;
  int before = -1;
};

struct HostChannel {
  bool running = false;
  bool l2c = false;
  bool committed = false;
  unsigned starts = 0;
  uint64_t apply = 0;
  uint64_t restart_at = 0;
};

struct TaskRequest {
  mls::ReacqRequest request;
  mls::ChannelConfig config;
};

class BandSource : public mls::SampleSource {
 public:
  explicit BandSource(const Band& band) : band_(band) {}
  mls::Sample at(uint64_t time) const override { return time < band_.gap_end ? mls::Sample{} : band_.at(time); }

 private:
  const Band& band_;
};

double unit(std::mt19937_64& random) { return static_cast<double>(random() >> 11) / 9007199254740992.0; }

double gaussian(std::mt19937_64& random) {
  const double u = 1.0 - unit(random);
  return std::sqrt(-2.0 * std::log(u)) * std::cos(2.0 * M_PI * unit(random));
}

uint8_t noise_code(double value, unsigned width, unsigned format) {
  const int top = (1 << width) - 1;
  const int level = std::clamp(2 * static_cast<int>(std::floor(value / 2)) + 1, -top, top);
  if (format == 0) return static_cast<uint8_t>((level + top) / 2);
  return static_cast<uint8_t>((level < 0 ? 1u << (width - 1) : 0u) | static_cast<unsigned>(std::abs(level) - 1) / 2);
}

// Channels 2 and 3 are started on the signal by the host, stopped at random and restarted, 3 on
// either band. Channels 0 and 1 take the acquisition jobs and their confirmed loads. Each band
// carries its own fades, drawn per seed as stream stretches in which a share of the samples is
// replaced by noise of the scenario's level.
class LossMix : public Mix {
 public:
  explicit LossMix(Harness& h);
  void run_loss();

 private:
  void process(const std::vector<uint64_t>& record) override;
  void advance_model(uint64_t until) override;
  void draw_fades();
  void open_faded_bands();
  void program_recovery();
  void configure(unsigned channel, bool l2c);
  void configure_e1(unsigned channel, bool e1);
  void start(unsigned channel);
  void stop(unsigned channel, const char* why);
  void commit_arms();
  void decide(uint64_t time);
  void push_job();
  bool job_channel_free(unsigned channel) const;
  void resolve_tasks(uint64_t next);
  mls::ChannelConfig config_at(unsigned channel, uint64_t sample) const;
  const Fade* fade_at(unsigned band, uint64_t time) const;
  void compare(const std::string& when, bool final);

  std::vector<Fade> fades_[2];
  uint64_t run_end_ = 0;  // stream index
  HostChannel host_[4];
  mls::ReacqSettings reacq_;
  std::vector<std::pair<uint64_t, mls::ChannelConfig>> configs_[4];
  std::vector<std::vector<uint64_t>> done_[4];
  std::vector<TaskRequest> requests_[4];
  size_t resolved_[4] = {0, 0, 0, 0};
  size_t logged_ = 0;
  std::deque<StateCheck> checks_;
  bool traffic_ = true;
  bool host_e1_ = false;  // the tracking channel holds the E1 set and code

  // Summary
  unsigned states_compared_ = 0;
  unsigned states_skipped_ = 0;
  unsigned host_starts_ = 0;
  unsigned host_stops_ = 0;
  unsigned reacq_found_ = 0;
  unsigned reacq_missed_ = 0;
  unsigned cl_tasks_ = 0;
  unsigned jobs_refused_ = 0;
};

LossMix::LossMix(Harness& h) : Mix(h, false) {
  settings_.lock_dumps = 2;
  settings_.loss_dumps = 2;
  settings_.prompt_min = 25000;
  settings_.coast_window = 3;
  settings_.return_dumps = 2;
  settings_.pullin_limit = 10;
  settings_.reacq_timeout = 7;
  settings_.reacq_attempts = 1;
  reacq_.dwell = kDumpSamples;
  reacq_.dwell_e1 = kDumpSamples;
  reacq_.step = 13120;
  reacq_.m = 1;
  reacq_.n = 2;
  reacq_.threshold = 0x80;
  reacq_.update_delay = kUpdateDelay;
}

// FADES
// L1 gets one fade of each kind in a random order: a short one that COAST rides out, a longer
// one that ends while the channel waits in REACQ, and one that outlasts the episode. L2 gets
// short fades and one blockage that outlasts the episode, because the model has no CL
// reacquisition stage and a CL task is judged only on a blocked signal, where it must find
// nothing.
void LossMix::draw_fades() {
  std::vector<std::string> kinds = {"short", "reacq", "lost"};
  for (size_t k = kinds.size(); k > 1; k--) std::swap(kinds[k - 1], kinds[h_.random() % k]);
  uint64_t at = kFadeLead + h_.random() % 8000;
  for (const std::string& kind : kinds) {
    Fade fade;
    fade.first = at;
    fade.kind = kind;
    if (kind == "short") {
      fade.length = 6000 + h_.random() % 2500;
      fade.depth = 0.8 + 0.2 * unit(h_.random);
      at += fade.length + 16000 + h_.random() % 8000;
    } else if (kind == "reacq") {
      fade.length = 19000 + h_.random() % 6000;
      fade.depth = 0.85 + 0.15 * unit(h_.random);
      at += fade.length + 30000 + h_.random() % 8000;
    } else {
      fade.length = 52000 + h_.random() % 8000;
      fade.depth = 0.9 + 0.1 * unit(h_.random);
      at += fade.length + 14000 + h_.random() % 8000;
    }
    fades_[0].push_back(fade);
  }
  run_end_ = at;

  std::vector<std::string> l2_kinds = {"short", "short", "lost"};
  for (size_t k = l2_kinds.size(); k > 1; k--) std::swap(l2_kinds[k - 1], l2_kinds[h_.random() % k]);
  at = kFadeLead + h_.random() % 20000;
  for (const std::string& kind : l2_kinds) {
    Fade fade;
    fade.first = at;
    fade.kind = kind;
    fade.length = kind == "short" ? 1500 + h_.random() % 1500 : 40000 + h_.random() % 8000;
    fade.depth = kind == "short" ? 0.6 + 0.4 * unit(h_.random) : 1.0;
    if (fade.first + fade.length + 10000 > run_end_) break;
    fades_[1].push_back(fade);
    at += fade.length + 15000 + h_.random() % 30000;
  }
  for (unsigned b = 0; b < 2; b++) {
    for (const Fade& fade : fades_[b]) {
      std::printf("band %u fade %s from stream sample %llu for %llu samples, %.0f%% of them noise\n", b, fade.kind.c_str(),
                  static_cast<unsigned long long>(fade.first), static_cast<unsigned long long>(fade.length), 100 * fade.depth);
    }
  }
}

const Fade* LossMix::fade_at(unsigned band, uint64_t time) const {
  for (const Fade& fade : fades_[band]) {
    const uint64_t first = bands_[band].gap_end + fade.first;
    if (time >= first && time < first + fade.length) return &fade;
  }
  return nullptr;
}

// Each band delivers its scenario file once, with the fades applied, so the run must end inside it.
void LossMix::open_faded_bands() {
  const char* names[2] = {e1_mode_ ? "e1_track_random/sat0" : "random_l1c", "random_l2c"};
  if (e1_mode_) e1_scenario_ = mls::load_scenario(case_folder("e1_track_random/sat1"));
  draw_fades();
  unsigned ctrl = 0;
  uint64_t longest = 0;
  for (unsigned b = 0; b < 2; b++) {
    Band& band = bands_[b];
    band.scenario = mls::load_scenario(case_folder(names[b]));
    h_.expect_eq(band.scenario.config.band, b, "scenario band");
    const unsigned width = static_cast<unsigned>(band.scenario.value("width"));
    band.format = static_cast<unsigned>(band.scenario.value("format"));
    h_.expect_eq(width, h_.build.sample_width, "scenario sample width matches the build");
    h_.expect(run_end_ + 20000 < band.scenario.samples.size(), "the run ends inside the band's sample file");
    const double sigma = band.scenario.value("noise_sigma");
    std::mt19937_64 noise(h_.random());
    std::vector<char> bytes;
    bytes.reserve(2 * band.scenario.samples.size());
    for (uint64_t k = 0; k < band.scenario.samples.size(); k++) {
      mls::RawSample raw = band.scenario.samples[k];
      for (const Fade& fade : fades_[b]) {
        if (k < fade.first || k >= fade.first + fade.length || unit(noise) >= fade.depth) continue;
        raw.i = noise_code(sigma * gaussian(noise), width, band.format);
        raw.q = noise_code(sigma * gaussian(noise), width, band.format);
      }
      band.levels.push_back(mls::to_level(raw, width, band.format));
      bytes.push_back(static_cast<char>(raw.i | raw.q << 4));
      bytes.push_back(static_cast<char>((raw.valid ? 1 : 0) | (raw.stopped ? 2 : 0)));
    }
    band.length = band.levels.size();
    const std::string path = std::string(CASES_OUT) + "/random_loss_" + std::to_string(getpid()) + "_" +
                             std::to_string(b) + ".bin";
    {
      std::ofstream out(path, std::ios::binary);
      out.write(bytes.data(), static_cast<std::streamsize>(bytes.size()));
    }
    h_.fe[b].load_file(path);
    std::remove(path.c_str());
    const uint64_t lead_in = 300 + h_.random() % 64;
    longest = std::max(longest, lead_in);
    h_.fe[b].set_lead_in(lead_in);
    ctrl |= (1u << b) | (band.format << (2 + b));
  }
  h_.lite_write_ok(kCtrl, ctrl);
  h_.cycles(22 * (longest + 200));
  for (unsigned b = 0; b < 2; b++) {
    h_.expect((h_.lite_read_ok(kStatus) >> b) & 1u, "band primed");
    bands_[b].gap_end = uint64_t{h_.lite_read_ok(fe_register(b, 0x14))} << 32 | h_.lite_read_ok(fe_register(b, 0x10));
    h_.expect(bands_[b].gap_end != 0, "GAP_END reports the first stream sample");
    h_.lite_write_ok(fe_register(b, 0x18), 0x7);
  }
}

void LossMix::program_recovery() {
  h_.lite_write_ok(kLossPli, static_cast<uint32_t>(settings_.loss_pli) & 0xFFFFu);
  h_.lite_write_ok(kPullinLimit, settings_.pullin_limit);
  h_.lite_write_ok(kReacqLimits, settings_.reacq_timeout | settings_.reacq_attempts << 16);
  h_.lite_write_ok(kReacqDwell, reacq_.dwell);
  h_.lite_write_ok(kReacqStep, reacq_.step);
  h_.lite_write_ok(kReacqTask, reacq_.m | reacq_.n << 4 | reacq_.threshold << 8);
  h_.lite_write_ok(kReacqDwellL2, kL2Dwell);
  if (e1_mode_) h_.lite_write_ok(kReacqDwellE1, reacq_.dwell_e1);
  h_.expect_eq(h_.lite_read_ok(kReacqLimits), settings_.reacq_timeout | settings_.reacq_attempts << 16,
               "REACQ_CTRL read back");
}

mls::ChannelConfig LossMix::config_at(unsigned channel, uint64_t sample) const {
  mls::ChannelConfig config = configs_[channel].front().second;
  for (const auto& [stamp, entry] : configs_[channel]) {
    if (stamp <= sample) config = entry;
  }
  return config;
}

// HOST CHANNELS
// An IDLE channel takes the set of its band at once.
void LossMix::configure(unsigned channel, bool l2c) {
  mls::ChannelConfig& config = config_[channel];
  config = bands_[l2c ? 1 : 0].scenario.config;
  if (channel == kTrackChannel) config.sec_len = 0;
  config.dump_chips = config.code_len;
  const uint32_t cfg = cfg_of(config);
  const uint32_t words[] = {cfg, config.code_len, config.dump_chips, config.sec_len, config.cm_taps,
                            config.cm_init, config.cl_taps, config.cl_init, config.cl_len};
  for (unsigned k = 0; k < 9; k++) h_.lite_write_ok(channel_register(channel, static_cast<uint16_t>(4 * k)), words[k]);
  const uint64_t stamp = stamped_write(channel_register(channel, kCommit), 1);
  model_->commit(channel, stamp, config);
  configs_[channel].emplace_back(stamp, config);
  h_.expect_eq(h_.lite_read_ok(channel_register(channel, kCommit)), 0, "commit of an idle channel applies at once");
  host_[channel].l2c = l2c;
}

// Start on the signal, up to 1/8 chip early or late
void LossMix::start(unsigned channel) {
  HostChannel& host = host_[channel];
  // Channel 3 changes band at every start after its first
  const bool l2c = channel == kSpareChannel && (host.starts == 0 ? h_.random() % 2 != 0 : !host.l2c);
  const bool e1 = channel == kTrackChannel && draw_e1_start();
  if (l2c != host.l2c) configure(channel, l2c);
  if (channel == kTrackChannel && e1 != host_e1_) configure_e1(channel, e1);
  const mls::ChannelConfig& config = config_[channel];
  const uint64_t stamp = h_.read_time() + 20;
  mls::TrackStart start = e1 ? e1_truth(stamp + kUpdateDelay) : truth(l2c, stamp + kUpdateDelay);
  const int64_t drawn = static_cast<int64_t>(h_.random() % (2ull * kCodeOffset + 1)) - kCodeOffset;
  const int64_t error = e1 ? drawn / 2 : drawn;
  const int64_t fraction = static_cast<int64_t>(start.code_frac) + error;
  const unsigned chips = l2c ? 2 * config.code_len : config.code_len;
  if (fraction < 0) start.chip = (start.chip + chips - 1) % chips;
  if (fraction >= 0x100000000ll) start.chip = (start.chip + 1) % chips;
  start.code_frac = static_cast<uint32_t>(fraction);
  const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
  for (unsigned k = 0; k < 6; k++) {
    h_.lite_write_ok(channel_register(channel, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
  }
  if (l2c) h_.lite_write_ok(channel_register(channel, kStartCl), start.cl_count);
  if (!write_in_sample(h_, clock_, stamp, channel_register(channel, kChannelCmd), 2)) {
    std::printf("start command answered after sample %llu\n", static_cast<unsigned long long>(stamp));
  }
  if (e1_mode_) {
    const mls::ChannelCode code = code_[channel];
    at(stamp, [this, channel, code]() { model_->set_code(channel, code); });
  }
  at(stamp, [this, channel, stamp, start]() { model_->start(channel, stamp, start); });
  host.running = true;
  host.committed = false;
  host.apply = stamp + kUpdateDelay;
  host.starts++;
  host_starts_++;
  const Fade* fade = fade_at(l2c ? 1 : 0, host.apply);
  starts_e1_ += e1;
  std::printf("channel %u started on %s at stamp %llu%s\n", channel, e1 ? "E1" : (l2c ? "L2C" : "L1C"),
              static_cast<unsigned long long>(stamp), fade != nullptr ? (" inside the " + fade->kind + " fade").c_str() : "");
}

// The tracking channel takes the E1 set and code for an E1 start and the L1C ones back after it.
void LossMix::configure_e1(unsigned channel, bool e1) {
  mls::ChannelConfig& config = config_[channel];
  config = e1 ? e1_scenario_.config : bands_[0].scenario.config;
  config.sec_len = 0;
  config.dump_chips = config.code_len;
  const uint32_t words[] = {cfg_of(config), config.code_len, config.dump_chips, config.sec_len};
  for (unsigned k = 0; k < 4; k++) h_.lite_write_ok(channel_register(channel, static_cast<uint16_t>(4 * k)), words[k]);
  const uint64_t stamp = stamped_write(channel_register(channel, kCommit), 1);
  model_->commit(channel, stamp, config);
  configs_[channel].emplace_back(stamp, config);
  h_.expect_eq(h_.lite_read_ok(channel_register(channel, kCommit)), 0, "commit of an idle channel applies at once");
  if (!host_e1_) l1c_code_ = code_[channel];
  code_[channel] = e1 ? e1_scenario_.code : l1c_code_;
  load(channel, &code_[channel], kImageBase, 0);
  host_e1_ = e1;
}

void LossMix::stop(unsigned channel, const char* why) {
  std::printf("stop of channel %u (%s)\n", channel, why);
  stop_channel(channel);
  host_[channel].running = false;
  host_[channel].restart_at = h_.read_time() + 1000 + h_.random() % 5000;
  host_stops_++;
}

// New arm spacing at a random point between dumps, then a write to the frozen set
void LossMix::commit_arms() {
  mls::ChannelConfig config = config_[kTrackChannel];
  config.arm_s1 = 1 + h_.random() % 8;
  config.arm_s2 = config.arm_s1 + 1 + h_.random() % (16 - config.arm_s1);
  const uint32_t cfg = cfg_of(config);
  h_.lite_write_ok(channel_register(kTrackChannel, 0x00), cfg);
  const uint64_t stamp = stamped_write(channel_register(kTrackChannel, kCommit), 1);
  model_->commit(kTrackChannel, stamp, config);
  config_[kTrackChannel] = config;
  configs_[kTrackChannel].emplace_back(stamp, config);
  const uint16_t offset = static_cast<uint16_t>(4 * (h_.random() % 9));
  const uint32_t values[] = {cfg, config.code_len, config.dump_chips, config.sec_len, config.cm_taps,
                             config.cm_init, config.cl_taps, config.cl_init, config.cl_len};
  FrozenWrite write;
  write.stamp = stamp;
  write.resp = h_.lite_write(channel_register(kTrackChannel, offset), values[offset / 4]);
  write.after = h_.read_time();
  frozen_.push_back(write);
  host_[kTrackChannel].committed = true;
  std::printf("arms S1 %u S2 %u committed at stamp %llu, frozen write to 0x%02x\n", config.arm_s1, config.arm_s2,
              static_cast<unsigned long long>(stamp), offset);
}

bool LossMix::job_channel_free(unsigned channel) const {
  for (const Pending& entry : pending_) {
    if (entry.job.channel == channel) return false;
  }
  const auto queue = tasks_.find(channel);
  return (queue == tasks_.end() || queue->second.empty()) && loaded_.count(channel) == 0;
}

// JOBS
// A real confirmation is drawn only for a job channel with nothing queued, so that its load
// and the tracking after it belong to one task.
void LossMix::push_job() {
  const unsigned signal = h_.random() % 3;
  mls::AcqJob job = draw_job(signal);
  const bool real = signal != 1 && job_channel_free(job.channel) && h_.random() % 2;
  if (real) {
    draw_confirm(job, true);
    const unsigned points = h_.build.fft_points;
    job.window = points / 3 + h_.random() % (points / 6 + 1);
    if (signal == 0) {
      job.dwell = 4 * config_[0].code_len;
      job.code_rate = 0x40000000u;
      job.step = mls::grid_step(points, job.dwell);
      job.bin_first = -3;
      job.bin_count = 6;
      const double offset = (static_cast<int>(h_.random() % 3) - 1 + (h_.random() % 100) / 100.0) / job.dwell;
      const double centre = bands_[0].scenario.value("doppler_cycles_per_sample") + offset;
      job.carr_word = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre * 4294967296.0)));
    }
  } else if (h_.random() % 8 == 0) {
    draw_confirm(job, false);
  }
  if (push(job) != 0) {
    next_id_--;
    jobs_refused_++;
  }
}

// One host decision every few thousand samples: stops, restarts, commits and the other traffic
void LossMix::decide(uint64_t time) {
  const uint64_t end = bands_[0].gap_end + run_end_;
  for (unsigned c = kTrackChannel; c < 4; c++) {
    HostChannel& host = host_[c];
    if (!host.running) {
      if (time >= host.restart_at && time + 20000 < end) start(c);
      continue;
    }
    if (time < host.apply + 40) continue;
    const uint32_t state = h_.lite_read_ok(channel_register(c, kChannelState));
    if (state == kStateLost && h_.random() % 2) {
      stop(c, "LOST");
    } else if (h_.random() % 40 == 0) {
      stop(c, "at random");
    } else if (c == kTrackChannel && !host.committed && h_.random() % 4 == 0) {
      commit_arms();
    } else if (traffic_ && time < host.apply + 8000 && h_.random() % 4 == 0) {
      load(c, nullptr, kOtherImage, 1);
    }
  }
  if (!traffic_) return;
  if (pending_.size() < 4 && h_.random() % 2) push_job();
  if (h_.random() % 4 == 0) load(h_.build.channels + h_.random() % (32 - h_.build.channels), nullptr, kOtherImage, 3);
  // A failed load leaves part of the other image in the code memory, so an L1C channel takes its
  // own code again.
  const unsigned job_channel = h_.random() % 2;
  if (h_.random() % 4 == 0 && job_channel_free(job_channel) &&
      h_.lite_read_ok(channel_register(job_channel, kChannelState)) == 0) {
    failed_load(job_channel);
    if (job_channel == 0) load(0, &code_[0], kImageBase, 0);
  }
}

// TRACKING MODEL WITH REACQUISITION TASKS
void LossMix::process(const std::vector<uint64_t>& record) {
  if (((record[0] >> 16) & 0xFFu) == kEventReacqDone) {
    done_[(record[0] >> 8) & 3u].push_back(record);
    return;
  }
  Mix::process(record);
}

// Each request of the model is paired with the channel's next EV_REACQ_DONE, whose sample is the
// task's first dwell. An L1C task is then decided by the model from that dwell on. The model has
// no CL reacquisition stage, so a CL task is checked only against the rule that a task on a
// blocked signal finds nothing.
void LossMix::resolve_tasks(uint64_t next) {
  for (unsigned c = 0; c < 4; c++) {
    while (resolved_[c] < requests_[c].size() && resolved_[c] < done_[c].size()) {
      const TaskRequest& task = requests_[c][resolved_[c]];
      const std::vector<uint64_t> done = done_[c][resolved_[c]];
      resolved_[c]++;
      const std::string what = "EV_REACQ_DONE of channel " + std::to_string(c) + " for the request at " +
                               std::to_string(task.request.sample);
      h_.expect(done[1] >= task.request.sample, what + ": first dwell after the request");
      if (task.config.signal != 1) {
        const BandSource source(bands_[task.config.band]);
        const mls::ReacqOutcome outcome =
            mls::run_reacq(task.request, reacq_, task.config, code_[c], kTmboc, done[1], source);
        const bool same = std::equal(outcome.event.begin(), outcome.event.end(), done.begin());
        h_.expect(same, what + " differs (seen, expected):" + beats_text(done, outcome.event.data(), 16));
        std::printf("channel %u reacquisition from %llu, first dwell %llu: %s\n", c,
                    static_cast<unsigned long long>(task.request.sample), static_cast<unsigned long long>(done[1]),
                    outcome.found ? "found" : "not found");
        if (outcome.found) {
          h_.expect(outcome.end + 2 >= next, what + ": reported before the model passed its load");
          at(outcome.end + 2, [this, c, outcome]() {
            model_->load(c, outcome.apply, outcome.load, mls::LoadKind::kReacq);
          });
          reacq_found_++;
        } else {
          reacq_missed_++;
        }
        continue;
      }
      const Fade* fade = fade_at(task.config.band, task.request.sample);
      const uint64_t last = done[1] + 3ull * reacq_.n * kL2Dwell;
      const bool blocked = fade != nullptr && fade->depth >= 1.0 &&
                           last < bands_[task.config.band].gap_end + fade->first + fade->length;
      std::printf("channel %u CL reacquisition from %llu, first dwell %llu, %s\n", c,
                  static_cast<unsigned long long>(task.request.sample), static_cast<unsigned long long>(done[1]),
                  blocked ? "inside a blockage" : "not inside a blockage");
      h_.expect(blocked, what + ": a CL task runs inside a blockage, where the test can judge it");
      h_.expect_eq((done[0] >> 32) & 1u, 0, what + ": a CL task on a blocked signal finds nothing");
      cl_tasks_++;
    }
  }
}

void LossMix::advance_model(uint64_t until) {
  resolve_tasks(model_time_);
  for (; model_time_ <= until; model_time_++) {
    while (!actions_.empty() && actions_.begin()->first <= model_time_) {
      auto action = std::move(actions_.begin()->second);
      actions_.erase(actions_.begin());
      action();
    }
    model_->step(bands_[0].at(model_time_), bands_[1].at(model_time_), model_time_);
    for (; logged_ < model_->request_log.size(); logged_++) {
      const mls::ReacqRequest& request = model_->request_log[logged_];
      requests_[request.channel].push_back(TaskRequest{request, config_at(request.channel, request.sample)});
      resolve_tasks(model_time_ + 1);
    }

    // STATE READS
    for (StateCheck& check : checks_) {
      if (check.time > model_time_ + kStateMargin) break;
      if (check.before < 0) check.before = static_cast<int>(model_->state(check.channel));
    }
    while (!checks_.empty() && checks_.front().time + kStateMargin <= model_time_) {
      const StateCheck check = checks_.front();
      checks_.pop_front();
      const unsigned state = model_->state(check.channel);
      if (check.before != static_cast<int>(state)) {
        states_skipped_++;
        continue;
      }
      h_.expect_eq(check.seen, state,
                   "channel " + std::to_string(check.channel) + " STATE at T " + std::to_string(check.time) +
                       " equal to the model's");
      states_compared_++;
    }
  }
}

// Records, loop-engine events and snapshots up to a cutoff below the model's time. The model
// stays kModelLag behind T between comparisons, because an EV_CONFIRM or EV_REACQ_DONE still on
// its way may hand it a load.
void LossMix::compare(const std::string& when, bool final) {
  h_.cycles(22 * 200);
  drain();
  const uint64_t now = h_.read_time();
  advance_model(final ? now : now - kModelLag);
  const uint64_t cutoff = model_time_ - 300;
  const mls::TrackModel& model = *model_;

  auto seen_before = [cutoff](const std::vector<std::vector<uint64_t>>& records) {
    std::vector<std::vector<uint64_t>> kept;
    for (const auto& record : records) {
      if (record[1] < cutoff) kept.push_back(record);
    }
    return kept;
  };
  auto expected_before = [cutoff](const auto& records) {
    std::remove_const_t<std::remove_reference_t<decltype(records)>> kept;
    for (const auto& record : records) {
      if (record[1] < cutoff) kept.push_back(record);
    }
    return kept;
  };
  const auto corr = seen_before(seen_corr_);
  const auto meas = seen_before(seen_meas_);
  const auto loop = seen_before(seen_loop_);
  const auto expected_corr = expected_before(model.corr_records);
  const auto expected_meas = expected_before(model.meas_records);
  const auto expected_loop = expected_before(model.events);
  std::printf("%s, up to T %llu: correlator records %zu seen, %zu expected; measurement records %zu, %zu; loop events "
              "%zu, %zu\n",
              when.c_str(), static_cast<unsigned long long>(cutoff), corr.size(), expected_corr.size(), meas.size(),
              expected_meas.size(), loop.size(), expected_loop.size());
  compare_records(h_, corr, expected_corr, "correlator record");
  compare_records(h_, meas, expected_meas, "measurement record");
  compare_records(h_, loop, expected_loop, "loop-engine event");
  h_.expect_eq(corr.size(), expected_corr.size(), "correlator records " + when);
  h_.expect_eq(meas.size(), expected_meas.size(), "measurement records " + when);
  h_.expect_eq(loop.size(), expected_loop.size(), "loop-engine events " + when);

  // A write to the frozen set may land after the dump that applies the set
  for (auto write = frozen_.begin(); write != frozen_.end();) {
    if (write->after >= cutoff) {
      ++write;
      continue;
    }
    bool applied = false;
    for (const auto& record : model.corr_records) {
      const unsigned channel = (record[0] >> 8) & 0xFFu;
      applied = applied || (channel == kTrackChannel && record[1] > write->stamp && record[1] <= write->after);
    }
    if (!applied) h_.expect_eq(write->resp, 2, "a write to a frozen shadow set answers SLVERR");
    write = frozen_.erase(write);
  }
}

void LossMix::run_loss() {
  open_faded_bands();
  setup_channels();
  program_recovery();
  load(kSpareChannel, &code_[kSpareChannel], kImageBase, 0);
  for (unsigned c = 0; c < 4; c++) configs_[c].emplace_back(0, config_[c]);
  host_[kTrackChannel].restart_at = h_.read_time();
  host_[kSpareChannel].restart_at = h_.read_time() + h_.random() % 3000;

  // RUN
  const uint64_t end = bands_[0].gap_end + run_end_;
  uint64_t next_decision = 0;
  uint64_t next_compare = h_.read_time() + 40000;
  for (;;) {
    h_.cycles(2000 + h_.random() % 4000);
    drain();
    const uint64_t time = h_.read_time();
    if (time >= end) break;
    traffic_ = time + 30000 < end;
    for (unsigned c = 0; c < 4; c++) {
      checks_.push_back(StateCheck{time, c, h_.lite_read_ok(channel_register(c, kChannelState))});
    }
    if (time >= next_decision) {
      decide(time);
      next_decision = time + 2000 + h_.random() % 4000;
    }
    for (auto entry = loaded_.begin(); entry != loaded_.end();) {
      if (time < entry->second + kLoadedSamples) {
        ++entry;
        continue;
      }
      stop_channel(entry->first);
      entry = loaded_.erase(entry);
    }
    if (time >= next_compare) {
      compare("at T " + std::to_string(time), false);
      next_compare = time + 40000;
    }
  }

  // END OF THE RUN
  auto tasks_left = [this]() {
    for (const auto& entry : tasks_) {
      if (!entry.second.empty()) return true;
    }
    return false;
  };
  const uint64_t deadline = h_.now() + 4'000'000;
  while (!pending_.empty() || tasks_left()) {
    h_.expect(h_.now() < deadline, "jobs and confirmations end before the deadline");
    h_.cycles(4000);
    drain();
  }
  const uint64_t last = h_.read_time();
  for (unsigned c = 0; c < 4; c++) {
    checks_.push_back(StateCheck{last, c, h_.lite_read_ok(channel_register(c, kChannelState))});
  }
  h_.cycles(22 * 2 * kStateMargin);
  compare("at the end", true);
  settle("at the end");
  h_.expect(checks_.empty(), "every STATE read judged");
  h_.expect_eq(h_.lite_read_ok(kCmdDrops), model_->cmd_drops, "CMD_DROPS equal to the model's dropped loads");
  for (unsigned c = 0; c < 4; c++) {
    size_t old = 0;
    for (const TaskRequest& task : requests_[c]) old += task.request.sample + kTaskLength < last;
    h_.expect(done_[c].size() <= requests_[c].size(), "every EV_REACQ_DONE of channel " + std::to_string(c) +
                                                          " belongs to a request of the model");
    h_.expect(done_[c].size() >= old, "every earlier request of channel " + std::to_string(c) + " has its EV_REACQ_DONE");
  }

  // SUMMARY
  unsigned losses = 0;
  unsigned lost = 0;
  unsigned tracks = 0;
  for (const auto& record : model_->events) {
    const unsigned code = (record[0] >> 16) & 0xFFu;
    losses += code == kEventLossOfLock;
    lost += code == kEventLost;
    tracks += code == kEventTrack;
  }
  unsigned returns = 0;
  unsigned reacqs = 0;
  unsigned previous[4] = {0, 0, 0, 0};
  for (const auto& record : model_->corr_records) {
    const unsigned channel = (record[0] >> 8) & 3u;
    const unsigned state = (record[0] >> 16) & 7u;
    returns += previous[channel] == 3 && state == 1;
    reacqs += previous[channel] != 4 && state == 4;
    previous[channel] = state;
  }
  std::printf("%zu correlator, %zu measurement records and %zu loop-engine events equal to the model's: %u EV_TRACK, %u "
              "EV_LOSS_OF_LOCK, %u returns from COAST, %u entries into REACQ, %u reacquisitions found and %u not found, "
              "%u CL tasks on a blocked signal, %u EV_LOST\n",
              seen_corr_.size(), seen_meas_.size(), seen_loop_.size(), tracks, losses, returns, reacqs, reacq_found_,
              reacq_missed_, cl_tasks_, lost);
  std::printf("%u host starts (%u on E1), %u host stops, %u STATE reads compared and %u skipped at a state change, %u results "
              "equal to the model's, %u EV_CONFIRM (%u confirmed), %u pushes refused, %u master-port errors, %u loads "
              "dropped by the loop engine\n",
              host_starts_, starts_e1_, host_stops_, states_compared_, states_skipped_, checked_, confirms_, confirmed_,
              jobs_refused_,
              master_errors_, model_->cmd_drops);
}

void test_random_loss(Harness& h) {
  LossMix mix(h);
  mix.run_loss();
}

void test_random_loss_e1(Harness& h) {
  LossMix mix(h);
  mix.draw_e1_channels();
  mix.run_loss();
}

void test_random_mix(Harness& h) {
  Mix mix(h, false);
  mix.run();
}

void test_random_mix_e1(Harness& h) {
  Mix mix(h, false);
  mix.draw_e1_channels();
  mix.run();
}

void test_random_mix_fast(Harness& h) {
  Mix mix(h, true);
  mix.run();
}

TestRegistrar random_mix("random_mix", test_random_mix);
TestRegistrar random_mix_fast("random_mix_fast", test_random_mix_fast);
TestRegistrar random_mix_e1("random_mix_e1", test_random_mix_e1);
TestRegistrar random_loss("random_loss", test_random_loss);
TestRegistrar random_loss_e1("random_loss_e1", test_random_loss_e1);

}  // namespace

}  // namespace tb
