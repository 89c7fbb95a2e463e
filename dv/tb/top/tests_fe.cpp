#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tests_common.h"

namespace tb {

namespace {

// REGISTERS AND CODES
constexpr uint16_t kIrqStatus = 0x020;
constexpr uint16_t kFeSamples = 0x00;
constexpr uint16_t kFeGaps = 0x08;
constexpr uint16_t kFeSlips = 0x0C;
constexpr uint16_t kFeGapEndLo = 0x10;
constexpr uint16_t kFeGapEndHi = 0x14;
constexpr uint16_t kFeFault = 0x18;
constexpr unsigned kEventFeSlip = 0x0E;
constexpr unsigned kEventFeDown = 0x0F;
constexpr unsigned kStateTrack = 2;

unsigned event_code(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
unsigned record_channel(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned record_state(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 7u; }
bool record_valid(const std::vector<uint64_t>& record) { return (record[0] >> 24) & 1u; }

uint64_t read_gap_end(Harness& h, unsigned band) {
  return uint64_t{h.lite_read_ok(fe_register(band, kFeGapEndHi))} << 32 | h.lite_read_ok(fe_register(band, kFeGapEndLo));
}

std::vector<std::vector<uint64_t>> events_of(const std::vector<std::vector<uint64_t>>& records, unsigned code) {
  std::vector<std::vector<uint64_t>> found;
  for (const auto& record : records) {
    if (event_code(record) == code) found.push_back(record);
  }
  return found;
}

// Time-base slip events against the model's slips, in order.
void compare_slips(Harness& h, unsigned band, const std::vector<std::vector<uint64_t>>& seen,
                   const std::vector<mls::SlipRecord>& expected) {
  const auto slips = events_of(seen, kEventFeSlip);
  for (size_t k = 0; k < std::max(slips.size(), expected.size()); k++) {
    if (k < slips.size()) {
      std::printf("EV_FE_SLIP at %llu, arguments 0x%016llx", static_cast<unsigned long long>(slips[k][1]),
                  static_cast<unsigned long long>(slips[k][2]));
    } else {
      std::printf("no EV_FE_SLIP");
    }
    if (k < expected.size()) {
      std::printf(", model %llu kind %u", static_cast<unsigned long long>(expected[k].time), expected[k].kind);
    }
    std::printf("\n");
  }
  h.expect_eq(slips.size(), expected.size(), "EV_FE_SLIP count equal to the model's slips");
  for (size_t k = 0; k < slips.size(); k++) {
    const std::string what = "EV_FE_SLIP " + std::to_string(k);
    h.expect_eq(slips[k][1], expected[k].time, what + " at the model's T");
    h.expect_eq(slips[k][2], band | uint64_t{expected[k].kind} << 32, what + " arguments 0 and 1: band and kind");
  }
}

// Frame cycle 0 of T = 0 begins at the last core edge with the reset low, one edge before the
// harness's frame_zero(), which is the first edge with the reset released.
uint64_t frame_start(const Harness& h) { return h.frame_zero() - 1; }

// The model's run of a band from the edges that the harness recorded. Its first stream sample
// must come at the design's GAP_END exactly.
struct BandModel {
  mls::FifoRun run;

  int64_t at(uint64_t time) const { return time >= run.delivered.size() ? -1 : run.delivered[time]; }
  std::vector<mls::SlipRecord> slips() const { return run.slips; }
};

std::vector<mls::FifoWrite> band_writes(Harness& h, unsigned band, uint64_t enable_cycle) {
  std::vector<mls::FifoWrite> writes;
  const int64_t lead_in = static_cast<int64_t>(h.fe[band].lead_in());
  for (const FeEdge& edge : h.fe_edges(band)) {
    if (edge.cycle > enable_cycle + 22) {
      writes.push_back(mls::FifoWrite{edge.half, static_cast<int64_t>(edge.offered) - lead_in});
    }
  }
  return writes;
}

BandModel band_model(Harness& h, unsigned band, uint64_t gap_end, uint64_t last_time, uint64_t enable_cycle = 0,
                     bool drops_active = true) {
  BandModel model;
  const std::vector<mls::FifoWrite> writes = band_writes(h, band, enable_cycle);
  model.run = mls::fifo_run(writes, frame_start(h), last_time, drops_active);
  if (!writes.empty()) {
    std::printf("band %u: first write at half cycle %llu, in the fill from frame cycle %llu\n", band,
                static_cast<unsigned long long>(writes.front().half),
                static_cast<unsigned long long>((writes.front().half / 2 + 2 - frame_start(h)) % 22));
  }
  const auto first = std::find(model.run.delivered.begin(), model.run.delivered.end(), 0);
  h.expect(first != model.run.delivered.end(), "the model delivers the first stream sample");
  h.expect_eq(static_cast<uint64_t>(first - model.run.delivered.begin()), gap_end,
              "the model's first stream sample at the design's GAP_END");
  return model;
}

// Stream sample T - shift is delivered at T from the segment's first T on.
uint64_t shift_at(const mls::Delivery& delivery, uint64_t time) {
  uint64_t shift = delivery.segments.front().shift;
  for (const auto& segment : delivery.segments) {
    if (segment.from <= time) shift = segment.shift;
  }
  return shift;
}

// The rule-level model must give the outcome that the specification states for stops of whole
// sample periods: a bad sample at every missing T and every other sample at the T of its segment.
void check_model_outcome(Harness& h, const BandModel& model, const mls::Delivery& stated, uint64_t from,
                         uint64_t to) {
  for (uint64_t time = from; time < to; time++) {
    bool hole = false;
    for (const auto& [first, end] : stated.holes) hole = hole || (time >= first && time < end);
    const int64_t expected = hole ? -1 : static_cast<int64_t>(time - shift_at(stated, time));
    h.expect_eq(static_cast<uint64_t>(model.at(time)), static_cast<uint64_t>(expected),
                "model delivery at T " + std::to_string(time) + " equal to the stated outcome");
  }
}

// T of the first good sample after the last bad one that the model delivers up to last_time. The
// stream's own gaps come from the scenario, and without one every stream sample is good.
uint64_t model_gap_end(const BandModel& model, const mls::Scenario* scenario, uint64_t last_time) {
  auto good = [&](int64_t index) {
    return index >= 0 && (scenario == nullptr || scenario->samples.at(static_cast<size_t>(index)).valid);
  };
  uint64_t gap_end = 0;
  for (uint64_t time = 1; time <= last_time; time++) {
    if (good(model.at(time)) && !good(model.at(time - 1))) gap_end = time;
  }
  return gap_end;
}

// Valid measurements are seen in TRACK after the last fault, so the code phase and T that the
// record comparison checks are those of a locked channel.
void expect_valid_after(Harness& h, const TrackRun& seen, unsigned channels, uint64_t time) {
  for (unsigned c = 0; c < channels; c++) {
    unsigned valid = 0;
    for (const auto& record : seen.meas) {
      valid += record_channel(record) == c && record[1] > time && record_state(record) == kStateTrack &&
               record_valid(record);
    }
    std::printf("channel %u: %u valid measurements after T %llu\n", c, valid, static_cast<unsigned long long>(time));
    h.expect(valid > 0, "channel " + std::to_string(c) + " measures again after the last fault");
  }
}

// Lists the T of every correlator record that differs from the model's, so a failure shows
// whether the records after a fault agree again.
void list_differences(const TrackResult& result) {
  std::string text;
  unsigned differ = 0;
  const auto& expected = result.model->corr_records;
  for (size_t k = 0; k < result.seen.corr.size() && k < expected.size(); k++) {
    if (!std::equal(expected[k].begin(), expected[k].end(), result.seen.corr[k].begin())) {
      differ++;
      if (differ <= 24) text += " " + std::to_string(result.seen.corr[k][1]);
    }
  }
  std::printf("%u correlator records differ from the model's, at T%s\n", differ, differ != 0 ? text.c_str() : " (none)");
}

// STOPS WHILE TRACKING
// Stops of 1, 2, 7, 8 and 20 sample clocks, 8,000 samples apart. Each missing sample is delivered
// bad at its own T, so the model runs on the stream with holes at the stops and one alignment.
void test_fe_stall_track(Harness& h) {
  const std::array<uint64_t, 5> lengths = {1, 2, 7, 8, 20};
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 64000;
  plan.irq_enable = 1u << 8;

  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;
  TrackHooks hooks;
  std::vector<mls::Stop> stops;
  uint64_t gap_end = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun&) {
    if (!stops.empty()) return;
    gap_end = hooks.delivery.segments.front().from;
    bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the stops");
    const uint64_t first = time - gap_end + 4000;
    for (size_t k = 0; k < lengths.size(); k++) {
      stops.push_back(mls::Stop{first + 8000 * k + bench.random() % 100, lengths[k]});
      bench.fe[band].add_stop(stops.back().first, stops.back().count);
      std::printf("stop of %llu sample clocks at stream sample %llu\n", static_cast<unsigned long long>(lengths[k]),
                  static_cast<unsigned long long>(stops.back().first));
    }
    std::vector<mls::SlipRecord> slips;
    hooks.delivery.holes = mls::stall_delivery(gap_end, stops, slips).holes;
  };
  h.record_fe_edges(band, true);
  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(stops.size(), lengths.size(), "stops placed during the run");
  h.expect(result.last_time > gap_end + stops.back().first + 8000, "the run outlasts the last stop");

  const BandModel model = band_model(h, band, gap_end, result.last_time);
  check_model_outcome(h, model, hooks.delivery, gap_end, result.last_time);
  const std::vector<mls::SlipRecord> slips = model.slips();
  std::printf("SLIPS %u, GAPS %u, FAULT 0x%x\n", h.lite_read_ok(fe_register(band, kFeSlips)),
              h.lite_read_ok(fe_register(band, kFeGaps)), h.lite_read_ok(fe_register(band, kFeFault)));
  compare_slips(h, band, result.seen.events, slips);
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), slips.size(), "SLIPS counts one slip per stop");
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeFault)) >> 1 & 3u, 1, "FAULT slip set, band down clear");
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 8 & 1u, 1, "IRQ_STATUS bit 8 set by the stops");
  h.expect(events_of(result.seen.events, kEventFeDown).empty(), "a stop raises no EV_FE_DOWN");
  list_differences(result);
  compare_case(h, plan, result);
  expect_valid_after(h, result.seen, plan.channels, gap_end + stops.back().first);
}

