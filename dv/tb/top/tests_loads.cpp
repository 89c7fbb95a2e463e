#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

// REGISTERS, STATES AND EVENTS
constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kCmdDrops = 0x49C;
constexpr uint16_t kReruns = 0x4AC;
constexpr uint16_t kServed = 0x520;
constexpr unsigned kStateTrack = 2;
constexpr unsigned kStateReacq = 4;
constexpr unsigned kStateLost = 5;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr unsigned kEventLoadLate = 0x05;
constexpr unsigned kEventUpdateLate = 0x06;
constexpr uint32_t kShortDelay = 2;
constexpr uint64_t kTmbocMask = 0x20000051u;

unsigned channel_of(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned code_of(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
unsigned state_of(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 7u; }

template <typename Record>
std::string states_of(const std::vector<Record>& records, unsigned channel) {
  std::string states;
  for (const auto& record : records) {
    if (((record[0] >> 8) & 0xFFu) == channel) states += static_cast<char>('0' + ((record[0] >> 16) & 7u));
  }
  return states;
}

// UPDATE_DELAY as written by the test, from a sample on
struct DelayChange {
  uint64_t time;
  uint32_t delay;
};

uint32_t delay_at(const std::vector<DelayChange>& changes, uint32_t initial, uint64_t time) {
  uint32_t delay = initial;
  for (const DelayChange& change : changes) {
    if (change.time <= time) delay = change.delay;
  }
  return delay;
}

// Episode with refused reacquisition loads. Once a channel is in REACQ after the signal is back,
// UPDATE_DELAY drops to two samples, so every reacquisition load that ends meanwhile arrives
// after its apply sample. The delay is restored after the given number of refusals.
struct RefusalPlan {
  EpisodePlan episode;
  uint64_t short_after = 0;  // stream sample from which the delay may be shortened
  unsigned refusals = 1;     // 0 keeps the short delay to the end
};

struct RefusalRun {
  EpisodeRun run;
  std::vector<DelayChange> delays;
  unsigned refused = 0;
  std::vector<uint32_t> served;  // SERVED read at each EV_REACQ_DONE
};

RefusalRun run_refusals_design(Harness& h, RefusalPlan& plan, const mls::Scenario& scenario) {
  RefusalRun result;
  bool shortened = false;
  bool done = false;
  plan.episode.poll_samples = 500;
  plan.episode.poll = [&](Harness& harness, EpisodeRun& run, size_t first_new) {
    for (size_t k = first_new; k < run.events.size(); k++) {
      if (code_of(run.events[k]) == kEventReacqDone) result.served.push_back(harness.lite_read_ok(kServed));
      if (code_of(run.events[k]) != kEventLoadLate) continue;
      result.refused++;
      std::printf("EV_LOAD_LATE of channel %u at %llu\n", channel_of(run.events[k]),
                  static_cast<unsigned long long>(run.events[k][1]));
      if (shortened && plan.refusals != 0 && result.refused >= plan.refusals) {
        harness.lite_write_ok(kUpdateDelay, plan.episode.loop.update_delay);
        result.delays.push_back(DelayChange{harness.read_time(), plan.episode.loop.update_delay});
        shortened = false;
        done = true;
      }
    }
    if (shortened || done || run.gap_end == 0) return;
    const uint64_t now = harness.read_time();
    if (now < run.gap_end + plan.short_after) return;
    for (unsigned c = 0; c < plan.episode.channels; c++) {
      if (harness.lite_read_ok(channel_register(c, kChannelState)) != kStateReacq) continue;
      harness.lite_write_ok(kUpdateDelay, kShortDelay);
      result.delays.push_back(DelayChange{harness.read_time(), kShortDelay});
      std::printf("UPDATE_DELAY %u from %llu\n", kShortDelay, static_cast<unsigned long long>(result.delays.back().time));
      shortened = true;
      return;
    }
  };
  result.run = run_episode_design(h, plan.episode, scenario);
  return result;
}

// Model of the run. Each EV_REACQ_DONE is modelled when the model reaches its first dwell. Its
// estimate is the latest request of the model that reproduces the event, because a rerun and a
// new request of the same channel share one flag and one stored estimate. The load is refused
// when the design reported EV_LOAD_LATE for the channel within a few samples of the task's end.
EpisodeModel run_refusals_model(Harness& h, const RefusalPlan& plan, const mls::Scenario& scenario,
                                const RefusalRun& refusal) {
  const EpisodePlan& episode = plan.episode;
  const EpisodeRun& run = refusal.run;
  EpisodeModel model;
  model.track = std::make_unique<mls::TrackModel>(h.build, kTmbocMask, episode.loop);
  mls::TrackModel& track = *model.track;
  const uint32_t delay = episode.loop.update_delay;
  for (unsigned c = 0; c < episode.channels; c++) {
    track.add_channel(c, episode_config(episode, scenario), scenario.code, 0);
    track.start(c, run.stamps[c], truth_at(scenario, run.gap_end, run.stamps[c] + delay));
  }
  const StreamSource source(scenario, run.gap_end);
  std::vector<std::vector<std::vector<uint64_t>>> done(episode.channels);
  std::vector<std::vector<uint64_t>> late(episode.channels);
  for (const auto& record : run.events) {
    if (code_of(record) == kEventReacqDone) done.at(channel_of(record)).push_back(record);
    if (code_of(record) == kEventLoadLate) late.at(channel_of(record)).push_back(record[1]);
  }
  std::vector<size_t> next(episode.channels, 0);
  struct Load {
    unsigned channel;
    mls::ReacqOutcome outcome;
    uint64_t refused_at;
  };
  std::multimap<uint64_t, Load> loads;
  std::vector<mls::EventRecord> expected;
  size_t change = 0;
  for (uint64_t time = run.stamps.front(); time <= run.last_time; time++) {
    for (; change < refusal.delays.size() && refusal.delays[change].time <= time; change++) {
      track.set_update_delay(refusal.delays[change].delay);
    }
    for (auto entry = loads.find(time); entry != loads.end() && entry->first == time; ++entry) {
      const Load& load = entry->second;
      track.load(load.channel, load.outcome.apply, load.outcome.load, mls::LoadKind::kReacq, load.refused_at);
    }
    const mls::Sample sample = source.at(time);
    track.step(scenario.config.band == 0 ? sample : mls::Sample{}, scenario.config.band == 1 ? sample : mls::Sample{},
               time);

    // TASKS WHOSE FIRST DWELL IS THE NEXT SAMPLE
    for (unsigned c = 0; c < episode.channels; c++) {
      if (next[c] >= done[c].size() || done[c][next[c]][1] != time + 1) continue;
      const std::vector<uint64_t>& seen = done[c][next[c]++];
      std::vector<const mls::ReacqRequest*> candidates;
      for (const mls::ReacqRequest& request : track.request_log) {
        if (request.channel == c) candidates.push_back(&request);
      }
      if (candidates.empty()) {
        h.expect(false, "EV_REACQ_DONE of channel " + std::to_string(c) + " without a request of the model");
        continue;
      }
      mls::ReacqOutcome chosen;
      bool matched = false;
      for (auto candidate = candidates.rbegin(); candidate != candidates.rend() && !matched; ++candidate) {
        mls::ReacqSettings settings = episode.reacq;
        settings.update_delay = delay;
        mls::ReacqOutcome outcome = mls::run_reacq(**candidate, settings, episode_config(episode, scenario), scenario.code,
                                                   kTmbocMask, seen[1], source);
        settings.update_delay = delay_at(refusal.delays, delay, outcome.end);
        outcome = mls::run_reacq(**candidate, settings, episode_config(episode, scenario), scenario.code, kTmbocMask,
                                 seen[1], source);
        if (candidate == candidates.rbegin()) chosen = outcome;
        if (std::equal(outcome.event.begin(), outcome.event.end(), seen.begin())) {
          chosen = outcome;
          matched = true;
        }
      }
      expected.push_back(chosen.event);
      uint64_t refused_at = 0;
      for (uint64_t report : late[c]) {
        if (report >= chosen.end && report <= chosen.end + 3000) refused_at = report;
      }
      std::printf("model: task of channel %u from %llu, %s%s\n", c, static_cast<unsigned long long>(seen[1]),
                  chosen.found ? "found" : "not found", refused_at != 0 ? ", load refused" : "");
      if (!chosen.found) continue;
      const uint64_t served = refused_at != 0 ? refused_at : chosen.end + 2;
      loads.emplace(std::max(served, time + 1), Load{c, chosen, refused_at});
    }
  }
  model.reacq_events = expected;
  return model;
}

// Late rate and status updates of the short-delay window are counted, not compared, because
// the lane applies them at once rather than at their apply sample.
void compare_refusals(Harness& h, const RefusalRun& refusal, const EpisodeModel& model, unsigned channels) {
  EpisodeRun run = refusal.run;
  const size_t before = run.events.size();
  run.events.erase(std::remove_if(run.events.begin(), run.events.end(),
                                  [](const std::vector<uint64_t>& record) { return code_of(record) == kEventUpdateLate; }),
                   run.events.end());
  std::printf("%zu EV_UPDATE_LATE left out of the comparison\n", before - run.events.size());
  compare_episode(h, run, model, channels);
}

RefusalPlan refused_reacq_plan(unsigned channels) {
  RefusalPlan plan;
  plan.episode = episode_plan("recovery_episode");
  plan.episode.length = 118000;
  plan.episode.channels = channels;
  plan.episode.arm_s1 = 2;
  plan.episode.loop.lock_dumps = 2;
  plan.episode.loop.pullin_limit = 20;
  plan.episode.loop.reacq_timeout = 12;
  plan.short_after = 56000;  // end of the blockage
  plan.refusals = channels;
  return plan;
}

}  // namespace

// REFUSED REACQUISITION LOAD AND ITS RERUN
// The loads found on the returned signal are refused. The channel stays in REACQ, the rerun
// loads it and it returns to TRACK.
void run_refused_reacq(Harness& h, unsigned channels) {
  RefusalPlan plan = refused_reacq_plan(channels);
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.episode.scenario));
  const RefusalRun refusal = run_refusals_design(h, plan, scenario);
  const EpisodeModel model = run_refusals_model(h, plan, scenario, refusal);
  compare_refusals(h, refusal, model, channels);

  h.expect_eq(refusal.refused, channels, "one refused load per channel");
  h.expect_eq(h.lite_read_ok(kReruns), channels, "RERUNS counts one rerun per refusal");
  for (unsigned c = 0; c < channels; c++) {
    const std::string name = "channel " + std::to_string(c);
    uint64_t refused_at = 0;
    for (const auto& record : refusal.run.events) {
      if (code_of(record) == kEventLoadLate && channel_of(record) == c) refused_at = record[1];
    }
    // From the refusal on the channel must read REACQ until the rerun's load applies, then
    // PULL_IN and TRACK.
    std::string after;
    for (const auto& record : refusal.run.corr) {
      if (channel_of(record) == c && record[1] > refused_at) after += static_cast<char>('0' + state_of(record));
    }
    std::printf("%s after the refusal: %s\n", name.c_str(), after.c_str());
    h.expect(refused_at != 0, name + " had its load refused");
    h.expect(!after.empty() && after[0] == '0' + kStateReacq, name + " stays in REACQ after the refusal");
    const size_t pull_in = after.find('1');
    h.expect(pull_in != std::string::npos && after.find('2', pull_in) != std::string::npos,
             name + " is loaded by the rerun and reaches TRACK");
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), model.track->state(c), name + " STATE equals the model's");
  }
  h.expect_eq(h.lite_read_ok(kCmdDrops), model.track->cmd_drops, "CMD_DROPS equals the model's dropped loads");
}

