#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tests_common.h"
#include "tests_episode.h"

namespace tb {

namespace {

// REGISTERS, STATES AND FLAGS
constexpr uint16_t kCmdDrops = 0x49C;
constexpr unsigned kStatePullIn = 1;
constexpr unsigned kStateTrack = 2;
constexpr unsigned kStateError = 6;
constexpr unsigned kEventChanError = 0x16;
constexpr unsigned kEventParity = 0x0A;
constexpr unsigned kEventReloadFail = 0x0B;
constexpr unsigned kFlagBad = 24;
constexpr unsigned kFlagParity = 25;
constexpr unsigned kFlagReload = 28;
constexpr unsigned kFlagFrontEnd = 29;
constexpr uint64_t kTmbocMask = 0x20000051u;

unsigned channel_of(const std::vector<uint64_t>& record) { return (record[0] >> 8) & 0xFFu; }
unsigned code_of(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 0xFFu; }
unsigned state_of(const std::vector<uint64_t>& record) { return (record[0] >> 16) & 7u; }
bool flag(const std::vector<uint64_t>& record, unsigned bit) { return (record[0] >> bit) & 1u; }

}  // namespace

// PARITY ERROR IN MID-TRACK
// 93-chip dumps put a dump boundary at chip 930, two chips after the lane fetches word 30 of
// the code at chip 928. The word is loaded with a parity error, so its fetch flags one dump.
// A host load into another channel, started just before the fetch, holds the reload back
// until after the boundary, so the next dump carries the reload flag. Both dumps must be set
// aside with the channel kept in TRACK and its phase running on. The model flags both from
// the read and the report sample of the read trace. UPDATE_DELAY is below the dump interval,
// so the loops' updates apply on either side of the two dumps.
void test_parity_midtrack_reload(Harness& h) {
  const std::string name = "track_l1c";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  constexpr unsigned kDumpChips = 93;
  constexpr unsigned kWord = 30;
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = kDumpChips;

  // FRONT END, RINGS AND LOOP
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(name) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  ring_program(h, meas, 0, kMeasRingBase, 8);
  mls::LoopSettings loop = track_settings();
  loop.lock_dumps = 1;
  loop.update_delay = 200;
  program_loop(h, loop);
  h.lite_write_ok(0x030, loop.update_delay);
  program_channel(h, 0, config);
  h.lite_write_ok(channel_register(0, 0x08), kDumpChips);
  h.lite_write_ok(channel_register(0, kCommit), 1);
  program_channel(h, 1, config);

  // CODE LOAD WITH A CORRUPTED WORD
  write_image(h, kImageBase, scenario.code);
  const uint32_t status = start_load(h, kImageBase, primary_words(h), 0 | 1u << 8 | kWord << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "load with an injected parity error completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);

  // START ABOUT 600 CHIPS BEFORE THE FETCH
  const double chip0 = scenario.value("chip_at_sample0");
  const double rate = scenario.value("code_rate");
  const double fetch_chip = 32.0 * (kWord - 1);
  auto chips_to_fetch = [&](uint64_t time) {
    return std::fmod(fetch_chip - (chip0 + rate * static_cast<double>(time - gap_end)) + 4.0 * 1023.0, 1023.0);
  };
  const uint64_t lead = 12 + loop.update_delay;
  while (chips_to_fetch(h.read_time() + lead) < 600.0 || chips_to_fetch(h.read_time() + lead) > 700.0) h.cycles(22 * 40);
  FrameClock clock;
  calibrate(h, clock);
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);
  const uint64_t snap_epoch = h.read_time() + 800;
  h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(snap_epoch));
  h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(snap_epoch >> 32));
  h.lite_write_ok(kSnapPeriod, 500);
  h.lite_write_ok(kSnapCtrl, 1);

  // HOST LOAD OF CHANNEL 1 AROUND THE FETCH
  uint64_t fetch_at = stamp + h.lite_read_ok(0x030);
  while (chips_to_fetch(fetch_at) > 1.0) fetch_at++;
  constexpr uint64_t kOtherImage = kImageBase + 0x10000;
  write_image(h, kOtherImage, scenario.code);
  while (h.read_time() + 3 < fetch_at) h.cycles(22);
  const uint64_t load_at = h.read_time();
  const uint32_t other = start_load(h, kOtherImage, primary_words(h), 1);
  std::printf("word %u fetched near %llu, host load of channel 1 from %llu to %llu\n", kWord,
              static_cast<unsigned long long>(fetch_at), static_cast<unsigned long long>(load_at),
              static_cast<unsigned long long>(h.read_time()));
  h.expect_eq(other & 0x1Fu, 0x2u, "the host load of channel 1 completes");

  // RUN
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<std::vector<uint64_t>> seen_meas;
  const uint64_t end_time = std::min<uint64_t>(gap_end + scenario.samples.size() - 100, stamp + 12000);
  while (h.read_time() < end_time) {
    h.cycles(22 * 1000);
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
    for (auto& record : ring_drain(h, meas)) seen_meas.push_back(record);
  }
  h.cycles(22 * 100);
  for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
  for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  for (auto& record : ring_drain(h, meas)) seen_meas.push_back(record);
  const uint64_t last_time = h.read_time();

  // FLAGGED DUMPS
  size_t first_parity = seen_corr.size();
  unsigned parity_dumps = 0;
  unsigned reload_dumps = 0;
  for (size_t k = 0; k < seen_corr.size(); k++) {
    const auto& record = seen_corr[k];
    std::printf("dump %llu state %u bad %d parity %d reload %d\n", static_cast<unsigned long long>(record[1]),
                state_of(record), flag(record, kFlagBad), flag(record, kFlagParity), flag(record, kFlagReload));
    if (flag(record, kFlagParity) && first_parity == seen_corr.size()) first_parity = k;
    parity_dumps += flag(record, kFlagParity);
    reload_dumps += flag(record, kFlagReload);
  }
  h.expect(first_parity < seen_corr.size(), "a dump carries the parity flag");
  h.expect(first_parity > 0 && first_parity < seen_corr.size() && state_of(seen_corr[first_parity - 1]) == kStateTrack,
           "the channel tracks before the parity error");
  h.expect(parity_dumps + reload_dumps <= 4, "the reload ends within a few dumps");
  bool tracked = false;
  bool left = false;
  for (const auto& record : seen_corr) {
    left = left || (tracked && state_of(record) != kStateTrack);
    tracked = tracked || state_of(record) == kStateTrack;
  }
  h.expect(tracked && !left, "the channel stays in TRACK through the parity error and the reload");

  // RELOAD REPORT
  const std::vector<uint64_t> reports = reload_reports(h, kImageBase, primary_words(h), stamp);
  std::printf("reload of word %u reported at %llu\n", kWord,
              static_cast<unsigned long long>(reports.empty() ? 0 : reports[0]));
  h.expect_eq(reports.size(), 1, "one reload after the start");
  h.expect(first_parity < seen_corr.size() && reports[0] > seen_corr[first_parity][1],
           "the reload is reported after the dump that holds the read");

  // MODEL WITH THE CORRUPTED WORD AND THE REPORT
  mls::TrackModel model(h.build, kTmbocMask, loop);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  model.set_snapshots(snap_epoch, 500);
  model.corrupt_word(0, kWord, true);
  const StreamSource source(scenario, gap_end);
  size_t next = 0;
  for (uint64_t time = stamp; time <= last_time; time++) {
    for (; next < reports.size() && reports[next] + 1 == time; next++) model.reload_done(0, reports[next]);
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }

  // RECORDS AGAINST THE MODEL
  // A flagged dump holds zeroed chips whose count depends on the reload's timing, so its
  // accumulators and discriminators are not compared.
  std::vector<std::vector<uint64_t>> masked = seen_corr;
  std::vector<mls::CorrRecord> expected = model.corr_records;
  for (size_t k = 0; k < masked.size() && k < expected.size(); k++) {
    if (!flag(masked[k], kFlagParity) && !flag(masked[k], kFlagReload)) continue;
    for (unsigned beat = 2; beat < 10; beat++) masked[k][beat] = expected[k][beat] = 0;
  }
  std::printf("correlator records %zu seen, %zu expected; measurement records %zu seen, %zu expected\n", masked.size(),
              expected.size(), seen_meas.size(), model.meas_records.size());
  compare_records(h, masked, expected, "correlator record");
  compare_records(h, seen_meas, model.meas_records, "measurement record");
  h.expect(masked.size() + 1 >= expected.size() && masked.size() >= 20, "every dump of the model has a correlator record");
  h.expect(seen_meas.size() + 1 >= model.meas_records.size() && seen_meas.size() >= 15, "measurement records written");
  const auto loop_events = events_with(seen_events, {kEventTrack, 0x03, 0x04, 0x05, 0x06, 0x11, kEventParity, kEventChanError});
  compare_parity(h, seen_events, model.events);
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  h.expect(events_with(seen_events, {kEventReloadFail, kEventChanError}).empty(), "no failed reload and no ERROR");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateTrack, "STATE reads TRACK");
}

