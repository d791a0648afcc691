// -----------------------------------------------------------------------------
// pav_ec_ref.cpp
// Entropy coder stimulus and expected bytes over DPI
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "pav_model.h"
#include "svdpi.h"

namespace {

// -----------------------------------------------------------------------------
// Macroblock records as S3 writes them
// -----------------------------------------------------------------------------
enum MbType { kSkip = 0, kP16x16, kP16x8, kP8x16, kP8x8, kI16x16, kI4x4, kIPcm };

constexpr int kWords     = 27;
constexpr int kLumaDc    = 0;
constexpr int kLumaAc0   = 1;
constexpr int kCbDc      = 17;
constexpr int kCrDc      = 18;
constexpr int kCbAc0     = 19;
constexpr int kCrAc0     = 23;
constexpr int kLevelMax  = 2063;

// Table 9-4, codeNum to coded_block_pattern, searched in reverse
const int kCbpIntra[48] = {47, 31, 15, 0,  23, 27, 29, 30, 7,  11, 13, 14, 39, 43, 45, 46,
                           16, 3,  5,  10, 12, 19, 21, 26, 28, 35, 37, 42, 44, 1,  2,  4,
                           8,  17, 18, 20, 24, 6,  9,  22, 25, 32, 33, 34, 36, 40, 38, 41};
const int kCbpInter[48] = {0,  16, 1,  2,  4,  8,  32, 3,  5,  10, 12, 15, 47, 7,  11, 13,
                           14, 6,  9,  31, 35, 37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46,
                           17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41};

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
  int32_t  words[kWords][16] = {};
  uint32_t coded       = 0;
  // CABAC I_PCM check: flag, bound of the bins, samples for a rewind, verdict
  bool     check       = false;
  int      bound       = 0;
  int32_t  pcm[24][16] = {};
  bool     rewound     = false;
  int      count       = 0;  // shifts of the macroblock as coded without a rewind
};

// Flagged macroblocks of the next frame: none, by chance among those whose
// bound passes the limit, or one with the limit at its count or one below
enum CheckMode { kCheckNone = 0, kCheckChance, kCheckAtLimit, kCheckOver };
constexpr int kLimitCap = 3200;

struct Config {
  int width, height, frame_type, frame_num, idr_pic_id, qp, send_ps, deblock_idc;
  int alpha, beta, cqp_offset, filler_total, style, entropy;
};

struct State {
  Config               cfg{};
  int                  width_mbs  = 0;
  int                  height_mbs = 0;
  std::vector<Mb>      mbs;
  std::vector<uint8_t> expected;
  std::vector<int>     mb_bits;
  int                  zero_words = 0;
  int64_t              cabac_bins = 0;
  int64_t              header_bits = 0;  // Hd of the encoder specification, section 9.5
  std::mt19937         rng;
  int                  check_mode    = kCheckNone;
  int                  check_percent = 0;
  int                  check_limit   = kLimitCap;  // IPCM_LIMIT of the frame
};

State g;

int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(g.rng); }
bool chance(int percent) { return rand_int(0, 99) < percent; }

// -----------------------------------------------------------------------------
// Level generation
// -----------------------------------------------------------------------------
int32_t random_level(int style) {
  int magnitude;
  const int pick = rand_int(0, 99);
  if (style == 4) {
    // Long runs of one probable bin value, which cabac_zero_words must pad
    magnitude = 15;
  } else if (style == 5 && pick < 10) {
    magnitude = rand_int(kLevelMax + 1, 32767);
  } else if (style == 1 && pick < 40) {
    magnitude = rand_int(100, kLevelMax);
  } else if (pick < 55) {
    magnitude = 1;
  } else if (pick < 80) {
    magnitude = rand_int(2, 4);
  } else if (pick < 93) {
    magnitude = rand_int(5, 40);
  } else if (pick < 98) {
    magnitude = rand_int(41, 600);
  } else {
    magnitude = rand_int(1900, kLevelMax);
  }
  return chance(50) ? -magnitude : magnitude;
}

// density in percent of coded positions holding a level
void fill_block(int32_t *word, int first, int last, int density, int style) {
  for (int k = 0; k < 16; k++) word[k] = 0;
  const int shape = rand_int(0, 9);
  for (int k = first; k <= last; k++) {
    int d = density;
    if (shape < 4) d = density * (last + 1 - k) / (last + 1);  // low frequencies first
    if (shape == 9 || style == 4) d = 100;  // dense block
    if (chance(d)) word[k] = random_level(style);
  }
}


bool any_level(const int32_t *word) {
  for (int k = 0; k < 16; k++)
    if (word[k] != 0) return true;
  return false;
}

