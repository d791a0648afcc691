// -----------------------------------------------------------------------------
// test_search.cpp
// Second implementation of the search and decision rules
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "pav_model.h"

using namespace pav_model;

namespace {

int checks   = 0;
int failures = 0;

void expect(bool condition, const std::string &what) {
  checks++;
  if (!condition && failures++ < 20) std::printf("  mismatch: %s\n", what.c_str());
}

// Lambda tables of the encoder specification, typed again for this check
const int lambda_sad_table[52] = {0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2,
                                  2, 2, 2, 3, 3, 3, 4, 4, 5, 5, 6, 7, 7, 8, 9, 10, 12, 13,
                                  15, 17, 19, 21, 23, 26, 29, 33, 37, 42, 47, 52, 59, 66, 74, 83};
const int lambda_satd_table[52] = {7, 8, 9, 10, 12, 13, 15, 17, 19, 21, 23, 26, 29, 33, 37, 42,
                                   47, 52, 59, 66, 74, 83, 93, 105, 118, 132, 148, 167, 187, 210,
                                   236, 264, 297, 333, 374, 420, 471, 529, 593, 666, 748, 839,
                                   942, 1057, 1187, 1332, 1495, 1679, 1884, 2115, 2374, 2665};

int golomb_bits(int value) {
  const long code   = value > 0 ? 2L * value - 1 : -2L * value;
  int        prefix = 0;
  while ((code + 1) >> (prefix + 1)) prefix++;
  return 2 * prefix + 1;
}

int middle(int a, int b, int c) {
  int values[3] = {a, b, c};
  std::sort(values, values + 3);
  return values[1];
}

// partition rectangles: x, y, width, height
const int rectangles[9][4] = {{0, 0, 16, 16}, {0, 0, 16, 8}, {0, 8, 16, 8}, {0, 0, 8, 16}, {8, 0, 8, 16},
                              {0, 0, 8, 8},   {8, 0, 8, 8},  {0, 8, 8, 8},  {8, 8, 8, 8}};

struct Vector {
  int x = 0;
  int y = 0;
};

struct Candidate {
  bool   exists = false;
  bool   inter  = false;
  Vector v;
};

// -----------------------------------------------------------------------------
// One P picture and its records
// -----------------------------------------------------------------------------
class PictureCheck {
 public:
  PictureCheck(const JobConfig &job, const BuildOptions &options, const Picture &source,
               const Picture &reference, const FrameResult &result, int refresh_column)
      : job_(job), options_(options), source_(source), reference_(reference), result_(result),
        refresh_column_(refresh_column) {
    width_mbs_  = (job.width + 15) / 16;
    height_mbs_ = (job.height + 15) / 16;
  }

  void run(const std::string &name) {
    for (int r = 0; r < height_mbs_; r++)
      for (int c = 0; c < width_mbs_; c++) check_macroblock(name, c, r);
  }

 private:
  int S(int x, int y) const {
    return source_.y(std::min(x, source_.width - 1), std::min(y, source_.height - 1));
  }
  int Sc(int component, int x, int y) const {
    return source_.c(component, std::min(x, source_.width / 2 - 1), std::min(y, source_.height / 2 - 1));
  }
  int R(int x, int y) const {
    return reference_.y(std::max(0, std::min(x, 16 * width_mbs_ - 1)),
                        std::max(0, std::min(y, 16 * height_mbs_ - 1)));
  }
  const MbRecord &record(int c, int r) const { return result_.macroblocks[size_t(r) * width_mbs_ + c]; }

  Candidate final_block(int c, int r, int bx, int by) const {
    Candidate candidate;
    if (c < 0 || r < 0 || c >= width_mbs_) return candidate;
    const MbRecord &m = record(c, r);
    candidate.exists  = true;
    candidate.inter   = m.type == MbType::P_SKIP || m.type == MbType::P_16X16 ||
                      m.type == MbType::P_16X8 || m.type == MbType::P_8X16 || m.type == MbType::P_8X8;
    if (candidate.inter) candidate.v = Vector{m.mv_x[4 * by + bx], m.mv_y[4 * by + bx]};
    return candidate;
  }

  Vector median_predictor(Candidate a, Candidate b, Candidate c) const {
    if (!b.exists && !c.exists && a.exists) b = c = a;
    const int hits = int(a.inter) + int(b.inter) + int(c.inter);
    if (hits == 1) return a.inter ? a.v : (b.inter ? b.v : c.v);
    return Vector{middle(a.v.x, b.v.x, c.v.x), middle(a.v.y, b.v.y, c.v.y)};
  }

