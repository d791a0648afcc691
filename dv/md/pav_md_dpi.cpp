// -----------------------------------------------------------------------------
// pav_md_dpi.cpp
// Expected mode decision results from the reference model
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdlib>
#include <random>
#include <vector>

#include "pav_frame.h"

using pav_model::MbType;
using pav_model::detail::lambda_satd;
using pav_model::detail::Mv;
using pav_model::detail::Neighbour;
using pav_model::detail::predict_mv;

namespace {

// -----------------------------------------------------------------------------
// Final state of the macroblocks decided so far
// -----------------------------------------------------------------------------
struct FinalMb {
  bool intra = false;
  Mv   mv[16];  // 4x4 blocks in raster order
};

struct PictureState {
  int                  width_mbs  = 0;
  int                  height_mbs = 0;
  std::vector<FinalMb> mbs;
};

PictureState picture;

Neighbour final_block(int mb_x, int mb_y, int block_x, int block_y) {
  Neighbour result;
  if (mb_x < 0 || mb_x >= picture.width_mbs || mb_y < 0) return result;
  const FinalMb &state = picture.mbs[size_t(mb_y) * picture.width_mbs + mb_x];
  result.available     = true;
  if (state.intra) return result;
  result.ref = 0;
  result.mv  = state.mv[4 * block_y + block_x];
  return result;
}

// -----------------------------------------------------------------------------
// S1: estimated predictor and speculative skip vector
// -----------------------------------------------------------------------------
Mv estimated_predictor(int mb_x, int mb_y, Mv left) {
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

Mv speculative_skip(int mb_x, int mb_y, Mv left) {
  const Neighbour b = final_block(mb_x, mb_y - 1, 0, 3);
  if (mb_x == 0 || !b.available) return Mv{};
  if (left == Mv{}) return Mv{};
  if (b.ref == 0 && b.mv == Mv{}) return Mv{};
  return estimated_predictor(mb_x, mb_y, left);
}

// -----------------------------------------------------------------------------
// S3: exact skip vector and partition predictors
// -----------------------------------------------------------------------------
Mv exact_skip(int mb_x, int mb_y) {
  const Neighbour a = final_block(mb_x - 1, mb_y, 3, 0);
  const Neighbour b = final_block(mb_x, mb_y - 1, 0, 3);
  if (!a.available || !b.available) return Mv{};
  if (a.ref == 0 && a.mv == Mv{}) return Mv{};
  if (b.ref == 0 && b.mv == Mv{}) return Mv{};
  Neighbour c = final_block(mb_x + 1, mb_y - 1, 0, 3);
  if (!c.available) c = final_block(mb_x - 1, mb_y - 1, 3, 3);
  return predict_mv(a, b, c, 0, 0);
}

Neighbour neighbour_at(int mb_x, int mb_y, int x, int y, const Mv current[16],
                       const bool decoded[16]) {
  int neighbour_x = mb_x;
  int neighbour_y = mb_y;
  if (x < 0) {
    neighbour_x--;
    x += 16;
  } else if (x > 15) {
    neighbour_x++;
    x -= 16;
  }
  if (y < 0) {
    neighbour_y--;
    y += 16;
  }
  if (neighbour_x == mb_x && neighbour_y == mb_y) {
    const int block = 4 * (y >> 2) + (x >> 2);
    Neighbour result;
    if (!decoded[block]) return result;
    result.available = true;
    result.ref       = 0;
    result.mv        = current[block];
    return result;
  }
  if (neighbour_y == mb_y && neighbour_x > mb_x) return Neighbour{};
  return final_block(neighbour_x, neighbour_y, x >> 2, y >> 2);
}

// Vector differences of the partitions in coding order, clause 8.4.1.3
int partition_differences(int mb_x, int mb_y, MbType type, const Mv *vectors, Mv mvd[4],
                          Mv mv[16]) {
  struct Layout {
    int count;
    int shape;
    int x[4];
    int y[4];
    int width;
    int height;
  };
  Layout layout;
  switch (type) {
    case MbType::P_16X8: layout = {2, 1, {0, 0}, {0, 8}, 16, 8}; break;
    case MbType::P_8X16: layout = {2, 2, {0, 8}, {0, 0}, 8, 16}; break;
    case MbType::P_8X8: layout = {4, 0, {0, 8, 0, 8}, {0, 0, 8, 8}, 8, 8}; break;
    default: layout = {1, 0, {0}, {0}, 16, 16}; break;
  }
  bool decoded[16] = {};
  for (int part = 0; part < layout.count; part++) {
    const int       x = layout.x[part];
    const int       y = layout.y[part];
    const Neighbour a = neighbour_at(mb_x, mb_y, x - 1, y, mv, decoded);
    const Neighbour b = neighbour_at(mb_x, mb_y, x, y - 1, mv, decoded);
    Neighbour       c = neighbour_at(mb_x, mb_y, x + layout.width, y - 1, mv, decoded);
    if (!c.available) c = neighbour_at(mb_x, mb_y, x - 1, y - 1, mv, decoded);
    const Mv predictor = predict_mv(a, b, c, layout.shape, part);
    mvd[part]          = Mv{vectors[part].x - predictor.x, vectors[part].y - predictor.y};
    for (int by = y / 4; by < (y + layout.height) / 4; by++) {
      for (int bx = x / 4; bx < (x + layout.width) / 4; bx++) {
        mv[4 * by + bx]      = vectors[part];
        decoded[4 * by + bx] = true;
      }
    }
  }
  return layout.count;
}

// -----------------------------------------------------------------------------
// Whole pictures coded by the model
// -----------------------------------------------------------------------------
struct Sequence {
  std::vector<pav_model::FrameResult> frames;
  std::vector<pav_model::Picture>     sources;
  std::vector<int>                    refresh_columns;  // -1 without one
  pav_model::JobConfig                job;
};

Sequence sequence;

// Smooth texture with edges and a moving square, plus noise
void draw_picture(pav_model::Picture &picture, int frame, int step_x, int step_y, int amplitude,
                  bool square_moves, std::mt19937 &generator) {
  std::uniform_int_distribution<int> noise(-amplitude, amplitude);
  const int                          shift = square_moves ? frame : 0;
  for (int y = 0; y < picture.height; y++) {
    for (int x = 0; x < picture.width; x++) {
      const int u     = x + frame * step_x;
      const int v     = y + frame * step_y;
      int       value = 96 + ((3 * u + 5 * v) & 63) + (((u >> 3) ^ (v >> 3)) & 1) * 40;
      const bool inside = x >= 8 + 5 * shift && x < 30 + 5 * shift && y >= 6 + 3 * shift &&
                          y < 26 + 3 * shift;
      if (inside) value = 220 - ((x * 7 + y * 3) & 31);
      value += noise(generator);
      picture.y(x, y) = uint8_t(value < 0 ? 0 : (value > 255 ? 255 : value));
    }
  }
  for (int y = 0; y < picture.height / 2; y++) {
    for (int x = 0; x < picture.width / 2; x++) {
      picture.c(0, x, y) = uint8_t(128 + ((x + frame * step_x / 2) & 15) - 8 + noise(generator));
      picture.c(1, x, y) = uint8_t(120 + ((y + frame) & 7) + noise(generator));
    }
  }
}

uint8_t source_luma(const pav_model::Picture &source, int x, int y) {
  return source.y(std::min(x, source.width - 1), std::min(y, source.height - 1));
}

uint8_t source_chroma(const pav_model::Picture &source, int component, int x, int y) {
  return source.c(component, std::min(x, source.width / 2 - 1), std::min(y, source.height / 2 - 1));
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI-C entry points
// -----------------------------------------------------------------------------
extern "C" {

void md_model_frame(int width_mbs, int height_mbs) {
  picture.width_mbs  = width_mbs;
  picture.height_mbs = height_mbs;
  picture.mbs.assign(size_t(width_mbs) * height_mbs, FinalMb{});
}

// Top neighbours B and C (D in place of a missing C) of the estimated predictor:
// available, reference index 0, vector x and y for each
void md_model_top_neighbours(int mb_x, int mb_y, int *fields) {
  const Neighbour b = final_block(mb_x, mb_y - 1, 0, 3);
  Neighbour       c = final_block(mb_x + 1, mb_y - 1, 0, 3);
  if (!c.available) c = final_block(mb_x - 1, mb_y - 1, 3, 3);
  const Neighbour pair[2] = {b, c};
  for (int k = 0; k < 2; k++) {
    fields[4 * k]     = pair[k].available;
    fields[4 * k + 1] = pair[k].ref == 0;
    fields[4 * k + 2] = pair[k].ref == 0 ? pair[k].mv.x : 0;
    fields[4 * k + 3] = pair[k].ref == 0 ? pair[k].mv.y : 0;
  }
}

void md_model_skip(int mb_x, int mb_y, int left_x, int left_y, int *skip_x, int *skip_y,
                   int *predictor_x, int *predictor_y) {
  const Mv left      = mb_x > 0 ? Mv{left_x, left_y} : Mv{};
  const Mv predictor = estimated_predictor(mb_x, mb_y, left);
  const Mv skip      = speculative_skip(mb_x, mb_y, left);
  *skip_x            = skip.x;
  *skip_y            = skip.y;
  *predictor_x       = predictor.x;
  *predictor_y       = predictor.y;
}

// The first decision of S3, as in the model's macroblock coder: the type by the
// costs of the decision table, or the P_Skip candidate of an early-skip or
// forced macroblock at the exact skip vector. A forced macroblock that must be
// intra (IDR picture or refresh column), or one left of the refresh column
// whose skip vector is past the limit, is intra 16x16 with every level 0 and
// sets forced_intra16. type follows the enumeration MbType.
void md_model_decide(int mb_x, int mb_y, int p_picture, int early_skip, int force_intra,
                     int forced, int refresh_column, int *forced_intra16, int qp,
                     const int *fractional_x, const int *fractional_y, const int *type_costs,
                     int intra16_satd, int intra4_cost, int *type, int *quadrant_x,
                     int *quadrant_y, int *mvd_x,
                     int *mvd_y, int *predictor_x, int *predictor_y, int *skip_x, int *skip_y) {
  const long lambda = lambda_satd[qp];
  const Mv   skip   = p_picture ? exact_skip(mb_x, mb_y) : Mv{};
  MbType     chosen = MbType::I_16X16;
  Mv         vectors[4];

  // Intra costs of the decision table, I_NxN after I_16x16
  const long intra16 = 16L * intra16_satd + lambda * (p_picture ? 7 : 5);
  const long intra4  = long(intra4_cost) + lambda * (p_picture ? 5 : 1);

  // A forced macroblock left of the refresh column with its skip vector past
  // the limit is forced intra 16x16
  const bool restricted = refresh_column >= 0 && mb_x < refresh_column;
  const bool fallback =
      restricted && skip.x > pav_model::refresh_vector_limit(refresh_column, mb_x);

  *forced_intra16 = forced && (!p_picture || force_intra || fallback);
  if (*forced_intra16) {
    chosen = MbType::I_16X16;
  } else if (!p_picture || force_intra) {
    chosen = intra4 < intra16 ? MbType::I_4X4 : MbType::I_16X16;
  } else if (early_skip || forced) {
    chosen     = MbType::P_SKIP;
    vectors[0] = skip;
  } else {
    const long   costs[6] = {type_costs[0] + lambda * 1, type_costs[1] + lambda * 3,
                              type_costs[2] + lambda * 3, type_costs[3] + lambda * 7,
                              intra16, intra4};
    const MbType types[6] = {MbType::P_16X16, MbType::P_16X8, MbType::P_8X16, MbType::P_8X8,
                             MbType::I_16X16, MbType::I_4X4};
    int          best     = 0;
    for (int k = 1; k < 6; k++)
      if (costs[k] < costs[best]) best = k;
    chosen = types[best];
    switch (chosen) {
      case MbType::P_16X16: vectors[0] = Mv{fractional_x[0], fractional_y[0]}; break;
      case MbType::P_16X8:
        vectors[0] = Mv{fractional_x[1], fractional_y[1]};
        vectors[1] = Mv{fractional_x[2], fractional_y[2]};
        break;
      case MbType::P_8X16:
        vectors[0] = Mv{fractional_x[3], fractional_y[3]};
        vectors[1] = Mv{fractional_x[4], fractional_y[4]};
        break;
      case MbType::P_8X8:
        for (int k = 0; k < 4; k++) vectors[k] = Mv{fractional_x[5 + k], fractional_y[5 + k]};
        break;
      default: break;
    }
  }

  Mv mvd[4];
  Mv mv[16];
  const bool intra = chosen == MbType::I_16X16 || chosen == MbType::I_4X4;
  if (!intra) partition_differences(mb_x, mb_y, chosen, vectors, mvd, mv);
  *type = int(chosen);
  for (int quadrant = 0; quadrant < 4; quadrant++) {
    const Mv &block     = mv[8 * (quadrant >> 1) + 2 * (quadrant & 1)];
    quadrant_x[quadrant] = block.x;
    quadrant_y[quadrant] = block.y;
    mvd_x[quadrant]      = mvd[quadrant].x;
    mvd_y[quadrant]      = mvd[quadrant].y;
  }
  *predictor_x = intra ? 0 : vectors[0].x - mvd[0].x;
  *predictor_y = intra ? 0 : vectors[0].y - mvd[0].y;
  *skip_x      = skip.x;
  *skip_y      = skip.y;
}

// Final vectors per 8x8 quadrant in raster order
void md_model_commit(int mb_x, int mb_y, int intra, const int *quadrant_x,
                     const int *quadrant_y) {
  FinalMb &state = picture.mbs[size_t(mb_y) * picture.width_mbs + mb_x];
  state.intra    = intra != 0;
  for (int block = 0; block < 16; block++) {
    const int quadrant = 2 * ((block >> 2) >> 1) + ((block & 3) >> 1);
    state.mv[block]    = intra ? Mv{} : Mv{quadrant_x[quadrant], quadrant_y[quadrant]};
  }
}

// Codes an IDR picture and then P pictures of a synthetic sequence
void md_picture_encode(int seed, int width, int height, int frames, int search_range_x,
                       int qp_i, int qp_p, int skip_threshold, int skip_threshold_chroma,
                       int ipcm_limit, int tight_rate) {
  std::mt19937              generator{uint32_t(seed)};
  pav_model::BuildOptions   options;
  options.search_range_x  = search_range_x;
  options.intra4x4_search = true;
  pav_model::Encoder        encoder(options);
  pav_model::JobConfig      job;
  job.width                 = width;
  job.height                = height;
  job.qp_i                  = qp_i;
  job.qp_p                  = qp_p;
  job.skip_threshold        = skip_threshold;
  job.skip_threshold_chroma = skip_threshold_chroma;
  job.ipcm_limit            = ipcm_limit;
  // CBR with a CPB far too small for the scene, so that rate control forces
  // macroblocks in the IDR picture, in P pictures and in the refresh column
  if (tight_rate) {
    job.rc_mode        = 1;
    job.frame_rate     = 30;
    job.rc_bitrate     = 60000;
    job.rc_cpb_size    = 3000;
    job.refresh_enable = true;
  }
  sequence                  = Sequence{};
  sequence.job              = job;
  // A still scene, a pan, or a pan with a moving square
  const int motion          = int(generator() % 3);
  const int step_x          = motion == 0 ? 0 : int(generator() % 7) - 3;
  const int step_y          = motion == 0 ? 0 : int(generator() % 5) - 2;
  const int amplitude       = int(generator() % 4);
  for (int frame = 0; frame < frames; frame++) {
    pav_model::Picture source;
    source.allocate(width, height, (width + 63) & ~63);
    draw_picture(source, frame, step_x, step_y, amplitude, motion == 2, generator);
    const pav_model::Picture *reference = frame > 0 ? &sequence.frames.back().recon : nullptr;
    sequence.frames.push_back(encoder.encode(job, source, reference));
    sequence.sources.push_back(source);
    // the column of the j-th P picture after the IDR picture is (j - 1) mod W
    const int width_mbs = (width + 15) / 16;
    sequence.refresh_columns.push_back(tight_rate && frame > 0 ? (frame - 1) % width_mbs : -1);
  }
}

// One macroblock record: 0 type, 1 early_skip, 2 skip x, 3 skip y, 4 rate QP,
// 5 syntax bits, 6 intra16 mode, 7 intra16 SATD, 8 chroma mode, 9..17 integer x,
// 18..26 integer y, 27..35 fractional x, 36..44 fractional y, 45..53 fractional
// cost, 54..69 final x per 4x4 block, 70..85 final y, 86 P picture, 87 J_I4,
// 88..103 intra 4x4 search modes in raster order, 104 refresh column,
// 105 forced by rate control, 106 refresh column of the picture or -1
void md_picture_mb(int frame, int index, int *record) {
  const pav_model::FrameResult &result = sequence.frames[size_t(frame)];
  const pav_model::MbRecord    &mb     = result.macroblocks[size_t(index)];
  record[0]                            = int(mb.type);
  record[1]                            = mb.early_skip;
  record[2]                            = mb.skip_vector_x;
  record[3]                            = mb.skip_vector_y;
  record[4]                            = mb.rate_qp;
  record[5]                            = mb.syntax_bits;
  record[6]                            = mb.intra16_mode;
  record[7]                            = mb.intra16_satd;
  record[8]                            = mb.chroma_mode;
  for (int part = 0; part < 9; part++) {
    record[9 + part]  = mb.integer_x[part];
    record[18 + part] = mb.integer_y[part];
    record[27 + part] = mb.fractional_x[part];
    record[36 + part] = mb.fractional_y[part];
    record[45 + part] = mb.fractional_cost[part];
  }
  for (int block = 0; block < 16; block++) {
    record[54 + block] = mb.mv_x[block];
    record[70 + block] = mb.mv_y[block];
  }
  record[86] = result.type == pav_model::FrameType::P;
  record[87] = int(mb.intra4_cost);
  for (int block = 0; block < 16; block++) record[88 + block] = mb.intra4_modes[block];
  const int width_mbs = (sequence.job.width + 15) / 16;
  record[104]         = index % width_mbs == sequence.refresh_columns[size_t(frame)];
  record[105]         = mb.forced;
  record[106]         = sequence.refresh_columns[size_t(frame)];
}

// SADs of the real inter prediction at a vector, as the transform reports them
void md_picture_skip_sads(int frame, int mb_x, int mb_y, int vector_x, int vector_y, int *sads) {
  const pav_model::Picture &source    = sequence.sources[size_t(frame)];
  const pav_model::Picture &reference = sequence.frames[size_t(frame) - 1].recon;
  const int                 width     = reference.width;
  const int                 height    = reference.height;
  int                       luma      = 0;
  for (int y = 0; y < 16; y++) {
    for (int x = 0; x < 16; x++) {
      const int predicted = pav_model::luma_sample_qpel(
          reference.luma.data(), reference.stride, width, height, 4 * (16 * mb_x + x) + vector_x,
          4 * (16 * mb_y + y) + vector_y);
      luma += std::abs(int(source_luma(source, 16 * mb_x + x, 16 * mb_y + y)) - predicted);
    }
  }
  sads[0] = luma;
  for (int component = 0; component < 2; component++) {
    std::vector<uint8_t> plane(size_t(width / 2) * (height / 2));
    for (int y = 0; y < height / 2; y++)
      for (int x = 0; x < width / 2; x++)
        plane[size_t(y) * (width / 2) + x] = reference.c(component, x, y);
    int chroma = 0;
    for (int y = 0; y < 8; y++) {
      for (int x = 0; x < 8; x++) {
        const int predicted = pav_model::chroma_sample_eighth(
            plane.data(), width / 2, width / 2, height / 2, 8 * (8 * mb_x + x) + vector_x,
            8 * (8 * mb_y + y) + vector_y);
        chroma += std::abs(int(source_chroma(source, component, 8 * mb_x + x, 8 * mb_y + y)) -
                           predicted);
      }
    }
    sads[1 + component] = chroma;
  }
}

}  // extern "C"
