// -----------------------------------------------------------------------------
// pav_ime_ref.cpp
// Integer search reference and test pictures
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <vector>

#include "pav_model.h"

namespace {

// -----------------------------------------------------------------------------
// Specification tables and helpers
// -----------------------------------------------------------------------------
const int kLambdaSad[52] = {0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2,
                            2, 2, 2, 3, 3, 3, 4, 4, 5, 5, 6, 7, 7, 8, 9, 10, 12, 13,
                            15, 17, 19, 21, 23, 26, 29, 33, 37, 42, 47, 52, 59, 66, 74, 83};

const int kPartitions = 9;
const int kRangeY     = 32;

int floor_shift(int value, int shift) {
  // Arithmetic shift right, floor for negative values
  return value >= 0 ? value >> shift : -((-value + (1 << shift) - 1) >> shift);
}

int clampi(int low, int high, int value) { return std::min(high, std::max(low, value)); }

int se_len(int value) {
  unsigned code = value > 0 ? 2u * unsigned(value) - 1u : 2u * unsigned(-value);
  unsigned n    = code + 1u;
  int length    = 1;
  while (n > 1u) {
    n >>= 1;
    length += 2;
  }
  return length;
}

struct Pictures {
  int                  width_mbs  = 0;
  int                  height_mbs = 0;
  std::vector<uint8_t> ref;
  std::vector<uint8_t> src;
  uint64_t             state = 1;
};

Pictures g;

uint32_t next_random() {
  g.state ^= g.state << 13;
  g.state ^= g.state >> 7;
  g.state ^= g.state << 17;
  return uint32_t(g.state >> 11);
}

int width() { return 16 * g.width_mbs; }
int height() { return 16 * g.height_mbs; }

int ref_at(int x, int y) {
  return g.ref[size_t(clampi(0, height() - 1, y)) * width() + clampi(0, width() - 1, x)];
}

int src_at(int x, int y) { return g.src[size_t(y) * width() + x]; }

int dec_at(int x, int y) {
  int cx  = clampi(0, 4 * g.width_mbs - 1, x);
  int cy  = clampi(0, 4 * g.height_mbs - 1, y);
  int sum = 0;
  for (int j = 0; j < 4; j++)
    for (int i = 0; i < 4; i++) sum += ref_at(4 * cx + i, 4 * cy + j);
  return (sum + 8) >> 4;
}

// Partition sample rectangles: x0, y0, width, height
const int kPartRect[kPartitions][4] = {{0, 0, 16, 16}, {0, 0, 16, 8}, {0, 8, 16, 8},
                                       {0, 0, 8, 16},  {8, 0, 8, 16}, {0, 0, 8, 8},
                                       {8, 0, 8, 8},   {0, 8, 8, 8},  {8, 8, 8, 8}};

int partition_sad(int mb_x, int mb_y, int part, int vx, int vy) {
  int sad = 0;
  for (int y = kPartRect[part][1]; y < kPartRect[part][1] + kPartRect[part][3]; y++) {
    for (int x = kPartRect[part][0]; x < kPartRect[part][0] + kPartRect[part][2]; x++) {
      int sx = 16 * mb_x + x;
      int sy = 16 * mb_y + y;
      sad += std::abs(src_at(sx, sy) - ref_at(sx + vx, sy + vy));
    }
  }
  return sad;
}

struct Expected {
  int early_skip = 0;
  int vx[kPartitions];
  int vy[kPartitions];
  int sad[kPartitions];
  int windows   = 0;
  int coarse_x  = 0;
  int coarse_y  = 0;
};

Expected g_expected;

}  // namespace