void test_load_refused_reacq(Harness& h) { run_refused_reacq(h, 2); }

// RERUN OF A REFUSED REACQUISITION LOAD
// The delay is short from the first REACQ on. The rerun must repeat the task with the stored
// estimate, load the channel and take it to TRACK, and SERVED counts the request and the rerun
// once each.
void test_reacq_rerun(Harness& h) {
  RefusalPlan plan;
  plan.episode = episode_plan("recovery_episode");
  plan.episode.length = 118000;
  plan.episode.arm_s1 = 2;
  plan.episode.loop.lock_dumps = 2;
  plan.episode.loop.pullin_limit = 20;
  plan.short_after = 0;
  plan.refusals = 1;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.episode.scenario));
  const RefusalRun refusal = run_refusals_design(h, plan, scenario);
  const EpisodeModel model = run_refusals_model(h, plan, scenario, refusal);
  compare_refusals(h, refusal, model, 1);

  const auto tasks = events_with(refusal.run.events, {kEventReacqDone});
  const auto refusals = events_with(refusal.run.events, {kEventLoadLate});
  size_t refused_task = tasks.size();
  for (size_t k = 0; k < tasks.size() && !refusals.empty(); k++) {
    if (tasks[k][1] < refusals.front()[1]) refused_task = k;
  }
  h.expect_eq(refusal.refused, 1, "one load refused");
  h.expect_eq(h.lite_read_ok(kReruns), 1, "RERUNS counts one rerun pulse");
  h.expect(refused_task + 1 < tasks.size(), "a rerun follows the refused task");
  if (refused_task + 1 < tasks.size() && refused_task + 1 < refusal.served.size()) {
    h.expect_eq(refusal.served[refused_task + 1], refusal.served[refused_task] + 1, "SERVED counts the rerun once");
  }
  const std::string states = states_of(refusal.run.corr, 0);
  std::printf("channel 0 states: %s\n", states.c_str());
  const size_t reacq = states.find('4');
  const size_t pull_in = reacq == std::string::npos ? reacq : states.find('1', reacq);
  h.expect(pull_in != std::string::npos && states.find('2', pull_in) != std::string::npos,
           "the rerun's load takes the channel through PULL_IN to TRACK");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), model.track->state(0), "STATE equals the model's");
}