// STOPS INSIDE A DWELL
// Each stop is placed inside the capture of an L2C CM job. The capture is bad and its result is
// the model's for the dwell with bad samples at the stopped samples and every other sample at its T.
void test_fe_stall_dwell(Harness& h) {
  const std::string folder = case_folder("acq_l2c_cm");
  const mls::Scenario scenario = mls::load_scenario(folder);
  const unsigned band = scenario.config.band;
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const unsigned points = h.build.fft_points;
  h.expect_eq(width, h.build.sample_width, "scenario sample width matches the build");

  const uint64_t lead_in = 300 + h.random() % 64;
  h.record_fe_edges(band, true);
  h.fe[band].load_file(folder + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 200));
  const uint64_t gap_end = read_gap_end(h, band);
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");
  mls::ChannelConfig config = scenario.config;
  program_channel(h, 0, config);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 6);

  mls::AcqJob job;
  job.id = 0x3C;
  job.channel = 0;
  job.band = band;
  job.signal = 1;
  job.cap_shift = points >= 4092 ? 2 : 3;
  job.code_rate = 0x80000000u;
  job.dwell = 4 * config.code_len;
  job.step = mls::grid_step(points, job.dwell);
  job.bin_first = -3;
  job.bin_count = 7;
  job.thr_floor = 0x0800;
  job.thr_second = 0x0180;
  job.window = 2 * points / config.code_len + 1;

  // One stop of each length, 700 samples apart from a point just after the push. A capture
  // starts within a few samples of its push, so every stop is inside the 4,092-sample dwell.
  const std::array<uint64_t, 5> lengths = {1, 2, 7, 8, 20};
  const uint64_t first = h.read_time() - gap_end + 400 + h.random() % 50;
  std::vector<mls::Stop> stops;
  for (size_t k = 0; k < lengths.size(); k++) {
    stops.push_back(mls::Stop{first + 700 * k, lengths[k]});
    h.fe[band].add_stop(stops.back().first, stops.back().count);
  }
  h.expect_eq(push_job(h, job), 0, "job push");
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<uint64_t> record;
  const uint64_t deadline = h.now() + 40'000'000;
  while (record.empty()) {
    h.expect(h.now() < deadline, "EV_ACQ_RESULT before the deadline");
    h.cycles(2000);
    for (auto& event : ring_drain(h, events)) {
      if (event_code(event) == kEventAcqResult) record = event;
      seen_events.push_back(event);
    }
  }

  std::vector<mls::SlipRecord> stated;
  const mls::Delivery delivery = mls::stall_delivery(gap_end, stops, stated);
  const uint64_t start = record.at(1);
  std::printf("capture from %llu, stops from %llu\n", static_cast<unsigned long long>(start),
              static_cast<unsigned long long>(gap_end + first));
  h.expect(start < gap_end + first && gap_end + stops.back().first + 20 < start + job.dwell, "stops inside the dwell");
  std::vector<mls::Sample> dwell;
  for (uint32_t n = 0; n < job.dwell; n++) dwell.push_back(delivery.at(scenario, start + n, width, format));
  mls::AcqRun run = mls::run_job(dwell, nullptr, job, config, scenario.code, 0x20000051u, 13120, points, start);
  const auto expected = run.result.record();
  h.expect(run.result.capture_bad, "the model marks the capture bad");
  for (unsigned beat = 0; beat < 16; beat++) {
    if (record.at(beat) != expected[beat]) {
      std::array<uint64_t, 16> seen{};
      std::copy(record.begin(), record.begin() + 16, seen.begin());
      std::printf("seen record:\n%s", mls::describe_record(seen).c_str());
      std::printf("expected record:\n%s", mls::describe_record(expected).c_str());
      h.expect_eq(record.at(beat), expected[beat], "EV_ACQ_RESULT beat " + std::to_string(beat));
    }
  }

  h.cycles(22 * 200);
  const uint64_t last_time = h.read_time();
  const BandModel model = band_model(h, band, gap_end, last_time);
  check_model_outcome(h, model, delivery, gap_end, last_time);
  const std::vector<mls::SlipRecord> slips = model.slips();
  for (auto& event : ring_drain(h, events)) seen_events.push_back(event);
  compare_slips(h, band, seen_events, slips);
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), slips.size(), "SLIPS counts one slip per stop");
  h.expect_eq(read_gap_end(h, band), gap_end + stops.back().first + stops.back().count,
              "GAP_END at the true T of the first sample after the last stop");
}

// FAST SAMPLE CLOCK
// A counter read in mid-frame, with the T of its frame. Pops and discards land on the edges
// around a tick, so the value is that of every read up to the start of the frame.
uint64_t read_mid_frame(Harness& h, uint16_t address, uint64_t& time) {
  auto cycle = [&]() { return h.now() - 1 - frame_start(h); };  // cycle after the latest edge
  h.cycles((24 - cycle() % 22) % 22);
  time = cycle() / 22;
  const uint32_t value = h.lite_read_ok(address);
  h.expect(cycle() / 22 == time, "counter read inside one frame");
  return value;
}

uint64_t model_reads(Harness& h, const mls::FifoRun& run, uint64_t time) {
  const uint64_t edge = frame_start(h) + 22 * time;
  return static_cast<uint64_t>(std::upper_bound(run.reads.begin(), run.reads.end(), edge) - run.reads.begin());
}

// The band runs at 20 or 21 core cycles a sample for 3,000 samples, so the FIFO fills and the
// write side drops. Every slip, SLIPS, GAP_END and SAMPLES equal the model's, and the band then
// runs at 22 with no further slip. A model whose stall watch misses the drops must differ, so
// the test tells the two watches apart.
void run_overrun(Harness& h, unsigned period) {
  const unsigned band = h.random() % 2;
  const uint64_t lead_in = 100 + h.random() % 32;
  h.fe[band].set_random(true, h.build.sample_width);
  h.fe[band].set_lead_in(lead_in);
  h.record_fe_edges(band, true);
  Ring events;
  ring_program(h, events, 2, kEventRingBase, 8);
  const uint64_t fast_first = 600;
  const uint64_t fast_count = 3000;
  h.fe[band].add_period(fast_first, fast_count, period);
  const uint64_t enabled = h.write_at_time(h.read_time() + 4, kCtrl, 1u << band);
  h.cycles(22 * (lead_in + 200));
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the fast stretch");
  const uint64_t gap_end = read_gap_end(h, band);
  uint64_t time_before = 0;
  const uint64_t samples_before = read_mid_frame(h, fe_register(band, kFeSamples), time_before);
  const uint64_t gaps_before = h.lite_read_ok(fe_register(band, kFeGaps));

  h.cycles(22 * (fast_first + fast_count + 2000));
  uint64_t time_after = 0;
  const uint64_t samples_after = read_mid_frame(h, fe_register(band, kFeSamples), time_after);
  const uint64_t last_time = h.read_time();
  h.cycles(22 * 4);
  std::vector<std::vector<uint64_t>> seen;
  for (auto& event : ring_drain(h, events)) seen.push_back(event);

  const uint64_t enable_cycle = frame_start(h) + 22 * enabled + 11;
  const BandModel fifo = band_model(h, band, gap_end, last_time, enable_cycle);
  const mls::FifoRun& model = fifo.run;
  const mls::FifoRun blind = mls::fifo_run(band_writes(h, band, enable_cycle), frame_start(h), last_time, false);
  unsigned blind_stalls = 0;
  for (const auto& slip : blind.slips) blind_stalls += slip.kind == 0;
  std::printf("band %u: model %zu slips, %llu dropped, %llu discarded; a watch blind to drops gives %zu slips (%u stalls)\n",
              band, model.slips.size(), static_cast<unsigned long long>(model.dropped),
              static_cast<unsigned long long>(model.discarded), blind.slips.size(), blind_stalls);
  bool apart = blind.slips.size() != model.slips.size();
  for (size_t k = 0; !apart && k < model.slips.size(); k++) {
    apart = blind.slips[k].time != model.slips[k].time || blind.slips[k].kind != model.slips[k].kind;
  }
  h.expect(apart, "the stimulus tells a watch that counts drops from one that misses them");
  for (const auto& slip : model.slips) h.expect_eq(slip.kind, 1, "the model has overflow slips only");
  h.expect(!model.slips.empty(), "the fast stretch overflows");

  const uint64_t model_end = model_gap_end(fifo, nullptr, last_time);
  std::printf("GAP_END %llu, model %llu\n", static_cast<unsigned long long>(read_gap_end(h, band)),
              static_cast<unsigned long long>(model_end));
  compare_slips(h, band, seen, model.slips);
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), model.slips.size(), "SLIPS equal to the model's slips");
  h.expect_eq(read_gap_end(h, band), model_end, "GAP_END equal to the model's");
  h.expect(events_of(seen, kEventFeDown).empty(), "no EV_FE_DOWN");

  // SAMPLES counts every entry read, popped or discarded.
  const uint64_t expected = model_reads(h, model, time_after) - model_reads(h, model, time_before);
  std::printf("SAMPLES went up by %llu from T %llu to %llu, model %llu\n",
              static_cast<unsigned long long>(samples_after - samples_before), static_cast<unsigned long long>(time_before),
              static_cast<unsigned long long>(time_after), static_cast<unsigned long long>(expected));
  h.expect_eq(samples_after - samples_before, expected, "SAMPLES equal to the model's entries read");
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeGaps)) - gaps_before, 0, "no bad entry read, so GAPS stays");
  h.expect_eq(h.lite_read_ok(kStatus) >> band & 1u, 1, "band primed after the stretch");
}

void test_fe_overrun_21(Harness& h) { run_overrun(h, 21); }
void test_fe_overrun_20(Harness& h) { run_overrun(h, 20); }

// FILL BEFORE EACH STOP
// Once every channel tracks and has measured, the band's clock runs fast or slow until the
// model's FIFO holds the stop's target fill, then at 22 again, and the band stops. A stop longer
// than the fill is filled from the stall watch's count, so the later samples keep their true T
// and the fill comes back. After a fill of one the empty tick can come before the watch counts,
// and that tick is an underflow: the band primes again and the later samples come 8 entries
// deep. The stream that the tracking model sees is the model's own FIFO run from the edges that
// the harness drove. The outcome stated for each stop is derived here from those edges, and
// every valid measurement's code phase is checked against the scenario's signal at the stream
// sample that the outcome delivers.
bool ready_to_stop(const TrackRun& seen, unsigned channels, uint64_t since, uint64_t before) {
  std::vector<unsigned> state(channels, 0);
  std::vector<bool> measured(channels, false);
  for (const auto& record : seen.corr) {
    if (record_channel(record) < channels && record[1] < before) state[record_channel(record)] = record_state(record);
  }
  for (const auto& record : seen.meas) {
    const unsigned channel = record_channel(record);
    if (channel < channels && record[1] > since && record[1] < before && record_valid(record)) measured[channel] = true;
  }
  for (unsigned c = 0; c < channels; c++) {
    if (state[c] != kStateTrack || !measured[c]) return false;
  }
  return true;
}

constexpr unsigned kFastPeriod = 20;
constexpr unsigned kSlowPeriod = 24;
constexpr double kCodeTolerance = 0.2;  // chips, under one sample of code

struct FillStop {
  uint64_t length = 0;
  unsigned fill_low = 10;  // target fill, drawn from fill_low to fill_high
  unsigned fill_high = 14;
  std::vector<unsigned> gaps;  // for a fill of one, the cycles from the last move to the next tick, drawn
};

struct StopOutcome {
  uint64_t move = 0;  // core cycle in which the last write before the stop is seen
  uint64_t tick = 0;  // cycle of the first tick at or after it
  unsigned fill = 0;  // fill at that tick, the entries after the last move
  bool underflow = false;
  uint64_t late = 0;  // samples by which the stream after the stop comes later
};

// Core cycle in which the read side first sees the write of the given stream sample.
uint64_t move_of(Harness& h, unsigned band, int64_t index) {
  const int64_t lead_in = static_cast<int64_t>(h.fe[band].lead_in());
  for (const FeEdge& edge : h.fe_edges(band)) {
    if (static_cast<int64_t>(edge.offered) - lead_in == index) return edge.half / 2 + 2;
  }
  throw Failure("no edge recorded for stream sample " + std::to_string(index));
}

uint64_t tick_after(Harness& h, uint64_t cycle) { return cycle + 21 - (cycle - frame_start(h)) % 22; }

// The watch counts the first missing sample in cycle move + 34 and a tick can take it from the
// next cycle on. The entries after the last move are popped from its first tick on, so the tick
// of the first missing sample comes 22 cycles per entry later. When that is too early it
// underflows, and the band primes again from the first sample after the stop. The first pop
// then comes at the tick after the eighth entry is seen, one tick more when ticks fall on moves.
StopOutcome outcome_of(Harness& h, unsigned band, const BandModel& model, const mls::Stop& stop) {
  StopOutcome outcome;
  outcome.move = move_of(h, band, static_cast<int64_t>(stop.first) - 1);
  outcome.tick = tick_after(h, outcome.move);
  outcome.fill = model.run.fill.at((outcome.tick - frame_start(h)) / 22 + 1);
  outcome.underflow = outcome.tick + 22 * outcome.fill <= outcome.move + 34;
  if (outcome.underflow) outcome.late = 8 - outcome.fill + (outcome.tick == outcome.move ? 1 : 0);
  return outcome;
}

// Code phase of a measurement less that of the signal at the stream sample delivered at its T.
double code_error(const mls::Scenario& scenario, const std::vector<uint64_t>& record, uint64_t shift) {
  const double elapsed = static_cast<double>(record[1]) - static_cast<double>(shift);
  const double truth = scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed;
  const double seen = static_cast<double>((record[2] >> 16) & 0x7FFFu) + static_cast<double>(record[2] & 0xFFFFu) / 65536.0;
  return std::remainder(seen - truth, static_cast<double>(scenario.config.code_len));
}

