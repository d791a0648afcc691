// -----------------------------------------------------------------------------
// pav_top_harness.cpp
// Cycle harness around the encoder top level
// -----------------------------------------------------------------------------
#include "pav_top_harness.h"

#include <cstdio>

#include "Vpav_top.h"
#include "pav_top_regs.h"
#include "verilated.h"
#if VM_TRACE_SAIF
#include "verilated_saif_c.h"
#endif
#if VM_COVERAGE
#include "verilated_cov.h"

// Gives the context a database of its own, linked in by the coverage build
void pav_coverage_claim(VerilatedContext* context);
#endif

namespace pav_top {

namespace {

constexpr uint64_t kHalfPeriod   = 5;
constexpr size_t   kShownFailures = 20;

// -----------------------------------------------------------------------------
// Bus word conversion for both data widths
// -----------------------------------------------------------------------------
template <std::size_t Words>
void unpack(const VlWide<Words>& word, std::array<uint8_t, pav::kAxiMaxDataBytes>& bytes) {
  bytes.fill(0);
  for (std::size_t lane = 0; lane < 4 * Words && lane < bytes.size(); ++lane) {
    bytes[lane] = static_cast<uint8_t>(word[lane / 4] >> (8 * (lane % 4)));
  }
}

void unpack(QData word, std::array<uint8_t, pav::kAxiMaxDataBytes>& bytes) {
  bytes.fill(0);
  for (std::size_t lane = 0; lane < 8; ++lane) bytes[lane] = static_cast<uint8_t>(word >> (8 * lane));
}

template <std::size_t Words>
void pack(const std::array<uint8_t, pav::kAxiMaxDataBytes>& bytes, VlWide<Words>& word) {
  for (std::size_t index = 0; index < Words; ++index) {
    EData value = 0;
    for (std::size_t lane = 0; lane < 4; ++lane) {
      std::size_t position = 4 * index + lane;
      if (position < bytes.size()) value |= static_cast<EData>(bytes[position]) << (8 * lane);
    }
    word[index] = value;
  }
}

void pack(const std::array<uint8_t, pav::kAxiMaxDataBytes>& bytes, QData& word) {
  word = 0;
  for (std::size_t lane = 0; lane < 8; ++lane) word |= static_cast<QData>(bytes[lane]) << (8 * lane);
}

}  // namespace

// -----------------------------------------------------------------------------
// Construction
// -----------------------------------------------------------------------------
TopHarness::TopHarness(const HarnessOptions& options)
    : options_(options),
      context_(std::make_unique<VerilatedContext>()),
      mem_(static_cast<int>(kAxiDataWidth / 8), options.seed),
      apb_(options.apb_timeout) {
  std::vector<const char*> argv;
  argv.push_back("pav_top_tb");
  for (const std::string& argument : options_.simulator_args) argv.push_back(argument.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->fatalOnError(false);
#if VM_TRACE_SAIF
  if (!options_.saif_path.empty()) context_->traceEverOn(true);
#endif
  top_ = std::make_unique<Vpav_top>(context_.get(), "TOP");
#if VM_TRACE_SAIF
  // Switching activity is written from cycle saif_from to the end of the test
  if (!options_.saif_path.empty()) {
    saif_ = std::make_unique<VerilatedSaifC>();
    top_->trace(saif_.get(), 99);
  }
#endif

  rng_state_      = options_.seed * 0x9E3779B97F4A7C15ull + 1;
  watchdog_limit_ = options_.watchdog_cycles;

  top_->clk           = 0;
  top_->rst_n         = 0;
  top_->psel          = 0;
  top_->penable       = 0;
  top_->pwrite        = 0;
  top_->paddr         = 0;
  top_->pwdata        = 0;
  top_->pstrb         = 0;
  top_->pprot         = 0;
  top_->m_axi_awready = 0;
  top_->m_axi_wready  = 0;
  top_->m_axi_bvalid  = 0;
  top_->m_axi_bid     = 0;
  top_->m_axi_bresp   = 0;
  top_->m_axi_arready = 0;
  top_->m_axi_rvalid  = 0;
  top_->m_axi_rid     = 0;
  top_->m_axi_rresp   = 0;
  top_->m_axi_rlast   = 0;
  top_->eval();
}

// Each test has a context of its own, so each writes its own database
TopHarness::~TopHarness() {
  top_->final();
#if VM_TRACE_SAIF
  if (saif_ && saif_->isOpen()) saif_->close();
#endif
#if VM_COVERAGE
  pav_coverage_claim(context_.get());
  context_->coveragep()->write();
#endif
}

// The level after the last edge, not the sample taken before it
bool TopHarness::irq() const { return top_->irq; }

uint64_t TopHarness::random() {
  rng_state_ ^= rng_state_ >> 12;
  rng_state_ ^= rng_state_ << 25;
  rng_state_ ^= rng_state_ >> 27;
  return rng_state_ * 0x2545F4914F6CDD1Dull;
}

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------
// A message repeated in later cycles is printed once
void TopHarness::check(bool condition, const std::string& text) {
  if (condition) return;
  std::string line = "cycle " + std::to_string(cycle_) + ": " + text;
  if (shown_messages_.size() < kShownFailures && shown_messages_.insert(text).second) {
    std::printf("    error %s\n", line.c_str());
  }
  failures_.push_back(line);
}

void TopHarness::abort_test(const std::string& text) {
  check(false, text);
  throw TestAbort(text);
}

void TopHarness::check_cycle(const pav::AxiManagerOut& axi, const pav::ApbSample& apb) {
  bool held_in_reset = !rst_n_ && reset_edges_ > 0;
  if (held_in_reset) {
    check(!apb.pready, "PREADY high during reset");
    check(!axi.arvalid && !axi.awvalid && !axi.wvalid, "AXI VALID high during reset");
    check(!axi.rready && !axi.bready, "RREADY or BREADY high during reset");
    check(!irq_, "irq high during reset");
  }
  if (first_after_reset_) check(!irq_, "irq high in the first cycle after reset");
  // Every cycle outside reset when strict, otherwise while responses are owed.
  // Reported once per reset period to keep the log readable.
  bool owed_read  = mem_.outstanding_reads() != 0;
  bool owed_write = mem_.outstanding_writes() != 0;
  bool ready_low  = strict_ready_ ? !(axi.rready && axi.bready)
                                  : (owed_read && !axi.rready) || (owed_write && !axi.bready);
  if (rst_n_ && ever_reset_ && ready_low && !ready_low_reported_) {
    check(false, std::string("RREADY ") + (axi.rready ? "1" : "0") + " BREADY " +
                     (axi.bready ? "1" : "0") + " outside reset");
    ready_low_reported_ = true;
  }
  if (!rst_n_) ready_low_reported_ = false;
}

// -----------------------------------------------------------------------------
// Pins
// -----------------------------------------------------------------------------
void TopHarness::sample_outputs(pav::AxiManagerOut& axi, pav::ApbSample& apb) {
  axi.awid    = top_->m_axi_awid;
  axi.awaddr  = top_->m_axi_awaddr;
  axi.awlen   = top_->m_axi_awlen;
  axi.awsize  = top_->m_axi_awsize;
  axi.awburst = top_->m_axi_awburst;
  axi.awlock  = top_->m_axi_awlock;
  axi.awcache = top_->m_axi_awcache;
  axi.awprot  = top_->m_axi_awprot;
  axi.awvalid = top_->m_axi_awvalid;
  unpack(top_->m_axi_wdata, axi.wdata);
  axi.wstrb   = top_->m_axi_wstrb;
  axi.wlast   = top_->m_axi_wlast;
  axi.wvalid  = top_->m_axi_wvalid;
  axi.bready  = top_->m_axi_bready;
  axi.arid    = top_->m_axi_arid;
  axi.araddr  = top_->m_axi_araddr;
  axi.arlen   = top_->m_axi_arlen;
  axi.arsize  = top_->m_axi_arsize;
  axi.arburst = top_->m_axi_arburst;
  axi.arlock  = top_->m_axi_arlock;
  axi.arcache = top_->m_axi_arcache;
  axi.arprot  = top_->m_axi_arprot;
  axi.arvalid = top_->m_axi_arvalid;
  axi.rready  = top_->m_axi_rready;

  apb.pready  = top_->pready;
  apb.prdata  = top_->prdata;
  apb.pslverr = top_->pslverr;
  irq_        = top_->irq;
}

void TopHarness::drive_inputs(const pav::AxiSubordinateOut& axi, const pav::ApbPins& apb) {
  top_->m_axi_awready = axi.awready;
  top_->m_axi_wready  = axi.wready;
  top_->m_axi_bid     = axi.bid;
  top_->m_axi_bresp   = axi.bresp;
  top_->m_axi_bvalid  = axi.bvalid;
  top_->m_axi_arready = axi.arready;
  top_->m_axi_rid     = axi.rid;
  pack(axi.rdata, top_->m_axi_rdata);
  top_->m_axi_rresp   = axi.rresp;
  top_->m_axi_rlast   = axi.rlast;
  top_->m_axi_rvalid  = axi.rvalid;

  top_->paddr   = apb.paddr;
  top_->psel    = apb.psel;
  top_->penable = apb.penable;
  top_->pwrite  = apb.pwrite;
  top_->pwdata  = apb.pwdata;
  top_->pstrb   = apb.pstrb;
  top_->pprot   = apb.pprot;
}

// -----------------------------------------------------------------------------
// Clock and reset
// -----------------------------------------------------------------------------
// Outputs are sampled with the clock low, the models decide their next
// outputs from them, the rising edge is evaluated, and the new inputs are
// applied before the clock falls again.
void TopHarness::step(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; ++count) {
    pav::AxiManagerOut axi;
    pav::ApbSample     apb;
    sample_outputs(axi, apb);
    check_cycle(axi, apb);
    if (irq_) ++irq_high_cycles_;

    bool irq_before                      = irq_;
    if (!monitors_.empty()) {
      pav::AxiSubordinateOut seen = mem_.outputs();
      for (const CycleMonitor& monitor : monitors_) monitor(axi, seen);
    }
    const pav::AxiSubordinateOut& memory = mem_.tick(axi, rst_n_);
    const pav::ApbPins&           pins   = apb_.tick(apb, !rst_n_next_);

    // A burst outside every allocated buffer is an encoder fault unless the
    // test allows it
    const std::vector<pav::AxiErrorEvent>& events = mem_.error_events();
    for (; error_events_seen_ < events.size(); ++error_events_seen_) {
      const pav::AxiErrorEvent& event = events[error_events_seen_];
      if (event.injected || allow_outside_access_) continue;
      char text[96];
      std::snprintf(text, sizeof(text), "AXI %s id %u at 0x%08llx outside every buffer",
                    event.is_write ? "write" : "read", event.id,
                    static_cast<unsigned long long>(event.addr));
      check(false, text);
    }

    if (mem_.error_count() > axi_errors_seen_) {
      for (size_t index = axi_errors_seen_; index < mem_.error_count(); ++index) {
        const std::string& error = mem_.errors()[index];
        size_t             text  = error.find(": ");
        check(false, "AXI: " + (text == std::string::npos ? error : error.substr(text + 2)));
      }
      axi_errors_seen_ = mem_.error_count();
    }

#if VM_TRACE_SAIF
    if (saif_ && !saif_->isOpen() && cycle_ >= options_.saif_from) saif_->open(options_.saif_path.c_str());
#endif
    top_->clk = 1;
    top_->eval();
#if VM_TRACE_SAIF
    if (saif_ && saif_->isOpen()) saif_->dump(context_->time());
#endif
    context_->timeInc(kHalfPeriod);

    bool was_in_reset  = !rst_n_;
    reset_edges_       = was_in_reset ? reset_edges_ + 1 : 0;
    ever_reset_        = ever_reset_ || was_in_reset;
    rst_n_             = rst_n_next_;
    first_after_reset_ = was_in_reset && rst_n_;
    top_->rst_n        = rst_n_;
    drive_inputs(memory, pins);
    top_->eval();

    top_->clk = 0;
    top_->eval();
#if VM_TRACE_SAIF
    if (saif_ && saif_->isOpen()) saif_->dump(context_->time());
#endif
    context_->timeInc(kHalfPeriod);
    ++cycle_;

    if (top_->irq && !irq_before) ++irq_rises_;
    if (context_->gotError()) abort_test("a design assertion failed");
    if (cycle_ >= watchdog_limit_) abort_test("watchdog expired");
  }
}

void TopHarness::set_reset(bool asserted) { rst_n_next_ = !asserted; }

void TopHarness::reset(unsigned cycles) {
  if (cycles == 0) cycles = 1;
  set_reset(true);
  if (rst_n_) step(1);
  step(cycles - 1);
  set_reset(false);
  step(1);
  ring_rdptr_ = 0;
}

bool TopHarness::step_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t count = 0; count < limit; ++count) {
    if (done()) return true;
    step(1);
  }
  if (done()) return true;
  check(false, std::string("timed out waiting for ") + what);
  return false;
}