  Vector estimate(int c, int r, Vector left) const {
    Candidate a;
    if (c > 0) {
      a.exists = a.inter = true;
      a.v              = left;
    }
    Candidate b = final_block(c, r - 1, 0, 3);
    Candidate d = final_block(c + 1, r - 1, 0, 3);
    if (!d.exists) d = final_block(c - 1, r - 1, 3, 3);
    return median_predictor(a, b, d);
  }

  int sad(int c, int r, int p, int vx, int vy) const {
    int total = 0;
    for (int y = rectangles[p][1]; y < rectangles[p][1] + rectangles[p][3]; y++)
      for (int x = rectangles[p][0]; x < rectangles[p][0] + rectangles[p][2]; x++)
        total += std::abs(S(16 * c + x, 16 * r + y) - R(16 * c + x + vx, 16 * r + y + vy));
    return total;
  }

  static int hadamard_sum(const int block[4][4]) {
    const int h[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};
    int       total   = 0;
    for (int i = 0; i < 4; i++) {
      for (int j = 0; j < 4; j++) {
        long value = 0;
        for (int k = 0; k < 4; k++)
          for (int l = 0; l < 4; l++) value += long(h[i][k]) * block[k][l] * h[l][j];
        total += int(std::labs(value));
      }
    }
    return total;
  }

  long bilinear_cost(int c, int r, int p, Vector a, Vector q, int qp) const {
    const int ix = a.x >> 2, fx = a.x & 3, iy = a.y >> 2, fy = a.y & 3;
    long      total = 0;
    for (int by = rectangles[p][1]; by < rectangles[p][1] + rectangles[p][3]; by += 4) {
      for (int bx = rectangles[p][0]; bx < rectangles[p][0] + rectangles[p][2]; bx += 4) {
        int block[4][4];
        for (int y = 0; y < 4; y++) {
          for (int x = 0; x < 4; x++) {
            const int X = 16 * c + bx + x + ix;
            const int Y = 16 * r + by + y + iy;
            const int p16 = (4 - fx) * (4 - fy) * R(X, Y) + fx * (4 - fy) * R(X + 1, Y) +
                            (4 - fx) * fy * R(X, Y + 1) + fx * fy * R(X + 1, Y + 1);
            block[y][x] = 16 * S(16 * c + bx + x, 16 * r + by + y) - p16;
          }
        }
        total += hadamard_sum(block);
      }
    }
    return total + long(lambda_satd_table[qp]) * (golomb_bits(a.x - q.x) + golomb_bits(a.y - q.y));
  }

  void check_macroblock(const std::string &name, int c, int r) {
    const std::string where = name + " mb (" + std::to_string(c) + "," + std::to_string(r) + ") ";
    const bool        p_picture = result_.type == FrameType::P;
    const bool        refresh   = p_picture && c == refresh_column_;
    long              part_cost[9] = {};
    if (refresh) {
      const MbRecord &m = record(c, r);
      expect(!m.early_skip, where + "refresh column never early-skip");
      expect(m.type == MbType::I_16X16 || m.type == MbType::I_4X4 || m.type == MbType::I_PCM,
             where + "refresh column is intra");
    }
    if (p_picture && !refresh && !check_inter(where, c, r, part_cost)) return;
    check_intra(where, c, r, part_cost, refresh);
  }

  // chroma reference with the decoder's padding, eighth-sample bilinear of clause 8.4.2.2.2
  int chroma_prediction(int component, int x, int y, Vector v) const {
    const int width = 8 * width_mbs_, height = 8 * height_mbs_;
    const int xi = (8 * x + v.x) >> 3, yi = (8 * y + v.y) >> 3, fx = v.x & 7, fy = v.y & 7;
    auto at = [&](int i, int j) {
      return int(reference_.c(component, std::max(0, std::min(i, width - 1)), std::max(0, std::min(j, height - 1))));
    };
    return ((8 - fx) * (8 - fy) * at(xi, yi) + fx * (8 - fy) * at(xi + 1, yi) +
            (8 - fx) * fy * at(xi, yi + 1) + fx * fy * at(xi + 1, yi + 1) + 32) >> 6;
  }

