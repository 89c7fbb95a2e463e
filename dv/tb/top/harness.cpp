#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>

namespace tb {

namespace {

constexpr unsigned kHalfStepsPerSample = 44;  // 22 core cycles
constexpr unsigned kStartEdgeInFrame = 11;
constexpr uint64_t kLiteTimeout = 20000;
constexpr unsigned kMaxWrites = 4;
constexpr unsigned kMaxReads = 2;
constexpr unsigned kMaxBurst = 16;

}  // namespace

// FRONT-END DRIVER
void FeDriver::load_file(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) throw Failure("cannot open sample file " + path);
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  stream_.clear();
  for (size_t k = 0; k + 1 < bytes.size(); k += 2) {
    FeSample sample;
    sample.i = bytes[k] & 0xFu;
    sample.q = bytes[k] >> 4;
    sample.valid = bytes[k + 1] & 1u;
    sample.stopped = (bytes[k + 1] >> 1) & 1u;
    stream_.push_back(sample);
  }
}

void FeDriver::add_period(uint64_t first, uint64_t count, unsigned cycles) {
  periods_.emplace_back(FeStretch{first, count}, cycles);
}

bool FeDriver::inside(const std::vector<FeStretch>& stretches, uint64_t index) {
  for (const FeStretch& stretch : stretches) {
    if (index >= stretch.first && index < stretch.first + stretch.count) return true;
  }
  return false;
}

FeSample FeDriver::next(std::mt19937_64& random) {
  FeSample sample;
  if (offered_ >= lead_in_) {
    const uint64_t index = offered_ - lead_in_;
    if (index < stream_.size()) {
      sample = stream_[index];
    } else if (random_) {
      sample.i = random() & ((1u << width_) - 1);
      sample.q = random() & ((1u << width_) - 1);
      sample.valid = true;
    }
    sample.stopped = sample.stopped || inside(stops_, index);
    sample.reset = inside(resets_, index);
    for (const auto& [stretch, cycles] : periods_) {
      if (index >= stretch.first && index < stretch.first + stretch.count) sample.period = cycles;
    }
  }
  offered_++;
  return sample;
}

// HOST MEMORY
uint64_t HostMemory::read64(uint64_t address) const {
  auto found = words.find(address & ~uint64_t{7});
  return found == words.end() ? 0 : found->second;
}

unsigned HostMemory::response(uint64_t address) const {
  if (decode_beats.count(address) != 0) return 3;
  return error_beats.count(address) != 0 ? 2 : 0;
}

void HostMemory::write64(uint64_t address, uint64_t data, uint8_t strobe) {
  uint64_t& word = words[address & ~uint64_t{7}];
  for (unsigned b = 0; b < 8; b++) {
    if ((strobe >> b) & 1u) {
      const uint64_t mask = uint64_t{0xFF} << (8 * b);
      word = (word & ~mask) | (data & mask);
    }
  }
}

// CONSTRUCTION AND RESET
Harness::Harness(const mls::Build& build_in, uint64_t seed, int argc, char** argv)
    : build(build_in), random(seed), regs(build_in), context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  if (const char* limit = std::getenv("DV_CYCLE_LIMIT")) cycle_limit_ = std::strtoull(limit, nullptr, 10);
  top_.reset(new Vmls_gnss(context_.get()));
  phase_[0] = random() % kHalfStepsPerSample;
  phase_[1] = random() % kHalfStepsPerSample;
  position_[0] = phase_[0];
  position_[1] = phase_[1];
  std::printf("seed %llu: sample clock phases %u and %u half cycles\n", static_cast<unsigned long long>(seed),
              phase_[0], phase_[1]);

  top_->i_rst_n = 0;
  set_fe_reset(0, true);
  set_fe_reset(1, true);
  top_->i_l1_valid = 0;
  top_->i_l2_valid = 0;
  top_->i_s_awvalid = 0;
  top_->i_s_wvalid = 0;
  top_->i_s_bready = 0;
  top_->i_s_arvalid = 0;
  top_->i_s_rready = 0;
  top_->i_s_awprot = 0;
  top_->i_s_arprot = 0;
  top_->i_m_awready = 0;
  top_->i_m_wready = 0;
  top_->i_m_bvalid = 0;
  top_->i_m_arready = 0;
  top_->i_m_rvalid = 0;
  top_->eval();
  cycles(4 * 22);
  set_fe_reset(0, false);
  set_fe_reset(1, false);
  core_reset(16);
}

