#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "tests_common.h"

namespace tb {

namespace {

// REGISTERS AND CODES
constexpr uint16_t kUpdateDelay = 0x030;
constexpr uint16_t kLossPli = 0x484;
constexpr uint16_t kSlipThr = 0x494;
constexpr uint16_t kCmdDrops = 0x49C;
constexpr uint16_t kCoastCtrl = 0x4A0;
constexpr uint16_t kPullinLimit = 0x4A4;
constexpr uint16_t kReacqCtrl = 0x4A8;
constexpr uint16_t kReacqDwell = 0x52C;
constexpr uint16_t kReacqFound = 0x538;
constexpr unsigned kEventLossOfLock = 0x03;
constexpr unsigned kEventLost = 0x04;
constexpr unsigned kEventLoadLate = 0x05;
constexpr unsigned kEventUpdateLate = 0x06;
constexpr unsigned kEventReloadFail = 0x0B;
constexpr unsigned kEventSync = 0x10;
constexpr unsigned kEventCycleSlip = 0x11;
constexpr unsigned kEventChanError = 0x16;
constexpr unsigned kIdle = 0;
constexpr unsigned kPullIn = 1;
constexpr unsigned kTrack = 2;
constexpr unsigned kCoast = 3;
constexpr unsigned kReacq = 4;
constexpr unsigned kLost = 5;
constexpr unsigned kError = 6;
constexpr uint32_t kTmboc = 0x20000051u;
const char* const kStateNames[] = {"IDLE", "PULL_IN", "TRACK", "COAST", "REACQ", "LOST", "ERROR", "?"};

unsigned code_of(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
unsigned channel_of(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned state_of(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 7u; }

// STATE WALK
// Every channel tracks one L1C signal on 31-chip dumps. The lock test always passes and the
// loss test always fails, so a start runs PULL_IN for three dumps, TRACK for two, COAST for
// six, and then REACQ for six or LOST at once, depending on REACQ_ATTEMPTS. Host stops and
// failing reloads are placed by the model in the state each one is meant to meet.
class StateWalk {
 public:
  explicit StateWalk(Harness& harness) : h(harness) {}

  void setup();
  void run();

 private:
  // Schedule of one channel alone from a start, from a single-channel model.
  struct Preview {
    std::vector<std::pair<uint64_t, unsigned>> dumps;  // sample and state after each dump
    uint64_t parity_dump = 0;
  };

  mls::Sample sample_at(uint64_t time) const;
  double chip_at(uint64_t time) const;
  uint64_t mid_dump(uint64_t after) const;
  Preview preview(uint64_t stamp, const mls::TrackStart& start, int word, uint64_t length) const;
  int choose_word(uint64_t stamp, unsigned state) const;
  unsigned choose_start(uint64_t& stamp, unsigned state) const;
  uint64_t first_dump_in(const Preview& schedule, unsigned state) const;
  void advance_to(uint64_t time);
  void drain();
  void load(unsigned channel, int word);
  uint64_t start(unsigned channel, uint64_t stamp, int word);
  void stop(unsigned channel, uint64_t time, unsigned expected);
  void set_attempts(unsigned attempts);
  void wait_error(unsigned channel);

  Harness& h;
  mls::Scenario scenario;
  mls::ChannelConfig config;
  mls::LoopSettings settings;
  mls::LoopSettings initial;  // settings before the first write of the walk
  unsigned band = 0;
  unsigned width = 4;
  unsigned format = 0;
  uint64_t gap_end = 0;
  FrameClock clock;
  Ring events;
  Ring corr;
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<std::vector<uint64_t>> seen_corr;
  std::multimap<uint64_t, std::function<void(mls::TrackModel&)>> actions;
  uint64_t first_action = 0;
  unsigned loads = 0;
  unsigned failing = 0;
  std::set<std::string> planned;  // state changes that the walk places
};

mls::Sample StateWalk::sample_at(uint64_t time) const {
  if (time < gap_end || time >= gap_end + scenario.samples.size()) return mls::Sample{0, 0, true};
  return mls::to_level(scenario.samples[time - gap_end], width, format);
}

double StateWalk::chip_at(uint64_t time) const {
  const double elapsed = static_cast<double>(time) - static_cast<double>(gap_end);
  return std::fmod(scenario.value("chip_at_sample0") + scenario.value("code_rate") * elapsed, config.code_len);
}

// First sample at or after the given one in the middle of an integration, so that a host
// write there is far from every dump of the tracking channels.
uint64_t StateWalk::mid_dump(uint64_t after) const {
  uint64_t time = after;
  while (std::fabs(std::fmod(chip_at(time), config.dump_chips) - config.dump_chips / 2.0) > 1.0) time++;
  return time;
}

StateWalk::Preview StateWalk::preview(uint64_t stamp, const mls::TrackStart& start, int word, uint64_t length) const {
  mls::TrackModel model(h.build, kTmboc, settings);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  if (word >= 0) model.corrupt_word(0, static_cast<unsigned>(word));
  for (uint64_t time = stamp; time < stamp + length; time++) model.step(sample_at(time), mls::Sample{}, time);
  Preview schedule;
  for (const auto& record : model.corr_records) {
    schedule.dumps.emplace_back(record[1], (record[0] >> 16) & 7u);
    if (((record[0] >> 25) & 1u) && schedule.parity_dump == 0) schedule.parity_dump = record[1];
  }
  return schedule;
}

// A word whose first read after a start in the given sample falls in the given state, well
// inside an integration, so that its failed reload is reported before the next dump. -1 when
// none does.
int StateWalk::choose_word(uint64_t stamp, unsigned state) const {
  const unsigned words = (config.code_len + 31) / 32;
  const uint64_t apply = stamp + settings.update_delay;
  const mls::TrackStart start = truth_at(scenario, gap_end, apply);
  const unsigned first = start.chip / 32;
  for (unsigned offset = 2; offset + 1 < words; offset++) {
    const unsigned word = (first + offset) % words;
    const Preview schedule = preview(stamp, start, static_cast<int>(word), 4092 + 1000);
    if (schedule.parity_dump == 0) continue;
    uint64_t read = apply;
    while (static_cast<unsigned>(chip_at(read + 1)) / 32 != (word + words - 1) % words) read++;
    unsigned before = kPullIn;
    uint64_t previous = apply;
    for (const auto& [sample, after] : schedule.dumps) {
      if (sample >= schedule.parity_dump) break;
      before = after;
      previous = sample;
    }
    if (before == state && read >= previous + 12 && read + 45 <= schedule.parity_dump) {
      std::printf("word %u read near %llu in %s, its dump at %llu\n", word, static_cast<unsigned long long>(read),
                  kStateNames[state], static_cast<unsigned long long>(schedule.parity_dump));
      return static_cast<int>(word);
    }
  }
  return -1;
}

// Moves the start a dump at a time until some word is read inside the state. A dump is 31
// chips and a word 32, so each move brings the next word into the state's dumps.
unsigned StateWalk::choose_start(uint64_t& stamp, unsigned state) const {
  for (unsigned move = 0; move < 40; move++, stamp += 124) {
    const int word = choose_word(stamp, state);
    if (word >= 0) return static_cast<unsigned>(word);
  }
  throw Failure(std::string("no code word is read inside ") + kStateNames[state]);
}

uint64_t StateWalk::first_dump_in(const Preview& schedule, unsigned state) const {
  for (const auto& [sample, after] : schedule.dumps) {
    if (after == state) return sample;
  }
  throw Failure(std::string("the model never reaches ") + kStateNames[state]);
}

void StateWalk::drain() {
  for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
  for (auto& record : ring_drain(h, events)) {
    std::printf("event 0x%02x channel %u arg0 0x%llx at T %llu\n", code_of(record), channel_of(record),
                static_cast<unsigned long long>(record[2] & 0xFFFFFFFFu), static_cast<unsigned long long>(record[1]));
    seen_events.push_back(record);
  }
}

void StateWalk::advance_to(uint64_t time) {
  for (uint64_t now = h.read_time(); now + 40 < time; now = h.read_time()) {
    h.cycles(22 * std::min<uint64_t>(1000, time - 40 - now));
    drain();
  }
}

// Host load of the scenario code into an IDLE channel, with a parity error injected into the
// word when one is given. The reload that the error causes then fails on an error response.
void StateWalk::load(unsigned channel, int word) {
  const uint64_t base = kImageBase + 0x100000ull * loads++;
  auto done = [&]() {
    return std::count_if(seen_events.begin(), seen_events.end(), [&](const std::vector<uint64_t>& record) {
      return code_of(record) == kEventLoadDone && channel_of(record) == channel;
    });
  };
  drain();
  const auto before = done();
  write_image(h, base, scenario.code);
  const uint32_t command = channel | (word >= 0 ? 1u << 8 | static_cast<uint32_t>(word) << 16 : 0u);
  const uint32_t status = start_load(h, base, primary_words(h), command);
  h.expect_eq(status & 0x1Fu, 0x2u, "code load of channel " + std::to_string(channel) + " completes");
  for (drain(); done() == before; drain()) h.cycles(22 * 50);
  if (word >= 0) {
    h.memory.error_beats.insert(base + 8 * static_cast<uint64_t>(word));
    failing++;
  }
}

// Start command in the given sample with the truth at its apply sample. The stamp taken goes
// to the model, because the start registers hold the state for that sample.
uint64_t StateWalk::start(unsigned channel, uint64_t stamp, int word) {
  advance_to(stamp);
  const mls::TrackStart state = truth_at(scenario, gap_end, stamp + settings.update_delay);
  const uint32_t values[] = {state.carr_rate, state.code_rate, state.chip, state.code_frac, state.epoch, state.carr_frac};
  for (unsigned k = 0; k < 6; k++) {
    h.lite_write_ok(channel_register(channel, static_cast<uint16_t>(kStartCarrRate + 4 * k)), values[k]);
  }
  const uint64_t taken = h.write_at_time(stamp, channel_register(channel, kChannelCmd), 2);
  std::printf("channel %u started at stamp %llu (asked %llu), chip %u\n", channel, static_cast<unsigned long long>(taken),
              static_cast<unsigned long long>(stamp), state.chip);
  actions.emplace(taken, [channel, taken, state, word](mls::TrackModel& model) {
    if (word >= 0) model.corrupt_word(channel, static_cast<unsigned>(word));
    model.start(channel, taken, state);
  });
  if (first_action == 0) first_action = taken;
  return taken;
}

// Stop command in the given sample. STATE is read just before it, so the state it meets is
// the design's own as well as the model's.
void StateWalk::stop(unsigned channel, uint64_t time, unsigned expected) {
  advance_to(time);
  const unsigned before = h.lite_read_ok(channel_register(channel, kChannelState));
  h.expect_eq(before, expected, "channel " + std::to_string(channel) + " state before its stop");
  const uint64_t taken = h.write_at_time(time, channel_register(channel, kChannelCmd), 1);
  std::printf("channel %u stopped in %s at stamp %llu\n", channel, kStateNames[before & 7u],
              static_cast<unsigned long long>(taken));
  actions.emplace(taken, [channel, taken](mls::TrackModel& model) { model.stop(channel, taken); });
  h.cycles(22 * 3);
  h.expect_eq(h.lite_read_ok(channel_register(channel, kChannelState)), kIdle, "a stop is served at once");
}

void StateWalk::set_attempts(unsigned attempts) {
  settings.reacq_attempts = attempts;
  const uint64_t time = mid_dump(h.read_time() + 20);
  const uint64_t taken = h.write_at_time(time, kReacqCtrl, settings.reacq_timeout | attempts << 16);
  const mls::LoopSettings changed = settings;
  actions.emplace(taken, [changed](mls::TrackModel& model) { model.set_settings(changed); });
}

void StateWalk::wait_error(unsigned channel) {
  const uint64_t limit = h.read_time() + 6000;
  for (;;) {
    const bool entered = std::any_of(seen_events.begin(), seen_events.end(), [&](const std::vector<uint64_t>& record) {
      return code_of(record) == kEventChanError && channel_of(record) == channel && record[1] >= first_action;
    });
    if (entered && h.lite_read_ok(channel_register(channel, kChannelState)) == kError) return;
    h.expect(h.read_time() < limit, "channel " + std::to_string(channel) + " enters ERROR");
    h.cycles(22 * 200);
    drain();
  }
}

void StateWalk::setup() {
  scenario = mls::load_scenario(case_folder("track_l1c"));
  band = scenario.config.band;
  width = static_cast<unsigned>(scenario.value("width"));
  format = static_cast<unsigned>(scenario.value("format"));
  h.expect_eq(width, h.build.sample_width, "scenario sample width matches the build");
  config = scenario.config;
  config.dump_chips = 31;

  // FRONT END
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder("track_l1c") + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");

  // LOOP
  settings = track_settings();
  settings.lock_pli = -32768;
  settings.loss_pli = 32767;
  settings.lock_dumps = 3;
  settings.loss_dumps = 2;
  settings.return_dumps = 255;
  settings.coast_window = 6;
  settings.reacq_timeout = 6;
  settings.reacq_attempts = 0;
  settings.pullin_limit = 100;
  settings.slip_thr = 1;
  settings.update_delay = 60;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 9);
  program_loop(h, settings);
  h.lite_write_ok(kLossPli, static_cast<uint32_t>(settings.loss_pli) & 0xFFFFu);
  h.lite_write_ok(kSlipThr, settings.slip_thr);
  h.lite_write_ok(kCoastCtrl, settings.coast_window | settings.return_dumps << 16);
  h.lite_write_ok(kPullinLimit, settings.pullin_limit);
  h.lite_write_ok(kReacqCtrl, settings.reacq_timeout | settings.reacq_attempts << 16);
  h.lite_write_ok(kUpdateDelay, settings.update_delay);
  initial = settings;
  h.expect(h.lite_read_ok(kReacqDwell) >= 100000, "reacquisition dwells outlast the test");

  // CHANNELS
  for (unsigned c = 0; c < h.build.channels; c++) {
    const uint32_t cfg = config.signal | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6;
    h.lite_write_ok(channel_register(c, 0x00), cfg);
    h.lite_write_ok(channel_register(c, 0x04), config.code_len);
    h.lite_write_ok(channel_register(c, 0x08), config.dump_chips);
    h.lite_write_ok(channel_register(c, 0x0C), config.sec_len);
    h.lite_write_ok(channel_register(c, kCommit), 1);
  }
  calibrate(h, clock);
}

void StateWalk::run() {
  h.expect(h.build.channels >= 4, "four channels");

  // FIRST ROUND, NO REACQUISITION
  // Channel 0 ends its coast window in LOST, channel 1 is stopped in TRACK, channel 2 in COAST,
  // and channel 3 fails its reload in COAST.
  for (unsigned c = 0; c < 3; c++) load(c, -1);
  uint64_t stamp = h.read_time() + 300;
  uint64_t stamp3 = stamp + 36;
  const unsigned word3 = choose_start(stamp3, kCoast);
  stamp = stamp3 - 36;
  load(3, static_cast<int>(word3));
  h.expect(h.read_time() + 30 < stamp, "the load ends before the starts");
  std::vector<uint64_t> stamps(4);
  for (unsigned c = 0; c < 4; c++) {
    stamps[c] = start(c, stamp + 12 * c, c == 3 ? static_cast<int>(word3) : -1);
    h.expect_eq(stamps[c], stamp + 12 * c, "the start of channel " + std::to_string(c) + " in its sample");
  }
  const Preview first1 = preview(stamps[1], truth_at(scenario, gap_end, stamps[1] + settings.update_delay), -1, 3000);
  const Preview first2 = preview(stamps[2], truth_at(scenario, gap_end, stamps[2] + settings.update_delay), -1, 3000);
  const Preview first0 = preview(stamps[0], truth_at(scenario, gap_end, stamps[0] + settings.update_delay), -1, 3000);
  stop(1, mid_dump(first_dump_in(first1, kTrack) + 1), kTrack);
  stop(2, mid_dump(first_dump_in(first2, kCoast) + 1), kCoast);
  wait_error(3);
  advance_to(first_dump_in(first0, kLost) + 200);
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kLost, "channel 0 ends its coast window in LOST");
  planned.insert("0:COAST>LOST");
  planned.insert("1:TRACK>IDLE");
  planned.insert("2:COAST>IDLE");
  planned.insert("3:COAST>ERROR");

  // SECOND ROUND, ONE REACQUISITION REQUEST PER EPISODE
  // Channel 0 is started again from LOST and stopped in REACQ. Channels 1, 2 and 3 fail their
  // reloads in REACQ, PULL_IN and LOST.
  set_attempts(1);
  stop(3, mid_dump(h.read_time() + 20), kError);
  advance_to(h.read_time() + 120);
  stamp = h.read_time() + 400;
  const unsigned targets[] = {kReacq, kPullIn, kLost};
  unsigned words[4] = {0, 0, 0, 0};
  std::vector<uint64_t> asked(4, stamp);
  for (unsigned c = 1; c < 4; c++) {
    asked[c] = asked[c - 1] + 12;
    words[c] = choose_start(asked[c], targets[c - 1]);
    load(c, static_cast<int>(words[c]));
  }
  h.expect(h.read_time() + 30 < stamp, "the loads end before the starts");
  const Preview second0 = preview(asked[0], truth_at(scenario, gap_end, asked[0] + settings.update_delay), -1, 3000);
  std::multimap<uint64_t, std::function<void()>> steps;
  for (unsigned c = 0; c < 4; c++) {
    steps.emplace(asked[c], [&, c]() {
      stamps[c] = start(c, asked[c], c == 0 ? -1 : static_cast<int>(words[c]));
      h.expect_eq(stamps[c], asked[c], "the start of channel " + std::to_string(c) + " in its sample");
    });
  }
  const uint64_t stop0 = mid_dump(first_dump_in(second0, kReacq) + 1);
  steps.emplace(stop0, [&]() { stop(0, stop0, kReacq); });
  for (auto& [time, step] : steps) step();
  for (unsigned c = 1; c < 4; c++) wait_error(c);
  planned.insert("0:LOST>PULL_IN");
  planned.insert("0:REACQ>IDLE");
  planned.insert("1:REACQ>ERROR");
  planned.insert("2:PULL_IN>ERROR");
  planned.insert("3:LOST>ERROR");

  // THIRD ROUND
  // Channel 0 runs into LOST through REACQ and is stopped there.
  stamp = mid_dump(h.read_time() + 40);
  stamps[0] = start(0, stamp, -1);
  const Preview third0 = preview(stamps[0], truth_at(scenario, gap_end, stamps[0] + settings.update_delay), -1, 3000);
  stop(0, mid_dump(first_dump_in(third0, kLost) + 1), kLost);
  planned.insert("0:REACQ>LOST");
  planned.insert("0:LOST>IDLE");
  advance_to(h.read_time() + 300);
  h.cycles(22 * 100);
  drain();
  const uint64_t last_time = h.read_time();

  // MODEL
  // Each failed reload enters ERROR at the T of its report, and the dumps that carry the
  // reload flag alone take it from the design's records, as the DMA sets how long it lasts.
  std::vector<uint64_t> failures;
  for (const auto& record : seen_events) {
    if (code_of(record) == kEventReloadFail) {
      h.expect_eq(record[2] & 0xFFFFFFFFu, 1, "EV_RELOAD_FAIL argument 0 is an error response");
    }
    if (code_of(record) != kEventChanError) continue;
    const unsigned channel = channel_of(record);
    const uint64_t at = record[1];
    failures.push_back(at);
    actions.emplace(at + 1, [channel, at](mls::TrackModel& model) { model.reload_failed(channel, at); });
  }
  h.expect_eq(failures.size(), failing, "one ERROR entry per failing reload");
  mls::TrackModel model(h.build, kTmboc, initial);
  for (unsigned c = 0; c < 4; c++) model.add_channel(c, config, scenario.code, 0);
  for (const auto& record : seen_corr) {
    if (!((record[0] >> 25) & 1u) && ((record[0] >> 28) & 1u)) model.mark_dump(channel_of(record), record[1], false, true);
  }
  std::vector<unsigned> states(4, kIdle);
  std::set<std::string> changes;
  for (uint64_t time = first_action; time <= last_time; time++) {
    for (auto entry = actions.lower_bound(time); entry != actions.end() && entry->first == time; ++entry) entry->second(model);
    model.step(band == 0 ? sample_at(time) : mls::Sample{}, band == 1 ? sample_at(time) : mls::Sample{}, time);
    for (unsigned c = 0; c < 4; c++) {
      if (model.state(c) == states[c]) continue;
      changes.insert(std::to_string(c) + ":" + kStateNames[states[c]] + ">" + kStateNames[model.state(c)]);
      states[c] = model.state(c);
    }
  }
  std::string listed;
  for (const auto& change : changes) listed += " " + change;
  std::printf("state changes of the model:%s\n", listed.c_str());
  for (const auto& change : planned) h.expect(changes.count(change) == 1, "the model makes the change " + change);

  // RECORDS AGAINST THE MODEL
  // A flagged dump holds zeroed chips whose count depends on the reload's time.
  for (unsigned c = 0; c < 4; c++) {
    std::string seen_states;
    std::string expected_states;
    for (const auto& record : seen_corr) {
      if (channel_of(record) == c) seen_states += static_cast<char>('0' + state_of(record));
    }
    for (const auto& record : model.corr_records) {
      if (((record[0] >> 8) & 0xFFu) == c) expected_states += static_cast<char>('0' + ((record[0] >> 16) & 7u));
    }
    std::printf("channel %u states after each dump: seen %s, expected %s\n", c, seen_states.c_str(),
                expected_states.c_str());
  }
  std::vector<std::vector<uint64_t>> masked = seen_corr;
  std::vector<mls::CorrRecord> expected = model.corr_records;
  for (size_t k = 0; k < masked.size() && k < expected.size(); k++) {
    if (((masked[k][0] >> 25) & 1u) == 0 && ((masked[k][0] >> 28) & 1u) == 0) continue;
    for (unsigned beat = 2; beat < 10; beat++) masked[k][beat] = expected[k][beat] = 0;
  }
  size_t expected_count = 0;
  for (const auto& record : expected) expected_count += record[1] + 50 < last_time;
  std::printf("correlator records: %zu seen, %zu expected\n", masked.size(), expected_count);
  h.expect(masked.size() >= expected_count, "every dump of the model has a correlator record");
  compare_records(h, masked, expected, "correlator record");

  std::vector<std::vector<uint64_t>> loop_events;
  for (const auto& record : seen_events) {
    const unsigned code = code_of(record);
    if (code == kEventTrack || code == kEventLossOfLock || code == kEventLost || code == kEventLoadLate ||
        code == kEventUpdateLate || code == kEventSync || code == kEventCycleSlip || code == kEventChanError) {
      loop_events.push_back(record);
    }
  }
  size_t expected_events = 0;
  unsigned slips = 0;
  for (const auto& record : model.events) {
    expected_events += record[1] + 50 < last_time;
    slips += ((record[0] >> 16) & 0xFFu) == kEventCycleSlip;
  }
  std::printf("loop-engine events: %zu seen, %zu expected, %u cycle slips\n", loop_events.size(), expected_events, slips);
  h.expect_eq(loop_events.size(), expected_events, "loop-engine events");
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect(slips > 0, "the model flags cycle slips");

  // STATES, DROPS AND ERROR BITS
  for (unsigned c = 0; c < 4; c++) {
    h.expect_eq(h.lite_read_ok(channel_register(c, kChannelState)), model.state(c),
                "channel " + std::to_string(c) + " state equal to the model's");
  }
  h.expect_eq(h.lite_read_ok(kCmdDrops), model.cmd_drops, "CMD_DROPS equal to the model's");
  h.expect_eq(h.lite_read_ok(kReacqFound), 0, "no reacquisition task hands over a load");
  const uint32_t errors = h.lite_read_ok(kErrStatus);
  h.expect(((errors >> 4) & 1u) && ((errors >> 1) & 1u), "ERR_STATUS reload failed and code read error");
}

void test_cover_states(Harness& h) {
  StateWalk walk(h);
  walk.setup();
  walk.run();
}

// SHADOW-SET COMMITS ACROSS THE FRAME OF A DUMP
// One channel tracks on 93-chip dumps. At every other dump its shadow set takes the other arm
// spacing and is committed with the start edge one core cycle later in the frame than the
// last, from four cycles before the frame of the dump's sample to its end. A commit stamped in
// the dump's own sample applies at the next dump, whatever its cycle.
void test_commit_sweep(Harness& h) {
  const mls::Scenario scenario = mls::load_scenario(case_folder("track_l1c"));
  const unsigned band = scenario.config.band;
  const unsigned width = static_cast<unsigned>(scenario.value("width"));
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  h.expect_eq(width, h.build.sample_width, "scenario sample width matches the build");
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = 93;
  mls::ChannelConfig other = config;
  other.arm_s1 = 2;
  other.arm_s2 = 6;

  // FRONT END, RINGS, LOOP AND CHANNEL
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder("track_l1c") + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  h.expect(gap_end != 0, "GAP_END reports the first stream sample");
  auto sample_at = [&](uint64_t time) {
    if (time < gap_end || time >= gap_end + scenario.samples.size()) return mls::Sample{0, 0, true};
    return mls::to_level(scenario.samples[time - gap_end], width, format);
  };
  Ring events;
  Ring corr;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 9);
  mls::LoopSettings settings = track_settings();
  settings.update_delay = 200;
  program_loop(h, settings);
  h.lite_write_ok(kUpdateDelay, settings.update_delay);
  auto cfg_word = [](const mls::ChannelConfig& set) { return set.signal | set.band << 1 | set.arm_s1 << 2 | set.arm_s2 << 6; };
  h.lite_write_ok(channel_register(0, 0x00), cfg_word(config));
  h.lite_write_ok(channel_register(0, 0x04), config.code_len);
  h.lite_write_ok(channel_register(0, 0x08), config.dump_chips);
  h.lite_write_ok(channel_register(0, 0x0C), config.sec_len);
  h.lite_write_ok(channel_register(0, kCommit), 1);
  load_code(h, events, 0, scenario.code);