  // S3 choice for an early-skip macroblock, section 7.3
  void check_early_skip(const std::string &where, int c, int r) {
    const MbRecord &m = record(c, r);
    if (m.forced) return;
    Vector          e;
    const Candidate a = final_block(c - 1, r, 3, 0);
    const Candidate b = final_block(c, r - 1, 0, 3);
    if (a.exists && b.exists && !(a.inter && a.v.x == 0 && a.v.y == 0) && !(b.inter && b.v.x == 0 && b.v.y == 0)) {
      Candidate d = final_block(c + 1, r - 1, 0, 3);
      if (!d.exists) d = final_block(c - 1, r - 1, 3, 3);
      e = median_predictor(a, b, d);
    }
    int sad_luma = 0, sad_chroma[2] = {0, 0};
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++)
        sad_luma += std::abs(S(16 * c + x, 16 * r + y) -
                             luma_sample_qpel(reference_.luma.data(), reference_.stride, 16 * width_mbs_,
                                              16 * height_mbs_, 4 * (16 * c + x) + e.x, 4 * (16 * r + y) + e.y));
    for (int component = 0; component < 2; component++)
      for (int y = 0; y < 8; y++)
        for (int x = 0; x < 8; x++)
          sad_chroma[component] += std::abs(Sc(component, 8 * c + x, 8 * r + y) -
                                            chroma_prediction(component, 8 * c + x, 8 * r + y, e));
    const bool skip = sad_luma < job_.skip_threshold && sad_chroma[0] < job_.skip_threshold_chroma &&
                      sad_chroma[1] < job_.skip_threshold_chroma;
    bool same_vector = true;
    for (int k = 0; k < 16; k++) same_vector &= m.mv_x[k] == e.x && m.mv_y[k] == e.y;
    if (skip) {
      expect(m.type == MbType::P_SKIP && same_vector, where + "early skip coded as P_Skip");
    } else {
      expect(m.type == MbType::I_PCM || ((m.type == MbType::P_16X16 || m.type == MbType::P_SKIP) && same_vector),
             where + "early skip coded at the exact skip vector");
    }
  }

