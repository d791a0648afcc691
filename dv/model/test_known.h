// -----------------------------------------------------------------------------
// test_known.h
// Known-failure list of the model tests
// -----------------------------------------------------------------------------
#ifndef PAV_TEST_KNOWN_H
#define PAV_TEST_KNOWN_H

#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

namespace pav_test {

// One line of the list: program, case, check and reason, separated by tabs. Lines
// starting with # are comments.
struct KnownFailure {
  std::string program;
  std::string name;
  std::string check;
  std::string reason;
  bool        seen = false;
};

class KnownFailures {
 public:
  // Returns false with a message when the file is missing or a line does not parse.
  bool load(const std::string &path, const std::string &program, std::string &message) {
    std::ifstream file(path);
    if (!file) {
      message = "cannot read " + path;
      return false;
    }
    std::string line;
    int         number = 0;
    while (std::getline(file, line)) {
      number++;
      if (line.empty() || line[0] == '#') continue;
      std::vector<std::string> fields;
      std::stringstream        stream(line);
      std::string              field;
      while (std::getline(stream, field, '\t')) fields.push_back(field);
      if (fields.size() != 4 || fields[0].empty() || fields[1].empty() || fields[2].empty() ||
          fields[3].empty()) {
        message = path + " line " + std::to_string(number) + " does not have four fields";
        return false;
      }
      if (fields[0] == program) entries_.push_back({fields[0], fields[1], fields[2], fields[3]});
    }
    return true;
  }

  // True when the failure is listed; it is then reported as KNOWN.
  bool listed(const std::string &name, const std::string &check, const std::string &message) {
    for (KnownFailure &entry : entries_) {
      if (entry.name != name || entry.check != check) continue;
      entry.seen = true;
      std::printf("  KNOWN %s %s: %s (%s)\n", name.c_str(), check.c_str(), message.c_str(),
                  entry.reason.c_str());
      return true;
    }
    return false;
  }

  // Listed checks that ran and did not fail, so that their lines can be removed
  void report_passing(const std::vector<std::string> &names_run) const {
    for (const KnownFailure &entry : entries_) {
      if (entry.seen) continue;
      for (const std::string &name : names_run)
        if (name == entry.name)
          std::printf("  LISTED BUT PASSING %s %s: remove its line from the known-failure list\n",
                      entry.name.c_str(), entry.check.c_str());
    }
  }

 private:
  std::vector<KnownFailure> entries_;
};

}  // namespace pav_test

#endif  // PAV_TEST_KNOWN_H
