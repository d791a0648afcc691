// -----------------------------------------------------------------------------
// pav_top_harness.h
// Cycle harness around the encoder top level
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_HARNESS_H
#define PAV_TOP_HARNESS_H

#include <cstdint>
#include <functional>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "pav_apb_driver.h"
#include "pav_axi_mem.h"

class VerilatedContext;
class VerilatedSaifC;
class Vpav_top;

namespace pav_top {

// Build parameters of the verilated model, passed in by the make fragment
#ifndef PAV_MAX_WIDTH
#define PAV_MAX_WIDTH 1920
#endif
#ifndef PAV_SEARCH_RANGE_X
#define PAV_SEARCH_RANGE_X 64
#endif
#ifndef PAV_AXI_DATA_WIDTH
#define PAV_AXI_DATA_WIDTH 128
#endif

constexpr unsigned kMaxWidth     = PAV_MAX_WIDTH;
constexpr unsigned kSearchRangeX = PAV_SEARCH_RANGE_X;
constexpr unsigned kAxiDataWidth = PAV_AXI_DATA_WIDTH;

// Thrown to end a test at once: watchdog, APB timeout, design assertion
struct TestAbort : std::runtime_error {
  explicit TestAbort(const std::string& text) : std::runtime_error(text) {}
};

struct StatusRecord {
  uint32_t info   = 0;
  uint32_t offset = 0;
  uint32_t bytes  = 0;

  bool valid() const { return info & 1u; }
  int  frame_type() const { return (info >> 1) & 3; }
  int  frame_num() const { return (info >> 4) & 0xF; }
  int  qp() const { return (info >> 8) & 0x3F; }
  bool axi_error() const { return (info >> 16) & 1u; }
  bool ring_stalled() const { return (info >> 17) & 1u; }
  bool aborted() const { return (info >> 18) & 1u; }
};

struct HarnessOptions {
  uint64_t                 seed            = 1;
  uint64_t                 watchdog_cycles = 2000000;
  unsigned                 apb_timeout     = 64;
  bool                     verbose         = false;
  unsigned                 width           = 80;
  unsigned                 height          = 56;
  unsigned                 frames          = 4;
  std::string              saif_path;
  uint64_t                 saif_from       = 0;
  std::vector<std::string> simulator_args;
};

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------
class TopHarness {
 public:
  explicit TopHarness(const HarnessOptions& options);
  ~TopHarness();
  TopHarness(const TopHarness&)            = delete;
  TopHarness& operator=(const TopHarness&) = delete;

  // Clock and reset. set_reset takes effect from the next cycle.
  void     step(uint64_t cycles = 1);
  void     set_reset(bool asserted);
  void     reset(unsigned cycles = 16);
  bool     in_reset() const { return !rst_n_; }
  uint64_t cycle() const { return cycle_; }
  void     set_watchdog(uint64_t cycles) { watchdog_limit_ = cycle_ + cycles; }
  bool     step_until(const std::function<bool()>& done, uint64_t limit, const char* what);

  // Register access through the APB driver
  pav::ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, uint8_t prot = 0);
  pav::ApbResult apb_read(uint32_t addr, uint8_t prot = 0);
  uint32_t       read_reg(uint32_t addr);
  void           write_reg(uint32_t addr, uint32_t data);
  pav::ApbDriver& apb() { return apb_; }

  // Interrupt monitor
  bool     irq() const;
  uint64_t irq_rises() const { return irq_rises_; }
  uint64_t irq_high_cycles() const { return irq_high_cycles_; }

  // Memory and bitstream ring
  pav::AxiMem& mem() { return mem_; }
  void         configure_ring(uint32_t base, uint32_t size);
  size_t       service_ring();
  const std::vector<uint8_t>& ring_stream() const { return ring_stream_; }
  uint64_t     ring_bytes_read() const { return ring_bytes_read_; }
  bool         pop_status(StatusRecord& record);

  // Checks
  void        check(bool condition, const std::string& text);
  [[noreturn]] void abort_test(const std::string& text);
  size_t      failure_count() const { return failures_.size(); }
  const std::vector<std::string>& failures() const { return failures_; }
  uint64_t    seed() const { return options_.seed; }
  bool        verbose() const { return options_.verbose; }
  const HarnessOptions& options() const { return options_; }
  uint64_t    random();
  void        set_strict_ready(bool on) { strict_ready_ = on; }
  void        set_allow_outside_access(bool on) { allow_outside_access_ = on; }
  // Random idle cycles, 0 to cycles, ahead of each write_reg and read_reg
  void        set_apb_gap(unsigned cycles) { apb_gap_ = cycles; }

  // Called every cycle with the manager outputs and the subordinate outputs
  // that meet them at the same clock edge
  using CycleMonitor = std::function<void(const pav::AxiManagerOut&, const pav::AxiSubordinateOut&)>;
  void add_cycle_monitor(CycleMonitor monitor) { monitors_.push_back(std::move(monitor)); }
  void clear_cycle_monitors() { monitors_.clear(); }
  Vpav_top&   dut() { return *top_; }

 private:
  void sample_outputs(pav::AxiManagerOut& axi, pav::ApbSample& apb);
  void drive_inputs(const pav::AxiSubordinateOut& axi, const pav::ApbPins& apb);
  void check_cycle(const pav::AxiManagerOut& axi, const pav::ApbSample& apb);

  HarnessOptions                    options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpav_top>         top_;
#if VM_TRACE_SAIF
  std::unique_ptr<VerilatedSaifC> saif_;
#endif
  pav::AxiMem                       mem_;
  pav::ApbDriver                    apb_;

  uint64_t cycle_           = 0;
  uint64_t watchdog_limit_  = 0;
  uint64_t rng_state_       = 1;
  bool     rst_n_           = false;
  bool     rst_n_next_      = false;
  unsigned reset_edges_     = 0;
  bool     ever_reset_      = false;
  bool     first_after_reset_ = false;
  bool     irq_             = false;
  uint64_t irq_rises_       = 0;
  uint64_t irq_high_cycles_ = 0;
  bool     strict_ready_             = false;
  bool     ready_low_reported_        = false;
  size_t   axi_errors_seen_ = 0;
  size_t   error_events_seen_    = 0;
  bool     allow_outside_access_ = false;
  unsigned apb_gap_              = 0;

  uint32_t             ring_base_       = 0;
  uint32_t             ring_size_       = 0;
  uint32_t             ring_rdptr_      = 0;
  uint64_t             ring_bytes_read_ = 0;
  std::vector<uint8_t> ring_stream_;

  std::vector<std::string> failures_;
  std::set<std::string>    shown_messages_;
  std::vector<CycleMonitor> monitors_;
};

// -----------------------------------------------------------------------------
// Test registry
// -----------------------------------------------------------------------------
struct TestCase {
  std::string                       name;
  std::string                       group;
  std::function<void(TopHarness&)> body;
};

std::vector<TestCase>& test_registry();

// Summaries printed once every selected test has run, ahead of the verdict
std::vector<std::function<void()>>& run_summaries();

struct TestRegistration {
  TestRegistration(const char* name, const char* group, std::function<void(TopHarness&)> body) {
    test_registry().push_back({name, group, std::move(body)});
  }
};

}  // namespace pav_top

#endif  // PAV_TOP_HARNESS_H
