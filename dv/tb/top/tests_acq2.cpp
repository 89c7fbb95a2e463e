#include <array>
#include <cmath>
#include <cstdio>

#include "tests_common.h"

namespace tb {

namespace {

constexpr uint16_t kHalfBinWord = 0x03C;
constexpr uint32_t kHalfBinReset = 13120;
constexpr uint64_t kTmbocMask = 0x20000051u;
constexpr double kTwo32 = 4294967296.0;

// SCENARIO STREAM
struct Stream {
  mls::Scenario scenario;
  unsigned band = 0;
  unsigned width = 4;
  unsigned format = 0;
  uint64_t gap_end = 0;

  double period() const { return (scenario.config.signal == 1 ? 2.0 : 1.0) * scenario.config.code_len; }

  double phase_at(uint64_t time) const {
    const double chips = scenario.value("chip_at_sample0") +
                         scenario.value("code_rate") * static_cast<double>(time - gap_end);
    return std::fmod(chips, period());
  }

  std::vector<mls::Sample> dwell(uint64_t start, uint32_t length) const {
    std::vector<mls::Sample> samples;
    for (uint32_t n = 0; n < length; n++) {
      const uint64_t index = start - gap_end + n;
      samples.push_back(index < scenario.samples.size() ? mls::to_level(scenario.samples[index], width, format)
                                                        : mls::Sample{0, 0, true});
    }
    return samples;
  }
};

Stream start_stream(Harness& h, const std::string& name) {
  Stream stream;
  const std::string folder = case_folder(name);
  stream.scenario = mls::load_scenario(folder);
  stream.band = stream.scenario.config.band;
  stream.width = static_cast<unsigned>(stream.scenario.value("width"));
  stream.format = static_cast<unsigned>(stream.scenario.value("format"));
  h.expect_eq(stream.width, h.build.sample_width, "scenario sample width matches the build");
  h.expect_eq(stream.scenario.config.code_len, h.build.code_chips, "scenario code length matches the build");

  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[stream.band].load_file(folder + "/samples.bin");
  h.fe[stream.band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << stream.band) | (stream.format << (2 + stream.band)));
  h.cycles(22 * (lead_in + 200));
  h.expect((h.lite_read_ok(kStatus) >> stream.band) & 1u, "band primed");
  stream.gap_end = uint64_t{h.lite_read_ok(fe_register(stream.band, 0x14))} << 32 |
                   h.lite_read_ok(fe_register(stream.band, 0x10));
  h.expect(stream.gap_end != 0, "GAP_END reports the first stream sample");
  return stream;
}

uint64_t time_of_phase(const Stream& stream, uint64_t from, double phase) {
  const double rate = stream.scenario.value("code_rate");
  const double ahead = std::fmod(phase - stream.phase_at(from) + 2 * stream.period(), stream.period());
  return from + static_cast<uint64_t>(std::llround(ahead / rate));
}

// The capture starts on the first tick after the engine takes the job, so the push goes out
// one sample ahead.
void push_near(Harness& h, uint64_t start) {
  h.expect(h.read_time() + 2 < start, "push target still ahead");
  while (h.read_time() + 2 < start) h.cycles(start - h.read_time() > 40 ? 22 * 20 : 5);
  h.expect_eq(h.lite_write(kJobPush, 1), 0, "job push");
}

void stage_job(Harness& h, const mls::AcqJob& job) {
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
}

unsigned candidate_point(const std::array<uint64_t, 16>& record, unsigned rank) {
  return static_cast<unsigned>((record.at(4 + rank) >> 32) & 0xFFFFu);
}

int candidate_bin(const std::array<uint64_t, 16>& record, unsigned rank) {
  return static_cast<int8_t>((record.at(4 + rank) >> 24) & 0xFFu);
}

double candidate_power(const std::array<uint64_t, 16>& record, unsigned rank) {
  return std::ldexp(static_cast<double>(record.at(4 + rank) & 0xFFFFu), static_cast<int>((record.at(4 + rank) >> 16) & 0xFFu));
}

// TESTS

// Half-bin pass at the full grid: a 10 ms dwell (one code period of the 10,230-chip code) on
// 65,536 points, so the bins are 100 Hz apart and HALF_BIN_WORD keeps its 50 Hz reset value.
// The signal lies 50 Hz above bin 1 of a three-bin job. The capture starts 20 chips into the
// code, so the secondary code does not flip inside the dwell.
void test_acq_half_bin_10ms(Harness& h) {
  Stream stream = start_stream(h, "acq_half_bin_10ms");
  Ring events;
  program_channel(h, 0, stream.scenario.config);
  ring_program(h, events, 2, kEventRingBase, 6);
  load_code(h, events, 0, stream.scenario.code);
  h.expect_eq(h.lite_read_ok(kHalfBinWord), kHalfBinReset, "HALF_BIN_WORD reset value");

  const unsigned points = h.build.fft_points;
  mls::AcqJob job;
  job.id = 0x35;
  job.channel = 0;
  job.band = stream.band;
  job.signal = 0;
  job.half_bin = true;
  job.cap_shift = 2;
  job.dwell = static_cast<uint32_t>(std::llround(stream.period() / 0.0625));
  job.code_rate = static_cast<uint32_t>(std::llround(stream.period() / job.dwell * kTwo32));
  job.step = mls::grid_step(points, job.dwell);
  const int true_bin = 1;
  const double centre = stream.scenario.value("doppler_cycles_per_sample") - (true_bin + 0.5) / job.dwell;
  job.carr_word = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre * kTwo32)));
  job.bin_first = 0;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = static_cast<unsigned>(2 * points / stream.period()) + 1;
  h.expect_eq(job.dwell, 163680, "dwell of 10 ms");
  h.expect(job.step >> 32 == 0, "accumulate case, more samples than points");
  const double bin_hz = 16.368e6 / job.dwell;
  const double half_hz = kHalfBinReset / kTwo32 * 16.368e6;
  std::printf("bins %.3f Hz apart, HALF_BIN_WORD %.3f Hz, signal %.3f Hz above bin %d\n", bin_hz, half_hz,
              (stream.scenario.value("doppler_cycles_per_sample") * kTwo32 - job.carr_word -
               std::floor(true_bin * job.step / static_cast<double>(points))) /
                  kTwo32 * 16.368e6,
              true_bin);

  stage_job(h, job);
  push_near(h, time_of_phase(stream, h.read_time() + 100, 20.0));
  const uint64_t budget = 22ull * job.dwell + (job.bin_count + 4) * 160'000ull + 200'000;
  const std::vector<uint64_t> seen = ring_wait_event(h, events, kEventAcqResult, h.now() + budget);
  h.expect(seen.size() >= 16, "EV_ACQ_RESULT has 16 beats");
  std::array<uint64_t, 16> record{};
  std::copy(seen.begin(), seen.begin() + 16, record.begin());
  const uint64_t start = record[1];
  const double phase = stream.phase_at(start);
  std::printf("capture start %llu, code phase %.3f chips (%.2f points), result at cycle %llu\n",
              static_cast<unsigned long long>(start), phase, phase * points / stream.period(),
              static_cast<unsigned long long>(h.now()));
  h.expect(phase > 10 && phase < 30, "capture starts 10 to 30 chips into the code");

  // MODEL: THE HALF-BIN PASS, AND A PLAIN PASS ON THE SAME DWELL FOR THE GAIN
  const std::vector<mls::Sample> dwell = stream.dwell(start, job.dwell);
  const mls::AcqRun run =
      mls::run_job(dwell, nullptr, job, stream.scenario.config, stream.scenario.code, kTmbocMask, kHalfBinReset, points, start);
  mls::AcqJob plain = job;
  plain.half_bin = false;
  const mls::AcqRun plain_run =
      mls::run_job(dwell, nullptr, plain, stream.scenario.config, stream.scenario.code, kTmbocMask, kHalfBinReset, points, start);
  const auto expected = run.result.record();
  const auto plain_record = plain_run.result.record();
  if (record != expected) {
    std::printf("seen:\n%sexpected:\n%s", mls::describe_record(record).c_str(), mls::describe_record(expected).c_str());
  }
  h.expect(record == expected, "half-bin pass equals the model's EV_ACQ_RESULT");

  const double truth = phase * points / stream.period();
  const double error = std::fabs(candidate_point(record, 0) - truth);
  const double gain = 10 * std::log10(candidate_power(expected, 0) / candidate_power(plain_record, 0));
  std::printf("half-bin pass: peak at point %u bin %d; model plain pass: peak at bin %d, %.2f dB below\n",
              candidate_point(record, 0), candidate_bin(record, 0), candidate_bin(plain_record, 0), gain);
  h.expect_eq((record[3] >> 8) & 0xFu, 0xC, "capture good, not aborted, both ratio tests passed");
  h.expect(candidate_bin(record, 0) == true_bin, "half-bin pass peaks in the signal's bin");
  h.expect(std::min(error, points - error) <= 1.5, "half-bin pass peaks within a point of the true code phase");
  h.expect(gain > 2.0, "the half-bin pass gains at least 2 dB over a plain pass in the model");
}