void fill_pcm(Mb &mb, int style) {
  for (int s = 0; s < 384; s++) {
    int sample = rand_int(0, 255);
    if (style == 2 || chance(30)) sample = chance(70) ? 0 : rand_int(0, 3);
    mb.words[s / 16][s % 16] = sample;
  }
  // Words of zero samples are left unwritten, like words without a level
  mb.coded = 0;
  for (int w = 0; w < 24; w++) {
    if (chance(10)) {
      for (int k = 0; k < 16; k++) mb.words[w][k] = 0;
    }
    if (any_level(mb.words[w])) mb.coded |= 1u << w;
  }
}

Mb random_mb(bool p_slice, int style) {
  Mb mb;
  int pick = rand_int(0, 99);
  if (style == 3) pick = (p_slice && pick < 85) ? 0 : pick;
  if (p_slice) {
    if (pick < 25) mb.type = kSkip;
    else if (pick < 45) mb.type = kP16x16;
    else if (pick < 55) mb.type = kP16x8;
    else if (pick < 65) mb.type = kP8x16;
    else if (pick < 75) mb.type = kP8x8;
    else if (pick < 85) mb.type = kI16x16;
    else if (pick < 95) mb.type = kI4x4;
    else mb.type = kIPcm;
  } else {
    if (pick < 40) mb.type = kI16x16;
    else if (pick < 88) mb.type = kI4x4;
    else mb.type = kIPcm;
  }
  if (style == 2 && chance(50)) mb.type = kIPcm;
  if (style == 4) mb.type = p_slice ? kP16x16 : kI16x16;
  if (mb.type == kSkip) return mb;
  if (mb.type == kIPcm) {
    fill_pcm(mb, style);
    return mb;
  }

  const int density = rand_int(0, 3) == 0 ? 0 : rand_int(5, 90);
  mb.i16_mode       = rand_int(0, 3);
  mb.chroma_mode    = rand_int(0, 3);
  for (int k = 0; k < 16; k++) {
    mb.prev[k] = chance(50);
    mb.rem[k]  = rand_int(0, 7);
  }
  for (int part = 0; part < 4; part++) {
    for (int c = 0; c < 2; c++) {
      mb.mvd[part][c] = chance(80) ? rand_int(-40, 40) : rand_int(-4095, 4095);
    }
  }

  // Luma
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
    // Intra 16x16 codes every AC block or none
    if (luma_ac || chance(10)) mb.cbp_luma = 15;
  } else if (chance(10)) {
    mb.cbp_luma |= 1 << rand_int(0, 3);  // a coded 8x8 with no level
  }

  // Chroma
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
  bool chroma_dc = any_level(mb.words[kCbDc]) || any_level(mb.words[kCrDc]);
  for (int k = 0; k < 4; k++) {
    chroma_ac = chroma_ac || any_level(mb.words[kCbAc0 + k]) || any_level(mb.words[kCrAc0 + k]);
  }
  mb.cbp_chroma = chroma_ac ? 2 : (chroma_dc || chance(5)) ? 1 : 0;

  const bool has_delta = i16 || mb.cbp_luma != 0 || mb.cbp_chroma != 0;
  mb.qp_delta          = has_delta ? (chance(70) ? rand_int(-2, 2) : rand_int(-26, 25)) : 0;

  for (int w = 0; w < kWords; w++) {
    if (any_level(mb.words[w])) mb.coded |= 1u << w;
  }
  return mb;
}

// -----------------------------------------------------------------------------
// Macroblock layer, clause 7.3.5, written with the model's bit writer
// -----------------------------------------------------------------------------
struct Counts {
  int luma[16] = {};  // by 4x4 block index in coding order
  int cb[4]    = {};
  int cr[4]    = {};
};

int luma_index(int x, int y) { return (y / 2) * 8 + (x / 2) * 4 + (y % 2) * 2 + (x % 2); }

int cbp_code(bool intra, int cbp) {
  const int *table = intra ? kCbpIntra : kCbpInter;
  for (int k = 0; k < 48; k++)
    if (table[k] == cbp) return k;
  std::abort();
}

