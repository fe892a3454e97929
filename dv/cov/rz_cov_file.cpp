// Coverage file of one run, unique within RZ_COV_DIR

#include "verilated.h"

#include <cstdlib>
#include <string>
#include <unistd.h>
#include <vector>

// Runs that share a working directory would all write coverage.dat, so each
// run claims a fresh name with mkstemps. Without RZ_COV_DIR the default stays.
extern "C" void rz_cov_claim_file() {
  const char* directory = std::getenv("RZ_COV_DIR");
  if (directory == nullptr || *directory == '\0') return;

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