Harness::~Harness() {
  top_->final();
#if VM_COVERAGE
  // Coverage of a failed test is kept too, because the run still exercised the design.
  if (const char* path = std::getenv("DV_COVERAGE_FILE")) context_->coveragep()->write(path);
#endif
}

void Harness::core_reset(unsigned length) {
  top_->i_rst_n = 0;
  for (unsigned k = 0; k < length; k++) {
    cycle();
    if (k >= 1) {
      expect(!top_->o_s_awready && !top_->o_s_wready && !top_->o_s_arready, "AXI4-Lite ready low in reset");
      expect(!top_->o_m_awvalid && !top_->o_m_wvalid && !top_->o_m_arvalid, "AXI4 valid low in reset");
      expect(!top_->o_m_bready && !top_->o_m_rready, "AXI4 ready low in reset");
    }
  }
  writes_.clear();
  write_responses_.clear();
  reads_.clear();
  outstanding_writes_ = 0;
  outstanding_reads_ = 0;
  regs.reset();
  lite_kind_ = LiteKind::kNone;
  top_->i_rst_n = 1;
  top_->eval();
  frame_zero_ = cycle_;
}

// The read is on the bus in the first cycle with the reset released.
LiteResult Harness::core_reset_then_read(unsigned length, uint16_t address) {
  core_reset(length);
  lite_kind_ = LiteKind::kRead;
  lite_address_ = address;
  aw_done_ = false;
  lite_done_ = false;
  aw_at_ = cycle_;
  top_->i_s_arvalid = 1;
  top_->i_s_araddr = address;
  top_->i_s_rready = 1;
  top_->eval();
  const uint64_t start = cycle_;
  while (!lite_done_) {
    cycle();
    if (cycle_ - start > kLiteTimeout) throw Failure("AXI4-Lite read after reset hung");
  }
  return lite_result_;
}

void Harness::set_fe_reset(unsigned band, bool asserted) {
  fe_reset_[band] = asserted;
  const bool level = !(fe_reset_[band] || held_reset_[band]);
  if (band == 0) {
    top_->i_l1_rst_n = level;
  } else {
    top_->i_l2_rst_n = level;
  }
}

// CLOCKING
void Harness::half_step(bool core_high) {
  half_++;
  top_->i_clk = core_high;
  bool period_start[2] = {false, false};
  bool level[2] = {false, false};
  for (unsigned band = 0; band < 2; band++) {
    position_[band]++;
    if (position_[band] >= length_[band]) position_[band] = 0;
    if (position_[band] == 0) {
      period_start[band] = true;
      skipped_[band] = stopped_[band];
      if (record_edges_[band] && !skipped_[band]) {
        const uint64_t half = core_high ? 2 * cycle_ : 2 * cycle_ - 1;
        edges_[band].push_back(FeEdge{cycle_, fe[band].offered() - 1, half});
      }
    }
    level[band] = position_[band] < length_[band] / 2 && !skipped_[band];
  }
  top_->i_l1_clk = level[0];
  top_->i_l2_clk = level[1];
  top_->eval();
  if (period_start[0] || period_start[1]) {
    for (unsigned band = 0; band < 2; band++) {
      if (period_start[band]) load_sample(band);
    }
    top_->eval();
  }
}

// A stopped sample consumes one period with no rising edge. The period and the reset of a
// sample apply from the edge that loads it, so the reset is seen at the next rising edge.
void Harness::load_sample(unsigned band) {
  const FeSample sample = fe[band].next(random);
  stopped_[band] = sample.stopped;
  length_[band] = 2 * sample.period;
  held_reset_[band] = sample.reset;
  set_fe_reset(band, fe_reset_[band]);
  if (band == 0) {
    top_->i_l1_valid = sample.valid;
    top_->i_l1_i = sample.i;
    top_->i_l1_q = sample.q;
  } else {
    top_->i_l2_valid = sample.valid;
    top_->i_l2_i = sample.i;
    top_->i_l2_q = sample.q;
  }
}