// Slice data under CABAC with the model's binarization and arithmetic coder.
// The bit count of a macroblock is that of the encoder specification: coder
// shifts, plus the flush end, alignment and samples of every I_PCM macroblock.
void write_slice_cabac(pav_model::BitWriter &bw, int64_t &bins) {
  using pav_model::CabacMacroblock;
  using pav_model::CabacNeighbour;
  using pav_model::MbType;
  static const MbType kTypes[] = {MbType::P_SKIP,  MbType::P_16X16, MbType::P_16X8,
                                  MbType::P_8X16,  MbType::P_8X8,   MbType::I_16X16,
                                  MbType::I_4X4,   MbType::I_PCM};
  const Config &c       = g.cfg;
  const bool    p_slice = (c.frame_type == 2);

  while (!bw.byte_aligned()) bw.u(1, 1);
  auto coder = std::make_unique<pav_model::CabacEncoder>(pav_model::standard_cabac_tables());
  coder->init_contexts(c.qp, p_slice ? 1 : 0);
  coder->start(bw);
  const int limit = std::min(g.check_limit, kLimitCap);

  std::vector<CabacNeighbour> states(g.mbs.size());
  bool                        previous_delta = false;
  int64_t                     pcm_bits       = 0;
  g.mb_bits.assign(g.mbs.size(), 0);
  for (size_t n = 0; n < g.mbs.size(); n++) {
    Mb        &mb   = g.mbs[n];
    const int  mb_x = int(n) % g.width_mbs;
    const int  mb_y = int(n) / g.width_mbs;
    const bool i16  = (mb.type == kI16x16);
    mb.rewound      = false;

    CabacMacroblock syntax = {};
    syntax.type            = kTypes[mb.type];
    syntax.p_slice         = p_slice;
    syntax.end_of_slice    = (n + 1 == g.mbs.size());
    if (mb.type != kSkip && mb.type != kIPcm) {
      syntax.intra16_mode = mb.i16_mode;
      syntax.chroma_mode  = mb.chroma_mode;
      syntax.cbp_luma     = mb.cbp_luma;
      syntax.cbp_chroma   = mb.cbp_chroma;
      syntax.qp_delta     = mb.qp_delta;
      for (int blk = 0; blk < 16; blk++) {
        const int x      = (blk & 1) | ((blk >> 1) & 2);
        const int y      = ((blk >> 1) & 1) | ((blk >> 2) & 2);
        const int raster = 4 * y + x;
        // A predicted mode past every real mode makes the remaining mode equal rem
        syntax.intra4_predicted[raster] = 9;
        syntax.intra4_modes[raster]     = mb.prev[blk] ? 9 : mb.rem[blk];
        for (int k = 0; k < 16; k++) syntax.luma[raster][k] = mb.words[kLumaAc0 + blk][k];
      }
      for (int k = 0; k < 16; k++) syntax.luma_dc[k] = mb.words[kLumaDc][k];
      for (int part = 0; part < 4; part++) {
        syntax.mvd_x[part] = mb.mvd[part][0];
        syntax.mvd_y[part] = mb.mvd[part][1];
      }
      for (int k = 0; k < 4; k++) {
        syntax.chroma_dc[0][k] = mb.words[kCbDc][k];
        syntax.chroma_dc[1][k] = mb.words[kCrDc][k];
        for (int pos = 0; pos < 16; pos++) {
          syntax.chroma_ac[0][k][pos] = mb.words[kCbAc0 + k][pos];
          syntax.chroma_ac[1][k][pos] = mb.words[kCrAc0 + k][pos];
        }
      }
    }

    const CabacNeighbour none;
    const CabacNeighbour &left = mb_x > 0 ? states[n - 1] : none;
    const CabacNeighbour &top  = mb_y > 0 ? states[n - size_t(g.width_mbs)] : none;
    std::vector<pav_model::CabacBin> mb_bins =
        pav_model::cabac_macroblock_bins(syntax, left, top, previous_delta);
    mb.bound = 0;
    for (const pav_model::CabacBin &bin : mb_bins) {
      if (bin.kind == pav_model::BinKind::DECISION) mb.bound += 6;
      else if (bin.kind == pav_model::BinKind::BYPASS) mb.bound += 1;
      else mb.bound += bin.value ? 10 : 1;
    }
    if (g.check_mode == kCheckChance)
      mb.check = mb.type != kSkip && mb.type != kIPcm && mb.bound > limit && chance(g.check_percent);

    // A flagged macroblock is coded from a copy of the coder and the bits
    const auto                 saved_coder = std::make_unique<pav_model::CabacEncoder>(*coder);
    const pav_model::BitWriter saved_bits  = bw;
    const int64_t              shift_base  = coder->shifts();
    bool                       pcm_words   = (mb.type == kIPcm);
    for (int pass = 0; pass < 2; pass++) {
      for (size_t k = 0; k < mb_bins.size(); k++) {
        coder->encode(mb_bins[k]);
        const bool pcm_end = mb_bins[k].kind == pav_model::BinKind::TERMINATE &&
                             mb_bins[k].value != 0 && k + 1 != mb_bins.size();
        if (!pcm_end) continue;
        const size_t start = bw.bit_count();
        while (!bw.byte_aligned()) bw.u(1, 0);
        for (int sample = 0; sample < 384; sample++)
          bw.u(8, uint32_t(mb.rewound ? mb.pcm[sample / 16][sample % 16]
                                      : mb.words[sample / 16][sample % 16]));
        pcm_bits += 3 + int64_t(bw.bit_count() - start);
        coder->start(bw);
      }
      if (pass == 0) mb.count = int(coder->shifts() - shift_base);
      if (pass == 1 || !mb.check || mb.count <= limit) break;

      // Rewind and code the macroblock as I_PCM
      coder             = std::make_unique<pav_model::CabacEncoder>(*saved_coder);
      bw                = saved_bits;
      mb.rewound        = true;
      pcm_words         = true;
      syntax            = {};
      syntax.type       = MbType::I_PCM;
      syntax.p_slice    = p_slice;
      syntax.end_of_slice = (n + 1 == g.mbs.size());
      mb_bins           = pav_model::cabac_macroblock_bins(syntax, left, top, previous_delta);
    }
    states[n]      = pav_model::cabac_neighbour(syntax);
    previous_delta = (i16 || mb.cbp_luma != 0 || mb.cbp_chroma != 0) && !pcm_words &&
                     mb.type != kSkip && mb.qp_delta != 0;
    g.mb_bits[n]   = int(coder->shifts() + pcm_bits);
  }
  while (!bw.byte_aligned()) bw.u(1, 0);
  bins = coder->bins();
}