// PARITY ERROR THAT A RELOAD DOES NOT CURE
// A full load puts a parity error into word 28. A second load of 26 primary words, which
// becomes the channel's last load, puts one into word 23 and leaves word 28 as it was. The
// read of word 23 at chip 704 is cured by its reload. Word 28 is read at chip 864, in the last
// sample of the first dump that begins more than 16 samples after that reload, so its own
// reload is requested after that dump, and a host load of channel 1 started just before holds
// the reload back further. That dump must take the channel to ERROR with cause 2.
void test_parity_uncured(Harness& h) {
  const std::string name = "track_l1c";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  constexpr unsigned kDumpChips = 96;
  constexpr unsigned kCuredWord = 23;
  constexpr unsigned kUncuredWord = 28;
  constexpr unsigned kLastWords = 26;
  constexpr uint32_t kSnapSamples = 500;
  constexpr uint16_t kIrqStatus = 0x020;
  constexpr uint16_t kIrqEnable = 0x024;
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = kDumpChips;

  // FRONT END, RINGS AND LOOP
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(name) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  ring_program(h, meas, 0, kMeasRingBase, 8);
  mls::LoopSettings loop = track_settings();
  loop.lock_dumps = 1;
  loop.update_delay = 200;
  program_loop(h, loop);
  h.lite_write_ok(0x030, loop.update_delay);
  program_channel(h, 0, config);
  h.lite_write_ok(channel_register(0, 0x08), kDumpChips);
  h.lite_write_ok(channel_register(0, kCommit), 1);
  program_channel(h, 1, config);
  h.lite_write_ok(kIrqEnable, 1u << 6 | 1u << 7 | 1u << 14);

  // TWO LOADS, THE LAST ONE SHORT
  write_image(h, kImageBase, scenario.code);
  uint32_t status = start_load(h, kImageBase, primary_words(h), 0 | 1u << 8 | kUncuredWord << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "full load with a parity error in word 28 completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);
  constexpr uint64_t kShortImage = kImageBase + 0x20000;
  for (unsigned j = 0; j < kLastWords + 32; j++) {
    const unsigned from = j < kLastWords ? j : primary_words(h) + j - kLastWords;
    h.memory.write64(kShortImage + 8 * j, h.memory.read64(kImageBase + 8 * from), 0xFF);
  }
  status = start_load(h, kShortImage, kLastWords, 0 | 1u << 8 | kCuredWord << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "short load with a parity error in word 23 completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);

  // START ABOUT 500 CHIPS BEFORE THE READ OF WORD 23
  const double chip0 = scenario.value("chip_at_sample0");
  const double rate = scenario.value("code_rate");
  auto chips_to = [&](double chip, uint64_t time) {
    return std::fmod(chip - (chip0 + rate * static_cast<double>(time - gap_end)) + 4.0 * 1023.0, 1023.0);
  };
  const double cured_chip = 32.0 * (kCuredWord - 1);
  const double uncured_chip = 32.0 * (kUncuredWord - 1);
  while (chips_to(cured_chip, h.read_time() + 12 + loop.update_delay) < 450.0 ||
         chips_to(cured_chip, h.read_time() + 12 + loop.update_delay) > 550.0) {
    h.cycles(22 * 40);
  }
  FrameClock clock;
  calibrate(h, clock);
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);
  const uint64_t snap_epoch = h.read_time() + 800;
  h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(snap_epoch));
  h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(snap_epoch >> 32));
  h.lite_write_ok(kSnapPeriod, kSnapSamples);
  h.lite_write_ok(kSnapCtrl, 1);

  // HOST LOAD OF CHANNEL 1 AROUND THE READ OF WORD 28
  uint64_t read_at = stamp + loop.update_delay;
  while (chips_to(uncured_chip, read_at) > 0.25) read_at++;
  constexpr uint64_t kOtherImage = kImageBase + 0x10000;
  write_image(h, kOtherImage, scenario.code);
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<std::vector<uint64_t>> seen_meas;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
    for (auto& record : ring_drain(h, meas)) seen_meas.push_back(record);
  };
  while (h.read_time() + 300 < read_at) {
    h.cycles(22 * 200);
    drain();
  }
  while (h.read_time() + 3 < read_at) h.cycles(22);
  const uint64_t load_at = h.read_time();
  const uint32_t other = start_load(h, kOtherImage, primary_words(h), 1);
  std::printf("word %u read near %llu, host load of channel 1 from %llu to %llu\n", kUncuredWord,
              static_cast<unsigned long long>(read_at), static_cast<unsigned long long>(load_at),
              static_cast<unsigned long long>(h.read_time()));
  h.expect_eq(other & 0x1Fu, 0x2u, "the host load of channel 1 completes");

  // RUN
  const uint64_t end_time = std::min<uint64_t>(gap_end + scenario.samples.size() - 100, read_at + 2000);
  while (h.read_time() < end_time) {
    h.cycles(22 * 500);
    drain();
  }
  h.cycles(22 * 100);
  drain();
  const uint64_t last_time = h.read_time();

  // RELOAD OF THE SHORT LOAD AFTER THE READ OF WORD 23
  // The outcome holds for any report up to 16 samples before the next dump, which the check
  // below confirms.
  const std::vector<uint64_t> reports = reload_reports(h, kShortImage, kLastWords, stamp);
  const uint64_t reload_at = reports.empty() ? 0 : reports[0];
  std::string states;
  size_t first_parity = seen_corr.size();
  for (size_t k = 0; k < seen_corr.size(); k++) {
    const auto& record = seen_corr[k];
    std::printf("dump %llu state %u bad %d parity %d reload %d\n", static_cast<unsigned long long>(record[1]),
                state_of(record), flag(record, kFlagBad), flag(record, kFlagParity), flag(record, kFlagReload));
    states += static_cast<char>('0' + state_of(record));
    if (flag(record, kFlagParity) && first_parity == seen_corr.size()) first_parity = k;
  }
  std::printf("states %s, reload of word %u reported near %llu\n", states.c_str(), kCuredWord,
              static_cast<unsigned long long>(reload_at));
  h.expect(reload_at != 0, "the short load is read again after the start");
  h.expect(first_parity + 1 < seen_corr.size() && reload_at + 16 <= seen_corr[first_parity][1],
           "the reload of word 23 is reported more than 16 samples before the next dump begins");

  // MODEL WITH BOTH WORDS AND THE REPORT
  mls::TrackModel model(h.build, kTmbocMask, loop);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  model.set_snapshots(snap_epoch, kSnapSamples);
  model.corrupt_word(0, kCuredWord, true);
  model.corrupt_word(0, kUncuredWord, true);
  const StreamSource source(scenario, gap_end);
  size_t next = 0;
  for (uint64_t time = stamp; time <= last_time; time++) {
    for (; next < reports.size() && reports[next] + 1 == time; next++) model.reload_done(0, reports[next]);
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }

  // RECORDS AGAINST THE MODEL
  std::printf("correlator records %zu seen, %zu expected; measurement records %zu seen, %zu expected\n",
              seen_corr.size(), model.corr_records.size(), seen_meas.size(), model.meas_records.size());
  compare_records(h, seen_corr, model.corr_records, "correlator record");
  compare_records(h, seen_meas, model.meas_records, "measurement record");
  h.expect_eq(seen_corr.size(), model.corr_records.size(), "correlator records");
  h.expect(seen_meas.size() + 1 >= model.meas_records.size() && seen_meas.size() >= 10, "measurement records written");
  const auto loop_events = events_with(seen_events, {kEventTrack, 0x03, 0x04, 0x05, 0x06, 0x11, kEventParity, kEventChanError});
  compare_parity(h, seen_events, model.events);
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");

  // ERROR ENTRY WITH CAUSE 2
  const auto errors = events_with(seen_events, {kEventChanError});
  h.expect_eq(errors.size(), 1, "one EV_CHAN_ERROR");
  h.expect(!errors.empty() && (errors[0][2] & 0xFFFFFFFFu) == 2, "EV_CHAN_ERROR argument 0 is cause 2");
  h.expect(!errors.empty() && !seen_corr.empty() && errors[0][1] == seen_corr.back()[1] &&
               state_of(seen_corr.back()) == kStateError && flag(seen_corr.back(), kFlagParity),
           "the last kept dump holds the parity error and enters ERROR at its own sample");
  h.expect(states.find('2') != std::string::npos, "the channel tracks before the error");
  h.expect(events_with(seen_events, {kEventReloadFail}).empty(), "no reload fails");
  const uint32_t error_bits = h.lite_read_ok(kErrStatus);
  const uint32_t irq_bits = h.lite_read_ok(kIrqStatus);
  std::printf("ERR_STATUS 0x%x IRQ_STATUS 0x%x\n", error_bits, irq_bits);
  h.expect_eq(error_bits & (1u << 1 | 1u << 4), 0, "ERR_STATUS holds no code read or reload error");
  h.expect_eq((error_bits >> 3) & 1u, 1, "ERR_STATUS bit 3 is set by the EV_PARITY of the flagged dumps");
  h.expect_eq(irq_bits & (1u << 6 | 1u << 7 | 1u << 14), 0, "IRQ_STATUS holds no load failure, reload failure or loss");
  h.expect(!h.irq(), "o_irq stays low");
  h.expect_eq(model.state(0), kStateError, "the model is in ERROR");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateError, "STATE reads ERROR");

  // A START IS DROPPED, A STOP LEAVES ERROR
  const uint32_t drops = h.lite_read_ok(kCmdDrops);
  h.lite_write_ok(channel_register(0, kChannelCmd), 2);
  h.cycles(22 * 20);
  h.expect_eq(h.lite_read_ok(kCmdDrops), drops + 1, "a start in ERROR is counted in CMD_DROPS");
  h.lite_write_ok(channel_register(0, kChannelCmd), 1);
  h.cycles(22 * 20);
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), 0, "a stop takes the channel to IDLE");
}