void run_fill_stops(Harness& h, const std::vector<FillStop>& plans) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 80000;
  plan.irq_enable = 1u << 8;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;

  // A fast stretch at 20 cycles a sample writes 22 entries in 20 ticks, so the fill rises by one
  // every 11 samples. A slow stretch that delays the stream by D cycles takes off one entry for
  // every 22 cycles and moves the ticks D cycles closer to the moves, so the delay is chosen for
  // both the fill and the gap from move to tick.
  TrackHooks hooks;
  std::vector<mls::Stop> stops;
  std::vector<unsigned> gaps;
  uint64_t gap_end = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun& seen) {
    if (gap_end == 0) {
      gap_end = hooks.delivery.segments.front().from;
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the stops");
    }
    const uint64_t since = stops.empty() ? 0 : gap_end + stops.back().first;
    if (stops.size() == plans.size() || !ready_to_stop(seen, plan.channels, since, time)) return;
    const FillStop& next = plans[stops.size()];
    const BandModel now = band_model(bench, band, gap_end, time - 1);
    const uint64_t fill = now.run.fill[time - 2];
    const uint64_t first = time - gap_end + 300 + bench.random() % 50;
    uint64_t stretch = 0;
    if (next.gaps.empty()) {
      const uint64_t target = next.fill_low + bench.random() % (next.fill_high - next.fill_low + 1);
      const unsigned period = fill < target ? kFastPeriod : kSlowPeriod;
      stretch = 11 * (fill < target ? target - fill : fill - target);
      bench.fe[band].add_period(first, stretch, period);
      gaps.push_back(0);
      std::printf("T %llu, fill %llu: %llu samples at %u cycles from stream sample %llu\n",
                  static_cast<unsigned long long>(time), static_cast<unsigned long long>(fill),
                  static_cast<unsigned long long>(stretch), period, static_cast<unsigned long long>(first));
    } else {
      const unsigned gap = next.gaps[bench.random() % next.gaps.size()];
      const uint64_t move = bench.fe_edges(band).back().half / 2 + 2;
      const int64_t delay = 22 * (static_cast<int64_t>(fill) - 1) + static_cast<int64_t>(tick_after(bench, move) - move) - gap;
      const uint64_t cycles = static_cast<uint64_t>(delay < 0 ? -delay : delay);
      const unsigned period = delay < 0 ? kFastPeriod : kSlowPeriod;
      bench.fe[band].add_period(first, cycles / 2, period);
      bench.fe[band].add_period(first + cycles / 2, cycles % 2, delay < 0 ? 21 : 23);
      stretch = cycles / 2 + cycles % 2;
      gaps.push_back(gap);
      std::printf("T %llu, fill %llu, gap %llu: stream %lld cycles later from stream sample %llu for a fill of 1 and gap %u\n",
                  static_cast<unsigned long long>(time), static_cast<unsigned long long>(fill),
                  static_cast<unsigned long long>(tick_after(bench, move) - move), static_cast<long long>(delay),
                  static_cast<unsigned long long>(first), gap);
    }
    stops.push_back(mls::Stop{first + stretch + 100 + bench.random() % 50, next.length});
    bench.fe[band].add_stop(stops.back().first, stops.back().count);
    std::printf("stop of %llu from stream sample %llu\n", static_cast<unsigned long long>(stops.back().count),
                static_cast<unsigned long long>(stops.back().first));
  };
  BandModel model;
  hooks.finish = [&](Harness& bench, uint64_t last_time) {
    model = band_model(bench, band, gap_end, last_time);
    hooks.delivery = mls::delivery_of(model.run);
  };
  h.record_fe_edges(band, true);
  TrackResult result = run_case(h, plan, hooks);
  h.expect(!stops.empty(), "a stop placed during the run");

  // STATED OUTCOME
  mls::Delivery stated;
  stated.segments.push_back(mls::Delivery::Segment{gap_end, gap_end});
  std::vector<mls::SlipRecord> stated_slips;
  std::vector<StopOutcome> outcomes;
  for (size_t k = 0; k < stops.size(); k++) {
    const mls::Stop& stop = stops[k];
    const StopOutcome outcome = outcome_of(h, band, model, stop);
    outcomes.push_back(outcome);
    const uint64_t shift = stated.segments.back().shift;
    const uint64_t first = shift + stop.first;
    std::printf("stop of %llu at T %llu: last move in cycle %llu, tick %llu cycles later, fill %u: %s, %llu late\n",
                static_cast<unsigned long long>(stop.count), static_cast<unsigned long long>(first),
                static_cast<unsigned long long>(outcome.move), static_cast<unsigned long long>(outcome.tick - outcome.move),
                outcome.fill, outcome.underflow ? "underflow" : "filled from the count",
                static_cast<unsigned long long>(outcome.late));
    stated.holes.emplace_back(first, first + stop.count + outcome.late);
    stated_slips.push_back(mls::SlipRecord{first, 0});
    stated.segments.push_back(mls::Delivery::Segment{first + stop.count + outcome.late, shift + outcome.late});
  }
  for (const auto& [first, end] : hooks.delivery.holes) {
    if (first > gap_end) {
      std::printf("model: bad samples from T %llu to %llu\n", static_cast<unsigned long long>(first),
                  static_cast<unsigned long long>(end - 1));
    }
  }
  for (const auto& segment : hooks.delivery.segments) {
    std::printf("model: from T %llu, stream sample T - %llu\n", static_cast<unsigned long long>(segment.from),
                static_cast<unsigned long long>(segment.shift));
  }

  // SIGNAL TRUTH
  // Every slip is a stop's, at the T of its first missing sample, and every valid measurement
  // holds the code phase of the stream sample that the stated outcome delivers.
  const auto slip_events = events_of(result.seen.events, kEventFeSlip);
  std::printf("EV_FE_SLIP at");
  for (const auto& record : slip_events) std::printf(" %llu", static_cast<unsigned long long>(record[1]));
  std::printf(", stated at");
  for (const auto& slip : stated_slips) std::printf(" %llu", static_cast<unsigned long long>(slip.time));
  std::printf("\n");
  std::vector<double> worst(stops.size() + 1, 0);
  std::vector<unsigned> valid(stops.size() + 1, 0);
  uint64_t worst_time = 0;
  double worst_error = 0;
  for (const auto& record : result.seen.meas) {
    if (record_channel(record) >= plan.channels || !record_valid(record)) continue;
    size_t interval = 0;
    while (interval < stops.size() && record[1] >= gap_end + stops[interval].first) interval++;
    const double error = code_error(scenario, record, shift_at(stated, record[1]));
    valid[interval]++;
    worst[interval] = std::max(worst[interval], std::fabs(error));
    if (std::fabs(error) > std::fabs(worst_error)) {
      worst_error = error;
      worst_time = record[1];
    }
  }
  for (size_t k = 0; k <= stops.size(); k++) {
    std::printf("%s: %u valid measurements, code phase within %.4f chips of the signal\n",
                k == 0 ? "before the stops" : ("after stop " + std::to_string(k)).c_str(), valid[k], worst[k]);
  }
  for (size_t k = 0; k < stops.size(); k++) {
    const StopOutcome& outcome = outcomes[k];
    if (plans[k].gaps.empty()) {
      h.expect(outcome.fill > 8, "the FIFO holds more than the priming level as the stop begins");
    } else {
      h.expect_eq(outcome.fill, 1, "one entry in the FIFO after the last move before the stop");
      h.expect_eq(outcome.tick - outcome.move, gaps[k], "the planned gap from the last move to the next tick");
    }
  }
  h.expect_eq(slip_events.size(), stated_slips.size(), "one EV_FE_SLIP per stop");
  for (size_t k = 0; k < slip_events.size(); k++) {
    h.expect_eq(slip_events[k][1], stated_slips[k].time, "EV_FE_SLIP at the T of the stop's first missing sample");
    h.expect_eq(slip_events[k][2], band, "EV_FE_SLIP arguments 0 and 1: band, stall");
  }
  const uint64_t resumed = read_gap_end(h, band);
  std::printf("GAP_END %llu, stated %llu\n", static_cast<unsigned long long>(resumed),
              static_cast<unsigned long long>(stated.segments.back().from));
  h.expect_eq(resumed, stated.segments.back().from, "GAP_END at the stated T of the first sample after the last stop");
  h.expect(std::fabs(worst_error) <= kCodeTolerance,
           "valid measurement at T " + std::to_string(worst_time) + " " + std::to_string(worst_error) +
               " chips from the code phase of the stated stream sample");
  h.expect_eq(stops.size(), plans.size(), "stops placed during the run");
  h.expect(result.last_time > gap_end + stops.back().first + 6000, "the run outlasts the last stop");
  for (size_t k = 0; k < stops.size(); k++) {
    const uint64_t since = k == 0 ? 0 : gap_end + stops[k - 1].first;
    h.expect(ready_to_stop(result.seen, plan.channels, since, gap_end + stops[k].first),
             "every channel tracks and has measured again as stop " + std::to_string(k + 1) + " begins");
  }
  // After an underflow the stream comes 7 or more samples late, about two chips, so the channels
  // are not required to track it again.
  if (outcomes.back().late == 0) {
    expect_valid_after(h, result.seen, plan.channels, stated.segments.back().from);
  } else {
    std::printf("the last stop moves the stream by %llu samples\n", static_cast<unsigned long long>(outcomes.back().late));
  }

  // MODEL
  h.expect_eq(model.run.dropped, 0, "no write dropped, so every slip is a stop's");
  check_model_outcome(h, model, stated, gap_end, result.last_time);
  compare_slips(h, band, result.seen.events, model.slips());
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), model.slips().size(), "SLIPS equal to the model's slips");
  h.expect_eq(read_gap_end(h, band), model_gap_end(model, &scenario, result.last_time), "GAP_END equal to the model's");
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeFault)) >> 1 & 3u, 1, "FAULT slip set, band down clear");
  h.expect(events_of(result.seen.events, kEventFeDown).empty(), "a stop raises no EV_FE_DOWN");
  list_differences(result);
  compare_case(h, plan, result);
}

// Stops of 1, 8 and 20 sample clocks after a fill of 10 to 14. The stop of 20 outlasts the fill.
void test_fe_fast_stop(Harness& h) {
  std::vector<FillStop> plans(3);
  plans[0].length = 1;
  plans[1].length = 8;
  plans[2].length = 20;
  run_fill_stops(h, plans);
}

// A stop of 40 sample clocks after a fill of 12 to 14, then two after a fill of one. The tick
// after the last move comes 13 or 14 cycles later before the stop of 20, which is counted in time,
// and 11 or 12 cycles later before the stop of 40, which underflows.
void test_fe_fast_long_stop(Harness& h) {
  std::vector<FillStop> plans(3);
  plans[0].length = 40;
  plans[0].fill_low = 12;
  plans[1].length = 20;
  plans[1].gaps = {13, 14};
  plans[2].length = 40;
  plans[2].gaps = {11, 12};
  run_fill_stops(h, plans);
}

// STOPS ON A FULL FIFO
struct Stretch {
  uint64_t first = 0;  // stream sample
  uint64_t count = 0;
  unsigned period = 22;
  bool stopped = false;
};

// Writes from the edges recorded so far, then the planned ones up to the given stream sample.
// Sample j rises 2 period(j) half cycles after sample j - 1, and a stopped sample has no edge.
std::vector<mls::FifoWrite> planned_writes(Harness& h, unsigned band, const std::vector<Stretch>& plan, uint64_t end) {
  std::vector<mls::FifoWrite> writes = band_writes(h, band, 0);
  const FeEdge& last = h.fe_edges(band).back();
  uint64_t half = last.half;
  for (uint64_t index = last.offered - h.fe[band].lead_in() + 1; index < end; index++) {
    unsigned period = 22;
    bool stopped = false;
    for (const Stretch& stretch : plan) {
      if (index < stretch.first || index >= stretch.first + stretch.count) continue;
      if (stretch.stopped) {
        stopped = true;
      } else {
        period = stretch.period;
      }
    }
    half += 2 * period;
    if (!stopped) writes.push_back(mls::FifoWrite{half, static_cast<int64_t>(index)});
  }
  return writes;
}

