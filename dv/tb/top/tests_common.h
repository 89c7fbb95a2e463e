#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <limits>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "model_frontend.h"
#include "rings.h"
#include "scenario_io.h"

namespace tb {

// Registers a top-level test under its name.
struct TestRegistrar {
  TestRegistrar(const char* name, std::function<void(Harness&)> test);
};

constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x010;
constexpr uint16_t kStatus = 0x014;
constexpr uint16_t kJobWord = 0x200;
constexpr uint16_t kJobPush = 0x220;
constexpr uint16_t kJobStatus = 0x224;
constexpr uint16_t kJobCtrl = 0x228;
constexpr uint16_t kChannel = 0x1000;
constexpr uint16_t kCommit = 0x30;
constexpr unsigned kEventAcqResult = 0x01;
constexpr uint64_t kEventRingBase = 0x0000'0012'3400'0000ull;
constexpr uint16_t kLoadAddrLo = 0x360;
constexpr uint16_t kLoadAddrHi = 0x364;
constexpr uint16_t kLoadWords = 0x368;
constexpr uint16_t kLoadCmd = 0x36C;
constexpr uint16_t kLoadStatus = 0x370;
constexpr uint16_t kErrStatus = 0x028;
constexpr unsigned kEventLoadDone = 0x0C;
constexpr unsigned kEventLoadError = 0x0D;
constexpr unsigned kEventLoadRefused = 0x15;
constexpr uint64_t kImageBase = 0x0000'0000'8000'0000ull;
// ACQUISITION ON A GENERATED SCENARIO
struct AcqSettings {
  std::string scenario;
  unsigned cap_shift = 2;
  int bin_first = -3;
  unsigned bin_count = 7;
  bool expect_bad = false;
};

constexpr uint16_t kTimeLo = 0x018;
constexpr uint16_t kSnapEpochLo = 0x040;
constexpr uint16_t kSnapEpochHi = 0x044;
constexpr uint16_t kSnapPeriod = 0x048;
constexpr uint16_t kSnapCtrl = 0x04C;
constexpr uint16_t kUpdateLatency = 0x054;
constexpr uint16_t kLoopProfile = 0x400;
constexpr uint16_t kLockPli = 0x480;
constexpr uint16_t kPromptMin = 0x488;
constexpr uint16_t kLockCounts = 0x48C;
constexpr uint16_t kCn0Ctrl = 0x490;
constexpr uint16_t kChannelCmd = 0x34;
constexpr uint16_t kChannelState = 0x38;
constexpr uint16_t kStartCarrRate = 0x40;
constexpr uint32_t kLatencyTarget = 9000;
constexpr uint64_t kCorrRingBase = 0x0000'0012'3800'0000ull;
constexpr uint64_t kMeasRingBase = 0x0000'0012'3C00'0000ull;
constexpr unsigned kEventTrack = 0x13;
// Cycle of the start of frame 0, bounded from TIME_LO reads. A read that returns T was sampled
// in some cycle between its request and its response, which bounds the offset on both sides.
struct FrameClock {
  int64_t low = std::numeric_limits<int64_t>::min();
  int64_t high = std::numeric_limits<int64_t>::max();
};

std::string beats_text(const std::vector<uint64_t>& seen, const uint64_t* expected, unsigned beats);

template <typename Record>
void compare_records(Harness& h, const std::vector<std::vector<uint64_t>>& seen, const std::vector<Record>& expected,
                     const std::string& what) {
  for (size_t k = 0; k < seen.size(); k++) {
    h.expect(k < expected.size(), what + " " + std::to_string(k) + " beyond the model's records");
    const bool same = std::equal(expected[k].begin(), expected[k].end(), seen[k].begin());
    h.expect(same, what + " " + std::to_string(k) + " differs (seen, expected):" +
                       beats_text(seen[k], expected[k].data(), static_cast<unsigned>(expected[k].size())));
  }
}

struct TrackRun {
  std::vector<std::vector<uint64_t>> corr;
  std::vector<std::vector<uint64_t>> meas;
  std::vector<std::vector<uint64_t>> events;
};

// Optional shadow-set commit in the sample of a chosen dump.
struct CommitPlan {
  bool enabled = false;
  unsigned channel = 0;
  unsigned dump_index = 0;  // dump of the channel whose sample is the stamp
  mls::ChannelConfig config;
};

struct TrackPlan {
  std::string scenario = "track_l1c";
  uint64_t length = 60000;  // samples after the first start
  uint32_t prompt_min = 0;
  unsigned loss_dumps = 20;
  bool same_sample = true;  // every channel dumps on the same sample
  const std::vector<mls::Sample>* delivered = nullptr;  // conditioned stream in scenario order
};

constexpr unsigned kEventConfirm = 0x02;

inline uint16_t fe_register(unsigned band, uint16_t offset) { return static_cast<uint16_t>(0x100 + 0x40 * band + offset); }
uint16_t channel_register(unsigned channel, uint16_t offset);
uint16_t channel_register(unsigned channel, uint16_t offset);
std::string hex(uint32_t value);
std::vector<uint16_t> mapped_registers(const Harness& h);
void check_reads_against_model(Harness& h);
mls::AcqJob idle_job(unsigned id, unsigned points);
void program_channel(Harness& h, unsigned channel, const mls::ChannelConfig& config);
unsigned push_job(Harness& h, const mls::AcqJob& job);
inline unsigned primary_words(const Harness& h) { return (h.build.code_chips + 31) / 32; }

void write_image(Harness& h, uint64_t base, const mls::ChannelCode& code);
uint32_t start_load(Harness& h, uint64_t base, unsigned words, uint32_t command);
// Sample T of every successful reload report of an image after a given sample, from the
// read beats of the image's last word.
std::vector<uint64_t> reload_reports(const Harness& h, uint64_t image, unsigned words, uint64_t after);
void load_code(Harness& h, Ring& events, unsigned channel, const mls::ChannelCode& code);
void run_acquisition(Harness& h, const AcqSettings& settings);
inline std::string case_folder(const std::string& name) { return std::string(CASES_OUT) + "/" + name; }

mls::LoopSettings track_settings();
void program_loop(Harness& h, const mls::LoopSettings& settings);
void calibrate(Harness& h, FrameClock& clock);
bool write_in_sample(Harness& h, const FrameClock& clock, uint64_t time, uint16_t address, uint32_t data);
mls::TrackStart truth_at(const mls::Scenario& scenario, uint64_t gap_end, uint64_t apply);
uint64_t start_channel(Harness& h, const FrameClock& clock, const mls::Scenario& scenario, uint64_t gap_end,
                       unsigned channel, mls::TrackStart& start);
void run_tracking(Harness& h, unsigned channels, const CommitPlan& plan, const TrackPlan& track = TrackPlan{});
// TRACKING RUN AGAINST THE MODEL
struct TrackCase {
  std::string scenario;
  unsigned channels = 4;
  mls::LoopSettings loop = track_settings();
  uint64_t length = 60000;  // samples after the first start
  unsigned dump_chips = 0;  // 0 keeps one code period
  bool invert_secondary = false;
  uint32_t snap_period = 2046;
  int64_t snap_avoid = -1;  // stream index kept halfway between two snapshots
  unsigned irq_enable = 0;
};

struct TrackResult {
  uint64_t gap_end = 0;
  uint64_t first_stamp = 0;
  uint64_t last_time = 0;
  TrackRun seen;
  std::unique_ptr<mls::TrackModel> model;
};

// The poll runs after every chunk of the run with the current T. It may add delivery segments
// and holes before the model runs.
struct TrackHooks {
  std::function<void(Harness&, uint64_t, const TrackRun&)> poll;
  std::function<void(Harness&, uint64_t)> finish;  // once with the last T, before the model runs
  mls::Delivery delivery;
};

TrackResult run_case(Harness& h, const TrackCase& plan, TrackHooks& hooks);
void compare_case(Harness& h, const TrackCase& plan, const TrackResult& result);
mls::ChannelState confirmed_load(const mls::AcqJob& job, const mls::ChannelConfig& config, unsigned points,
                                 const std::vector<uint64_t>& result, const std::vector<uint64_t>& confirm,
                                 uint64_t apply);

}  // namespace tb
