#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_search_top.h"
#include "verilated.h"

namespace {

constexpr int kFrameCycles = 22;
constexpr uint64_t kTmbocMask = 0x020000051ULL;
constexpr int kSignalPilot = 0;
constexpr int kSignalE1c = 3;
constexpr int kSecondaryLength = 25;

struct Options {
  int points = 65536;
  int chips = 10230;
  int samples_per_chip = 16;
  int bins = 161;
  int bin_first = -80;
  int cap_shift = 3;
  bool e1c = false;  // E1C job on an E1 signal, dwell of two code periods
  long hold = 0;  // cycles the event ring makes the result wait
  long bin_target = 140000;
  long search_target = 23000000;
  long max_cycles = 60000000L;
  unsigned seed = 1;
};

long arg_value(int& a, int argc, char** argv) {
  if (a + 1 >= argc) {
    std::fprintf(stderr, "missing value for %s\n", argv[a]);
    std::exit(2);
  }
  return std::atol(argv[++a]);
}

// Replica value of sample n of the pilot at code phase `delay` samples, as the Replica rules give it.
int pilot_sign(const std::vector<uint32_t>& words, int chips, uint32_t rate, long n) {
  const uint64_t position = static_cast<uint64_t>(n) * rate;
  const uint64_t chip = (position >> 32) % static_cast<uint64_t>(chips);
  const uint32_t frac = static_cast<uint32_t>(position);
  const int code = (words[chip / 32] >> (chip % 32)) & 1 ? -1 : 1;
  int sub = frac < 0x80000000u ? 1 : -1;
  if ((kTmbocMask >> (chip % 33)) & 1) sub = ((((frac >> 16) * 12) >> 16) % 2 == 0) ? 1 : -1;
  return code * sub;
}

int code_sign(const std::vector<uint32_t>& words, uint64_t chip) {
  return (words[chip / 32] >> (chip % 32)) & 1 ? -1 : 1;
}

// E1 signal at sample n with the CBOC weights and the pilot term subtracted, unit power.
double e1_value(const std::vector<uint32_t>& pilot, const std::vector<uint32_t>& data,
                const std::vector<int>& secondary, const std::vector<int>& symbols, int chips, uint32_t rate,
                long n) {
  const uint64_t position = static_cast<uint64_t>(n) * rate;
  const uint64_t count = position >> 32;
  const uint64_t chip = count % static_cast<uint64_t>(chips);
  const uint64_t epoch = count / static_cast<uint64_t>(chips);
  const uint32_t frac = static_cast<uint32_t>(position);
  const double boc11 = frac < 0x80000000u ? 1.0 : -1.0;
  const double boc61 = ((((frac >> 16) * 12) >> 16) % 2 == 0) ? 1.0 : -1.0;
  const double a = std::sqrt(10.0 / 11.0);
  const double b = std::sqrt(1.0 / 11.0);
  const double e_b = code_sign(data, chip) * symbols[epoch % symbols.size()];
  const double e_c = code_sign(pilot, chip) * secondary[epoch % kSecondaryLength];
  return (e_b * (a * boc11 + b * boc61) - e_c * (a * boc11 - b * boc61)) / std::sqrt(2.0);
}

int odd_level(double value) {
  long level = 2 * static_cast<long>(std::floor(value / 2.0)) + 1;
  if (level > 15) level = 15;
  if (level < -15) level = -15;
  return static_cast<int>(level);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Options opt;
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg == "--points") opt.points = static_cast<int>(arg_value(a, argc, argv));
    else if (arg == "--chips") opt.chips = static_cast<int>(arg_value(a, argc, argv));
    else if (arg == "--samples-per-chip") opt.samples_per_chip = static_cast<int>(arg_value(a, argc, argv));
    else if (arg == "--bins") opt.bins = static_cast<int>(arg_value(a, argc, argv));
    else if (arg == "--bin-first") opt.bin_first = static_cast<int>(arg_value(a, argc, argv));
    else if (arg == "--cap-shift") opt.cap_shift = static_cast<int>(arg_value(a, argc, argv));
    else if (arg == "--hold") opt.hold = arg_value(a, argc, argv);
    else if (arg == "--max-cycles") opt.max_cycles = arg_value(a, argc, argv);
    else if (arg == "--seed") opt.seed = static_cast<unsigned>(arg_value(a, argc, argv));
    else if (arg == "--e1c") opt.e1c = true;
  }

  // JOB
  const int periods = opt.e1c ? 2 : 1;
  const long dwell = static_cast<long>(periods) * opt.chips * opt.samples_per_chip;
  const uint32_t rate = static_cast<uint32_t>((1ULL << 32) / opt.samples_per_chip);
  const unsigned __int128 scaled = static_cast<unsigned __int128>(opt.points) << 32;
  const uint64_t step = static_cast<uint64_t>((scaled + dwell - 1) / dwell);
  const int window = (opt.points + periods * opt.chips - 1) / (periods * opt.chips);

  std::mt19937_64 rng(opt.seed);
  std::normal_distribution<double> noise(0.0, 4.0);
  const int words_used = (opt.chips + 31) / 32;
  std::vector<uint32_t> words(words_used);
  for (auto& w : words) w = static_cast<uint32_t>(rng());
  const long delay = static_cast<long>(rng() % static_cast<uint64_t>(dwell));
  std::vector<uint32_t> data_words(words_used);
  for (auto& w : data_words) w = static_cast<uint32_t>(rng());
  std::vector<int> secondary(kSecondaryLength);
  for (auto& chip : secondary) chip = (rng() & 1) ? -1 : 1;
  std::vector<int> symbols(64);
  for (auto& symbol : symbols) symbol = (rng() & 1) ? -1 : 1;
  const double amplitude = 2.0;

  auto dut = std::make_unique<Vtb_search_top>(context.get());
  long cycle = 0;
  auto tick = [&]() {
    dut->i_clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
    ++cycle;
  };

  // RESET AND CODE LOAD
  dut->i_rst_n = 0;
  dut->i_job_valid = 0;
  dut->i_tick = 0;
  dut->i_result_ready = 0;
  dut->i_code_we = 0;
  for (int c = 0; c < 5; ++c) tick();
  dut->i_rst_n = 1;
  for (int w = 0; w < words_used; ++w) {
    dut->i_code_we = 1;
    dut->i_code_addr = w;
    dut->i_code_data = words[w];
    tick();
  }
  dut->i_code_we = 0;

  dut->i_carr_word = 0;
  dut->i_code_rate = rate;
  dut->i_dwell = static_cast<uint32_t>(dwell);
  dut->i_step = step;
  dut->i_bin_count = opt.bins;
  dut->i_bin_first = static_cast<uint8_t>(opt.bin_first);
  dut->i_cap_shift = opt.cap_shift;
  dut->i_window = window;
  dut->i_code_len = opt.chips;
  dut->i_signal = opt.e1c ? kSignalE1c : kSignalPilot;

  // RUN
  long frame = 0;
  uint64_t time = 0;
  bool offered = true;
  long cap_done_cycle = -1;
  long job_end_cycle = -1;
  long result_cycle = -1;
  long valid_since = -1;
  int bins_seen = 0;
  long worst_bin = 0;
  int failures = 0;
  int assertion = 0;
  uint32_t search_cycles = 0;
  uint64_t peak = 0;
  unsigned count = 0;
  uint32_t saturated = 0;
  uint64_t capture_start = 0;

  while (result_cycle < 0) {
    if (cycle > opt.max_cycles) {
      std::printf("FAIL time-out after %ld cycles\n", cycle);
      return 1;
    }
    dut->i_job_valid = offered ? 1 : 0;
    dut->i_tick = frame == 0 ? 1 : 0;
    dut->i_time = time;
    if (frame == 0) {
      const long n = static_cast<long>(time) + delay;
      const double value = opt.e1c ? e1_value(words, data_words, secondary, symbols, opt.chips, rate, n)
                                   : pilot_sign(words, opt.chips, rate, n);
      dut->i_sample_i = static_cast<uint8_t>(odd_level(amplitude * value + noise(rng)) & 0x1F);
      dut->i_sample_q = static_cast<uint8_t>(odd_level(noise(rng)) & 0x1F);
    }
    dut->i_result_ready = (valid_since >= 0 && cycle - valid_since >= opt.hold) ? 1 : 0;
    const bool taken = dut->o_result_valid && dut->i_result_ready;
    const bool accepted = dut->i_job_valid && dut->o_job_ready;
    tick();
    if (context->gotError()) {
      ++assertion;
      break;
    }
    if (accepted) offered = false;
    if (frame == 0) ++time;
    frame = (frame + 1) % kFrameCycles;

    if (dut->o_cap_done) {
      cap_done_cycle = cycle;
      capture_start = dut->o_cap_start_time;
    }
    if (dut->o_bin_end) {
      const long bin_cycles = dut->o_bin_cycles;
      std::printf("bin %d cycles %ld\n", opt.bin_first + bins_seen, bin_cycles);
      std::fflush(stdout);
      if (bin_cycles > worst_bin) worst_bin = bin_cycles;
      ++bins_seen;
    }
    if (dut->o_job_end) {
      job_end_cycle = cycle;
      search_cycles = dut->o_search_cycles;
    }
    if (dut->o_result_valid && valid_since < 0) valid_since = cycle;
    if (taken) {
      result_cycle = cycle;
      peak = dut->o_result_peak;
      count = dut->o_result_count;
      saturated = dut->o_result_saturated;
    }
  }
  if (assertion) {
    std::printf("FAIL assertion at cycle %ld\n", cycle);
    return 1;
  }

  // REPORT
  const long search = result_cycle - cap_done_cycle;
  const long code_point = static_cast<long>((peak >> 32) & 0xFFFF);
  const int peak_bin = static_cast<int8_t>((peak >> 24) & 0xFF);
  // Sample T carries the code at sample T + delay, so the capture starts at that code phase.
  // An E1C dwell holds two code periods, so a point is 2 CODE_LEN / N chips.
  const double found_chip =
      std::fmod(static_cast<double>(code_point) * periods * opt.chips / opt.points, static_cast<double>(opt.chips));
  const double true_chip =
      std::fmod(static_cast<double>(capture_start + delay) / opt.samples_per_chip, static_cast<double>(opt.chips));
  double chip_error = std::fabs(found_chip - true_chip);
  chip_error = std::fmin(chip_error, opt.chips - chip_error);

  std::printf("%s job: points %d, bins %d, dwell %ld samples, %d samples per chip\n", opt.e1c ? "E1C" : "L1C pilot",
              opt.points, opt.bins, dwell, opt.samples_per_chip);
  std::printf("capture done at cycle %ld, job end at %ld, result record taken at %ld\n", cap_done_cycle,
              job_end_cycle, result_cycle);
  std::printf("bin cycles: worst %ld of %d bins (target %ld)\n", worst_bin, bins_seen, opt.bin_target);
  std::printf("search cycles: %ld from the end of the capture to the result record, %u to the job end "
              "(target %ld)\n", search, search_cycles, opt.search_target);
  std::printf("peak: bin %d, code point %ld (chip %.2f), true chip %.2f, %u candidates, %u saturated\n", peak_bin,
              code_point, found_chip, true_chip, count, saturated);

  auto check = [&](bool ok, const char* what) {
    if (!ok) {
      std::printf("FAIL %s\n", what);
      ++failures;
    }
  };
  check(bins_seen == opt.bins, "every bin streamed once");
  check(worst_bin <= opt.bin_target, "bin cycles within the target");
  check(search <= opt.search_target, "search cycles within the target");
  check(static_cast<long>(search_cycles) == job_end_cycle - cap_done_cycle - 1,
        "search counter equals the edges after the one that samples the capture end");
  check(peak_bin == 0 && chip_error <= 1.0, "peak at the injected bin and code phase");
  check(!opt.e1c || code_point == 0 || code_point > opt.points / 2, "E1C peak at a lag below N/2");
  std::printf("%d passed, %d failed\n", 6 - failures, failures);
  dut->final();
  return failures ? 1 : 0;
}
