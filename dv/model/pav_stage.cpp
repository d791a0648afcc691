// -----------------------------------------------------------------------------
// pav_stage.cpp
// Search and choice rules of S1 and S2 per macroblock
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdlib>

#include "pav_frame.h"

namespace pav_model {

namespace detail {

// -----------------------------------------------------------------------------
// Tables
// -----------------------------------------------------------------------------
// motion lambda tables of the encoder specification
const int lambda_sad[52] = {0,  0,  0,  0,  0,  0,  0,  1,  1,  1,  1,  1,  1,
                            1,  1,  1,  1,  2,  2,  2,  2,  3,  3,  3,  4,  4,
                            5,  5,  6,  7,  7,  8,  9,  10, 12, 13, 15, 17, 19,
                            21, 23, 26, 29, 33, 37, 42, 47, 52, 59, 66, 74, 83};

const int lambda_satd[52] = {7,    8,    9,    10,   12,   13,   15,   17,   19,   21,   23,
                             26,   29,   33,   37,   42,   47,   52,   59,   66,   74,   83,
                             93,   105,  118,  132,  148,  167,  187,  210,  236,  264,  297,
                             333,  374,  420,  471,  529,  593,  666,  748,  839,  942,  1057,
                             1187, 1332, 1495, 1679, 1884, 2115, 2374, 2665};

const PartitionShape search_partitions[9] = {
    {0, 0, 16, 16},
    {0, 0, 16, 8}, {0, 8, 16, 8},
    {0, 0, 8, 16}, {8, 0, 8, 16},
    {0, 0, 8, 8},  {8, 0, 8, 8},  {0, 8, 8, 8}, {8, 8, 8, 8},
};

const int block_column[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
const int block_row[16]    = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};

int satd_4x4(const int32_t difference[16]) {
  int32_t transformed[16];
  forward_hadamard_4x4(difference, transformed);
  int sum = 0;
  for (int k = 0; k < 16; k++) sum += std::abs(transformed[k]);
  return sum;
}

}  // namespace detail

using detail::lambda_sad;
using detail::lambda_satd;
using detail::satd_4x4;
using detail::search_partitions;

namespace {

int clamp(int value, int low, int high) { return value < low ? low : (value > high ? high : value); }

uint8_t clip_pixel(int value) { return uint8_t(clamp(value, 0, 255)); }

// Reference luma with the decoder's padding
struct Reference {
  const Picture *picture;
  int            width;
  int            height;