void write_slice(pav_model::BitWriter &bw) {
  const Config &c       = g.cfg;
  const bool    p_slice = (c.frame_type == 2);
  const bool    idr     = (c.frame_type == 0);

  bw.ue(0);
  bw.ue(p_slice ? 5 : 7);
  bw.ue(0);
  bw.u(4, uint32_t(c.frame_num));
  if (idr) bw.ue(uint32_t(c.idr_pic_id));
  if (p_slice) {
    bw.u(1, 0);  // num_ref_idx_active_override_flag
    bw.u(1, 0);  // ref_pic_list_modification_flag_l0
  }
  if (idr) {
    bw.u(1, 0);
    bw.u(1, 0);
  } else {
    bw.u(1, 0);
  }
  if (c.entropy != 0 && p_slice) bw.ue(0);  // cabac_init_idc
  bw.se(c.qp - 26);
  bw.ue(uint32_t(c.deblock_idc));
  if (c.deblock_idc != 1) {
    bw.se(c.alpha);
    bw.se(c.beta);
  }
  // Hd: the bytes so far, the start code and NAL header, the slice header bits
  // and the prevention bytes of its whole bytes
  pav_model::BitWriter whole_bytes;
  for (size_t k = 0; k < bw.bit_count() / 8; k++) whole_bytes.u(8, bw.bytes()[k]);
  const size_t escaped = pav_model::nal_wrap(3, 5, whole_bytes.bytes()).size() - 5 - bw.bit_count() / 8;
  g.header_bits = int64_t(8 * g.expected.size() + 8 * 5 + bw.bit_count() + 8 * escaped);
  if (c.entropy != 0) {
    write_slice_cabac(bw, g.cabac_bins);
    return;
  }

  const size_t        data_start = bw.bit_count();
  std::vector<Counts> counts(g.mbs.size());
  int                 skip_run = 0;
  g.mb_bits.assign(g.mbs.size(), 0);

  for (size_t n = 0; n < g.mbs.size(); n++) {
    const Mb  &mb   = g.mbs[n];
    Counts    &cnt  = counts[n];
    const int  mb_x = int(n) % g.width_mbs;
    const int  mb_y = int(n) / g.width_mbs;
    const bool last = (n + 1 == g.mbs.size());

    if (mb.type == kSkip) {
      skip_run++;
      if (last) bw.ue(uint32_t(skip_run));
      g.mb_bits[n] = int(bw.bit_count() - data_start);
      continue;
    }
    if (p_slice) {
      bw.ue(uint32_t(skip_run));
      skip_run = 0;
    }
    const bool intra = (mb.type >= kI16x16);
    int        type_code;
    switch (mb.type) {
      case kP16x16: type_code = 0; break;
      case kP16x8: type_code = 1; break;
      case kP8x16: type_code = 2; break;
      case kP8x8: type_code = 3; break;
      case kI4x4: type_code = 0; break;
      case kIPcm: type_code = 25; break;
      default:
        type_code = 1 + mb.i16_mode + 4 * mb.cbp_chroma + (mb.cbp_luma ? 12 : 0);
        break;
    }
    if (p_slice && intra) type_code += 5;
    bw.ue(uint32_t(type_code));

    if (mb.type == kIPcm) {
      while (!bw.byte_aligned()) bw.u(1, 0);
      for (int s = 0; s < 384; s++) bw.u(8, uint32_t(mb.words[s / 16][s % 16]));
      for (int k = 0; k < 16; k++) cnt.luma[k] = 16;
      for (int k = 0; k < 4; k++) cnt.cb[k] = cnt.cr[k] = 16;
      g.mb_bits[n] = int(bw.bit_count() - data_start);
      continue;
    }

    if (mb.type == kI4x4) {
      for (int k = 0; k < 16; k++) {
        bw.u(1, uint32_t(mb.prev[k]));
        if (!mb.prev[k]) bw.u(3, uint32_t(mb.rem[k]));
      }
    }
    if (intra) bw.ue(uint32_t(mb.chroma_mode));
    int parts = 0;
    if (mb.type == kP16x16) parts = 1;
    if (mb.type == kP16x8 || mb.type == kP8x16) parts = 2;
    if (mb.type == kP8x8) {
      parts = 4;
      for (int k = 0; k < 4; k++) bw.ue(0);
    }
    for (int part = 0; part < parts; part++) {
      bw.se(mb.mvd[part][0]);
      bw.se(mb.mvd[part][1]);
    }
    const bool i16 = (mb.type == kI16x16);
    const int  cbp = mb.cbp_luma | (mb.cbp_chroma << 4);
    if (!i16) bw.ue(uint32_t(cbp_code(intra, cbp)));
    if (i16 || cbp != 0) bw.se(mb.qp_delta);

    // Neighbour counts
    auto luma_nc = [&](int blk) {
      const int x = (blk & 1) | ((blk >> 1) & 2);
      const int y = ((blk >> 1) & 1) | ((blk >> 2) & 2);
      int       na = 0, nb = 0;
      bool      aa = true, ab = true;
      if (x > 0) na = cnt.luma[luma_index(x - 1, y)];
      else if (mb_x > 0) na = counts[n - 1].luma[luma_index(3, y)];
      else aa = false;
      if (y > 0) nb = cnt.luma[luma_index(x, y - 1)];
      else if (mb_y > 0) nb = counts[n - g.width_mbs].luma[luma_index(x, 3)];
      else ab = false;
      return pav_model::cavlc_nc(na, nb, aa, ab);
    };
    auto chroma_nc = [&](int comp, int blk) {
      const int x = blk & 1, y = blk >> 1;
      auto      sel = [&](const Counts &cc) { return comp ? cc.cr : cc.cb; };
      int       na = 0, nb = 0;
      bool      aa = true, ab = true;
      if (x > 0) na = sel(cnt)[blk - 1];
      else if (mb_x > 0) na = sel(counts[n - 1])[1 + 2 * y];
      else aa = false;
      if (y > 0) nb = sel(cnt)[blk - 2];
      else if (mb_y > 0) nb = sel(counts[n - g.width_mbs])[2 + x];
      else ab = false;
      return pav_model::cavlc_nc(na, nb, aa, ab);
    };

    if (i16) pav_model::write_residual_block_cavlc(bw, mb.words[kLumaDc], 0, 15, luma_nc(0));
    for (int blk = 0; blk < 16; blk++) {
      if (!((mb.cbp_luma >> (blk / 4)) & 1)) continue;
      cnt.luma[blk] = pav_model::write_residual_block_cavlc(bw, mb.words[kLumaAc0 + blk],
                                                            i16 ? 1 : 0, 15, luma_nc(blk));
    }
    if (mb.cbp_chroma != 0) {
      pav_model::write_residual_block_cavlc(bw, mb.words[kCbDc], 0, 3, -1);
      pav_model::write_residual_block_cavlc(bw, mb.words[kCrDc], 0, 3, -1);
    }
    if (mb.cbp_chroma == 2) {
      for (int comp = 0; comp < 2; comp++) {
        for (int blk = 0; blk < 4; blk++) {
          const int nc = chroma_nc(comp, blk);
          const int tc = pav_model::write_residual_block_cavlc(
              bw, mb.words[(comp ? kCrAc0 : kCbAc0) + blk], 1, 15, nc);
          (comp ? cnt.cr : cnt.cb)[blk] = tc;
        }
      }
    }
    g.mb_bits[n] = int(bw.bit_count() - data_start);
  }
  bw.trailing_bits();
}