// PARITY ERROR THAT NO RELOAD REWRITES
// A full load puts a parity error into the stuck word, and a load of 26 primary words without
// one becomes the channel's last load, so every reload leaves that word bad. The lane reads
// the word when it enters the window and again after each reload report while it stays there,
// about every 6 samples. The channel must enter ERROR by the ninth successful report, with
// cause 3 or with cause 2 when a flagged dump past the first report's margin comes first. The
// model decides which, from the report samples of the read trace.
void run_stuck(Harness& h, unsigned dump_chips, unsigned stuck_word) {
  const std::string name = "track_l1c";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  constexpr unsigned kLastWords = 26;
  constexpr uint32_t kSnapSamples = 500;
  constexpr unsigned kReloadLimit = 8;
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = dump_chips;

  // FRONT END, RINGS AND LOOP
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(name) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  ring_program(h, meas, 0, kMeasRingBase, 8);
  mls::LoopSettings loop = track_settings();
  loop.lock_dumps = 1;
  loop.update_delay = 100;
  program_loop(h, loop);
  h.lite_write_ok(0x030, loop.update_delay);
  program_channel(h, 0, config);
  h.lite_write_ok(channel_register(0, 0x08), dump_chips);
  h.lite_write_ok(channel_register(0, kCommit), 1);

  // TWO LOADS, THE LAST ONE SHORT AND CLEAN
  write_image(h, kImageBase, scenario.code);
  uint32_t status = start_load(h, kImageBase, primary_words(h), 0 | 1u << 8 | stuck_word << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "full load with a parity error in the stuck word completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);
  constexpr uint64_t kShortImage = kImageBase + 0x20000;
  for (unsigned j = 0; j < kLastWords + 32; j++) {
    const unsigned from = j < kLastWords ? j : primary_words(h) + j - kLastWords;
    h.memory.write64(kShortImage + 8 * j, h.memory.read64(kImageBase + 8 * from), 0xFF);
  }
  status = start_load(h, kShortImage, kLastWords, 0);
  h.expect_eq(status & 0x1Fu, 0x2u, "short load of 26 words completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);

  // START ABOUT 500 CHIPS BEFORE THE READ
  const double chip0 = scenario.value("chip_at_sample0");
  const double rate = scenario.value("code_rate");
  auto chips_to = [&](double chip, uint64_t time) {
    return std::fmod(chip - (chip0 + rate * static_cast<double>(time - gap_end)) + 4.0 * 1023.0, 1023.0);
  };
  const double read_chip = 32.0 * (stuck_word - 1);
  while (chips_to(read_chip, h.read_time() + 12 + loop.update_delay) < 450.0 ||
         chips_to(read_chip, h.read_time() + 12 + loop.update_delay) > 550.0) {
    h.cycles(22 * 40);
  }
  FrameClock clock;
  calibrate(h, clock);
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);
  const uint64_t snap_epoch = h.read_time() + 800;
  h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(snap_epoch));
  h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(snap_epoch >> 32));
  h.lite_write_ok(kSnapPeriod, kSnapSamples);
  h.lite_write_ok(kSnapCtrl, 1);
  uint64_t read_at = stamp + loop.update_delay;
  while (chips_to(read_chip, read_at) > 0.25) read_at++;

  // RUN
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<std::vector<uint64_t>> seen_meas;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
    for (auto& record : ring_drain(h, meas)) seen_meas.push_back(record);
  };
  const uint64_t end_time = std::min<uint64_t>(gap_end + scenario.samples.size() - 100, read_at + 3000);
  while (h.read_time() < end_time) {
    h.cycles(22 * 500);
    drain();
  }
  h.cycles(22 * 100);
  drain();
  const uint64_t last_time = h.read_time();

  // RELOAD REPORTS
  const std::vector<uint64_t> reports = reload_reports(h, kShortImage, kLastWords, stamp);
  std::string states;
  for (const auto& record : seen_corr) {
    std::printf("dump %llu state %u bad %d parity %d reload %d\n", static_cast<unsigned long long>(record[1]),
                state_of(record), flag(record, kFlagBad), flag(record, kFlagParity), flag(record, kFlagReload));
    states += static_cast<char>('0' + state_of(record));
  }
  const auto errors = events_with(seen_events, {kEventChanError});
  const uint64_t error_at = errors.empty() ? last_time : errors[0][1];
  const size_t before_error = static_cast<size_t>(std::count_if(reports.begin(), reports.end(), [&](uint64_t report) { return report <= error_at; }));
  std::printf("%u-chip dumps, states %s, word %u read near %llu, %zu reloads in all, %zu up to the ERROR at %llu, first report %llu\n",
              dump_chips, states.c_str(), stuck_word, static_cast<unsigned long long>(read_at), reports.size(), before_error,
              static_cast<unsigned long long>(error_at), static_cast<unsigned long long>(reports.empty() ? 0 : reports[0]));

  // MODEL WITH THE STUCK WORD AND EVERY REPORT
  mls::TrackModel model(h.build, kTmbocMask, loop);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  model.set_snapshots(snap_epoch, kSnapSamples);
  model.stick_word(0, stuck_word);
  const StreamSource source(scenario, gap_end);
  size_t next = 0;
  for (uint64_t time = stamp; time <= last_time; time++) {
    for (; next < reports.size() && reports[next] + 1 == time; next++) model.reload_done(0, reports[next]);
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }

  // RECORDS AGAINST THE MODEL
  // Chips of the bad word read zero in the lane, so the accumulators and discriminators of a
  // flagged dump are not compared.
  std::vector<std::vector<uint64_t>> masked = seen_corr;
  std::vector<mls::CorrRecord> expected = model.corr_records;
  std::string expected_states;
  for (const auto& record : expected) expected_states += static_cast<char>('0' + ((record[0] >> 16) & 7u));
  for (size_t k = 0; k < masked.size() && k < expected.size(); k++) {
    if (!flag(masked[k], kFlagParity) && !flag(masked[k], kFlagReload)) continue;
    for (unsigned beat = 2; beat < 10; beat++) masked[k][beat] = expected[k][beat] = 0;
  }
  std::printf("model states %s; correlator records %zu seen, %zu expected; measurement records %zu seen, %zu expected\n",
              expected_states.c_str(), masked.size(), expected.size(), seen_meas.size(), model.meas_records.size());
  size_t agree = 0;
  while (agree < masked.size() && agree < expected.size() &&
         std::equal(expected[agree].begin(), expected[agree].end(), masked[agree].begin())) {
    agree++;
  }
  std::printf("the first %zu correlator records equal the model's\n", agree);

  // ERROR ENTRY WITHIN THE RELOAD LIMIT
  // The model's entry must come by the ninth report, and the design's must equal it.
  unsigned cause = 0;
  uint64_t model_error_at = 0;
  for (const auto& event : model.events) {
    if (((event[0] >> 16) & 0xFFu) != kEventChanError || cause != 0) continue;
    cause = static_cast<unsigned>(event[2] & 0xFFFFFFFFu);
    model_error_at = event[1];
  }
  std::printf("model enters ERROR with cause %u at %llu\n", cause, static_cast<unsigned long long>(model_error_at));
  h.expect(cause == 2 || cause == 3, "the model enters ERROR with cause 2 or 3");
  h.expect(reports.size() > kReloadLimit && model_error_at <= reports[kReloadLimit],
           "the model enters ERROR by the ninth successful report");
  h.expect(cause != 3 || model_error_at == reports[kReloadLimit], "the model's cause 3 entry is at the ninth report");
  h.expect_eq(errors.size(), 1, "one EV_CHAN_ERROR");
  h.expect_eq(errors[0][2] & 0xFFFFFFFFu, cause, "EV_CHAN_ERROR argument 0 is the model's cause");
  h.expect_eq(errors[0][1], model_error_at, "EV_CHAN_ERROR at the model's sample");
  h.expect(before_error >= 2, "the word is read again after a reload, so it is stuck");
  h.expect(before_error <= kReloadLimit + 1, "the channel enters ERROR by the ninth successful report");
  h.expect(states.find('2') != std::string::npos, "the channel tracks before the error");

  // EVERY RECORD AND EVENT
  h.expect(states == expected_states, "the state sequence equals the model's");
  compare_records(h, masked, expected, "correlator record");
  h.expect_eq(masked.size(), expected.size(), "correlator records");
  compare_records(h, seen_meas, model.meas_records, "measurement record");
  h.expect(seen_meas.size() + 1 >= model.meas_records.size() && seen_meas.size() >= 5, "measurement records written");
  const auto loop_events = events_with(seen_events, {kEventTrack, 0x03, 0x04, 0x05, 0x06, 0x11, kEventParity, kEventChanError});
  compare_parity(h, seen_events, model.events);
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  h.expect(events_with(seen_events, {kEventReloadFail}).empty(), "no reload fails");
  h.expect_eq(h.lite_read_ok(kErrStatus) & (1u << 1 | 1u << 4), 0, "ERR_STATUS holds no code read or reload error");
  h.expect_eq(model.state(0), kStateError, "the model ends in ERROR");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateError, "STATE reads ERROR");
}

