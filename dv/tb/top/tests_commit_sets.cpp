#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tests_common.h"

namespace tb {

namespace {

constexpr uint64_t kTmbocMask = 0x20000051u;
constexpr uint16_t kUpdateDelay = 0x030;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr unsigned kEventLoadLate = 0x05;
constexpr unsigned kEventUpdateLate = 0x06;
constexpr unsigned kEventSync = 0x10;
constexpr unsigned kEventCycleSlip = 0x11;
constexpr unsigned kEventChanError = 0x16;

uint32_t cfg_word(const mls::ChannelConfig& set, unsigned profile) {
  return (set.signal & 1u) | set.band << 1 | set.arm_s1 << 2 | set.arm_s2 << 6 | profile << 11 | (set.signal >> 1) << 19;
}

template <typename Record>
unsigned record_channel(const Record& record) {
  return (record[0] >> 8) & 0xFFu;
}

// LOOP SET AT A DUMP BOUNDARY
// L1C channels in both lanes track, four on 93-chip dumps that share every boundary, one on
// 33-chip and one on 31-chip dumps that often dump alone. Each channel is given another loop
// profile and other arm spacings, committed so that they apply at its next dump boundary, and
// later its first set again. The dump at that boundary runs its program under the set of its
// integration, so its posted rates come from the old profile.
void test_commit_loop_set(Harness& h) {
  const mls::Scenario scenario = mls::load_scenario(case_folder("track_l1c_2bit"));
  const unsigned band = scenario.config.band;
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  h.expect_eq(width, h.build.sample_width, "scenario sample width matches the build");
  h.expect_eq(h.build.channels, 12u, "two lanes of six slots");
  const std::vector<unsigned> channels = {0, 4, 5, 6, 10, 11};

  std::vector<mls::ChannelConfig> first(h.build.channels, scenario.config);
  std::vector<mls::ChannelConfig> second(h.build.channels, scenario.config);
  for (unsigned c : channels) {
    first[c].dump_chips = c == 4 ? 33 : (c == 6 ? 31 : 93);
    second[c] = first[c];
    second[c].arm_s1 = 2;
    second[c].arm_s2 = 6;
  }

  // FRONT END, RINGS, LOOP AND CHANNELS
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder("track_l1c_2bit") + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");
  auto sample_at = [&](uint64_t time) {
    if (time < gap_end || time >= gap_end + scenario.samples.size()) return mls::Sample{0, 0, true};
    return mls::to_level(scenario.samples[time - gap_end], width, format);
  };
  Ring events;
  Ring corr;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 9);
  mls::LoopSettings settings = track_settings();
  settings.update_delay = 200;
  settings.profiles[1] = mls::LoopProfile{212550, 28350, 0, 75000, 150000, 150, 2788867, false};
  program_loop(h, settings);
  h.lite_write_ok(kUpdateDelay, settings.update_delay);
  for (unsigned c : channels) {
    h.lite_write_ok(channel_register(c, 0x00), cfg_word(first[c], 0));
    h.lite_write_ok(channel_register(c, 0x04), first[c].code_len);
    h.lite_write_ok(channel_register(c, 0x08), first[c].dump_chips);
    h.lite_write_ok(channel_register(c, 0x0C), first[c].sec_len);
    h.lite_write_ok(channel_register(c, kCommit), 1);
    load_code(h, events, c, scenario.code);
  }

  // STARTS
  FrameClock clock;
  calibrate(h, clock);
  std::vector<uint64_t> stamps(h.build.channels);
  std::vector<mls::TrackStart> starts(h.build.channels);
  for (unsigned c : channels) stamps[c] = start_channel(h, clock, scenario, gap_end, c, starts[c]);
  const uint64_t begin = stamps[channels.front()];

  struct Commit {
    unsigned channel;
    uint64_t stamp;
    mls::ChannelConfig set;
    unsigned profile;
    uint64_t boundary;
  };
  std::vector<Commit> commits;
  auto run_model = [&](mls::TrackModel& model, uint64_t last) {
    for (unsigned c : channels) {
      model.add_channel(c, first[c], scenario.code, 0);
      model.start(c, stamps[c], starts[c]);
    }
    for (const Commit& commit : commits) model.commit(commit.channel, commit.stamp, commit.set, commit.profile);
    for (uint64_t time = begin; time <= last; time++) {
      model.step(band == 0 ? sample_at(time) : mls::Sample{}, band == 1 ? sample_at(time) : mls::Sample{}, time);
    }
  };
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  };
  auto advance_to = [&](uint64_t time) {
    while (h.read_time() < time) {
      h.cycles(22 * std::min<uint64_t>(500, time - h.read_time()));
      drain();
    }
  };
  advance_to(begin + 3500);

