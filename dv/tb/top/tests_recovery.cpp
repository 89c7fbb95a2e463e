#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "tests_common.h"

namespace tb {

namespace {

// REGISTERS AND CODES
constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kLossPli = 0x484;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kPullinLimit = 0x4A4;
constexpr uint16_t kReacqCtrl = 0x4A8;
constexpr uint16_t kBumpCtrl = 0x4B0;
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

// One seeded scenario of the recovery target. The case folder comes from RECOVERY_CASE.
void test_recovery_l10k(Harness& h) {
  const char* folder_name = std::getenv("RECOVERY_CASE");
  const std::string folder = folder_name != nullptr ? folder_name : case_folder("recovery_l10k_1");
  const mls::Scenario scenario = mls::load_scenario(folder);
  const Truth truth(scenario);
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  h.expect_eq(scenario.config.code_len, h.build.code_chips, "scenario code fills the build's code memory");
  h.set_watchdog(400'000'000);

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
  const RecoverySettings settings = recovery_settings();
  program_recovery(h, settings);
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
  std::printf("start at stamp %llu on the side peak at %+.2f chip; blockage %llu to %llu\n",
              static_cast<unsigned long long>(stamp), offset, static_cast<unsigned long long>(block_start),
              static_cast<unsigned long long>(block_stop));

  // NO HOST ACCESS UNTIL THE END
  // Records are watched in host memory, which the block writes without help from the host.
  // The run ends 30 ms after a return to TRACK that holds, or 110 ms after the return.
  const uint64_t end_time = std::min<uint64_t>(stream_end - 2000, block_stop + 110 * 16368);
  uint64_t watched = 0;
  uint64_t track_since = 0;
  uint64_t time = static_cast<uint64_t>((static_cast<int64_t>(h.now()) - clock.low) / 22);
  while (time < end_time) {
    h.cycles(22 * 16368);
    time += 16368;
    for (;; watched++) {
      const uint64_t base = kCorrRingBase + 128 * watched;
      const uint64_t beat0 = h.memory.read64(base);
      if ((beat0 & 0xFFu) != 2) break;
      const uint64_t dump = h.memory.read64(base + 8);
      if (((beat0 >> 8) & 0xFFu) != 0 || dump < block_stop) continue;
      if (((beat0 >> 16) & 7u) != kStateTrack) {
        track_since = 0;
      } else if (track_since == 0) {
        track_since = dump;
      }
    }
    if (track_since != 0 && time > track_since + 30 * 16368) break;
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
  std::printf("RECOVERY corrected %d loss_events %u lost %u back_in_track_ms %.1f main_peak_after %d\n", corrected,
              losses, lost, reacquired_ms, main_after);
  h.expect(corrected, "side-peak lock corrected before the blockage");
  h.expect(losses == 1, "the blockage opens one loss episode");
  h.expect(back_at != 0 && reacquired_ms <= 100.0, "back in TRACK within 100 ms of the signal's return");
  h.expect(main_after, "on the main peak in TRACK after the return");
}

namespace {
const TestRegistrar recovery_l10k("recovery_l10k", test_recovery_l10k);
}  // namespace

}  // namespace tb