// Word 28 is read at chip 864. With 40-chip dumps the next dump begins at chip 880, past the
// margin. With 31-chip dumps the next one begins at chip 868, inside the margin, and the one
// after it at chip 899. Both end inside the word's pass through the window, which lasts to
// chip 960.
void test_parity_stuck(Harness& h) {
  const bool inside_margin = (h.random() & 1u) != 0;
  run_stuck(h, inside_margin ? 31 : 40, 28);
}

// STUCK WORD WHOSE PASS ENDS WITH A DUMP
// With 93-chip dumps a dump ends at chip 930, two chips after the read of word 30 at chip 928,
// so the next dump begins inside the first report's margin. That dump ends at the end of the
// code period, where the word leaves the window, and the dump after it holds no read and
// disarms the cause 2 check. As 93 divides 1,023, every period repeats this, and only the
// reload limit ends it.
void test_parity_stuck_aligned(Harness& h) { run_stuck(h, 93, 30); }

// STUCK WORD INSIDE ONE LONG DUMP
// With 341-chip dumps word 27 is read at chip 832 and leaves the window at chip 928, both
// inside the dump from chip 682 to the end of the code. That dump began before the first
// report, and the next one holds no read and disarms the cause 2 check.
void test_parity_stuck_long(Harness& h) { run_stuck(h, 341, 27); }

