#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

// REGISTERS AND CODES
constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kLossPli = 0x484;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kPullinLimit = 0x4A4;
constexpr uint16_t kReacqCtrl = 0x4A8;
constexpr uint16_t kBumpCtrl = 0x4B0;
constexpr uint16_t kCn0OffsetE1 = 0x4BC;
constexpr unsigned kStateTrack = 2;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr double kSampleRate = 16.368e6;
constexpr double kCarrierL1 = 1575.42e6;

struct RecoverySettings {
  mls::LoopSettings loop;
  int32_t loss_pli = 16384;
};

void program_recovery(Harness& h, const RecoverySettings& settings) {
  program_loop(h, settings.loop);
  const mls::LoopSettings& loop = settings.loop;
  h.lite_write_ok(kLossPli, static_cast<uint32_t>(settings.loss_pli) & 0xFFFFu);
  h.lite_write_ok(kCoastCtrl, loop.coast_window | loop.return_dumps << 16);
  h.lite_write_ok(kPullinLimit, loop.pullin_limit);
  h.lite_write_ok(kReacqCtrl, loop.reacq_timeout | loop.reacq_attempts << 16);
  h.lite_write_ok(kBumpCtrl, loop.bump_limit);
  h.lite_write_ok(kUpdateDelay, loop.update_delay);
  h.expect_eq(h.lite_read_ok(kCoastCtrl), loop.coast_window | loop.return_dumps << 16, "COAST_CTRL read back");
  h.expect_eq(h.lite_read_ok(kBumpCtrl), loop.bump_limit, "BUMP_CTRL read back");
}

// Scenario truth with the Doppler rate, as stream-relative chips and cycles.
struct Truth {
  double chip0 = 0;
  double rate = 0;
  double doppler = 0;
  double carrier0 = 0;
  double drift = 0;  // Hz per second
  double chips_per_sample = 0.25;
  double period = 1023;

  explicit Truth(const mls::Scenario& scenario) {
    chip0 = scenario.value("chip_at_sample0");
    rate = scenario.value("code_rate");
    doppler = scenario.value("doppler_cycles_per_sample");
    period = scenario.config.code_len;
    if (scenario.truth.count("doppler_rate_hz_s") != 0) {
      drift = scenario.value("doppler_rate_hz_s");
      chips_per_sample = scenario.value("chips_per_sample");
    }
    if (scenario.truth.count("carrier_phase_cycles") != 0) carrier0 = scenario.value("carrier_phase_cycles");
  }
  double chips(double samples) const {
    const double seconds = samples / kSampleRate;
    return chip0 + rate * samples + chips_per_sample * kSampleRate / kCarrierL1 * 0.5 * drift * seconds * seconds;
  }
  double cycles(double samples) const {
    const double seconds = samples / kSampleRate;
    return carrier0 + doppler * samples + 0.5 * drift * seconds * seconds;
  }
  double carrier_rate(double samples) const { return doppler + drift * samples / (kSampleRate * kSampleRate); }
  double code_rate(double samples) const {
    return rate + chips_per_sample * drift * samples / (kSampleRate * kCarrierL1);
  }
  // Tracked minus true code phase, in chips, within half a code period.
  double error(double samples, double tracked) const {
    double difference = std::fmod(tracked - chips(samples), period);
    if (difference >= period / 2) difference -= period;
    if (difference < -period / 2) difference += period;
    return difference;
  }
};