  // COMMITS
  // Each round gives every channel its other set at a boundary a few dumps ahead. Channels 4
  // and 6 take a boundary of their own in one round and one shared with other channels in
  // the other, so the loop engine meets the boundary with its queue empty and busy.
  const bool lone_shared_first = h.random() % 2 == 0;
  unsigned shared_commits = 0;
  unsigned alone_commits = 0;
  std::vector<uint64_t> applied(h.build.channels, 0);
  for (unsigned round = 0; round < 2; round++) {
    for (unsigned c : channels) {
      mls::TrackModel preview(h.build, kTmbocMask, settings);
      run_model(preview, h.read_time() + 5600);
      std::vector<uint64_t> own;
      std::vector<uint64_t> others;
      for (const auto& record : preview.corr_records) {
        (record_channel(record) == c ? own : others).push_back(record[1]);
      }
      const bool want_shared = c == 4 || c == 6 ? (round == 0) == lone_shared_first : true;
      const uint64_t after = h.read_time() + 40 + 372 * (h.random() % 3);
      uint64_t target = 0;
      uint64_t previous = 0;
      for (size_t k = 1; k < own.size() && target == 0; k++) {
        const bool shared = std::find(others.begin(), others.end(), own[k]) != others.end();
        if (own[k] > after && own[k - 1] > applied[c] && shared == want_shared) {
          target = own[k];
          previous = own[k - 1];
        }
      }
      h.expect(target != 0, "a boundary of channel " + std::to_string(c) + " ahead");
      advance_to(std::max(previous + 1, h.read_time()));
      const mls::ChannelConfig& set = round == 0 ? second[c] : first[c];
      const unsigned profile = round == 0 ? 1 : 0;
      const uint64_t before = h.read_time();
      h.lite_write_ok(channel_register(c, 0x00), cfg_word(set, profile));
      h.lite_write_ok(channel_register(c, kCommit), 1);
      const uint64_t taken = h.read_time();
      h.expect(before > previous && taken < target, "COMMIT of channel " + std::to_string(c) + " stamped inside its dump");
      h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 1, "COMMIT reads 1 until the set applies");
      commits.push_back(Commit{c, before, set, profile, target});
      applied[c] = target;
      (want_shared ? shared_commits : alone_commits)++;
      std::printf("round %u: channel %u (lane %u slot %u) profile %u committed at %llu for the %s boundary %llu\n", round, c,
                  c / 6, c % 6, profile, static_cast<unsigned long long>(before), want_shared ? "shared" : "lone",
                  static_cast<unsigned long long>(target));
    }
  }
  uint64_t last_boundary = 0;
  for (const Commit& commit : commits) last_boundary = std::max(last_boundary, commit.boundary);
  advance_to(last_boundary + 1500);
  h.cycles(22 * 100);
  drain();
  const uint64_t last_time = h.read_time();
  for (unsigned c : channels) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "COMMIT of channel " + std::to_string(c) + " reads 0");
  }

  // RECORDS AGAINST THE MODEL
  mls::TrackModel model(h.build, kTmbocMask, settings);
  run_model(model, last_time);
  std::printf("correlator records: %zu seen, %zu expected; %u commits at shared boundaries, %u at lone ones\n",
              seen_corr.size(), model.corr_records.size(), shared_commits, alone_commits);
  h.expect(seen_corr.size() + channels.size() >= model.corr_records.size(), "every dump of the model has a correlator record");
  compare_records(h, seen_corr, model.corr_records, "correlator record");
  std::vector<std::vector<uint64_t>> loop_events;
  for (const auto& record : seen_events) {
    const unsigned code = (record[0] >> 16) & 0xFFu;
    if (code == kEventTrack || code == kEventLossOfLock || code == kEventLost || code == kEventLoadLate ||
        code == kEventUpdateLate || code == kEventSync || code == kEventCycleSlip || code == kEventChanError) {
      loop_events.push_back(record);
    }
  }
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  compare_records(h, loop_events, model.events, "loop-engine event");
  for (unsigned c : channels) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), model.state(c),
                "channel " + std::to_string(c) + " state equal to the model's");
  }

  // The dump at every boundary posts rates, so its profile shows in the record
  for (const Commit& commit : commits) {
    bool posted = false;
    for (const auto& record : model.corr_records) {
      if (record_channel(record) == commit.channel && record[1] == commit.boundary) posted = record[10] != 0;
    }
    h.expect(posted, "channel " + std::to_string(commit.channel) + " posts rates at the boundary " +
                         std::to_string(commit.boundary));
  }
  h.expect(alone_commits >= 1 && shared_commits >= 1, "boundaries met with the engine's queue empty and busy");
}

}  // namespace

const TestRegistrar kCommitLoopSet("commit_loop_set", test_commit_loop_set);

}  // namespace tb