mls::FifoRun planned_run(Harness& h, unsigned band, const std::vector<Stretch>& plan, uint64_t end) {
  const std::vector<mls::FifoWrite> writes = planned_writes(h, band, plan, end);
  return mls::fifo_run(writes, frame_start(h), (writes.back().half / 2 - frame_start(h)) / 22);
}

void apply_plan(Harness& h, unsigned band, const std::vector<Stretch>& plan) {
  for (const Stretch& stretch : plan) {
    if (stretch.stopped) {
      h.fe[band].add_stop(stretch.first, stretch.count);
    } else {
      h.fe[band].add_period(stretch.first, stretch.count, stretch.period);
    }
  }
}

constexpr uint64_t kFullStopSpacing = 4000;

bool dropped(const mls::FifoRun& run, uint64_t index) {
  return std::find(run.dropped_indices.begin(), run.dropped_indices.end(), static_cast<int64_t>(index)) !=
         run.dropped_indices.end();
}

// T of the tick that handles a drop at the given sample edge. The read side sees the drop in
// the cycle that begins at the third core edge after it.
uint64_t overflow_time(Harness& h, uint64_t half) {
  return (tick_after(h, half / 2 + 3) - frame_start(h)) / 22 + 1;
}

// Once every channel tracks and has measured, the band runs fast until its FIFO is full and
// stops right after the stretch, three times 4,000 samples apart. Each stretch length is chosen on
// the model's run of the planned edges, so that at least the first `drops` writes after the stop
// are dropped, because the first two judge the fill by the reads made before the stop. That stop
// must raise its own stall slip at the T of its first missing sample and the overflow slip of
// every drop.
void run_full_stops(Harness& h, const std::vector<uint64_t>& lengths, unsigned period = kFastPeriod,
                    unsigned drops = 1) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 40000;
  plan.irq_enable = 1u << 8;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;

  TrackHooks hooks;
  std::vector<mls::Stop> fasts;
  std::vector<mls::Stop> stops;
  uint64_t gap_end = 0;
  uint64_t samples_before = 0;
  uint64_t time_before = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun& seen) {
    if (gap_end == 0) {
      gap_end = hooks.delivery.segments.front().from;
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the stops");
    }
    if (!stops.empty() || !ready_to_stop(seen, plan.channels, 0, time)) return;
    const BandModel now = band_model(bench, band, gap_end, time - 1);
    const uint64_t fill = now.run.fill[time - 2];
    const uint64_t shortest = (16 - std::min<uint64_t>(fill, 16)) * 22 / (22 - period);

    // Shortest stretch before each stop whose first write after the stop is dropped
    std::vector<Stretch> chosen;
    for (size_t k = 0; k < lengths.size(); k++) {
      mls::Stop fast{time - gap_end + 300 + kFullStopSpacing * k + bench.random() % 50, 0};
      mls::Stop stop;
      bool found = false;
      std::vector<Stretch> trial;
      for (uint64_t count = shortest; count < shortest + 88 && !found; count++) {
        fast.count = count;
        stop = mls::Stop{fast.first + count, lengths[k]};
        trial = chosen;
        trial.push_back(Stretch{fast.first, fast.count, period, false});
        trial.push_back(Stretch{stop.first, stop.count, 22, true});
        const mls::FifoRun run = planned_run(bench, band, trial, stop.first + stop.count + 40);
        unsigned after = 0;
        while (after < drops && dropped(run, stop.first + stop.count + after)) after++;
        found = after == drops;
      }
      bench.expect(found, "a fast stretch after which the first " + std::to_string(drops) +
                              " writes of the stop are dropped");
      chosen = trial;
      fasts.push_back(fast);
      stops.push_back(stop);
      std::printf("T %llu, fill %llu: %llu samples at %u cycles from stream sample %llu, then a stop of %llu\n",
                  static_cast<unsigned long long>(time), static_cast<unsigned long long>(fill),
                  static_cast<unsigned long long>(fast.count), period, static_cast<unsigned long long>(fast.first),
                  static_cast<unsigned long long>(stop.count));
    }
    apply_plan(bench, band, chosen);
    samples_before = read_mid_frame(bench, fe_register(band, kFeSamples), time_before);
  };
  BandModel model;
  uint64_t samples_after = 0;
  uint64_t time_after = 0;
  mls::FifoRun counted;
  hooks.finish = [&](Harness& bench, uint64_t last_time) {
    samples_after = read_mid_frame(bench, fe_register(band, kFeSamples), time_after);
    counted = mls::fifo_run(band_writes(bench, band, 0), frame_start(bench), time_after + 1);
    model = band_model(bench, band, gap_end, last_time);
    hooks.delivery = mls::delivery_of(model.run);
  };
  h.record_fe_edges(band, true);
  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(stops.size(), lengths.size(), "stops placed during the run");
  h.expect(result.last_time > gap_end + stops.back().first + 6000, "the run outlasts the last stop");

  // STATED OUTCOME OF EACH STOP
  // The stall slip is at the first bad T after the last sample before the stop that is not an
  // overflow slip's, and an overflow slip is at the tick that handles the stop's first drop.
  std::vector<uint64_t> overflow_times;
  for (const auto& slip : model.run.slips) {
    if (slip.kind == 1) overflow_times.push_back(slip.time);
  }
  auto is_overflow = [&](uint64_t time) {
    return std::find(overflow_times.begin(), overflow_times.end(), time) != overflow_times.end();
  };
  const auto slip_events = events_of(result.seen.events, kEventFeSlip);
  std::vector<uint64_t> last_befores;
  for (const mls::Stop& stop : stops) {
    uint64_t last_before = 0;
    for (uint64_t time = 0; time < model.run.delivered.size(); time++) {
      const int64_t index = model.run.delivered[time];
      if (index >= 0 && index < static_cast<int64_t>(stop.first)) last_before = time;
    }
    last_befores.push_back(last_before);
  }
  for (size_t k = 0; k < stops.size(); k++) {
    const mls::Stop& stop = stops[k];
    const uint64_t resumed = stop.first + stop.count;
    unsigned dropped_after = 0;
    while (dropped(model.run, resumed + dropped_after)) dropped_after++;
    unsigned dropped_before = 0;
    for (int64_t index : model.run.dropped_indices) dropped_before += index >= static_cast<int64_t>(fasts[k].first) &&
                                                                      index < static_cast<int64_t>(stop.first);
    const uint64_t last_before = last_befores[k];
    uint64_t first_missing = last_before + 1;
    while (model.at(first_missing) >= 0 || is_overflow(first_missing)) first_missing++;
    std::vector<uint64_t> drop_overflows;
    for (unsigned drop = 0; drop < dropped_after; drop++) {
      for (const FeEdge& edge : h.fe_edges(band)) {
        if (edge.offered == resumed + drop + h.fe[band].lead_in()) drop_overflows.push_back(overflow_time(h, edge.half));
      }
    }
    const uint64_t overflow = drop_overflows.empty() ? 0 : drop_overflows.front();
    const uint64_t next = k + 1 < stops.size() ? last_befores[k + 1] + 1 : result.last_time + 1;
    std::vector<uint64_t> stalls;
    for (const auto& record : slip_events) {
      if ((record[2] >> 32) == 0 && record[1] > last_before && record[1] < next) stalls.push_back(record[1]);
    }
    bool overflow_seen = false;
    for (const auto& record : slip_events) overflow_seen = overflow_seen || (record[1] == overflow && (record[2] >> 32) == 1);
    std::printf("stop %zu (%llu samples): %u drops in the stretch, %u first writes after the stop dropped, last sample before "
                "it at T %llu, first missing at T %llu, overflow of the first drop at T %llu\n",
                k + 1, static_cast<unsigned long long>(stop.count), dropped_before, dropped_after,
                static_cast<unsigned long long>(last_before), static_cast<unsigned long long>(first_missing),
                static_cast<unsigned long long>(overflow));
    const std::string name = "stop " + std::to_string(k + 1);
    h.expect(dropped_after >= drops, name + ": the first " + std::to_string(drops) + " writes after the stop are dropped");
    for (size_t drop = 1; drop < drop_overflows.size(); drop++) {
      bool seen = false;
      for (const auto& record : slip_events) seen = seen || (record[1] == drop_overflows[drop] && (record[2] >> 32) == 1);
      const std::string which = name + ": drop " + std::to_string(drop + 1) + " after the stop";
      h.expect(is_overflow(drop_overflows[drop]), which + " has the model's overflow slip at the tick that handles it");
      h.expect(seen, which + " has an EV_FE_SLIP overflow at the tick that handles it");
    }
    h.expect(is_overflow(overflow), name + ": the model's overflow slip at the tick that handles the first drop");
    h.expect(overflow_seen, name + ": EV_FE_SLIP overflow at the tick that handles the first drop");
    h.expect_eq(stalls.size(), 1, name + ": one stall EV_FE_SLIP");
    h.expect_eq(stalls.front(), first_missing, name + ": stall EV_FE_SLIP at the T of the first missing sample");
  }

  // MODEL
  compare_slips(h, band, result.seen.events, model.slips());
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), model.slips().size(), "SLIPS equal to the model's slips");
  const uint64_t gap_end_seen = read_gap_end(h, band);
  const uint64_t gap_end_model = model_gap_end(model, &scenario, result.last_time);
  std::printf("GAP_END %llu, model %llu\n", static_cast<unsigned long long>(gap_end_seen),
              static_cast<unsigned long long>(gap_end_model));
  h.expect_eq(gap_end_seen, gap_end_model, "GAP_END equal to the model's");
  const uint32_t fault = h.lite_read_ok(fe_register(band, kFeFault));
  const uint32_t gaps = h.lite_read_ok(fe_register(band, kFeGaps));
  h.expect_eq(fault & 7u, (gaps != 0 ? 1u : 0u) | 2u, "FAULT slip set, band down clear, gap seen as GAPS shows");
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 8 & 1u, 1, "IRQ_STATUS front-end fault set");
  h.expect(events_of(result.seen.events, kEventFeDown).empty(), "a stop raises no EV_FE_DOWN");
  const uint64_t expected_samples = model_reads(h, counted, time_after) - model_reads(h, counted, time_before);
  std::printf("SAMPLES went up by %llu from T %llu to %llu, model %llu\n",
              static_cast<unsigned long long>(samples_after - samples_before), static_cast<unsigned long long>(time_before),
              static_cast<unsigned long long>(time_after), static_cast<unsigned long long>(expected_samples));
  h.expect_eq(samples_after - samples_before, expected_samples, "SAMPLES equal to the model's entries read and discarded");

  // SIGNAL TRUTH
  // Every valid measurement holds the code phase of the stream sample that the model delivers at its T.
  std::vector<double> worst(stops.size() + 1, 0);
  std::vector<unsigned> valid(stops.size() + 1, 0);
  uint64_t worst_time = 0;
  double worst_error = 0;
  for (const auto& record : result.seen.meas) {
    if (record_channel(record) >= plan.channels || !record_valid(record)) continue;
    size_t interval = 0;
    while (interval < stops.size() && record[1] >= gap_end + stops[interval].first) interval++;
    const double error = code_error(scenario, record, shift_at(hooks.delivery, record[1]));
    valid[interval]++;
    worst[interval] = std::max(worst[interval], std::fabs(error));
    if (std::fabs(error) > std::fabs(worst_error)) {
      worst_error = error;
      worst_time = record[1];
    }
  }
  for (size_t k = 0; k <= stops.size(); k++) {
    std::printf("%s: %u valid measurements, code phase within %.4f chips of the signal\n",
                k == 0 ? "before the stops" : ("after stop " + std::to_string(k)).c_str(), valid[k], worst[k]);
  }
  for (const auto& segment : hooks.delivery.segments) {
    std::printf("model: from T %llu, stream sample T - %llu\n", static_cast<unsigned long long>(segment.from),
                static_cast<unsigned long long>(segment.shift));
  }
  h.expect(std::fabs(worst_error) <= kCodeTolerance,
           "valid measurement at T " + std::to_string(worst_time) + " " + std::to_string(worst_error) +
               " chips from the code phase of the model's stream sample");
  h.expect(ready_to_stop(result.seen, plan.channels, 0, gap_end + fasts.front().first),
           "every channel tracks and has measured as the first fast stretch begins");
  list_differences(result);
  compare_case(h, plan, result);
}

