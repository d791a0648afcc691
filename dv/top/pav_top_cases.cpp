// -----------------------------------------------------------------------------
// pav_top_cases.cpp
// Sequence cases of the top level on the design
// -----------------------------------------------------------------------------
#include "pav_top_harness.h"
#include "pav_top_rate.h"
#include "pav_top_stream_run.h"
#include "pav_top_streams.h"

namespace pav_top {

namespace {

const bool registered = [] {
  for (const StreamCase& entry : stream_cases()) {
    const StreamCase* pointer = &entry;
    test_registry().push_back({entry.name, entry.group, [pointer](TopHarness& harness) {
                                 if (rate_control_case(*pointer)) expect_forced_counts(pointer->name);
                                 run_stream_case(harness, *pointer);
                               }});
  }
  run_summaries().push_back(print_forced_table);
  return true;
}();

}  // namespace

}  // namespace pav_top