void Harness::cycle() {
  // Handshakes seen before the edge
  fire_aw_ = top_->i_s_awvalid && top_->o_s_awready;
  fire_w_ = top_->i_s_wvalid && top_->o_s_wready;
  fire_b_ = top_->o_s_bvalid && top_->i_s_bready;
  fire_ar_ = top_->i_s_arvalid && top_->o_s_arready;
  fire_r_ = top_->o_s_rvalid && top_->i_s_rready;
  if (fire_b_) lite_result_.resp = top_->o_s_bresp;
  if (fire_r_) lite_result_ = LiteResult{top_->o_s_rdata, top_->o_s_rresp};
  axi_slave_before();
  check_protocol();

  half_step(true);
  cycle_++;
  if (cycle_ > watchdog_) throw Failure("watchdog: test ran past " + std::to_string(watchdog_) + " cycles");
  if (cycle_ > cycle_limit_) throw Failure("stopped at DV_CYCLE_LIMIT, " + std::to_string(cycle_limit_) + " cycles");

  drive_lite();
  axi_slave_after();
  top_->eval();
  half_step(false);
}

void Harness::cycles(uint64_t count) {
  for (uint64_t k = 0; k < count; k++) cycle();
}

// AXI4-LITE DRIVER
void Harness::drive_lite() {
  if (!top_->i_rst_n) {
    top_->i_s_awvalid = 0;
    top_->i_s_wvalid = 0;
    top_->i_s_arvalid = 0;
    top_->i_s_bready = 0;
    top_->i_s_rready = 0;
    return;
  }
  if (lite_kind_ == LiteKind::kWrite) {
    if (!(aw_done_ && w_done_) && (aw_done_ || fire_aw_) && (w_done_ || fire_w_)) start_edge_ = cycle_;
    aw_done_ = aw_done_ || fire_aw_;
    w_done_ = w_done_ || fire_w_;
    if (fire_b_) {
      expect(aw_done_ && w_done_, "write response after both AW and W");
      lite_done_ = true;
      lite_kind_ = LiteKind::kNone;
    }
  } else if (lite_kind_ == LiteKind::kRead) {
    aw_done_ = aw_done_ || fire_ar_;
    if (fire_r_) {
      expect(aw_done_, "read data after the address");
      lite_done_ = true;
      lite_kind_ = LiteKind::kNone;
    }
  }
  const bool writing = lite_kind_ == LiteKind::kWrite;
  const bool reading = lite_kind_ == LiteKind::kRead;
  top_->i_s_awvalid = writing && !aw_done_ && cycle_ >= aw_at_;
  top_->i_s_awaddr = lite_address_;
  top_->i_s_wvalid = writing && !w_done_ && cycle_ >= w_at_;
  top_->i_s_wdata = lite_data_;
  top_->i_s_wstrb = lite_strobe_;
  top_->i_s_bready = writing ? (random() % 3 != 0 || prompt_) : 0;
  top_->i_s_arvalid = reading && !aw_done_ && cycle_ >= aw_at_;
  top_->i_s_araddr = lite_address_;
  top_->i_s_rready = reading ? (random() % 3 != 0) : 0;
}

LiteResult Harness::lite_read(uint16_t address) {
  lite_kind_ = LiteKind::kRead;
  lite_address_ = address;
  aw_done_ = false;
  lite_done_ = false;
  aw_at_ = cycle_ + random() % 4;
  const uint64_t start = cycle_;
  while (!lite_done_) {
    cycle();
    if (cycle_ - start > kLiteTimeout) throw Failure("AXI4-Lite read hung at " + std::to_string(address));
  }
  return lite_result_;
}

unsigned Harness::lite_write(uint16_t address, uint32_t data, unsigned strobe) {
  lite_kind_ = LiteKind::kWrite;
  lite_address_ = address;
  lite_data_ = data;
  lite_strobe_ = strobe;
  aw_done_ = false;
  w_done_ = false;
  lite_done_ = false;
  aw_at_ = cycle_ + random() % 5;
  w_at_ = cycle_ + random() % 5;
  const uint64_t start = cycle_;
  while (!lite_done_) {
    cycle();
    if (cycle_ - start > kLiteTimeout) throw Failure("AXI4-Lite write hung at " + std::to_string(address));
  }
  return lite_result_.resp;
}

// The write starts at the edge after its AW and W are both taken, and a stamped write takes the
// T of that edge. One channel is offered in the cycle before frame cycle 11 of the sample and the
// other up to three cycles earlier, so the start edge sits mid-frame. Returns the stamp taken.
uint64_t Harness::write_at_time(uint64_t time, uint16_t address, uint32_t data) {
  return write_at_edge(frame_zero_ + 22 * time + kStartEdgeInFrame, address, data);
}