// -----------------------------------------------------------------------------
// Register access
// -----------------------------------------------------------------------------
pav::ApbResult TopHarness::apb_write(uint32_t addr, uint32_t data, uint8_t strb, uint8_t prot) {
  uint64_t ticket = apb_.write(addr, data, strb, prot);
  uint64_t limit  = apb_.timeout() + 8;
  while (!apb_.done(ticket) && limit-- > 0) step(1);
  if (!apb_.done(ticket)) abort_test("APB write did not finish");
  const pav::ApbResult& result = apb_.result(ticket);
  if (result.timed_out) abort_test(apb_.errors().back());
  check(result.aborted || result.wait_cycles <= 1,
        "APB write took " + std::to_string(result.wait_cycles) + " wait states");
  return result;
}

pav::ApbResult TopHarness::apb_read(uint32_t addr, uint8_t prot) {
  uint64_t ticket = apb_.read(addr, prot);
  uint64_t limit  = apb_.timeout() + 8;
  while (!apb_.done(ticket) && limit-- > 0) step(1);
  if (!apb_.done(ticket)) abort_test("APB read did not finish");
  const pav::ApbResult& result = apb_.result(ticket);
  if (result.timed_out) abort_test(apb_.errors().back());
  check(result.aborted || result.wait_cycles <= 1,
        "APB read took " + std::to_string(result.wait_cycles) + " wait states");
  return result;
}

