// -----------------------------------------------------------------------------
// pav_top_pipe_probe.h
// Stage occupancy and interlock counts of the pipeline
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_PIPE_PROBE_H
#define PAV_TOP_PIPE_PROBE_H

#include <cstdint>

namespace pav_top {

constexpr int kPipeGroups     = 6;
constexpr int kPipeUnits      = 9;
constexpr int kPipeTerms      = 4;

struct PipeCounts {
  uint64_t cycles                                 = 0;  // cycles while running
  uint64_t unit_busy[kPipeUnits]                  = {};
  uint64_t group_busy[kPipeGroups]                = {};
  uint64_t group_hold[kPipeGroups]                = {};
  uint64_t group_idle[kPipeGroups]                = {};
  uint64_t group_waiting[kPipeGroups]             = {};
  uint64_t blocked[kPipeGroups][kPipeTerms]       = {};  // waiting cycles with the term false
  uint64_t starts[kPipeGroups]                    = {};
};

const PipeCounts& pipe_counts();

// Names of the groups, units and interlock terms, for the report
const char* pipe_group_name(int group);
const char* pipe_unit_name(int unit);
const char* pipe_term_name(int group, int term);

}  // namespace pav_top

#endif  // PAV_TOP_PIPE_PROBE_H
