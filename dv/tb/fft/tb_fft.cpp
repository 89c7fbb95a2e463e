#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_fft_top.h"
#include "verilated.h"

namespace {

struct Job {
  int id = 0;
  int channel = 0;
  int reuse = 0;
  int bin_first = 0;
  int bin_count = 1;
  std::string capture_file;
  std::string replica_file;
  int abort_after_bins = -1;  // abort once this many bins have streamed
  int capture_delay = 0;
  int replica_delay = 0;
  int capture_gap = 0;  // one idle cycle after every capture_gap writes
  int abort_cycle = -1;  // abort this many cycles after acceptance
  std::vector<uint16_t> capture;
  std::vector<uint16_t> replica;
};

std::vector<uint16_t> load_words(const std::string& path, int points) {
  std::vector<uint16_t> words;
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    std::exit(2);
  }
  std::string token;
  while (in >> token) words.push_back(static_cast<uint16_t>(std::stoul(token, nullptr, 16)));
  if (static_cast<int>(words.size()) != points) {
    std::fprintf(stderr, "%s holds %zu words, expected %d\n", path.c_str(), words.size(), points);
    std::exit(2);
  }
  return words;
}

// One loader: start pulse, delay, one word per cycle with optional gaps, done pulse.
struct Loader {
  const std::vector<uint16_t>* words = nullptr;
  bool active = false;
  int delay = 0;
  int gap = 0;
  int next = 0;
  int since_gap = 0;
  bool done_pulse = false;

  void start(const std::vector<uint16_t>* source, int start_delay, int gap_every) {
    words = source;
    active = true;
    delay = start_delay;
    gap = gap_every;
    next = 0;
    since_gap = 0;
  }
  void abort() { active = false; }