uint32_t TopHarness::read_reg(uint32_t addr) {
  if (apb_gap_ != 0) step(random() % (apb_gap_ + 1));
  pav::ApbResult result = apb_read(addr);
  char           text[64];
  std::snprintf(text, sizeof(text), "read of 0x%03x returned PSLVERR", addr);
  check(!result.slverr, text);
  return result.rdata;
}

void TopHarness::write_reg(uint32_t addr, uint32_t data) {
  if (apb_gap_ != 0) step(random() % (apb_gap_ + 1));
  pav::ApbResult result = apb_write(addr, data);
  char           text[80];
  std::snprintf(text, sizeof(text), "write of 0x%08x to 0x%03x returned PSLVERR", data, addr);
  check(!result.slverr, text);
}

// -----------------------------------------------------------------------------
// Bitstream ring and status queue, handled as software would
// -----------------------------------------------------------------------------
void TopHarness::configure_ring(uint32_t base, uint32_t size) {
  ring_base_  = base;
  ring_size_  = size;
  ring_rdptr_ = 0;
}

size_t TopHarness::service_ring() {
  if (ring_size_ == 0) return 0;
  uint32_t write_pointer = read_reg(pav_regs::kRingWrptr);
  check(write_pointer < ring_size_, "RING_WRPTR outside the ring");
  size_t copied = 0;
  while (ring_rdptr_ != write_pointer && copied < ring_size_) {
    ring_stream_.push_back(mem_.byte(uint64_t(ring_base_) + ring_rdptr_));
    ring_rdptr_ = (ring_rdptr_ + 1) % ring_size_;
    ++copied;
  }
  if (copied != 0) write_reg(pav_regs::kRingRdptr, ring_rdptr_);
  ring_bytes_read_ += copied;
  return copied;
}

bool TopHarness::pop_status(StatusRecord& record) {
  uint32_t status = read_reg(pav_regs::kStatus);
  if (((status & pav_regs::kStatusStatLevelMask) >> pav_regs::kStatusStatLevelLsb) == 0) return false;
  record.info   = read_reg(pav_regs::kStatInfo);
  record.offset = read_reg(pav_regs::kStatOffset);
  record.bytes  = read_reg(pav_regs::kStatBytes);
  check(record.valid(), "status record without VALID");
  write_reg(pav_regs::kStatPop, 0);
  return true;
}

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> registry;
  return registry;
}

std::vector<std::function<void()>>& run_summaries() {
  static std::vector<std::function<void()>> summaries;
  return summaries;
}

}  // namespace pav_top