// RELOAD REPORT ON A DUMP BOUNDARY
// With 93-chip dumps word 29 is read at chip 896, and the dump that holds the read ends at
// chip 930, about 136 samples later. The memory's latency is random, so the last R beat of
// the reload is held back until the report's T is the last sample of that dump or the first
// sample of the next one. The model gives the sample of that dump before the run reaches it.
// The word is in use from chip 928, so its bad copy also flags parity in the dump after the
// report. The flags of both dumps must equal the model's.
void run_report_boundary(Harness& h, bool next_dump) {
  const std::string name = "track_l1c";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  constexpr unsigned kDumpChips = 93;
  constexpr unsigned kWord = 29;
  constexpr uint32_t kSnapSamples = 500;
  // The beat is taken mid-frame, after channel 0's pass, so the bad copy is still used in
  // sample T + 1 as the model has it.
  constexpr uint64_t kHeldCycle = 10;
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = kDumpChips;

  // FRONT END, RINGS AND LOOP
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(name) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  ring_program(h, meas, 0, kMeasRingBase, 8);
  mls::LoopSettings loop = track_settings();
  loop.lock_dumps = 1;
  loop.update_delay = 200;
  program_loop(h, loop);
  h.lite_write_ok(0x030, loop.update_delay);
  program_channel(h, 0, config);
  h.lite_write_ok(channel_register(0, 0x08), kDumpChips);
  h.lite_write_ok(channel_register(0, kCommit), 1);

  // CODE LOAD WITH A CORRUPTED WORD
  write_image(h, kImageBase, scenario.code);
  const uint32_t status = start_load(h, kImageBase, primary_words(h), 0 | 1u << 8 | kWord << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "load with an injected parity error completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);

  // START ABOUT 500 CHIPS BEFORE THE READ
  const double chip0 = scenario.value("chip_at_sample0");
  const double rate = scenario.value("code_rate");
  auto chips_to_read = [&](uint64_t time) {
    return std::fmod(32.0 * (kWord - 1) - (chip0 + rate * static_cast<double>(time - gap_end)) + 4.0 * 1023.0, 1023.0);
  };
  const uint64_t lead = 12 + loop.update_delay;
  while (chips_to_read(h.read_time() + lead) < 450.0 || chips_to_read(h.read_time() + lead) > 550.0) h.cycles(22 * 40);
  FrameClock clock;
  calibrate(h, clock);
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);
  const uint64_t snap_epoch = h.read_time() + 800;
  h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(snap_epoch));
  h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(snap_epoch >> 32));
  h.lite_write_ok(kSnapPeriod, kSnapSamples);
  h.lite_write_ok(kSnapCtrl, 1);

  // DUMP OF THE READ FROM THE MODEL
  // Only the dumps before it post updates that apply before it ends, so the reload report
  // does not move it.
  const StreamSource source(scenario, gap_end);
  uint64_t read_dump = 0;
  {
    mls::TrackModel ahead(h.build, kTmbocMask, loop);
    ahead.add_channel(0, config, scenario.code, 0);
    ahead.start(0, stamp, start);
    ahead.corrupt_word(0, kWord, true);
    size_t seen = 0;
    for (uint64_t time = stamp; read_dump == 0 && time < stamp + 3 * 4092; time++) {
      const mls::Sample sample = source.at(time);
      ahead.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
      for (; seen < ahead.corr_records.size() && read_dump == 0; seen++) {
        if ((ahead.corr_records[seen][0] >> kFlagParity) & 1u) read_dump = ahead.corr_records[seen][1];
      }
    }
  }
  const uint64_t report_at = read_dump + (next_dump ? 1 : 0);
  const uint64_t now = h.read_time();
  std::printf("dump of the read at %llu, report held for %llu, T now %llu\n", static_cast<unsigned long long>(read_dump),
              static_cast<unsigned long long>(report_at), static_cast<unsigned long long>(now));
  h.expect(read_dump > now + 200, "the model's dump of the read lies ahead of the design");

  // HOLD OF THE RELOAD'S LAST BEAT
  // A successful report comes two samples after the handshake of the last R beat.
  const uint64_t last_beat = kImageBase + 8 * (primary_words(h) + 32 - 1);
  h.memory.held_beats[last_beat] = h.frame_zero() + 22 * (report_at - 2) + kHeldCycle;

  // RUN
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<std::vector<uint64_t>> seen_meas;
  auto drain = [&]() {
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
    for (auto& record : ring_drain(h, meas)) seen_meas.push_back(record);
  };
  const uint64_t end_time = std::min<uint64_t>(gap_end + scenario.samples.size() - 100, read_dump + 3000);
  while (h.read_time() < end_time) {
    h.cycles(22 * 500);
    drain();
  }
  h.cycles(22 * 100);
  drain();
  const uint64_t last_time = h.read_time();

  // REPORT ON THE BOUNDARY
  const std::vector<uint64_t> reports = reload_reports(h, kImageBase, primary_words(h), stamp);
  size_t first_parity = seen_corr.size();
  for (size_t k = 0; k < seen_corr.size(); k++) {
    const auto& record = seen_corr[k];
    std::printf("dump %llu state %u bad %d parity %d reload %d\n", static_cast<unsigned long long>(record[1]),
                state_of(record), flag(record, kFlagBad), flag(record, kFlagParity), flag(record, kFlagReload));
    if (flag(record, kFlagParity) && first_parity == seen_corr.size()) first_parity = k;
  }
  std::printf("reload of word %u reported at %llu\n", kWord, static_cast<unsigned long long>(reports.empty() ? 0 : reports[0]));
  h.expect(h.memory.held_beats.empty(), "the held beat is taken");
  h.expect_eq(reports.size(), 1, "one reload after the start");
  h.expect_eq(reports[0], report_at,
              next_dump ? "the report falls on the first sample of the next dump" : "the report falls on the last sample of the read's dump");
  h.expect(first_parity + 1 < seen_corr.size() && seen_corr[first_parity][1] == read_dump,
           "the design's dump of the read is the model's");

  // MODEL WITH THE CORRUPTED WORD AND THE REPORT
  mls::TrackModel model(h.build, kTmbocMask, loop);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  model.set_snapshots(snap_epoch, kSnapSamples);
  model.corrupt_word(0, kWord, true);
  size_t next = 0;
  for (uint64_t time = stamp; time <= last_time; time++) {
    for (; next < reports.size() && reports[next] + 1 == time; next++) model.reload_done(0, reports[next]);
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }
  size_t model_read = model.corr_records.size();
  for (size_t k = 0; k < model.corr_records.size() && model_read == model.corr_records.size(); k++) {
    if (model.corr_records[k][1] == read_dump) model_read = k;
  }
  h.expect(model_read + 1 < model.corr_records.size(), "the model keeps the dump of the read and the next one");
  const bool read_reload = (model.corr_records[model_read][0] >> kFlagReload) & 1u;
  const bool next_reload = (model.corr_records[model_read + 1][0] >> kFlagReload) & 1u;
  std::printf("model reload flags: %d at %llu, %d at %llu\n", read_reload, static_cast<unsigned long long>(read_dump),
              next_reload, static_cast<unsigned long long>(model.corr_records[model_read + 1][1]));
  h.expect(read_reload && next_reload == next_dump, "the model flags the next dump only when T falls in it");

  // RECORDS AGAINST THE MODEL
  // A flagged dump holds zeroed chips whose count depends on the report's timing, so its
  // accumulators and discriminators are not compared.
  std::vector<std::vector<uint64_t>> masked = seen_corr;
  std::vector<mls::CorrRecord> expected = model.corr_records;
  for (size_t k = 0; k < masked.size() && k < expected.size(); k++) {
    if (!flag(masked[k], kFlagParity) && !flag(masked[k], kFlagReload)) continue;
    for (unsigned beat = 2; beat < 10; beat++) masked[k][beat] = expected[k][beat] = 0;
  }
  std::printf("correlator records %zu seen, %zu expected; measurement records %zu seen, %zu expected\n", masked.size(),
              expected.size(), seen_meas.size(), model.meas_records.size());
  compare_records(h, masked, expected, "correlator record");
  compare_records(h, seen_meas, model.meas_records, "measurement record");
  h.expect(masked.size() + 1 >= expected.size() && masked.size() >= 10, "every dump of the model has a correlator record");
  h.expect(seen_meas.size() + 1 >= model.meas_records.size() && seen_meas.size() >= 5, "measurement records written");
  const auto loop_events = events_with(seen_events, {kEventTrack, 0x03, 0x04, 0x05, 0x06, 0x11, kEventParity, kEventChanError});
  compare_parity(h, seen_events, model.events);
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  h.expect(events_with(seen_events, {kEventReloadFail, kEventChanError}).empty(), "no failed reload and no ERROR");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateTrack, "STATE reads TRACK");
}