mls::TrackStart start_at(const Truth& truth, const mls::ChannelConfig& config, double samples, double offset_chips) {
  const double chips = truth.chips(samples) + offset_chips;
  const double cycles = truth.cycles(samples);
  const double whole = std::floor(chips);
  mls::TrackStart start;
  start.chip = static_cast<uint32_t>(static_cast<int64_t>(whole) % config.code_len);
  start.epoch = static_cast<uint32_t>(static_cast<int64_t>(std::floor(whole / config.code_len))) & 0xFFFFu;
  start.code_frac = static_cast<uint32_t>((chips - whole) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(truth.code_rate(samples) * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(std::llround(truth.carrier_rate(samples) * 4294967296.0));
  return start;
}

uint64_t start_on(Harness& h, const FrameClock& clock, const Truth& truth, const mls::ChannelConfig& config,
                  uint64_t gap_end, unsigned channel, double offset_chips, mls::TrackStart& start) {
  const uint32_t delay = h.lite_read_ok(kUpdateDelay);
  uint64_t stamp = 0;
  for (unsigned attempt = 0;; attempt++) {
    h.expect(attempt < 8, "start command placed inside its sample");
    stamp = h.read_time() + 12;
    start = start_at(truth, config, static_cast<double>(stamp + delay - gap_end), offset_chips);
    const uint32_t words[] = {start.carr_rate, start.code_rate, start.chip, start.code_frac, start.epoch, start.carr_frac};
    for (unsigned k = 0; k < 6; k++) {
      h.lite_write_ok(channel_register(channel, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
    }
    if (write_in_sample(h, clock, stamp, channel_register(channel, kChannelCmd), 2)) break;
  }
  return stamp;
}

// Tracked code phase of a measurement record, in chips within the code period.
double measured_chips(const std::vector<uint64_t>& record) {
  const double fraction = static_cast<double>(record[2] & 0xFFFFu) / 65536.0;
  return static_cast<double>((record[2] >> 16) & 0x7FFFu) + fraction;
}

unsigned record_channel(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned record_state(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 7u; }
unsigned event_code(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }

}  // namespace

// RECOVERY TARGET
// Loop settings for 10 ms dumps (one L1C code period at 16.368 MHz): a 15 Hz second-order
// carrier loop with a light FLL, and a DLL with carrier aiding. The lock test asks for a phase
// error within 30 degrees, so that a channel returning from COAST locks in two dumps.
RecoverySettings recovery_settings() {
  RecoverySettings settings;
  mls::LoopSettings& loop = settings.loop;
  loop.profiles[0] = mls::LoopProfile{10500, 2100, 0, 2624, 2187, 10, 2788867, false};
  loop.lock_pli = 16384;
  loop.prompt_min = 60000;
  loop.lock_dumps = 2;
  loop.loss_dumps = 2;
  loop.cn0_window = 2;
  loop.cn0_offset = 4349;
  loop.coast_window = 10;
  loop.return_dumps = 2;
  loop.pullin_limit = 10;
  loop.reacq_timeout = 20;
  loop.reacq_attempts = 3;
  settings.loss_pli = 16384;
  loop.bump_limit = 3;
  return settings;
}

// E1 dumps are 4 ms, so the counts and the integrator gains scale by 2/5 against 10 ms. The
// pilot has half the power and the dumps are shorter, so the prompt threshold sits lower and a
// lock takes three dumps at a wider phase limit.
RecoverySettings recovery_settings_e1() {
  RecoverySettings settings = recovery_settings();
  mls::LoopSettings& loop = settings.loop;
  loop.profiles[0] = mls::LoopProfile{10500, 840, 0, 2624, 2187, 4, 2788867, false};
  loop.lock_pli = 8192;
  loop.prompt_min = 55000;
  loop.lock_dumps = 3;
  loop.loss_dumps = 4;
  loop.cn0_offset_e1 = 6139;
  loop.coast_window = 25;
  loop.return_dumps = 3;
  loop.pullin_limit = 25;
  loop.reacq_timeout = 50;
  loop.bump_limit = 5;
  return settings;
}

// One seeded scenario of the recovery target, L1C or E1 by the scenario's signal. The case
// folder comes from RECOVERY_CASE.
void test_recovery_l10k(Harness& h) {
  const char* folder_name = std::getenv("RECOVERY_CASE");
  const std::string folder = folder_name != nullptr ? folder_name : case_folder("recovery_l10k_1");
  const mls::Scenario scenario = mls::load_scenario(folder);
  const Truth truth(scenario);
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const bool e1 = scenario.config.signal == 2;
  if (e1) {
    h.expect(scenario.config.code_len <= h.build.code_chips, "E1 code fits the build's code memory");
  } else {
    h.expect_eq(scenario.config.code_len, h.build.code_chips, "scenario code fills the build's code memory");
  }
  // RECOVERY_CYCLES ends the run early through the watchdog, to time a fixed number of cycles.
  const char* cycle_limit = std::getenv("RECOVERY_CYCLES");
  h.set_watchdog(cycle_limit != nullptr ? std::strtoull(cycle_limit, nullptr, 0) : 400'000'000);

  // FRONT END
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(folder + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));

  // RINGS, LOOP, CHANNEL AND CODE
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 10);
  ring_program(h, meas, 0, kMeasRingBase, 12);
  const RecoverySettings settings = e1 ? recovery_settings_e1() : recovery_settings();
  program_recovery(h, settings);
  if (e1) h.lite_write_ok(kCn0OffsetE1, static_cast<uint32_t>(settings.loop.cn0_offset_e1) & 0xFFFFu);
  mls::ChannelConfig config = scenario.config;
  config.arm_s1 = 2;
  config.arm_s2 = 8;
  program_channel(h, 0, config);
  load_code(h, events, 0, scenario.code);

  // SNAPSHOTS EVERY 5 MS AND THE START ON THE SIDE PEAK
  FrameClock clock;
  calibrate(h, clock);
  const uint32_t snap_period = 5 * 16368;
  const uint64_t snap_epoch = h.read_time() + 2000;
  h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(snap_epoch));
  h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(snap_epoch >> 32));
  h.lite_write_ok(kSnapPeriod, snap_period);
  h.lite_write_ok(kSnapCtrl, 1);
  const double offset = scenario.value("start_offset_chips");
  mls::TrackStart start;
  const uint64_t stamp = start_on(h, clock, truth, config, gap_end, 0, offset, start);
  const uint64_t block_start = gap_end + static_cast<uint64_t>(scenario.value("blockage0_start"));
  const uint64_t block_stop = gap_end + static_cast<uint64_t>(scenario.value("blockage0_stop"));
  const uint64_t stream_end = gap_end + scenario.samples.size();
  std::printf("start at stamp %llu (sample %llu of the stream) on the side peak at %+.2f chip; blockage %llu to %llu\n",
              static_cast<unsigned long long>(stamp), static_cast<unsigned long long>(stamp - gap_end), offset,
              static_cast<unsigned long long>(block_start), static_cast<unsigned long long>(block_stop));

  // NO HOST ACCESS UNTIL THE END
  // Records are watched in host memory, which the block writes without help from the host.
  // The run ends 30 ms after a return to TRACK that holds, or 110 ms after the return. It ends
  // at the blockage when the side peak was not left before it, because that decides a fail.
  // Progress is printed as it comes, so the log of a run that is stopped still tells its course.
  const uint64_t end_time = std::min<uint64_t>(stream_end - 2000, block_stop + 110 * 16368);
  uint64_t watched = 0;
  uint64_t watched_meas = 0;
  uint64_t track_since = 0;
  unsigned shown_state = 8;
  bool side_live = false;
  uint64_t corrected_live = 0;
  uint64_t time = static_cast<uint64_t>((static_cast<int64_t>(h.now()) - clock.low) / 22);
  while (time < end_time) {
    h.cycles(22 * 16368);
    time += 16368;
    for (;; watched++) {
      const uint64_t base = kCorrRingBase + 128 * watched;
      const uint64_t beat0 = h.memory.read64(base);
      if ((beat0 & 0xFFu) != 2) break;
      const uint64_t dump = h.memory.read64(base + 8);
      if (((beat0 >> 8) & 0xFFu) != 0) continue;
      const unsigned state = (beat0 >> 16) & 7u;
      if (state != shown_state) {
        std::printf("dump %9llu  %5.1f ms  state %u\n", static_cast<unsigned long long>(dump),
                    (static_cast<double>(dump) - static_cast<double>(stamp)) / 16368.0, state);
        std::fflush(stdout);
        shown_state = state;
      }
      if (dump < block_stop) continue;
      if (state != kStateTrack) {
        track_since = 0;
      } else if (track_since == 0) {
        track_since = dump;
      }
    }
    for (;; watched_meas++) {
      const uint64_t base = kMeasRingBase + 64 * watched_meas;
      const uint64_t beat0 = h.memory.read64(base);
      if ((beat0 & 0xFFu) != 1 || h.memory.words.count(base + 56) == 0) break;
      const uint64_t snap = h.memory.read64(base + 8);
      if (((beat0 >> 8) & 0xFFu) != 0 || snap >= block_start) continue;
      const unsigned state = (beat0 >> 16) & 7u;
      const double tracked = measured_chips({beat0, snap, h.memory.read64(base + 16)});
      const double error = truth.error(static_cast<double>(snap - gap_end), tracked);
      std::printf("snapshot %9llu  %5.1f ms  state %u  code error %+8.3f chip\n", static_cast<unsigned long long>(snap),
                  (static_cast<double>(snap) - static_cast<double>(stamp)) / 16368.0, state, error);
      std::fflush(stdout);
      if (std::fabs(error) > 0.3) {
        side_live = true;
        corrected_live = 0;
      } else if (std::fabs(error) < 0.15 && state == kStateTrack && corrected_live == 0) {
        corrected_live = snap;
      }
    }
    if (track_since != 0 && time > track_since + 30 * 16368) break;
    if (time > block_start + 16368 && !(side_live && corrected_live != 0)) break;
  }
  std::vector<std::vector<uint64_t>> seen_corr = ring_drain(h, corr);
  std::vector<std::vector<uint64_t>> seen_meas = ring_drain(h, meas);
  std::vector<std::vector<uint64_t>> seen_events = ring_drain(h, events);
  h.expect_eq(h.lite_read_ok(ring_register(1, kRingDrops)), 0, "no correlator record dropped");
  h.expect_eq(h.lite_read_ok(ring_register(0, kRingDrops)), 0, "no measurement record dropped");

  // CODE ERROR AND STATE AT EVERY SNAPSHOT
  bool side_seen = false;
  uint64_t corrected_at = 0;
  for (const auto& record : seen_meas) {
    if (record_channel(record) != 0) continue;
    const uint64_t time = record[1];
    const double error = truth.error(static_cast<double>(time - gap_end), measured_chips(record));
    const unsigned state = record_state(record);
    if (time < block_start) {
      if (std::fabs(error) > 0.3) {
        side_seen = true;
        corrected_at = 0;
      } else if (std::fabs(error) < 0.15 && state == kStateTrack && corrected_at == 0) {
        corrected_at = time;
      }
    }
    if ((time - snap_epoch) % (4 * snap_period) == 0 || (time > block_start && time < block_stop + 30 * 16368)) {
      std::printf("T %9llu  %5.1f ms  state %u  code error %+8.3f chip\n", static_cast<unsigned long long>(time),
                  (static_cast<double>(time) - static_cast<double>(stamp)) / 16368.0, state, error);
    }
  }
  const bool corrected = side_seen && corrected_at != 0;
  std::printf("side peak %s, main peak in TRACK from %.1f ms after the start\n", side_seen ? "seen" : "not seen",
              corrected_at != 0 ? (static_cast<double>(corrected_at) - static_cast<double>(stamp)) / 16368.0 : -1.0);

  // RETURN TO TRACK ON THE MAIN PEAK
  unsigned losses = 0;
  unsigned lost = 0;
  for (const auto& record : seen_events) {
    if (record_channel(record) != 0) continue;
    losses += event_code(record) == kEventLossOfLock && record[1] >= block_start;
    lost += event_code(record) == kEventLost;
  }
  uint64_t back_at = 0;
  for (const auto& record : seen_corr) {
    if (record_channel(record) != 0 || record[1] < block_stop) continue;
    if (record_state(record) != kStateTrack) {
      back_at = 0;
    } else if (back_at == 0) {
      back_at = record[1];
    }
  }
  bool main_after = back_at != 0;
  for (const auto& record : seen_meas) {
    if (record_channel(record) != 0 || back_at == 0 || record[1] <= back_at + settings.loop.update_delay) continue;
    const double error = truth.error(static_cast<double>(record[1] - gap_end), measured_chips(record));
    main_after = main_after && std::fabs(error) < 0.15 && record_state(record) == kStateTrack;
  }
  const double reacquired_ms = back_at != 0 ? (static_cast<double>(back_at) - static_cast<double>(block_stop)) / 16368.0 : -1.0;
  const auto since_start = [&](uint64_t at) { return (static_cast<double>(at) - static_cast<double>(stamp)) / 16368.0; };
  std::printf("TIMES corrected_ms %.1f block_start_ms %.1f block_stop_ms %.1f back_ms %.1f end_ms %.1f\n",
              corrected_at != 0 ? since_start(corrected_at) : -1.0, since_start(block_start), since_start(block_stop),
              back_at != 0 ? since_start(back_at) : -1.0, since_start(time));
  std::printf("RECOVERY corrected %d loss_events %u lost %u back_in_track_ms %.1f main_peak_after %d\n", corrected,
              losses, lost, reacquired_ms, main_after);
  h.expect(corrected, "side-peak lock corrected before the blockage");
  h.expect(losses == 1, "the blockage opens one loss episode");
  h.expect(back_at != 0 && reacquired_ms <= 100.0, "back in TRACK within 100 ms of the signal's return");
  h.expect(main_after, "on the main peak in TRACK after the return");
}

