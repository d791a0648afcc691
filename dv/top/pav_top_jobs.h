// -----------------------------------------------------------------------------
// pav_top_jobs.h
// Valid job configuration and its memory buffers
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_JOBS_H
#define PAV_TOP_JOBS_H

#include <cstdint>
#include <string>

#include "pav_top_harness.h"
#include "pav_top_regs.h"

namespace pav_top {

// A small picture whose buffers are allocated in the memory model, so a job
// pushed from it is accepted and, once started, reads only allocated memory
struct JobSetup {
  static constexpr uint32_t kBufferBytes = 0x10000;

  TopHarness& harness;
  unsigned    width       = 64;
  unsigned    height      = 48;
  uint32_t    stride      = 64;
  uint32_t    src_luma    = 0x00100000;
  uint32_t    src_chroma  = 0x00110000;
  uint32_t    ref_luma    = 0x00200000;
  uint32_t    ref_chroma  = 0x00210000;
  uint32_t    rec_luma    = 0x00300000;
  uint32_t    rec_chroma  = 0x00310000;
  uint32_t    ring_base   = 0x00400000;
  // The ring spans the whole buffer, because the two-frame tests never read it
  uint32_t    ring_size   = kBufferBytes;
  uint32_t    qp_register = pav_regs::qp(26, 28, 0, 51);
  uint32_t    coding      = 0;
  unsigned    accepted    = 0;

  explicit JobSetup(TopHarness& owner) : harness(owner) {
    allocate("src_luma", src_luma);
    allocate("src_chroma", src_chroma);
    allocate("ref_luma", ref_luma);
    allocate("ref_chroma", ref_chroma);
    allocate("rec_luma", rec_luma);
    allocate("rec_chroma", rec_chroma);
    allocate("ring", ring_base);
  }

  void allocate(const char* name, uint32_t base) {
    if (harness.mem().find_buffer(name) == nullptr) harness.mem().allocate(name, base, kBufferBytes);
  }

  // The ring can be written only while the encoder is idle
  void stage_ring() {
    harness.write_reg(pav_regs::kRingBase, ring_base);
    harness.write_reg(pav_regs::kRingSize, ring_size);
    harness.configure_ring(ring_base, ring_size);
  }

  void stage_registers() {
    using namespace pav_regs;
    harness.write_reg(kPicSize, pic_size(width, height));
    harness.write_reg(kCoding, coding);
    harness.write_reg(kQp, qp_register);
    harness.write_reg(kGop, 0);
    harness.write_reg(kRcMode, rc_mode(0, 30));
    harness.write_reg(kRcBitrate, 0);
    harness.write_reg(kRcCpbSize, 0);
    harness.write_reg(kSrcLuma, src_luma);
    harness.write_reg(kSrcChroma, src_chroma);
    harness.write_reg(kSrcStride, stride);
    harness.write_reg(kRefLuma, ref_luma);
    harness.write_reg(kRefChroma, ref_chroma);
    harness.write_reg(kRecLuma, rec_luma);
    harness.write_reg(kRecChroma, rec_chroma);
    harness.write_reg(kPicStride, stride);
    harness.write_reg(kJobFlags, 0);
  }

  void stage() {
    stage_ring();
    stage_registers();
  }

  // Keeps the queue from filling while a test pushes many jobs
  void after_accepted_push() {
    if (++accepted < pav_regs::kJobQueueDepth) return;
    harness.reset(pav_regs::kResetMinCycles);
    stage_ring();
    accepted = 0;
  }
};

}  // namespace pav_top

#endif  // PAV_TOP_JOBS_H
