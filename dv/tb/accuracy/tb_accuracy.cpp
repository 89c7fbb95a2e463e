#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_accuracy_top.h"
#include "verilated.h"

namespace {

struct Job {
  int id = 0;
  int bin_first = 0;
  int bin_count = 1;
  int window = 1;
  int signal = 0;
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

// One word a cycle from the start pulse, then a done pulse.
struct Loader {
  const std::vector<uint16_t>* words = nullptr;
  bool active = false;
  size_t next = 0;
  bool done_pulse = false;

  void start(const std::vector<uint16_t>* source) {
    words = source;
    active = true;
    next = 0;
  }

  bool step(int& point, uint16_t& data) {
    done_pulse = false;
    if (!active) return false;
    if (next == words->size()) {
      active = false;
      done_pulse = true;
      return false;
    }
    point = static_cast<int>(next);
    data = (*words)[next];
    ++next;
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
  long max_cycles = 2000000L;  // per job
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg == "--plan" && a + 1 < argc) plan_path = argv[++a];
    if (arg == "--log" && a + 1 < argc) log_path = argv[++a];
    if (arg == "--points" && a + 1 < argc) points = std::atoi(argv[++a]);
    if (arg == "--max-cycles" && a + 1 < argc) max_cycles = std::atol(argv[++a]);
  }
  if (plan_path.empty() || log_path.empty() || points == 0) {
    std::fprintf(stderr, "usage: tb_accuracy --plan FILE --log FILE --points N\n");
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
      std::string capture_file;
      std::string replica_file;
      fields >> job.id >> job.bin_first >> job.bin_count >> job.window >> capture_file >> replica_file;
      if (fields && !(fields >> job.signal)) {
        job.signal = 0;
        fields.clear();
      }
      if (!fields) {
        std::fprintf(stderr, "bad plan line: %s\n", line.c_str());
        return 2;
      }
      job.capture = load_words(capture_file, points);
      job.replica = load_words(replica_file, points);
      jobs.push_back(job);
    }
  }

  auto dut = std::make_unique<Vtb_accuracy_top>(context.get());
  std::ofstream log(log_path);
  Loader capture;
  Loader replica;

  auto edge = [&]() {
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
  dut->i_cap_done = 0;
  dut->i_rep_done = 0;
  dut->i_cap_wr_valid = 0;
  dut->i_rep_wr_valid = 0;
  for (int c = 0; c < 5; ++c) edge();
  dut->i_rst_n = 1;

  // JOBS, ONE AT A TIME
  for (const Job& job : jobs) {
    bool offered = false;
    bool have_result = false;
    long cycles = 0;
    while (!have_result || dut->o_busy) {
      if (++cycles > max_cycles) {
        std::fprintf(stderr, "job %d: no result after %ld cycles\n", job.id, max_cycles);
        return 1;
      }
      dut->i_job_valid = offered ? 0 : 1;
      dut->i_job_id = job.id;
      dut->i_job_bin_first = static_cast<uint8_t>(job.bin_first);
      dut->i_job_bin_count = job.bin_count;
      dut->i_job_window = job.window;
      dut->i_job_signal = job.signal;

      int point = 0;
      uint16_t data = 0;
      dut->i_cap_wr_valid = capture.step(point, data);
      dut->i_cap_wr_addr = point;
      dut->i_cap_wr_data = data;
      dut->i_cap_done = capture.done_pulse;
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
        std::fprintf(stderr, "job %d: assertion failed at cycle %ld\n", job.id, cycles);
        return 1;
      }
      if (accepted) offered = true;
      if (dut->o_cap_start) capture.start(&job.capture);
      if (dut->o_rep_start) replica.start(&job.replica);
      if (dut->o_result_valid) {
        if (have_result) {
          std::fprintf(stderr, "job %d: second result\n", job.id);
          return 1;
        }
        have_result = true;
        log << "result " << static_cast<int>(dut->o_result_id) << " " << static_cast<int>(dut->o_result_aborted)
            << " " << static_cast<int>(dut->o_result_count) << " " << dut->o_floor_sum << " "
            << static_cast<int>(dut->o_floor_exponent) << " " << dut->o_peak_code_point << " "
            << static_cast<int>(static_cast<int8_t>(dut->o_peak_bin)) << " "
            << static_cast<int>(dut->o_peak_exponent) << " " << dut->o_peak_power << " "
            << dut->o_second_code_point << " " << static_cast<int>(static_cast<int8_t>(dut->o_second_bin)) << " "
            << static_cast<int>(dut->o_second_exponent) << " " << dut->o_second_power << " " << cycles << " "
            << dut->o_result_saturated << "\n";
        log.flush();
      }
    }
  }
  dut->final();
  return 0;
}