void test_parity_report_last(Harness& h) { run_report_boundary(h, false); }
void test_parity_report_next(Harness& h) { run_report_boundary(h, true); }

// FRONT-END FAULT BESIDE A CODE FAULT
// The scenario's gap starts five samples after the lane reads word 13, which is loaded with a
// parity error, and a host load of channel 1 holds the reload back, so the gap hits the band
// while the reload is pending. The dump that holds the read and the gap carries the front-end
// fault beside the parity and reload flags. It must take the channel from TRACK to PULL_IN as
// any faulted dump does, and the measurements must stay invalid until the channel is in TRACK
// again.
void test_parity_fe_gap(Harness& h) {
  const std::string name = "track_parity_gap";
  const mls::Scenario scenario = mls::load_scenario(case_folder(name));
  const unsigned band = scenario.config.band;
  const unsigned format = static_cast<unsigned>(scenario.value("format"));
  constexpr unsigned kDumpChips = 93;
  constexpr unsigned kWord = 13;
  constexpr uint64_t kGapFirst = 24024;
  constexpr uint64_t kGapStop = 24124;
  constexpr uint64_t kStartAt = 21400;
  constexpr uint32_t kSnapSamples = 500;
  mls::ChannelConfig config = scenario.config;
  config.dump_chips = kDumpChips;
  h.expect(!scenario.samples[kGapFirst].valid && scenario.samples[kGapFirst - 1].valid && scenario.samples[kGapStop].valid,
           "scenario gap where expected");

  // FRONT END, RINGS AND LOOP
  const uint64_t lead_in = 300 + h.random() % 64;
  h.fe[band].load_file(case_folder(name) + "/samples.bin");
  h.fe[band].set_lead_in(lead_in);
  h.lite_write_ok(kCtrl, (1u << band) | (format << (2 + band)));
  h.cycles(22 * (lead_in + 100));
  const uint64_t gap_end = uint64_t{h.lite_read_ok(fe_register(band, 0x14))} << 32 | h.lite_read_ok(fe_register(band, 0x10));
  Ring events;
  Ring corr;
  Ring meas;
  ring_program(h, events, 2, kEventRingBase, 8);
  ring_program(h, corr, 1, kCorrRingBase, 8);
  ring_program(h, meas, 0, kMeasRingBase, 8);
  // Updates must apply before the next dump of 372 samples, or every post replaces the one
  // before it and the applied state never reaches TRACK.
  mls::LoopSettings loop = track_settings();
  loop.lock_dumps = 1;
  loop.update_delay = 200;
  program_loop(h, loop);
  h.lite_write_ok(0x030, loop.update_delay);
  program_channel(h, 0, config);
  h.lite_write_ok(channel_register(0, 0x08), kDumpChips);
  h.lite_write_ok(channel_register(0, kCommit), 1);
  program_channel(h, 1, config);

  // CODE LOAD WITH A CORRUPTED WORD
  write_image(h, kImageBase, scenario.code);
  const uint32_t status = start_load(h, kImageBase, primary_words(h), 0 | 1u << 8 | kWord << 16);
  h.expect_eq(status & 0x1Fu, 0x2u, "load with an injected parity error completes");
  ring_wait_event(h, events, kEventLoadDone, h.now() + 200000);

  // START LESS THAN ONE CODE PERIOD BEFORE THE READ
  // The word is first read when the prompt enters word 12 (chip 384), at stream sample 24019.
  const double chip0 = scenario.value("chip_at_sample0");
  const double rate = scenario.value("code_rate");
  const uint32_t delay = h.lite_read_ok(0x030);
  while (h.read_time() + 12 + delay < gap_end + kStartAt) h.cycles(22 * 40);
  FrameClock clock;
  calibrate(h, clock);
  mls::TrackStart start;
  const uint64_t stamp = start_channel(h, clock, scenario, gap_end, 0, start);
  h.expect(start.chip > 32 * kWord || start.chip + 64 < 32 * kWord, "the start's window leaves out the corrupted word");
  uint64_t read_at = stamp + delay;
  while (std::fmod(chip0 + rate * static_cast<double>(read_at - gap_end), 1023.0) < 32.0 * (kWord - 1) ||
         std::fmod(chip0 + rate * static_cast<double>(read_at - gap_end), 1023.0) > 32.0 * (kWord - 1) + 1.0) {
    read_at++;
  }
  const uint64_t snap_epoch = h.read_time() + 800;
  h.lite_write_ok(kSnapEpochLo, static_cast<uint32_t>(snap_epoch));
  h.lite_write_ok(kSnapEpochHi, static_cast<uint32_t>(snap_epoch >> 32));
  h.lite_write_ok(kSnapPeriod, kSnapSamples);
  h.lite_write_ok(kSnapCtrl, 1);

  // HOST LOAD OF CHANNEL 1 AROUND THE READ
  constexpr uint64_t kOtherImage = kImageBase + 0x10000;
  write_image(h, kOtherImage, scenario.code);
  while (h.read_time() + 3 < read_at) h.cycles(22);
  const uint64_t load_at = h.read_time();
  const uint32_t other = start_load(h, kOtherImage, primary_words(h), 1);
  std::printf("word %u read near %llu, gap from %llu to %llu, host load of channel 1 from %llu to %llu\n", kWord,
              static_cast<unsigned long long>(read_at), static_cast<unsigned long long>(gap_end + kGapFirst),
              static_cast<unsigned long long>(gap_end + kGapStop - 1), static_cast<unsigned long long>(load_at),
              static_cast<unsigned long long>(h.read_time()));
  h.expect_eq(other & 0x1Fu, 0x2u, "the host load of channel 1 completes");

  // RUN
  std::vector<std::vector<uint64_t>> seen_corr;
  std::vector<std::vector<uint64_t>> seen_events;
  std::vector<std::vector<uint64_t>> seen_meas;
  const uint64_t end_time = std::min<uint64_t>(gap_end + scenario.samples.size() - 100, stamp + 14000);
  while (h.read_time() < end_time) {
    h.cycles(22 * 1000);
    for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
    for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
    for (auto& record : ring_drain(h, meas)) seen_meas.push_back(record);
  }
  h.cycles(22 * 100);
  for (auto& record : ring_drain(h, corr)) seen_corr.push_back(record);
  for (auto& record : ring_drain(h, events)) seen_events.push_back(record);
  for (auto& record : ring_drain(h, meas)) seen_meas.push_back(record);
  const uint64_t last_time = h.read_time();

  // THE DUMP WITH BOTH FAULTS
  size_t mixed = seen_corr.size();
  std::string states;
  for (size_t k = 0; k < seen_corr.size(); k++) {
    const auto& record = seen_corr[k];
    std::printf("dump %llu state %u bad %d front end %d parity %d reload %d\n", static_cast<unsigned long long>(record[1]),
                state_of(record), flag(record, kFlagBad), flag(record, kFlagFrontEnd), flag(record, kFlagParity),
                flag(record, kFlagReload));
    states += static_cast<char>('0' + state_of(record));
    if (mixed == seen_corr.size() && flag(record, kFlagFrontEnd) && (flag(record, kFlagParity) || flag(record, kFlagReload))) {
      mixed = k;
    }
  }
  h.expect(mixed < seen_corr.size(), "a dump carries the front-end fault beside a code fault");
  if (mixed < seen_corr.size()) {
    const auto& record = seen_corr[mixed];
    h.expect(flag(record, kFlagParity) && flag(record, kFlagReload) && flag(record, kFlagBad),
             "the dump that holds the read and the gap carries parity, reload and bad");
    h.expect(record[1] >= gap_end + kGapFirst && record[1] < gap_end + kGapStop + 4 * kDumpChips + 4,
             "the dump holds the gap");
    h.expect(mixed > 0 && state_of(seen_corr[mixed - 1]) == kStateTrack, "the channel tracks before the fault");
    h.expect_eq(state_of(record), kStatePullIn, "the dump takes the channel to PULL_IN");
  }
  const size_t back = mixed < states.size() ? states.find('2', mixed) : std::string::npos;
  h.expect(back != std::string::npos, "the channel returns to TRACK after the fault");

  // RELOAD REPORT
  const std::vector<uint64_t> reports = reload_reports(h, kImageBase, primary_words(h), stamp);
  std::printf("reload of word %u reported at %llu\n", kWord,
              static_cast<unsigned long long>(reports.empty() ? 0 : reports[0]));
  h.expect_eq(reports.size(), 1, "one reload after the start");
  h.expect(reports[0] > gap_end + kGapFirst, "the reload is reported after the gap begins");

  // MODEL WITH THE CORRUPTED WORD AND THE REPORT
  // The front-end fault comes from the model's own samples.
  mls::TrackModel model(h.build, kTmbocMask, loop);
  model.add_channel(0, config, scenario.code, 0);
  model.start(0, stamp, start);
  model.set_snapshots(snap_epoch, kSnapSamples);
  model.corrupt_word(0, kWord, true);
  const StreamSource source(scenario, gap_end);
  size_t next = 0;
  for (uint64_t time = stamp; time <= last_time; time++) {
    for (; next < reports.size() && reports[next] + 1 == time; next++) model.reload_done(0, reports[next]);
    const mls::Sample sample = source.at(time);
    model.step(band == 0 ? sample : mls::Sample{}, band == 1 ? sample : mls::Sample{}, time);
  }

  // RECORDS AGAINST THE MODEL
  // A code-fault dump holds zeroed chips whose count depends on the reload's timing, so its
  // accumulators and discriminators are not compared.
  std::vector<std::vector<uint64_t>> masked = seen_corr;
  std::vector<mls::CorrRecord> expected = model.corr_records;
  for (size_t k = 0; k < masked.size() && k < expected.size(); k++) {
    if (!flag(masked[k], kFlagParity) && !flag(masked[k], kFlagReload)) continue;
    for (unsigned beat = 2; beat < 10; beat++) masked[k][beat] = expected[k][beat] = 0;
  }
  std::printf("correlator records %zu seen, %zu expected; measurement records %zu seen, %zu expected\n", masked.size(),
              expected.size(), seen_meas.size(), model.meas_records.size());
  compare_records(h, masked, expected, "correlator record");
  compare_records(h, seen_meas, model.meas_records, "measurement record");
  h.expect(masked.size() + 1 >= expected.size() && masked.size() >= 30, "every dump of the model has a correlator record");
  h.expect(seen_meas.size() + 1 >= model.meas_records.size() && seen_meas.size() >= 20, "measurement records written");
  const auto loop_events = events_with(seen_events, {kEventTrack, 0x03, 0x04, 0x05, 0x06, 0x11, kEventParity, kEventChanError});
  compare_parity(h, seen_events, model.events);
  compare_records(h, loop_events, model.events, "loop-engine event");
  h.expect_eq(loop_events.size(), model.events.size(), "loop-engine events");
  h.expect(events_with(seen_events, {kEventReloadFail, kEventChanError, 0x03}).empty(),
           "no failed reload, no ERROR and no loss of lock");

  // MEASUREMENTS INVALID FROM THE GAP UNTIL TRACK, THEN VALID
  uint64_t track_again = 0;
  for (size_t k = mixed; k < seen_corr.size() && track_again == 0; k++) {
    if (state_of(seen_corr[k]) == kStateTrack) track_again = seen_corr[k][1];
  }
  unsigned valid_before = 0;
  unsigned invalid_between = 0;
  unsigned valid_between = 0;
  unsigned valid_after = 0;
  for (const auto& record : seen_meas) {
    if (channel_of(record) != 0) continue;
    const bool valid = flag(record, 24);
    const uint64_t time = record[1];
    if (time < gap_end + kGapFirst) {
      valid_before += valid;
    } else if (track_again == 0 || time <= track_again + delay) {
      invalid_between += !valid;
      valid_between += valid;
    } else {
      valid_after += valid;
    }
  }
  std::printf("measurements: %u valid before the gap, %u invalid and %u valid until TRACK at %llu, %u valid after\n",
              valid_before, invalid_between, valid_between, static_cast<unsigned long long>(track_again), valid_after);
  h.expect(valid_before > 0, "measurements are valid in TRACK before the gap");
  h.expect(invalid_between > 0 && valid_between == 0, "no measurement is valid from the gap until TRACK applies");
  h.expect(valid_after > 0, "measurements are valid again after the return to TRACK");
  h.expect_eq(h.lite_read_ok(channel_register(0, kChannelState)), kStateTrack, "STATE reads TRACK");
}

