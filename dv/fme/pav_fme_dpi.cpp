// -----------------------------------------------------------------------------
// pav_fme_dpi.cpp
// Pictures and expected fractional search results
// -----------------------------------------------------------------------------
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "pav_frame.h"
#include "pav_model.h"

namespace {

constexpr int kSlots = 8;

// Picture contents
enum Kind { kNoise = 0, kExtreme = 1, kSmooth = 2 };

pav_model::Picture   reference;
std::vector<uint8_t> sources[kSlots];
std::mt19937         generator;

int clamp(int value, int low, int high) { return value < low ? low : (value > high ? high : value); }

uint8_t draw(int kind, int x, int y) {
  switch (kind) {
    case kExtreme: return (generator() & 1) ? 255 : 0;
    case kSmooth:  return uint8_t(clamp((3 * x + 5 * y) / 2 % 256 + int(generator() % 9) - 4, 0, 255));
    default:       return uint8_t(generator() & 0xff);
  }
}

}  // namespace

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
extern "C" void fme_tb_seed(int seed) { generator.seed(uint32_t(seed)); }

extern "C" int fme_tb_random(int range) { return int(generator() % uint32_t(range)); }

extern "C" void fme_tb_picture(int width_mbs, int height_mbs, int kind) {
  reference.allocate(16 * width_mbs, 16 * height_mbs, 16 * width_mbs);
  for (int y = 0; y < reference.height; y++)
    for (int x = 0; x < reference.width; x++) reference.y(x, y) = draw(kind, x, y);
}

extern "C" void fme_tb_source(int slot, int kind) {
  sources[slot].resize(256);
  for (int k = 0; k < 256; k++) sources[slot][k] = draw(kind, k % 16, k / 16);
}

// Reference sample with the decoder's padding
extern "C" int fme_tb_reference(int x, int y) {
  return reference.y(clamp(x, 0, reference.width - 1), clamp(y, 0, reference.height - 1));
}

extern "C" int fme_tb_source_sample(int slot, int row, int column) {
  return sources[slot][16 * row + column];
}

// -----------------------------------------------------------------------------
// S2 predictor from the reference model
// -----------------------------------------------------------------------------
namespace {

pav_model::MotionNeighbour neighbour(int available, int ref0, int x, int y) {
  pav_model::MotionNeighbour result;
  result.available = available != 0;
  result.ref       = ref0 != 0 ? 0 : -1;
  result.x         = ref0 != 0 ? x : 0;
  result.y         = ref0 != 0 ? y : 0;
  return result;
}

}  // namespace

extern "C" void fme_tb_predictor(int left_available, int left_x, int left_y, int top_available,
                                 int top_ref0, int top_x, int top_y, int corner_available,
                                 int corner_ref0, int corner_x, int corner_y, int *predictor_x,
                                 int *predictor_y) {
  pav_model::predict_motion_vector(neighbour(left_available, left_available, left_x, left_y),
                                   neighbour(top_available, top_ref0, top_x, top_y),
                                   neighbour(corner_available, corner_ref0, corner_x, corner_y), 0,
                                   0, *predictor_x, *predictor_y);
}

// -----------------------------------------------------------------------------
// Expected result of the full form, costs per partition type
// -----------------------------------------------------------------------------
extern "C" void fme_tb_expect(int mb_x, int mb_y, int slot, int qp, int range_x,
                              const int *vector_x, const int *vector_y, int predictor_x,
                              int predictor_y, int *best_x, int *best_y, int *costs) {
  pav_model::MacroblockSearch search;
  search.reference      = &reference;
  search.mb_x           = mb_x;
  search.mb_y           = mb_y;
  search.source         = sources[slot].data();
  search.qp             = qp;
  search.search_range_x = range_x;
  int16_t integer_x[9];
  int16_t integer_y[9];
  for (int p = 0; p < 9; p++) {
    integer_x[p] = int16_t(vector_x[p]);
    integer_y[p] = int16_t(vector_y[p]);
  }
  const pav_model::FractionalSearchResult found = pav_model::fractional_search(
      search, integer_x, integer_y, predictor_x, predictor_y, true);
  for (int p = 0; p < 9; p++) {
    best_x[p] = found.vector_x[p];
    best_y[p] = found.vector_y[p];
  }
  costs[0] = found.cost[0];
  costs[1] = found.cost[1] + found.cost[2];
  costs[2] = found.cost[3] + found.cost[4];
  costs[3] = found.cost[5] + found.cost[6] + found.cost[7] + found.cost[8];
}

