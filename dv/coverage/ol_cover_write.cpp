// Coverage data writer of the top-level harness

#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Write one file per run, named by process, into the folder the coverage target gives
extern "C" void ol_cover_write() {
  // A testbench built with --binary writes its own file after the final blocks, to the name that
  // +verilator+coverage+file gives, so a second copy here would count that run twice.
  if (*Verilated::commandArgsPlusMatch("verilator+coverage+file") != '\0') {
    return;
  }
  const char* folder = std::getenv("OL_COVERAGE_DIR");
  if (folder == nullptr || *folder == '\0') {
    std::fprintf(stderr, "coverage: OL_COVERAGE_DIR is not set, no coverage data written\n");
    return;
  }
  const std::string path = std::string(folder) + "/top-" + std::to_string(getpid()) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path);
  std::printf("coverage: wrote %s\n", path.c_str());
}