// Stops of 1, 6 and 24 sample clocks on a full FIFO. The stop of 24 outlasts the fill.
void test_fe_full_stop(Harness& h) { run_full_stops(h, {1, 6, 24}); }

// The same stops after a stretch at 8 cycles a sample, whose length is chosen so that the first
// two writes after each stop are dropped.
void test_fe_full_stop_double(Harness& h) { run_full_stops(h, {1, 6, 24}, 8, 2); }

// LOST STOP
// Five stops of 40 sample clocks, each followed by 13 samples at 12 cycles, so every entry that
// ends a stop carries the missing samples still due while the FIFO fills behind it. The count of
// the sixth stop would pass 31, so that stop is lost and is an underflow at the T of its first
// missing sample. With ended_first the sixth stop is 32 to 36 samples long and its move is seen
// before that tick, so its entry carries the lost mark and the FIFO is flushed. Otherwise the
// sixth stop lasts 60 samples and that tick finds the FIFO empty.
constexpr unsigned kLostStops = 6;
constexpr unsigned kLostFastPeriod = 12;
constexpr uint64_t kLostFastCount = 13;

std::vector<Stretch> lost_plan(uint64_t first, uint64_t last_length) {
  std::vector<Stretch> plan;
  for (unsigned k = 0; k < kLostStops; k++) {
    const uint64_t length = k + 1 == kLostStops ? last_length : 40;
    plan.push_back(Stretch{first, length, 22, true});
    first += length;
    if (k + 1 < kLostStops) {
      plan.push_back(Stretch{first, kLostFastCount, kLostFastPeriod, false});
      first += kLostFastCount;
    }
  }
  return plan;
}

void run_lost_stop(Harness& h, bool ended_first) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 40000;
  plan.irq_enable = 1u << 8;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;

  TrackHooks hooks;
  std::vector<Stretch> chosen;
  std::vector<mls::Stop> stops;
  uint64_t gap_end = 0;
  uint64_t samples_before = 0;
  uint64_t time_before = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun& seen) {
    if (gap_end == 0) {
      gap_end = hooks.delivery.segments.front().from;
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the stops");
    }
    if (!chosen.empty() || !ready_to_stop(seen, plan.channels, 0, time)) return;
    const uint64_t first = time - gap_end + 300 + bench.random() % 50;
    std::vector<uint64_t> lengths = {60};
    if (ended_first) lengths = {32, 33, 34, 35, 36};
    bool found = false;
    for (uint64_t length : lengths) {
      chosen = lost_plan(first, length);
      const uint64_t end = chosen.back().first + chosen.back().count;
      const mls::FifoRun run = planned_run(bench, band, chosen, end + 100);
      std::printf("planned last stop of %llu: %u lost, %u ended by their move, most missing %u, %llu dropped\n",
                  static_cast<unsigned long long>(length), run.lost_stops, run.lost_entries, run.most_missing,
                  static_cast<unsigned long long>(run.dropped));
      found = run.lost_stops == 1 && (run.lost_entries == 1) == ended_first;
      if (found) break;
    }
    bench.expect(found, ended_first ? "a last stop whose move is seen before its lost tick" : "a lost last stop");
    apply_plan(bench, band, chosen);
    for (const Stretch& stretch : chosen) {
      if (stretch.stopped) stops.push_back(mls::Stop{stretch.first, stretch.count});
    }
    samples_before = read_mid_frame(bench, fe_register(band, kFeSamples), time_before);
    std::printf("T %llu: six stops from stream sample %llu, the last of %llu\n", static_cast<unsigned long long>(time),
                static_cast<unsigned long long>(first), static_cast<unsigned long long>(stops.back().count));
  };
  BandModel model;
  uint64_t samples_after = 0;
  uint64_t time_after = 0;
  mls::FifoRun counted;
  hooks.finish = [&](Harness& bench, uint64_t last_time) {
    samples_after = read_mid_frame(bench, fe_register(band, kFeSamples), time_after);
    counted = mls::fifo_run(band_writes(bench, band, 0), frame_start(bench), time_after + 1);
    model = band_model(bench, band, gap_end, last_time);
    hooks.delivery = mls::delivery_of(model.run);
  };
  h.record_fe_edges(band, true);
  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(stops.size(), kLostStops, "stops placed during the run");
  h.expect(result.last_time > gap_end + stops.back().first + 6000, "the run outlasts the last stop");

  // STATED OUTCOME
  // One stall slip per stop at the T of its first missing sample, the lost one included, and no
  // overflow. The band primes again after the lost stop, so the later samples come late.
  std::printf("model: %u lost stops, %u ended by their move, most missing %u, %llu dropped, %llu discarded\n",
              model.run.lost_stops, model.run.lost_entries, model.run.most_missing,
              static_cast<unsigned long long>(model.run.dropped), static_cast<unsigned long long>(model.run.discarded));
  h.expect_eq(model.run.lost_stops, 1, "the model loses one stop");
  h.expect_eq(model.run.lost_entries, ended_first ? 1 : 0, ended_first ? "the lost stop's entry carries the mark" :
                                                                           "the lost stop is still going at its tick");
  h.expect_eq(model.run.dropped, 0, "no write dropped");
  const auto slip_events = events_of(result.seen.events, kEventFeSlip);
  h.expect_eq(slip_events.size(), kLostStops, "one EV_FE_SLIP per stop");
  for (size_t k = 0; k < stops.size() && k < slip_events.size(); k++) {
    uint64_t last_before = 0;
    for (uint64_t time = 0; time < model.run.delivered.size(); time++) {
      const int64_t index = model.run.delivered[time];
      if (index >= 0 && index < static_cast<int64_t>(stops[k].first)) last_before = time;
    }
    std::printf("stop %zu (%llu samples): last sample before it at T %llu, EV_FE_SLIP at %llu\n", k + 1,
                static_cast<unsigned long long>(stops[k].count), static_cast<unsigned long long>(last_before),
                static_cast<unsigned long long>(slip_events[k][1]));
    h.expect_eq(slip_events[k][1], last_before + 1, "EV_FE_SLIP " + std::to_string(k) + " at the T of the first missing sample");
    h.expect_eq(slip_events[k][2], band, "EV_FE_SLIP " + std::to_string(k) + " arguments 0 and 1: band, underflow");
  }
  const uint64_t resumed = stops.back().first + stops.back().count;
  uint64_t resumed_at = 0;
  for (uint64_t time = 0; time < model.run.delivered.size(); time++) {
    if (model.run.delivered[time] >= static_cast<int64_t>(resumed) && resumed_at == 0) resumed_at = time;
  }
  std::printf("first sample delivered after the lost stop: stream sample %lld at T %llu\n",
              static_cast<long long>(model.at(resumed_at)), static_cast<unsigned long long>(resumed_at));

  // MODEL
  compare_slips(h, band, result.seen.events, model.slips());
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), model.slips().size(), "SLIPS equal to the model's slips");
  const uint64_t gap_end_seen = read_gap_end(h, band);
  const uint64_t gap_end_model = model_gap_end(model, &scenario, result.last_time);
  std::printf("GAP_END %llu, model %llu\n", static_cast<unsigned long long>(gap_end_seen),
              static_cast<unsigned long long>(gap_end_model));
  h.expect_eq(gap_end_seen, gap_end_model, "GAP_END equal to the model's");
  h.expect_eq(gap_end_model, resumed_at, "GAP_END at the first sample after the lost stop");
  const uint32_t fault = h.lite_read_ok(fe_register(band, kFeFault));
  const uint32_t gaps = h.lite_read_ok(fe_register(band, kFeGaps));
  h.expect_eq(fault & 7u, (gaps != 0 ? 1u : 0u) | 2u, "FAULT slip set, band down clear, gap seen as GAPS shows");
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 8 & 1u, 1, "IRQ_STATUS front-end fault set");
  h.expect(events_of(result.seen.events, kEventFeDown).empty(), "a stop raises no EV_FE_DOWN");
  const uint64_t expected_samples = model_reads(h, counted, time_after) - model_reads(h, counted, time_before);
  std::printf("SAMPLES went up by %llu from T %llu to %llu, model %llu\n",
              static_cast<unsigned long long>(samples_after - samples_before), static_cast<unsigned long long>(time_before),
              static_cast<unsigned long long>(time_after), static_cast<unsigned long long>(expected_samples));
  h.expect_eq(samples_after - samples_before, expected_samples, "SAMPLES equal to the model's entries read and discarded");

  // SIGNAL TRUTH
  uint64_t worst_time = 0;
  double worst_error = 0;
  unsigned valid_after = 0;
  for (const auto& record : result.seen.meas) {
    if (record_channel(record) >= plan.channels || !record_valid(record)) continue;
    const double error = code_error(scenario, record, shift_at(hooks.delivery, record[1]));
    valid_after += record[1] > resumed_at;
    if (std::fabs(error) > std::fabs(worst_error)) {
      worst_error = error;
      worst_time = record[1];
    }
  }
  for (const auto& segment : hooks.delivery.segments) {
    std::printf("model: from T %llu, stream sample T - %llu\n", static_cast<unsigned long long>(segment.from),
                static_cast<unsigned long long>(segment.shift));
  }
  std::printf("%u valid measurements after the lost stop, worst code error %.4f chips at T %llu\n", valid_after,
              worst_error, static_cast<unsigned long long>(worst_time));
  h.expect(std::fabs(worst_error) <= kCodeTolerance,
           "valid measurement at T " + std::to_string(worst_time) + " " + std::to_string(worst_error) +
               " chips from the code phase of the model's stream sample");
  list_differences(result);
  compare_case(h, plan, result);
}

void test_fe_lost_stop(Harness& h) { run_lost_stop(h, true); }
void test_fe_lost_stop_empty(Harness& h) { run_lost_stop(h, false); }

// LOST STOP AT ITS TICK
// The first five stops of the lost-stop plan leave the FIFO owing more than 32 ticks. A stretch at
// 26, 30 or 34 cycles a sample and one sample of a chosen period then place the last move before
// the sixth stop `tick` + 716 cycles before the tick of its first missing sample, on the model's
// run of the planned edges. The 32nd count of that stop comes 716 cycles after the move, and the
// stop of 60 samples is still going at the tick, so it is lost only for a positive `tick`. A
// count in the tick's own cycle is taken after the tick, so a `tick` of 0 is not lost.
constexpr unsigned kTieSlowPeriods[] = {26, 30, 34};
constexpr uint64_t kTieSlowMost = 20;
constexpr uint64_t kTieStop = 60;
constexpr int64_t kCount32 = 716;

std::vector<Stretch> tie_plan(uint64_t first, uint64_t slow, unsigned slow_period, unsigned last_period) {
  std::vector<Stretch> plan = lost_plan(first, kTieStop);
  uint64_t stop_first = plan.back().first;
  plan.pop_back();
  if (slow > 0) plan.push_back(Stretch{stop_first, slow, slow_period, false});
  plan.push_back(Stretch{stop_first + slow, 1, last_period, false});
  stop_first += slow + 1;
  plan.push_back(Stretch{stop_first, kTieStop, 22, true});
  return plan;
}

