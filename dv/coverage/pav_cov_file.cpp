// -----------------------------------------------------------------------------
// pav_cov_file.cpp
// Keeps each run's coverage database apart
// -----------------------------------------------------------------------------
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>

#include <sys/stat.h>
#include <unistd.h>

#include "verilated.h"

// Name of a new database under PAV_COVERAGE_DIR, or coverage.dat of the
// working folder when the variable is unset. Runs of many tests share one
// working folder, so each run takes a file of its own.
std::string pav_coverage_file() {
  const char* folder = std::getenv("PAV_COVERAGE_DIR");
  if (folder == nullptr || folder[0] == '\0') return "coverage.dat";

  // The folder and its parents are made by the first run that finishes
  std::string path = folder;
  for (std::size_t end = path.find('/', 1); ; end = path.find('/', end + 1)) {
    mkdir(path.substr(0, end).c_str(), 0755);
    if (end == std::string::npos) break;
  }

  // Program name from the command line
  std::string   program = "run";
  std::ifstream command_line("/proc/self/cmdline");
  std::getline(command_line, program, '\0');
  std::size_t slash = program.rfind('/');
  if (slash != std::string::npos) program = program.substr(slash + 1);

  std::string name   = std::string(folder) + "/" + program + "-XXXXXX.dat";
  int         handle = mkstemps(&name[0], 4);
  if (handle < 0) {
    std::fprintf(stderr, "FAIL coverage: no file in %s\n", folder);
    std::exit(1);
  }
  close(handle);
  return name;
}

// Gives a context a database of its own, once
void pav_coverage_claim(VerilatedContext* context) {
  if (context->coverageFilename() == "coverage.dat") {
    context->coverageFilename(pav_coverage_file());
  }
}

// Takes the place of the runtime's $finish, which the builds leave out with
// VL_USER_FINISH. The main program of a --binary build writes the database
// after $finish, to the name claimed here.
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
  (void)hier;
  VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
  Verilated::threadContextp()->gotFinish(true);
  pav_coverage_claim(Verilated::threadContextp());
}