// LOSS EPISODES ON THE REDUCED BUILD
mls::ChannelConfig episode_config(const EpisodePlan& plan, const mls::Scenario& scenario) {
  mls::ChannelConfig config = scenario.config;
  if (plan.arm_s1 != 0) config.arm_s1 = plan.arm_s1;
  if (plan.arm_s2 != 0) config.arm_s2 = plan.arm_s2;
  return config;
}

// Loop settings of the reduced build with short recovery steps (dumps of 4,092 samples).
EpisodePlan episode_plan(const std::string& scenario) {
  EpisodePlan plan;
  plan.scenario = scenario;
  plan.loop = track_settings();
  plan.loop.prompt_min = 20000;
  plan.loop.loss_dumps = 2;
  plan.loop.coast_window = 3;
  plan.loop.return_dumps = 2;
  plan.loop.pullin_limit = 10;
  plan.loop.reacq_timeout = 8;
  plan.loop.reacq_attempts = 3;
  plan.loop.bump_limit = 6;
  plan.reacq.dwell = 4092;
  plan.reacq.step = 13120;
  plan.reacq.m = 1;
  plan.reacq.n = 2;
  plan.reacq.threshold = 0x80;
  return plan;
}

EpisodeRun run_episode_design(Harness& h, const EpisodePlan& plan, const mls::Scenario& scenario) {
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  EpisodeRun run;

  // FRONT END
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(plan.scenario) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  run.gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));

  // RINGS, LOOP, VERIFICATION, CHANNELS AND CODES
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 10);
  ring_program(h, meas, 0, kMeasRingBase, 10);
  RecoverySettings settings;
  settings.loop = plan.loop;
  settings.loss_pli = plan.loss_pli;
  program_recovery(h, settings);
  h.lite_write_ok(kReacqDwell, plan.reacq.dwell);
  h.lite_write_ok(kReacqStep, plan.reacq.step);
  h.lite_write_ok(kReacqTask, plan.reacq.m | plan.reacq.n << 4 | plan.reacq.threshold << 8);
  for (unsigned c = 0; c < plan.channels; c++) {
    program_channel(h, c, episode_config(plan, scenario));
    load_code(h, events, c, scenario.code);
  }

  // STARTS ON THE MAIN PEAK
  // A start that applies before a dump boundary gets a short first dump, which the channels
  // started after that boundary do not have.
  FrameClock clock;
  calibrate(h, clock);
  if (plan.starts_in_one_dump) {
    const double dump_chips = scenario.config.dump_chips;
    const uint32_t delay = h.lite_read_ok(kUpdateDelay);
    auto chips_into_dump = [&]() {
      const double elapsed = static_cast<double>(h.read_time() + 12 + delay) - static_cast<double>(run.gap_end);
      return std::fmod(scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed, dump_chips);
    };
    while (chips_into_dump() < 4.0 || chips_into_dump() > 12.0) h.cycles(22 * 8);
  }
  for (unsigned c = 0; c < plan.channels; c++) {
    mls::TrackStart start;
    run.stamps.push_back(start_channel(h, clock, scenario, run.gap_end, c, start));
  }
  std::printf("starts at stamps %llu to %llu\n", static_cast<unsigned long long>(run.stamps.front()),
              static_cast<unsigned long long>(run.stamps.back()));
  if (plan.starts_in_one_dump) {
    const uint32_t delay = h.lite_read_ok(kUpdateDelay);
    auto dump_index = [&](uint64_t stamp) {
      const double elapsed = static_cast<double>(stamp + delay) - static_cast<double>(run.gap_end);
      return std::floor((scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed) / scenario.config.dump_chips);
    };
    h.expect(dump_index(run.stamps.front()) == dump_index(run.stamps.back()), "every start applies inside one integration");
  }
  if (plan.snap_period != 0) {
    run.snap_epoch = h.read_time() + 1500;
    h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(run.snap_epoch));
    h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(run.snap_epoch >> 32));
    h.lite_write_ok(kSnapPeriod, plan.snap_period);
    h.lite_write_ok(kSnapCtrl, 1);
  }

  // RUN AND COLLECT
  const uint64_t stream_end = run.gap_end + scenario.samples.size();
  const uint64_t end_time = std::min<uint64_t>(stream_end - 100, run.stamps.front() + plan.length);
  while (h.read_time() < end_time) {
    h.cycles(22 * uint64_t{plan.poll_samples});
    for (auto& record : ring_drain(h, corr)) run.corr.push_back(record);
    const size_t first_new = run.events.size();
    for (auto& record : ring_drain(h, events)) run.events.push_back(record);
    for (auto& record : ring_drain(h, meas)) run.meas.push_back(record);
    if (plan.poll) plan.poll(h, run, first_new);
  }
  h.cycles(22 * 100);
  for (auto& record : ring_drain(h, corr)) run.corr.push_back(record);
  for (auto& record : ring_drain(h, events)) run.events.push_back(record);
  for (auto& record : ring_drain(h, meas)) run.meas.push_back(record);
  run.last_time = h.read_time();
  h.expect_eq(h.lite_read_ok(ring_register(1, kRingDrops)), 0, "no correlator record dropped");
  return run;
}

