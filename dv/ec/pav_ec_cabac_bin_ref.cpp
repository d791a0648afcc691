// -----------------------------------------------------------------------------
// pav_ec_cabac_bin_ref.cpp
// CABAC binarizer stimulus and expected bins over DPI
// -----------------------------------------------------------------------------
#include <cstdint>
#include <cstdlib>
#include <random>
#include <vector>

#include "pav_model.h"
#include "svdpi.h"

namespace {

using pav_model::BinKind;
using pav_model::CabacBin;
using pav_model::CabacMacroblock;
using pav_model::CabacNeighbour;
using pav_model::MbType;

// -----------------------------------------------------------------------------
// Macroblock records as S3 writes them
// -----------------------------------------------------------------------------
enum Type { kSkip = 0, kP16x16, kP16x8, kP8x16, kP8x8, kI16x16, kI4x4, kIPcm };

constexpr int kWords   = 27;
constexpr int kLumaDc  = 0;
constexpr int kLumaAc0 = 1;
constexpr int kCbDc    = 17;
constexpr int kCrDc    = 18;
constexpr int kCbAc0   = 19;
constexpr int kCrAc0   = 23;

// Bin kinds of the bin stream, bin_kind_e
constexpr int kDecision  = 0;
constexpr int kBypass    = 1;
constexpr int kTerminate = 2;
constexpr int kStart     = 3;
constexpr int kElement   = 4;

// Element kinds, elem_kind_e
constexpr int kElemBits  = 0;
constexpr int kElemAlign = 3;
constexpr int kElemMbEnd = 5;

// luma4x4BlkIdx to 4x4 block column and row, clause 6.4.3
constexpr int kBlockX[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
constexpr int kBlockY[16] = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};

struct Mb {
  int      type        = kSkip;
  int      i16_mode    = 0;
  int      chroma_mode = 0;
  int      cbp_luma    = 0;
  int      cbp_chroma  = 0;
  int      qp_delta    = 0;
  int      mvd[4][2]   = {};
  int      prev[16]    = {};
  int      rem[16]     = {};
  int      predicted[16] = {};
  int32_t  words[kWords][16] = {};
  uint32_t coded       = 0;
};

struct Expected {
  int kind;
  int ctx;
  int value;
  int elem_kind;
  uint32_t elem_value;
  int elem_length;
};

// Corners the stimulus reached, over all frames
enum Stat {
  kStatTypes     = 0,   // eight counts by type
  kStatSkipRuns  = 8,   // two or more P_Skip in a row
  kStatPcmInside = 9,   // I_PCM neither first nor last
  kStatPcmAbove  = 10,  // I_PCM top neighbour
  kStatLongLevel = 11,  // levels of 2^14 and more
  kStatMvdEscape = 12,  // vector differences of 9 and more
  kStatChromaAc  = 13,  // coded_block_pattern chroma 2
  kStats         = 14
};

struct State {
  long                  stats[kStats] = {};
  std::vector<Mb>       mbs;
  std::vector<Expected> expected;
  std::mt19937          rng;
};

State g;

int  rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(g.rng); }
bool chance(int percent) { return rand_int(0, 99) < percent; }

bool delta_present(const Mb &mb) {
  if (mb.type == kSkip || mb.type == kIPcm) return false;
  return mb.type == kI16x16 || mb.cbp_luma != 0 || mb.cbp_chroma != 0;
}

// -----------------------------------------------------------------------------
// Random macroblocks
// -----------------------------------------------------------------------------
// Levels reach the 16-bit limit of the syntax buffer, so the escape suffix of
// coeff_abs_level_minus1 grows to 15 bits
int32_t random_level(int style) {
  int       magnitude;
  const int pick = rand_int(0, 99);
  if (style == 1 && pick < 40) {
    magnitude = rand_int(14, 32767);
  } else if (pick < 50) {
    magnitude = 1;
  } else if (pick < 75) {
    magnitude = rand_int(2, 4);
  } else if (pick < 88) {
    magnitude = rand_int(5, 20);
  } else if (pick < 96) {
    magnitude = rand_int(21, 600);
  } else {
    magnitude = rand_int(601, 32767);
  }
  if (chance(50)) {
    if (magnitude == 32767 && chance(50)) return -32768;
    return -magnitude;
  }
  return magnitude;
}

void fill_block(int32_t *word, int first, int last, int density, int style) {
  for (int k = 0; k < 16; k++) word[k] = 0;
  const int shape = rand_int(0, 9);
  for (int k = first; k <= last; k++) {
    int d = density;
    if (shape < 4) d = density * (last + 1 - k) / (last + 1);
    if (shape == 9) d = 100;
    if (chance(d)) word[k] = random_level(style);
  }
}

