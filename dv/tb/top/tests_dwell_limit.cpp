#include <algorithm>
#include <array>
#include <cstdio>
#include <string>

#include "tests_common.h"

namespace tb {

namespace {

constexpr uint64_t kTmbocMask = 0x20000051u;
constexpr uint64_t kStepLimit = uint64_t{21} << 32;  // 21 points per sample

struct Stream {
  mls::Scenario scenario;
  unsigned width = 4;
  unsigned format = 0;
  uint64_t gap_end = 0;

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

mls::AcqJob short_job(unsigned id, unsigned channel, unsigned signal, uint32_t dwell, unsigned points) {
  mls::AcqJob job;
  job.id = id;
  job.channel = channel;
  job.signal = signal;
  job.cap_shift = 0;
  job.carr_word = 0x00A3D70Au;
  job.code_rate = 0x40000000u;
  job.dwell = dwell;
  job.step = mls::grid_step(points, dwell);
  job.bin_first = 0;
  job.bin_count = 2;
  job.thr_floor = 0x0100;
  job.thr_second = 0x0100;
  job.window = 8;
  return job;
}

// Stages a job and pushes it, and checks the answer and the queue against the register model.
void probe_push(Harness& h, const mls::AcqJob& job, bool refused, const std::string& what) {
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
  const unsigned before = h.lite_read_ok(kJobStatus) & 0xFu;
  const mls::RegResult expected = h.regs.write(kJobPush, 1, 0xF);
  h.expect_eq(expected.error, refused, "the register model " + std::string(refused ? "refuses " : "takes ") + what);
  const unsigned resp = h.lite_write(kJobPush, 1);
  char text[64];
  std::snprintf(text, sizeof(text), " (step 0x%010llx, dwell %u)", static_cast<unsigned long long>(job.step), job.dwell);
  std::printf("push of %s%s: %s\n", what.c_str(), text, resp == 2 ? "SLVERR" : "OKAY");
  h.expect_eq(resp, expected.error ? 2 : 0, "push of " + what + text);
  const unsigned after = h.lite_read_ok(kJobStatus) & 0xFu;
  h.expect_eq(after, h.regs.queued(), "jobs queued after the push of " + what);
  h.expect_eq(after, before + (refused ? 0 : 1), "queue after the push of " + what);
}

std::vector<uint64_t> run_and_check(Harness& h, Ring& events, const Stream& stream, const mls::AcqJob& job,
                                    const mls::ChannelConfig& config, const mls::ChannelCode& code, const std::string& what) {
  const std::vector<uint64_t> record = ring_wait_event(h, events, kEventAcqResult, h.now() + 22ull * job.dwell + 800'000);
  const uint64_t start = record.at(1);
  const mls::AcqRun run = mls::run_job(stream.dwell(start, job.dwell), nullptr, job, config, code, kTmbocMask, 0,
                                       h.build.fft_points, start);
  const auto expected = run.result.record();
  bool same = record.size() >= 16;
  for (unsigned beat = 0; same && beat < 16; beat++) same = record[beat] == expected[beat];
  if (!same) {
    std::array<uint64_t, 16> seen{};
    std::copy(record.begin(), record.begin() + std::min<size_t>(16, record.size()), seen.begin());
    std::printf("%s seen:\n%s", what.c_str(), mls::describe_record(seen).c_str());
    std::printf("%s expected:\n%s", what.c_str(), mls::describe_record(expected).c_str());
  }
  h.expect(same, what + ": EV_ACQ_RESULT equals the model's");
  return record;
}

// JOBS AT THE STEP LIMIT
// The shortest dwells that keep S within 21 points a sample run on L1C and E1C and match the
// model. Steps just past the limit are refused with the queue unchanged, on either signal, while
// the first job runs. Two pushes at exactly the limit are taken and flushed.
void test_acq_step_limit(Harness& h) {
  const unsigned points = h.build.fft_points;
  const bool narrow = h.build.sample_width == 2;
  Stream stream;
  const std::string name = narrow ? "track_l1c_2bit" : "track_l1c";
  stream.scenario = mls::load_scenario(case_folder(name));
  stream.width = static_cast<unsigned>(stream.scenario.value("width"));
  stream.format = static_cast<unsigned>(stream.scenario.value("format"));
  h.expect_eq(stream.width, h.build.sample_width, "scenario sample width matches the build");
  h.expect_eq(stream.scenario.config.band, 0u, "the stream is on L1");
  const mls::Scenario galileo = mls::load_scenario(case_folder(narrow ? "e1_acq_2bit" : "e1_acq_1k"));
  h.expect(galileo.config.code_len <= h.build.code_chips, "the build holds the E1 code");

  // FRONT END, RING AND CHANNELS
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[0].load_file(case_folder(name) + "/samples.bin");
  h.fe[0].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, 1u | (stream.format << 2));
  h.cycles(22 * (lead_in + 200));
  stream.gap_end = uint64_t{h.lite_read_ok(fe_register(0, 0x14))} << 32 | h.lite_read_ok(fe_register(0, 0x10));
  h.expect(stream.gap_end != 0, "GAP_END reports the first stream sample");
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  program_channel(h, 0, stream.scenario.config);
  load_code(h, events, 0, stream.scenario.code);
  program_channel(h, 1, galileo.config);
  load_code(h, events, 1, galileo.code);

  // The shortest dwell at the limit, and the one below it
  const uint32_t shortest = (points + 20) / 21;
  h.expect(mls::grid_step(points, shortest) <= kStepLimit && mls::grid_step(points, shortest - 1) > kStepLimit,
           "the shortest dwell sits at the limit");

  // FIRST JOB RUNS WHILE THE PROBES ARE PUSHED
  const mls::AcqJob pilot = short_job(0x31, 0, 0, shortest, points);
  const auto words = pilot.words();
  for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
  h.lite_write_ok(kJobPush, 1);
  uint64_t waited = 0;
  while ((h.lite_read_ok(kJobStatus) & 0x100u) == 0) {
    h.cycles(50);
    waited += 50;
    h.expect(waited < 20000, "the first job starts");
  }
  h.regs.job_taken();

  // PROBES
  for (unsigned signal : {0u, mls::kJobE1c}) {
    const unsigned channel = signal == 0 ? 0 : 1;
    const std::string label = signal == 0 ? "L1C" : "E1C";
    mls::AcqJob probe = short_job(0x40 + signal, channel, signal, shortest - 1, points);
    probe_push(h, probe, true, label + " job one sample below the shortest dwell");
    probe.dwell = points / 24;
    probe.step = mls::grid_step(points, probe.dwell);
    probe_push(h, probe, true, label + " job of N/24 samples");
    probe.dwell = shortest;
    probe.step = kStepLimit + 1;
    probe_push(h, probe, true, label + " job one unit past the limit");
    probe.step = uint64_t{22} << 32;
    probe_push(h, probe, true, label + " job of 22 points a sample");
    probe.step = uint64_t{1} << 39 | kStepLimit;
    probe_push(h, probe, true, label + " job with step bit 39");
  }
  for (unsigned signal : {0u, mls::kJobE1c}) {
    mls::AcqJob probe = short_job(0x50 + signal, signal == 0 ? 0 : 1, signal, shortest, points);
    probe.step = kStepLimit;
    probe_push(h, probe, false, std::string(signal == 0 ? "L1C" : "E1C") + " job at exactly the limit");
  }
  h.lite_write_ok(kJobCtrl, 1);
  h.expect_eq(h.lite_read_ok(kJobStatus) & 0xFu, 0, "flush empties the queue");

  // RESULTS AT THE LIMIT
  const std::vector<uint64_t> first = run_and_check(h, events, stream, pilot, stream.scenario.config,
                                                    stream.scenario.code, "L1C job at the limit");
  h.expect_eq((first[0] >> 24) & 0xFFu, pilot.id, "the first result is the L1C job's");
  const mls::AcqJob e1c = short_job(0x32, 1, mls::kJobE1c, shortest, points);
  const auto e1c_words = e1c.words();
  for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), e1c_words[k]);
  h.lite_write_ok(kJobPush, 1);
  const std::vector<uint64_t> second =
      run_and_check(h, events, stream, e1c, galileo.config, galileo.code, "E1C job at the limit");
  h.expect_eq((second[0] >> 24) & 0xFFu, e1c.id, "the second result is the E1C job's");
}


// CM JOBS AT THE STEP LIMIT
// A CM job on the L2 band at the shortest dwell that keeps S within 21 points a sample, with
// one bin, runs and matches the model. CM and CL jobs with S of exactly 21 x 2^32 are taken
// and those one unit above are refused, while the CM job runs.
void test_acq_step_limit_l2(Harness& h) {
  const unsigned points = h.build.fft_points;
  Stream stream;
  const std::string name = "acq_l2c_cm_2bit";
  stream.scenario = mls::load_scenario(case_folder(name));
  stream.width = static_cast<unsigned>(stream.scenario.value("width"));
  stream.format = static_cast<unsigned>(stream.scenario.value("format"));
  h.expect_eq(stream.width, h.build.sample_width, "scenario sample width matches the build");
  h.expect_eq(stream.scenario.config.band, 1u, "the stream is on L2");

  // FRONT END, RING AND CHANNEL
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[1].load_file(case_folder(name) + "/samples.bin");
  h.fe[1].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, 2u | (stream.format << 3));
  h.cycles(22 * (lead_in + 200));
  stream.gap_end = uint64_t{h.lite_read_ok(fe_register(1, 0x14))} << 32 | h.lite_read_ok(fe_register(1, 0x10));
  h.expect(stream.gap_end != 0, "GAP_END reports the first stream sample");
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);
  program_channel(h, 0, stream.scenario.config);

  const uint32_t shortest = (points + 20) / 21;
  mls::AcqJob cm = short_job(0x61, 0, 1, shortest, points);
  cm.band = 1;
  cm.code_rate = 0x80000000u;
  cm.bin_first = -1;
  cm.bin_count = 1;
  h.expect(cm.step <= kStepLimit && mls::grid_step(points, shortest - 1) > kStepLimit, "the shortest dwell sits at the limit");

  // CM JOB RUNS WHILE THE PROBES ARE PUSHED
  const auto words = cm.words();
  for (unsigned k = 0; k < 8; k++) h.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
  h.lite_write_ok(kJobPush, 1);
  uint64_t waited = 0;
  while ((h.lite_read_ok(kJobStatus) & 0x100u) == 0) {
    h.cycles(50);
    waited += 50;
    h.expect(waited < 20000, "the CM job starts");
  }
  h.regs.job_taken();
  for (unsigned signal : {1u, 2u}) {
    const std::string label = signal == 1 ? "CM" : "CL";
    mls::AcqJob probe = short_job(0x70 + signal, 0, signal, shortest, points);
    probe.band = 1;
    probe.code_rate = 0x80000000u;
    probe.step = kStepLimit + 1;
    probe_push(h, probe, true, label + " job one unit past the limit");
    probe.dwell = shortest - 1;
    probe.step = mls::grid_step(points, probe.dwell);
    probe_push(h, probe, true, label + " job one sample below the shortest dwell");
    probe.dwell = shortest;
    probe.step = kStepLimit;
    probe_push(h, probe, false, label + " job at exactly the limit");
  }
  h.lite_write_ok(kJobCtrl, 1);
  h.expect_eq(h.lite_read_ok(kJobStatus) & 0xFu, 0, "flush empties the queue");

  // RESULT AT THE LIMIT
  const std::vector<uint64_t> result = run_and_check(h, events, stream, cm, stream.scenario.config, stream.scenario.code,
                                                     "CM job at the limit");
  h.expect_eq((result[0] >> 24) & 0xFFu, cm.id, "the result is the CM job's");
}

}  // namespace

const TestRegistrar kAcqStepLimit("acq_step_limit", test_acq_step_limit);
const TestRegistrar kAcqStepLimitL2("acq_step_limit_l2", test_acq_step_limit_l2);

}  // namespace tb