// REPEATED REFUSALS ENDING IN LOST
// The delay stays short, so every reacquisition load and every rerun is refused. The REACQ
// time-out runs from the request alone and the episode ends in LOST within its bound.
void test_reacq_refusals_lost(Harness& h) {
  RefusalPlan plan = refused_reacq_plan(1);
  plan.episode.length = 118000;
  // Each attempt must hold a task and its rerun, each of which ends in the fine dwell.
  plan.episode.loop.reacq_timeout = 8;
  plan.episode.loop.reacq_attempts = 2;
  plan.refusals = 0;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.episode.scenario));
  const RefusalRun refusal = run_refusals_design(h, plan, scenario);
  const EpisodeModel model = run_refusals_model(h, plan, scenario, refusal);
  compare_refusals(h, refusal, model, 1);

  const mls::LoopSettings& loop = plan.episode.loop;
  const unsigned bound = loop.coast_window + loop.pullin_limit + loop.reacq_attempts * (loop.reacq_timeout + loop.pullin_limit);
  const uint64_t bound_samples = 4092 * uint64_t{bound + loop.reacq_attempts} + loop.reacq_attempts * loop.update_delay;
  uint64_t loss_at = 0;
  uint64_t lost_at = 0;
  unsigned losses = 0;
  unsigned lost = 0;
  for (const auto& record : refusal.run.events) {
    if (channel_of(record) != 0) continue;
    if (code_of(record) == kEventLossOfLock) {
      losses++;
      loss_at = record[1];
    }
    if (code_of(record) == kEventLost) {
      lost++;
      lost_at = record[1];
    }
  }
  unsigned kept = 0;
  for (const auto& record : refusal.run.corr) kept += channel_of(record) == 0 && record[1] > loss_at && record[1] <= lost_at;
  std::printf("%u refusals, EV_LOST %u kept dumps and %llu samples after the loss, bound %u dumps and %llu samples\n",
              refusal.refused, kept, static_cast<unsigned long long>(lost_at - loss_at), bound,
              static_cast<unsigned long long>(bound_samples));
  h.expect(refusal.refused >= 2, "the load and its rerun are refused");
  h.expect_eq(losses, 1, "one EV_LOSS_OF_LOCK");
  h.expect_eq(lost, 1, "one EV_LOST");
  h.expect(lost_at > loss_at && kept <= bound, "the episode ends within the bound in kept dumps");
  h.expect(lost_at - loss_at <= bound_samples, "the episode ends within the bound in samples");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateLost, "STATE reads LOST");
  h.expect(states_of(refusal.run.corr, 0).find('1', states_of(refusal.run.corr, 0).find('4')) == std::string::npos,
           "no refused load moves the channel out of REACQ");
}