bool any_level(const int32_t *word) {
  for (int k = 0; k < 16; k++)
    if (word[k] != 0) return true;
  return false;
}

int random_mvd(int style) {
  const int pick = rand_int(0, 99);
  if (style == 4 || pick < 10) return rand_int(-4096, 4095);
  if (pick < 30) return rand_int(-40, 40);
  if (pick < 50) return 0;
  return rand_int(-10, 10);
}

Mb random_mb(bool p_slice, int style) {
  Mb  mb;
  int pick = rand_int(0, 99);
  if (style == 3) pick = (p_slice && pick < 80) ? 0 : pick;
  if (p_slice) {
    if (pick < 25) mb.type = kSkip;
    else if (pick < 42) mb.type = kP16x16;
    else if (pick < 52) mb.type = kP16x8;
    else if (pick < 62) mb.type = kP8x16;
    else if (pick < 74) mb.type = kP8x8;
    else if (pick < 84) mb.type = kI16x16;
    else if (pick < 94) mb.type = kI4x4;
    else mb.type = kIPcm;
  } else {
    if (pick < 42) mb.type = kI16x16;
    else if (pick < 90) mb.type = kI4x4;
    else mb.type = kIPcm;
  }
  if (style == 2 && chance(40)) mb.type = kIPcm;

  // Fields a macroblock does not carry hold stray values, as the record may
  if (chance(20)) mb.qp_delta = rand_int(-26, 25);
  if (chance(20)) {
    mb.cbp_luma    = rand_int(0, 15);
    mb.cbp_chroma  = rand_int(0, 2);
    mb.i16_mode    = rand_int(0, 3);
    mb.chroma_mode = rand_int(0, 3);
  }
  if (mb.type == kSkip) return mb;
  if (mb.type == kIPcm) {
    for (int s = 0; s < 384; s++) mb.words[s / 16][s % 16] = chance(20) ? 0 : rand_int(0, 255);
    for (int w = 0; w < 24; w++) {
      if (chance(10))
        for (int k = 0; k < 16; k++) mb.words[w][k] = 0;
      if (any_level(mb.words[w])) mb.coded |= 1u << w;
    }
    return mb;
  }

  const int density = rand_int(0, 3) == 0 ? 0 : rand_int(5, 90);
  mb.i16_mode       = rand_int(0, 3);
  mb.chroma_mode    = rand_int(0, 3);
  mb.cbp_luma       = 0;
  mb.cbp_chroma     = 0;
  if (mb.type == kI4x4) {
    for (int k = 0; k < 16; k++) {
      mb.prev[k]      = chance(50);
      mb.rem[k]       = rand_int(0, 7);
      mb.predicted[k] = rand_int(0, 8);
    }
  }
  int parts = 0;
  switch (mb.type) {
    case kP16x16: parts = 1; break;
    case kP16x8:
    case kP8x16:  parts = 2; break;
    case kP8x8:   parts = 4; break;
    default:      break;
  }
  for (int part = 0; part < parts; part++)
    for (int c = 0; c < 2; c++) mb.mvd[part][c] = random_mvd(style);

  const bool i16 = (mb.type == kI16x16);
  if (i16) fill_block(mb.words[kLumaDc], 0, 15, density, style);
  bool luma_ac = false;
  for (int b8 = 0; b8 < 4; b8++) {
    const bool b8_coded = chance(60);
    for (int sub = 0; sub < 4; sub++) {
      int32_t *word = mb.words[kLumaAc0 + 4 * b8 + sub];
      if (b8_coded) fill_block(word, i16 ? 1 : 0, 15, density, style);
      if (any_level(word)) {
        mb.cbp_luma |= 1 << b8;
        luma_ac = true;
      }
    }
  }
  if (i16) {
    if (luma_ac || chance(10)) mb.cbp_luma = 15;
  } else if (chance(10)) {
    mb.cbp_luma |= 1 << rand_int(0, 3);
  }

  const int chroma_pick = rand_int(0, 2);
  if (chroma_pick >= 1) {
    fill_block(mb.words[kCbDc], 0, 3, density, style);
    fill_block(mb.words[kCrDc], 0, 3, density, style);
  }
  if (chroma_pick == 2) {
    for (int k = 0; k < 4; k++) {
      fill_block(mb.words[kCbAc0 + k], 1, 15, density / 2, style);
      fill_block(mb.words[kCrAc0 + k], 1, 15, density / 2, style);
    }
  }
  bool chroma_ac = false;
  const bool chroma_dc = any_level(mb.words[kCbDc]) || any_level(mb.words[kCrDc]);
  for (int k = 0; k < 4; k++)
    chroma_ac = chroma_ac || any_level(mb.words[kCbAc0 + k]) || any_level(mb.words[kCrAc0 + k]);
  mb.cbp_chroma = chroma_ac ? 2 : (chroma_dc || chance(5)) ? 1 : 0;
  if (delta_present(mb)) mb.qp_delta = chance(60) ? rand_int(-2, 2) : rand_int(-26, 25);

  for (int w = 0; w < kWords; w++)
    if (any_level(mb.words[w]) || (chance(3) && (mb.cbp_luma != 0 || mb.cbp_chroma != 0)))
      mb.coded |= 1u << w;

  // Positions outside a block's scan range are not coded, whatever they hold
  if (chance(10)) {
    const int w = rand_int(kLumaAc0, kCrAc0 + 3);
    if (i16 || w >= kCbAc0) {
      mb.words[w][0] = random_level(style);
      mb.coded |= 1u << w;
    }
  }
  if (chance(10)) {
    mb.words[kCbDc][rand_int(4, 15)] = random_level(style);
    mb.coded |= 1u << kCbDc;
  }
  return mb;
}