  // S1 and S2 inter results; false for an early-skip macroblock
  bool check_inter(const std::string &where, int c, int r, long part_cost[9]) {
    const MbRecord &m       = record(c, r);
    const int       qp      = m.rate_qp;
    const int       range_x = options_.search_range_x;

    // S1
    const Vector left = c > 0 ? Vector{record(c - 1, r).integer_x[0], record(c - 1, r).integer_y[0]} : Vector{};
    const Vector p    = estimate(c, r, left);
    Vector       s;
    const Candidate b = final_block(c, r - 1, 0, 3);
    if (c > 0 && b.exists && !(left.x == 0 && left.y == 0) && !(b.inter && b.v.x == 0 && b.v.y == 0)) s = p;
    expect(m.skip_vector_x == s.x && m.skip_vector_y == s.y, where + "speculative skip vector");
    const int isx = (s.x + 2) >> 2, isy = (s.y + 2) >> 2;
    // column refresh: no early skip and no candidate right of the limit
    const bool restricted = c < refresh_column_;
    const int  limit      = 16 * (refresh_column_ - c) - 23;
    auto       left_out   = [&](int vx) { return restricted && vx > limit; };
    const bool early =
        !restricted && job_.skip_threshold != 0 && sad(c, r, 0, isx, isy) < job_.skip_threshold;
    expect(m.early_skip == early, where + "early skip");
    if (early) {
      check_early_skip(where, c, r);
      return false;
    }

    // coarse search on decimated pictures
    auto decimated_ref = [&](int X, int Y) {
      X = std::max(0, std::min(X, 4 * width_mbs_ - 1));
      Y = std::max(0, std::min(Y, 4 * height_mbs_ - 1));
      int total = 0;
      for (int j = 0; j < 4; j++)
        for (int i = 0; i < 4; i++) total += reference_.y(4 * X + i, 4 * Y + j);
      return (total + 8) >> 4;
    };
    int ds[4][4];
    for (int j = 0; j < 4; j++) {
      for (int i = 0; i < 4; i++) {
        int total = 0;
        for (int b2 = 0; b2 < 4; b2++)
          for (int a2 = 0; a2 < 4; a2++) total += S(16 * c + 4 * i + a2, 16 * r + 4 * j + b2);
        ds[j][i] = (total + 8) >> 4;
      }
    }
    long best_coarse = 0;
    int  ub = 0, vb = 0;
    bool first = true;
    for (int v = -8; v <= 8; v++) {
      for (int u = -range_x / 4; u <= range_x / 4; u++) {
        if (left_out(4 * u)) continue;
        long cost = 0;
        for (int j = 0; j < 4; j++)
          for (int i = 0; i < 4; i++) cost += std::abs(ds[j][i] - decimated_ref(4 * c + u + i, 4 * r + v + j));
        cost = 16 * cost + long(lambda_sad_table[qp]) * (golomb_bits(16 * u - p.x) + golomb_bits(16 * v - p.y));
        if (first || cost < best_coarse) {
          best_coarse = cost;
          ub = u;
          vb = v;
          first = false;
        }
      }
    }

    // refinement
    std::vector<Vector> centres;
    const Vector raw[3] = {{(p.x + 2) >> 2, (p.y + 2) >> 2}, {0, 0}, {4 * ub, 4 * vb}};
    long   best[9];
    Vector chosen[9];
    int    chosen_sad[9] = {};
    std::fill(best, best + 9, -1L);
    for (const Vector &centre_raw : raw) {
      const Vector centre{std::max(4 - range_x, std::min(range_x - 4, centre_raw.x)),
                          std::max(-28, std::min(28, centre_raw.y))};
      bool seen = false;
      for (const Vector &earlier : centres) seen |= earlier.x == centre.x && earlier.y == centre.y;
      if (seen) continue;
      centres.push_back(centre);
      for (int j = -4; j <= 4; j++) {
        for (int i = -4; i <= 4; i++) {
          const int vx = centre.x + i, vy = centre.y + j;
          if (left_out(vx)) continue;
          for (int part = 0; part < 9; part++) {
            const int  value = sad(c, r, part, vx, vy);
            const long cost  = value + long(lambda_sad_table[qp]) * (golomb_bits(4 * vx - p.x) + golomb_bits(4 * vy - p.y));
            if (best[part] < 0 || cost < best[part]) {
              best[part]       = cost;
              chosen[part]     = Vector{4 * vx, 4 * vy};
              chosen_sad[part] = value;
            }
          }
        }
      }
      if (job_.exit_threshold != 0 && best[0] >= 0 && best[0] < job_.exit_threshold) break;
    }
    for (int part = 0; part < 9; part++) {
      expect(m.integer_x[part] == chosen[part].x && m.integer_y[part] == chosen[part].y,
             where + "integer vector of partition " + std::to_string(part));
      expect(m.integer_sad[part] == chosen_sad[part], where + "integer SAD of partition " + std::to_string(part));
    }

    // S2 fractional search
    Vector left_fractional;
    if (c > 0) {
      const MbRecord &l = record(c - 1, r);
      left_fractional   = l.early_skip ? Vector{l.skip_vector_x, l.skip_vector_y}
                                       : Vector{l.fractional_x[0], l.fractional_y[0]};
    }
    const Vector q = estimate(c, r, left_fractional);
    for (int part = 0; part < 9; part++) {
      Vector pick = chosen[part];
      long   low  = -1;
      const int reach = options_.full_fractional_search ? 3 : 0;
      for (int oy = -reach; oy <= reach; oy++) {
        for (int ox = -reach; ox <= reach; ox++) {
          const Vector a{chosen[part].x + ox, chosen[part].y + oy};
          if (std::abs(a.x) > 4 * range_x || std::abs(a.y) > 128) continue;
          const long cost = bilinear_cost(c, r, part, a, q, qp);
          if (low < 0 || cost < low) {
            low  = cost;
            pick = a;
          }
        }
      }
      part_cost[part] = low;
      expect(m.fractional_x[part] == pick.x && m.fractional_y[part] == pick.y,
             where + "fractional vector of partition " + std::to_string(part));
      expect(m.fractional_cost[part] == low, where + "fractional cost of partition " + std::to_string(part));
    }
    return true;
  }