// Model of the same run. Each reacquisition request takes the first dwell sample of the
// matching EV_REACQ_DONE, which depends on scheduling, and the model decides the task itself.

EpisodeModel run_episode_model(Harness& h, const EpisodePlan& plan, const mls::Scenario& scenario, const EpisodeRun& run) {
  EpisodeModel model;
  mls::LoopSettings loop = plan.loop;
  model.track = std::make_unique<mls::TrackModel>(h.build, 0x20000051u, loop);
  mls::TrackModel& track = *model.track;
  const uint32_t delay = loop.update_delay;
  for (unsigned c = 0; c < plan.channels; c++) {
    track.add_channel(c, episode_config(plan, scenario), scenario.code, 0);
    track.start(c, run.stamps[c], truth_at(scenario, run.gap_end, run.stamps[c] + delay));
  }
  if (plan.snap_period != 0) track.set_snapshots(run.snap_epoch, plan.snap_period);
  const StreamSource source(scenario, run.gap_end);
  std::vector<std::vector<std::vector<uint64_t>>> done(plan.channels);
  for (const auto& record : run.events) {
    if (((record[0] >> 16) & 0xFF) == kEventReacqDone) done.at((record[0] >> 8) & 0xFF).push_back(record);
  }
  std::vector<unsigned> served(plan.channels, 0);
  std::multimap<uint64_t, std::pair<unsigned, mls::ReacqOutcome>> loads;
  size_t requests = 0;
  mls::ReacqSettings reacq = plan.reacq;
  reacq.update_delay = delay;
  for (uint64_t time = run.stamps.front(); time <= run.last_time; time++) {
    for (auto entry = loads.find(time); entry != loads.end() && entry->first == time; ++entry) {
      track.load(entry->second.first, entry->second.second.apply, entry->second.second.load, mls::LoadKind::kReacq);
    }
    const mls::Sample sample = source.at(time);
    track.step(scenario.config.band == 0 ? sample : mls::Sample{}, scenario.config.band == 1 ? sample : mls::Sample{},
               time);
    for (; requests < track.request_log.size(); requests++) {
      const mls::ReacqRequest& request = track.request_log[requests];
      unsigned& index = served.at(request.channel);
      if (index >= done[request.channel].size()) continue;
      const uint64_t first_dwell = done[request.channel][index++][1];
      const mls::ReacqOutcome outcome =
          mls::run_reacq(request, reacq, scenario.config, scenario.code, 0x20000051u, first_dwell, source);
      std::printf("model: request of channel %u at %llu, first dwell %llu, %s\n", request.channel,
                  static_cast<unsigned long long>(request.sample), static_cast<unsigned long long>(first_dwell),
                  outcome.found ? "found" : "not found");
      model.reacq_events.push_back(outcome.event);
      // The lane dumps one sample after the last dwell, because the estimate holds the phase
      // after its dump sample. The load is served after that dump.
      if (outcome.found) {
        loads.emplace(outcome.end + 2, std::make_pair(request.channel, outcome));
        model.loads.push_back(ReacqLoad{request.channel, outcome});
      }
    }
  }
  return model;
}

