// CL job detections on 1,024 points against window placement, capture start phase and dwell.
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "mls_model.h"
#include "scenario_io.h"

namespace {

constexpr unsigned kPoints = 1024;
constexpr uint64_t kFirstStart = 1000;
constexpr uint64_t kStartSpacing = 2900;  // whole composite chips, so one phase per row
constexpr uint32_t kTmbocMask = 0x20000051u;
constexpr uint32_t kHalfBinWord = 13120;
const double kAhead[] = {3, 128, 253, 378, 503};  // c0 minus the true position, CL chips

struct Count {
  unsigned found = 0;
  unsigned passed = 0;
  unsigned jobs = 0;
};

Count run_row(const mls::Scenario& scenario, uint32_t dwell, unsigned phase, double ahead) {
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const double cl_len = scenario.config.cl_len;
  const double rate = scenario.value("code_rate");

  mls::AcqJob job;
  job.signal = 2;
  job.band = scenario.config.band;
  job.cap_shift = 2;
  job.dwell = dwell;
  job.code_rate = 1u << 31;
  job.step = mls::grid_step(kPoints, dwell);
  job.carr_word = static_cast<uint32_t>(
      static_cast<int64_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0)));
  job.bin_first = -2;
  job.bin_count = 5;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2;
  const double chips = dwell * 0.5 / 2.0;

  Count count;
  for (uint64_t start = kFirstStart + phase; start + dwell < scenario.samples.size(); start += kStartSpacing) {
    std::vector<mls::Sample> samples;
    for (uint32_t n = 0; n < dwell; n++) samples.push_back(mls::to_level(scenario.samples[start + n], width, format));
    const double truth = std::fmod((scenario.value("chip_at_sample0") + rate * start) / 2, cl_len);
    job.cl_chip = static_cast<uint32_t>(std::llround(std::fmod(truth + ahead, cl_len)));

    const mls::AcqRun run = mls::run_job(samples, nullptr, job, scenario.config, scenario.code, kTmbocMask,
                                         kHalfBinWord, kPoints, start);
    const mls::Entry& peak = run.result.candidates.at(0);
    const double found = std::fmod(job.cl_chip - peak.lag * chips / kPoints + cl_len, cl_len);
    const bool hit = std::fabs(found - truth) < 1.0 && peak.bin == 0;
    count.jobs++;
    count.found += hit;
    count.passed += hit && run.result.pass_floor && run.result.pass_second;
  }
  return count;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: cl_grid SCENARIO_FOLDER\n");
    return 2;
  }
  const mls::Scenario scenario = mls::load_scenario(argv[1]);
  std::printf("dwell  phase  found (passed) of each row's jobs, c0 - truth =");
  for (double ahead : kAhead) std::printf(" %5.0f", ahead);
  std::printf("\n");
  for (uint32_t dwell : {4092u, 4096u}) {
    for (unsigned phase = 0; phase < 4; phase++) {
      std::printf("%5u  %5u ", dwell, phase);
      unsigned jobs = 0;
      for (double ahead : kAhead) {
        const Count count = run_row(scenario, dwell, phase, ahead);
        std::printf("  %2u (%2u)", count.found, count.passed);
        jobs = count.jobs;
      }
      std::printf("  of %u\n", jobs);
    }
  }
  return 0;
}