// -----------------------------------------------------------------------------
// Test pictures
// -----------------------------------------------------------------------------
extern "C" void ime_pictures(int seed, int width_mbs, int height_mbs, int pattern, int motion_x,
                             int motion_y) {
  g.width_mbs  = width_mbs;
  g.height_mbs = height_mbs;
  g.state      = 0x9E3779B97F4A7C15ull ^ uint64_t(uint32_t(seed) * 2654435761u);
  if (g.state == 0) g.state = 1;
  int w = width();
  int h = height();
  g.ref.assign(size_t(w) * h, 128);
  g.src.assign(size_t(w) * h, 128);

  // Smooth texture from a coarse random grid, plus noise
  if (pattern != 1) {
    const int step = 8;
    int gw = w / step + 2;
    int gh = h / step + 2;
    std::vector<int> grid(size_t(gw) * gh);
    for (auto &value : grid) value = int(next_random() % 256);
    for (int y = 0; y < h; y++) {
      for (int x = 0; x < w; x++) {
        int gx = x / step;
        int gy = y / step;
        int fx = x % step;
        int fy = y % step;
        int a  = grid[size_t(gy) * gw + gx];
        int b  = grid[size_t(gy) * gw + gx + 1];
        int c  = grid[size_t(gy + 1) * gw + gx];
        int d  = grid[size_t(gy + 1) * gw + gx + 1];
        int v  = ((step - fx) * (step - fy) * a + fx * (step - fy) * b + (step - fx) * fy * c +
                 fx * fy * d) / (step * step);
        v += int(next_random() % 9) - 4;
        g.ref[size_t(y) * w + x] = uint8_t(clampi(0, 255, v));
      }
    }
  }

  // Source: each macroblock is the reference moved by its own vector
  for (int mb_y = 0; mb_y < height_mbs; mb_y++) {
    for (int mb_x = 0; mb_x < width_mbs; mb_x++) {
      int tx = 0;
      int ty = 0;
      int noise = 2;
      if (pattern == 0) {
        tx = int(next_random() % 129) - 64;
        ty = int(next_random() % 65) - 32;
        if (next_random() % 4 == 0) {
          tx = motion_x;
          ty = motion_y;
        }
      } else if (pattern == 1) {
        noise = 0;
      } else if (pattern == 2) {
        tx = motion_x;
        ty = motion_y;
        noise = 1;
      } else {
        noise = 1;
      }
      for (int y = 0; y < 16; y++) {
        for (int x = 0; x < 16; x++) {
          int px = 16 * mb_x + x;
          int py = 16 * mb_y + y;
          int v  = ref_at(px + tx, py + ty);
          if (noise) v += int(next_random() % (2 * noise + 1)) - noise;
          if (pattern == 1) v = 128 + int(next_random() % 2);
          g.src[size_t(py) * w + px] = uint8_t(clampi(0, 255, v));
        }
      }
    }
  }
  // Flat pictures: one constant source level per macroblock keeps every SAD equal
  if (pattern == 1) {
    for (int mb_y = 0; mb_y < height_mbs; mb_y++)
      for (int mb_x = 0; mb_x < width_mbs; mb_x++) {
        int level = 128 + int(next_random() % 3);
        for (int y = 0; y < 16; y++)
          for (int x = 0; x < 16; x++)
            g.src[size_t(16 * mb_y + y) * w + 16 * mb_x + x] = uint8_t(level);
      }
  }
}

extern "C" int ime_ref_sample(int x, int y) { return ref_at(x, y); }
extern "C" int ime_dec_sample(int x, int y) { return dec_at(x, y); }
extern "C" int ime_src_sample(int mb_x, int mb_y, int x, int y) {
  return src_at(16 * mb_x + x, 16 * mb_y + y);
}
extern "C" int ime_random() { return int(next_random() & 0x7FFFFFFF); }