  int sample(int x, int y) const {
    return picture->y(clamp(x, 0, width - 1), clamp(y, 0, height - 1));
  }
};

void partition_sads(const MacroblockSearch &search, const Reference &reference, int vx, int vy,
                    int sads[9]) {
  int quadrant[4] = {0, 0, 0, 0};
  for (int y = 0; y < 16; y++) {
    for (int x = 0; x < 16; x++) {
      const int difference = search.source[16 * y + x] -
                             reference.sample(16 * search.mb_x + x + vx, 16 * search.mb_y + y + vy);
      quadrant[2 * (y >> 3) + (x >> 3)] += std::abs(difference);
    }
  }
  sads[0] = quadrant[0] + quadrant[1] + quadrant[2] + quadrant[3];
  sads[1] = quadrant[0] + quadrant[1];
  sads[2] = quadrant[2] + quadrant[3];
  sads[3] = quadrant[0] + quadrant[2];
  sads[4] = quadrant[1] + quadrant[3];
  for (int k = 0; k < 4; k++) sads[5 + k] = quadrant[k];
}

int median(int a, int b, int c) { return std::max(std::min(a, b), std::min(std::max(a, b), c)); }

}  // namespace

// -----------------------------------------------------------------------------
// Vector prediction, clause 8.4.1.3
// -----------------------------------------------------------------------------
void predict_motion_vector(MotionNeighbour a, MotionNeighbour b, MotionNeighbour c, int shape,
                           int part, int &x, int &y) {
  const MotionNeighbour *directional = nullptr;
  if (shape == 1 && part == 0 && b.ref == 0) directional = &b;
  if (shape == 1 && part == 1 && a.ref == 0) directional = &a;
  if (shape == 2 && part == 0 && a.ref == 0) directional = &a;
  if (shape == 2 && part == 1 && c.ref == 0) directional = &c;
  if (directional != nullptr) {
    x = directional->x;
    y = directional->y;
    return;
  }

  if (!b.available && !c.available && a.available) {
    b = a;
    c = a;
  }
  const int matches = (a.ref == 0) + (b.ref == 0) + (c.ref == 0);
  if (matches == 1) {
    const MotionNeighbour &only = a.ref == 0 ? a : (b.ref == 0 ? b : c);
    x                           = only.x;
    y                           = only.y;
    return;
  }
  x = median(a.x, b.x, c.x);
  y = median(a.y, b.y, c.y);
}

// -----------------------------------------------------------------------------
// Integer search
// -----------------------------------------------------------------------------
IntegerSearchResult integer_search(const MacroblockSearch &search, int predictor_x,
                                   int predictor_y, int skip_x, int skip_y, int skip_threshold,
                                   int exit_threshold) {
  const Reference reference{search.reference, search.reference->width, search.reference->height};
  const int       qp      = search.qp;
  const int       range_x = search.search_range_x;
  const int       range_y = 32;
  IntegerSearchResult result{};

  // skip SAD
  int skip_sads[9];
  partition_sads(search, reference, (skip_x + 2) >> 2, (skip_y + 2) >> 2, skip_sads);
  if (!search.restricted && skip_threshold != 0 && skip_sads[0] < skip_threshold) {
    result.early_skip = true;
    for (int p = 0; p < 9; p++) {
      result.vector_x[p] = int16_t(skip_x);
      result.vector_y[p] = int16_t(skip_y);
      result.sad[p]      = skip_sads[p];
    }
    return result;
  }

  // coarse search on decimated samples, clamped to the decimated picture
  int decimated_source[16];
  for (int j = 0; j < 4; j++) {
    for (int i = 0; i < 4; i++) {
      int sum = 0;
      for (int b = 0; b < 4; b++)
        for (int a = 0; a < 4; a++) sum += search.source[16 * (4 * j + b) + 4 * i + a];
      decimated_source[4 * j + i] = (sum + 8) >> 4;
    }
  }
  const int decimated_width  = reference.width / 4;
  const int decimated_height = reference.height / 4;
  const int columns          = range_x / 2 + 4;
  const int rows             = 16 + 4;
  const int first_column     = 4 * search.mb_x - range_x / 4;
  const int first_row        = 4 * search.mb_y - 8;
  std::vector<int> window(size_t(columns) * rows);
  for (int j = 0; j < rows; j++) {
    const int y = clamp(first_row + j, 0, decimated_height - 1);
    for (int i = 0; i < columns; i++) {
      const int x   = clamp(first_column + i, 0, decimated_width - 1);
      int       sum = 0;
      for (int b = 0; b < 4; b++)
        for (int a = 0; a < 4; a++) sum += search.reference->y(4 * x + a, 4 * y + b);
      window[size_t(j) * columns + i] = (sum + 8) >> 4;
    }
  }
  int  coarse_u    = 0;
  int  coarse_v    = 0;
  long coarse_cost = -1;
  for (int v = -8; v <= 8; v++) {
    for (int u = -range_x / 4; u <= range_x / 4; u++) {
      if (search.restricted && 4 * u > search.limit_x) continue;
      int sad = 0;
      for (int j = 0; j < 4; j++)
        for (int i = 0; i < 4; i++)
          sad += std::abs(decimated_source[4 * j + i] -
                          window[size_t(v + 8 + j) * columns + u + range_x / 4 + i]);
      const long cost = 16L * sad + long(lambda_sad[qp]) *
                                        (se_len(16 * u - predictor_x) + se_len(16 * v - predictor_y));
      if (coarse_cost < 0 || cost < coarse_cost) {
        coarse_cost = cost;
        coarse_u    = u;
        coarse_v    = v;
      }
    }
  }

  // refinement windows in centre order, duplicates dropped
  const int centres[3][2] = {{(predictor_x + 2) >> 2, (predictor_y + 2) >> 2},
                             {0, 0},
                             {4 * coarse_u, 4 * coarse_v}};
  int  searched[3][2];
  int  window_count = 0;
  long best_cost[9];
  for (auto &cost : best_cost) cost = -1;

  for (const auto &raw : centres) {
    const int centre_x  = clamp(raw[0], 4 - range_x, range_x - 4);
    const int centre_y  = clamp(raw[1], 4 - range_y, range_y - 4);
    bool      duplicate = false;
    for (int k = 0; k < window_count; k++)
      duplicate |= searched[k][0] == centre_x && searched[k][1] == centre_y;
    if (duplicate) continue;
    searched[window_count][0] = centre_x;
    searched[window_count][1] = centre_y;
    window_count++;

    for (int j = -4; j <= 4; j++) {
      for (int i = -4; i <= 4; i++) {
        const int vx = centre_x + i;
        const int vy = centre_y + j;
        if (search.restricted && vx > search.limit_x) continue;
        int       sads[9];
        partition_sads(search, reference, vx, vy, sads);
        const long vector_cost =
            long(lambda_sad[qp]) * (se_len(4 * vx - predictor_x) + se_len(4 * vy - predictor_y));
        for (int p = 0; p < 9; p++) {
          const long cost = sads[p] + vector_cost;
          if (best_cost[p] < 0 || cost < best_cost[p]) {
            best_cost[p]       = cost;
            result.vector_x[p] = int16_t(4 * vx);
            result.vector_y[p] = int16_t(4 * vy);
            result.sad[p]      = sads[p];
          }
        }
      }
    }

    // early exit, never from a window whose candidates were all left out
    if (exit_threshold != 0 && best_cost[0] >= 0 && best_cost[0] < exit_threshold) break;
  }
  return result;
}

// -----------------------------------------------------------------------------
// Fractional search
// -----------------------------------------------------------------------------
namespace {

int bilinear_cost(const MacroblockSearch &search, const Reference &reference,
                  const detail::PartitionShape &shape, int ax, int ay, int qx, int qy) {
  const int integer_x  = ax >> 2;
  const int integer_y  = ay >> 2;
  const int fraction_x = ax & 3;
  const int fraction_y = ay & 3;
  long      sum        = 0;
  for (int block_y = shape.y; block_y < shape.y + shape.height; block_y += 4) {
    for (int block_x = shape.x; block_x < shape.x + shape.width; block_x += 4) {
      int32_t difference[16];
      for (int y = 0; y < 4; y++) {
        for (int x = 0; x < 4; x++) {
          const int rx = 16 * search.mb_x + block_x + x + integer_x;
          const int ry = 16 * search.mb_y + block_y + y + integer_y;
          const int predicted =
              (4 - fraction_x) * (4 - fraction_y) * reference.sample(rx, ry) +
              fraction_x * (4 - fraction_y) * reference.sample(rx + 1, ry) +
              (4 - fraction_x) * fraction_y * reference.sample(rx, ry + 1) +
              fraction_x * fraction_y * reference.sample(rx + 1, ry + 1);
          difference[4 * y + x] = 16 * search.source[16 * (block_y + y) + block_x + x] - predicted;
        }
      }
      sum += satd_4x4(difference);
    }
  }
  return int(sum + long(lambda_satd[search.qp]) * (se_len(ax - qx) + se_len(ay - qy)));
}

}  // namespace

FractionalSearchResult fractional_search(const MacroblockSearch &search, const int16_t integer_x[9],
                                         const int16_t integer_y[9], int predictor_x,
                                         int predictor_y, bool full_form) {
  const Reference reference{search.reference, search.reference->width, search.reference->height};
  const int       range_x = 4 * search.search_range_x;
  const int       range_y = 4 * 32;
  const int       reach   = full_form ? 3 : 0;
  FractionalSearchResult result{};

  // candidates scanned with oy outer, ox inner; the integer vector is always in range
  for (int p = 0; p < 9; p++) {
    int best = -1;
    for (int oy = -reach; oy <= reach; oy++) {
      for (int ox = -reach; ox <= reach; ox++) {
        const int ax = integer_x[p] + ox;
        const int ay = integer_y[p] + oy;
        if (std::abs(ax) > range_x || std::abs(ay) > range_y) continue;
        const int cost =
            bilinear_cost(search, reference, search_partitions[p], ax, ay, predictor_x, predictor_y);
        if (best < 0 || cost < best) {
          best               = cost;
          result.vector_x[p] = int16_t(ax);
          result.vector_y[p] = int16_t(ay);
        }
      }
    }
    result.cost[p] = best;
  }
  return result;
}

// -----------------------------------------------------------------------------
// Intra 16x16 and chroma choice
// -----------------------------------------------------------------------------
int choose_intra16x16(const uint8_t source[256], const uint8_t top[16], const uint8_t left[16],
                      uint8_t top_left, bool avail_left, bool avail_top, int &satd) {
  const bool avail_top_left    = avail_left && avail_top;
  const bool mode_available[4] = {avail_top, avail_left, true, avail_top_left};
  int        chosen            = 2;
  int        best              = -1;
  for (int mode = 0; mode < 4; mode++) {
    if (!mode_available[mode]) continue;
    uint8_t prediction[256];
    predict_intra16x16(mode, top, left, top_left, avail_left, avail_top, avail_top_left, prediction);
    int total = 0;
    for (int block = 0; block < 16; block++) {
      int32_t   difference[16];
      const int x0 = 4 * (block & 3);
      const int y0 = 4 * (block >> 2);
      for (int k = 0; k < 16; k++) {
        const int index = 16 * (y0 + (k >> 2)) + x0 + (k & 3);
        difference[k]   = source[index] - prediction[index];
      }
      total += satd_4x4(difference);
    }
    if (best < 0 || total < best) {
      best   = total;
      chosen = mode;
    }
  }
  satd = best;
  return chosen;
}

int choose_chroma8x8(const uint8_t source_cb[64], const uint8_t source_cr[64],
                     const uint8_t top[2][8], const uint8_t left[2][8], const uint8_t top_left[2],
                     bool avail_left, bool avail_top, int &cost) {
  const bool avail_top_left    = avail_left && avail_top;
  const bool mode_available[4] = {true, avail_left, avail_top, avail_top_left};
  int        chosen            = 0;
  int        best              = -1;
  for (int mode = 0; mode < 4; mode++) {
    if (!mode_available[mode]) continue;
    int total = 0;
    for (int component = 0; component < 2; component++) {
      uint8_t prediction[64];
      predict_chroma8x8(mode, top[component], left[component], top_left[component], avail_left,
                        avail_top, avail_top_left, prediction);
      const uint8_t *samples = component == 0 ? source_cb : source_cr;
      for (int block = 0; block < 4; block++) {
        int32_t   difference[16];
        const int x0 = 4 * (block & 1);
        const int y0 = 4 * (block >> 1);
        for (int k = 0; k < 16; k++) {
          const int index = 8 * (y0 + (k >> 2)) + x0 + (k & 3);
          difference[k]   = samples[index] - prediction[index];
        }
        total += satd_4x4(difference);
      }
    }
    if (best < 0 || total < best) {
      best   = total;
      chosen = mode;
    }
  }
  cost = best;
  return chosen;
}

// -----------------------------------------------------------------------------
// Intra 4x4 search
// -----------------------------------------------------------------------------
int refresh_integer_limit(int refresh_column, int mb_x) { return 16 * (refresh_column - mb_x) - 23; }

int refresh_vector_limit(int refresh_column, int mb_x) {
  return 4 * (16 * (refresh_column - mb_x) - 22);
}

bool intra4x4_sample_available(int x, int y, int block_index, bool avail_left, bool avail_top,
                               bool avail_top_right, bool avail_top_left) {
  static const int coding_index[16] = {0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15};
  if (y < 0) {
    if (x < 0) return avail_top_left;
    if (x > 15) return avail_top_right;
    return avail_top;
  }
  if (x < 0) return avail_left;
  if (x > 15) return false;
  return coding_index[4 * (y >> 2) + (x >> 2)] < block_index;
}

long intra4x4_search(const uint8_t source[256], const Intra4x4Neighbours &neighbours, int qp,
                     bool clip_levels, int modes[16]) {
  uint8_t local[256];
  auto    sample = [&](int x, int y) -> uint8_t {
    if (y < 0) return neighbours.top[1 + x];
    if (x < 0) return neighbours.left[y];
    return local[16 * y + x];
  };

  long total = 0;
  for (int k = 0; k < 16; k++) modes[k] = 2;
  for (int block_index = 0; block_index < 16; block_index++) {
    const int block_x = detail::block_column[block_index];
    const int block_y = detail::block_row[block_index];
    const int x0      = 4 * block_x;
    const int y0      = 4 * block_y;
    auto      available = [&](int x, int y) {
      return intra4x4_sample_available(x, y, block_index, neighbours.avail_left,
                                       neighbours.avail_top, neighbours.avail_top_right,
                                       neighbours.avail_top_left);
    };

    // neighbouring samples
    const bool avail_left      = available(x0 - 1, y0);
    const bool avail_top       = available(x0, y0 - 1);
    const bool avail_top_right = available(x0 + 4, y0 - 1);
    const bool avail_top_left  = available(x0 - 1, y0 - 1);
    uint8_t    top[8]          = {};
    uint8_t    left[4]         = {};
    uint8_t    corner          = 0;
    for (int k = 0; k < 4; k++) {
      if (avail_top) top[k] = sample(x0 + k, y0 - 1);
      if (avail_top_right) top[4 + k] = sample(x0 + 4 + k, y0 - 1);
      if (avail_left) left[k] = sample(x0 - 1, y0 + k);
    }
    if (avail_top_left) corner = sample(x0 - 1, y0 - 1);

    // predIntra4x4PredMode, clause 8.3.1.1
    int predicted = 2;
    if (!((block_x == 0 && !neighbours.avail_left) || (block_y == 0 && !neighbours.avail_top))) {
      const int mode_a = block_x > 0 ? modes[4 * block_y + block_x - 1] : neighbours.left_modes[block_y];
      const int mode_b = block_y > 0 ? modes[4 * (block_y - 1) + block_x] : neighbours.top_modes[block_x];
      predicted        = std::min(mode_a, mode_b);
    }

    // modes in order, the lowest cost and then the lowest mode number
    long    best = -1;
    uint8_t chosen[16];
    for (int mode = 0; mode < 9; mode++) {
      bool usable;
      switch (mode) {
        case 0: usable = avail_top; break;
        case 3:
        case 7: usable = avail_top && !(block_index == 5 && neighbours.top_right_unrefreshed); break;
        case 1:
        case 8: usable = avail_left; break;
        case 2: usable = true; break;
        default: usable = avail_top && avail_left && avail_top_left; break;
      }
      if (!usable) continue;
      uint8_t prediction[16];
      predict_intra4x4(mode, top, left, corner, avail_left, avail_top, avail_top_right,
                       avail_top_left, prediction);
      int32_t difference[16];
      for (int k = 0; k < 16; k++)
        difference[k] = source[16 * (y0 + (k >> 2)) + x0 + (k & 3)] - prediction[k];
      const long cost = 16L * satd_4x4(difference) + long(lambda_satd[qp]) * (mode == predicted ? 1 : 4);
      if (best < 0 || cost < best) {
        best                                = cost;
        modes[4 * block_y + block_x]        = mode;
        std::copy(prediction, prediction + 16, chosen);
      }
    }
    total += best;

    // closed loop: reconstruct the chosen mode for the later blocks
    int32_t residual[16];
    int32_t coef[16];
    int32_t levels[16];
    int32_t scaled[16];
    for (int k = 0; k < 16; k++) residual[k] = source[16 * (y0 + (k >> 2)) + x0 + (k & 3)] - chosen[k];
    forward_core_4x4(residual, coef);
    for (int k = 0; k < 16; k++) {
      levels[k] = quantize_ac(coef[k], qp, k, true);
      if (clip_levels) levels[k] = clip_level_cavlc(levels[k]);
    }
    dequant_4x4(levels, qp, false, scaled);
    inverse_core_4x4(scaled, residual);
    for (int k = 0; k < 16; k++)
      local[16 * (y0 + (k >> 2)) + x0 + (k & 3)] = clip_pixel(chosen[k] + residual[k]);
  }
  return total;
}

}  // namespace pav_model