// CL jobs with the shipped 20 ms CM dwell on 1,024 points, each lag about ten CL chips. The first
// job captures, and the jobs that reuse its capture put the true CL position at the middle, the
// start and the end of the window of c0 - D/2 to c0, and just past its end.
void test_acq_cl_window_20ms(Harness& h) {
  Stream stream = start_stream(h, "acq_cl_20ms");
  Ring events;
  program_channel(h, 0, stream.scenario.config);
  ring_program(h, events, 2, kEventRingBase, 6);

  const unsigned points = h.build.fft_points;
  const double cl_len = stream.scenario.config.cl_len;
  mls::AcqJob job;
  job.id = 0x38;
  job.channel = 0;
  job.band = stream.band;
  job.signal = 2;
  job.cap_shift = 5;
  job.dwell = static_cast<uint32_t>(std::llround(stream.period() / 0.0625));
  job.code_rate = static_cast<uint32_t>(std::llround(stream.period() / job.dwell * kTwo32));
  job.step = mls::grid_step(points, job.dwell);
  job.carr_word = static_cast<uint32_t>(
      static_cast<int64_t>(std::llround(stream.scenario.value("doppler_cycles_per_sample") * kTwo32)));
  job.bin_first = -1;
  job.bin_count = 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2;
  const double chips = static_cast<double>(job.dwell) * job.code_rate / (2 * kTwo32);
  const double per_lag = chips / points;
  h.expect_eq(job.dwell, 327360, "dwell of one 20 ms CM period");
  auto position = [&](uint64_t time) {
    const double composite = stream.scenario.value("chip_at_sample0") +
                             stream.scenario.value("code_rate") * static_cast<double>(time - stream.gap_end);
    return std::fmod(composite / 2, cl_len);
  };

  struct Placement {
    const char* name;
    double ahead;  // c0 minus the true position, in CL chips
    bool inside;
  };
  const Placement placements[] = {{"middle", chips / 4, true},
                                  {"start", chips / 2 - 1.5 * per_lag, true},
                                  {"end", 1.5 * per_lag, true},
                                  {"outside", -3 * per_lag, false}};
  std::vector<mls::Sample> dwell;
  mls::Buffer capture;
  uint64_t start = 0;
  double truth = 0;
  for (const Placement& placement : placements) {
    const bool first = &placement == &placements[0];
    job.id++;
    job.reuse = !first;
    const double target = first ? position(h.read_time() + 40) : truth;
    job.cl_chip = static_cast<uint32_t>(std::llround(std::fmod(target + placement.ahead + cl_len, cl_len)));
    stage_job(h, job);
    h.lite_write_ok(0x234, job.cl_chip);
    h.expect_eq(h.lite_write(kJobPush, 1), 0, "job push");
    const uint64_t budget = (first ? 22ull * job.dwell : 0) + 22ull * job.dwell / 4 + 400'000;
    const std::vector<uint64_t> seen = ring_wait_event(h, events, kEventAcqResult, h.now() + budget);
    h.expect(seen.size() >= 16, "EV_ACQ_RESULT has 16 beats");
    std::array<uint64_t, 16> record{};
    std::copy(seen.begin(), seen.begin() + 16, record.begin());
    if (first) {
      start = record[1];
      truth = position(start);
      dwell = stream.dwell(start, job.dwell);
    }
    h.expect_eq(record[1], start, "capture start of the reused capture");
    const mls::AcqRun run = mls::run_job(dwell, first ? nullptr : &capture, job, stream.scenario.config,
                                         stream.scenario.code, kTmbocMask, kHalfBinReset, points, start);
    if (first) capture = run.capture;
    const auto expected = run.result.record();
    if (record != expected) {
      std::printf("seen:\n%sexpected:\n%s", mls::describe_record(record).c_str(), mls::describe_record(expected).c_str());
    }

    const unsigned point = candidate_point(record, 0);
    const unsigned lag = (points - point) % points;
    const double found = std::fmod(job.cl_chip - lag * per_lag + cl_len, cl_len);
    const double error = std::fabs(std::remainder(found - truth, cl_len));
    std::printf("%s: c0 %u, true CL position %.2f, peak at point %u bin %d, position %.2f (%.2f chips off), "
                "cycle %llu\n",
                placement.name, job.cl_chip, truth, point, candidate_bin(record, 0), found, error,
                static_cast<unsigned long long>(h.now()));
    h.expect(record == expected, std::string("CL job equals the model's EV_ACQ_RESULT (") + placement.name + ")");
    const double ahead = std::fmod(job.cl_chip - truth + cl_len, cl_len);
    if (placement.inside) {
      h.expect(ahead <= chips / 2, std::string("true position inside the window (") + placement.name + ")");
      h.expect(lag <= points / 2, std::string("peak in the linear lags (") + placement.name + ")");
      h.expect(error <= per_lag, std::string("peak within a lag of the true CL position (") + placement.name + ")");
      h.expect(candidate_bin(record, 0) == 0, std::string("peak at the true bin (") + placement.name + ")");
    } else {
      h.expect(ahead > chips / 2, "true position outside the window");
      h.expect(point >= 1 && point < points / 2, "peak in the lags that the host discards");
    }
  }
}

TestRegistrar half_bin_10ms("acq_half_bin_10ms", test_acq_half_bin_10ms);
TestRegistrar cl_window_20ms("acq_cl_window_20ms", test_acq_cl_window_20ms);

}  // namespace

}  // namespace tb