// Cycles from the 32nd count of the stop from stream sample `stop_first` to the tick of its
// first missing sample, which follows the last sample before the stop that the run delivers.
int64_t tie_offset(Harness& h, const mls::FifoRun& run, const std::vector<mls::FifoWrite>& writes, uint64_t stop_first) {
  uint64_t move = 0;
  for (const mls::FifoWrite& write : writes) {
    if (write.index + 1 == static_cast<int64_t>(stop_first)) move = write.half / 2 + 2;
  }
  uint64_t last_before = 0;
  for (uint64_t time = 0; time < run.delivered.size(); time++) {
    const int64_t index = run.delivered[time];
    if (index >= 0 && index < static_cast<int64_t>(stop_first)) last_before = time;
  }
  if (move == 0 || last_before == 0) throw Failure("no last move or sample before the stop");
  const uint64_t tick = frame_start(h) + 22 * (last_before + 1) - 1;
  return static_cast<int64_t>(tick) - static_cast<int64_t>(move) - kCount32;
}

void run_lost_tie(Harness& h, int tick) {
  const bool lost = tick > 0;
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 40000;
  plan.irq_enable = 1u << 8;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;

  TrackHooks hooks;
  std::vector<Stretch> chosen;
  std::vector<mls::Stop> stops;
  uint64_t gap_end = 0;
  uint64_t samples_before = 0;
  uint64_t time_before = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun& seen) {
    if (gap_end == 0) {
      gap_end = hooks.delivery.segments.front().from;
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the stops");
    }
    if (!chosen.empty() || !ready_to_stop(seen, plan.channels, 0, time)) return;
    const uint64_t first = time - gap_end + 300 + bench.random() % 50;

    // The last sample's period moves its move and leaves the tick of the first missing sample.
    auto planned_offset = [&](const std::vector<Stretch>& trial, mls::FifoRun& run) {
      const uint64_t stop_first = trial.back().first;
      const std::vector<mls::FifoWrite> writes = planned_writes(bench, band, trial, stop_first + kTieStop + 100);
      run = mls::fifo_run(writes, frame_start(bench), (writes.back().half / 2 - frame_start(bench)) / 22);
      return tie_offset(bench, run, writes, stop_first);
    };
    bool found = false;
    for (uint64_t attempt = 0; attempt < 3 * kTieSlowMost && !found; attempt++) {
      const uint64_t slow = attempt % kTieSlowMost;
      const unsigned slow_period = kTieSlowPeriods[attempt / kTieSlowMost];
      mls::FifoRun run;
      const int64_t period = 22 + planned_offset(tie_plan(first, slow, slow_period, 22), run) - tick;
      if (period < 1 || period > 34) continue;
      const std::vector<Stretch> trial = tie_plan(first, slow, slow_period, static_cast<unsigned>(period));
      const int64_t offset = planned_offset(trial, run);
      if (offset != tick) continue;
      std::printf("planned: %llu samples at %u cycles, the last at %lld, tick %lld cycles after the 32nd count: %u lost, "
                  "%u ended by their move, most missing %u, %llu dropped\n",
                  static_cast<unsigned long long>(slow), slow_period, static_cast<long long>(period),
                  static_cast<long long>(offset), run.lost_stops, run.lost_entries, run.most_missing,
                  static_cast<unsigned long long>(run.dropped));
      found = true;
      chosen = trial;
    }
    bench.expect(found, "a last move " + std::to_string(kCount32 + tick) + " cycles before the first missing tick");
    apply_plan(bench, band, chosen);
    for (const Stretch& stretch : chosen) {
      if (stretch.stopped) stops.push_back(mls::Stop{stretch.first, stretch.count});
    }
    samples_before = read_mid_frame(bench, fe_register(band, kFeSamples), time_before);
    std::printf("T %llu: six stops from stream sample %llu, the last from %llu\n", static_cast<unsigned long long>(time),
                static_cast<unsigned long long>(first), static_cast<unsigned long long>(stops.back().first));
  };
  BandModel model;
  uint64_t samples_after = 0;
  uint64_t time_after = 0;
  mls::FifoRun counted;
  hooks.finish = [&](Harness& bench, uint64_t last_time) {
    samples_after = read_mid_frame(bench, fe_register(band, kFeSamples), time_after);
    counted = mls::fifo_run(band_writes(bench, band, 0), frame_start(bench), time_after + 1);
    model = band_model(bench, band, gap_end, last_time);
    hooks.delivery = mls::delivery_of(model.run);
  };
  h.record_fe_edges(band, true);
  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(stops.size(), kLostStops, "stops placed during the run");
  h.expect(result.last_time > gap_end + stops.back().first + 6000, "the run outlasts the last stop");

  // STATED OUTCOME
  // The recorded edges give the planned cycles. Each stop raises one stall slip at the T of its
  // first missing sample, and only a count that no tick takes from is lost.
  const int64_t offset = tie_offset(h, model.run, band_writes(h, band, 0), stops.back().first);
  std::printf("model: tick %lld cycles after the 32nd count, %u lost stops, %u ended by their move, most missing %u, "
              "%llu dropped, %llu discarded\n",
              static_cast<long long>(offset), model.run.lost_stops, model.run.lost_entries, model.run.most_missing,
              static_cast<unsigned long long>(model.run.dropped), static_cast<unsigned long long>(model.run.discarded));
  h.expect_eq(static_cast<uint64_t>(offset + kCount32), static_cast<uint64_t>(tick + kCount32),
              "cycles from the last move to the first missing tick");
  h.expect_eq(model.run.lost_stops, lost ? 1 : 0, lost ? "the model loses the last stop" : "the model loses no stop");
  h.expect_eq(model.run.lost_entries, 0, "the last stop is still going at its tick");
  h.expect_eq(model.run.most_missing, 31, "the count reaches 31");
  const auto slip_events = events_of(result.seen.events, kEventFeSlip);
  std::vector<std::vector<uint64_t>> stall_events;
  for (const auto& record : slip_events) {
    if ((record[2] >> 32) == 0) stall_events.push_back(record);
  }
  h.expect(stall_events.size() >= kLostStops, "a stall EV_FE_SLIP for every stop");
  for (size_t k = 0; k < stops.size() && k < stall_events.size(); k++) {
    uint64_t last_before = 0;
    for (uint64_t time = 0; time < model.run.delivered.size(); time++) {
      const int64_t index = model.run.delivered[time];
      if (index >= 0 && index < static_cast<int64_t>(stops[k].first)) last_before = time;
    }
    std::printf("stop %zu (%llu samples): last sample before it at T %llu, EV_FE_SLIP at %llu\n", k + 1,
                static_cast<unsigned long long>(stops[k].count), static_cast<unsigned long long>(last_before),
                static_cast<unsigned long long>(stall_events[k][1]));
    h.expect_eq(stall_events[k][1], last_before + 1, "EV_FE_SLIP " + std::to_string(k) + " at the T of the first missing sample");
  }
  // A stop that is not lost leaves an entry carrying 31 missing samples, and the writes behind it
  // overflow the FIFO. A lost stop primes again from an empty FIFO and drops nothing.
  if (lost) h.expect_eq(model.run.dropped, 0, "no write dropped after the lost stop");
  if (!lost) h.expect(model.run.dropped > 0, "writes dropped behind the entry that carries the count");

  // MODEL
  compare_slips(h, band, result.seen.events, model.slips());
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), model.slips().size(), "SLIPS equal to the model's slips");
  const uint64_t gap_end_seen = read_gap_end(h, band);
  const uint64_t gap_end_model = model_gap_end(model, &scenario, result.last_time);
  std::printf("GAP_END %llu, model %llu\n", static_cast<unsigned long long>(gap_end_seen),
              static_cast<unsigned long long>(gap_end_model));
  h.expect_eq(gap_end_seen, gap_end_model, "GAP_END equal to the model's");
  const uint32_t fault = h.lite_read_ok(fe_register(band, kFeFault));
  const uint32_t gaps = h.lite_read_ok(fe_register(band, kFeGaps));
  h.expect_eq(fault & 7u, (gaps != 0 ? 1u : 0u) | 2u, "FAULT slip set, band down clear, gap seen as GAPS shows");
  h.expect_eq(h.lite_read_ok(kIrqStatus) >> 8 & 1u, 1, "IRQ_STATUS front-end fault set");
  h.expect(events_of(result.seen.events, kEventFeDown).empty(), "a stop raises no EV_FE_DOWN");
  const uint64_t expected_samples = model_reads(h, counted, time_after) - model_reads(h, counted, time_before);
  std::printf("SAMPLES went up by %llu from T %llu to %llu, model %llu\n",
              static_cast<unsigned long long>(samples_after - samples_before), static_cast<unsigned long long>(time_before),
              static_cast<unsigned long long>(time_after), static_cast<unsigned long long>(expected_samples));
  h.expect_eq(samples_after - samples_before, expected_samples, "SAMPLES equal to the model's entries read and discarded");

  // SIGNAL TRUTH
  uint64_t worst_time = 0;
  double worst_error = 0;
  for (const auto& record : result.seen.meas) {
    if (record_channel(record) >= plan.channels || !record_valid(record)) continue;
    const double error = code_error(scenario, record, shift_at(hooks.delivery, record[1]));
    if (std::fabs(error) > std::fabs(worst_error)) {
      worst_error = error;
      worst_time = record[1];
    }
  }
  for (const auto& segment : hooks.delivery.segments) {
    std::printf("model: from T %llu, stream sample T - %llu\n", static_cast<unsigned long long>(segment.from),
                static_cast<unsigned long long>(segment.shift));
  }
  h.expect(std::fabs(worst_error) <= kCodeTolerance,
           "valid measurement at T " + std::to_string(worst_time) + " " + std::to_string(worst_error) +
               " chips from the code phase of the model's stream sample");
  list_differences(result);
  compare_case(h, plan, result);
}

void test_fe_lost_tie_early(Harness& h) { run_lost_tie(h, -1); }
void test_fe_lost_tie(Harness& h) { run_lost_tie(h, 0); }
void test_fe_lost_tie_late(Harness& h) { run_lost_tie(h, 1); }

// T of the first bad sample of a band whose sample-domain reset is taken at the edge of the
// given stream sample: the core sees the band down in cycle floor(h / 2) + 2 of that edge.
uint64_t down_time(Harness& h, unsigned band, uint64_t index) {
  for (const FeEdge& edge : h.fe_edges(band)) {
    if (edge.offered == index + h.fe[band].lead_in()) return (edge.half / 2 + 2 - frame_start(h)) / 22 + 1;
  }
  throw Failure("no edge recorded for the first sample of the reset");
}

