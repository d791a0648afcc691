// -----------------------------------------------------------------------------
// pav_top_records.h
// Model macroblock records for debugging top-level runs
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_RECORDS_H
#define PAV_TOP_RECORDS_H

#include <cstdio>

#include "pav_model.h"
#include "pav_top_frames.h"

namespace pav_top {

// Model records of every macroblock, for comparison with the +pav_trace lines
inline void print_records(size_t frame, const pav_model::FrameResult& result, int mb_width) {
  for (size_t index = 0; index < result.macroblocks.size(); ++index) {
    const pav_model::MbRecord& mb = result.macroblocks[index];
    int                        x  = static_cast<int>(index) % mb_width;
    int                        y  = static_cast<int>(index) / mb_width;
    std::printf("MODEL f=%zu y=%d x=%d type=%d qp=%d i16=%d cm=%d cbp=%d/%d bits=%d mv=(%d,%d) "
                "early=%d skipv=(%d,%d) int16=(%d,%d) sad16=%d frac16=(%d,%d) cost16=%d i16satd=%d "
                "ccost=%d\n",
                frame, y, x, static_cast<int>(mb.type), mb.qp, mb.intra16_mode, mb.chroma_mode,
                mb.cbp_luma, mb.cbp_chroma, mb.syntax_bits, mb.mv_x[0], mb.mv_y[0], mb.early_skip,
                mb.skip_vector_x, mb.skip_vector_y, mb.integer_x[0], mb.integer_y[0],
                mb.integer_sad[0], mb.fractional_x[0], mb.fractional_y[0], mb.fractional_cost[0],
                mb.intra16_satd, mb.chroma_cost);
  }
}

// First macroblock, in raster order, whose samples differ
inline int first_macroblock_difference(const Nv12& rtl, const pav_model::Picture& model) {
  int mb_width = static_cast<int>(rtl.width) / 16;
  int first    = -1;
  for (unsigned row = 0; row < rtl.height; ++row) {
    for (unsigned column = 0; column < rtl.width; ++column) {
      bool luma   = rtl.luma[size_t(row) * rtl.width + column] !=
                  model.y(static_cast<int>(column), static_cast<int>(row));
      bool chroma = row < rtl.height / 2 &&
                    rtl.chroma[size_t(row) * rtl.width + column] !=
                        model.chroma[size_t(row) * model.stride + column];
      int  mb     = luma ? static_cast<int>(row / 16) * mb_width + static_cast<int>(column / 16)
                  : chroma ? static_cast<int>(row / 8) * mb_width + static_cast<int>(column / 16)
                           : -1;
      if (mb >= 0 && (first < 0 || mb < first)) first = mb;
    }
  }
  return first;
}

}  // namespace pav_top

#endif  // PAV_TOP_RECORDS_H
