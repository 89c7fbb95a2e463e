#include <cmath>
#include <cstdio>
#include <map>
#include <string>

#include "mls_model.h"
#include "scenario_io.h"

namespace {

constexpr double kSampleRate = 16.368e6;
constexpr double kCarrierL1 = 1575.42e6;
constexpr uint64_t kMillisecond = 16368;

struct Truth {
  double chip0, rate, doppler, carrier0, drift, chips_per_sample, period;
  double chips(double n) const {
    const double s = n / kSampleRate;
    return chip0 + rate * n + chips_per_sample * kSampleRate / kCarrierL1 * 0.5 * drift * s * s;
  }
  double cycles(double n) const {
    const double s = n / kSampleRate;
    return carrier0 + doppler * n + 0.5 * drift * s * s;
  }
  double error(double n, double tracked) const {
    double difference = std::fmod(tracked - chips(n), period);
    if (difference >= period / 2) difference -= period;
    if (difference < -period / 2) difference += period;
    return difference;
  }
};

class Stream : public mls::SampleSource {
 public:
  explicit Stream(const mls::Scenario& scenario) : scenario_(scenario) {}
  mls::Sample at(uint64_t time) const override {
    if (time >= scenario_.samples.size()) return mls::Sample{};
    return mls::to_level(scenario_.samples[time], 4, 0);
  }

 private:
  const mls::Scenario& scenario_;
};

}  // namespace