// A write whose start edge is the given core edge, with AW and W offered as above. With
// prompt the response is taken as soon as it is offered, because the slave starts no write
// before then, and the next write can start two edges after this one returns.
uint64_t Harness::write_at_edge(uint64_t edge, uint16_t address, uint32_t data, bool prompt) {
  expect(edge >= cycle_ + 2, "stamped write target still ahead");
  const uint64_t early = std::max(cycle_, edge - 1 - random() % 4);
  const bool address_first = random() % 2 != 0;
  prompt_ = prompt;
  lite_kind_ = LiteKind::kWrite;
  lite_address_ = address;
  lite_data_ = data;
  lite_strobe_ = 0xF;
  aw_done_ = false;
  w_done_ = false;
  lite_done_ = false;
  aw_at_ = address_first ? early : edge - 1;
  w_at_ = address_first ? edge - 1 : early;
  const uint64_t begin = cycle_;
  while (!lite_done_) {
    cycle();
    if (cycle_ - begin > kLiteTimeout) throw Failure("AXI4-Lite write hung at " + std::to_string(address));
  }
  prompt_ = false;
  char text[80];
  std::snprintf(text, sizeof(text), "write 0x%04x OKAY", address);
  expect_eq(lite_result_.resp, 0, text);
  regs.write(address, data, 0xF);
  return time_of_edge(start_edge_);
}

void Harness::lite_write_ok(uint16_t address, uint32_t data) {
  char text[80];
  std::snprintf(text, sizeof(text), "write 0x%04x OKAY", address);
  expect_eq(lite_write(address, data), 0, text);
  regs.write(address, data, 0xF);
}

uint32_t Harness::lite_read_ok(uint16_t address) {
  char text[80];
  std::snprintf(text, sizeof(text), "read 0x%04x OKAY", address);
  LiteResult result = lite_read(address);
  expect_eq(result.resp, 0, text);
  return result.data;
}

uint64_t Harness::read_time() {
  const uint32_t low = lite_read_ok(0x018);
  const uint32_t high = lite_read_ok(0x01C);
  return uint64_t{high} << 32 | low;
}

// AXI4 HOST-MEMORY SLAVE
void Harness::axi_slave_before() {
  fire_maw_ = top_->o_m_awvalid && top_->i_m_awready;
  fire_mw_ = top_->o_m_wvalid && top_->i_m_wready;
  fire_mb_ = top_->i_m_bvalid && top_->o_m_bready;
  fire_mar_ = top_->o_m_arvalid && top_->i_m_arready;
  fire_mr_ = top_->i_m_rvalid && top_->o_m_rready;

  if (fire_maw_) {
    Burst burst;
    burst.id = top_->o_m_awid;
    burst.address = top_->o_m_awaddr;
    burst.beats = top_->o_m_awlen + 1u;
    expect(top_->o_m_awsize == 3 && top_->o_m_awburst == 1, "AW is 8-byte INCR");
    expect(burst.beats <= kMaxBurst, "AW burst at most 16 beats");
    expect((burst.address & 7u) == 0, "AW address aligned");
    expect((burst.address >> 12) == ((burst.address + 8 * burst.beats - 1) >> 12), "AW burst inside 4 KB");
    writes_.push_back(burst);
    outstanding_writes_++;
    expect(outstanding_writes_ <= kMaxWrites, "at most four writes outstanding");
  }
  if (fire_mw_) {
    expect(!writes_.empty(), "W beat belongs to an accepted AW");
    Burst& burst = writes_.front();
    const uint64_t address = burst.address + 8 * burst.done;
    memory.write64(address, top_->o_m_wdata, top_->o_m_wstrb);
    if (burst.error == 0) burst.error = memory.response(address);
    burst.done++;
    expect(top_->o_m_wlast == (burst.done == burst.beats), "WLAST on the last beat only");
  }
  if (fire_mar_) {
    Burst burst;
    burst.id = top_->o_m_arid;
    burst.address = top_->o_m_araddr;
    burst.beats = top_->o_m_arlen + 1u;
    burst.ready_cycle = cycle_ + 1 + random() % 12;
    expect(top_->o_m_arsize == 3 && top_->o_m_arburst == 1, "AR is 8-byte INCR");
    expect(burst.beats <= kMaxBurst, "AR burst at most 16 beats");
    expect((burst.address >> 12) == ((burst.address + 8 * burst.beats - 1) >> 12), "AR burst inside 4 KB");
    reads_.push_back(burst);
    outstanding_reads_++;
    expect(outstanding_reads_ <= kMaxReads, "at most two reads outstanding");
  }
}

