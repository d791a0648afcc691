// -----------------------------------------------------------------------------
// pav_top_regs.h
// Register map of the encoder as seen by the harness
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_REGS_H
#define PAV_TOP_REGS_H

#include <cstdint>

namespace pav_regs {

// -----------------------------------------------------------------------------
// Offsets
// -----------------------------------------------------------------------------
constexpr uint32_t kId             = 0x000;
constexpr uint32_t kVersion        = 0x004;
constexpr uint32_t kParams         = 0x008;
constexpr uint32_t kCtrl           = 0x00C;
constexpr uint32_t kStatus         = 0x010;
constexpr uint32_t kIrqStatus      = 0x014;
constexpr uint32_t kIrqEnable      = 0x018;
constexpr uint32_t kPicSize        = 0x040;
constexpr uint32_t kCoding         = 0x044;
constexpr uint32_t kQp             = 0x048;
constexpr uint32_t kGop            = 0x04C;
constexpr uint32_t kRcMode         = 0x050;
constexpr uint32_t kRcBitrate      = 0x054;
constexpr uint32_t kRcCpbSize      = 0x058;
constexpr uint32_t kSkipThreshold  = 0x05C;
constexpr uint32_t kExitThreshold  = 0x060;
constexpr uint32_t kIpcmLimit      = 0x064;
constexpr uint32_t kSrcLuma        = 0x080;
constexpr uint32_t kSrcChroma      = 0x084;
constexpr uint32_t kSrcStride      = 0x088;
constexpr uint32_t kRefLuma        = 0x08C;
constexpr uint32_t kRefChroma      = 0x090;
constexpr uint32_t kRecLuma        = 0x094;
constexpr uint32_t kRecChroma      = 0x098;
constexpr uint32_t kPicStride      = 0x09C;
constexpr uint32_t kJobFlags       = 0x0A0;
constexpr uint32_t kJobPush        = 0x0A4;
constexpr uint32_t kRingBase       = 0x0C0;
constexpr uint32_t kRingSize       = 0x0C4;
constexpr uint32_t kRingRdptr      = 0x0C8;
constexpr uint32_t kRingWrptr      = 0x0CC;
constexpr uint32_t kStatInfo       = 0x100;
constexpr uint32_t kStatOffset     = 0x104;
constexpr uint32_t kStatBytes      = 0x108;
constexpr uint32_t kStatPop        = 0x10C;
constexpr uint32_t kErrAddr        = 0x110;
constexpr uint32_t kErrInfo        = 0x114;
constexpr uint32_t kFrameCount     = 0x118;

// -----------------------------------------------------------------------------
// Fields
// -----------------------------------------------------------------------------
constexpr uint32_t kCtrlEnable          = 1u << 0;

constexpr uint32_t kStatusFrameActive   = 1u << 0;
constexpr uint32_t kStatusRingStalled   = 1u << 1;
constexpr int      kStatusJobLevelLsb   = 4;
constexpr uint32_t kStatusJobLevelMask  = 0x7u << kStatusJobLevelLsb;
constexpr int      kStatusStatLevelLsb  = 8;
constexpr uint32_t kStatusStatLevelMask = 0x7u << kStatusStatLevelLsb;
constexpr uint32_t kStatusIdle          = 1u << 12;

constexpr uint32_t kIrqFrameDone        = 1u << 0;
constexpr uint32_t kIrqFrameError       = 1u << 1;
constexpr uint32_t kIrqRingStall        = 1u << 2;
constexpr uint32_t kIrqAll              = 0x7u;

constexpr uint32_t kJobFlagsForceIdr    = 1u << 0;

constexpr uint32_t kGopIdrPeriodMask    = 0xFFFFu;
constexpr uint32_t kGopRefreshEnable    = 1u << 16;

constexpr unsigned kRcModeFixedQp       = 0;
constexpr unsigned kRcModeCbr           = 1;
constexpr unsigned kRcModeVbr           = 2;

constexpr uint32_t kStatInfoValid       = 1u << 0;
constexpr int      kStatInfoTypeLsb     = 1;
constexpr int      kStatInfoFrameNumLsb = 4;
constexpr int      kStatInfoQpLsb       = 8;
constexpr uint32_t kStatInfoAxiError    = 1u << 16;
constexpr uint32_t kStatInfoRingStalled = 1u << 17;
constexpr uint32_t kStatInfoAborted     = 1u << 18;

constexpr int kFrameTypeIdr = 0;
constexpr int kFrameTypeI   = 1;
constexpr int kFrameTypeP   = 2;

// -----------------------------------------------------------------------------
// Limits
// -----------------------------------------------------------------------------
constexpr uint32_t kIdValue         = 0x50415643;
constexpr uint32_t kVersionValue    = 0x00010000;
constexpr unsigned kResetMinCycles  = 16;
constexpr unsigned kJobQueueDepth   = 4;
constexpr unsigned kStatusDepth     = 4;
constexpr uint32_t kAddressAlign    = 64;
constexpr uint32_t kRingMinSize     = 256;
constexpr unsigned kMaxHeight       = 2048;
constexpr unsigned kMinDimension    = 16;
constexpr unsigned kMaxQp           = 51;
constexpr unsigned kMaxMbQpBound    = 6;

inline uint32_t pic_size(unsigned width, unsigned height) {
  return (width & 0xFFFu) | ((height & 0xFFFu) << 16);
}

inline uint32_t coding(unsigned entropy, unsigned deblock_idc, int alpha, int beta,
                       int chroma_qp_offset) {
  return (entropy & 1u) | ((deblock_idc & 3u) << 1) | ((static_cast<unsigned>(alpha) & 0xFu) << 4) |
         ((static_cast<unsigned>(beta) & 0xFu) << 8) |
         ((static_cast<unsigned>(chroma_qp_offset) & 0x1Fu) << 16);
}

inline uint32_t qp(unsigned qp_i, unsigned qp_p, unsigned qp_min, unsigned qp_max) {
  return (qp_i & 0x3Fu) | ((qp_p & 0x3Fu) << 8) | ((qp_min & 0x3Fu) << 16) |
         ((qp_max & 0x3Fu) << 24);
}

inline uint32_t gop(unsigned idr_period, bool refresh) {
  return (idr_period & kGopIdrPeriodMask) | (refresh ? kGopRefreshEnable : 0u);
}

inline uint32_t rc_mode(unsigned mode, unsigned frame_rate, unsigned mb_qp_bound = 2) {
  return (mode & 3u) | ((frame_rate & 0xFFu) << 8) | ((mb_qp_bound & 0xFu) << 16);
}

}  // namespace pav_regs

#endif  // PAV_TOP_REGS_H
