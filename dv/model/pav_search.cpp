// -----------------------------------------------------------------------------
// pav_search.cpp
// Stage inputs from neighbours, and the S1 and S2 steps per macroblock
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdlib>

#include "pav_frame.h"

namespace pav_model {
namespace detail {

namespace {

const Neighbour unavailable{};

}  // namespace

// -----------------------------------------------------------------------------
// Vector prediction, clause 8.4.1.3
// -----------------------------------------------------------------------------
Mv predict_mv(Neighbour a, Neighbour b, Neighbour c, int shape, int part) {
  auto convert = [](const Neighbour &n) {
    MotionNeighbour m;
    m.available = n.available;
    m.ref       = n.ref;
    m.x         = n.mv.x;
    m.y         = n.mv.y;
    return m;
  };
  Mv result;
  predict_motion_vector(convert(a), convert(b), convert(c), shape, part, result.x, result.y);
  return result;
}

// -----------------------------------------------------------------------------
// Samples
// -----------------------------------------------------------------------------
int FrameCoder::source_luma(int mb_x, int mb_y, int x, int y) const {
  return source_.y(std::min(16 * mb_x + x, source_.width - 1),
                   std::min(16 * mb_y + y, source_.height - 1));
}

int FrameCoder::source_chroma(int component, int mb_x, int mb_y, int x, int y) const {
  return source_.c(component, std::min(8 * mb_x + x, source_.width / 2 - 1),
                   std::min(8 * mb_y + y, source_.height / 2 - 1));
}

void FrameCoder::load_source(int mb_x, int mb_y) {
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++) source_mb_[16 * y + x] = uint8_t(source_luma(mb_x, mb_y, x, y));
  for (int y = 0; y < 8; y++) {
    for (int x = 0; x < 8; x++) {
      source_cb_[8 * y + x] = uint8_t(source_chroma(0, mb_x, mb_y, x, y));
      source_cr_[8 * y + x] = uint8_t(source_chroma(1, mb_x, mb_y, x, y));
    }
  }
}

// -----------------------------------------------------------------------------
// Neighbours
// -----------------------------------------------------------------------------
Neighbour FrameCoder::final_block(int mb_x, int mb_y, int block_x, int block_y) const {
  if (mb_x < 0 || mb_x >= width_mbs_ || mb_y < 0) return unavailable;
  const MbState &state = states_[mb_y * width_mbs_ + mb_x];
  Neighbour      result;
  result.available = true;
  if (state.intra) return result;
  result.ref = 0;
  result.mv  = state.mv[4 * block_y + block_x];
  return result;
}

Mv FrameCoder::estimated_predictor(int mb_x, int mb_y, Mv left) const {
  Neighbour a;
  if (mb_x > 0) {
    a.available = true;
    a.ref       = 0;
    a.mv        = left;
  }
  const Neighbour b = final_block(mb_x, mb_y - 1, 0, 3);
  Neighbour       c = final_block(mb_x + 1, mb_y - 1, 0, 3);
  if (!c.available) c = final_block(mb_x - 1, mb_y - 1, 3, 3);
  return predict_mv(a, b, c, 0, 0);
}

Mv FrameCoder::speculative_skip(int mb_x, int mb_y, Mv left) const {
  const Neighbour b = final_block(mb_x, mb_y - 1, 0, 3);
  if (mb_x == 0 || !b.available) return Mv{};
  if (left == Mv{}) return Mv{};
  if (b.ref == 0 && b.mv == Mv{}) return Mv{};
  return estimated_predictor(mb_x, mb_y, left);
}

// P_Skip vector of clause 8.4.1.1 from the final neighbours
Mv FrameCoder::exact_skip(int mb_x, int mb_y) const {
  const Neighbour a = final_block(mb_x - 1, mb_y, 3, 0);
  const Neighbour b = final_block(mb_x, mb_y - 1, 0, 3);
  if (!a.available || !b.available) return Mv{};
  if (a.ref == 0 && a.mv == Mv{}) return Mv{};
  if (b.ref == 0 && b.mv == Mv{}) return Mv{};
  Neighbour c = final_block(mb_x + 1, mb_y - 1, 0, 3);
  if (!c.available) c = final_block(mb_x - 1, mb_y - 1, 3, 3);
  return predict_mv(a, b, c, 0, 0);
}

// -----------------------------------------------------------------------------
// S1 and S2 steps
// -----------------------------------------------------------------------------
// Left of the refresh column of a P picture (section 9.6)
bool FrameCoder::restricted(int mb_x) const {
  return type_ == FrameType::P && refresh_column_ >= 0 && mb_x < refresh_column_;
}

MacroblockSearch FrameCoder::search_context(int mb_x, int mb_y) const {
  MacroblockSearch search;
  search.reference      = reference_;
  search.mb_x           = mb_x;
  search.mb_y           = mb_y;
  search.source         = source_mb_;
  search.qp             = current_qp_;
  search.search_range_x = options_.search_range_x;
  search.restricted     = restricted(mb_x);
  search.limit_x        = refresh_integer_limit(refresh_column_, mb_x);
  return search;
}

void FrameCoder::integer_search(int mb_x, int mb_y, SearchResult &result) {
  const Mv left      = mb_x > 0 ? searches_[mb_y * width_mbs_ + mb_x - 1].result16 : Mv{};
  const Mv predictor = estimated_predictor(mb_x, mb_y, left);
  result.skip_vector = speculative_skip(mb_x, mb_y, left);

  const IntegerSearchResult found =
      pav_model::integer_search(search_context(mb_x, mb_y), predictor.x, predictor.y,
                                result.skip_vector.x, result.skip_vector.y, job_.skip_threshold,
                                job_.exit_threshold);
  result.early_skip = found.early_skip;
  for (int p = 0; p < 9; p++) {
    result.vectors[p] = Mv{found.vector_x[p], found.vector_y[p]};
    result.sads[p]    = found.sad[p];
  }
  result.result16 = result.vectors[0];
}

void FrameCoder::fractional_search(int mb_x, int mb_y, const SearchResult &search,
                                   EstimateResult &estimate) {
  const Mv left      = mb_x > 0 ? estimates_[mb_y * width_mbs_ + mb_x - 1].result16 : Mv{};
  const Mv predictor = estimated_predictor(mb_x, mb_y, left);
  int16_t  integer_x[9];
  int16_t  integer_y[9];
  for (int p = 0; p < 9; p++) {
    integer_x[p] = int16_t(search.vectors[p].x);
    integer_y[p] = int16_t(search.vectors[p].y);
  }
  const FractionalSearchResult found =
      pav_model::fractional_search(search_context(mb_x, mb_y), integer_x, integer_y, predictor.x,
                                   predictor.y, options_.full_fractional_search);
  for (int p = 0; p < 9; p++) {
    estimate.vectors[p] = Mv{found.vector_x[p], found.vector_y[p]};
    estimate.costs[p]   = found.cost[p];
  }
  estimate.type_costs[0] = estimate.costs[0];
  estimate.type_costs[1] = estimate.costs[1] + estimate.costs[2];
  estimate.type_costs[2] = estimate.costs[3] + estimate.costs[4];
  estimate.type_costs[3] =
      estimate.costs[5] + estimate.costs[6] + estimate.costs[7] + estimate.costs[8];
  estimate.result16 = estimate.vectors[0];
}

// Top samples from the unfiltered reconstruction, left samples from the left source
void FrameCoder::intra_search(int mb_x, int mb_y, EstimateResult &estimate) {
  const bool avail_left = mb_x > 0;
  const bool avail_top  = mb_y > 0;

  uint8_t top[16]  = {};
  uint8_t left[16] = {};
  uint8_t top_left = 0;
  if (avail_top)
    for (int x = 0; x < 16; x++) top[x] = recon.y(16 * mb_x + x, 16 * mb_y - 1);
  if (avail_left)
    for (int y = 0; y < 16; y++) left[y] = uint8_t(source_luma(mb_x - 1, mb_y, 15, y));
  if (avail_left && avail_top) top_left = recon.y(16 * mb_x - 1, 16 * mb_y - 1);
  estimate.intra16_mode = choose_intra16x16(source_mb_, top, left, top_left, avail_left, avail_top,
                                            estimate.intra16_satd);

  uint8_t chroma_top[2][8]   = {};
  uint8_t chroma_left[2][8]  = {};
  uint8_t chroma_top_left[2] = {};
  for (int component = 0; component < 2; component++) {
    if (avail_top)
      for (int x = 0; x < 8; x++)
        chroma_top[component][x] = recon.c(component, 8 * mb_x + x, 8 * mb_y - 1);
    if (avail_left)
      for (int y = 0; y < 8; y++)
        chroma_left[component][y] = uint8_t(source_chroma(component, mb_x - 1, mb_y, 7, y));
    if (avail_left && avail_top)
      chroma_top_left[component] = recon.c(component, 8 * mb_x - 1, 8 * mb_y - 1);
  }
  estimate.chroma_mode = choose_chroma8x8(source_cb_, source_cr_, chroma_top, chroma_left,
                                          chroma_top_left, avail_left, avail_top,
                                          estimate.chroma_cost);
}

}  // namespace detail
}  // namespace pav_model
