// -----------------------------------------------------------------------------
// pav_top_clk_probe.cpp
// Clock enable counts of every clock gate
// -----------------------------------------------------------------------------
#include "pav_top_clk_probe.h"

#include "svdpi.h"

namespace pav_top {

namespace {

std::vector<ClockGateCount>& counts() {
  static std::vector<ClockGateCount> list;
  return list;
}

// The probe path ends in the probe's own instance, which is dropped
std::string gate_path(const char* probe_path) {
  std::string path   = probe_path;
  size_t      last   = path.rfind('.');
  return last == std::string::npos ? path : path.substr(0, last);
}

std::vector<StateCount>& states() {
  static std::vector<StateCount> list;
  return list;
}

}  // namespace

const std::vector<ClockGateCount>& clock_gate_counts() { return counts(); }

const std::vector<StateCount>& state_counts() { return states(); }

}  // namespace pav_top

extern "C" int pav_clk_probe_register(const char* path) {
  std::vector<pav_top::ClockGateCount>& list = pav_top::counts();
  std::string                           gate = pav_top::gate_path(path);
  for (size_t index = 0; index < list.size(); ++index) {
    if (list[index].path == gate) return static_cast<int>(index);
  }
  pav_top::ClockGateCount entry;
  entry.path = gate;
  list.push_back(entry);
  return static_cast<int>(list.size() - 1);
}

extern "C" void pav_clk_probe_sample(int probe, svBit enabled) {
  std::vector<pav_top::ClockGateCount>& list = pav_top::counts();
  if (probe < 0 || static_cast<size_t>(probe) >= list.size()) return;
  ++list[static_cast<size_t>(probe)].cycles;
  if (enabled) ++list[static_cast<size_t>(probe)].enabled;
}

extern "C" int pav_state_probe_register(const char* path) {
  std::vector<pav_top::StateCount>& list = pav_top::states();
  std::string                       unit = pav_top::gate_path(path);
  for (size_t index = 0; index < list.size(); ++index) {
    if (list[index].path == unit) return static_cast<int>(index);
  }
  pav_top::StateCount entry;
  entry.path = unit;
  list.push_back(entry);
  return static_cast<int>(list.size() - 1);
}

extern "C" void pav_state_probe_sample(int probe, int state, svBit enabled) {
  std::vector<pav_top::StateCount>& list = pav_top::states();
  if (probe < 0 || static_cast<size_t>(probe) >= list.size() || !enabled) return;
  if (state < 0 || state >= pav_top::kProbeStates) return;
  ++list[static_cast<size_t>(probe)].enabled[state];
}
