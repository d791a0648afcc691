// -----------------------------------------------------------------------------
// pav_top_pipe_probe.cpp
// Stage occupancy and interlock counts of the pipeline
// -----------------------------------------------------------------------------
#include "pav_top_pipe_probe.h"

#include "svdpi.h"

namespace pav_top {

namespace {

PipeCounts& counts() {
  static PipeCounts value;
  return value;
}

uint32_t previous_busy = 0;

}  // namespace

const PipeCounts& pipe_counts() { return counts(); }

const char* pipe_group_name(int group) {
  static const char* names[kPipeGroups] = {"fetch", "S1", "S2", "S3", "S4 deblocking",
                                           "S4 entropy"};
  return (group >= 0 && group < kPipeGroups) ? names[group] : "?";
}

const char* pipe_unit_name(int unit) {
  static const char* names[kPipeUnits] = {"fetch", "ime", "fme", "intra", "md",
                                          "mc",    "tq",  "dbk", "ec"};
  return (unit >= 0 && unit < kPipeUnits) ? names[unit] : "?";
}

const char* pipe_term_name(int group, int term) {
  static const char* names[kPipeGroups][kPipeTerms] = {
      {"source slots (S3 behind)", "", "", ""},
      {"source not fetched", "S2 buffer full", "top row (S3 behind)", "QP delay (entropy behind)"},
      {"S1 not done", "S3 buffer full", "", ""},
      {"S2 not done", "S4 buffer full", "", ""},
      {"S3 not done", "", "", ""},
      {"S3 not done", "", "", ""}};
  if (group < 0 || group >= kPipeGroups || term < 0 || term >= kPipeTerms) return "?";
  return names[group][term];
}

}  // namespace pav_top

extern "C" void pav_pipe_probe_sample(int unit_busy, int group_busy, int group_hold,
                                      int group_idle, int group_waiting, long long blocked) {
  pav_top::PipeCounts& value = pav_top::counts();
  ++value.cycles;
  for (int unit = 0; unit < pav_top::kPipeUnits; ++unit) {
    if ((unit_busy >> unit) & 1) ++value.unit_busy[unit];
  }
  for (int group = 0; group < pav_top::kPipeGroups; ++group) {
    bool busy = (group_busy >> group) & 1;
    if (busy) ++value.group_busy[group];
    if (busy && !((pav_top::previous_busy >> group) & 1)) ++value.starts[group];
    if ((group_hold >> group) & 1) ++value.group_hold[group];
    if ((group_idle >> group) & 1) ++value.group_idle[group];
    if (!((group_waiting >> group) & 1)) continue;
    ++value.group_waiting[group];
    for (int term = 0; term < pav_top::kPipeTerms; ++term) {
      if ((static_cast<unsigned long long>(blocked) >> (group * pav_top::kPipeTerms + term)) & 1) {
        ++value.blocked[group][term];
      }
    }
  }
  pav_top::previous_busy = static_cast<uint32_t>(group_busy);
}
