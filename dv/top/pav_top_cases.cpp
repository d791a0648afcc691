// -----------------------------------------------------------------------------
// pav_top_cases.cpp
// Sequence cases of the top level on the design
// -----------------------------------------------------------------------------
#include "pav_top_harness.h"
#include "pav_top_stream_run.h"
#include "pav_top_streams.h"

namespace pav_top {

namespace {

const bool registered = [] {
  for (const StreamCase& entry : stream_cases()) {
    const StreamCase* pointer = &entry;
    test_registry().push_back(
        {entry.name, entry.group, [pointer](TopHarness& harness) { run_stream_case(harness, *pointer); }});
  }
  return true;
}();

}  // namespace

}  // namespace pav_top
