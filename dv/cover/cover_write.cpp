#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

namespace {

int written = 0;

void write_file() {
  const char* folder = std::getenv("DV_COVERAGE_DIR");
  if (!folder || !*folder) return;
  std::string path = std::string(folder) + "/unit_" + std::to_string(getpid()) + "_" + std::to_string(written++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path);
}

// A bench that never calls final() keeps its model to the end, so its data is written at exit.
void write_at_exit() {
  if (written == 0) write_file();
}

// The default context is made first, so that it is destroyed only after the exit handler has run.
int register_exit() {
  if (!std::getenv("DV_COVERAGE_AT_EXIT")) return 0;
  Verilated::defaultContextp();
  return std::atexit(write_at_exit);
}

const int registered = register_exit();

}  // namespace

extern "C" void mls_cover_write_file() { write_file(); }