  // S2 intra results and the type decision
  void check_intra(const std::string &where, int c, int r, const long part_cost[9], bool refresh) {
    const MbRecord &m         = record(c, r);
    const int       qp        = m.rate_qp;
    const bool      p_picture = result_.type == FrameType::P;

    // S2 intra 16x16 and chroma, from the unfiltered row above and the left source
    const Picture &u = result_.unfiltered;
    uint8_t top[16] = {}, side[16] = {}, corner = 0;
    for (int k = 0; k < 16; k++) {
      if (r > 0) top[k] = u.y(16 * c + k, 16 * r - 1);
      if (c > 0) side[k] = uint8_t(S(16 * c - 1, 16 * r + k));
    }
    if (r > 0 && c > 0) corner = u.y(16 * c - 1, 16 * r - 1);
    int best_mode = -1, best_satd = 0;
    for (int mode = 0; mode < 4; mode++) {
      if ((mode == 0 && r == 0) || (mode == 1 && c == 0) || (mode == 3 && (r == 0 || c == 0))) continue;
      uint8_t prediction[256];
      predict_intra16x16(mode, top, side, corner, c > 0, r > 0, r > 0 && c > 0, prediction);
      int total = 0;
      for (int by = 0; by < 16; by += 4) {
        for (int bx = 0; bx < 16; bx += 4) {
          int block[4][4];
          for (int y = 0; y < 4; y++)
            for (int x = 0; x < 4; x++)
              block[y][x] = S(16 * c + bx + x, 16 * r + by + y) - prediction[16 * (by + y) + bx + x];
          total += hadamard_sum(block);
        }
      }
      if (best_mode < 0 || total < best_satd) {
        best_mode = mode;
        best_satd = total;
      }
    }
    expect(m.intra16_satd == best_satd, where + "intra 16x16 SATD");
    if (m.type == MbType::I_16X16) expect(m.intra16_mode == best_mode, where + "intra 16x16 mode");

    int best_chroma = -1, best_chroma_cost = 0;
    for (int mode = 0; mode < 4; mode++) {
      if ((mode == 1 && c == 0) || (mode == 2 && r == 0) || (mode == 3 && (r == 0 || c == 0))) continue;
      int total = 0;
      for (int component = 0; component < 2; component++) {
        uint8_t ctop[8] = {}, cside[8] = {}, ccorner = 0;
        for (int k = 0; k < 8; k++) {
          if (r > 0) ctop[k] = u.c(component, 8 * c + k, 8 * r - 1);
          if (c > 0) cside[k] = uint8_t(Sc(component, 8 * c - 1, 8 * r + k));
        }
        if (r > 0 && c > 0) ccorner = u.c(component, 8 * c - 1, 8 * r - 1);
        uint8_t prediction[64];
        predict_chroma8x8(mode, ctop, cside, ccorner, c > 0, r > 0, r > 0 && c > 0, prediction);
        for (int by = 0; by < 8; by += 4) {
          for (int bx = 0; bx < 8; bx += 4) {
            int block[4][4];
            for (int y = 0; y < 4; y++)
              for (int x = 0; x < 4; x++)
                block[y][x] = Sc(component, 8 * c + bx + x, 8 * r + by + y) - prediction[8 * (by + y) + bx + x];
            total += hadamard_sum(block);
          }
        }
      }
      if (best_chroma < 0 || total < best_chroma_cost) {
        best_chroma      = mode;
        best_chroma_cost = total;
      }
    }
    expect(m.chroma_cost == best_chroma_cost, where + "chroma cost");
    if (m.type == MbType::I_16X16) expect(m.chroma_mode == best_chroma, where + "chroma mode");

    // intra 4x4 search in coding order with its own closed loop
    long intra4_total = 0;
    if (options_.intra4x4_search) {
      uint8_t local[16][16] = {};
      int     modes[16]     = {};
      const int qp4         = qp;
      for (int index = 0; index < 16; index++) {
        const int bx = (index & 1) + 2 * ((index >> 2) & 1);
        const int by = ((index >> 1) & 1) + 2 * (index >> 3);
        const int x0 = 4 * bx, y0 = 4 * by;
        auto coding_index = [](int x, int y) { return (x & 1) + ((y & 1) << 1) + ((x >> 1) << 2) + ((y >> 1) << 3); };
        const bool has_left  = x0 > 0 || c > 0;
        const bool has_top   = y0 > 0 || r > 0;
        const bool has_corner = (x0 > 0 && y0 > 0) || (x0 == 0 && y0 > 0 && c > 0) ||
                                (y0 == 0 && x0 > 0 && r > 0) || (x0 == 0 && y0 == 0 && r > 0 && c > 0);
        bool has_right;
        if (y0 == 0) {
          has_right = x0 + 4 > 15 ? (r > 0 && c + 1 < width_mbs_) : r > 0;
        } else {
          has_right = x0 + 4 <= 15 && coding_index(bx + 1, by - 1) < index;
        }
        auto fetch = [&](int x, int y) -> uint8_t {
          if (y < 0) return result_.unfiltered.y(16 * c + x, 16 * r + y);
          if (x < 0) return uint8_t(S(16 * c + x, 16 * r + y));
          return local[y][x];
        };
        uint8_t above[8] = {}, beside[4] = {}, corner4 = 0;
        for (int k = 0; k < 4; k++) {
          if (has_top) above[k] = fetch(x0 + k, y0 - 1);
          if (has_right) above[4 + k] = fetch(x0 + 4 + k, y0 - 1);
          if (has_left) beside[k] = fetch(x0 - 1, y0 + k);
        }
        if (has_corner) corner4 = fetch(x0 - 1, y0 - 1);

        int predicted = 2;
        if (!((bx == 0 && c == 0) || (by == 0 && r == 0))) {
          int mode_a = 2, mode_b = 2;
          if (bx > 0) {
            mode_a = modes[4 * by + bx - 1];
          } else {
            const MbRecord &l = record(c - 1, r);
            if (!l.early_skip) mode_a = l.intra4_modes[4 * by + 3];
          }
          if (by > 0) {
            mode_b = modes[4 * (by - 1) + bx];
          } else if (record(c, r - 1).type == MbType::I_4X4) {
            mode_b = record(c, r - 1).intra4_modes[12 + bx];
          }
          predicted = std::min(mode_a, mode_b);
        }

        long    lowest = -1;
        uint8_t kept[16];
        for (int mode = 0; mode < 9; mode++) {
          const bool unrefreshed = refresh && index == 5 && r > 0 && c + 1 < width_mbs_;
          const bool usable = mode == 2 || (mode == 0 && has_top) ||
                              ((mode == 3 || mode == 7) && has_top && !unrefreshed) ||
                              ((mode == 1 || mode == 8) && has_left) ||
                              ((mode == 4 || mode == 5 || mode == 6) && has_top && has_left && has_corner);
          if (!usable) continue;
          uint8_t prediction[16];
          predict_intra4x4(mode, above, beside, corner4, has_left, has_top, has_right, has_corner, prediction);
          int block[4][4];
          for (int y = 0; y < 4; y++)
            for (int x = 0; x < 4; x++) block[y][x] = S(16 * c + x0 + x, 16 * r + y0 + y) - prediction[4 * y + x];
          const long cost = 16L * hadamard_sum(block) + lambda_satd_table[qp4] * (mode == predicted ? 1 : 4);
          if (lowest < 0 || cost < lowest) {
            lowest               = cost;
            modes[4 * by + bx]   = mode;
            std::copy(prediction, prediction + 16, kept);
          }
        }
        intra4_total += lowest;

        int32_t residual[16], coefficients[16], levels[16], scaled[16];
        for (int k = 0; k < 16; k++) residual[k] = S(16 * c + x0 + (k & 3), 16 * r + y0 + (k >> 2)) - kept[k];
        forward_core_4x4(residual, coefficients);
        for (int k = 0; k < 16; k++) levels[k] = clip_level_cavlc(quantize_ac(coefficients[k], qp4, k, true));
        dequant_4x4(levels, qp4, false, scaled);
        inverse_core_4x4(scaled, residual);
        for (int k = 0; k < 16; k++)
          local[y0 + (k >> 2)][x0 + (k & 3)] = uint8_t(std::max(0, std::min(255, kept[k] + residual[k])));
      }
      for (int k = 0; k < 16; k++) expect(m.intra4_modes[k] == modes[k], where + "intra 4x4 mode of block " + std::to_string(k));
      expect(m.intra4_cost == intra4_total, where + "intra 4x4 cost");
    }

    // decision of section 7.1, then skip by zero residual and I_PCM
    if (m.forced) return;
    const long lambda   = lambda_satd_table[qp];
    const long costs[6] = {part_cost[0] + lambda, part_cost[1] + part_cost[2] + 3 * lambda,
                           part_cost[3] + part_cost[4] + 3 * lambda,
                           part_cost[5] + part_cost[6] + part_cost[7] + part_cost[8] + 7 * lambda,
                           16L * best_satd + (p_picture ? 7 : 5) * lambda,
                           intra4_total + (p_picture ? 5 : 1) * lambda};
    const MbType kinds[6] = {MbType::P_16X16, MbType::P_16X8, MbType::P_8X16, MbType::P_8X8,
                             MbType::I_16X16, MbType::I_4X4};
    const int first = p_picture && !refresh ? 0 : 4;
    const int last  = options_.intra4x4_search ? 6 : 5;
    int       pick  = first;
    for (int k = first + 1; k < last; k++)
      if (costs[k] < costs[pick]) pick = k;
    bool consistent = m.type == kinds[pick];
    if (m.type == MbType::P_SKIP) consistent = kinds[pick] == MbType::P_16X16;
    if (m.type == MbType::I_PCM) consistent = m.syntax_bits > job_.ipcm_limit;
    expect(consistent, where + "macroblock type");
  }

