#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// Runs started from one folder would overwrite each other's coverage.dat, so each process
// writes its own file into SAV_COV_DIR, named by the test in SAV_COV_TEST. Without
// SAV_COV_DIR the default name is kept.
extern "C" void sav_cov_file_name() {
  static bool named = false;
  if (named) return;
  named = true;

  const char* folder = std::getenv("SAV_COV_DIR");
  if (folder == nullptr) return;
  const char* test = std::getenv("SAV_COV_TEST");
  timespec now;
  clock_gettime(CLOCK_REALTIME, &now);
  char name[4096];
  std::snprintf(name, sizeof name, "%s/%s.%ld-%ld-%09ld.dat", folder,
                test == nullptr ? "unnamed" : test, static_cast<long>(getpid()),
                static_cast<long>(now.tv_sec), static_cast<long>(now.tv_nsec));
  Verilated::threadContextp()->coverageFilename(name);
}

// Every bound instance calls this, and only the first call clears the counts. The counts are
// kept unless SAV_COV_FROM_RESET is set, because Verilator counts a branch-free always_comb
// block only when the model first settles, and clearing would report it as never run.
extern "C" void sav_cov_zero() {
  static bool cleared = false;
  if (cleared || std::getenv("SAV_COV_FROM_RESET") == nullptr) return;
  cleared = true;
  Verilated::threadContextp()->coveragep()->zero();
}