void Harness::axi_slave_after() {
  if (!top_->i_rst_n) {
    writes_.clear();
    write_responses_.clear();
    reads_.clear();
    outstanding_writes_ = 0;
    outstanding_reads_ = 0;
    top_->i_m_awready = 0;
    top_->i_m_wready = 0;
    top_->i_m_bvalid = 0;
    top_->i_m_arready = 0;
    top_->i_m_rvalid = 0;
    return;
  }
  if (fire_mw_ && writes_.front().done == writes_.front().beats) {
    Burst burst = writes_.front();
    writes_.pop_front();
    burst.ready_cycle = cycle_ + random() % 10;
    write_responses_.push_back(burst);
  }
  if (fire_mb_) {
    write_responses_.pop_front();
    outstanding_writes_--;
  }
  if (fire_mr_) {
    Burst& burst = reads_.front();
    memory.held_beats.erase(burst.address + 8 * burst.done);
    read_beats.emplace_back(burst.address + 8 * burst.done, cycle_);
    burst.done++;
    burst.ready_cycle = cycle_ + random() % 3;
    if (burst.done == burst.beats) {
      reads_.pop_front();
      outstanding_reads_--;
    }
  }

  top_->i_m_awready = random() % 4 != 0;
  top_->i_m_wready = !writes_.empty() && random() % 4 != 0;
  top_->i_m_arready = random() % 4 != 0;

  const bool b_ready = !write_responses_.empty() && cycle_ >= write_responses_.front().ready_cycle;
  top_->i_m_bvalid = b_ready;
  if (b_ready) {
    top_->i_m_bid = write_responses_.front().id;
    top_->i_m_bresp = write_responses_.front().error;
  }
  bool r_ready = !reads_.empty() && cycle_ >= reads_.front().ready_cycle;
  if (r_ready) {
    const auto held = memory.held_beats.find(reads_.front().address + 8 * reads_.front().done);
    r_ready = held == memory.held_beats.end() || cycle_ >= held->second;
  }
  top_->i_m_rvalid = r_ready;
  if (r_ready) {
    const Burst& burst = reads_.front();
    const uint64_t address = burst.address + 8 * burst.done;
    top_->i_m_rid = burst.id;
    top_->i_m_rdata = memory.read64(address);
    top_->i_m_rresp = memory.response(address);
    top_->i_m_rlast = burst.done + 1 == burst.beats;
  }
}

// PROTOCOL WATCH
void Harness::check_protocol() {
  if (top_->i_rst_n) {
    if (last_bvalid_) expect(top_->o_s_bvalid, "BVALID held until BREADY");
    if (last_rvalid_) expect(top_->o_s_rvalid && top_->o_s_rdata == last_rdata_, "RVALID and RDATA held until RREADY");
    if (last_mawvalid_) expect(top_->o_m_awvalid && top_->o_m_awaddr == last_mawaddr_, "AWVALID and AWADDR held");
    if (last_marvalid_) expect(top_->o_m_arvalid && top_->o_m_araddr == last_maraddr_, "ARVALID and ARADDR held");
  }
  last_bvalid_ = top_->o_s_bvalid && !fire_b_ && top_->i_rst_n;
  last_rvalid_ = top_->o_s_rvalid && !fire_r_ && top_->i_rst_n;
  last_rdata_ = top_->o_s_rdata;
  last_mawvalid_ = top_->o_m_awvalid && !fire_maw_ && top_->i_rst_n;
  last_mawaddr_ = top_->o_m_awaddr;
  last_marvalid_ = top_->o_m_arvalid && !fire_mar_ && top_->i_rst_n;
  last_maraddr_ = top_->o_m_araddr;
}

// CHECKS
void Harness::expect(bool condition, const std::string& what) {
  if (!condition) throw Failure(what + " (cycle " + std::to_string(cycle_) + ")");
}

void Harness::expect_eq(uint64_t seen, uint64_t expected, const std::string& what) {
  if (seen != expected) {
    char text[96];
    std::snprintf(text, sizeof(text), ": seen 0x%llx, expected 0x%llx", static_cast<unsigned long long>(seen),
                  static_cast<unsigned long long>(expected));
    throw Failure(what + text + " (cycle " + std::to_string(cycle_) + ")");
  }
}

}  // namespace tb
