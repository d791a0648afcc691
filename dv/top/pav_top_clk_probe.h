// -----------------------------------------------------------------------------
// pav_top_clk_probe.h
// Clock enable counts of every clock gate
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_CLK_PROBE_H
#define PAV_TOP_CLK_PROBE_H

#include <cstdint>
#include <string>
#include <vector>

namespace pav_top {

struct ClockGateCount {
  std::string path;  // instance path of the gate, as %m gives it
  uint64_t    cycles  = 0;  // rising edges outside reset
  uint64_t    enabled = 0;  // of those, edges with the enable asserted
};

// Every gate of the design, in the order the simulator registered them
const std::vector<ClockGateCount>& clock_gate_counts();

// Enabled cycles per state of the units that carry a state probe
constexpr int kProbeStates = 32;

struct StateCount {
  std::string path;                     // instance path of the unit
  uint64_t    enabled[kProbeStates] = {};  // edges with the enable asserted, per state
};

const std::vector<StateCount>& state_counts();

}  // namespace pav_top

#endif  // PAV_TOP_CLK_PROBE_H