// -----------------------------------------------------------------------------
// Model view of a macroblock
// -----------------------------------------------------------------------------
const int32_t *word_of(const Mb &mb, int word) {
  static const int32_t zero[16] = {};
  return ((mb.coded >> word) & 1) ? mb.words[word] : zero;
}

CabacMacroblock model_mb(const Mb &mb, bool p_slice, bool last) {
  CabacMacroblock m{};
  static const MbType types[8] = {MbType::P_SKIP,  MbType::P_16X16, MbType::P_16X8,
                                  MbType::P_8X16,  MbType::P_8X8,   MbType::I_16X16,
                                  MbType::I_4X4,   MbType::I_PCM};
  m.type         = types[mb.type];
  m.p_slice      = p_slice;
  m.end_of_slice = last;
  m.intra16_mode = mb.i16_mode;
  m.chroma_mode  = mb.chroma_mode;
  for (int k = 0; k < 16; k++) {
    const int raster  = 4 * kBlockY[k] + kBlockX[k];
    const int pred    = mb.predicted[k];
    const int mode    = mb.prev[k] ? pred : (mb.rem[k] < pred ? mb.rem[k] : mb.rem[k] + 1);
    m.intra4_modes[raster]     = mode;
    m.intra4_predicted[raster] = pred;
  }
  m.cbp_luma   = mb.cbp_luma;
  m.cbp_chroma = mb.cbp_chroma;
  for (int part = 0; part < 4; part++) {
    m.mvd_x[part] = mb.mvd[part][0];
    m.mvd_y[part] = mb.mvd[part][1];
  }
  m.qp_delta = mb.qp_delta;
  for (int k = 0; k < 16; k++) m.luma_dc[k] = word_of(mb, kLumaDc)[k];
  for (int k = 0; k < 16; k++) {
    const int raster = 4 * kBlockY[k] + kBlockX[k];
    for (int pos = 0; pos < 16; pos++) m.luma[raster][pos] = word_of(mb, kLumaAc0 + k)[pos];
  }
  for (int c = 0; c < 2; c++) {
    for (int pos = 0; pos < 4; pos++) m.chroma_dc[c][pos] = word_of(mb, kCbDc + c)[pos];
    for (int k = 0; k < 4; k++)
      for (int pos = 0; pos < 16; pos++)
        m.chroma_ac[c][k][pos] = word_of(mb, kCbAc0 + 4 * c + k)[pos];
  }
  return m;
}

void push_bin(const CabacBin &bin) {
  int kind = kDecision;
  if (bin.kind == BinKind::BYPASS) kind = kBypass;
  if (bin.kind == BinKind::TERMINATE) kind = kTerminate;
  g.expected.push_back({kind, bin.context, bin.value, 0, 0, 0});
}