std::vector<std::vector<uint64_t>> events_with(const std::vector<std::vector<uint64_t>>& events,
                                               std::initializer_list<unsigned> codes) {
  std::vector<std::vector<uint64_t>> chosen;
  for (const auto& record : events) {
    if (std::find(codes.begin(), codes.end(), event_code(record)) != codes.end()) chosen.push_back(record);
  }
  return chosen;
}

void compare_parity(Harness& h, const std::vector<std::vector<uint64_t>>& seen_events,
                    const std::vector<mls::EventRecord>& expected) {
  constexpr unsigned kEventParity = 0x0A;
  const auto seen = events_with(seen_events, {kEventParity});
  std::vector<mls::EventRecord> wanted;
  for (const auto& record : expected) {
    if (((record[0] >> 16) & 0xFFu) == kEventParity) wanted.push_back(record);
  }
  const uint32_t errors = h.lite_read_ok(kErrStatus);
  std::printf("EV_PARITY %zu seen, %zu expected; ERR_STATUS 0x%x\n", seen.size(), wanted.size(), errors);
  h.expect_eq((errors >> 3) & 1u, wanted.empty() ? 0u : 1u, "ERR_STATUS bit 3 follows the model's EV_PARITY");
  compare_records(h, seen, wanted, "EV_PARITY");
  h.expect_eq(seen.size(), wanted.size(), "EV_PARITY events");
}

template <typename Record>
std::string state_string(const std::vector<Record>& records, unsigned channel) {
  std::string states;
  for (const auto& record : records) {
    if (((record[0] >> 8) & 0xFFu) == channel) states += static_cast<char>('0' + ((record[0] >> 16) & 7u));
  }
  return states;
}

// Records, loop-engine events and reacquisition events against the model.
void compare_episode(Harness& h, const EpisodeRun& run, const EpisodeModel& model, unsigned channels) {
  std::vector<mls::CorrRecord> expected_corr;
  for (const auto& record : model.track->corr_records) {
    if (record[1] + 50 < run.last_time) expected_corr.push_back(record);
  }
  for (unsigned c = 0; c < channels; c++) {
    std::printf("channel %u states: seen %s\n                  expected %s\n", c, state_string(run.corr, c).c_str(),
                state_string(expected_corr, c).c_str());
  }
  const auto loop_events = events_with(run.events, {kEventTrack, kEventLossOfLock, kEventLost, 0x05, 0x06, 0x10, 0x11, 0x16});
  const auto reacq_events = events_with(run.events, {kEventReacqDone});
  std::vector<mls::EventRecord> expected_events;
  for (const auto& record : model.track->events) {
    if (record[1] + 50 < run.last_time) expected_events.push_back(record);
  }
  std::printf("correlator records %zu seen, %zu expected; loop events %zu seen, %zu expected; reacquisitions %zu seen, %zu expected\n",
              run.corr.size(), expected_corr.size(), loop_events.size(), expected_events.size(), reacq_events.size(),
              model.reacq_events.size());
  // Tasks of different channels that finish together leave in a free order, so each channel
  // is compared on its own.
  for (unsigned c = 0; c < channels; c++) {
    std::vector<std::vector<uint64_t>> seen;
    std::vector<mls::EventRecord> expected;
    for (const auto& record : reacq_events) {
      if (record_channel(record) == c) seen.push_back(record);
    }
    for (const auto& record : model.reacq_events) {
      if (((record[0] >> 8) & 0xFFu) == c) expected.push_back(record);
    }
    compare_records(h, seen, expected, "EV_REACQ_DONE of channel " + std::to_string(c));
  }
  compare_records(h, loop_events, expected_events, "loop-engine event");
  compare_records(h, run.corr, model.track->corr_records, "correlator record");
  h.expect(run.corr.size() >= expected_corr.size(), "every dump of the model has a correlator record");
  h.expect_eq(loop_events.size(), expected_events.size(), "loop-engine events");
  h.expect_eq(reacq_events.size(), model.reacq_events.size(), "reacquisition tasks");
  if (!run.meas.empty() || !model.track->meas_records.empty()) {
    std::printf("measurement records %zu seen, %zu expected\n", run.meas.size(), model.track->meas_records.size());
    compare_records(h, run.meas, model.track->meas_records, "measurement record");
    h.expect(run.meas.size() + channels >= model.track->meas_records.size(), "measurement records written");
  }
}

// A blockage outlasts the coast window, and the reacquisition finds the signal again once it
// returns. Its load takes the channel back through PULL_IN to TRACK within the recovery
// settings' pull-in limit, whatever the arm spacing, because the fine dwell places the load
// within 3/16 chip of the signal at four samples a chip.
void run_recovery_episode(Harness& h, unsigned arm_s1, unsigned arm_s2) {
  EpisodePlan plan = episode_plan("recovery_episode");
  plan.length = 115000;
  plan.channels = 2;
  plan.arm_s1 = arm_s1;
  plan.arm_s2 = arm_s2;
  plan.loop.lock_dumps = 2;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const mls::ChannelConfig config = episode_config(plan, scenario);
  std::printf("arms S1 %u and S2 %u sixteenths, pull-in limit %u dumps\n", config.arm_s1, config.arm_s2,
              plan.loop.pullin_limit);
  const EpisodeRun run = run_episode_design(h, plan, scenario);
  const EpisodeModel model = run_episode_model(h, plan, scenario, run);
  compare_episode(h, run, model, plan.channels);

  // CODE ERROR OF EVERY REACQUISITION LOAD
  const Truth truth(scenario);
  double largest = 0;
  for (const ReacqLoad& load : model.loads) {
    const mls::ChannelState& phase = load.outcome.load;
    const double tracked = phase.chip + static_cast<double>(phase.code_frac) / 4294967296.0;
    const double error = truth.error(static_cast<double>(load.outcome.apply - run.gap_end), tracked);
    largest = std::max(largest, std::fabs(error));
    // The load extrapolates from the fine dwell with the estimate's code rate
    const double rate_error = static_cast<double>(phase.code_rate) / 4294967296.0 - truth.code_rate(0);
    const double middle = static_cast<double>(load.outcome.fine_start + plan.reacq.dwell / 2);
    const double at_middle = error - rate_error * (static_cast<double>(load.outcome.apply) - middle);
    std::printf("reacquisition load of channel %u at %llu: fine dwell from %llu, fine cell %u, offset %+d sixteenths, "
                "code error %+.4f chip, %+.4f chip at the middle of the fine dwell, code rate error %+.3g chip per sample\n",
                load.channel, static_cast<unsigned long long>(load.outcome.apply),
                static_cast<unsigned long long>(load.outcome.fine_start), load.outcome.fine_cell, load.outcome.offset, error,
                at_middle, rate_error);
  }
  std::printf("REACQ_LOAD_ERROR largest %.4f chip over %zu loads (S1 %u)\n", largest, model.loads.size(), config.arm_s1);

  // COAST, REACQ AND BACK TO TRACK
  for (unsigned c = 0; c < plan.channels; c++) {
    const std::string states = state_string(run.corr, c);
    const size_t reacq = states.find("34");
    const size_t pull_in = reacq == std::string::npos ? reacq : states.find("41", reacq);
    h.expect(pull_in != std::string::npos && states.find('2', pull_in) != std::string::npos,
             "channel " + std::to_string(c) + " passes through COAST and REACQ back to TRACK");
  }
  unsigned found = 0;
  for (const auto& record : model.reacq_events) found += (record[0] >> 32) & 1u;
  h.expect(found >= plan.channels, "every channel is found again by a reacquisition task");
}

