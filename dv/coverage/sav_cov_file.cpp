#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <unistd.h>

#include "verilated.h"

// Runs started from one folder would overwrite each other's coverage.dat, so each process
// writes its own file into SAV_COV_DIR. Without it the default name is kept.
extern "C" void sav_cov_file_name() {
  static bool named = false;
  if (named) return;
  named = true;

  const char* folder = std::getenv("SAV_COV_DIR");
  if (folder == nullptr) return;
  timespec now;
  clock_gettime(CLOCK_REALTIME, &now);
  char name[4096];
  std::snprintf(name, sizeof name, "%s/%ld-%ld-%09ld.dat", folder, static_cast<long>(getpid()),
                static_cast<long>(now.tv_sec), static_cast<long>(now.tv_nsec));
  Verilated::threadContextp()->coverageFilename(name);
}