void push_element(int kind, int elem_kind, uint32_t value, int length) {
  g.expected.push_back({kind, 0, 0, elem_kind, value, length});
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI
// -----------------------------------------------------------------------------
extern "C" void cb_seed(int seed) { g.rng.seed(uint32_t(seed)); }

// Draws a frame and its expected bin stream. Returns the macroblock count.
extern "C" int cb_gen_frame(int width_mbs, int height_mbs, int p_slice, int style) {
  const int total = width_mbs * height_mbs;
  g.mbs.clear();
  g.expected.clear();
  for (int i = 0; i < total; i++) g.mbs.push_back(random_mb(p_slice != 0, style));

  std::vector<CabacMacroblock> models;
  for (int i = 0; i < total; i++) models.push_back(model_mb(g.mbs[i], p_slice != 0, i == total - 1));

  for (int i = 0; i < total; i++) {
    const Mb &mb = g.mbs[i];
    g.stats[kStatTypes + mb.type]++;
    if (i > 0 && mb.type == kSkip && g.mbs[i - 1].type == kSkip) g.stats[kStatSkipRuns]++;
    if (mb.type == kIPcm && i > 0 && i < total - 1) g.stats[kStatPcmInside]++;
    if (i >= width_mbs && g.mbs[i - width_mbs].type == kIPcm) g.stats[kStatPcmAbove]++;
    if (mb.cbp_chroma == 2) g.stats[kStatChromaAc]++;
    for (int part = 0; part < 4; part++)
      for (int c = 0; c < 2; c++)
        if (std::abs(mb.mvd[part][c]) >= 9) g.stats[kStatMvdEscape]++;
    if (mb.type != kIPcm)
      for (int w = 0; w < kWords; w++)
        for (int k = 0; k < 16; k++)
          if (((mb.coded >> w) & 1) && std::abs(mb.words[w][k]) >= 16384) g.stats[kStatLongLevel]++;
  }

  push_element(kStart, 0, 0, 0);
  for (int i = 0; i < total; i++) {
    const int      x = i % width_mbs;
    const int      y = i / width_mbs;
    CabacNeighbour left;
    CabacNeighbour top;
    if (x > 0) left = pav_model::cabac_neighbour(models[i - 1]);
    if (y > 0) top = pav_model::cabac_neighbour(models[i - width_mbs]);
    const bool previous_delta =
        i > 0 && delta_present(g.mbs[i - 1]) && g.mbs[i - 1].qp_delta != 0;
    const std::vector<CabacBin> bins =
        pav_model::cabac_macroblock_bins(models[i], left, top, previous_delta);

    bool pcm_pending = g.mbs[i].type == kIPcm;
    for (const CabacBin &bin : bins) {
      push_bin(bin);
      if (pcm_pending && bin.kind == BinKind::TERMINATE) {
        // Alignment, the samples four to an element, then the engine restarts
        pcm_pending = false;
        push_element(kElement, kElemAlign, 0, 0);
        for (int s = 0; s < 384; s += 4) {
          uint32_t value = 0;
          for (int k = 0; k < 4; k++) {
            const int sample = s + k;
            value = (value << 8) | uint32_t(word_of(g.mbs[i], sample / 16)[sample % 16] & 0xff);
          }
          push_element(kElement, kElemBits, value, 32);
        }
        push_element(kStart, 0, 0, 0);
      }
    }
    push_element(kElement, kElemMbEnd, 0, 0);
  }
  push_element(kElement, kElemAlign, 0, 0);
  return total;
}

// Header fields of macroblock mb, in the order the testbench reads them
extern "C" int cb_mb_field(int mb, int field) {
  const Mb &m = g.mbs[size_t(mb)];
  if (field == 0) return m.type;
  if (field == 1) return m.i16_mode;
  if (field == 2) return m.chroma_mode;
  if (field == 3) return m.cbp_luma;
  if (field == 4) return m.cbp_chroma;
  if (field == 5) return m.qp_delta;
  if (field == 6) return int(m.coded);
  if (field == 7) {
    int flags = 0;
    for (int k = 0; k < 16; k++) flags |= m.prev[k] << k;
    return flags;
  }
  if (field >= 8 && field < 24) return m.rem[field - 8];
  if (field >= 24 && field < 32) return m.mvd[(field - 24) / 2][(field - 24) % 2];
  std::abort();
}

extern "C" int cb_mb_level(int mb, int word, int pos) { return g.mbs[size_t(mb)].words[word][pos]; }

extern "C" int cb_stat(int index) { return int(g.stats[index]); }

extern "C" int cb_expected_count() { return int(g.expected.size()); }

// Field of expected entry index: kind, ctxIdx, value, element kind, element value, length
extern "C" int cb_expected(int index, int field) {
  const Expected &e = g.expected[size_t(index)];
  switch (field) {
    case 0:  return e.kind;
    case 1:  return e.ctx;
    case 2:  return e.value;
    case 3:  return e.elem_kind;
    case 4:  return int(e.elem_value);
    default: return e.elem_length;
  }
}
