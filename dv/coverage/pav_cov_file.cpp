// -----------------------------------------------------------------------------
// pav_cov_file.cpp
// Keeps each run's coverage database apart
// -----------------------------------------------------------------------------
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>

#include <unistd.h>

// Moves coverage.dat of the working folder into PAV_COVERAGE_DIR under a
// name of its own. Every run writes coverage.dat in the folder that make runs
// in, so without this the next run would overwrite it.
void pav_coverage_keep() {
  const char* folder = std::getenv("PAV_COVERAGE_DIR");
  if (folder == nullptr || access("coverage.dat", F_OK) != 0) return;

  // Program name from the command line
  std::string   program = "run";
  std::ifstream command_line("/proc/self/cmdline");
  std::getline(command_line, program, '\0');
  std::size_t slash = program.rfind('/');
  if (slash != std::string::npos) program = program.substr(slash + 1);

  std::string pattern = std::string(folder) + "/" + program + "-XXXXXX";
  std::string name    = pattern;
  int         handle  = mkstemp(&name[0]);
  if (handle < 0) {
    std::fprintf(stderr, "FAIL coverage: no file in %s\n", folder);
    std::exit(1);
  }
  close(handle);
  if (std::rename("coverage.dat", (name + ".dat").c_str()) != 0) {
    std::fprintf(stderr, "FAIL coverage: cannot move coverage.dat to %s.dat\n", name.c_str());
    std::exit(1);
  }
  std::remove(name.c_str());
}

namespace {

// The main program of a --binary build writes coverage.dat as it returns,
// before static objects are destroyed
struct CoverageKeeper {
  ~CoverageKeeper() { pav_coverage_keep(); }
};

CoverageKeeper keeper;

}  // namespace