// REFUSED CONFIRMATION LOAD
// The pilot job of acq_confirm_track with a two-sample UPDATE_DELAY, so the confirmation's load
// is refused. The channel must stay IDLE, and the rerun of the confirmation from rank 0, with
// the delay restored, loads it and takes it to TRACK.
void test_load_refused_confirm(Harness& h) {
  const mls::Scenario scenario = mls::load_scenario(case_folder("track_l1c"));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned points = h.build.fft_points;
  h.expect(points >= 4096, "the pilot search needs at least 4,096 points");

  // FRONT END, RINGS, LOOP AND CHANNEL
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder("track_l1c") + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  ring_program(h, events, 2, kEventRingBase, 6);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  const mls::LoopSettings settings = track_settings();
  program_loop(h, settings);
  program_channel(h, 0, scenario.config);
  load_code(h, events, 0, scenario.code);
  h.lite_write_ok(kUpdateDelay, kShortDelay);
  const uint64_t shortened_at = h.read_time();

  // JOB WITH CONFIRMATION
  mls::AcqJob job;
  job.id = 0x3D;
  job.channel = 0;
  job.band = band;
  job.signal = 0;
  job.confirm = true;
  job.cap_shift = 2;
  job.carr_word = static_cast<uint32_t>(std::llround((scenario.value("doppler_cycles_per_sample") + 60.0 / 16.368e6) * 4294967296.0));
  job.code_rate = 0x40000000u;
  job.dwell = 4 * scenario.config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2 * points / scenario.config.code_len + 1;
  job.confirm_m = 1;
  job.confirm_n = 2;
  job.confirm_thr = 0x60;
  h.expect_eq(push_job(h, job), 0, "job push");

  // EVENTS UNTIL THE RERUN'S CONFIRMATION
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<uint64_t> result;
  std::vector<std::vector<uint64_t>> confirmed;
  uint64_t refused_at = 0;
  uint64_t restored_at = 0;
  uint32_t state_after_refusal = 0xFF;
  const uint64_t deadline = h.now() + 22ull * 400000;
  while (confirmed.size() < 2 && h.now() < deadline) {
    h.cycles(22 * 200);
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) {
      std::printf("event 0x%02x flags 0x%02x at %llu\n", code_of(record), static_cast<unsigned>((record[0] >> 32) & 0xFFu),
                  static_cast<unsigned long long>(record[1]));
      seen_events.push_back(record);
      if (code_of(record) == kEventAcqResult && result.empty()) result = record;
      if (code_of(record) == kEventConfirm && ((record[0] >> 32) & 1u)) confirmed.push_back(record);
      if (code_of(record) == kEventLoadLate && refused_at == 0) {
        refused_at = record[1];
        h.lite_write_ok(kUpdateDelay, settings.update_delay);
        restored_at = h.read_time();
        state_after_refusal = h.lite_read_ok(channel_register(0, kChannelState));
      }
    }
  }
  h.expect(!result.empty(), "the job ends");
  h.expect(refused_at != 0, "the confirmation's load is refused");
  h.expect_eq(state_after_refusal, 0, "the channel stays IDLE after the refusal");
  h.expect_eq(confirmed.size(), 2, "the rerun confirms a candidate again");
  if (result.empty() || confirmed.size() < 2 || refused_at == 0) return;

  // BOTH LOADS OF THE MODEL
  const uint64_t rounds_first = confirmed[0][2] & 0xFu;
  const uint64_t rounds_rerun = confirmed[1][2] & 0xFu;
  const uint64_t apply_first = confirmed[0][1] + 3 * rounds_first * job.dwell - 1 + kShortDelay;
  const uint64_t apply = confirmed[1][1] + 3 * rounds_rerun * job.dwell - 1 + settings.update_delay;
  h.expect(confirmed[1][1] > refused_at, "the rerun dwells after the refusal");
  const mls::ChannelState refused_phase = confirmed_load(job, scenario.config, points, result, confirmed[0], apply_first);
  const mls::ChannelState phase = confirmed_load(job, scenario.config, points, result, confirmed[1], apply);
  mls::TrackModel model(h.build, kTmbocMask, settings);
  model.add_channel(0, scenario.config, scenario.code, 0);

  // RUN AND COLLECT
  const uint64_t stream_end = gap_end + scenario.samples.size();
  const uint64_t end_time = std::min<uint64_t>(stream_end - 100, apply + 40000);
  h.expect(apply + 20000 < stream_end, "the stream outlasts the load by 20,000 samples");
  while (h.read_time() < end_time) {
    h.cycles(22 * 1000);
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  }
  h.cycles(22 * 100);
  for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
  for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  const uint64_t last_time = h.read_time();
  const StreamSource source(scenario, gap_end);
  model.set_update_delay(kShortDelay);
  for (uint64_t time = std::min(shortened_at, apply_first); time <= last_time; time++) {
    if (time == restored_at) model.set_update_delay(settings.update_delay);
    if (time == refused_at) model.load(0, apply_first, refused_phase, mls::LoadKind::kConfirm, refused_at);
    if (time + 1 == apply) model.load(0, apply, phase);
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }

  // RECORDS AND EVENTS
  size_t expected = 0;
  for (const auto& record : model.corr_records) expected += record[1] + 50 < last_time;
  std::printf("correlator records: %zu seen, %zu expected\n", seen_corr.size(), expected);
  h.expect(seen_corr.size() >= expected && expected >= 4, "every dump of the model has a correlator record");
  compare_records(h, seen_corr, model.corr_records, "correlator record");
  const auto loop_events = events_with(seen_events, {kEventTrack, kEventLossOfLock, kEventLost, kEventLoadLate,
                                                      kEventUpdateLate, 0x11});
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  h.expect_eq(h.lite_read_ok(kReruns), 1, "RERUNS counts one rerun pulse");
  h.expect_eq(h.lite_read_ok(kCmdDrops), 0, "no load dropped");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateTrack, "channel in TRACK");
}

namespace {
const TestRegistrar kLoadRefusedConfirm("load_refused_confirm", test_load_refused_confirm);
const TestRegistrar kLoadRefusedReacq("load_refused_reacq", test_load_refused_reacq);
const TestRegistrar kReacqRerun("reacq_rerun", test_reacq_rerun);
const TestRegistrar kReacqRefusalsLost("reacq_refusals_lost", test_reacq_refusals_lost);
}  // namespace

}  // namespace tb