  const JobConfig    &job_;
  const BuildOptions &options_;
  const Picture      &source_;
  const Picture      &reference_;
  const FrameResult  &result_;
  int                 refresh_column_;
  int                 width_mbs_;
  int                 height_mbs_;
};

// -----------------------------------------------------------------------------
// Sequences
// -----------------------------------------------------------------------------
void make_picture(Picture &picture, int frame, unsigned seed, double speed) {
  std::mt19937 rng(seed);
  const double phase_x = (rng() % 100) / 10.0, phase_y = (rng() % 100) / 10.0;
  for (int y = 0; y < picture.height; y++)
    for (int x = 0; x < picture.width; x++)
      picture.y(x, y) = uint8_t(std::lround(128 + 60 * std::sin((x + speed * frame) * 0.13 + phase_x) *
                                                      std::cos((y - 0.5 * speed * frame) * 0.09 + phase_y) +
                                            ((x * 5 + y * 11 + frame * 3) & 7)));
  for (int y = 0; y < picture.height / 2; y++) {
    for (int x = 0; x < picture.width / 2; x++) {
      picture.c(0, x, y) = uint8_t(128 + 30 * std::sin((2 * x + speed * frame) * 0.05));
      picture.c(1, x, y) = uint8_t(128 + 30 * std::cos((2 * y + speed * frame) * 0.07));
    }
  }
}