// One recovery scenario through the tracking model alone, with the settings and pass rules of
// the top-level tests recovery_l10k and recovery_e1.
int main(int argc, char** argv) {
  if (argc != 2 && argc != 3) {
    std::fprintf(stderr, "usage: %s SCENARIO_FOLDER [START_SAMPLE]\n", argv[0]);
    return 2;
  }
  const mls::Scenario scenario = mls::load_scenario(argv[1]);
  const Truth truth{scenario.value("chip_at_sample0"), scenario.value("code_rate"),
                    scenario.value("doppler_cycles_per_sample"), scenario.value("carrier_phase_cycles"),
                    scenario.value("doppler_rate_hz_s"), scenario.value("chips_per_sample"),
                    static_cast<double>(scenario.config.code_len)};

  // SETTINGS OF THE TOP-LEVEL TEST
  mls::Build build;
  build.fft_points = 1024;
  build.channels = 4;
  build.code_chips = 10230;
  mls::LoopSettings loop;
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
  loop.bump_limit = 3;
  // E1 dumps are 4 ms, so the counts and the integrator gain scale by 2/5 against 10 ms
  if (scenario.config.signal == 2) {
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
  }
  mls::ChannelConfig config = scenario.config;
  config.arm_s1 = 2;
  config.arm_s2 = 8;

  // START ON THE SIDE PEAK
  mls::TrackModel model(build, 0x20000051u, loop);
  model.add_channel(0, config, scenario.code, 0);
  // The start sample can be given to follow a run of the block, whose start depends on its lead-in.
  const uint64_t stamp = argc == 3 ? std::stoull(argv[2]) : 3000;
  const double apply = static_cast<double>(stamp + loop.update_delay);
  const double chips = truth.chips(apply) + scenario.value("start_offset_chips");
  const double whole = std::floor(chips);
  const double cycles = truth.cycles(apply);
  mls::TrackStart start;
  start.chip = static_cast<uint32_t>(static_cast<int64_t>(whole) % config.code_len);
  start.epoch = static_cast<uint32_t>(static_cast<int64_t>(whole / config.code_len)) & 0xFFFFu;
  start.code_frac = static_cast<uint32_t>((chips - whole) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(
      (truth.rate + truth.chips_per_sample * truth.drift * apply / (kSampleRate * kCarrierL1)) * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(
      std::llround((truth.doppler + truth.drift * apply / (kSampleRate * kSampleRate)) * 4294967296.0));
  model.start(0, stamp, start);
  const uint64_t snap_epoch = stamp + 2000;
  model.set_snapshots(snap_epoch, 5 * kMillisecond);
  const uint64_t block_start = static_cast<uint64_t>(scenario.value("blockage0_start"));
  const uint64_t block_stop = static_cast<uint64_t>(scenario.value("blockage0_stop"));
  const uint64_t end = std::min<uint64_t>(scenario.samples.size() - 2000, block_stop + 110 * kMillisecond);
  // A reacquisition starts its first dwell on the first epoch of the estimate 16 samples or
  // more after the request. The block's own start may come later, after other tasks.
  const Stream source(scenario);
  const mls::ReacqSettings reacq;
  std::multimap<uint64_t, mls::ReacqOutcome> loads;
  size_t served = 0;
  unsigned reacquisitions = 0;
  for (uint64_t time = stamp; time < end; time++) {
    for (auto entry = loads.find(time); entry != loads.end() && entry->first == time; ++entry) {
      model.load(0, entry->second.apply, entry->second.load, mls::LoadKind::kReacq);
    }
    model.step(source.at(time), mls::Sample{}, time);
    for (; served < model.request_log.size(); served++) {
      const mls::ReacqRequest& request = model.request_log[served];
      mls::PilotStageSetup setup = mls::reacq_setup(request, reacq, config);
      const uint64_t first_dwell = mls::period_start(setup, request.sample + reacq.start_lead);
      const mls::ReacqOutcome outcome = mls::run_reacq(request, reacq, config, scenario.code, 0x20000051u, first_dwell, source);
      reacquisitions++;
      if (outcome.found) loads.emplace(outcome.end + 2, outcome);
    }
  }
  std::printf("reacquisitions %u\n", reacquisitions);

  // PASS RULES
  bool side_seen = false;
  uint64_t corrected_at = 0;
  for (const auto& record : model.meas_records) {
    if (((record[0] >> 8) & 0xFFu) != 0 || record[1] >= block_start) continue;
    const double tracked = static_cast<double>((record[2] >> 16) & 0x7FFFu) + static_cast<double>(record[2] & 0xFFFFu) / 65536.0;
    const double error = truth.error(static_cast<double>(record[1]), tracked);
    std::printf("snapshot %9llu  %5.1f ms  state %u  code error %+8.3f chip\n", static_cast<unsigned long long>(record[1]),
                (static_cast<double>(record[1]) - static_cast<double>(stamp)) / kMillisecond,
                static_cast<unsigned>((record[0] >> 16) & 7u), error);
    if (std::fabs(error) > 0.3) {
      side_seen = true;
      corrected_at = 0;
    } else if (std::fabs(error) < 0.15 && ((record[0] >> 16) & 7u) == 2 && corrected_at == 0) {
      corrected_at = record[1];
    }
  }
  unsigned losses = 0;
  unsigned lost = 0;
  for (const auto& record : model.events) {
    losses += ((record[0] >> 16) & 0xFFu) == 0x03 && record[1] >= block_start;
    lost += ((record[0] >> 16) & 0xFFu) == 0x04;
  }
  // STATE CHANGES
  unsigned shown_state = 8;
  for (const auto& record : model.corr_records) {
    if (((record[0] >> 8) & 0xFFu) != 0) continue;
    const unsigned state = (record[0] >> 16) & 7u;
    if (state == shown_state) continue;
    std::printf("dump %9llu  %5.1f ms  state %u\n", static_cast<unsigned long long>(record[1]),
                (static_cast<double>(record[1]) - static_cast<double>(stamp)) / kMillisecond, state);
    shown_state = state;
  }

  uint64_t back_at = 0;
  for (const auto& record : model.corr_records) {
    if (record[1] < block_stop) continue;
    if (((record[0] >> 16) & 7u) != 2) {
      back_at = 0;
    } else if (back_at == 0) {
      back_at = record[1];
    }
  }
  bool main_after = back_at != 0;
  for (const auto& record : model.meas_records) {
    if (((record[0] >> 8) & 0xFFu) != 0 || back_at == 0 || record[1] <= back_at + loop.update_delay) continue;
    const double tracked = static_cast<double>((record[2] >> 16) & 0x7FFFu) + static_cast<double>(record[2] & 0xFFFFu) / 65536.0;
    main_after = main_after && std::fabs(truth.error(static_cast<double>(record[1]), tracked)) < 0.15 &&
                 ((record[0] >> 16) & 7u) == 2;
  }
  const bool corrected = side_seen && corrected_at != 0;
  const double reacquired_ms = back_at != 0 ? (static_cast<double>(back_at) - static_cast<double>(block_stop)) / kMillisecond : -1.0;
  const auto since_start = [&](uint64_t time) { return (static_cast<double>(time) - static_cast<double>(stamp)) / kMillisecond; };
  std::printf("TIMES corrected_ms %.1f block_start_ms %.1f block_stop_ms %.1f back_ms %.1f end_ms %.1f\n",
              corrected_at != 0 ? since_start(corrected_at) : -1.0, since_start(block_start), since_start(block_stop),
              back_at != 0 ? since_start(back_at) : -1.0, since_start(end));
  std::printf("RECOVERY corrected %d loss_events %u lost %u back_in_track_ms %.1f main_peak_after %d\n", corrected, losses,
              lost, reacquired_ms, main_after);
  const bool pass = corrected && losses == 1 && back_at != 0 && reacquired_ms <= 100.0 && main_after;
  std::printf("%s recovery model\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