// The scenario's own arms, then the narrowest S1 and the widest S1 and S2 that the lane supports.
void test_recovery_episode(Harness& h) { run_recovery_episode(h, 0, 0); }
void test_recovery_episode_narrow(Harness& h) { run_recovery_episode(h, 1, 0); }
void test_recovery_episode_wide(Harness& h) { run_recovery_episode(h, 15, 16); }

// The satellite sets during a blockage while a stronger satellite that shares part of its
// code appears. False returns and reacquisitions of the cross-correlation must still end the
// episode in LOST, with one loss event, within the stated bound.
void test_recovery_setting(Harness& h) {
  EpisodePlan plan = episode_plan("recovery_setting");
  plan.length = 130000;
  plan.channels = 2;
  plan.loop.prompt_min = 14000;
  plan.loop.pullin_limit = 4;
  plan.loop.reacq_timeout = 5;
  plan.loop.reacq_attempts = 2;
  plan.reacq.n = 1;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const EpisodeRun run = run_episode_design(h, plan, scenario);
  const EpisodeModel model = run_episode_model(h, plan, scenario, run);
  compare_episode(h, run, model, plan.channels);

  // ONE EPISODE ENDING IN LOST WITHIN THE BOUND
  const mls::LoopSettings& loop = plan.loop;
  const unsigned bound = loop.coast_window + loop.pullin_limit + loop.reacq_attempts * (loop.reacq_timeout + loop.pullin_limit);
  const uint64_t bound_samples = 4092 * uint64_t{bound + loop.reacq_attempts} + loop.reacq_attempts * loop.update_delay;
  for (unsigned c = 0; c < plan.channels; c++) {
    const std::string name = "channel " + std::to_string(c);
    unsigned losses = 0;
    unsigned lost = 0;
    uint64_t loss_at = 0;
    uint64_t lost_at = 0;
    for (const auto& record : run.events) {
      if (record_channel(record) != c) continue;
      if (event_code(record) == kEventLossOfLock) {
        losses++;
        loss_at = record[1];
      }
      if (event_code(record) == kEventLost) {
        lost++;
        lost_at = record[1];
        h.expect_eq(record[2] & 0xFFFFFFFFu, loop.reacq_attempts, name + " EV_LOST counts every request");
      }
    }
    h.expect_eq(losses, 1, name + " raises one EV_LOSS_OF_LOCK");
    h.expect_eq(lost, 1, name + " raises one EV_LOST");
    unsigned kept = 0;
    for (const auto& record : run.corr) kept += record_channel(record) == c && record[1] > loss_at && record[1] <= lost_at;
    std::printf("%s: EV_LOST %u kept dumps and %llu samples after the loss, bound %u dumps and %llu samples\n",
                name.c_str(), kept, static_cast<unsigned long long>(lost_at - loss_at), bound,
                static_cast<unsigned long long>(bound_samples));
    h.expect(lost_at > loss_at && kept <= bound, name + " ends the episode within the bound in kept dumps");
    h.expect(lost_at - loss_at <= bound_samples, name + " ends the episode within the bound in samples");
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), 5, name + " STATE reads LOST");
  }
}

// SECONDARY-CODE SYNC
// Prompt polarity of every epoch after each channel's sync against the model's record of the same
// dump. Every mismatch is listed before the record comparison stops the test at the first one.
void check_sync_epochs(Harness& h, const EpisodeRun& run, const EpisodeModel& model, unsigned channels,
                       unsigned epochs_after_sync) {
  std::vector<uint64_t> sync_at(channels, 0);
  for (const auto& record : model.track->events) {
    if (((record[0] >> 16) & 0xFFu) == 0x10) sync_at.at((record[0] >> 8) & 0xFFu) = record[1];
  }
  std::map<std::pair<unsigned, uint64_t>, const mls::CorrRecord*> expected;
  for (const auto& record : model.track->corr_records) {
    expected[{static_cast<unsigned>((record[0] >> 8) & 0xFFu), record[1]}] = &record;
  }
  auto prompt_sign = [](uint64_t beat) { return static_cast<int32_t>(beat & 0xFFFFFFFFu) < 0 ? -1 : 1; };
  unsigned mismatches = 0;
  unsigned fewest = std::numeric_limits<unsigned>::max();
  for (unsigned c = 0; c < channels; c++) {
    unsigned epochs = 0;
    for (const auto& record : run.corr) {
      if (record_channel(record) != c || sync_at[c] == 0 || record[1] <= sync_at[c]) continue;
      const auto found = expected.find({c, record[1]});
      const bool wiped = (record[0] >> 27) & 1u;
      if (found == expected.end()) {
        std::printf("SYNC CASE channel %u epoch %u sample %llu: no model record\n", c, epochs + 1,
                    static_cast<unsigned long long>(record[1]));
        mismatches++;
        continue;
      }
      epochs++;
      const auto& model_record = *found->second;
      const int seen = prompt_sign(record[4]);
      const int wanted = prompt_sign(model_record[4]);
      const bool model_wiped = (model_record[0] >> 27) & 1u;
      if (seen != wanted || wiped != model_wiped) {
        std::printf("SYNC CASE channel %u epoch %u after sync at %llu, sample %llu: prompt I sign expected %+d seen %+d, "
                    "resolved expected %d seen %d\n",
                    c, epochs, static_cast<unsigned long long>(sync_at[c]), static_cast<unsigned long long>(record[1]),
                    wanted, seen, model_wiped, wiped);
        mismatches++;
      }
    }
    fewest = std::min(fewest, epochs);
  }
  std::printf("sync epochs checked: at least %u per channel after its sync, %u mismatches\n", fewest, mismatches);
  h.expect(fewest >= epochs_after_sync, "at least " + std::to_string(epochs_after_sync) + " epochs after sync on every channel");
  h.expect_eq(mismatches, 0, "prompt polarity after sync equal to the model's on every channel");
}