// SAMPLE-DOMAIN RESET WHILE TRACKING
// The band's own reset is held for 1,000 sample clocks. The band goes down, which is no slip,
// and primes again from an empty FIFO, so every sample after the reset keeps its true T.
void test_fe_sample_reset_track(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 64000;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;
  const uint64_t reset_length = 1000;

  // The reset comes once the channels track, and the poll before it runs on to its middle,
  // because polls are about 1,000 samples apart.
  TrackHooks hooks;
  unsigned phase = 0;
  uint64_t gap_end = 0;
  uint64_t reset_first = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun& seen) {
    if (phase == 0) {
      gap_end = hooks.delivery.segments.front().from;
      reset_first = time - gap_end + 28000 + h.random() % 100;
      bench.fe[band].add_reset(reset_first, reset_length);
      std::printf("sample-domain reset of %llu clocks from stream sample %llu\n",
                  static_cast<unsigned long long>(reset_length), static_cast<unsigned long long>(reset_first));
      phase = 1;
    } else if (phase == 1 && time + 1500 >= gap_end + reset_first) {
      bench.lite_write_ok(fe_register(band, kFeFault), 0x7);
      bench.cycles(22 * (gap_end + reset_first + reset_length / 2 - time));
      const uint32_t status = bench.lite_read_ok(kStatus);
      bench.expect_eq(status >> (2 + band) & 1u, 1, "STATUS band down during its reset");
      phase = 2;
    } else if (phase == 2 && time > gap_end + reset_first + reset_length + 200) {
      // The fourth edge with the reset released writes the first entry, and the band primes
      // from an empty FIFO, so that sample comes at its true T.
      const uint64_t first_write = reset_first + reset_length + 3;
      std::vector<mls::FifoWrite> writes;
      for (const mls::FifoWrite& write : band_writes(bench, band, 0)) {
        if (write.index >= static_cast<int64_t>(first_write)) writes.push_back(write);
      }
      const mls::FifoRun after = mls::fifo_run(writes, frame_start(bench), time - 2);
      const uint64_t resumed = read_gap_end(bench, band);
      std::printf("first good sample after the reset at %llu, model %llu, stream sample %llu\n",
                  static_cast<unsigned long long>(resumed), static_cast<unsigned long long>(after.first_pop),
                  static_cast<unsigned long long>(first_write));
      bench.expect_eq(after.delivered.at(after.first_pop), first_write, "the model delivers the first write first");
      bench.expect_eq(after.first_pop, gap_end + first_write, "the model delivers it at its true T");
      bench.expect_eq(resumed, after.first_pop, "GAP_END after the reset equal to the model's");
      // The core sees the band down from the second core edge after the sample edge that takes
      // the reset. The entries in the FIFO are lost with the write side, so the bad samples begin
      // at the tick that ends that frame, whose T EV_FE_DOWN carries.
      const uint64_t down = down_time(bench, band, reset_first);
      const auto downs = events_of(seen.events, kEventFeDown);
      bench.expect_eq(downs.size(), 1, "one EV_FE_DOWN by the end of the reset");
      std::printf("EV_FE_DOWN at %llu, expected %llu, %lld samples from the first sample of the reset\n",
                  static_cast<unsigned long long>(downs.front()[1]), static_cast<unsigned long long>(down),
                  static_cast<long long>(down) - static_cast<long long>(gap_end + reset_first));
      bench.expect_eq(downs.front()[1], down, "EV_FE_DOWN at the T of the band's first bad sample");
      hooks.delivery.holes.emplace_back(down, after.first_pop);
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "a band going down is no slip");
      const uint32_t fault = bench.lite_read_ok(fe_register(band, kFeFault));
      bench.expect_eq(fault >> 1 & 3u, 2, "FAULT band down set, slip clear");
      bench.expect_eq(bench.lite_read_ok(kStatus) >> band & 5u, 1, "band primed again and not down");
      phase = 3;
    }
  };
  h.record_fe_edges(band, true);
  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(phase, 3, "the reset was checked during the run");
  h.expect(events_of(result.seen.events, kEventFeSlip).empty(), "no EV_FE_SLIP");
  const auto downs = events_of(result.seen.events, kEventFeDown);
  h.expect_eq(downs.size(), 1, "one EV_FE_DOWN");
  list_differences(result);
  compare_case(h, plan, result);
  expect_valid_after(h, result.seen, plan.channels, hooks.delivery.holes.front().second);
}

// BAND ENABLE WHILE TRACKING
// The other band is enabled, disabled and enabled again while the tracked band runs. No enable
// raises a slip or an event on either band, and the tracked band's records stay the model's.
void test_fe_enable_no_slip(Harness& h) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 24000;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;
  const unsigned other = 1 - band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  const uint32_t own = (1u << band) | (format << (2 + band));
  h.fe[other].set_random(true, h.build.sample_width);

  TrackHooks hooks;
  unsigned phase = 0;
  hooks.poll = [&](Harness& bench, uint64_t, const TrackRun&) {
    if (phase == 0) {
      bench.lite_write_ok(kIrqStatus, 0xFFFF);
      bench.lite_write_ok(kErrStatus, 0xFF);
      bench.lite_write_ok(fe_register(band, kFeFault), 0x7);
    }
    if (phase == 0 || phase == 2) bench.lite_write_ok(kCtrl, own | 1u << other);
    if (phase == 1) bench.lite_write_ok(kCtrl, own);
    if (phase == 3) {
      bench.expect_eq(bench.lite_read_ok(kStatus) & 3u, 3, "both bands primed");
      for (unsigned b = 0; b < 2; b++) {
        bench.expect_eq(bench.lite_read_ok(fe_register(b, kFeSlips)), 0, "no slip on band " + std::to_string(b));
        bench.expect_eq(bench.lite_read_ok(fe_register(b, kFeFault)) >> 1 & 3u, 0,
                        "no slip or down flag on band " + std::to_string(b));
      }
      bench.expect_eq(bench.lite_read_ok(kIrqStatus) >> 8 & 1u, 0, "no front-end interrupt");
      bench.expect_eq(bench.lite_read_ok(kErrStatus) >> 6 & 3u, 0, "no front-end error");
    }
    phase++;
  };
  TrackResult result = run_case(h, plan, hooks);
  h.expect(phase > 4, "the enables were checked during the run");
  for (const auto& record : result.seen.events) {
    h.expect(event_code(record) != kEventFeSlip && event_code(record) != kEventFeDown, "no front-end event");
  }
  compare_case(h, plan, result);
}

// DEPTH OF A STOP
// Once every channel tracks, each plan builds up a fill or a debt and then stops the band. The
// stretch lengths are chosen on the model's run of the planned edges so that the last stop ends
// with the planned count and depth (fill, samples owed by the entries ahead and count) at its
// move. The band then runs at 22 cycles a sample. A stop of depth 14 or less is absorbed: one
// stall slip, no drop, the fill back at the depth and every later sample at its T. A deeper one
// overflows: one stall slip, at least one dropped write with its overflow slip, and the later
// samples come early. Every shift of the stream comes after a slip in the bad samples before it,
// or skips only dropped writes whose overflow slip came before it.
struct DepthStop {
  uint64_t first_stop = 0;  // after a stretch at 20 cycles, a stop before the second stretch
  unsigned period = 20;     // cycles a sample of the second stretch
  uint64_t length = 1;      // the stop whose depth is planned
  unsigned count = 1;       // its count at the move that ends it
  unsigned depth = 14;      // 0 for any
  bool owed = false;        // the entries ahead still owe samples at that move
  unsigned debts = 0;       // instead, stops of 40 each refilled by 13 samples at 12 cycles
};

constexpr uint64_t kDepthSpacing = 4000;
constexpr unsigned kAbsorbed = 14;

const mls::StopDepth* depth_of(const mls::FifoRun& run, const mls::Stop& stop) {
  for (const auto& depth : run.depths) {
    if (depth.index == static_cast<int64_t>(stop.first + stop.count)) return &depth;
  }
  return nullptr;
}

// Stretches of one plan from stream sample first, with the stop whose depth is planned last. A
// plan without a second stretch takes second as samples added to its stop.
std::vector<Stretch> depth_plan(const DepthStop& target, uint64_t first, uint64_t fast, uint64_t second) {
  std::vector<Stretch> plan;
  uint64_t next = first;
  if (target.debts != 0) {
    for (unsigned k = 0; k < target.debts; k++) {
      plan.push_back(Stretch{next, 40, 22, true});
      plan.push_back(Stretch{next + 40, 13, 12, false});
      next += 53;
    }
    plan.push_back(Stretch{next, fast, 22, true});
    return plan;
  }
  plan.push_back(Stretch{next, fast, kFastPeriod, false});
  next += fast;
  if (target.first_stop == 0 && target.period == kFastPeriod) {
    plan.push_back(Stretch{next, target.length + second, 22, true});
    return plan;
  }
  if (target.first_stop != 0) plan.push_back(Stretch{next, target.first_stop, 22, true});
  next += target.first_stop;
  plan.push_back(Stretch{next, second, target.period, false});
  plan.push_back(Stretch{next + second, target.length, 22, true});
  return plan;
}