// -----------------------------------------------------------------------------
// Candidate costs of the unit against the testbench's own bilinear SATD
// -----------------------------------------------------------------------------
namespace {

constexpr int kOffsets = 7;

struct CandidateRow {
  int  part;
  int  row;
  long satd[kOffsets];
  long cost[kOffsets];
  bool valid[kOffsets];
};

std::vector<CandidateRow> candidate_rows;
long                      candidates_compared = 0;
long                      candidates_skipped  = 0;

// Partition rectangles: x, y, width, height
const int kParts[9][4] = {{0, 0, 16, 16}, {0, 0, 16, 8}, {0, 8, 16, 8}, {0, 0, 8, 16}, {8, 0, 8, 16},
                          {0, 0, 8, 8},   {8, 0, 8, 8},  {0, 8, 8, 8},  {8, 8, 8, 8}};

// Unnormalised Hadamard matrix, rows in the order of the encoder specification
const int kHadamard[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};

// H E H as two matrix products, then the sum of magnitudes
long transformed_sum(const long block[4][4]) {
  long left[4][4];
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      left[i][j] = 0;
      for (int k = 0; k < 4; k++) left[i][j] += kHadamard[i][k] * block[k][j];
    }
  long sum = 0;
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      long value = 0;
      for (int k = 0; k < 4; k++) value += left[i][k] * kHadamard[k][j];
      sum += std::labs(value);
    }
  return sum;
}

// Sixteen times the SATD of the exact bilinear prediction at quarter-sample vector (ax, ay)
long scaled_satd(int mb_x, int mb_y, int slot, int part, int ax, int ay) {
  // floor division and remainder, also for negative vectors
  const int whole_x    = (ax - (((ax % 4) + 4) % 4)) / 4;
  const int whole_y    = (ay - (((ay % 4) + 4) % 4)) / 4;
  const int fraction_x = ax - 4 * whole_x;
  const int fraction_y = ay - 4 * whole_y;
  long      total      = 0;
  for (int by = kParts[part][1]; by < kParts[part][1] + kParts[part][3]; by += 4) {
    for (int bx = kParts[part][0]; bx < kParts[part][0] + kParts[part][2]; bx += 4) {
      long block[4][4];
      for (int y = 0; y < 4; y++) {
        for (int x = 0; x < 4; x++) {
          const int  px = 16 * mb_x + bx + x + whole_x;
          const int  py = 16 * mb_y + by + y + whole_y;
          const long a  = fme_tb_reference(px, py);
          const long b  = fme_tb_reference(px + 1, py);
          const long c  = fme_tb_reference(px, py + 1);
          const long d  = fme_tb_reference(px + 1, py + 1);
          const long predicted = a * (4 - fraction_x) * (4 - fraction_y) +
                                 b * fraction_x * (4 - fraction_y) +
                                 c * (4 - fraction_x) * fraction_y + d * fraction_x * fraction_y;
          block[y][x] = 16L * sources[slot][16 * (by + y) + bx + x] - predicted;
        }
      }
      total += transformed_sum(block);
    }
  }
  return total;
}

}  // namespace

extern "C" void fme_tb_candidates_clear() { candidate_rows.clear(); }

extern "C" void fme_tb_candidate_row(int part, int row, const int *satd, const int *cost,
                                     const int *valid) {
  CandidateRow record;
  record.part = part;
  record.row  = row;
  for (int k = 0; k < kOffsets; k++) {
    record.satd[k]  = satd[k];
    record.cost[k]  = cost[k];
    record.valid[k] = valid[k] != 0;
  }
  candidate_rows.push_back(record);
}

// Every row of every partition once, in order; returns the number of mismatches
extern "C" int fme_tb_check_candidates(int mb_x, int mb_y, int slot, int qp, int range_x,
                                       const int *vector_x, const int *vector_y, int predictor_x,
                                       int predictor_y) {
  int errors = 0;
  if (candidate_rows.size() != 9 * kOffsets) {
    std::printf("candidate rows: %zu, expected %d\n", candidate_rows.size(), 9 * kOffsets);
    return 1;
  }
  for (size_t index = 0; index < candidate_rows.size(); index++) {
    const CandidateRow &record = candidate_rows[index];
    const int           part   = int(index) / kOffsets;
    const int           row    = int(index) % kOffsets;
    if (record.part != part || record.row != row) {
      std::printf("candidate row %zu is partition %d row %d\n", index, record.part, record.row);
      return errors + 1;
    }
    for (int k = 0; k < kOffsets; k++) {
      const int  ax       = vector_x[part] + k - 3;
      const int  ay       = vector_y[part] + row - 3;
      const bool in_range = std::abs(ax) <= 4 * range_x && std::abs(ay) <= 4 * 32;
      if (record.valid[k] != in_range) {
        if (errors++ < 5)
          std::printf("partition %d candidate (%d,%d): range flag %d\n", part, ax, ay,
                      int(record.valid[k]));
        continue;
      }
      if (!in_range) {
        candidates_skipped++;
        continue;
      }
      const long satd = scaled_satd(mb_x, mb_y, slot, part, ax, ay);
      const long cost =
          satd + long(pav_model::detail::lambda_satd[qp]) *
                     (pav_model::se_len(ax - predictor_x) + pav_model::se_len(ay - predictor_y));
      candidates_compared++;
      if (record.satd[k] != satd || record.cost[k] != cost) {
        if (errors++ < 5)
          std::printf("partition %d candidate (%d,%d): SATD term %ld cost %ld, expected %ld %ld\n",
                      part, ax, ay, record.satd[k], record.cost[k], satd, cost);
      }
    }
  }
  return errors;
}

extern "C" void fme_tb_candidate_counts(int *compared, int *skipped) {
  *compared = int(candidates_compared);
  *skipped  = int(candidates_skipped);
}
