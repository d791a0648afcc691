// -----------------------------------------------------------------------------
// pav_top_main.cpp
// Command line of the top-level harness
// -----------------------------------------------------------------------------
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "pav_top_harness.h"
#include "pav_top_known.h"

namespace {

void usage() {
  std::printf(
      "usage: Vpav_top_tb [--test NAME[,NAME...]] [--group NAME] [--seed N] [--list]\n"
      "                   [--watchdog CYCLES] [--verbose] [--known-failures FILE]\n"
      "                   [+simulator options]\n"
      "                   [--width W --height H --frames N]   (end_to_end picture)\n"
      "                   [--saif FILE [--saif-from CYCLE]]   (activity of a tracing build)\n");
}

std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> parts;
  std::stringstream        stream(text);
  std::string              part;
  while (std::getline(stream, part, ',')) {
    if (!part.empty()) parts.push_back(part);
  }
  return parts;
}

}  // namespace

int main(int argc, char** argv) {
  pav_top::HarnessOptions  options;
  std::vector<std::string> names;
  std::string              group = "control";
  bool                     list  = false;
  std::string              known_path = "dv/top/known_failures.tsv";

  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    bool        has_next = index + 1 < argc;
    if (argument == "--test" && has_next) {
      for (const std::string& name : split(argv[++index])) names.push_back(name);
    } else if (argument == "--group" && has_next) {
      group = argv[++index];
    } else if (argument == "--seed" && has_next) {
      options.seed = std::strtoull(argv[++index], nullptr, 0);
    } else if (argument == "--watchdog" && has_next) {
      options.watchdog_cycles = std::strtoull(argv[++index], nullptr, 0);
    } else if (argument == "--width" && has_next) {
      options.width = static_cast<unsigned>(std::strtoul(argv[++index], nullptr, 0));
    } else if (argument == "--height" && has_next) {
      options.height = static_cast<unsigned>(std::strtoul(argv[++index], nullptr, 0));
    } else if (argument == "--frames" && has_next) {
      options.frames = static_cast<unsigned>(std::strtoul(argv[++index], nullptr, 0));
    } else if (argument == "--saif" && has_next) {
      options.saif_path = argv[++index];
    } else if (argument == "--saif-from" && has_next) {
      options.saif_from = std::strtoull(argv[++index], nullptr, 0);
    } else if (argument == "--known-failures" && has_next) {
      known_path = argv[++index];
    } else if (argument == "--list") {
      list = true;
    } else if (argument == "--verbose") {
      options.verbose = true;
    } else if (!argument.empty() && argument[0] == '+') {
      options.simulator_args.push_back(argument);
    } else {
      usage();
      return 2;
    }
  }

  // Selection
  std::vector<const pav_top::TestCase*> selected;
  for (const pav_top::TestCase& test : pav_top::test_registry()) {
    if (list) {
      std::printf("%-24s %s\n", test.name.c_str(), test.group.c_str());
      continue;
    }
    bool wanted = names.empty() ? (group == "all" || test.group == group) : false;
    for (const std::string& name : names) wanted = wanted || name == test.name;
    if (wanted) selected.push_back(&test);
  }
  if (list) return 0;
  std::string label = names.empty() ? "top_" + group : "top";
  if (selected.empty() || (!names.empty() && selected.size() != names.size())) {
    std::printf("FAIL %s: unknown test or empty selection\n", label.c_str());
    return 2;
  }

  // A listed test that fails is reported as known and does not fail the run.
  // The list is read before any test runs, so a broken list fails at once.
  // Names of tests outside this build (model_match without the model) are
  // ignored, and a misspelt name leaves its test failing.
  std::map<std::string, std::string> known;
  std::string                        known_error;
  if (!pav_top::load_known_failures(known_path, known, known_error)) {
    std::printf("FAIL %s: known-failure list: %s\n", label.c_str(), known_error.c_str());
    return 2;
  }

  // Each test gets a fresh design from a random initial state
  std::vector<std::string> failed;
  std::vector<std::string> known_failed;
  std::vector<std::string> known_passed;
  for (const pav_top::TestCase* test : selected) {
    std::printf("  run  %s (seed %llu)\n", test->name.c_str(),
                static_cast<unsigned long long>(options.seed));
    std::fflush(stdout);
    size_t   failures = 0;
    uint64_t cycles   = 0;
    try {
      pav_top::TopHarness harness(options);
      try {
        test->body(harness);
      } catch (const pav_top::TestAbort&) {
      }
      failures = harness.failure_count();
      cycles   = harness.cycle();
    } catch (const std::exception& error) {
      std::printf("    error %s\n", error.what());
      failures = 1;
    }
    // A line for one seed is written name@seed
    auto listed = known.find(test->name + "@" + std::to_string(options.seed));
    if (listed == known.end()) listed = known.find(test->name);
    if (listed == known.end()) {
      std::printf("  %s %s, %llu cycles\n", failures == 0 ? "pass" : "fail", test->name.c_str(),
                  static_cast<unsigned long long>(cycles));
      if (failures != 0) failed.push_back(test->name);
    } else if (failures != 0) {
      std::printf("  KNOWN %s, %llu cycles: %s\n", test->name.c_str(),
                  static_cast<unsigned long long>(cycles), listed->second.c_str());
      known_failed.push_back(test->name);
    } else {
      std::printf("  pass %s, %llu cycles, listed as a known failure (%s)\n", test->name.c_str(),
                  static_cast<unsigned long long>(cycles), listed->second.c_str());
      known_passed.push_back(test->name);
    }
  }

  for (const auto& summary : pav_top::run_summaries()) summary();

  std::string known_text;
  for (const std::string& name : known_failed) known_text += " " + name;
  if (!known_failed.empty()) std::printf("KNOWN %s:%s\n", label.c_str(), known_text.c_str());
  std::string passed_text;
  for (const std::string& name : known_passed) passed_text += " " + name;
  if (!known_passed.empty()) {
    std::printf("NOTE %s: listed as known failures but passed:%s\n", label.c_str(), passed_text.c_str());
  }

  if (failed.empty()) {
    std::printf("PASS %s seed %llu, %zu tests, %zu known failures\n", label.c_str(),
                static_cast<unsigned long long>(options.seed), selected.size(), known_failed.size());
    return 0;
  }
  std::string list_text;
  for (const std::string& name : failed) list_text += " " + name;
  std::printf("FAIL %s seed %llu:%s\n", label.c_str(), static_cast<unsigned long long>(options.seed),
              list_text.c_str());
  return 1;
}