// Every channel tracks the same signal and collects 32 prompt signs after TRACK, so all of them
// resolve the secondary code on the same dump. This needs every start to apply inside one
// integration, since a channel whose start applies before the dump boundary keeps a short
// first dump and takes one more dump to lock.
void run_sync(Harness& h, unsigned channels, const std::string& scenario_name, uint64_t length,
              unsigned epochs_after_sync) {
  EpisodePlan plan = episode_plan(scenario_name);
  plan.length = length;
  plan.channels = channels;
  plan.snap_period = 8184;
  plan.loop.prompt_min = 0;
  plan.loop.loss_dumps = 20;
  plan.starts_in_one_dump = true;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const EpisodeRun run = run_episode_design(h, plan, scenario);
  const EpisodeModel model = run_episode_model(h, plan, scenario, run);
  check_sync_epochs(h, run, model, channels, epochs_after_sync);
  compare_episode(h, run, model, plan.channels);

  // SYNC EVENTS, POLARITY AND RECORDS AFTER SYNC
  std::vector<unsigned> synced(channels, 0);
  std::vector<uint64_t> sync_dump(channels, 0);
  for (const auto& record : model.track->events) {
    if (event_code(std::vector<uint64_t>(record.begin(), record.end())) != 0x10) continue;
    const unsigned c = (record[0] >> 8) & 0xFFu;
    synced.at(c)++;
    sync_dump.at(c) = record[1];
    std::printf("model: channel %u syncs at %llu, offset %llu, polarity %llu, shift %llu, mismatches %llu\n", c,
                static_cast<unsigned long long>(record[1]), static_cast<unsigned long long>(record[2] & 0xFFFFFFFFu),
                static_cast<unsigned long long>(record[2] >> 32), static_cast<unsigned long long>(record[3] & 0xFFFFFFFFu),
                static_cast<unsigned long long>(record[3] >> 32));
  }
  unsigned wiped = 0;
  for (const auto& record : run.corr) wiped += (record[0] >> 27) & 1u;
  for (unsigned c = 0; c < channels; c++) {
    h.expect_eq(synced[c], 1, "channel " + std::to_string(c) + " syncs once in the model");
    h.expect_eq(sync_dump[c], sync_dump[0], "channel " + std::to_string(c) + " syncs on the same dump");
  }
  h.expect(wiped >= channels, "correlator records show the secondary code resolved");
  const uint32_t latency = h.lite_read_ok(kUpdateLatency);
  std::printf("UPDATE_LATENCY %u cycles with %u channels, target %u cycles\n", latency, channels, kLatencyTarget);
  h.expect(latency > 0 && latency <= kLatencyTarget, "worst update latency within the target");
}

void test_sync_data(Harness& h) { run_sync(h, h.build.channels, "track_sync", 168000, 0); }

// The channels sync near T 157,000, about 25 epochs before the end of the run.
void test_sync_all(Harness& h) { run_sync(h, h.build.channels, "track_sync_long", 258000, 20); }

// PARITY ERRORS AND RELOADS
constexpr uint16_t kCmdDrops = 0x49C;
constexpr unsigned kEventReloadFail = 0x0B;
constexpr unsigned kEventChanError = 0x16;
constexpr unsigned kStateError = 6;
constexpr unsigned kParityDumpChips = 93;

