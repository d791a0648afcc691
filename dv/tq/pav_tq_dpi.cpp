// -----------------------------------------------------------------------------
// pav_tq_dpi.cpp
// Expected macroblock results from the reference model kernels
// -----------------------------------------------------------------------------
#include <cstdint>
#include <cstring>

#include "pav_model.h"

using namespace pav_model;

namespace {

// -----------------------------------------------------------------------------
// Layout
// -----------------------------------------------------------------------------
// Samples: 256 luma in raster order, then 64 Cb and 64 Cr. Levels: 27 words of
// 16 scan positions, word numbering as the syntax buffer.
constexpr int kLumaSamples   = 256;
constexpr int kChromaSamples = 64;
constexpr int kWordLevels    = 16;
constexpr int kWordLumaDc    = 0;
constexpr int kWordLumaAc    = 1;
constexpr int kWordCbDc      = 17;
constexpr int kWordCrDc      = 18;
constexpr int kWordCbAc      = 19;
constexpr int kWordCrAc      = 23;

// kForced is intra 16x16 forced by the frame bit limit, coded with every level 0
enum MbKind { kInter = 0, kIntra16 = 1, kPcm = 2, kSkip = 3, kIntra4 = 4, kForced = 5 };

int coding_index(int block_x, int block_y) {
  return 8 * (block_y >> 1) + 4 * (block_x >> 1) + 2 * (block_y & 1) + (block_x & 1);
}

uint8_t clip_pixel(int value) { return uint8_t(value < 0 ? 0 : (value > 255 ? 255 : value)); }

int32_t finish_level(int32_t level, bool clip) { return clip ? clip_level_cavlc(level) : level; }

// One plane of size (4 * blocks_x) square: luma 16, chroma 8
struct Plane {
  const uint8_t *source;
  const uint8_t *prediction;
  uint8_t       *recon;
  int            size;
};

void load_block(const Plane &plane, int block_x, int block_y, int32_t residual[16]) {
  for (int row = 0; row < 4; row++) {
    for (int col = 0; col < 4; col++) {
      const int index        = (4 * block_y + row) * plane.size + 4 * block_x + col;
      residual[4 * row + col] = int32_t(plane.source[index]) - int32_t(plane.prediction[index]);
    }
  }
}

void store_block(const Plane &plane, int block_x, int block_y, const int32_t scaled[16]) {
  int32_t residual[16];
  inverse_core_4x4(scaled, residual);
  for (int row = 0; row < 4; row++) {
    for (int col = 0; col < 4; col++) {
      const int index    = (4 * block_y + row) * plane.size + 4 * block_x + col;
      plane.recon[index] = clip_pixel(int(plane.prediction[index]) + residual[4 * row + col]);
    }
  }
}

// -----------------------------------------------------------------------------
// Chroma component, DC path for every coded macroblock type
// -----------------------------------------------------------------------------
void code_chroma(const Plane &plane, int qpc, bool intra, bool clip, bool zero_levels,
                 int32_t *dc_word, int32_t *ac_words) {
  int32_t dc_coef[4];
  int32_t ac_level[4][16];
  for (int block = 0; block < 4; block++) {
    int32_t residual[16];
    int32_t coef[16];
    load_block(plane, block & 1, block >> 1, residual);
    forward_core_4x4(residual, coef);
    dc_coef[block]     = coef[0];
    ac_level[block][0] = 0;
    for (int k = 1; k < 16; k++) ac_level[block][k] = finish_level(quantize_ac(coef[k], qpc, k, intra), clip);
    if (zero_levels)
      for (auto &level : ac_level[block]) level = 0;
  }

  int32_t transformed[4];
  int32_t dc_level[4];
  int32_t dc_scaled[4];
  forward_hadamard_2x2(dc_coef, transformed);
  for (int k = 0; k < 4; k++) dc_level[k] = finish_level(quantize_chroma_dc(transformed[k], qpc, intra), clip);
  if (zero_levels)
    for (auto &level : dc_level) level = 0;
  dequant_chroma_dc(dc_level, qpc, dc_scaled);

  for (int k = 0; k < 4; k++) dc_word[k] = dc_level[k];
  for (int block = 0; block < 4; block++) {
    int32_t scaled[16];
    dequant_4x4(ac_level[block], qpc, true, scaled);
    scaled[0] = dc_scaled[block];
    store_block(plane, block & 1, block >> 1, scaled);
    for (int scan = 1; scan < 16; scan++) ac_words[block * kWordLevels + scan] = ac_level[block][zigzag_4x4[scan]];
  }
}

// -----------------------------------------------------------------------------
// CAVLC neighbour counts of the picture, clause 9.2.1
// -----------------------------------------------------------------------------
constexpr int kMaxMbs = 128;

struct Counts {
  uint8_t luma[16];       // raster order
  uint8_t chroma[2][4];
  uint8_t modes[16] = {2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2};  // raster, DC unless I_NxN
};

Counts picture_counts[kMaxMbs][kMaxMbs];

// coded_block_pattern of each codeNum, inter column of table 9-4
const uint8_t cbp_of_code_inter[48] = {0,  16, 1,  2,  4,  8,  32, 3,  5,  10, 12, 15,
                                       47, 7,  11, 13, 14, 6,  9,  31, 35, 37, 42, 44,
                                       33, 34, 36, 40, 39, 43, 45, 46, 17, 18, 20, 24,
                                       19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41};

// coded_block_pattern of each codeNum, intra column of table 9-4
const uint8_t cbp_of_code_intra[48] = {47, 31, 15, 0,  23, 27, 29, 30, 7,  11, 13, 14,
                                       39, 43, 45, 46, 16, 3,  5,  10, 12, 19, 21, 26,
                                       28, 35, 37, 42, 44, 1,  2,  4,  8,  17, 18, 20,
                                       24, 6,  9,  22, 25, 32, 33, 34, 36, 40, 38, 41};

uint32_t inter_cbp_code(int cbp) {
  for (uint32_t code = 0; code < 48; code++)
    if (cbp_of_code_inter[code] == cbp) return code;
  return 0;
}

uint32_t intra_cbp_code(int cbp) {
  for (uint32_t code = 0; code < 48; code++)
    if (cbp_of_code_intra[code] == cbp) return code;
  return 0;
}

bool word_coded(const int32_t *words, int word) {
  for (int k = 0; k < kWordLevels; k++)
    if (words[word * kWordLevels + k] != 0) return true;
  return false;
}

int word_count(const int32_t *words, int word) {
  int total = 0;
  for (int k = 0; k < kWordLevels; k++) total += words[word * kWordLevels + k] != 0;
  return total;
}

// Counts of the macroblock's own blocks as the entropy coder keeps them
void own_counts(int kind, int cbp_luma, int cbp_chroma, const int32_t *words, Counts &counts) {
  for (int raster = 0; raster < 16; raster++) {
    const int word = kWordLumaAc + coding_index(raster & 3, raster >> 2);
    const int quadrant = 2 * (raster >> 3) + ((raster & 3) >> 1);
    counts.luma[raster] =
        uint8_t(kind == kPcm ? 16 : (((cbp_luma >> quadrant) & 1) ? word_count(words, word) : 0));
  }
  for (int comp = 0; comp < 2; comp++) {
    for (int block = 0; block < 4; block++) {
      const int word = (comp ? kWordCrAc : kWordCbAc) + block;
      counts.chroma[comp][block] =
          uint8_t(kind == kPcm ? 16 : (cbp_chroma == 2 ? word_count(words, word) : 0));
    }
  }
  if (kind == kSkip) counts = Counts{};
}

// predIntra4x4PredMode of clause 8.3.1.1 for each block in coding order, with
// the final modes of the left and top macroblocks
void predicted_modes(int mb_x, int mb_y, const int *modes, int predicted[16]) {
  for (int index = 0; index < 16; index++) {
    const int block_x = 2 * ((index >> 2) & 1) + (index & 1);
    const int block_y = 2 * (index >> 3) + ((index >> 1) & 1);
    if ((block_x == 0 && mb_x == 0) || (block_y == 0 && mb_y == 0)) {
      predicted[index] = 2;
      continue;
    }
    const int mode_a = block_x > 0 ? modes[4 * block_y + block_x - 1]
                                   : picture_counts[mb_y][mb_x - 1].modes[4 * block_y + 3];
    const int mode_b = block_y > 0 ? modes[4 * (block_y - 1) + block_x]
                                   : picture_counts[mb_y - 1][mb_x].modes[12 + block_x];
    predicted[index] = mode_a < mode_b ? mode_a : mode_b;
  }
}

void patterns(int kind, const int32_t *words, int &cbp_luma, int &cbp_chroma) {
  cbp_luma   = 0;
  cbp_chroma = 0;
  for (int block = 0; block < 16; block++) {
    if (word_coded(words, kWordLumaAc + block)) cbp_luma |= (kind == kIntra16) ? 15 : (1 << (block >> 2));
  }
  bool any_ac = false;
  for (int word = kWordCbAc; word < kWordCrAc + 4; word++) any_ac |= word_coded(words, word);
  const bool any_dc = word_coded(words, kWordCbDc) || word_coded(words, kWordCrDc);
  cbp_chroma = any_ac ? 2 : (any_dc ? 1 : 0);
}

}  // namespace

