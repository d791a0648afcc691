// -----------------------------------------------------------------------------
// pav_intra4.cpp
// Intra 4x4 search and coding of the encoder model
// -----------------------------------------------------------------------------
#include <algorithm>
#include <functional>

#include "pav_frame.h"

namespace pav_model {
namespace detail {

namespace {

struct BlockSamples {
  uint8_t top[8]          = {};
  uint8_t left[4]         = {};
  uint8_t top_left        = 0;
  bool    avail_left      = false;
  bool    avail_top       = false;
  bool    avail_top_right = false;
  bool    avail_top_left  = false;
};

uint8_t clip_pixel(int value) { return uint8_t(value < 0 ? 0 : (value > 255 ? 255 : value)); }

}  // namespace

// -----------------------------------------------------------------------------
// Neighbours, clauses 6.4.11.4 and 8.3.1.1
// -----------------------------------------------------------------------------
bool FrameCoder::block_available(int mb_x, int mb_y, int x, int y, int block_index) const {
  return intra4x4_sample_available(x, y, block_index, mb_x > 0, mb_y > 0,
                                   mb_y > 0 && mb_x + 1 < width_mbs_, mb_y > 0 && mb_x > 0);
}

// predIntra4x4PredMode from the final neighbours, for the coded syntax
int FrameCoder::intra4x4_predicted_mode(int mb_x, int mb_y, int block_x, int block_y,
                                        const int modes[16]) const {
  if ((block_x == 0 && mb_x == 0) || (block_y == 0 && mb_y == 0)) return 2;

  int mode_a = 2;
  if (block_x > 0) {
    mode_a = modes[4 * block_y + block_x - 1];
  } else {
    const MbState &left = states_[mb_y * width_mbs_ + mb_x - 1];
    if (left.type == MbType::I_4X4) mode_a = left.intra4_modes[4 * block_y + 3];
  }

  int mode_b = 2;
  if (block_y > 0) {
    mode_b = modes[4 * (block_y - 1) + block_x];
  } else {
    const MbState &top = states_[(mb_y - 1) * width_mbs_ + mb_x];
    if (top.type == MbType::I_4X4) mode_b = top.intra4_modes[12 + block_x];
  }
  return std::min(mode_a, mode_b);
}

// -----------------------------------------------------------------------------
// Search in S2
// -----------------------------------------------------------------------------
// Top samples from the unfiltered reconstruction, left samples from the left source.
// Left modes are the left macroblock's search modes, top modes its final ones.
void FrameCoder::intra4x4_search(int mb_x, int mb_y, EstimateResult &estimate) {
  Intra4x4Neighbours neighbours;
  neighbours.avail_left      = mb_x > 0;
  neighbours.avail_top       = mb_y > 0;
  neighbours.avail_top_right = mb_y > 0 && mb_x + 1 < width_mbs_;
  neighbours.avail_top_left  = mb_y > 0 && mb_x > 0;
  neighbours.top_right_unrefreshed =
      type_ == FrameType::P && mb_x == refresh_column_ && neighbours.avail_top_right;
  if (neighbours.avail_top)
    for (int x = 0; x < 16; x++) neighbours.top[1 + x] = recon.y(16 * mb_x + x, 16 * mb_y - 1);
  if (neighbours.avail_top_right)
    for (int x = 16; x < 20; x++) neighbours.top[1 + x] = recon.y(16 * mb_x + x, 16 * mb_y - 1);
  if (neighbours.avail_top_left) neighbours.top[0] = recon.y(16 * mb_x - 1, 16 * mb_y - 1);
  if (neighbours.avail_left) {
    for (int y = 0; y < 16; y++) neighbours.left[y] = uint8_t(source_luma(mb_x - 1, mb_y, 15, y));
    const EstimateResult &left = estimates_[mb_y * width_mbs_ + mb_x - 1];
    if (left.intra4_searched)
      for (int k = 0; k < 4; k++) neighbours.left_modes[k] = left.intra4_modes[4 * k + 3];
  }
  if (neighbours.avail_top) {
    const MbState &top = states_[(mb_y - 1) * width_mbs_ + mb_x];
    if (top.type == MbType::I_4X4)
      for (int k = 0; k < 4; k++) neighbours.top_modes[k] = top.intra4_modes[12 + k];
  }
  estimate.intra4_cost     = pav_model::intra4x4_search(source_mb_, neighbours, current_qp_,
                                                        job_.entropy_mode == 0, estimate.intra4_modes);
  estimate.intra4_searched = true;
}

// -----------------------------------------------------------------------------
// Coding in S3: prediction, transform and reconstruction block by block
// -----------------------------------------------------------------------------
void FrameCoder::intra4x4_code(int mb_x, int mb_y, MbWork &work, bool zero_levels) {
  const bool clip = job_.entropy_mode == 0;
  for (int block_index = 0; block_index < 16; block_index++) {
    const int block_x = block_column[block_index];
    const int block_y = block_row[block_index];
    const int x0      = 4 * block_x;
    const int y0      = 4 * block_y;
    const int raster  = 4 * block_y + block_x;

    BlockSamples samples;
    samples.avail_left      = block_available(mb_x, mb_y, x0 - 1, y0, block_index);
    samples.avail_top       = block_available(mb_x, mb_y, x0, y0 - 1, block_index);
    samples.avail_top_right = block_available(mb_x, mb_y, x0 + 4, y0 - 1, block_index);
    samples.avail_top_left  = block_available(mb_x, mb_y, x0 - 1, y0 - 1, block_index);
    auto sample = [&](int x, int y) { return recon.y(16 * mb_x + x, 16 * mb_y + y); };
    for (int k = 0; k < 4; k++) {
      if (samples.avail_top) samples.top[k] = sample(x0 + k, y0 - 1);
      if (samples.avail_top_right) samples.top[4 + k] = sample(x0 + 4 + k, y0 - 1);
      if (samples.avail_left) samples.left[k] = sample(x0 - 1, y0 + k);
    }
    if (samples.avail_top_left) samples.top_left = sample(x0 - 1, y0 - 1);

    work.intra4_predicted[raster] =
        intra4x4_predicted_mode(mb_x, mb_y, block_x, block_y, work.intra4_modes);
    uint8_t prediction[16];
    predict_intra4x4(work.intra4_modes[raster], samples.top, samples.left, samples.top_left,
                     samples.avail_left, samples.avail_top, samples.avail_top_right,
                     samples.avail_top_left, prediction);

    int32_t residual[16];
    int32_t coef[16];
    int32_t levels[16];
    int32_t scaled[16];
    for (int k = 0; k < 16; k++) {
      work.prediction[16 * (y0 + (k >> 2)) + x0 + (k & 3)] = prediction[k];
      residual[k] = source_mb_[16 * (y0 + (k >> 2)) + x0 + (k & 3)] - prediction[k];
    }
    forward_core_4x4(residual, coef);
    for (int k = 0; k < 16; k++) {
      levels[k] = zero_levels ? 0 : quantize_ac(coef[k], work.qp, k, true);
      if (clip) levels[k] = clip_level_cavlc(levels[k]);
    }
    for (int scan = 0; scan < 16; scan++) work.luma[raster][scan] = levels[zigzag_4x4[scan]];
    dequant_4x4(levels, work.qp, false, scaled);
    inverse_core_4x4(scaled, residual);
    for (int k = 0; k < 16; k++)
      recon.y(16 * mb_x + x0 + (k & 3), 16 * mb_y + y0 + (k >> 2)) =
          clip_pixel(prediction[k] + residual[k]);
  }
}

}  // namespace detail
}  // namespace pav_model