// Frame-level rate control of the encoder specification, from the picture sizes
class RateCheck {
 public:
  explicit RateCheck(const JobConfig &job)
      : job_(job), qp_p_(job.qp_p), rate_(job.rc_bitrate), fps_(job.frame_rate),
        cpb_(job.rc_cpb_size) {}

  int frame_qp(bool idr) {
    if (job_.rc_mode == 0) return idr ? job_.qp_i : job_.qp_p;
    const long long error = (level_ - ((fps_ * cpb_) >> 1)) >> 3;
    int             raise = 0;
    if (job_.rc_mode == 1) {
      const long long limit = rate_ >> 6;
      target_               = (rate_ - std::max(-limit, std::min(limit, error))) * (idr ? 4 : 1);
      const long long ideal = target_;
      if ((long long)(history_.size()) == fps_ - 1) {
        long long window = 0;
        for (long long size : history_) window += size;
        target_ = std::min(target_, fps_ * (rate_ + (rate_ >> 5) - window));
      }
      target_ = std::max(rate_ >> 2, target_);
      while (idr && raise < 54 && (target_ << (raise / 6)) < ideal) raise += 6;
    } else {
      target_ = std::max(rate_ >> 2, std::min(2 * rate_, rate_ - error)) * (idr ? 4 : 1);
    }
    return idr ? std::max(job_.qp_min, std::min(job_.qp_max, qp_p_ - 2 + raise)) : qp_p_;
  }

  // returns the expected filler bytes
  long long update(bool idr, long long bytes_without_filler, int skipped, int macroblocks) {
    if (job_.rc_mode == 0) return 0;
    const long long b      = 8 * bytes_without_filler;
    long long       filler = 0;
    const bool      full   = (long long)(history_.size()) == fps_ - 1;
    long long       window = 0;
    for (long long size : history_) window += size;
    if (job_.rc_mode == 1) {
      // smallest multiple of 8 that keeps the level and the window up, then no more than
      // the CPB holds
      long long g = 0;
      while (level_ + fps_ * (b + g) - rate_ < 0 || (full && window + b + g < rate_ - (rate_ >> 5))) g += 8;
      if (g != 0 && g < 56) g = 56;
      while (g > 0 && level_ + fps_ * (b + g) - rate_ > fps_ * cpb_) g -= 8;
      if (g < 56) g = 0;
      filler = g;
      level_ = level_ + fps_ * (b + g) - rate_;
    } else {
      level_ = std::max(0LL, level_ + fps_ * b - rate_);
    }
    if (!idr) {
      const long long x = 64 * fps_ * b;
      int step = 0;
      if (x >= 102 * target_) step = 3;
      else if (x >= 81 * target_) step = 2;
      else if (x >= 72 * target_) step = 1;
      else if (x <= 40 * target_) step = -3;
      else if (x <= 51 * target_) step = -2;
      else if (x <= 57 * target_) step = -1;
      if (2 * skipped > macroblocks) step = std::max(step, 0);
      qp_p_ = std::max(job_.qp_min, std::min(job_.qp_max, qp_p_ + step));
    }
    if (job_.rc_mode == 1) {
      history_.push_back(b + filler);
      if ((long long)(history_.size()) > fps_ - 1) history_.erase(history_.begin());
    }
    return filler / 8;
  }