// -----------------------------------------------------------------------------
// Integer search of one macroblock
// -----------------------------------------------------------------------------
extern "C" void ime_expect(int mb_x, int mb_y, int qp, int p_picture, int force_intra, int sx,
                           int sy, int px, int py, int range_x, int skip_threshold,
                           int exit_threshold) {
  Expected &e = g_expected;
  e           = Expected();
  for (int part = 0; part < kPartitions; part++) e.vx[part] = e.vy[part] = e.sad[part] = 0;
  if (!p_picture || force_intra) return;

  // Skip check
  int isx = floor_shift(sx + 2, 2);
  int isy = floor_shift(sy + 2, 2);
  if (partition_sad(mb_x, mb_y, 0, isx, isy) < skip_threshold) {
    e.early_skip = 1;
    for (int part = 0; part < kPartitions; part++) {
      e.vx[part]  = sx;
      e.vy[part]  = sy;
      e.sad[part] = partition_sad(mb_x, mb_y, part, isx, isy);
    }
    return;
  }

  int lambda = kLambdaSad[qp];

  // Coarse search
  int reach_x = range_x / 4;
  int ds[4][4];
  for (int j = 0; j < 4; j++)
    for (int i = 0; i < 4; i++) {
      int sum = 0;
      for (int b = 0; b < 4; b++)
        for (int a = 0; a < 4; a++) sum += src_at(16 * mb_x + 4 * i + a, 16 * mb_y + 4 * j + b);
      ds[j][i] = (sum + 8) >> 4;
    }
  long best_coarse = -1;
  int  best_u      = 0;
  int  best_v      = 0;
  for (int v = -8; v <= 8; v++) {
    for (int u = -reach_x; u <= reach_x; u++) {
      int sad = 0;
      for (int j = 0; j < 4; j++)
        for (int i = 0; i < 4; i++) sad += std::abs(ds[j][i] - dec_at(4 * mb_x + u + i, 4 * mb_y + v + j));
      long cost = 16L * sad + long(lambda) * (se_len(16 * u - px) + se_len(16 * v - py));
      if (best_coarse < 0 || cost < best_coarse) {
        best_coarse = cost;
        best_u      = u;
        best_v      = v;
      }
    }
  }
  e.coarse_x = 4 * best_u;
  e.coarse_y = 4 * best_v;

  // Refinement windows
  int centres[3][2] = {{floor_shift(px + 2, 2), floor_shift(py + 2, 2)}, {0, 0}, {4 * best_u, 4 * best_v}};
  for (auto &centre : centres) {
    centre[0] = clampi(4 - range_x, range_x - 4, centre[0]);
    centre[1] = clampi(4 - kRangeY, kRangeY - 4, centre[1]);
  }
  long best_cost[kPartitions];
  for (long &cost : best_cost) cost = -1;
  for (int k = 0; k < 3; k++) {
    bool duplicate = false;
    for (int earlier = 0; earlier < k; earlier++)
      if (centres[earlier][0] == centres[k][0] && centres[earlier][1] == centres[k][1]) duplicate = true;
    if (duplicate) continue;
    e.windows++;
    for (int j = -4; j <= 4; j++) {
      for (int i = -4; i <= 4; i++) {
        int vx = centres[k][0] + i;
        int vy = centres[k][1] + j;
        int bits = se_len(4 * vx - px) + se_len(4 * vy - py);
        for (int part = 0; part < kPartitions; part++) {
          int  sad  = partition_sad(mb_x, mb_y, part, vx, vy);
          long cost = sad + long(lambda) * bits;
          if (best_cost[part] < 0 || cost < best_cost[part]) {
            best_cost[part] = cost;
            e.vx[part]      = 4 * vx;
            e.vy[part]      = 4 * vy;
            e.sad[part]     = sad;
          }
        }
      }
    }
    if (best_cost[0] < exit_threshold) break;
  }
}

// The same macroblock left of the refresh column, from the reference model.
// Only the partition results and the early-skip mark are replaced.
extern "C" void ime_model_expect(int mb_x, int mb_y, int qp, int sx, int sy, int px, int py,
                                 int range_x, int skip_threshold, int exit_threshold,
                                 int refresh_column) {
  pav_model::Picture reference;
  reference.allocate(width(), height(), width());
  for (int y = 0; y < height(); y++)
    for (int x = 0; x < width(); x++) reference.y(x, y) = uint8_t(ref_at(x, y));
  uint8_t source[256];
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++) source[16 * y + x] = uint8_t(src_at(16 * mb_x + x, 16 * mb_y + y));

  pav_model::MacroblockSearch search;
  search.reference      = &reference;
  search.mb_x           = mb_x;
  search.mb_y           = mb_y;
  search.source         = source;
  search.qp             = qp;
  search.search_range_x = range_x;
  search.restricted     = mb_x < refresh_column;
  search.limit_x        = pav_model::refresh_integer_limit(refresh_column, mb_x);
  const pav_model::IntegerSearchResult found =
      pav_model::integer_search(search, px, py, sx, sy, skip_threshold, exit_threshold);

  Expected &e  = g_expected;
  e.early_skip = found.early_skip ? 1 : 0;
  for (int part = 0; part < kPartitions; part++) {
    e.vx[part]  = found.vector_x[part];
    e.vy[part]  = found.vector_y[part];
    e.sad[part] = found.sad[part];
  }
}

extern "C" int ime_expected_early_skip() { return g_expected.early_skip; }
extern "C" int ime_expected_x(int part) { return g_expected.vx[part]; }
extern "C" int ime_expected_y(int part) { return g_expected.vy[part]; }
extern "C" int ime_expected_sad(int part) { return g_expected.sad[part]; }
extern "C" int ime_expected_windows() { return g_expected.windows; }
extern "C" int ime_expected_coarse_x() { return g_expected.coarse_x; }
extern "C" int ime_expected_coarse_y() { return g_expected.coarse_y; }