// FRONT-END FAULT WITH THE SIGNAL GONE
// A gap takes the tracking channel back to PULL_IN and the signal never returns. The pull-in
// limit must take the channel out of PULL_IN.
void test_fe_fault_pullin_limit(Harness& h) {
  EpisodePlan plan = episode_plan("fe_fault_gone");
  plan.length = 100000;
  plan.channels = 1;
  plan.loop.pullin_limit = 6;
  const mls::Scenario scenario = mls::load_scenario(case_folder(plan.scenario));
  const EpisodeRun run = run_episode_design(h, plan, scenario);

  // Model of the run, reacquisition tasks included
  EpisodeModel model;
  model.track = std::make_unique<mls::TrackModel>(h.build, kTmbocMask, plan.loop);
  model.track->add_channel(0, episode_config(plan, scenario), scenario.code, 0);
  model.track->start(0, run.stamps[0], truth_at(scenario, run.gap_end, run.stamps[0] + plan.loop.update_delay));
  const StreamSource source(scenario, run.gap_end);
  std::vector<std::vector<uint64_t>> done = events_with(run.events, {kEventReacqDone});
  size_t next = 0;
  for (uint64_t time = run.stamps[0]; time <= run.last_time; time++) {
    const mls::Sample sample = source.at(time);
    model.track->step(scenario.config.band == 0 ? sample : mls::Sample{},
                      scenario.config.band == 1 ? sample : mls::Sample{}, time);
    for (; next < done.size() && next < model.track->request_log.size(); next++) {
      mls::ReacqSettings reacq = plan.reacq;
      reacq.update_delay = plan.loop.update_delay;
      const mls::ReacqOutcome outcome = mls::run_reacq(model.track->request_log[next], reacq, episode_config(plan, scenario),
                                                       scenario.code, kTmbocMask, done[next][1], source);
      model.reacq_events.push_back(outcome.event);
      h.expect(!outcome.found, "no reacquisition finds the blocked signal");
    }
  }
  compare_episode(h, run, model, 1);

  // PULL_IN AFTER THE FAULT
  std::string states;
  uint64_t fault_at = 0;
  for (const auto& record : run.corr) {
    if (channel_of(record) != 0) continue;
    states += static_cast<char>('0' + state_of(record));
    if (fault_at == 0 && flag(record, kFlagBad) && state_of(record) == kStatePullIn) fault_at = record[1];
  }
  std::printf("states %s, faulted dump at %llu\n", states.c_str(), static_cast<unsigned long long>(fault_at));
  const size_t track = states.find('2');
  const size_t entry = track == std::string::npos ? track : states.find('1', track);
  size_t stay = 0;
  while (entry != std::string::npos && entry + stay < states.size() && states[entry + stay] == '1') stay++;
  h.expect(fault_at != 0, "a faulted dump takes the tracking channel to PULL_IN");
  h.expect(entry != std::string::npos && entry + stay < states.size(), "the channel leaves PULL_IN");
  h.expect(stay <= plan.loop.pullin_limit, "the channel leaves PULL_IN within PULLIN_LIMIT dumps");
  h.expect(h.lite_read_ok(channel_register(0, kChannelState)) != kStatePullIn, "STATE no longer reads PULL_IN");
  h.expect_eq(h.lite_read_ok(kCmdDrops), 0, "no command or load dropped");
}

namespace {
const TestRegistrar kParityMidtrackReload("parity_midtrack_reload", test_parity_midtrack_reload);
const TestRegistrar kFeFaultPullinLimit("fe_fault_pullin_limit", test_fe_fault_pullin_limit);
const TestRegistrar kParityFeGap("parity_fe_gap", test_parity_fe_gap);
const TestRegistrar kParityUncured("parity_uncured", test_parity_uncured);
const TestRegistrar kParityStuck("parity_stuck", test_parity_stuck);
const TestRegistrar kParityStuckAligned("parity_stuck_aligned", test_parity_stuck_aligned);
const TestRegistrar kParityStuckLong("parity_stuck_long", test_parity_stuck_long);
const TestRegistrar kParityReportLast("parity_report_last", test_parity_report_last);
const TestRegistrar kParityReportNext("parity_report_next", test_parity_report_next);
}  // namespace

}  // namespace tb
