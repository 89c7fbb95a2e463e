#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>

#include "harness.h"

namespace tb {
const std::map<std::string, std::function<void(Harness&)>>& test_table();
}

int main(int argc, char** argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s TEST SEED [+verilator+...]\n", argv[0]);
    return 2;
  }
  const std::string name = argv[1];
  const uint64_t seed = std::strtoull(argv[2], nullptr, 0);
  const auto& table = tb::test_table();
  auto test = table.find(name);
  if (test == table.end()) {
    std::fprintf(stderr, "unknown test %s\n", name.c_str());
    return 2;
  }

  mls::Build build;
  build.fft_points = FFT_POINTS;
  build.channels = CHANNELS;
  build.sample_width = SAMPLE_WIDTH;
  build.code_chips = CODE_CHIPS;
  build.acc_width = ACC_WIDTH;

  try {
    tb::Harness harness(build, seed, argc, argv);
    test->second(harness);
    std::printf("PASS %s seed %llu at cycle %llu\n", name.c_str(), static_cast<unsigned long long>(seed),
                static_cast<unsigned long long>(harness.now()));
    return 0;
  } catch (const std::exception& error) {
    std::printf("FAIL %s seed %llu: %s\n", name.c_str(), static_cast<unsigned long long>(seed), error.what());
    return 1;
  }
}