 private:
  JobConfig              job_;
  int                    qp_p_;
  long long              rate_;
  long long              fps_;
  long long              cpb_;
  long long              level_  = 0;
  long long              target_ = 0;
  std::vector<long long> history_;
};

void run_sequence(const std::string &name, int width, int height, int frames, unsigned seed,
                  double speed, JobConfig job, BuildOptions options) {
  job.width  = width;
  job.height = height;
  Encoder   encoder(options);
  Picture   reference;
  RateCheck rate(job);
  int       qp_low = 51, qp_high = 0, forced = 0;
  long      filler_total = 0;
  int       p_count      = 0;
  for (int frame = 0; frame < frames; frame++) {
    Picture source;
    source.allocate(width, height, width + 16);
    make_picture(source, frame, seed, speed);
    FrameResult result = encoder.encode(job, source, frame == 0 ? nullptr : &reference);
    const bool  idr    = result.type == FrameType::IDR;
    expect(result.qp == rate.frame_qp(idr), name + " frame " + std::to_string(frame) + " frame QP");
    int skipped = 0;
    for (const MbRecord &record : result.macroblocks) skipped += record.type == MbType::P_SKIP;
    const long long filler = rate.update(idr, (long long)(result.bytes.size()) - result.filler_bytes, skipped,
                                         int(result.macroblocks.size()));
    expect(result.filler_bytes == filler, name + " frame " + std::to_string(frame) + " filler " +
                                              std::to_string(result.filler_bytes) + " expected " +
                                              std::to_string(filler));
    filler_total += result.filler_bytes;
    for (const MbRecord &record : result.macroblocks) {
      qp_low  = std::min(qp_low, record.qp);
      qp_high = std::max(qp_high, record.qp);
      forced += record.forced;
    }
    p_count              = idr ? 0 : p_count + 1;
    const int refresh    = (job.refresh_enable && !idr) ? (p_count - 1) % ((width + 15) / 16) : -1;
    PictureCheck check(job, options, source, reference, result, refresh);
    check.run(name + " frame " + std::to_string(frame));
    reference = result.recon;
  }
  std::printf("  %s: %d frames, QP %d..%d, filler %ld bytes, forced %d\n", name.c_str(), frames, qp_low,
              qp_high, filler_total, forced);
}

}  // namespace

int main() {
  JobConfig    job;
  BuildOptions options;
  run_sequence("default", 96, 64, 4, 1, 1.5, job, options);

  JobConfig low = job;
  low.qp_i = low.qp_p = 12;
  low.exit_threshold   = 200;
  run_sequence("exit", 80, 48, 3, 2, 3.25, low, options);

  BuildOptions narrow;
  narrow.search_range_x         = 32;
  narrow.full_fractional_search = false;
  JobConfig no_skip             = job;
  no_skip.skip_threshold        = 0;
  no_skip.qp_p                  = 36;
  run_sequence("narrow", 100, 70, 3, 3, -2.75, no_skip, narrow);

  JobConfig vbr = job;
  vbr.rc_mode     = 2;
  vbr.frame_rate  = 10;
  vbr.rc_bitrate  = 300000;
  vbr.rc_cpb_size = 300000;
  vbr.mb_qp_bound = 4;
  run_sequence("vbr", 128, 64, 4, 4, 2.0, vbr, options);

  JobConfig cbr   = job;
  cbr.rc_mode     = 1;
  cbr.frame_rate  = 4;
  cbr.rc_bitrate  = 160000;
  cbr.rc_cpb_size = 200000;
  cbr.idr_period  = 6;
  run_sequence("cbr", 96, 64, 14, 7, 1.25, cbr, options);
  JobConfig still = cbr;
  still.rc_bitrate = 90000;
  run_sequence("cbr_still", 64, 48, 10, 8, 0.0, still, options);

  BuildOptions intra4;
  intra4.intra4x4_search = true;
  JobConfig fine         = job;
  fine.qp_i              = 22;
  fine.qp_p              = 24;
  run_sequence("intra4", 80, 48, 3, 5, 1.0, fine, intra4);
  JobConfig coarse      = job;
  coarse.qp_i           = 38;
  coarse.qp_p           = 40;
  coarse.idr_period     = 3;
  coarse.refresh_enable = true;
  run_sequence("intra4_coarse_refresh", 64, 64, 5, 6, 4.5, coarse, intra4);

  if (failures == 0) {
    std::printf("PASS model_search (%d checks)\n", checks);
    return 0;
  }
  std::printf("FAIL model_search %d of %d checks\n", failures, checks);
  return 1;
}