// -----------------------------------------------------------------------------
// Entry points
// -----------------------------------------------------------------------------
extern "C" {

// Intra 16x16 and chroma prediction of one macroblock.
// neighbours: top 16 luma, 8 Cb, 8 Cr, then left in the same order, then the
// three top-left samples.
void tq_ref_intra_pred(int intra16_mode, int chroma_mode, int avail_top, int avail_left,
                       const uint8_t *neighbours, uint8_t *prediction) {
  const uint8_t *top    = neighbours;
  const uint8_t *left   = neighbours + 32;
  const uint8_t *corner = neighbours + 64;
  const bool     both   = avail_top && avail_left;
  predict_intra16x16(intra16_mode, top, left, corner[0], avail_left, avail_top, both, prediction);
  predict_chroma8x8(chroma_mode, top + 16, left + 16, corner[1], avail_left, avail_top, both,
                    prediction + kLumaSamples);
  predict_chroma8x8(chroma_mode, top + 24, left + 24, corner[2], avail_left, avail_top, both,
                    prediction + kLumaSamples + kChromaSamples);
}

// Levels and reconstruction of one macroblock from its source and prediction.
// A forced macroblock is quantized as intra 16x16 and its levels are then set
// to 0, as the model's transform does for the forced modes of rate control.
void tq_ref_mb(int kind, int qp, int chroma_offset, int clip, const uint8_t *source,
               const uint8_t *prediction, uint8_t *recon, int *levels) {
  std::memset(levels, 0, sizeof(int) * 27 * kWordLevels);

  if (kind == kSkip) {
    std::memcpy(recon, prediction, kLumaSamples + 2 * kChromaSamples);
    return;
  }
  if (kind == kPcm) {
    std::memcpy(recon, source, kLumaSamples + 2 * kChromaSamples);
    for (int k = 0; k < kLumaSamples + 2 * kChromaSamples; k++) levels[k] = source[k];
    return;
  }

  const bool intra = (kind == kIntra16) || (kind == kIntra4) || (kind == kForced);
  const bool zero  = (kind == kForced);
  const bool cavlc = (clip != 0);
  int32_t   *words = reinterpret_cast<int32_t *>(levels);

  // Luma, intra 4x4 blocks come from tq_ref_intra4_luma
  Plane luma{source, prediction, recon, 16};
  if (kind == kIntra4) {
  } else if (intra) {
    int32_t dc_coef[16];
    int32_t ac_level[16][16];
    for (int block = 0; block < 16; block++) {
      int32_t residual[16];
      int32_t coef[16];
      load_block(luma, block & 3, block >> 2, residual);
      forward_core_4x4(residual, coef);
      dc_coef[block]     = coef[0];
      ac_level[block][0] = 0;
      for (int k = 1; k < 16; k++) ac_level[block][k] = finish_level(quantize_ac(coef[k], qp, k, true), cavlc);
      if (zero)
        for (auto &level : ac_level[block]) level = 0;
    }
    int32_t transformed[16];
    int32_t dc_level[16];
    int32_t dc_scaled[16];
    forward_hadamard_4x4(dc_coef, transformed);
    for (int k = 0; k < 16; k++) dc_level[k] = finish_level(quantize_luma_dc(transformed[k], qp, true), cavlc);
    if (zero)
      for (auto &level : dc_level) level = 0;
    dequant_luma_dc(dc_level, qp, dc_scaled);
    for (int scan = 0; scan < 16; scan++) words[kWordLumaDc * kWordLevels + scan] = dc_level[zigzag_4x4[scan]];
    for (int block = 0; block < 16; block++) {
      int32_t scaled[16];
      dequant_4x4(ac_level[block], qp, true, scaled);
      scaled[0] = dc_scaled[block];
      store_block(luma, block & 3, block >> 2, scaled);
      const int word = kWordLumaAc + coding_index(block & 3, block >> 2);
      for (int scan = 1; scan < 16; scan++) words[word * kWordLevels + scan] = ac_level[block][zigzag_4x4[scan]];
    }
  } else {
    for (int block = 0; block < 16; block++) {
      int32_t residual[16];
      int32_t coef[16];
      int32_t level[16];
      int32_t scaled[16];
      load_block(luma, block & 3, block >> 2, residual);
      forward_core_4x4(residual, coef);
      for (int k = 0; k < 16; k++) level[k] = finish_level(quantize_ac(coef[k], qp, k, false), cavlc);
      dequant_4x4(level, qp, false, scaled);
      store_block(luma, block & 3, block >> 2, scaled);
      const int word = kWordLumaAc + coding_index(block & 3, block >> 2);
      for (int scan = 0; scan < 16; scan++) words[word * kWordLevels + scan] = level[zigzag_4x4[scan]];
    }
  }

  // Chroma
  const int qpc = chroma_qp(qp, chroma_offset);
  for (int comp = 0; comp < 2; comp++) {
    const int offset = kLumaSamples + comp * kChromaSamples;
    Plane     plane{source + offset, prediction + offset, recon + offset, 8};
    code_chroma(plane, qpc, intra, cavlc, zero, words + (comp ? kWordCrDc : kWordCbDc) * kWordLevels,
                words + (comp ? kWordCrAc : kWordCbAc) * kWordLevels);
  }
}

// Intra 4x4 luma of one macroblock in its closed loop, block by block in
// coding order, each predicted from the reconstruction of the blocks before.
// neighbours: top 16, top-right 4, left 16, then the top-left sample. Fills
// the luma reconstruction and the luma words of recon and levels.
void tq_ref_intra4_luma(int qp, int clip, const int *modes, int avail_top, int avail_left,
                        int avail_top_right, const uint8_t *neighbours, const uint8_t *source,
                        uint8_t *recon, int *levels) {
  const uint8_t *top      = neighbours;
  const uint8_t *left     = neighbours + 20;
  const uint8_t  top_left = neighbours[36];
  int32_t       *words    = reinterpret_cast<int32_t *>(levels);

  auto done = [](int x, int y, int index) {
    return coding_index(x >> 2, y >> 2) < index;
  };
  auto sample = [&](int x, int y) -> uint8_t {
    if (y < 0 && x < 0) return top_left;
    if (y < 0) return top[x];
    if (x < 0) return left[y];
    return recon[16 * y + x];
  };
  auto available = [&](int x, int y, int index) -> bool {
    if (y < 0 && x < 0) return avail_top && avail_left;
    if (y < 0) return x > 15 ? avail_top_right != 0 : avail_top != 0;
    if (x < 0) return avail_left != 0;
    if (x > 15) return false;
    return done(x, y, index);
  };

  for (int index = 0; index < 16; index++) {
    const int block_x = 2 * ((index >> 2) & 1) + (index & 1);
    const int block_y = 2 * (index >> 3) + ((index >> 1) & 1);
    const int x0      = 4 * block_x;
    const int y0      = 4 * block_y;
    const bool has_left      = available(x0 - 1, y0, index);
    const bool has_top       = available(x0, y0 - 1, index);
    const bool has_top_right = available(x0 + 4, y0 - 1, index);
    const bool has_top_left  = available(x0 - 1, y0 - 1, index);
    uint8_t    edge_top[8]   = {};
    uint8_t    edge_left[4]  = {};
    uint8_t    corner        = 0;
    for (int k = 0; k < 4; k++) {
      if (has_top) edge_top[k] = sample(x0 + k, y0 - 1);
      if (has_top_right) edge_top[4 + k] = sample(x0 + 4 + k, y0 - 1);
      if (has_left) edge_left[k] = sample(x0 - 1, y0 + k);
    }
    if (has_top_left) corner = sample(x0 - 1, y0 - 1);

    uint8_t pred[16];
    predict_intra4x4(modes[4 * block_y + block_x], edge_top, edge_left, corner, has_left, has_top,
                     has_top_right, has_top_left, pred);
    int32_t residual[16];
    int32_t coef[16];
    int32_t level[16];
    int32_t scaled[16];
    int32_t inverse[16];
    for (int k = 0; k < 16; k++)
      residual[k] = int32_t(source[16 * (y0 + (k >> 2)) + x0 + (k & 3)]) - int32_t(pred[k]);
    forward_core_4x4(residual, coef);
    for (int k = 0; k < 16; k++) level[k] = finish_level(quantize_ac(coef[k], qp, k, true), clip != 0);
    dequant_4x4(level, qp, false, scaled);
    inverse_core_4x4(scaled, inverse);
    for (int k = 0; k < 16; k++)
      recon[16 * (y0 + (k >> 2)) + x0 + (k & 3)] = clip_pixel(int(pred[k]) + inverse[k]);
    const int word = kWordLumaAc + index;
    for (int scan = 0; scan < 16; scan++) words[word * kWordLevels + scan] = level[zigzag_4x4[scan]];
  }
}

// prev_intra4x4_pred_mode_flag and rem_intra4x4_pred_mode of each block in
// coding order, from the final neighbours; returns their length in bits
int tq_ref_intra4_syntax(int mb_x, int mb_y, const int *modes, int *flags, int *remaining) {
  int predicted[16];
  int bits = 0;
  predicted_modes(mb_x, mb_y, modes, predicted);
  for (int index = 0; index < 16; index++) {
    const int block_x = 2 * ((index >> 2) & 1) + (index & 1);
    const int block_y = 2 * (index >> 3) + ((index >> 1) & 1);
    const int mode    = modes[4 * block_y + block_x];
    flags[index]      = mode == predicted[index];
    remaining[index]  = flags[index] ? 0 : (mode < predicted[index] ? mode : mode - 1);
    bits += flags[index] ? 1 : 4;
  }
  return bits;
}

// Forget the neighbour counts at the start of a picture.
void tq_ref_picture_start() {
  for (auto &row : picture_counts)
    for (auto &counts : row) counts = Counts{};
}

// CAVLC length of section 7.5 for a macroblock coded as kind (inter or intra
// 16x16) with the levels of tq_ref_mb. mvds holds x and y of four partitions.
// A P_L0_16x16 at the exact skip vector without coded levels has length 0.
int tq_ref_length(int kind, int mb_type, int p_slice, int skip_run, int skip_allowed, int mb_x,
                  int mb_y, int intra16_mode, int chroma_mode, int qp_delta_present, int qp_delta,
                  const int *mvds, const int *modes, const int *levels) {
  const int32_t *words   = reinterpret_cast<const int32_t *>(levels);
  const bool     intra16 = (kind == kIntra16);
  int            cbp_luma;
  int            cbp_chroma;
  patterns(kind, words, cbp_luma, cbp_chroma);
  // mb_type numbering of pav_pkg: 1 P_L0_16x16, 2 16x8, 3 8x16, 4 8x8
  if (mb_type == 1 && skip_allowed && cbp_luma == 0 && cbp_chroma == 0) return 0;

  Counts own;
  own_counts(kind, cbp_luma, cbp_chroma, words, own);

  BitWriter bw;
  if (p_slice) bw.ue(uint32_t(skip_run));
  if (intra16) {
    const uint32_t type = uint32_t(1 + intra16_mode + 4 * cbp_chroma + (cbp_luma ? 12 : 0));
    bw.ue(p_slice ? type + 5 : type);
    bw.ue(uint32_t(chroma_mode));
  } else if (kind == kIntra4) {
    int flags[16];
    int remaining[16];
    bw.ue(p_slice ? 5 : 0);
    tq_ref_intra4_syntax(mb_x, mb_y, modes, flags, remaining);
    for (int index = 0; index < 16; index++) {
      bw.u(1, uint32_t(flags[index]));
      if (!flags[index]) bw.u(3, uint32_t(remaining[index]));
    }
    bw.ue(uint32_t(chroma_mode));
    bw.ue(intra_cbp_code(cbp_luma | (cbp_chroma << 4)));
  } else {
    bw.ue(uint32_t(mb_type - 1));
    if (mb_type == 4)
      for (int k = 0; k < 4; k++) bw.ue(0);
    const int parts = mb_type == 1 ? 1 : (mb_type == 4 ? 4 : 2);
    for (int part = 0; part < parts; part++) {
      bw.se(mvds[2 * part]);
      bw.se(mvds[2 * part + 1]);
    }
    bw.ue(inter_cbp_code(cbp_luma | (cbp_chroma << 4)));
  }
  if (qp_delta_present) bw.se(qp_delta);

  auto luma_nc = [&](int block_x, int block_y) {
    int  count_a = 0;
    int  count_b = 0;
    bool avail_a = true;
    bool avail_b = true;
    if (block_x > 0) count_a = own.luma[4 * block_y + block_x - 1];
    else if (mb_x > 0) count_a = picture_counts[mb_y][mb_x - 1].luma[4 * block_y + 3];
    else avail_a = false;
    if (block_y > 0) count_b = own.luma[4 * (block_y - 1) + block_x];
    else if (mb_y > 0) count_b = picture_counts[mb_y - 1][mb_x].luma[12 + block_x];
    else avail_b = false;
    return cavlc_nc(count_a, count_b, avail_a, avail_b);
  };
  auto chroma_nc = [&](int comp, int block_x, int block_y) {
    int  count_a = 0;
    int  count_b = 0;
    bool avail_a = true;
    bool avail_b = true;
    if (block_x > 0) count_a = own.chroma[comp][2 * block_y];
    else if (mb_x > 0) count_a = picture_counts[mb_y][mb_x - 1].chroma[comp][2 * block_y + 1];
    else avail_a = false;
    if (block_y > 0) count_b = own.chroma[comp][block_x];
    else if (mb_y > 0) count_b = picture_counts[mb_y - 1][mb_x].chroma[comp][2 + block_x];
    else avail_b = false;
    return cavlc_nc(count_a, count_b, avail_a, avail_b);
  };

  if (intra16) write_residual_block_cavlc(bw, words + kWordLumaDc * kWordLevels, 0, 15, luma_nc(0, 0));
  for (int block_index = 0; block_index < 16; block_index++) {
    if (((cbp_luma >> (block_index >> 2)) & 1) == 0) continue;
    const int block_x = 2 * ((block_index >> 2) & 1) + (block_index & 1);
    const int block_y = 2 * (block_index >> 3) + ((block_index >> 1) & 1);
    write_residual_block_cavlc(bw, words + (kWordLumaAc + block_index) * kWordLevels, intra16 ? 1 : 0,
                               15, luma_nc(block_x, block_y));
  }
  if (cbp_chroma != 0) {
    for (int comp = 0; comp < 2; comp++)
      write_residual_block_cavlc(bw, words + (comp ? kWordCrDc : kWordCbDc) * kWordLevels, 0, 3, -1);
  }
  if (cbp_chroma == 2) {
    for (int comp = 0; comp < 2; comp++)
      for (int block = 0; block < 4; block++)
        write_residual_block_cavlc(bw, words + ((comp ? kWordCrAc : kWordCbAc) + block) * kWordLevels, 1,
                                   15, chroma_nc(comp, block & 1, block >> 1));
  }
  return int(bw.bit_count());
}

// CABAC length bound of section 7.5 for the same macroblock. The bin kinds do
// not depend on the neighbours, so none are given.
int tq_ref_cabac_length(int kind, int mb_type, int p_slice, int last, int skip_allowed, int mb_x,
                        int mb_y, int intra16_mode, int chroma_mode, int qp_delta, const int *mvds,
                        const int *modes, const int *levels) {
  const int32_t *words   = reinterpret_cast<const int32_t *>(levels);
  const bool     intra16 = (kind == kIntra16);
  int            cbp_luma;
  int            cbp_chroma;
  patterns(kind, words, cbp_luma, cbp_chroma);
  if (mb_type == 1 && skip_allowed && cbp_luma == 0 && cbp_chroma == 0) return 0;

  static const MbType inter_types[] = {MbType::P_16X16, MbType::P_16X8, MbType::P_8X16,
                                       MbType::P_8X8};
  CabacMacroblock mb = {};
  mb.type            = intra16 ? MbType::I_16X16
                       : (kind == kIntra4) ? MbType::I_4X4
                                           : inter_types[mb_type - 1];
  if (kind == kIntra4) {
    int predicted[16];
    predicted_modes(mb_x, mb_y, modes, predicted);
    for (int index = 0; index < 16; index++) {
      const int raster             = 4 * (2 * (index >> 3) + ((index >> 1) & 1)) +
                                     2 * ((index >> 2) & 1) + (index & 1);
      mb.intra4_modes[raster]     = modes[raster];
      mb.intra4_predicted[raster] = predicted[index];
    }
  }
  mb.p_slice         = p_slice != 0;
  mb.end_of_slice    = last != 0;
  mb.intra16_mode    = intra16_mode;
  mb.chroma_mode     = chroma_mode;
  mb.cbp_luma        = cbp_luma;
  mb.cbp_chroma      = cbp_chroma;
  mb.qp_delta        = qp_delta;
  for (int part = 0; part < 4; part++) {
    mb.mvd_x[part] = mvds[2 * part];
    mb.mvd_y[part] = mvds[2 * part + 1];
  }
  for (int scan = 0; scan < 16; scan++) mb.luma_dc[scan] = words[kWordLumaDc * kWordLevels + scan];
  for (int raster = 0; raster < 16; raster++) {
    const int word = kWordLumaAc + coding_index(raster & 3, raster >> 2);
    for (int scan = 0; scan < 16; scan++) mb.luma[raster][scan] = words[word * kWordLevels + scan];
  }
  for (int comp = 0; comp < 2; comp++) {
    for (int k = 0; k < 4; k++)
      mb.chroma_dc[comp][k] = words[(comp ? kWordCrDc : kWordCbDc) * kWordLevels + k];
    for (int block = 0; block < 4; block++)
      for (int scan = 0; scan < 16; scan++)
        mb.chroma_ac[comp][block][scan] =
            words[((comp ? kWordCrAc : kWordCbAc) + block) * kWordLevels + scan];
  }
  const CabacNeighbour none;
  return int(cabac_length_bound(cabac_macroblock_bins(mb, none, none, false)));
}

// Record the final neighbour counts of a macroblock: kind is its final coding
// (P_Skip, I_PCM or the coded kind with its levels).
void tq_ref_commit(int kind, int mb_x, int mb_y, const int *modes, const int *levels) {
  const int32_t *words = reinterpret_cast<const int32_t *>(levels);
  int            cbp_luma;
  int            cbp_chroma;
  patterns(kind, words, cbp_luma, cbp_chroma);
  Counts &counts = picture_counts[mb_y][mb_x];
  own_counts(kind, cbp_luma, cbp_chroma, words, counts);
  for (int k = 0; k < 16; k++) counts.modes[k] = uint8_t(kind == kIntra4 ? modes[k] : 2);
}

}  // extern "C"
