// Coverage file of one run, named by RZ_COV_FILE or unique within RZ_COV_DIR

#include "verilated.h"

#include <cstdio>
#include <cstdlib>
#include <string>
#include <unistd.h>
#include <vector>

// make names each run's file after its result. An old file of that name is
// removed first, so that a run that stops before the end leaves none. Runs
// that share a working directory would all write coverage.dat, so a run
// under RZ_COV_DIR claims a fresh name with mkstemps. A run with neither,
// such as a binary started by hand, writes no coverage file.
extern "C" void rz_cov_claim_file() {
  const char* file = std::getenv("RZ_COV_FILE");
  if (file != nullptr && *file != '\0') {
    std::remove(file);
    Verilated::threadContextp()->coverageFilename(file);
    return;
  }

  const char* directory = std::getenv("RZ_COV_DIR");
  if (directory == nullptr || *directory == '\0') {
    Verilated::threadContextp()->coverageFilename("/dev/null");
    return;
  }

  std::string pattern = std::string(directory) + "/run-XXXXXX.dat";
  std::vector<char> name(pattern.begin(), pattern.end());
  name.push_back('\0');
  const int descriptor = mkstemps(name.data(), 4);
  if (descriptor < 0) {
    VL_FATAL_MT(__FILE__, __LINE__, "", ("cannot create a coverage file in " + pattern).c_str());
  }
  close(descriptor);
  Verilated::threadContextp()->coverageFilename(name.data());
}