  // START
  FrameClock clock;
  calibrate(h, clock);
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);
  struct Commit {
    uint64_t stamp;
    mls::ChannelConfig config;
  };
  std::vector<Commit> commits;
  auto run_model = [&](mls::TrackModel& model, uint64_t last) {
    model.add_channel(0, config, scenario.code, 0);
    model.start(0, stamp, start);
    for (const Commit& commit : commits) model.commit(0, commit.stamp, commit.config);
    for (uint64_t time = stamp; time <= last; time++) {
      model.step(band == 0 ? sample_at(time) : mls::Sample{}, band == 1 ? sample_at(time) : mls::Sample{}, time);
    }
  };
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  };

  // COMMITS
  // The set is written once the previous commit has applied, and committed in the dump after.
  uint64_t free_from = stamp + settings.update_delay;
  for (int offset = -4; offset < 18; offset++) {
    mls::TrackModel preview(h.build, kTmboc, settings);
    run_model(preview, h.read_time() + 3000);
    uint64_t dump = 0;
    for (const auto& record : preview.corr_records) {
      if (record[1] >= std::max(h.read_time(), free_from) + 40) {
        dump = record[1];
        break;
      }
    }
    h.expect(dump != 0, "a dump of the channel ahead");
    while (h.read_time() + 30 < dump) {
      h.cycles(22 * std::min<uint64_t>(500, dump - 30 - h.read_time()));
      drain();
    }
    const mls::ChannelConfig& next = commits.size() % 2 == 0 ? other : config;
    h.lite_write_ok(channel_register(0, 0x00), cfg_word(next));
    const uint64_t edge = static_cast<uint64_t>(static_cast<int64_t>(h.frame_zero() + 22 * dump) + offset);
    const uint64_t taken = h.write_at_edge(edge, channel_register(0, kCommit), 1);
    h.expect_eq(h.last_start_edge(), edge, "COMMIT starts at its edge");
    commits.push_back(Commit{taken, next});
    std::printf("commit at cycle %d of the frame of dump %llu, stamp %llu\n", offset,
                static_cast<unsigned long long>(dump), static_cast<unsigned long long>(taken));
    for (const auto& record : preview.corr_records) {
      if (record[1] > taken) {
        free_from = record[1];
        break;
      }
    }
  }
  while (h.read_time() < free_from + 1500) {
    h.cycles(22 * 500);
    drain();
  }
  h.cycles(22 * 100);
  drain();
  const uint64_t last_time = h.read_time();
  h.expect_eq(h.lite_read_ok(channel_register(0, kCommit)), 0, "COMMIT reads 0 after the last set applied");

  // RECORDS AGAINST THE MODEL
  mls::TrackModel model(h.build, kTmboc, settings);
  run_model(model, last_time);
  std::printf("correlator records: %zu seen, %zu expected\n", seen_corr.size(), model.corr_records.size());
  h.expect(seen_corr.size() + 1 >= model.corr_records.size(), "every dump of the model has a correlator record");
  compare_records(h, seen_corr, model.corr_records, "correlator record");
  std::vector<std::vector<uint64_t>> loop_events;
  for (const auto& record : seen_events) {
    const unsigned code = code_of(record);
    if (code == kEventTrack || code == kEventLossOfLock || code == kEventLost || code == kEventLoadLate ||
        code == kEventUpdateLate || code == kEventSync || code == kEventCycleSlip) {
      loop_events.push_back(record);
    }
  }
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), model.state(0), "channel state equal to the model's");

  // A set applied one dump early or late must show in the records
  std::vector<Commit> applied = commits;
  for (Commit& commit : commits) commit.stamp--;
  mls::TrackModel early(h.build, kTmboc, settings);
  run_model(early, last_time);
  commits = applied;
  bool differs = false;
  for (size_t k = 0; k < seen_corr.size() && k < early.corr_records.size(); k++) {
    differs = differs || !std::equal(early.corr_records[k].begin(), early.corr_records[k].end(), seen_corr[k].begin());
  }
  h.expect(differs, "the records tell each set's dump from the one before");
}

}  // namespace

const TestRegistrar kCoverStates("cover_states", test_cover_states);
const TestRegistrar kCommitSweep("commit_sweep", test_commit_sweep);

}  // namespace tb
