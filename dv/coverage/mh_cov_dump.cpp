// Coverage file writer

#include <cstdio>
#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// Write once per process, because every model of a build holds a dump instance and
// the first final() already sees the counters of all of them. MH_COV_DIR names the
// folder, and the process id keeps the files of one test apart.
extern "C" void mh_cov_write() {
  static bool written = false;
  if (written) return;
  written = true;

  const char *dir = std::getenv("MH_COV_DIR");
  if (dir == nullptr || *dir == '\0') {
    std::printf("coverage: MH_COV_DIR is not set, no coverage file written\n");
    return;
  }
  std::string path = std::string(dir) + "/cov_" + std::to_string(getpid()) + ".dat";

  // Point the context at the same file, so a generated main that writes again
  // overwrites it rather than a coverage.dat in the working folder
  VerilatedContext *context = Verilated::threadContextp();
  context->coverageFilename(path);
  context->coveragep()->write(path);
  std::printf("coverage: wrote %s\n", path.c_str());
}