  // Returns true with the write for this cycle.
  bool step(int& point, uint16_t& data) {
    done_pulse = false;
    if (!active) return false;
    if (delay > 0) {
      --delay;
      return false;
    }
    if (next == static_cast<int>(words->size())) {
      active = false;
      done_pulse = true;
      return false;
    }
    if (gap > 0 && since_gap == gap) {
      since_gap = 0;
      return false;
    }
    point = next;
    data = (*words)[next];
    ++next;
    ++since_gap;
    return true;
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string plan_path;
  std::string log_path;
  int points = 0;
  long max_cycles = 200000000L;
  long hold = -1;  // cycles the peak search holds each result, 4 N by default
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg == "--plan" && a + 1 < argc) plan_path = argv[++a];
    if (arg == "--log" && a + 1 < argc) log_path = argv[++a];
    if (arg == "--points" && a + 1 < argc) points = std::atoi(argv[++a]);
    if (arg == "--max-cycles" && a + 1 < argc) max_cycles = std::atol(argv[++a]);
    if (arg == "--hold" && a + 1 < argc) hold = std::atol(argv[++a]);
  }
  if (hold < 0) hold = 4L * points;
  if (plan_path.empty() || log_path.empty() || points == 0) {
    std::fprintf(stderr, "usage: tb_fft --plan FILE --log FILE --points N\n");
    return 2;
  }

  // PLAN
  std::vector<Job> jobs;
  {
    std::ifstream plan(plan_path);
    std::string line;
    while (std::getline(plan, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      Job job;
      fields >> job.id >> job.channel >> job.reuse >> job.bin_first >> job.bin_count >> job.capture_file >>
          job.replica_file >> job.abort_after_bins >> job.capture_delay >> job.replica_delay >> job.capture_gap >>
          job.abort_cycle;
      if (!job.reuse) job.capture = load_words(job.capture_file, points);
      job.replica = load_words(job.replica_file, points);
      jobs.push_back(job);
    }
  }

  auto dut = std::make_unique<Vtb_fft_top>(context.get());
  std::ofstream log(log_path);
  Loader capture;
  Loader replica;

  auto tick = [&]() {
    dut->i_clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
  };

  // RESET
  dut->i_rst_n = 0;
  dut->i_job_valid = 0;
  dut->i_abort = 0;
  dut->i_cap_done = 0;
  dut->i_rep_done = 0;
  dut->i_cap_wr_valid = 0;
  dut->i_rep_wr_valid = 0;
  dut->i_pk_busy = 0;
  for (int c = 0; c < 5; ++c) tick();
  dut->i_rst_n = 1;

  long cycle = 0;
  size_t job_index = 0;
  bool job_offered = false;
  int bins_streamed = 0;
  int failures = 0;
  uint64_t capture_time = 1000;
  bool abort_now = false;
  bool stream_open = false;
  long bin_start_cycle = 0;
  long accept_cycle = 0;
  bool job_ended = false;
  long held_until = -1;  // the peak search is busy up to this cycle
  uint32_t bin_cycles_before_abort = 0;

  while (job_index < jobs.size() || dut->o_busy) {
    if (cycle++ > max_cycles) {
      std::fprintf(stderr, "timeout at cycle %ld\n", cycle);
      return 1;
    }
    Job* job = (job_index < jobs.size()) ? &jobs[job_index] : nullptr;

    // Job offer
    dut->i_job_valid = 0;
    if (job && !job_offered) {
      dut->i_job_id = job->id;
      dut->i_job_channel = job->channel;
      dut->i_job_reuse = job->reuse;
      dut->i_job_bin_first = static_cast<uint8_t>(job->bin_first);
      dut->i_job_bin_count = job->bin_count;
      dut->i_job_valid = 1;
    }
    dut->i_abort = abort_now ? 1 : 0;
    dut->i_pk_busy = cycle <= held_until ? 1 : 0;
    if (abort_now) {
      bin_cycles_before_abort = dut->o_bin_cycles;
      capture.abort();
      replica.abort();
    }

    // Loaders
    int point = 0;
    uint16_t data = 0;
    dut->i_cap_wr_valid = capture.step(point, data);
    dut->i_cap_wr_addr = point;
    dut->i_cap_wr_data = data;
    dut->i_cap_done = capture.done_pulse;
    dut->i_cap_bad = (job && job->id % 2) ? 1 : 0;
    dut->i_cap_start_time = capture_time;
    dut->i_rep_wr_valid = replica.step(point, data);
    dut->i_rep_wr_addr = point;
    dut->i_rep_wr_data = data;
    dut->i_rep_done = replica.done_pulse;

    dut->i_clk = 0;
    dut->eval();
    const bool accepted = dut->i_job_valid && dut->o_job_ready;
    context->timeInc(1);
    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
    if (context->gotError()) {
      std::fprintf(stderr, "assertion failed at cycle %ld\n", cycle);
      log << "assertion " << cycle << "\n";
      return 1;
    }
    abort_now = false;

    if (capture.done_pulse) log << "cap_done " << cycle << "\n";
    if (accepted) {
      job_offered = true;
      job_ended = false;
      accept_cycle = cycle;
      bins_streamed = 0;
      log << "job " << job->id << " " << cycle << "\n";
    }

    // Outputs after the edge
    if (dut->o_cap_start) {
      if (!job || job->reuse || dut->o_cap_job_id != job->id) {
        std::fprintf(stderr, "unexpected capture start at cycle %ld\n", cycle);
        ++failures;
      } else {
        capture.start(&job->capture, job->capture_delay, job->capture_gap);
        capture_time += 7919;
      }
    }
    if (dut->o_rep_start) {
      if (!job || dut->o_rep_job_id != job->id) {
        ++failures;
      } else {
        replica.start(&job->replica, job->replica_delay, 0);
      }
    }
    if (job_offered && job->abort_cycle >= 0 && cycle - accept_cycle == job->abort_cycle) abort_now = true;
    if (dut->o_busy && job && !job_ended && !dut->o_pk_job_end) {
      const uint32_t busy = dut->o_code_busy;
      if (busy != (1u << job->channel)) {
        std::fprintf(stderr, "code_busy %08x for channel %d at cycle %ld\n", busy, job->channel, cycle);
        ++failures;
      }
    }
    // Held result: no stream start and no aborted job end may reach the peak search
    if (dut->i_pk_busy && dut->o_pk_valid && dut->o_pk_job_start) {
      std::fprintf(stderr, "stream started while a result is held at cycle %ld\n", cycle);
      ++failures;
    }
    if (dut->i_pk_busy && dut->o_pk_job_end) {
      std::fprintf(stderr, "job end while a result is held at cycle %ld\n", cycle);
      ++failures;
    }
    if (dut->o_pk_valid) {
      if (dut->o_pk_job_start) log << "stream_after_hold " << (cycle - held_until) << "\n";
      if (dut->o_pk_bin_start) {
        if (stream_open) ++failures;
        stream_open = true;
        bin_start_cycle = cycle;
      }
      if (!stream_open) ++failures;
      const uint64_t data_word = dut->o_pk_data;
      const uint64_t tau_word = dut->o_pk_tau;
      log << "pk " << static_cast<int>(static_cast<int8_t>(dut->o_pk_bin)) << " "
          << static_cast<int>(dut->o_pk_exponent) << " " << static_cast<int>(dut->o_pk_job_start) << " "
          << static_cast<int>(dut->o_pk_bin_start) << " " << static_cast<int>(dut->o_pk_bin_end) << " "
          << static_cast<int>(dut->o_pk_job_end) << " " << static_cast<int>(dut->o_pk_job_id) << " "
          << static_cast<int>(dut->o_pk_capture_bad) << " " << dut->o_pk_start_time;
      for (int lane = 0; lane < 4; ++lane) {
        log << " " << ((data_word >> (16 * lane)) & 0xFFFF) << " " << ((tau_word >> (16 * lane)) & 0xFFFF);
      }
      log << "\n";
      if (dut->o_pk_bin_end) {
        stream_open = false;
        ++bins_streamed;
        log << "bin_end " << cycle << " " << (cycle - bin_start_cycle + 1) << "\n";
        if (job && job->abort_after_bins == bins_streamed) abort_now = true;
      }
    } else if (dut->o_pk_job_start || dut->o_pk_bin_start || dut->o_pk_bin_end) {
      ++failures;
    }
    if (dut->o_pk_job_end) {
      log << "job_end " << cycle << " " << static_cast<int>(dut->o_pk_valid) << " "
          << static_cast<int>(dut->o_pk_aborted) << "\n";
      log << "saturated " << dut->o_pk_saturated << "\n";
      held_until = cycle + hold;
      // An abort before any bin of the job leaves the last bin's count alone
      if (dut->o_pk_aborted && job && job->abort_cycle >= 0 && dut->o_bin_cycles != bin_cycles_before_abort) {
        std::fprintf(stderr, "bin cycles %u after an abort outside a bin, %u before, at cycle %ld\n",
                     dut->o_bin_cycles, bin_cycles_before_abort, cycle);
        ++failures;
      }
      stream_open = false;
      job_ended = true;
    }
    if (job_ended && dut->o_code_busy) {
      std::fprintf(stderr, "code_busy still set after the job end at cycle %ld\n", cycle);
      ++failures;
    }
    if (job_offered && !dut->o_busy && !abort_now) {
      log << "done " << job->id << " " << dut->o_bin_cycles << " " << dut->o_search_cycles << " " << cycle << "\n";
      ++job_index;
      job_offered = false;
      for (int c = 0; c < 3; ++c) {
        tick();
        ++cycle;
        if (dut->o_pk_valid || dut->o_pk_job_end) ++failures;
      }
    }
  }
  log << "harness_failures " << failures << "\n";
  log << "cycles " << cycle << "\n";
  dut->final();
  return failures ? 1 : 0;
}
