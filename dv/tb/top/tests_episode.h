#pragma once

#include <cstdint>
#include <functional>
#include <initializer_list>
#include <memory>
#include <string>
#include <vector>

#include "mls_model.h"
#include "tests_common.h"

namespace tb {

constexpr uint16_t kReacqDwell = 0x52C;
constexpr uint16_t kReacqStep = 0x530;
constexpr uint16_t kReacqTask = 0x534;
constexpr unsigned kEventReacqDone = 0x09;

struct EpisodeRun;

struct EpisodePlan {
  std::string scenario;
  uint64_t length = 100000;
  unsigned channels = 1;
  mls::LoopSettings loop;
  int32_t loss_pli = 16384;
  mls::ReacqSettings reacq;
  uint32_t snap_period = 0;  // 0 for no snapshots
  unsigned arm_s1 = 0;        // 0 keeps the scenario's spacing
  unsigned arm_s2 = 0;
  uint32_t poll_samples = 2000;
  bool starts_in_one_dump = false;  // every start applies in one integration, just after its start
  // Called after every poll of the rings with the index of the first new event
  std::function<void(Harness&, EpisodeRun&, size_t)> poll;
};

struct EpisodeRun {
  std::vector<std::vector<uint64_t>> corr;
  std::vector<std::vector<uint64_t>> events;
  std::vector<std::vector<uint64_t>> meas;
  std::vector<uint64_t> stamps;
  uint64_t snap_epoch = 0;
  uint64_t gap_end = 0;
  uint64_t last_time = 0;
};

class StreamSource : public mls::SampleSource {
 public:
  StreamSource(const mls::Scenario& scenario, uint64_t gap_end)
      : scenario_(scenario),
        gap_end_(gap_end),
        width_(static_cast<unsigned>(scenario.value("width"))),
        format_(static_cast<unsigned>(scenario.value("format"))) {}
  mls::Sample at(uint64_t time) const override {
    if (time < gap_end_ || time >= gap_end_ + scenario_.samples.size()) return mls::Sample{0, 0, true};
    return mls::to_level(scenario_.samples[time - gap_end_], width_, format_);
  }

 private:
  const mls::Scenario& scenario_;
  uint64_t gap_end_;
  unsigned width_;
  unsigned format_;
};

struct ReacqLoad {
  unsigned channel = 0;
  mls::ReacqOutcome outcome;
};

struct EpisodeModel {
  std::unique_ptr<mls::TrackModel> track;
  std::vector<mls::EventRecord> reacq_events;
  std::vector<ReacqLoad> loads;  // found tasks with their state loads
};

EpisodePlan episode_plan(const std::string& scenario);
mls::ChannelConfig episode_config(const EpisodePlan& plan, const mls::Scenario& scenario);
EpisodeRun run_episode_design(Harness& h, const EpisodePlan& plan, const mls::Scenario& scenario);
std::vector<std::vector<uint64_t>> events_with(const std::vector<std::vector<uint64_t>>& events,
                                               std::initializer_list<unsigned> codes);
void compare_episode(Harness& h, const EpisodeRun& run, const EpisodeModel& model, unsigned channels);
// EV_PARITY records and ERR_STATUS bit 3 against the model's events.
void compare_parity(Harness& h, const std::vector<std::vector<uint64_t>>& seen_events,
                    const std::vector<mls::EventRecord>& expected);

}  // namespace tb
