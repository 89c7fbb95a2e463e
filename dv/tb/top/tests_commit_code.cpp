#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kLossPli = 0x484;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kPullinLimit = 0x4A4;
constexpr uint16_t kReacqCtrl = 0x4A8;
constexpr uint16_t kBumpCtrl = 0x4B0;
constexpr uint16_t kStartCl = 0x58;
constexpr uint32_t kTmboc = 0x20000051u;
constexpr unsigned kSignalL2c = 1;
constexpr unsigned kProfileL1c = 0;
constexpr unsigned kProfileL2c = 1;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr unsigned kEventLoadLate = 0x05;
constexpr unsigned kEventUpdateLate = 0x06;
constexpr unsigned kEventSync = 0x10;
constexpr unsigned kEventCycleSlip = 0x11;
constexpr unsigned kEventChanError = 0x16;
constexpr unsigned kStateIdle = 0;
constexpr unsigned kStatePullIn = 1;
constexpr unsigned kStateTrack = 2;
constexpr uint32_t kDelay = 120;
constexpr unsigned kDumpChips = 198;  // composite chips, half the L2C period
constexpr uint64_t kRunLength = 9000;
constexpr unsigned kWarmChannel = 4;  // lane 0, slot 4
constexpr uint64_t kWarmStopAfter = 70;
constexpr uint64_t kRestartAfter = 40;