// Tracks the reference scenario with 93-chip dumps after a code load that corrupts the word
// about eight words ahead of the start. With a failing reload, the image word answers SLVERR.
// UPDATE_DELAY is below the dump interval of 372 samples, so every update applies before the
// next dump and the records after the parity error follow the loops' own updates.
void run_parity(Harness& h, bool fail_reload) {
  const std::string name = "track_l1c";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = kParityDumpChips;

  // FRONT END, RINGS AND LOOP
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(name) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  mls::LoopSettings loop = track_settings();
  loop.lock_dumps = 1;
  loop.update_delay = 200;
  program_loop(h, loop);
  h.lite_write_ok(kUpdateDelay, loop.update_delay);
  program_channel(h, 0, config);
  h.lite_write_ok(channel_register(0, 0x08), kParityDumpChips);
  h.lite_write_ok(channel_register(0, kCommit), 1);

  // CODE LOAD WITH A CORRUPTED WORD
  const double ahead =
      scenario.value("chip_at_sample0") + scenario.value("code_rate") * (h.read_time() + 200 + loop.update_delay - gap_end);
  const unsigned word = (static_cast<unsigned>(ahead) / 32 + 8) % primary_words(h);
  write_image(h, kImageBase, scenario.code);
  const uint32_t status = start_load(h, kImageBase, primary_words(h), 0 | 1u << 8 | word << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "load with an injected parity error completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);
  if (fail_reload) h.memory.error_beats.insert(kImageBase + 8 * word);
  std::printf("word %u corrupted, %s reload\n", word, fail_reload ? "failing" : "good");

  // START AND RUN
  FrameClock clock;
  calibrate(h, clock);
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  const uint64_t end_time = std::min<uint64_t>(gap_end + scenario.samples.size() - 100, stamp + 50000);
  while (h.read_time() < end_time) {
    h.cycles(22 * 2000);
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  }
  h.cycles(22 * 100);
  for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
  for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  const uint64_t last_time = h.read_time();

  // FETCH OF THE CORRUPTED WORD
  // The lane reads word w when the prompt enters word w - 1.
  double fetch_chip = 32.0 * word - 32.0;
  if (fetch_chip < 0) fetch_chip += scenario.config.code_len;
  uint64_t fetch_at = stamp;
  while (std::fmod(scenario.value("chip_at_sample0") + scenario.value("code_rate") * (fetch_at - gap_end), scenario.config.code_len) <
             fetch_chip ||
         fetch_at < stamp + loop.update_delay) {
    fetch_at++;
  }

  // MODEL WITH THE CORRUPTED WORD AND THE RELOAD REPORT
  // The reload flag runs from the sample after the read up to the report, whose sample follows
  // from the read trace for a good reload and from EV_RELOAD_FAIL for a failing one.
  mls::TrackModel model(h.build, 0x20000051u, loop);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  model.corrupt_word(0, word, true);
  const std::vector<uint64_t> reports =
      fail_reload ? std::vector<uint64_t>{} : reload_reports(h, kImageBase, primary_words(h), stamp);
  uint64_t error_at = 0;
  for (const auto& record : seen_events) {
    if (event_code(record) == kEventReloadFail && error_at == 0) error_at = record[1];
  }
  unsigned flagged = 0;
  unsigned reload_only = 0;
  uint64_t first_flagged = 0;
  uint64_t before_flagged = 0;
  uint64_t previous = 0;
  for (const auto& record : seen_corr) {
    const bool parity = (record[0] >> 25) & 1u;
    const bool reload = (record[0] >> 28) & 1u;
    if (parity && flagged++ == 0) {
      first_flagged = record[1];
      before_flagged = previous;
    }
    reload_only += reload && !parity;
    previous = record[1];
  }
  const StreamSource source(scenario, gap_end);
  size_t next = 0;
  for (uint64_t time = stamp; time <= last_time; time++) {
    if (error_at != 0 && time == error_at + 1) model.reload_failed(0, error_at);
    for (; next < reports.size() && reports[next] + 1 == time; next++) model.reload_done(0, reports[next]);
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }

  for (const auto& record : seen_events) {
    std::printf("event 0x%02x channel %u at %llu arguments 0x%llx\n", event_code(record), record_channel(record),
                static_cast<unsigned long long>(record[1]), static_cast<unsigned long long>(record[2]));
  }
  std::printf("ERR_STATUS 0x%x\n", h.lite_read_ok(kErrStatus));
  std::printf("%u dumps flagged from %llu, previous dump %llu, word fetched near %llu, %u dumps with the reload flag alone, "
              "report at %llu\n",
              flagged, static_cast<unsigned long long>(first_flagged), static_cast<unsigned long long>(before_flagged),
              static_cast<unsigned long long>(fetch_at), reload_only,
              static_cast<unsigned long long>(reports.empty() ? error_at : reports[0]));
  // A failing reload puts the channel in ERROR before the dump that holds the read ends, and
  // the dumps of a channel in ERROR are dropped.
  if (!fail_reload) {
    h.expect(flagged >= 1 && flagged <= 2, "one or two dumps carry the parity flag");
    h.expect(before_flagged < fetch_at + 8 && first_flagged + 8 >= fetch_at,
             "the flagged dump holds the fetch of the corrupted word");
    h.expect_eq(reports.size(), 1, "one reload after the read");
  }

  // RECORDS AGAINST THE MODEL
  // The flags of every dump are compared. The accumulators of a flagged dump hold zeroed chips
  // that the model does not place.
  std::vector<std::vector<uint64_t>> masked = seen_corr;
  std::vector<mls::CorrRecord> expected = model.corr_records;
  for (size_t k = 0; k < masked.size() && k < expected.size(); k++) {
    if (((masked[k][0] >> 25) & 1u) == 0 && ((masked[k][0] >> 28) & 1u) == 0) continue;
    for (unsigned beat = 2; beat < 10; beat++) masked[k][beat] = expected[k][beat] = 0;
  }
  std::printf("correlator records: %zu seen, %zu expected\n", masked.size(), expected.size());
  compare_records(h, masked, expected, "correlator record");
  size_t expected_count = 0;
  for (const auto& record : expected) expected_count += record[1] + 50 < last_time;
  // A failing reload ends the channel's dumps within a few dumps of the start.
  h.expect(masked.size() >= expected_count && expected_count >= (fail_reload ? 1u : 21u),
           "every dump of the model has a correlator record");
  const auto loop_events = events_with(seen_events, {kEventTrack, kEventLossOfLock, kEventLost, 0x05, 0x06, 0x11, 0x0A, kEventChanError});
  compare_parity(h, seen_events, model.events);
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  const auto failures = events_with(seen_events, {kEventReloadFail});

  if (!fail_reload) {
    h.expect(failures.empty(), "no reload fails");
    h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), model.state(0), "STATE equals the model's state");
    return;
  }

  // ERROR ENTRY
  h.expect_eq(failures.size(), 1, "one EV_RELOAD_FAIL");
  h.expect(!failures.empty() && (failures[0][2] & 0xFFFFFFFFu) == 1, "EV_RELOAD_FAIL argument 0 is an error response");
  h.expect(error_at != 0, "EV_CHAN_ERROR raised");
  h.expect_eq(model.state(0), kStateError, "the model is in ERROR");
  const uint32_t errors = h.lite_read_ok(kErrStatus);
  h.expect(((errors >> 4) & 1u) && ((errors >> 1) & 1u), "ERR_STATUS reload failed and code read error");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateError, "STATE reads ERROR");

  // A START IS DROPPED, A STOP LEAVES ERROR
  const uint32_t drops = h.lite_read_ok(kCmdDrops);
  h.lite_write_ok(channel_register(0, kChannelCmd), 2);
  h.cycles(22 * 20);
  h.expect_eq(h.lite_read_ok(kCmdDrops), drops + 1, "a start in ERROR is counted in CMD_DROPS");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateError, "STATE still reads ERROR");
  h.lite_write_ok(channel_register(0, kChannelCmd), 1);
  h.cycles(22 * 20);
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), 0, "a stop takes the channel to IDLE");
}

void test_parity_reload(Harness& h) { run_parity(h, false); }
void test_reload_error(Harness& h) { run_parity(h, true); }

namespace {
const TestRegistrar sync_data("sync_data", test_sync_data);
const TestRegistrar sync_all("sync_all", test_sync_all);
const TestRegistrar parity_reload("parity_reload", test_parity_reload);
const TestRegistrar reload_error("reload_error", test_reload_error);
const TestRegistrar recovery_setting("recovery_setting", test_recovery_setting);
const TestRegistrar recovery_l10k("recovery_l10k", test_recovery_l10k);
const TestRegistrar recovery_e1("recovery_e1", test_recovery_l10k);
const TestRegistrar recovery_episode("recovery_episode", test_recovery_episode);
const TestRegistrar recovery_episode_narrow("recovery_episode_narrow", test_recovery_episode_narrow);
const TestRegistrar recovery_episode_wide("recovery_episode_wide", test_recovery_episode_wide);
}  // namespace

}  // namespace tb
