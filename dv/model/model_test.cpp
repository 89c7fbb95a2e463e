#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "mls_model.h"
#include "model_frontend.h"
#include "scenario_io.h"

using namespace mls;

namespace {

int failures = 0;

void check(bool condition, const char* what) {
  if (!condition) {
    std::printf("FAIL %s\n", what);
    failures++;
  }
}

// FIFO AND TIME BASE
// A band written every 22 cycles, or every change_period cycles over change samples before a stop
// of stop samples at stream sample 1,000. The first write is offset cycles into its frame.
FifoRun fifo_case(unsigned change, unsigned change_period, unsigned stop, bool drops_active = true,
                  unsigned offset = 0) {
  std::vector<FifoWrite> writes;
  uint64_t half = 2 * (1200 + offset) + 1;
  for (int64_t index = -50; index < 2950; index++) {
    const unsigned period = index >= 500 && index < 500 + static_cast<int64_t>(change) ? change_period : 22;
    if (index < 1000 || index >= 1000 + static_cast<int64_t>(stop)) writes.push_back(FifoWrite{half, index});
    half += 2 * period;
  }
  return fifo_run(writes, 1000, 2800, drops_active);
}

// Every T from 50 before the stop to 100 after it delivers stream sample T - shift, or T - shift
// - late after the stop, and a bad sample from the stop's first T for missing samples.
bool delivers(const FifoRun& run, int64_t shift, uint64_t first, unsigned missing, unsigned late) {
  bool same = true;
  for (uint64_t time = first - 50; time < first + 100; time++) {
    const bool bad = time >= first && time < first + missing;
    const int64_t expected = bad ? -1 : static_cast<int64_t>(time) - shift - (time >= first ? late : 0);
    same = same && run.delivered[time] == expected;
  }
  return same;
}

void test_fifo() {
  const FifoRun steady = fifo_case(0, 22, 0);
  check(steady.slips.empty() && steady.fill[1200] == 8, "steady band: no slip, fill 8");
  const int64_t shift = static_cast<int64_t>(steady.first_pop) - steady.delivered[steady.first_pop];
  const uint64_t first = static_cast<uint64_t>(1000 + shift);

  // A stop of any length, even one that empties a FIFO of 12, leaves every later sample at its T.
  for (unsigned fast : {0u, 44u}) {
    for (unsigned stop : {1u, 8u, 11u, 12u, 13u, 20u, 40u}) {
      const FifoRun run = fifo_case(fast, 20, stop);
      check(run.slips.size() == 1 && run.slips[0].time == first && run.slips[0].kind == 0, "one slip per stop");
      check(delivers(run, shift, first, stop, 0), "a bad sample at every missing T, later samples at their T");
      check(run.fill[first + stop + 20] == run.fill[first - 20], "the fill comes back to its value before the stop");
      check(run.most_missing <= 17, "the watch holds at most 17 missing samples");
      if (fast != 0) check(run.fill[first - 20] == 12, "fast stretch fills the FIFO to 12");
    }
  }

  // A stop that begins with 14 entries, the most that a clock of 20 cycles gives without a drop.
  const FifoRun deep = fifo_case(66, 20, 40);
  check(deep.fill[first - 20] == 14 && deep.dropped == 0, "fast stretch fills the FIFO to 14");
  check(deep.slips.size() == 1 && delivers(deep, shift, first, 40, 0), "a stop after a fill of 14 keeps later samples at their T");
  check(deep.most_missing <= 17, "the watch holds at most 17 missing samples");

  // A slow stretch of 77 samples at 24 cycles leaves one or two entries after each move. The
  // entries that were in the FIFO are popped from the first tick after the last move on, and the
  // empty tick after them is an underflow when it comes at or before the 34th cycle after that
  // move, before the watch counts. The band then primes 8 deep, one more when its ticks fall on
  // its moves.
  unsigned underflows = 0;
  for (unsigned offset = 0; offset < 22; offset++) {
    const FifoRun run = fifo_case(77, 24, 20, true, offset);
    const int64_t aligned = static_cast<int64_t>(run.first_pop) - run.delivered[run.first_pop];
    const uint64_t stopped = static_cast<uint64_t>(1000 + aligned);
    const unsigned entries = run.fill[stopped - 20];
    const uint64_t last_move = 1200 + offset + 22 * 1049 + 2 * 77 + 2;
    const uint64_t tick = last_move + (21 - (last_move - 1000) % 22);
    const bool underflow = tick + 22 * entries <= last_move + 34;
    underflows += underflow;
    const unsigned late = underflow ? 8 - entries + (tick == last_move ? 1 : 0) : 0;
    check(entries >= 1 && entries <= 2, "slow stretch leaves one or two entries");
    check(run.slips.size() == 1 && run.slips[0].time == stopped && run.slips[0].kind == 0, "one slip per slow stop");
    check(delivers(run, aligned, stopped, 20 + late, late),
          underflow ? "an early empty tick is an underflow and the band primes 8 deep"
                    : "a counted stop after a slow stretch leaves later samples at their T");
  }
  check(underflows != 0 && underflows != 22, "some phases of a fill of one underflow and some do not");

  // Six stops of 40, each followed by 13 samples at 12 cycles. The sixth count would pass 31, so
  // that stop is lost: one underflow slip at its first missing sample and a band primed afresh.
  // A sixth stop of 60 is still going at that tick, and one of 32 often ends before it.
  unsigned ended_first = 0;
  for (unsigned last : {32u, 60u}) {
    for (unsigned offset = 0; offset < 22; offset++) {
      std::vector<FifoWrite> writes;
      uint64_t half = 2 * (1200 + offset) + 1;
      int64_t index = -50;
      for (; index < 1000; index++) writes.push_back(FifoWrite{half += 44, index});
      for (unsigned k = 0; k < 6; k++) {
        const unsigned length = k == 5 ? last : 40;
        half += 44 * length;
        index += length;
        for (unsigned n = 0; k < 5 && n < 13; n++, index++) writes.push_back(FifoWrite{half += 24, index});
      }
      for (; index < 2950; index++) writes.push_back(FifoWrite{half += 44, index});
      const FifoRun run = fifo_run(writes, 1000, 2800);
      check(run.lost_stops == 1 && run.most_missing == 31 && run.dropped == 0, "the sixth count passes 31 and is lost");
      bool stalls = run.slips.size() == 6;
      for (const SlipRecord& slip : run.slips) stalls = stalls && slip.kind == 0;
      check(stalls, "one stall slip per stop, the lost one included");
      bool contiguous = true;
      for (uint64_t time = 2001; time < 2800; time++) contiguous = contiguous && run.delivered[time] == run.delivered[time - 1] + 1;
      check(contiguous && run.fill[2700] >= 8 && run.fill[2700] <= 9, "the band primes afresh after the lost stop");
      if (last == 60) check(run.lost_entries == 0, "a lost stop still going at its tick is an empty tick");
      ended_first += run.lost_entries;
    }
  }
  check(ended_first != 0, "some phases of a lost stop of 32 end before its tick");

  for (unsigned period : {20u, 21u}) {
    const FifoRun counted = fifo_case(2000, period, 0);
    const FifoRun blind = fifo_case(2000, period, 0, false);
    bool overflows = !counted.slips.empty();
    for (const SlipRecord& slip : counted.slips) overflows = overflows && slip.kind == 1;
    unsigned stalls = 0;
    for (const SlipRecord& slip : blind.slips) stalls += slip.kind == 0;
    check(overflows && counted.dropped != 0, "a fast clock gives overflow slips only");
    check(stalls != 0, "a watch blind to drops gives stall slips");
  }
}

// SAMPLE LEVELS
void test_levels() {
  check(code_to_level(0, 4, 0) == -15, "offset binary 0");
  check(code_to_level(15, 4, 0) == 15, "offset binary 15");
  check(code_to_level(8, 4, 0) == 1, "offset binary 8");
  check(code_to_level(0, 2, 0) == -3, "offset binary 2-bit 0");
  check(code_to_level(0x0, 4, 1) == 1, "sign-magnitude +0");
  check(code_to_level(0x7, 4, 1) == 15, "sign-magnitude +7");
  check(code_to_level(0xF, 4, 1) == -15, "sign-magnitude -7");
  check(code_to_level(0x2, 2, 1) == -1, "sign-magnitude 2-bit -0");
  check(is_saturated(Sample{-15, 3, false}, 4), "saturated I");
  check(!is_saturated(Sample{13, 3, false}, 4), "not saturated");
}

// CARRIER TABLE AND TWIDDLES
void test_tables() {
  check(carrier_entry(0).c == 15 && carrier_entry(0).s == 1, "carrier k=0");
  check(carrier_entry(8u << 27).c == -1 && carrier_entry(8u << 27).s == 15, "carrier k=8");
  check(twiddle(0).re == 16384 && twiddle(0).im == 0, "twiddle 0");
  check(twiddle(16384).re == 0 && twiddle(16384).im == -16384, "twiddle quarter");
  check(twiddle(32768).re == -16384 && twiddle(32768).im == 0, "twiddle half");
}

// LFSR
void test_lfsr() {
  // Taps 0b1100 on a 4-bit state from 0b0001: 1 -> 0 ^ 1100 = 1100 -> 0110 -> 0011 -> 1 ^ 1100 = 1101.
  std::vector<uint8_t> bits = lfsr_sequence(0xCu, 0x1u, 0, 6);
  const uint8_t expected[] = {1, 0, 0, 1, 1, 0};
  bool same = true;
  for (int k = 0; k < 6; k++) same = same && bits[k] == expected[k];
  check(same, "lfsr sequence");
  std::vector<uint8_t> short_cycle = lfsr_sequence(0xCu, 0x1u, 3, 6);
  check(short_cycle[3] == 1 && short_cycle[4] == 0 && short_cycle[5] == 0, "lfsr short cycle reload");
}

// L2C POSITIONS AND STEPS
void test_l2c() {
  const uint32_t taps = 0x0494B5Bu;
  const uint32_t init = 0x2A3C1D7u;
  const uint32_t length = 93;
  std::vector<uint8_t> bits = lfsr_sequence(taps, init, length, 3 * length);
  bool same = true;
  for (uint32_t p = 0; p < 3 * length; p++) same = same && (lfsr_state_at(taps, init, length, p) & 1u) == bits[p];
  check(same, "state at a position matches the stepped sequence across reloads");
  check(lfsr_state_at(taps, init, length, length) == init, "state at K is the initial state");

  ChannelConfig config;
  config.signal = 1;
  config.code_len = 31;
  config.cm_taps = taps;
  config.cm_init = init;
  config.cl_taps = taps ^ 0x15u;
  config.cl_init = init ^ 0x3u;
  config.cl_len = 5 * config.code_len;
  ChannelState start;
  start.chip = 61;
  start.code_frac = 0x9000'0000u;
  start.epoch = 0xFFFF;
  start.cl_count = config.cl_len - 1;
  start.cl_history = true;
  bool undone = true;
  for (int d : {8, -8, 24, -24, 31, -31, 1, -1}) {
    ChannelState moved = start;
    apply_l2c_step(moved, config, d);
    apply_l2c_step(moved, config, -d);
    undone = undone && moved.chip == start.chip && moved.code_frac == start.code_frac && moved.epoch == start.epoch &&
             moved.cl_count == start.cl_count;
  }
  check(undone, "a code step and its opposite leave chip, epoch and CL position unchanged");

  ChannelState forward = start;
  apply_l2c_step(forward, config, 8);
  check(forward.chip == 0 && forward.epoch == 0 && forward.code_frac == 0x1000'0000u && forward.cl_count == 0,
        "a step across the period and the CL reload");

  // Stepping the NCO one composite chip at a time keeps the CL position with the CM chip.
  ChannelState walk;
  walk.code_rate = 0x8000'0000u;
  walk.cl_count = 7;
  bool follows = true;
  for (unsigned n = 0; n < 4 * 2 * config.code_len; n++) {
    bool carried = false;
    advance_code(walk, config, carried);
    const uint64_t chips = uint64_t{walk.epoch} * 2 * config.code_len + walk.chip;
    follows = follows && walk.cl_count == (7 + chips / 2) % config.cl_len;
  }
  check(follows, "CL position advances on every even composite chip across periods");

  ChannelState filled = start;
  fill_generator_states(filled, config);
  const std::vector<uint8_t> cm = lfsr_sequence(config.cm_taps, config.cm_init, config.code_len, config.code_len);
  check((filled.cm_state & 1u) == cm[start.chip / 2], "CM state of the loaded chip");
  check(filled.cl_state == lfsr_state_at(config.cl_taps, config.cl_init, config.cl_len, start.cl_count),
        "CL state of the loaded position");
}

// GRID AND CAPTURE
void test_capture() {
  AcqJob job;
  job.dwell = 4092;
  job.step = grid_step(1024, job.dwell);
  std::vector<Sample> samples(job.dwell, Sample{1, 0, false});
  bool bad = true;
  Buffer accumulate = capture(samples, job, 0, 1024, bad);
  check(!bad, "capture good");
  bool every = true;
  for (const Word& w : accumulate.words) every = every && w.i >= 3 * 15 && w.i <= 5 * 15;
  check(every, "accumulate grid: 3..5 samples a point");

  job.dwell = 1000;
  job.step = grid_step(1024, job.dwell);
  samples.assign(job.dwell, Sample{0, 0, false});
  samples[999] = Sample{1, 0, false};
  samples[500] = Sample{0, 0, true};
  Buffer fill = capture(samples, job, 0, 1024, bad);
  check(bad, "capture bad on a bad sample");
  check(fill.words[1023].i == 15 && fill.words[1022].i == 0, "fill grid: last sample owns the last point");
  check(fill.words[0].i == 0, "fill grid: first point");

  job.cap_shift = 2;
  job.dwell = 1024;
  samples.assign(1024, Sample{15, 15, false});
  Buffer scaled = capture(samples, job, 0, 1024, bad);
  check(scaled.words[0].i == sat8(round_shift(15 * 15 + 15 * 1, 2)), "cap_shift rounding");
}

// PEAK SEARCH
void test_peak() {
  PeakSearch search(1024, 4);
  search.bin_start(0, 0);
  search.point(0, 100, Word{10, 0});  // 100
  search.point(0, 102, Word{5, 0});   // within, smaller: dropped
  search.point(0, 500, Word{8, 0});   // 64
  search.point(0, 101, Word{11, 0});  // within 100, larger: replaces it
  search.point(1, 1022, Word{9, 0});  // 81, wraps near 1
  search.point(2, 1, Word{9, 0});     // 81, tie with list 1 in merge
  search.bin_end();
  const auto& list = search.lists()[0];
  check(list.size() == 2 && list[0].lag == 101 && list[1].lag == 500, "list window replace");
  std::vector<Entry> merged = search.merge();
  check(merged.size() == 3, "merge count");
  check(merged[0].lag == 101 && merged[1].lag == 1022 && merged[2].lag == 500, "merge order and circular window");
  check(search.floor_sum() == 121 + 100 + 64 + 25 + 81 + 81, "floor sum of one bin");

  PeakSearch full(1024, 0);
  full.bin_start(-3, 1);
  for (unsigned k = 0; k < 10; k++) full.point(0, k * 10, Word{static_cast<int>(k), 0});
  full.bin_end();
  full.bin_start(-2, 0);
  full.point(0, 5, Word{1, 0});  // 1 at exponent 0 is below 81 * 4 and above nothing
  full.bin_end();
  check(full.lists()[0].size() == 8 && full.lists()[0][0].power == 81 && full.lists()[0][7].power == 4,
        "full list keeps the eight largest");
  check(full.floor_exponent() == 2, "floor exponent of first bin");
  check(full.floor_sum() == 285 + 0, "later bin at lower exponent shifted out");

  PeakSearch ties(1024, 0);
  ties.bin_start(0, 0);
  ties.point(3, 7, Word{3, 0});
  ties.point(0, 9, Word{3, 0});
  ties.point(0, 8, Word{0, 3});
  ties.bin_end();
  std::vector<Entry> order = ties.merge();
  check(order[0].lag == 9 && order[1].lag == 8 && order[2].lag == 7, "ties: lower list, then list order");

  // E1C: lags from N/2 are dropped, and the window wraps modulo N/2
  PeakSearch half(1024, 4, true);
  half.bin_start(0, 0);
  half.point(0, 0, Word{10, 0});
  half.point(1, 511, Word{11, 0});  // neighbour of lag 0
  half.point(2, 512, Word{20, 0});  // dropped
  half.point(3, 1023, Word{20, 0});
  half.point(0, 300, Word{7, 0});
  half.bin_end();
  std::vector<Entry> kept = half.merge();
  check(kept.size() == 2 && kept[0].lag == 511 && kept[1].lag == 300, "E1C lags below N/2, window modulo N/2");
  check(half.floor_sum() == 100 + 121 + 49, "E1C floor over the lags below N/2");

  // Code point 65,000 of an E1C job on 65,536 points with 4,092-chip codes is 4,025.07 chips
  const double chips = std::ldexp(static_cast<double>(code_point_phase(kJobE1c, 65000, 4092, 65536)), -32);
  check(chips == 4025.0 + 4288.0 / 65536.0, "E1C code point conversion");
  check(code_point_phase(0, 100, 1023, 4096) == (static_cast<unsigned __int128>(100) * 1023 << 32) / 4096,
        "pilot code point conversion");
}

// DIGIT REVERSAL AGAINST AN IMPULSE
void test_order(unsigned points) {
  unsigned log2_points = 0;
  while ((1u << log2_points) < points) log2_points++;
  bool ok = true;
  for (unsigned f : {1u, 3u, points / 2 + 5}) {
    Buffer tone;
    tone.words.resize(points);
    // A complex exponential at frequency -f lands in bin f of the forward kernel exp(-j...).
    for (unsigned n = 0; n < points; n++) {
      const double angle = 2.0 * 3.14159265358979323846 * f * n / points;
      tone.words[n] = Word{static_cast<int>(100 * std::cos(angle)), static_cast<int>(100 * std::sin(angle))};
    }
    fft_forward(tone);
    unsigned best = 0;
    int best_power = -1;
    for (unsigned p = 0; p < points; p++) {
      const int power = tone.words[p].i * tone.words[p].i + tone.words[p].q * tone.words[p].q;
      if (power > best_power) {
        best_power = power;
        best = p;
      }
    }
    ok = ok && digit_reverse(best, log2_points) == f;
  }
  check(ok, points == 1024 ? "digit reversal 1024" : "digit reversal other size");
}

// FFT DUMP FOR THE NUMPY CHECK
int dump_fft(unsigned points, unsigned seed, const char* path) {
  std::mt19937 random(seed);
  std::uniform_int_distribution<int> level(-128, 127);
  Buffer buffer;
  buffer.words.resize(points);
  for (Word& w : buffer.words) w = Word{level(random) / 2, level(random) / 2};
  const Buffer input = buffer;
  fft_forward(buffer);
  unsigned log2_points = 0;
  while ((1u << log2_points) < points) log2_points++;
  FILE* file = std::fopen(path, "w");
  if (file == nullptr) return 1;
  std::fprintf(file, "%u %d\n", points, buffer.exponent);
  for (unsigned p = 0; p < points; p++) {
    std::fprintf(file, "%d %d %u %d %d\n", input.words[p].i, input.words[p].q, digit_reverse(p, log2_points),
                 buffer.words[p].i, buffer.words[p].q);
  }
  std::fclose(file);
  return 0;
}

// MODEL ACQUISITION AGAINST SCENARIO TRUTH
int acquire(const std::string& folder, unsigned points) {
  const Scenario scenario = load_scenario(folder);
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const bool composite = scenario.config.signal == 1;
  const bool e1 = scenario.config.signal == kSignalE1;

  // An E1C dwell is two periods at the same code rate as the pilot.
  AcqJob job;
  job.signal = composite ? 1 : (e1 ? kJobE1c : 0);
  job.dwell = (e1 ? 8 : 4) * scenario.config.code_len;
  job.step = grid_step(points, job.dwell);
  job.code_rate = composite ? 0x80000000u : 0x40000000u;
  job.bin_first = -3;
  job.bin_count = 7;
  job.window = (e1 ? 4 : 2) * points / (e1 ? 2 * scenario.config.code_len : scenario.config.code_len) + 1;
  job.cap_shift = points * 2 > job.dwell ? 2 : 3;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;

  std::vector<Sample> samples;
  for (uint32_t n = 0; n < job.dwell; n++) samples.push_back(to_level(scenario.samples.at(n), width, format));
  AcqRun run = run_job(samples, nullptr, job, scenario.config, scenario.code, 0x20000051u, 13120, points, 0);

  const double chips = scenario.value("chip_at_sample0") / (composite ? 2.0 : 1.0);
  const double expected_point = chips * points / scenario.config.code_len;
  const double expected_bin = scenario.value("doppler_cycles_per_sample") * job.dwell;
  const Entry& peak = run.result.candidates.at(0);
  const double point = run.result.code_points.at(0);
  double miss = std::fabs(point - expected_point);
  miss = std::min(miss, points - miss);
  if (e1) {
    const double phase = std::ldexp(static_cast<double>(code_point_phase(kJobE1c, run.result.code_points.at(0),
                                                                         scenario.config.code_len, points)), -32);
    miss = std::fabs(phase - chips);
    miss = std::min(miss, scenario.config.code_len - miss) * points / (2.0 * scenario.config.code_len);
    for (const Entry& entry : run.result.candidates) {
      if (entry.lag >= points / 2) miss = points;
    }
  }
  std::printf("%s N=%u: peak at point %.0f bin %d (truth %.2f, %.2f), floor %s, second %s\n%s", folder.c_str(), points,
              point, peak.bin, expected_point, expected_bin, run.result.pass_floor ? "pass" : "fail",
              run.result.pass_second ? "pass" : "fail", describe_record(run.result.record()).c_str());
  const bool found = miss <= 2.0 * points / scenario.config.code_len + 1 && std::fabs(peak.bin - expected_bin) <= 1.0 &&
                     run.result.pass_floor;
  std::printf("model acquisition: %s\n", found ? "PASS" : "FAIL");
  return found ? 0 : 1;
}

// LANE MODEL ON A SCENARIO STARTED AT ITS TRUE STATE
int track(const std::string& folder) {
  const Scenario scenario = load_scenario(folder);
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  LaneChannel channel(scenario.config, scenario.code, 0x20000051u, 28);
  ChannelState start;
  const double chip = scenario.value("chip_at_sample0");
  start.chip = static_cast<uint32_t>(chip);
  start.code_frac = static_cast<uint32_t>((chip - start.chip) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
  start.carr_rate = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  if (scenario.config.signal == 1) {
    const uint64_t epoch = static_cast<uint64_t>(scenario.value("epoch_at_sample0"));
    start.cl_count = static_cast<uint32_t>((epoch * scenario.config.code_len + start.chip / 2) % scenario.config.cl_len);
    start.cl_history = true;
  }
  channel.load(start);

  const uint32_t period = scenario.config.signal == 1 ? 2 * scenario.config.code_len : scenario.config.code_len;
  unsigned dumps = 0;
  bool ok = true;
  for (size_t n = 0; n < scenario.samples.size(); n++) {
    auto dump = channel.process(to_level(scenario.samples[n], width, format), n);
    if (!dump) continue;
    dumps++;
    auto power = [&](unsigned arm) {
      return static_cast<double>(dump->acc[arm]) * dump->acc[arm] + static_cast<double>(dump->acc[arm + 6]) * dump->acc[arm + 6];
    };
    // BOC side lobes make VE and VL larger than E and L, so only the prompt is ranked.
    const bool peaked = power(2) >= power(1) && power(2) >= power(3) && power(2) > power(0) && power(2) > power(4);
    const bool on_boundary = dump->chip % scenario.config.dump_chips == 0;
    std::printf("dump at %llu chip %u: VE %.3g E %.3g P %.3g L %.3g VL %.3g D %.3g\n",
                static_cast<unsigned long long>(dump->sample), dump->chip, power(0), power(1), power(2), power(3),
                power(4), power(5));
    ok = ok && on_boundary && (dumps == 1 || peaked);
  }
  const double expected = (chip + scenario.samples.size() * scenario.value("code_rate")) / period;
  ok = ok && dumps == static_cast<unsigned>(expected);
  std::printf("lane model: %s (%u dumps)\n", ok ? "PASS" : "FAIL", dumps);
  return ok ? 0 : 1;
}

// LOOP ARITHMETIC AGAINST FLOATING POINT
void test_loop_arithmetic() {
  const double gain = 1.6467602581;
  const double pi = 3.14159265358979323846;
  std::mt19937 random(5);
  std::uniform_int_distribution<int32_t> value(-(1 << 27), (1 << 27) - 1);
  bool vector_ok = true;
  bool costas_ok = true;
  bool divide_ok = true;
  for (int k = 0; k < 2000; k++) {
    const int32_t x = value(random);
    const int32_t y = value(random);
    const Vectoring full = cordic_vector(x, y, true);
    const double angle = std::atan2(y, x) / (2 * pi) * 4294967296.0;
    const double error = std::remainder(full.angle - angle, 4294967296.0);
    vector_ok = vector_ok && std::fabs(error) < 8192 && std::fabs(full.magnitude - gain * std::hypot(x, y)) < 4;
    const Vectoring costas = cordic_vector(x, y, false);
    const double half = std::atan(static_cast<double>(y) / x) / (2 * pi) * 4294967296.0;
    costas_ok = costas_ok && std::fabs(costas.angle - half) < 8192;
    const int64_t divisor = std::abs(int64_t{x}) + std::abs(int64_t{y}) + 1;
    const double quotient = static_cast<double>(y) / divisor * 1073741824.0;
    divide_ok = divide_ok && std::fabs(cordic_divide(y, divisor) - quotient) < 4096;
  }
  check(vector_ok, "CORDIC vectoring against atan2 and hypot");
  check(costas_ok, "CORDIC Costas mode against atan");
  check(divide_ok, "CORDIC division against the quotient");
  check(std::abs(cordic_vector(1 << 24, 0, true).angle) < 4096, "angle of +x");
  check(std::abs(wrap32(int64_t{cordic_vector(-(1 << 24), 0, true).angle} - (int64_t{1} << 31))) < 4096, "angle of -x");
  check(std::abs(cordic_vector(-(1 << 24), 0, false).angle) < 4096, "Costas angle of -x");
  check(mitchell_log2(1) == 0 && mitchell_log2(256) == 2048 && mitchell_log2(3) == 384 && mitchell_log2(0) == 0,
        "Mitchell log2");
  check(multiply_word(3, 1, 1) == 2 && multiply_word(-3, 1, 1) == -1, "multiplier rounds half up");
  check(multiply_word(int64_t{1} << 40, int64_t{1} << 40, 8) == 2147483647, "multiplier word saturates");
}

// STOP COMMANDS AND THE PARITY CHECK AFTER A RELOAD
// Two channels on zero samples never lock. Channel 0 takes a successful reload report and
// then parity flags inside and past the 16-sample margin. Channel 1 is stopped.
void test_stop_and_parity_check() {
  Build build;
  build.channels = 4;
  LoopSettings settings;
  ChannelConfig config;
  config.code_len = 1023;
  config.dump_chips = 93;
  ChannelCode code;
  std::mt19937 random(5);
  for (unsigned k = 0; k < config.code_len; k++) {
    code.pilot.push_back(random() & 1u);
    code.data.push_back(random() & 1u);
  }
  TrackStart start;
  start.code_rate = 1u << 30;
  start.chip = 10;
  auto make = [&]() {
    auto model = std::make_unique<TrackModel>(build, 0x20000051u, settings);
    for (unsigned c = 0; c < 2; c++) {
      model->add_channel(c, config, code, 0);
      model->start(c, 100, start);
    }
    return model;
  };
  const Sample zero{0, 0, false};
  auto preview = make();
  for (uint64_t time = 100; time < 5000; time++) preview->step(zero, Sample{}, time);
  std::vector<uint64_t> dumps;
  for (const auto& record : preview->corr_records) {
    if (((record[0] >> 8) & 0xFFu) == 0) dumps.push_back(record[1]);
  }
  check(dumps.size() > 8 && preview->state(0) == 1, "zero samples keep the channel in PULL_IN");
  if (dumps.size() <= 8) return;

  auto model = make();
  const uint64_t report = dumps[3] - 5;
  const uint64_t stop = dumps[6] + 20;
  model->mark_dump(0, dumps[4], true);
  model->mark_dump(0, dumps[5], true);
  model->stop(1, stop);
  for (uint64_t time = 100; time < 5000; time++) {
    if (time == report + 1) model->reload_done(0, report);
    model->step(zero, Sample{}, time);
    if (time == stop) check(model->state(1) == 0, "a stop takes the channel to IDLE when served");
  }
  std::vector<uint64_t> errors;
  for (const auto& event : model->events) {
    if (((event[0] >> 16) & 0xFFu) == 0x16) errors.push_back(event[1]);
    check(((event[0] >> 16) & 0xFFu) != 0x16 || event[2] == 2, "the parity error enters ERROR with cause 2");
  }
  check(errors.size() == 1 && errors[0] == dumps[5], "a parity flag past the margin enters ERROR, one inside does not");
  check(model->state(0) == 6, "channel 0 ends in ERROR");
  bool dumps_after_stop = false;
  for (const auto& record : model->corr_records) {
    dumps_after_stop = dumps_after_stop || (((record[0] >> 8) & 0xFFu) == 1 && record[1] > stop);
  }
  check(!dumps_after_stop && model->state(1) == 0, "a stopped channel keeps no dump");
}

// RELOAD LIMIT
// Four channels on zero samples stay in PULL_IN and take successful reload reports. With
// 93-chip dumps and a quarter chip per sample, an epoch is 11 dumps, and dump 10 ends the first.
void test_reload_limit() {
  Build build;
  build.channels = 4;
  LoopSettings settings;
  ChannelConfig config;
  config.code_len = 1023;
  config.dump_chips = 93;
  ChannelCode code;
  std::mt19937 random(7);
  for (unsigned k = 0; k < config.code_len; k++) {
    code.pilot.push_back(random() & 1u);
    code.data.push_back(random() & 1u);
  }
  TrackStart start;
  start.code_rate = 1u << 30;
  start.chip = 10;
  TrackModel preview(build, 0x20000051u, settings);
  preview.add_channel(0, config, code, 0);
  preview.start(0, 100, start);
  const Sample zero{0, 0, false};
  for (uint64_t time = 100; time < 14000; time++) preview.step(zero, Sample{}, time);
  std::vector<uint64_t> dumps;
  for (const auto& record : preview.corr_records) dumps.push_back(record[1]);
  check(dumps.size() > 30 && dumps[10] == 4551 && dumps[21] == dumps[10] + 4092, "epochs end at dumps 10 and 21");
  if (dumps.size() <= 30) return;

  // REPORTS PER CHANNEL
  // Channel 0 takes nine reports in the first epoch. Channel 1 takes eight, then a clean
  // epoch, then nine. Channel 2 takes eight and one in the next epoch. Channel 3 takes eight
  // and one two epochs later, with a reload flag on the dump that ends the epoch between.
  std::multimap<uint64_t, unsigned> reports;
  for (unsigned k = 0; k < 9; k++) reports.emplace(dumps[1] + 10 + 20 * k, 0);
  for (unsigned channel = 1; channel < 4; channel++) {
    for (unsigned k = 0; k < 8; k++) reports.emplace(dumps[1] + 10 + 20 * k, channel);
  }
  for (unsigned k = 0; k < 9; k++) reports.emplace(dumps[23] + 10 + 20 * k, 1);
  reports.emplace(dumps[15], 2);
  reports.emplace(dumps[23], 3);
  TrackModel model(build, 0x20000051u, settings);
  for (unsigned channel = 0; channel < 4; channel++) {
    model.add_channel(channel, config, code, 0);
    model.start(channel, 100, start);
  }
  model.mark_dump(3, dumps[21], false, true);
  for (uint64_t time = 100; time < 14000; time++) {
    for (auto [entry, last] = reports.equal_range(time - 1); entry != last; ++entry) model.reload_done(entry->second, time - 1);
    model.step(zero, Sample{}, time);
  }

  // ERROR ENTRIES
  std::vector<uint64_t> error_at(4, 0);
  for (const auto& event : model.events) {
    if (((event[0] >> 16) & 0xFFu) != 0x16) continue;
    const unsigned channel = (event[0] >> 8) & 0xFFu;
    check(event[2] == 3 && error_at[channel] == 0, "one EV_CHAN_ERROR with cause 3 per channel");
    error_at[channel] = event[1];
  }
  check(error_at[0] == dumps[1] + 10 + 20 * 8, "the ninth report enters ERROR");
  check(error_at[1] == dumps[23] + 10 + 20 * 8, "a clean epoch clears the count");
  check(error_at[2] == dumps[15], "an epoch that holds reports keeps the count");
  check(error_at[3] == dumps[23], "a reload flag on the dump that ends an epoch keeps the count");
  for (unsigned channel = 0; channel < 4; channel++) check(model.state(channel) == 6, "every channel ends in ERROR");
}

// TRACKING MODEL STARTED AT THE SCENARIO TRUTH
int track_chain(const std::string& folder) {
  const Scenario scenario = load_scenario(folder);
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  Build build;
  build.channels = 4;
  build.acc_width = 28;
  LoopSettings settings;
  settings.profiles[0] = LoopProfile{283400, 37800, 0, 100000, 200000, 200, 2788867, false};
  settings.lock_dumps = 4;
  settings.cn0_window = 2;
  settings.cn0_offset = 8451;
  TrackModel model(build, 0x20000051u, settings);
  model.add_channel(0, scenario.config, scenario.code, 0);

  const uint64_t stamp = 100;
  const uint64_t apply = stamp + settings.update_delay;
  const double chips = scenario.value("chip_at_sample0") + scenario.value("code_rate") * apply;
  const double cycles = scenario.value("doppler_cycles_per_sample") * apply;
  TrackStart start;
  start.chip = static_cast<uint32_t>(std::floor(chips)) % scenario.config.code_len;
  start.epoch = static_cast<uint32_t>(std::floor(chips / scenario.config.code_len));
  start.code_frac = static_cast<uint32_t>((chips - std::floor(chips)) * 4294967296.0);
  start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
  start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
  // The carrier starts 60 Hz off, so the loops must pull in.
  start.carr_rate = static_cast<uint32_t>(std::llround((scenario.value("doppler_cycles_per_sample") + 60.0 / 16.368e6) * 4294967296.0));
  model.start(0, stamp, start);
  for (size_t n = 0; n < scenario.samples.size(); n++) {
    const Sample sample = to_level(scenario.samples[n], width, format);
    model.step(sample, Sample{}, n);
  }

  bool tracked = false;
  for (const auto& event : model.events) tracked = tracked || ((event[0] >> 16) & 0xFF) == 0x13;
  const CorrRecord& last = model.corr_records.back();
  const int pli = static_cast<int16_t>(last[9] >> 48);
  const double cn0 = ((last[9] >> 32) & 0xFFFF) / 256.0;
  // The posted rate carries the proportional term, so the last eight are averaged.
  double rate = 0;
  const size_t records = model.corr_records.size();
  for (size_t k = records - std::min<size_t>(8, records); k < records; k++) {
    rate += static_cast<int32_t>(model.corr_records[k][10]) / 4294967296.0 / std::min<size_t>(8, records);
  }
  const double rate_error = std::fabs(rate - scenario.value("doppler_cycles_per_sample")) * 16.368e6;
  for (const auto& record : model.corr_records) {
    std::printf("dump %llu state %u PLI %d DLL %d C/N0 %.1f carrier %.2f Hz\n", static_cast<unsigned long long>(record[1]),
                static_cast<unsigned>((record[0] >> 16) & 7), static_cast<int16_t>(record[9] >> 48),
                static_cast<int32_t>(record[9]), ((record[9] >> 32) & 0xFFFF) / 256.0,
                static_cast<int32_t>(record[10]) / 4294967296.0 * 16.368e6);
  }
  const bool ok = tracked && ((last[0] >> 16) & 7) == 2 && pli > 26214 && std::fabs(cn0 - scenario.value("cn0_dbhz")) < 3 &&
                  rate_error < 20;
  std::printf("tracking model: %s (%zu records, PLI %d, carrier error %.2f Hz)\n", ok ? "PASS" : "FAIL",
              model.corr_records.size(), pli, rate_error);
  return ok ? 0 : 1;
}

// CL JOBS ON A SEGMENT
// The window of a job with first chip c0 covers capture-start positions c0 - D/2 to c0. The
// truth is placed at the start, middle and end of the window, and just outside it.
int cl_jobs(const std::string& folder, unsigned points) {
  const Scenario scenario = load_scenario(folder);
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  AcqJob job;
  job.signal = 2;
  job.band = 1;
  job.code_rate = 0x80000000u;
  job.dwell = 4 * scenario.config.code_len;
  job.step = grid_step(points, job.dwell);
  job.carr_word = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
  job.bin_first = -1;
  job.bin_count = 3;
  job.window = 4;
  job.cap_shift = 2;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  std::vector<Sample> samples;
  for (uint32_t n = 0; n < job.dwell; n++) samples.push_back(to_level(scenario.samples.at(n), width, format));

  const double chips = static_cast<double>(job.dwell) * job.code_rate / 8589934592.0;
  const double truth = scenario.value("cl_count_at_sample0") + std::fmod(scenario.value("chip_at_sample0") / 2, 1.0);
  bool ok = true;
  for (double place : {0.02, 0.5, 0.98, -0.03}) {
    job.cl_chip = static_cast<uint32_t>(std::llround(truth + (1.0 - place) * chips / 2)) % scenario.config.cl_len;
    AcqRun run = run_job(samples, nullptr, job, scenario.config, scenario.code, 0x20000051u, 13120, points, 0);
    const unsigned point = run.result.code_points.at(0);
    const unsigned lag = (points - point) % points;
    const double found = job.cl_chip - lag * chips / points;
    const bool inside = place >= 0 && place <= 1;
    const bool hit = std::fabs(found - truth) < 2.0 && lag <= points / 2;
    std::printf("CL job c0 %u (truth at %.2f of the window): lag %u, position %.1f, truth %.1f, floor %s\n", job.cl_chip,
                place, lag, found, truth, run.result.pass_floor ? "pass" : "fail");
    ok = ok && (inside ? hit && run.result.pass_floor : !hit);
  }
  std::printf("model CL jobs: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}

// L2C TRACKING WITH BUMP-JUMP STEPS
// Two channels start 0.6 composite chips late and early of the truth. Each must reach TRACK and
// take a code step toward the signal, one in each direction.
int track_l2c(const std::string& folder) {
  const Scenario scenario = load_scenario(folder);
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  ChannelConfig config = scenario.config;
  config.dump_chips = config.code_len;
  Build build;
  build.channels = 4;
  LoopSettings settings;
  settings.profiles[0] = LoopProfile{283400, 37800, 0, 100000, 20000, 20, 3579139, false};
  settings.lock_dumps = 4;
  settings.cn0_window = 2;
  settings.cn0_offset = 8451;
  settings.bump_limit = 3;
  TrackModel model(build, 0x20000051u, settings);

  const uint64_t stamp = 100;
  const uint64_t apply = stamp + settings.update_delay;
  const double period = 2.0 * config.code_len;
  const double offsets[] = {-0.6, 0.6};
  for (unsigned c = 0; c < 2; c++) {
    model.add_channel(c, config, scenario.code, 0);
    const double chips = scenario.value("chip_at_sample0") + scenario.value("code_rate") * apply + offsets[c];
    const double cycles = scenario.value("doppler_cycles_per_sample") * apply;
    TrackStart start;
    start.chip = static_cast<uint32_t>(std::fmod(std::floor(chips), period));
    start.epoch = static_cast<uint32_t>(std::floor(chips / period));
    start.code_frac = static_cast<uint32_t>((chips - std::floor(chips)) * 4294967296.0);
    start.carr_frac = static_cast<uint32_t>((cycles - std::floor(cycles)) * 4294967296.0);
    start.code_rate = static_cast<uint32_t>(std::llround(scenario.value("code_rate") * 4294967296.0));
    start.carr_rate = static_cast<uint32_t>(std::llround(scenario.value("doppler_cycles_per_sample") * 4294967296.0));
    const uint64_t cm_chips = static_cast<uint64_t>(std::floor(chips)) / 2 - static_cast<uint64_t>(scenario.value("chip_at_sample0")) / 2;
    start.cl_count = static_cast<uint32_t>((static_cast<uint64_t>(scenario.value("cl_count_at_sample0")) + cm_chips) % config.cl_len);
    model.start(c, stamp, start);
  }
  for (size_t n = 0; n < scenario.samples.size(); n++) model.step(Sample{}, to_level(scenario.samples[n], width, format), n);

  bool forward = false;
  bool backward = false;
  for (const auto& bump : model.bumps) {
    std::printf("channel %u step %+d at dump %llu\n", bump.channel, bump.step, static_cast<unsigned long long>(bump.sample));
    forward = forward || (bump.channel == 0 && bump.step > 0);
    backward = backward || (bump.channel == 1 && bump.step < 0);
  }
  unsigned tracked = 0;
  for (const auto& event : model.events) tracked += ((event[0] >> 16) & 0xFF) == 0x13;
  bool locked = true;
  for (unsigned c = 0; c < 2; c++) {
    for (auto k = model.corr_records.size(); k-- > 0;) {
      const CorrRecord& record = model.corr_records[k];
      if (((record[0] >> 8) & 0xFF) != c) continue;
      const int pli = static_cast<int16_t>(record[9] >> 48);
      std::printf("channel %u last dump %llu state %u PLI %d\n", c, static_cast<unsigned long long>(record[1]),
                  static_cast<unsigned>((record[0] >> 16) & 7), pli);
      locked = locked && ((record[0] >> 16) & 7) == 2 && pli > 26214;
      break;
    }
  }
  const bool ok = forward && backward && tracked >= 2 && locked;
  std::printf("L2C tracking model: %s (%zu steps, %u EV_TRACK)\n", ok ? "PASS" : "FAIL", model.bumps.size(), tracked);
  return ok ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc == 5 && std::string(argv[1]) == "fft") {
    return dump_fft(static_cast<unsigned>(std::atoi(argv[2])), static_cast<unsigned>(std::atoi(argv[3])), argv[4]);
  }
  if (argc == 4 && std::string(argv[1]) == "acq") {
    return acquire(argv[2], static_cast<unsigned>(std::atoi(argv[3])));
  }
  if (argc == 3 && std::string(argv[1]) == "lane") return track(argv[2]);
  if (argc == 3 && std::string(argv[1]) == "track") return track_chain(argv[2]);
  if (argc == 3 && std::string(argv[1]) == "l2c") return track_l2c(argv[2]);
  if (argc == 4 && std::string(argv[1]) == "cl") return cl_jobs(argv[2], static_cast<unsigned>(std::atoi(argv[3])));
  test_levels();
  test_fifo();
  test_tables();
  test_lfsr();
  test_l2c();
  test_capture();
  test_peak();
  test_order(1024);
  test_order(2048);
  test_loop_arithmetic();
  test_stop_and_parity_check();
  test_reload_limit();
  std::printf("model self-test: %s (%d failures)\n", failures == 0 ? "PASS" : "FAIL", failures);
  return failures == 0 ? 0 : 1;
}