unsigned record_channel(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned event_code(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }

uint32_t cfg_word(const mls::ChannelConfig& set, unsigned profile) {
  return (set.signal & 1u) | set.band << 1 | set.arm_s1 << 2 | set.arm_s2 << 6 | profile << 11 | (set.signal >> 1) << 19;
}

void write_set(Harness& h, unsigned channel, const mls::ChannelConfig& set, unsigned profile) {
  const uint32_t words[] = {cfg_word(set, profile), set.code_len, set.dump_chips, set.sec_len, set.cm_taps,
                            set.cm_init,            set.cl_taps,  set.cl_init,    set.cl_len};
  for (unsigned k = 0; k < 9; k++) h.lite_write_ok(channel_register(channel, static_cast<uint16_t>(4 * k)), words[k]);
}

// LOOP SETTINGS
// Profile 1 is the L2C profile of the mixed-signal tests with its integrator gains scaled to
// dumps of 792 samples.
mls::LoopSettings l2c_loop() {
  const double dump_samples = 4.0 * kDumpChips;
  const double scale = dump_samples / 4092.0;
  mls::LoopSettings loop = track_settings();
  mls::LoopProfile profile{283400, 37800, 0, 100000, 20000, 20, 3579139, false};
  profile.pll_k1 = static_cast<int32_t>(std::lround(profile.pll_k1 * scale));
  profile.dll_k1 = static_cast<int32_t>(std::lround(profile.dll_k1 * scale));
  loop.profiles[kProfileL2c] = profile;
  loop.cn0_offset = static_cast<int32_t>(std::lround(2560.0 * std::log10(16.368e6 / (2.0 * dump_samples))));
  loop.update_delay = kDelay;
  return loop;
}

// Start state of the L2C signal at sample A, the composite chip and the CL position
mls::TrackStart l2c_truth(const mls::Scenario& scenario, uint64_t gap_end, uint64_t apply) {
  const double elapsed = static_cast<double>(apply) - static_cast<double>(gap_end);
  const double period = 2.0 * scenario.config.code_len;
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
  const double moved = std::floor(std::floor(chips) / 2) - std::floor(std::floor(first) / 2);
  const double count = std::fmod(scenario.value("cl_count_at_sample0") + moved, scenario.config.cl_len);
  start.cl_count = static_cast<uint32_t>(count < 0 ? count + scenario.config.cl_len : count);
  return start;
}

// SET COMMITTED BETWEEN A START AND ITS APPLY SAMPLE
// The channel is IDLE under its first set and its shadow holds the set of the L2C signal.
// The start command and COMMIT go in fixed samples, so the set applies at once a few samples
// before A and the start runs under it, or is refused when the lane cannot place the new codes by A.
struct CommitCase {
  unsigned channel = 0;
  uint64_t start_stamp = 0;
  uint64_t commit_stamp = 0;
  bool from_l1c = false;  // first set L1C with a code in memory, else L2C with other CM and CL codes
  bool warm_up = false;   // lane 0 holds the signal's tap words before the start
  bool refused = false;   // EV_LOAD_LATE at A, then a second start at A + kRestartAfter
};

struct StateRead {
  uint64_t before = 0;
  uint64_t after = 0;
  unsigned state = 0;
};

void run_commit_case(Harness& h, const CommitCase& plan) {
  const mls::Scenario scenario = mls::load_scenario(case_folder("dump_change_l2c") + "/sat0");
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned c = plan.channel;
  const uint64_t apply = plan.start_stamp + kDelay;
  h.expect_eq(h.build.channels, 12u, "two lanes of six slots");
  h.expect_eq(static_cast<unsigned>(scenario.value("width")), h.build.sample_width, "scenario sample width matches the build");
  h.expect_eq(scenario.config.signal, kSignalL2c, "the scenario holds an L2C signal");
  h.expect_eq(band, 1u, "the signal is on the L2 port");

  // SETS
  mls::ChannelConfig signal_set = scenario.config;
  signal_set.dump_chips = kDumpChips;
  mls::ChannelConfig first_set = signal_set;
  unsigned first_profile = kProfileL2c;
  mls::ChannelCode code;
  if (plan.from_l1c) {
    // The L1C code is as long as the composite L2C period, so the start registers are an L1C start too
    first_set = mls::ChannelConfig{};
    first_set.band = band;
    first_set.arm_s1 = signal_set.arm_s1;
    first_set.arm_s2 = signal_set.arm_s2;
    first_set.code_len = 2 * signal_set.code_len;
    first_set.dump_chips = kDumpChips;
    first_profile = kProfileL1c;
    for (unsigned k = 0; k < first_set.code_len; k++) {
      code.pilot.push_back(h.random() & 1u);
      code.data.push_back(h.random() & 1u);
    }
  } else {
    while (first_set.cm_init == signal_set.cm_init || first_set.cm_init == 0) first_set.cm_init = h.random() & 0x7FFFFFFu;
    while (first_set.cl_init == signal_set.cl_init || first_set.cl_init == 0) first_set.cl_init = h.random() & 0x7FFFFFFu;
  }
  std::printf("channel %u (lane %u slot %u): first set %s CODE_LEN %u, CM_INIT %u, CL_INIT %u; signal set L2C CODE_LEN %u "
              "CL_LEN %u, CM_INIT %u, CL_INIT %u\n",
              c, c / 6, c % 6, plan.from_l1c ? "L1C" : "L2C", first_set.code_len, first_set.cm_init, first_set.cl_init,
              signal_set.code_len, signal_set.cl_len, signal_set.cm_init, signal_set.cl_init);

  // FRONT END, RINGS AND LOOP
  // The stream begins soon after the reset and the code load is polled closely, because the
  // set-up must end before a start stamped as early as T 52.
  h.fe[band].load_file(case_folder("dump_change_l2c") + "/sat0/samples.bin");
  h.fe[band].set_lead_in(20);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  Ring events;
  Ring corr;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 9);
  const mls::LoopSettings loop = l2c_loop();
  program_loop(h, loop);
  h.lite_write_ok(kLossPli, static_cast<uint32_t>(loop.loss_pli) & 0xFFFFu);
  h.lite_write_ok(kCoastCtrl, loop.coast_window | loop.return_dumps << 16);
  h.lite_write_ok(kPullinLimit, loop.pullin_limit);
  h.lite_write_ok(kReacqCtrl, loop.reacq_timeout | loop.reacq_attempts << 16);
  h.lite_write_ok(kBumpCtrl, loop.bump_limit);
  h.lite_write_ok(kUpdateDelay, kDelay);

  // FIRST SET AND SHADOW
  write_set(h, c, first_set, first_profile);
  h.lite_write_ok(channel_register(c, kCommit), 1);
  h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "the first set applies at once on the IDLE channel");
  if (plan.from_l1c) {
    write_image(h, kImageBase, code);
    const uint32_t status = start_load(h, kImageBase, primary_words(h), c);
    h.expect_eq(status & 0x1Fu, 0x2u, "LOAD_STATUS done without error");
    bool done = false;
    for (unsigned poll = 0; poll < 200 && !done; poll++) {
      for (const auto& record : ring_drain(h, events)) {
        done = done || (event_code(record) == kEventLoadDone && record_channel(record) == c);
      }
      if (!done) h.cycles(44);
    }
    h.expect(done, "EV_LOAD_DONE of the channel's code");
  }
  write_set(h, c, signal_set, kProfileL2c);
  h.expect_eq(h.lite_read_ok(channel_register(c, 0x00)), cfg_word(signal_set, kProfileL2c), "shadow CFG read back");

  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");

  // WARM-UP OF LANE 0
  // Channel 4 takes the signal's set and a start that is stopped before its apply sample, so lane
  // 0's jump engine builds the CM and CL matrices and still holds them when channel 5 needs them.
  const unsigned warm = kWarmChannel;
  uint64_t warm_start = 0;
  uint64_t warm_stop = 0;
  mls::TrackStart warm_state;
  if (plan.warm_up) {
    h.expect(warm != c && warm / 6 == c / 6, "the warm-up channel shares the lane");
    write_set(h, warm, signal_set, kProfileL2c);
    h.lite_write_ok(channel_register(warm, kCommit), 1);
    h.expect_eq(h.lite_read_ok(channel_register(warm, kCommit)), 0, "channel 4's set applies at once");
    warm_start = h.read_time() + 16;
    warm_stop = warm_start + kWarmStopAfter;
    warm_state = l2c_truth(scenario, gap_end, warm_start + kDelay);
    const uint32_t values[] = {warm_state.carr_rate, warm_state.code_rate, warm_state.chip,
                               warm_state.code_frac, warm_state.epoch,     warm_state.carr_frac};
    for (unsigned k = 0; k < 6; k++) {
      h.lite_write_ok(channel_register(warm, static_cast<uint16_t>(kStartCarrRate + 4 * k)), values[k]);
    }
    h.lite_write_ok(channel_register(warm, kStartCl), warm_state.cl_count);
    h.expect(h.read_time() + 2 < warm_start, "channel 4's start registers written ahead of its start");
    h.expect_eq(h.write_at_time(warm_start, channel_register(warm, kChannelCmd), 2), warm_start,
                "channel 4's start stamped in its sample");
    h.expect_eq(h.lite_read_ok(channel_register(warm, kChannelState)), kStateIdle, "channel 4 IDLE after its start");
    h.expect(warm_stop < warm_start + kDelay && warm_stop + 10 < plan.start_stamp, "channel 4's stop ahead of its A and the start");
    h.expect_eq(h.write_at_time(warm_stop, channel_register(warm, kChannelCmd), 1), warm_stop,
                "channel 4's stop stamped in its sample");
    h.expect_eq(h.lite_read_ok(channel_register(warm, kChannelState)), kStateIdle, "channel 4 IDLE after its stop");
    std::printf("channel %u started at %llu and stopped at %llu, its A %llu\n", warm,
                static_cast<unsigned long long>(warm_start), static_cast<unsigned long long>(warm_stop),
                static_cast<unsigned long long>(warm_start + kDelay));
  }

  // START
  const mls::TrackStart start = l2c_truth(scenario, gap_end, apply);
  h.expect(!plan.from_l1c || start.chip < first_set.code_len, "START_CHIP is an L1C chip of the first set");
  const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
  for (unsigned k = 0; k < 6; k++) h.lite_write_ok(channel_register(c, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
  h.lite_write_ok(channel_register(c, kStartCl), start.cl_count);
  const uint64_t ready = h.read_time();
  std::printf("set-up done at T %llu, GAP_END %llu; start chip %u epoch %u CL %u for A = %llu\n",
              static_cast<unsigned long long>(ready), static_cast<unsigned long long>(gap_end), start.chip, start.epoch,
              start.cl_count, static_cast<unsigned long long>(apply));
  h.expect(ready + 2 < plan.start_stamp, "set-up done before the start's sample");
  h.expect_eq(h.write_at_time(plan.start_stamp, channel_register(c, kChannelCmd), 2), plan.start_stamp,
              "start command stamped in its sample");
  h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), kStateIdle, "STATE reads IDLE after the start command");

  // COMMIT BEFORE A
  h.expect(h.read_time() + 2 < plan.commit_stamp, "COMMIT still ahead");
  h.expect_eq(h.write_at_time(plan.commit_stamp, channel_register(c, kCommit), 1), plan.commit_stamp,
              "COMMIT stamped in its sample");
  h.expect_eq(h.lite_read_ok(channel_register(c, kCommit)), 0, "COMMIT reads 0, so the set applied at once");
  std::vector<StateRead> reads;
  auto read_state = [&]() {
    StateRead read;
    read.before = h.read_time();
    read.state = h.lite_read_ok(channel_register(c, kChannelState));
    read.after = h.read_time();
    reads.push_back(read);
  };
  read_state();
  h.expect(h.read_time() < apply, "STATE read before A");

  // RUN AND COLLECT
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  };
  h.cycles(22 * (apply + 10 - h.read_time()));
  read_state();
  if (plan.warm_up) {
    h.expect_eq(h.lite_read_ok(channel_register(warm, kChannelState)), kStateIdle, "channel 4 IDLE after its own A");
  }

  // REFUSED START AND SECOND START
  uint64_t restart = 0;
  uint64_t restart_apply = 0;
  mls::TrackStart restart_state;
  if (plan.refused) {
    h.expect_eq(reads.back().state, kStateIdle, "STATE stays IDLE after the refused start");
    h.expect_eq(h.lite_read_ok(channel_register(c, 0x00)), cfg_word(signal_set, kProfileL2c), "CFG holds the L2C set after A");
    h.expect_eq(h.lite_read_ok(channel_register(c, 0x04)), signal_set.code_len, "CODE_LEN holds the L2C set after A");
    drain();
    restart = apply + kRestartAfter;
    restart_apply = restart + kDelay;
    restart_state = l2c_truth(scenario, gap_end, restart_apply);
    const uint32_t values[] = {restart_state.carr_rate, restart_state.code_rate, restart_state.chip,
                               restart_state.code_frac, restart_state.epoch,     restart_state.carr_frac};
    for (unsigned k = 0; k < 6; k++) h.lite_write_ok(channel_register(c, static_cast<uint16_t>(kStartCarrRate + 4 * k)), values[k]);
    h.lite_write_ok(channel_register(c, kStartCl), restart_state.cl_count);
    h.expect(h.read_time() + 2 < restart, "second start registers written ahead of its sample");
    h.expect_eq(h.write_at_time(restart, channel_register(c, kChannelCmd), 2), restart, "second start stamped in its sample");
    std::printf("second start at T %llu: chip %u epoch %u CL %u for A = %llu\n", static_cast<unsigned long long>(restart),
                restart_state.chip, restart_state.epoch, restart_state.cl_count,
                static_cast<unsigned long long>(restart_apply));
    read_state();
    h.cycles(22 * (restart_apply + 10 - h.read_time()));
    read_state();
  }
  const uint64_t last_start = plan.refused ? restart : plan.start_stamp;
  while (h.read_time() < last_start + kRunLength) {
    h.cycles(22 * 400);
    drain();
    read_state();
  }
  h.cycles(22 * 100);
  const uint64_t last_time = h.read_time();
  h.cycles(22 * 300);
  drain();
  h.expect_eq(h.lite_read_ok(ring_register(1, kRingDrops)), 0, "no correlator record dropped");
  h.expect_eq(h.lite_read_ok(ring_register(2, kRingDrops)), 0, "no event record dropped");

  // MODEL
  // The model is not given a refused start, only the second one.
  mls::TrackModel model(h.build, kTmboc, loop);
  model.add_channel(c, first_set, code, first_profile);
  if (plan.warm_up) {
    model.add_channel(warm, signal_set, mls::ChannelCode{}, kProfileL2c);
    model.start(warm, warm_start, warm_state);
    model.stop(warm, warm_stop);
  }
  if (plan.refused) {
    model.start(c, restart, restart_state);
  } else {
    model.start(c, plan.start_stamp, start);
  }
  model.commit(c, plan.commit_stamp, signal_set, kProfileL2c);
  const StreamSource source(scenario, gap_end);
  const uint64_t model_from = plan.warm_up ? warm_start : plan.start_stamp;
  std::vector<unsigned> model_state;  // state after each sample from the first command
  for (uint64_t time = model_from; time <= last_time + 10; time++) {
    model.step(mls::Sample{}, source.at(time), time);
    model_state.push_back(model.state(c));
  }
  auto state_at = [&](uint64_t time) { return model_state.at(time - model_from); };

  // RECORDS AND EVENTS AGAINST THE MODEL
  auto late = [&](const std::vector<uint64_t>& record) { return record[1] + 50 >= last_time; };
  seen_corr.erase(std::remove_if(seen_corr.begin(), seen_corr.end(), late), seen_corr.end());
  std::vector<mls::CorrRecord> expected_corr;
  for (const auto& record : model.corr_records) {
    if (record[1] + 50 < last_time) expected_corr.push_back(record);
  }
  std::vector<std::vector<uint64_t>> loop_events;
  for (const auto& record : events_with(seen_events, {kEventTrack, kEventLossOfLock, kEventLost, kEventLoadLate,
                                                      kEventUpdateLate, kEventSync, kEventCycleSlip, kEventChanError})) {
    if (!late(record)) loop_events.push_back(record);
  }
  std::vector<mls::EventRecord> expected_events;
  for (const auto& record : model.events) {
    if (record[1] + 50 < last_time) expected_events.push_back(record);
  }
  std::string seen_text;
  std::string expected_text;
  for (const auto& record : seen_corr) seen_text += " " + std::to_string(record[1]) + ":" + std::to_string((record[0] >> 16) & 7u);
  for (const auto& record : expected_corr) {
    expected_text += " " + std::to_string(record[1]) + ":" + std::to_string((record[0] >> 16) & 7u);
  }
  std::printf("channel %u dumps seen:%s\n          expected:%s\n", c, seen_text.substr(0, 400).c_str(),
              expected_text.substr(0, 400).c_str());
  for (const auto& record : loop_events) {
    std::printf("seen event 0x%02x channel %u at %llu\n", event_code(record), record_channel(record),
                static_cast<unsigned long long>(record[1]));
  }
  for (const auto& record : expected_events) {
    std::printf("model event 0x%02x channel %u at %llu\n", static_cast<unsigned>((record[0] >> 16) & 0xFFu),
                static_cast<unsigned>((record[0] >> 8) & 0xFFu), static_cast<unsigned long long>(record[1]));
  }
  if (plan.warm_up) {
    unsigned warm_records = 0;
    for (const auto& record : seen_events) warm_records += record_channel(record) == warm;
    for (const auto& record : seen_corr) warm_records += record_channel(record) == warm;
    h.expect_eq(warm_records, 0u, "no event or correlator record of channel 4");
  }
  const auto load_late = events_with(loop_events, {kEventLoadLate});
  if (plan.refused) {
    h.expect_eq(load_late.size(), size_t{1}, "one EV_LOAD_LATE");
    if (!load_late.empty()) {
      const auto& record = load_late.front();
      h.expect_eq(record_channel(record), c, "EV_LOAD_LATE channel");
      h.expect_eq(record[1], apply, "EV_LOAD_LATE in the sample of A");
      h.expect_eq(record[2] & 0xFFFFFFFFu, uint64_t{c / 6}, "EV_LOAD_LATE lane");
      h.expect_eq(record[2] >> 32, uint64_t{c % 6}, "EV_LOAD_LATE slot");
    }
    for (const auto& record : seen_corr) {
      h.expect(record_channel(record) != c || record[1] >= restart_apply, "no dump of the channel before the second start applies");
    }
    loop_events.erase(std::remove_if(loop_events.begin(), loop_events.end(),
                                     [&](const std::vector<uint64_t>& record) {
                                       return event_code(record) == kEventLoadLate && record[1] == apply;
                                     }),
                      loop_events.end());
  } else {
    h.expect(load_late.empty(), "no EV_LOAD_LATE");
  }
  h.expect(!expected_corr.empty() && !seen_corr.empty(), "the channel dumps after its start");
  compare_records(h, seen_corr, expected_corr, "correlator record");
  h.expect_eq(seen_corr.size(), expected_corr.size(), "correlator records");
  compare_records(h, loop_events, expected_events, "loop-engine event");
  h.expect_eq(loop_events.size(), expected_events.size(), "loop-engine events");

  // STATE READS
  // A read is compared where the model's state holds for a few samples on either side of it,
  // because the register follows a dump's service by up to a few samples.
  unsigned compared = 0;
  for (const StateRead& read : reads) {
    const unsigned expected = state_at(read.before - 4);
    bool steady = true;
    for (uint64_t time = read.before - 4; time <= read.after + 4; time++) steady = steady && state_at(time) == expected;
    if (!steady) continue;
    h.expect_eq(read.state, expected, "STATE read in samples " + std::to_string(read.before) + " to " +
                                          std::to_string(read.after) + " equal to the model's");
    compared++;
  }
  std::printf("STATE reads: %zu, %u compared\n", reads.size(), compared);
  h.expect(compared + 2 >= reads.size(), "STATE reads compared");
  if (plan.refused) {
    h.expect_eq(reads.at(1).state, kStateIdle, "STATE reads IDLE after the refused start's A");
    h.expect_eq(reads.at(3).state, kStatePullIn, "STATE reads PULL_IN after the second start's A");
  } else {
    h.expect_eq(reads.at(1).state, kStatePullIn, "STATE reads PULL_IN after A");
  }

  // TRACK
  uint64_t track_at = 0;
  for (const auto& record : expected_events) {
    if (((record[0] >> 16) & 0xFFu) == kEventTrack && track_at == 0) track_at = record[1];
  }
  std::printf("model: EV_TRACK at %llu, final state %u\n", static_cast<unsigned long long>(track_at), model.state(c));
  h.expect(track_at != 0, "the model reaches TRACK");
  h.expect_eq(model.state(c), kStateTrack, "the model ends in TRACK");
  h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), kStateTrack, "STATE reads TRACK at the end");
}

// Channel 5 goes from an L1C set to the L2C set of the signal
void test_commit_start_to_l2c(Harness& h) { run_commit_case(h, CommitCase{5, 141, 250, true, true, false}); }

// As above with no tap word held in lane 0, so the start is refused and given again
void test_commit_start_to_l2c_cold(Harness& h) { run_commit_case(h, CommitCase{5, 141, 250, true, false, true}); }

// Channel 3 keeps L2C and takes the signal's CM and CL codes
void test_commit_start_l2c_code(Harness& h) { run_commit_case(h, CommitCase{3, 52, 146, false}); }

}  // namespace

const TestRegistrar kCommitStartToL2c("commit_start_to_l2c", test_commit_start_to_l2c);
const TestRegistrar kCommitStartToL2cCold("commit_start_to_l2c_cold", test_commit_start_to_l2c_cold);
const TestRegistrar kCommitStartL2cCode("commit_start_l2c_code", test_commit_start_l2c_code);

}  // namespace tb