void run_depth_stops(Harness& h, const std::vector<DepthStop>& plans) {
  TrackCase plan;
  plan.scenario = "track_l1c";
  plan.channels = h.build.channels;
  plan.length = 40000 + kDepthSpacing * plans.size();
  plan.irq_enable = 1u << 8;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const unsigned band = scenario.config.band;

  // PLANS
  TrackHooks hooks;
  std::vector<Stretch> chosen;
  std::vector<mls::Stop> stops;
  std::vector<uint64_t> starts;
  uint64_t gap_end = 0;
  hooks.poll = [&](Harness& bench, uint64_t time, const TrackRun& seen) {
    if (gap_end == 0) {
      gap_end = hooks.delivery.segments.front().from;
      bench.expect_eq(bench.lite_read_ok(fe_register(band, kFeSlips)), 0, "no slip before the stops");
    }
    if (!stops.empty() || !ready_to_stop(seen, plan.channels, 0, time)) return;
    for (size_t k = 0; k < plans.size(); k++) {
      const DepthStop& target = plans[k];
      uint64_t first = time - gap_end + 300 + kDepthSpacing * k + bench.random() % 50;

      // An absorbed stop leaves the fill at its depth, so a stretch at 24 cycles first brings it
      // back to 8.
      for (uint64_t slow = 0; k != 0 && slow < 200; slow += 2) {
        std::vector<Stretch> drained = chosen;
        if (slow != 0) drained.push_back(Stretch{first, slow, kSlowPeriod, false});
        const mls::FifoRun run = planned_run(bench, band, drained, first + slow + 40);
        if (run.fill.back() > 8) continue;
        chosen = drained;
        if (slow != 0) std::printf("plan %zu: %llu samples at 24 cycles bring the fill to %u\n", k + 1,
                                   static_cast<unsigned long long>(slow), run.fill.back());
        first += slow + 40;
        break;
      }
      const bool two_stage = target.first_stop != 0 || target.period != kFastPeriod;
      const uint64_t seconds = target.debts != 0 ? 1 : two_stage ? 40 : target.length > 1 ? 12 : 1;
      bool found = false;
      std::vector<Stretch> trial;
      for (uint64_t fast = target.debts != 0 ? 20 : 36; fast < (target.debts != 0 ? 45 : 72) && !found; fast++) {
        for (uint64_t second = two_stage ? 1 : 0; second < seconds && !found; second++) {
          trial = chosen;
          for (const Stretch& stretch : depth_plan(target, first, fast, second)) trial.push_back(stretch);
          const mls::Stop stop{trial.back().first, trial.back().count};
          const mls::FifoRun run = planned_run(bench, band, trial, stop.first + stop.count + 60);
          const mls::StopDepth* depth = depth_of(run, stop);
          bool clean = true;
          for (int64_t index : run.dropped_indices) {
            clean = clean && (index < static_cast<int64_t>(first) || index >= static_cast<int64_t>(stop.first + stop.count));
          }
          found = clean && depth != nullptr && run.lost_stops == 0 && depth->count == target.count &&
                  (target.depth == 0 || depth->depth() == target.depth) && (depth->owed != 0) == target.owed;
          if (found) {
            std::printf("T %llu: plan %zu from stream sample %llu, stretches %llu and %llu, stop of %llu with count %u, "
                        "fill %u and %u owed at its move\n",
                        static_cast<unsigned long long>(time), k + 1, static_cast<unsigned long long>(first),
                        static_cast<unsigned long long>(fast), static_cast<unsigned long long>(second),
                        static_cast<unsigned long long>(stop.count), depth->count, depth->fill, depth->owed);
          }
        }
      }
      bench.expect(found, "stretches that end stop " + std::to_string(k + 1) + " with count " +
                              std::to_string(target.count) + " and depth " + std::to_string(target.depth));
      chosen = trial;
      starts.push_back(first);
      stops.push_back(mls::Stop{trial.back().first, trial.back().count});
    }
    apply_plan(bench, band, chosen);
  };
  BandModel model;
  hooks.finish = [&](Harness& bench, uint64_t last_time) {
    model = band_model(bench, band, gap_end, last_time);
    hooks.delivery = mls::delivery_of(model.run);
  };
  h.record_fe_edges(band, true);
  TrackResult result = run_case(h, plan, hooks);
  h.expect_eq(stops.size(), plans.size(), "stops placed during the run");
  h.expect(result.last_time > gap_end + stops.back().first + 14000, "the run outlasts the last stop");

  // STATED OUTCOME OF EACH STOP
  const auto slip_events = events_of(result.seen.events, kEventFeSlip);
  for (size_t k = 0; k < stops.size(); k++) {
    const mls::Stop& stop = stops[k];
    const std::string name = "stop " + std::to_string(k + 1);
    const mls::StopDepth* depth = depth_of(model.run, stop);
    h.expect(depth != nullptr, name + ": the model sees the move that ends it with a count");
    if (depth == nullptr) continue;
    const unsigned total = depth->depth();
    h.expect_eq(depth->count, plans[k].count, name + ": count at the move as planned");
    if (plans[k].depth != 0) h.expect_eq(total, plans[k].depth, name + ": depth at the move as planned");

    // Samples of this stop lie from the last sample before it to the next plan
    uint64_t last_before = 0;
    uint64_t resumed_at = 0;
    uint64_t window_end = result.last_time + 1;
    for (uint64_t time = 0; time < model.run.delivered.size(); time++) {
      const int64_t index = model.run.delivered[time];
      if (index >= 0 && index < static_cast<int64_t>(stop.first)) last_before = time;
      if (index >= static_cast<int64_t>(stop.first + stop.count) && resumed_at == 0) resumed_at = time;
      if (k + 1 < stops.size() && index >= 0 && index < static_cast<int64_t>(starts[k + 1])) window_end = time + 1;
    }
    std::string delivered;
    for (uint64_t time = last_before - 1; time < resumed_at + 24 && time < window_end; time++) {
      delivered += " " + std::to_string(model.at(time));
    }
    std::printf("%s: stream samples from T %llu:%s\n", ("stop " + std::to_string(k + 1)).c_str(),
                static_cast<unsigned long long>(last_before - 1), delivered.c_str());
    const uint64_t first_missing = last_before + 1;
    std::vector<uint64_t> stalls;
    std::vector<uint64_t> overflows;
    for (const auto& record : slip_events) {
      if (record[1] <= last_before || record[1] >= window_end) continue;
      ((record[2] >> 32) == 1 ? overflows : stalls).push_back(record[1]);
      h.expect_eq(record[2] & 0xFFFFFFFFu, band, name + ": EV_FE_SLIP argument 0 is the band");
    }
    const int64_t next_plan = k + 1 < stops.size() ? static_cast<int64_t>(starts[k + 1]) : INT64_MAX;
    unsigned drops = 0;
    for (int64_t index : model.run.dropped_indices) {
      drops += index >= static_cast<int64_t>(stop.first + stop.count) && index < next_plan;
    }
    int64_t later = 0;  // shift of the stream well after the stop
    const uint64_t settled = std::min<uint64_t>(window_end - 1, resumed_at + 200);
    if (model.at(settled) >= 0) later = static_cast<int64_t>(settled) - model.at(settled);
    const int64_t before = static_cast<int64_t>(last_before) - model.at(last_before);
    // The sample edges after the stop, which run at 22 cycles, fall in one frame cycle
    const uint64_t edge_cycle = (move_of(h, band, depth->index) - 2 - frame_start(h)) % 22;
    std::printf("%s (%llu samples): count %u, fill %u, owed %u, depth %u, sample edges in frame cycle %llu; last sample "
                "before it at T %llu, next at T %llu, shift %lld then %lld, %u drops, stall EV_FE_SLIP at",
                name.c_str(), static_cast<unsigned long long>(stop.count), depth->count, depth->fill, depth->owed, total,
                static_cast<unsigned long long>(edge_cycle),
                static_cast<unsigned long long>(last_before), static_cast<unsigned long long>(resumed_at),
                static_cast<long long>(before), static_cast<long long>(later), drops);
    for (uint64_t time : stalls) std::printf(" %llu", static_cast<unsigned long long>(time));
    std::printf(", overflow at");
    for (uint64_t time : overflows) std::printf(" %llu", static_cast<unsigned long long>(time));
    std::printf("\n");
    h.expect_eq(stalls.size(), 1, name + ": one stall EV_FE_SLIP");
    h.expect(!stalls.empty() && stalls.front() == first_missing, name + ": stall EV_FE_SLIP at the T of its first missing sample");
    if (total <= kAbsorbed) {
      h.expect_eq(drops, 0, name + ": absorbed, no write dropped");
      h.expect(overflows.empty(), name + ": absorbed, no overflow EV_FE_SLIP");
      h.expect_eq(later, before, name + ": absorbed, later samples keep their T");
      h.expect_eq(model.run.fill.at(resumed_at), total, name + ": the fill comes back to the depth");
    } else {
      h.expect(drops != 0, name + ": too deep, a write is dropped");
      h.expect(!overflows.empty() && overflows.front() > first_missing, name + ": an overflow EV_FE_SLIP after the first missing sample");
      h.expect(later < before, name + ": too deep, later samples come early");
    }
  }

  // EVERY SHIFT BEHIND A SLIP
  // A shift follows a slip in the bad samples before it, or skips only dropped writes, whose
  // overflow slip came when the drop was seen.
  for (size_t k = 1; k < hooks.delivery.segments.size(); k++) {
    const uint64_t from = hooks.delivery.segments[k].from;
    uint64_t hole_first = from;
    for (const auto& [first, end] : hooks.delivery.holes) {
      if (end == from) hole_first = first;
    }
    bool slipped = false;
    for (const auto& record : slip_events) slipped = slipped || (record[1] >= hole_first && record[1] < from);
    bool skipped_drops = hole_first == from && model.at(from - 1) >= 0;
    for (int64_t index = model.at(from - 1) + 1; skipped_drops && index < model.at(from); index++) {
      skipped_drops = std::find(model.run.dropped_indices.begin(), model.run.dropped_indices.end(), index) !=
                      model.run.dropped_indices.end();
    }
    bool overflow_before = false;
    for (const auto& record : slip_events) overflow_before = overflow_before || ((record[2] >> 32) == 1 && record[1] < from);
    std::printf("model: from T %llu, stream sample T - %llu, %s\n", static_cast<unsigned long long>(from),
                static_cast<unsigned long long>(hooks.delivery.segments[k].shift),
                hole_first != from ? ("after bad samples from T " + std::to_string(hole_first)).c_str()
                                   : "past dropped writes");
    h.expect(slipped || (skipped_drops && overflow_before),
             "the shift from T " + std::to_string(from) + " follows an EV_FE_SLIP in the bad samples before it, or skips only dropped writes");
  }

  // MODEL
  compare_slips(h, band, result.seen.events, model.slips());
  h.expect_eq(h.lite_read_ok(fe_register(band, kFeSlips)), model.slips().size(), "SLIPS equal to the model's slips");
  const uint64_t gap_end_seen = read_gap_end(h, band);
  const uint64_t gap_end_model = model_gap_end(model, &scenario, result.last_time);
  std::printf("GAP_END %llu, model %llu\n", static_cast<unsigned long long>(gap_end_seen),
              static_cast<unsigned long long>(gap_end_model));
  h.expect_eq(gap_end_seen, gap_end_model, "GAP_END equal to the model's");
  const uint32_t fault = h.lite_read_ok(fe_register(band, kFeFault));
  const uint32_t gaps = h.lite_read_ok(fe_register(band, kFeGaps));
  h.expect_eq(fault & 7u, (gaps != 0 ? 1u : 0u) | 2u, "FAULT slip set, band down clear, gap seen as GAPS shows");
  h.expect(events_of(result.seen.events, kEventFeDown).empty(), "a stop raises no EV_FE_DOWN");

  // SIGNAL TRUTH
  uint64_t worst_time = 0;
  double worst_error = 0;
  std::vector<unsigned> valid(stops.size() + 1, 0);
  for (const auto& record : result.seen.meas) {
    if (record_channel(record) >= plan.channels || !record_valid(record)) continue;
    size_t interval = 0;
    while (interval < stops.size() && record[1] >= gap_end + stops[interval].first) interval++;
    valid[interval]++;
    const double error = code_error(scenario, record, shift_at(hooks.delivery, record[1]));
    if (std::fabs(error) > std::fabs(worst_error)) {
      worst_error = error;
      worst_time = record[1];
    }
  }
  for (size_t k = 0; k <= stops.size(); k++) {
    std::printf("%s: %u valid measurements\n", k == 0 ? "before the stops" : ("after stop " + std::to_string(k)).c_str(),
                valid[k]);
  }
  std::printf("worst code error %.4f chips at T %llu\n", worst_error, static_cast<unsigned long long>(worst_time));
  h.expect(std::fabs(worst_error) <= kCodeTolerance,
           "valid measurement at T " + std::to_string(worst_time) + " " + std::to_string(worst_error) +
               " chips from the code phase of the model's stream sample");
  // Absorbed stops move no sample, so the valid measurements after the last of them check the T
  // of every later sample. Every band's channels see the same stream, so one channel is enough.
  bool every_absorbed = true;
  for (const DepthStop& target : plans) every_absorbed = every_absorbed && target.depth != 0 && target.depth <= kAbsorbed;
  if (every_absorbed) h.expect(valid.back() >= 2, "valid measurements after the last stop to check against the signal");
  list_differences(result);
  compare_case(h, plan, result);
}

// Depth 14 from a fill of 13 and a stop of 1, from a stop of 16 to 27 that runs the FIFO empty
// with a count of 13, and from a stop of 1 behind entries that still owe samples of an earlier stop.
void test_fe_depth_absorbed(Harness& h) {
  run_depth_stops(h, {DepthStop{0, 20, 1, 1, 14, false}, DepthStop{0, 20, 16, 13, 14, false},
                      DepthStop{13, 20, 1, 1, 14, true}});
}

// Depth 15 from a stop of 1 behind entries that still owe samples, and from a stop of 20 that
// runs the FIFO empty with a count of 14.
void test_fe_depth_overflow(Harness& h) {
  run_depth_stops(h, {DepthStop{13, 20, 1, 1, 15, true}, DepthStop{1, 16, 20, 14, 15, false}});
}

// Five stops of 40, each refilled at 12 cycles a sample, leave a debt behind which a last stop
// ends with a count of 30, and in a second plan 31, whatever its depth.
void test_fe_depth_debt(Harness& h) {
  DepthStop thirty;
  thirty.count = 30;
  thirty.depth = 0;
  thirty.debts = 5;
  DepthStop most = thirty;
  most.count = 31;
  run_depth_stops(h, {thirty, most});
}

const TestRegistrar kFeStallTrack("fe_stall_track", test_fe_stall_track);
const TestRegistrar kFeStallDwell("fe_stall_dwell", test_fe_stall_dwell);
const TestRegistrar kFeOverrun21("fe_overrun_21", test_fe_overrun_21);
const TestRegistrar kFeOverrun20("fe_overrun_20", test_fe_overrun_20);
const TestRegistrar kFeSampleResetTrack("fe_sample_reset_track", test_fe_sample_reset_track);
const TestRegistrar kFeEnableNoSlip("fe_enable_no_slip", test_fe_enable_no_slip);
const TestRegistrar kFeFastStop("fe_fast_stop", test_fe_fast_stop);
const TestRegistrar kFeFastLongStop("fe_fast_long_stop", test_fe_fast_long_stop);
const TestRegistrar kFeFullStop("fe_full_stop", test_fe_full_stop);
const TestRegistrar kFeFullStopDouble("fe_full_stop_double", test_fe_full_stop_double);
const TestRegistrar kFeLostStop("fe_lost_stop", test_fe_lost_stop);
const TestRegistrar kFeLostStopEmpty("fe_lost_stop_empty", test_fe_lost_stop_empty);
const TestRegistrar kFeLostTieEarly("fe_lost_tie_early", test_fe_lost_tie_early);
const TestRegistrar kFeLostTie("fe_lost_tie", test_fe_lost_tie);
const TestRegistrar kFeLostTieLate("fe_lost_tie_late", test_fe_lost_tie_late);
const TestRegistrar kFeDepthAbsorbed("fe_depth_absorbed", test_fe_depth_absorbed);
const TestRegistrar kFeDepthOverflow("fe_depth_overflow", test_fe_depth_overflow);
const TestRegistrar kFeDepthDebt("fe_depth_debt", test_fe_depth_debt);

}  // namespace

}  // namespace tb