void append(const std::vector<uint8_t> &bytes) {
  g.expected.insert(g.expected.end(), bytes.begin(), bytes.end());
}

void build_expected() {
  const Config &c = g.cfg;
  g.expected.clear();
  if (c.send_ps) {
    const int crop_right  = (16 * g.width_mbs - c.width) / 2;
    const int crop_bottom = (16 * g.height_mbs - c.height) / 2;
    const bool crop       = crop_right != 0 || crop_bottom != 0;

    pav_model::BitWriter sps;
    sps.u(8, 77);
    sps.u(8, 0x40);
    sps.u(8, 40);
    sps.ue(0);
    sps.ue(0);
    sps.ue(2);
    sps.ue(1);
    sps.u(1, 0);
    sps.ue(uint32_t(g.width_mbs - 1));
    sps.ue(uint32_t(g.height_mbs - 1));
    sps.u(1, 1);
    sps.u(1, 1);
    sps.u(1, crop);
    if (crop) {
      sps.ue(0);
      sps.ue(uint32_t(crop_right));
      sps.ue(0);
      sps.ue(uint32_t(crop_bottom));
    }
    sps.u(1, 0);
    sps.trailing_bits();
    append(pav_model::nal_wrap(3, 7, sps.bytes()));

    pav_model::BitWriter pps;
    pps.ue(0);
    pps.ue(0);
    pps.u(1, uint32_t(c.entropy));
    pps.u(1, 0);
    pps.ue(0);
    pps.ue(0);
    pps.ue(0);
    pps.u(1, 0);
    pps.u(2, 0);
    pps.se(0);
    pps.se(0);
    pps.se(c.cqp_offset);
    pps.u(1, 1);
    pps.u(1, 0);
    pps.u(1, 0);
    pps.trailing_bits();
    append(pav_model::nal_wrap(3, 8, pps.bytes()));
  }
  pav_model::BitWriter slice;
  write_slice(slice);
  g.zero_words = 0;
  if (c.entropy == 0) {
    append(pav_model::nal_wrap(3, c.frame_type == 0 ? 5 : 1, slice.bytes()));
    return;
  }
  std::vector<uint8_t> nal = pav_model::nal_wrap(3, c.frame_type == 0 ? 5 : 1, slice.bytes());
  g.zero_words = pav_model::cabac_zero_words(g.cabac_bins, g.width_mbs * g.height_mbs,
                                             int64_t(nal.size()) - 4);
  for (int k = 0; k < g.zero_words; k++) nal.insert(nal.end(), {0x00, 0x00, 0x03});
  append(nal);
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI functions
// -----------------------------------------------------------------------------
extern "C" {

// I_PCM check of the next CABAC frame: mode of CheckMode, percent of the
// macroblocks whose bound passes the limit that are flagged, IPCM_LIMIT
void ec_check_config(int mode, int percent, int limit) {
  g.check_mode    = mode;
  g.check_percent = percent;
  g.check_limit   = limit;
}

int ec_gen_frame(int seed, int width, int height, int frame_type, int frame_num, int idr_pic_id,
                 int qp, int send_ps, int deblock_idc, int alpha, int beta, int cqp_offset,
                 int style, int entropy) {
  g.rng.seed(uint32_t(seed));
  g.cfg        = Config{width,       height, frame_type, frame_num,  idr_pic_id, qp,   send_ps,
                        deblock_idc, alpha,  beta,       cqp_offset, 0,          style, entropy};
  g.width_mbs  = (width + 15) / 16;
  g.height_mbs = (height + 15) / 16;
  g.mbs.clear();
  for (int n = 0; n < g.width_mbs * g.height_mbs; n++) {
    g.mbs.push_back(random_mb(frame_type == 2, style));
    Mb &mb = g.mbs.back();
    for (int w = 0; w < 24; w++)
      for (int k = 0; k < 16; k++) mb.pcm[w][k] = rand_int(0, 255);
  }
  if (entropy == 0) g.check_mode = kCheckNone;
  if (g.check_mode == kCheckNone) g.check_limit = kLimitCap;

  // One flagged macroblock with the limit at its count, or one below it: the
  // counts come from a first coding without flags
  if (g.check_mode == kCheckAtLimit || g.check_mode == kCheckOver) {
    const int mode  = g.check_mode;
    g.check_mode    = kCheckNone;
    g.check_limit   = kLimitCap;
    build_expected();
    std::vector<size_t> candidates;
    for (size_t n = 0; n < g.mbs.size(); n++) {
      const Mb &mb = g.mbs[n];
      if (mb.type != kSkip && mb.type != kIPcm && mb.count > 1 && mb.count < kLimitCap &&
          mb.bound > mb.count)
        candidates.push_back(n);
    }
    if (!candidates.empty()) {
      Mb &target    = g.mbs[candidates[size_t(rand_int(0, int(candidates.size()) - 1))]];
      target.check  = true;
      g.check_limit = mode == kCheckAtLimit ? target.count : target.count - 1;
    }
  }
  build_expected();
  g.check_mode = kCheckNone;
  return int(g.mbs.size());
}

// IPCM_LIMIT for the frame just generated
int ec_check_limit() { return g.check_limit; }

// 0 flagged, 1 bound, 2 rewound to I_PCM, 3 count as coded without a rewind
int ec_mb_check(int mb, int field) {
  const Mb &m = g.mbs.at(size_t(mb));
  switch (field) {
    case 0: return m.check;
    case 1: return m.bound;
    case 2: return m.rewound;
    case 3: return m.count;
    default: break;
  }
  std::abort();
}

int ec_mb_pcm(int mb, int word, int pos) { return g.mbs.at(size_t(mb)).pcm[word][pos]; }

// Access unit size before filler data
int ec_au_size() { return int(g.expected.size()); }

// Filler data NAL unit of total bytes (start code included)
void ec_add_filler(int total) {
  std::vector<uint8_t> rbsp(size_t(total - 6), 0xff);
  rbsp.push_back(0x80);
  append(pav_model::nal_wrap(0, 12, rbsp));
}

int ec_expected_size() { return int(g.expected.size()); }
int ec_zero_words() { return g.zero_words; }
int ec_header_bits() { return int(g.header_bits); }
int ec_expected_byte(int index) { return g.expected.at(size_t(index)); }
int ec_expected_mb_bits(int mb) { return g.mb_bits.at(size_t(mb)); }

// Header fields: 0 type, 1 intra16 mode, 2 chroma mode, 3 cbp luma, 4 cbp chroma,
// 5 qp delta, 6 coded words, 7 prev flags, 8..23 rem modes, 24..31 mvd x/y
int ec_mb_field(int mb, int field) {
  const Mb &m = g.mbs.at(size_t(mb));
  switch (field) {
    case 0: return m.type;
    case 1: return m.i16_mode;
    case 2: return m.chroma_mode;
    case 3: return m.cbp_luma;
    case 4: return m.cbp_chroma;
    case 5: return m.qp_delta;
    case 6: return int(m.coded);
    case 7: {
      int flags = 0;
      for (int k = 0; k < 16; k++) flags |= m.prev[k] << k;
      return flags;
    }
    default: break;
  }
  if (field >= 8 && field < 24) return m.rem[field - 8];
  if (field >= 24 && field < 32) return m.mvd[(field - 24) / 2][(field - 24) % 2];
  std::abort();
}

int ec_mb_level(int mb, int word, int pos) { return g.mbs.at(size_t(mb)).words[word][pos]; }
}

// -----------------------------------------------------------------------------
// Single residual blocks with code table coverage
// -----------------------------------------------------------------------------
namespace {

struct Block {
  int32_t          levels[16] = {};
  int              kind       = 0;  // 0 4x4, 1 AC, 2 chroma DC
  int              nc         = 0;
  std::vector<int> bits;
};

Block        g_block;
std::mt19937 g_block_rng;
int          g_token_hits[5][17][4];
int          g_zeros_hits[2][16][16];
int          g_run_hits[8][15];
int          g_level_hits[7][3];  // suffixLength, plain or escape by prefix 14 or 15
int          g_largest_hits;

int block_rand(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(g_block_rng); }

const int kMagnitudes[] = {2,   3,   4,   5,   7,   8,   9,   14,  15,  16,   17,   22,
                           23,  29,  30,  31,  32,  46,  47,  59,  60,  61,   94,   95,
                           119, 120, 121, 190, 191, 239, 240, 241, 382, 383,  479,  480,
                           481, 500, 959, 960, 961, 1500, 2000, 2047, 2048, 2062, 2063};

int32_t block_level(bool big_only) {
  int magnitude;
  if (big_only || block_rand(0, 3) == 0) {
    magnitude = kMagnitudes[block_rand(0, int(sizeof(kMagnitudes) / sizeof(int)) - 1)];
  } else {
    magnitude = block_rand(2, 12);
  }
  return block_rand(0, 1) ? magnitude : -magnitude;
}

void note_coverage(int table) {
  const int first = g_block.kind == 1 ? 1 : 0;
  const int last  = g_block.kind == 2 ? 3 : 15;
  int       pos[16];
  int       total = 0;
  for (int k = last; k >= first; k--)
    if (g_block.levels[k] != 0) pos[total++] = k;
  int ones = 0;
  while (ones < total && ones < 3 && std::abs(g_block.levels[pos[ones]]) == 1) ones++;
  g_token_hits[table][total][ones]++;
  if (total == 0) return;
  const int zeros = pos[0] + 1 - first - total;
  if (total < last - first + 1) g_zeros_hits[g_block.kind == 2][total][zeros]++;
  // Level codes by suffixLength, following clause 9.2.2.1
  int suffix_length = (total > 10 && ones < 3) ? 1 : 0;
  for (int k = ones; k < total; k++) {
    const int level = g_block.levels[pos[k]];
    int       code  = level > 0 ? 2 * level - 2 : -2 * level - 1;
    if (k == ones && ones < 3) code -= 2;
    int kind = 0;
    if (suffix_length == 0 && code >= 30) kind = 2;
    else if (suffix_length == 0 && code >= 14) kind = 1;
    else if (suffix_length > 0 && code >= (15 << suffix_length)) kind = 2;
    g_level_hits[suffix_length][kind]++;
    if (std::abs(level) == kLevelMax) g_largest_hits++;
    if (suffix_length == 0) suffix_length = 1;
    if (std::abs(level) > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
  }

  int left = zeros;
  for (int k = 0; k < total - 1 && left > 0; k++) {
    const int run = pos[k] - pos[k + 1] - 1;
    g_run_hits[std::min(left, 7)][run]++;
    left -= run;
  }
}

}  // namespace

extern "C" {

void ec_block_seed(int seed) {
  g_block_rng.seed(uint32_t(seed));
  for (auto &a : g_token_hits)
    for (auto &b : a)
      for (int &c : b) c = 0;
  for (auto &a : g_zeros_hits)
    for (auto &b : a)
      for (int &c : b) c = 0;
  for (auto &a : g_run_hits)
    for (int &c : a) c = 0;
  for (auto &a : g_level_hits)
    for (int &c : a) c = 0;
  g_largest_hits = 0;
}

// A block of the given nC table (0..3, 4 chroma DC) with total coefficients, trailing
// ones and total zeros; a negative argument leaves that choice random.
int ec_block_gen(int table, int total, int ones, int zeros, int big) {
  Block &b = g_block;
  b        = Block{};
  if (table == 4) {
    b.kind = 2;
    b.nc   = -1;
  } else {
    b.kind = block_rand(0, 1);
    const int lo[4] = {0, 2, 4, 8};
    const int hi[4] = {1, 3, 7, 16};
    b.nc            = block_rand(lo[table], hi[table]);
  }
  const int first = b.kind == 1 ? 1 : 0;
  const int last  = b.kind == 2 ? 3 : 15;
  const int size  = last - first + 1;
  if (total > size || (b.kind == 1 && total >= 0 && zeros > size - total)) {
    b.kind = 0;
    return ec_block_gen(table, total, ones, zeros, big);
  }
  if (total < 0) total = block_rand(0, size);
  if (ones < 0) ones = block_rand(0, std::min(3, total));
  ones = std::min(ones, total);
  if (zeros < 0 || zeros > size - total) zeros = total == 0 ? 0 : block_rand(0, size - total);
  if (total == 0) zeros = 0;

  // Highest coded position, then the others below it
  if (total > 0) {
    const int top = first + total + zeros - 1;
    std::vector<int> below;
    for (int k = first; k < top; k++) below.push_back(k);
    std::shuffle(below.begin(), below.end(), g_block_rng);
    std::vector<int> chosen(below.begin(), below.begin() + (total - 1));
    chosen.push_back(top);
    std::sort(chosen.rbegin(), chosen.rend());
    for (int k = 0; k < total; k++) {
      int32_t level;
      if (k < ones) level = block_rand(0, 1) ? 1 : -1;
      else if (k == ones && ones < 3) level = block_level(big != 0);
      else level = block_rand(0, 3) == 0 ? (block_rand(0, 1) ? 1 : -1) : block_level(big != 0);
      b.levels[chosen[size_t(k)]] = level;
    }
  }
  note_coverage(table);

  pav_model::BitWriter bw;
  pav_model::write_residual_block_cavlc(bw, b.levels, first, last, b.nc);
  const std::vector<uint8_t> &bytes = bw.bytes();
  for (size_t k = 0; k < bw.bit_count(); k++) b.bits.push_back((bytes[k / 8] >> (7 - k % 8)) & 1);
  return int(b.bits.size());
}

int ec_block_kind() { return g_block.kind; }
int ec_block_level(int pos) { return g_block.levels[pos]; }
int ec_block_bit(int index) { return g_block.bits.at(size_t(index)); }

// Code table entries never exercised, each printed
int ec_block_missing() {
  int missing = 0;
  for (int table = 0; table < 5; table++) {
    const int most = table == 4 ? 4 : 16;
    for (int total = 0; total <= most; total++)
      for (int ones = 0; ones <= std::min(3, total); ones++)
        if (!g_token_hits[table][total][ones]) {
          std::printf("coeff_token table %d total %d ones %d never coded\n", table, total, ones);
          missing++;
        }
  }
  for (int dc = 0; dc < 2; dc++) {
    const int size = dc ? 4 : 16;
    for (int total = 1; total < size; total++)
      for (int zeros = 0; zeros <= size - total; zeros++)
        if (!g_zeros_hits[dc][total][zeros]) {
          std::printf("total_zeros %s total %d zeros %d never coded\n", dc ? "chroma DC" : "4x4",
                      total, zeros);
          missing++;
        }
  }
  for (int left = 1; left <= 7; left++)
    for (int run = 0; run <= (left == 7 ? 14 : left); run++)
      if (!g_run_hits[left][run]) {
        std::printf("run_before zeros left %d run %d never coded\n", left, run);
        missing++;
      }
  for (int suffix_length = 0; suffix_length <= 6; suffix_length++)
    for (int kind = 0; kind < 3; kind++)
      if (!g_level_hits[suffix_length][kind] && (kind != 1 || suffix_length == 0)) {
        std::printf("level with suffixLength %d %s never coded\n", suffix_length,
                    kind == 0 ? "without escape" : kind == 1 ? "at prefix 14" : "at prefix 15");
        missing++;
      }
  if (!g_largest_hits) {
    std::printf("level magnitude %d never coded\n", kLevelMax);
    missing++;
  }
  return missing;
}
}
