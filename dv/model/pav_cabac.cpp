// -----------------------------------------------------------------------------
// pav_cabac.cpp
// CABAC arithmetic encoder, binarization and context selection
// -----------------------------------------------------------------------------
#include "pav_model.h"

#include <cstdlib>

namespace pav_model {

// -----------------------------------------------------------------------------
// Context initialization, clause 9.3.1.1
// -----------------------------------------------------------------------------
CabacContext cabac_init_context(int m, int n, int slice_qp) {
  const int qp      = slice_qp < 0 ? 0 : (slice_qp > 51 ? 51 : slice_qp);
  const int product = m * qp;
  // floor division, the standard's >> on a negative product
  const int scaled  = product >= 0 ? product >> 4 : -((-product + 15) >> 4);
  int       pre     = scaled + n;
  pre               = pre < 1 ? 1 : (pre > 126 ? 126 : pre);
  CabacContext context;
  if (pre <= 63) {
    context.state = uint8_t(63 - pre);
    context.mps   = 0;
  } else {
    context.state = uint8_t(pre - 64);
    context.mps   = 1;
  }
  return context;
}

// -----------------------------------------------------------------------------
// Arithmetic encoder, clause 9.3.4
// -----------------------------------------------------------------------------
CabacEncoder::CabacEncoder(const CabacTables &tables) : tables_(tables) {}

void CabacEncoder::init_contexts(int slice_qp, int init_type) {
  for (int index = 0; index < cabac_context_count; index++)
    contexts_[index] = cabac_init_context(tables_.m[init_type][index], tables_.n[init_type][index],
                                          slice_qp);
  // end_of_slice_flag has no m and n. Clause 9.3.1.1 gives it pStateIdx 63 and valMPS 0.
  contexts_[276].state = 63;
  contexts_[276].mps   = 0;
}

void CabacEncoder::start(BitWriter &out) {
  out_         = &out;
  low_         = 0;
  range_       = 510;
  outstanding_ = 0;
  first_bit_   = true;
}

void CabacEncoder::put_bit(int bit) {
  if (first_bit_) {
    first_bit_ = false;
  } else {
    out_->u(1, uint32_t(bit));
  }
  for (; outstanding_ > 0; outstanding_--) out_->u(1, uint32_t(1 - bit));
}

void CabacEncoder::renormalize() {
  while (range_ < 256) {
    if (low_ < 256) {
      put_bit(0);
    } else if (low_ >= 512) {
      low_ -= 512;
      put_bit(1);
    } else {
      low_ -= 256;
      outstanding_++;
    }
    range_ <<= 1;
    low_ <<= 1;
    shifts_++;
  }
}

void CabacEncoder::encode_with_range(int range_lps, bool lps) {
  range_ -= range_lps;
  if (lps) {
    low_ += range_;
    range_ = range_lps;
  }
  bins_++;
  renormalize();
}

void CabacEncoder::encode_decision(int context, int bin) { encode_decision(contexts_[context], bin); }

void CabacEncoder::encode_decision(CabacContext &state, int bin) {
  const int     range_lps = tables_.range_lps[state.state][(range_ >> 6) & 3];
  const bool    lps       = bin != state.mps;
  if (lps) {
    if (state.state == 0) state.mps = uint8_t(1 - state.mps);
    state.state = tables_.next_state_lps[state.state];
  } else {
    state.state = tables_.next_state_mps[state.state];
  }
  encode_with_range(range_lps, lps);
}

void CabacEncoder::encode_bypass(int bin) {
  low_ <<= 1;
  if (bin) low_ += range_;
  if (low_ >= 1024) {
    put_bit(1);
    low_ -= 1024;
  } else if (low_ < 512) {
    put_bit(0);
  } else {
    low_ -= 512;
    outstanding_++;
  }
  shifts_++;
  bins_++;
}

void CabacEncoder::encode_terminate(int bin) {
  range_ -= 2;
  bins_++;
  if (bin) {
    low_ += range_;
    flush();
  } else {
    renormalize();
  }
}

// The last bit written is 1. It is the rbsp_stop_one_bit at the end of the slice.
void CabacEncoder::flush() {
  range_ = 2;
  renormalize();
  put_bit((low_ >> 9) & 1);
  out_->u(2, uint32_t(((low_ >> 7) & 3) | 1));
}

CabacEncoder::Checkpoint CabacEncoder::checkpoint() const {
  Checkpoint saved;
  for (int k = 0; k < cabac_context_count; k++) saved.contexts[k] = contexts_[k];
  saved.low         = low_;
  saved.range       = range_;
  saved.outstanding = outstanding_;
  saved.first_bit   = first_bit_;
  saved.shifts      = shifts_;
  saved.bins        = bins_;
  return saved;
}

void CabacEncoder::restore(const Checkpoint &saved) {
  for (int k = 0; k < cabac_context_count; k++) contexts_[k] = saved.contexts[k];
  low_         = saved.low;
  range_       = saved.range;
  outstanding_ = saved.outstanding;
  first_bit_   = saved.first_bit;
  shifts_      = saved.shifts;
  bins_        = saved.bins;
}

void CabacEncoder::encode(const CabacBin &bin) {
  switch (bin.kind) {
    case BinKind::DECISION: encode_decision(bin.context, bin.value); break;
    case BinKind::BYPASS:   encode_bypass(bin.value); break;
    default:                encode_terminate(bin.value); break;
  }
}

// -----------------------------------------------------------------------------
// Binarization and context selection, clauses 9.3.2 and 9.3.3.1
// -----------------------------------------------------------------------------
namespace {

// ctxIdxOffset, table 9-34
constexpr int skip_offset          = 11;
constexpr int type_i_offset        = 3;
constexpr int type_p_prefix_offset = 14;
constexpr int type_p_suffix_offset = 17;
constexpr int sub_type_offset      = 21;
constexpr int mvd_x_offset         = 40;
constexpr int mvd_y_offset         = 47;
constexpr int qp_delta_offset      = 60;
constexpr int chroma_mode_offset   = 64;
constexpr int prev_mode_offset     = 68;
constexpr int rem_mode_offset      = 69;
constexpr int cbp_luma_offset      = 73;
constexpr int cbp_chroma_offset    = 77;
constexpr int coded_flag_offset    = 85;
constexpr int significant_offset   = 105;
constexpr int last_offset          = 166;
constexpr int level_offset         = 227;
constexpr int terminate_context    = 276;

// ctxBlockCatOffset, table 9-40
constexpr int coded_flag_category[5]  = {0, 4, 8, 12, 16};
constexpr int significant_category[5] = {0, 15, 29, 44, 47};
constexpr int level_category[5]       = {0, 10, 20, 30, 39};

// luma4x4BlkIdx to 4x4 block column and row, clause 6.4.3
constexpr int block_x_of[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
constexpr int block_y_of[16] = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};

enum Category { LUMA_DC = 0, LUMA_AC = 1, LUMA_4X4 = 2, CHROMA_DC = 3, CHROMA_AC = 4 };

bool is_intra(MbType type) {
  return type == MbType::I_16X16 || type == MbType::I_4X4 || type == MbType::I_PCM;
}

class Binarizer {
 public:
  Binarizer(const CabacMacroblock &mb, const CabacNeighbour &left, const CabacNeighbour &top,
            std::vector<CabacBin> &bins)
      : mb_(mb), left_(left), top_(top), bins_(bins) {}

  void skip_flag(bool skip);
  void mb_type();
  void sub_mb_types();
  void vector_differences();
  void intra4x4_modes();
  void chroma_mode();
  void coded_block_pattern();
  void qp_delta(bool previous_delta);
  void residual();
  void end_of_slice() { terminate(mb_.end_of_slice); }

 private:
  void decision(int context, int value) {
    bins_.push_back({uint16_t(context), BinKind::DECISION, uint8_t(value ? 1 : 0)});
  }
  void bypass(int value) { bins_.push_back({0, BinKind::BYPASS, uint8_t(value ? 1 : 0)}); }
  void terminate(int value) {
    bins_.push_back({terminate_context, BinKind::TERMINATE, uint8_t(value ? 1 : 0)});
  }
  void exp_golomb(int value, int k);
  void intra16_suffix(int offset, bool p_slice);
  void vector_component(int value, int offset, int neighbour_sum);
  int  luma_condition(int neighbour_x, int neighbour_y, const CabacNeighbour &neighbour) const;
  int  coded_flag_increment(Category category, int component, int block) const;
  void block(Category category, int component, int block, const int32_t *levels, int count);

  const CabacMacroblock &mb_;
  const CabacNeighbour  &left_;
  const CabacNeighbour  &top_;
  std::vector<CabacBin> &bins_;

  // state of the current macroblock as its own blocks are coded
  uint16_t mvd_x_[16]          = {};
  uint16_t mvd_y_[16]          = {};
  uint16_t luma_coded_         = 0;
  uint8_t  chroma_ac_coded_[2] = {};
};

// k-th order Exp-Golomb suffix of clause 9.3.2.3, bypass coded
void Binarizer::exp_golomb(int value, int k) {
  while (value >= (1 << k)) {
    bypass(1);
    value -= 1 << k;
    k++;
  }
  bypass(0);
  while (k-- > 0) bypass((value >> k) & 1);
}

// mb_skip_flag, clause 9.3.3.1.1.1
void Binarizer::skip_flag(bool skip) {
  const int a = left_.available && left_.type != MbType::P_SKIP;
  const int b = top_.available && top_.type != MbType::P_SKIP;
  decision(skip_offset + a + b, skip);
}

// Bins of an I_16x16 type after the leading 1, table 9-36; the offset is 3 in I slices
// and 17 in P slices, with the increments of clause 9.3.3.1.2
void Binarizer::intra16_suffix(int offset, bool p_slice) {
  const int luma_inc   = p_slice ? 1 : 3;
  const int chroma_inc = p_slice ? 2 : 4;
  const int mode_inc_a = p_slice ? 3 : 6;
  const int mode_inc_b = p_slice ? 3 : 7;
  terminate(0);
  decision(offset + luma_inc, mb_.cbp_luma != 0);
  decision(offset + chroma_inc, mb_.cbp_chroma != 0);
  if (mb_.cbp_chroma != 0) decision(offset + (p_slice ? 2 : 5), mb_.cbp_chroma == 2);
  decision(offset + mode_inc_a, (mb_.intra16_mode >> 1) & 1);
  decision(offset + mode_inc_b, mb_.intra16_mode & 1);
}

// mb_type, tables 9-36 and 9-37, clause 9.3.3.1.1.3
void Binarizer::mb_type() {
  if (mb_.p_slice) {
    switch (mb_.type) {
      case MbType::P_16X16:
        decision(type_p_prefix_offset, 0);
        decision(type_p_prefix_offset + 1, 0);
        decision(type_p_prefix_offset + 2, 0);
        return;
      case MbType::P_16X8:
        decision(type_p_prefix_offset, 0);
        decision(type_p_prefix_offset + 1, 1);
        decision(type_p_prefix_offset + 3, 1);
        return;
      case MbType::P_8X16:
        decision(type_p_prefix_offset, 0);
        decision(type_p_prefix_offset + 1, 1);
        decision(type_p_prefix_offset + 3, 0);
        return;
      case MbType::P_8X8:
        decision(type_p_prefix_offset, 0);
        decision(type_p_prefix_offset + 1, 0);
        decision(type_p_prefix_offset + 2, 1);
        return;
      default: break;
    }
    decision(type_p_prefix_offset, 1);
    if (mb_.type == MbType::I_4X4) {
      decision(type_p_suffix_offset, 0);
    } else if (mb_.type == MbType::I_PCM) {
      decision(type_p_suffix_offset, 1);
      terminate(1);
    } else {
      decision(type_p_suffix_offset, 1);
      intra16_suffix(type_p_suffix_offset, true);
    }
    return;
  }

  const int a = left_.available && left_.type != MbType::I_4X4;
  const int b = top_.available && top_.type != MbType::I_4X4;
  if (mb_.type == MbType::I_4X4) {
    decision(type_i_offset + a + b, 0);
  } else if (mb_.type == MbType::I_PCM) {
    decision(type_i_offset + a + b, 1);
    terminate(1);
  } else {
    decision(type_i_offset + a + b, 1);
    intra16_suffix(type_i_offset, false);
  }
}

// Four sub_mb_type P_L0_8x8, table 9-38
void Binarizer::sub_mb_types() {
  for (int part = 0; part < 4; part++) decision(sub_type_offset, 1);
}

// UEG3 with signedValFlag 1 and uCoff 9, clauses 9.3.2.3 and 9.3.3.1.1.7
void Binarizer::vector_component(int value, int offset, int neighbour_sum) {
  const int magnitude = std::abs(value);
  const int prefix    = magnitude < 9 ? magnitude : 9;
  const int first     = neighbour_sum < 3 ? 0 : (neighbour_sum <= 32 ? 1 : 2);
  for (int index = 0; index <= prefix && index < 9; index++) {
    const int increment = index == 0 ? first : (index < 4 ? index + 2 : 6);
    decision(offset + increment, index < prefix);
  }
  if (magnitude >= 9) exp_golomb(magnitude - 9, 3);
  if (value != 0) bypass(value < 0);
}

void Binarizer::vector_differences() {
  struct Part {
    int x;
    int y;
    int width;
    int height;
  };
  static const Part p16x16[1] = {{0, 0, 4, 4}};
  static const Part p16x8[2]  = {{0, 0, 4, 2}, {0, 2, 4, 2}};
  static const Part p8x16[2]  = {{0, 0, 2, 4}, {2, 0, 2, 4}};
  static const Part p8x8[4]   = {{0, 0, 2, 2}, {2, 0, 2, 2}, {0, 2, 2, 2}, {2, 2, 2, 2}};
  const Part *parts = p16x16;
  int         count = 1;
  switch (mb_.type) {
    case MbType::P_16X8:
      parts = p16x8;
      count = 2;
      break;
    case MbType::P_8X16:
      parts = p8x16;
      count = 2;
      break;
    case MbType::P_8X8:
      parts = p8x8;
      count = 4;
      break;
    default: break;
  }

  for (int part = 0; part < count; part++) {
    const Part &shape = parts[part];
    for (int component = 0; component < 2; component++) {
      const uint16_t *own  = component == 0 ? mvd_x_ : mvd_y_;
      int             sum  = 0;
      // neighbouring partitions A and B of clause 6.4.11.7
      if (shape.x > 0) {
        sum += own[4 * shape.y + shape.x - 1];
      } else if (left_.available) {
        sum += (component == 0 ? left_.mvd_x : left_.mvd_y)[4 * shape.y + 3];
      }
      if (shape.y > 0) {
        sum += own[4 * (shape.y - 1) + shape.x];
      } else if (top_.available) {
        sum += (component == 0 ? top_.mvd_x : top_.mvd_y)[12 + shape.x];
      }
      const int value = component == 0 ? mb_.mvd_x[part] : mb_.mvd_y[part];
      vector_component(value, component == 0 ? mvd_x_offset : mvd_y_offset, sum);
    }
    for (int y = shape.y; y < shape.y + shape.height; y++) {
      for (int x = shape.x; x < shape.x + shape.width; x++) {
        mvd_x_[4 * y + x] = uint16_t(std::abs(mb_.mvd_x[part]));
        mvd_y_[4 * y + x] = uint16_t(std::abs(mb_.mvd_y[part]));
      }
    }
  }
}

// prev_intra4x4_pred_mode_flag and rem_intra4x4_pred_mode, FL with the least
// significant bit first (clause 9.3.2.5)
void Binarizer::intra4x4_modes() {
  for (int block = 0; block < 16; block++) {
    const int raster    = 4 * block_y_of[block] + block_x_of[block];
    const int mode      = mb_.intra4_modes[raster];
    const int predicted = mb_.intra4_predicted[raster];
    decision(prev_mode_offset, mode == predicted);
    if (mode == predicted) continue;
    const int remaining = mode < predicted ? mode : mode - 1;
    for (int bit = 0; bit < 3; bit++) decision(rem_mode_offset, (remaining >> bit) & 1);
  }
}

// intra_chroma_pred_mode, TU with cMax 3, clause 9.3.3.1.1.8
void Binarizer::chroma_mode() {
  auto condition = [](const CabacNeighbour &neighbour) {
    return int(neighbour.available &&
               (neighbour.type == MbType::I_16X16 || neighbour.type == MbType::I_4X4) &&
               neighbour.chroma_mode != 0);
  };
  const int first = condition(left_) + condition(top_);
  for (int index = 0; index <= mb_.chroma_mode && index < 3; index++)
    decision(chroma_mode_offset + (index == 0 ? first : 3), index < mb_.chroma_mode);
}

// condTermFlagN of a coded_block_pattern luma bin for an 8x8 block of a neighbour
int Binarizer::luma_condition(int neighbour_x, int neighbour_y, const CabacNeighbour &neighbour) const {
  if (!neighbour.available || neighbour.type == MbType::I_PCM) return 0;
  if (neighbour.type == MbType::P_SKIP) return 1;
  return ((neighbour.cbp_luma >> (2 * neighbour_y + neighbour_x)) & 1) ? 0 : 1;
}

// coded_block_pattern, FL prefix and TU suffix, clause 9.3.3.1.1.4
void Binarizer::coded_block_pattern() {
  for (int block = 0; block < 4; block++) {
    const int x = block & 1;
    const int y = block >> 1;
    const int a = x == 1 ? (((mb_.cbp_luma >> (block - 1)) & 1) ? 0 : 1)
                         : luma_condition(1, y, left_);
    const int b = y == 1 ? (((mb_.cbp_luma >> (block - 2)) & 1) ? 0 : 1)
                         : luma_condition(x, 1, top_);
    decision(cbp_luma_offset + a + 2 * b, (mb_.cbp_luma >> block) & 1);
  }

  auto condition = [](const CabacNeighbour &neighbour, int bin) {
    if (!neighbour.available || neighbour.type == MbType::P_SKIP) return 0;
    if (neighbour.type == MbType::I_PCM) return 1;
    return int(bin == 0 ? neighbour.cbp_chroma != 0 : neighbour.cbp_chroma == 2);
  };
  for (int bin = 0; bin <= mb_.cbp_chroma && bin < 2; bin++) {
    const int increment = condition(left_, bin) + 2 * condition(top_, bin) + (bin == 1 ? 4 : 0);
    decision(cbp_chroma_offset + increment, bin < mb_.cbp_chroma);
  }
}

// mb_qp_delta, Table 9-3 mapping and U binarization, clause 9.3.3.1.1.5
void Binarizer::qp_delta(bool previous_delta) {
  const int mapped = mb_.qp_delta > 0 ? 2 * mb_.qp_delta - 1 : -2 * mb_.qp_delta;
  for (int index = 0; index <= mapped; index++) {
    const int increment = index == 0 ? (previous_delta ? 1 : 0) : (index == 1 ? 2 : 3);
    decision(qp_delta_offset + increment, index < mapped);
  }
}

// ctxIdxInc of coded_block_flag, clause 9.3.3.1.1.9. block is the raster 4x4 luma
// block or the 2x2 chroma block.
int Binarizer::coded_flag_increment(Category category, int component, int block) const {
  const bool intra = is_intra(mb_.type);
  auto outside = [intra](const CabacNeighbour &neighbour, int &flag) {
    if (!neighbour.available) {
      flag = intra;
      return true;
    }
    if (neighbour.type == MbType::I_PCM) {
      flag = 1;
      return true;
    }
    return false;
  };

  int a = 0;
  int b = 0;
  switch (category) {
    case LUMA_DC:
      if (!outside(left_, a)) a = left_.type == MbType::I_16X16 && left_.luma_dc_coded;
      if (!outside(top_, b)) b = top_.type == MbType::I_16X16 && top_.luma_dc_coded;
      break;
    case LUMA_AC:
    case LUMA_4X4: {
      const int x = block & 3;
      const int y = block >> 2;
      if (x > 0) {
        a = (luma_coded_ >> (block - 1)) & 1;
      } else if (!outside(left_, a)) {
        a = (left_.luma_coded >> (4 * y + 3)) & 1;
      }
      if (y > 0) {
        b = (luma_coded_ >> (block - 4)) & 1;
      } else if (!outside(top_, b)) {
        b = (top_.luma_coded >> (12 + x)) & 1;
      }
      break;
    }
    case CHROMA_DC:
      if (!outside(left_, a)) a = (left_.chroma_dc_coded >> component) & 1;
      if (!outside(top_, b)) b = (top_.chroma_dc_coded >> component) & 1;
      break;
    default: {
      const int x = block & 1;
      const int y = block >> 1;
      if (x > 0) {
        a = (chroma_ac_coded_[component] >> (block - 1)) & 1;
      } else if (!outside(left_, a)) {
        a = (left_.chroma_ac_coded[component] >> (2 * y + 1)) & 1;
      }
      if (y > 0) {
        b = (chroma_ac_coded_[component] >> (block - 2)) & 1;
      } else if (!outside(top_, b)) {
        b = (top_.chroma_ac_coded[component] >> (2 + x)) & 1;
      }
      break;
    }
  }
  return a + 2 * b;
}

// residual_block_cabac of clause 7.3.5.3.3 over the coefficient list levels[0..count-1]
void Binarizer::block(Category category, int component, int block, const int32_t *levels,
                      int count) {
  int last = count - 1;
  while (last >= 0 && levels[last] == 0) last--;
  const bool coded = last >= 0;
  decision(coded_flag_offset + coded_flag_category[category] +
               coded_flag_increment(category, component, block),
           coded);
  if (category == LUMA_AC || category == LUMA_4X4) {
    if (coded) luma_coded_ |= uint16_t(1u << block);
  } else if (category == CHROMA_AC) {
    if (coded) chroma_ac_coded_[component] |= uint8_t(1u << block);
  }
  if (!coded) return;

  // significance map
  for (int index = 0; index < count - 1; index++) {
    const int increment = category == CHROMA_DC ? (index < 2 ? index : 2) : index;
    const bool significant = levels[index] != 0;
    decision(significant_offset + significant_category[category] + increment, significant);
    if (!significant) continue;
    decision(last_offset + significant_category[category] + increment, index == last);
    if (index == last) break;
  }

  // levels in reverse scan order, clause 9.3.3.1.3
  int equal_one    = 0;
  int greater_one  = 0;
  const int cap    = category == CHROMA_DC ? 3 : 4;
  const int offset = level_offset + level_category[category];
  for (int index = last; index >= 0; index--) {
    if (levels[index] == 0) continue;
    const int value  = std::abs(levels[index]) - 1;
    const int prefix = value < 14 ? value : 14;
    for (int bin = 0; bin <= prefix && bin < 14; bin++) {
      const int increment = bin == 0 ? (greater_one != 0 ? 0 : (equal_one < 3 ? 1 + equal_one : 4))
                                     : 5 + (greater_one < cap ? greater_one : cap);
      decision(offset + increment, bin < prefix);
    }
    if (value >= 14) exp_golomb(value - 14, 0);
    bypass(levels[index] < 0);
    if (value == 0) {
      equal_one++;
    } else {
      greater_one++;
    }
  }
}

void Binarizer::residual() {
  const bool intra16 = mb_.type == MbType::I_16X16;
  if (intra16) block(LUMA_DC, 0, 0, mb_.luma_dc, 16);
  for (int index = 0; index < 16; index++) {
    if (((mb_.cbp_luma >> (index >> 2)) & 1) == 0) continue;
    const int raster = 4 * block_y_of[index] + block_x_of[index];
    if (intra16) {
      block(LUMA_AC, 0, raster, mb_.luma[raster] + 1, 15);
    } else {
      block(LUMA_4X4, 0, raster, mb_.luma[raster], 16);
    }
  }
  if (mb_.cbp_chroma != 0)
    for (int component = 0; component < 2; component++)
      block(CHROMA_DC, component, 0, mb_.chroma_dc[component], 4);
  if (mb_.cbp_chroma == 2)
    for (int component = 0; component < 2; component++)
      for (int index = 0; index < 4; index++)
        block(CHROMA_AC, component, index, mb_.chroma_ac[component][index] + 1, 15);
}

}  // namespace

std::vector<CabacBin> cabac_macroblock_bins(const CabacMacroblock &mb, const CabacNeighbour &left,
                                            const CabacNeighbour &top, bool previous_delta) {
  std::vector<CabacBin> bins;
  Binarizer             binarizer(mb, left, top, bins);
  if (mb.p_slice) binarizer.skip_flag(mb.type == MbType::P_SKIP);
  if (mb.type != MbType::P_SKIP) {
    binarizer.mb_type();
    if (mb.type != MbType::I_PCM) {
      const bool intra16 = mb.type == MbType::I_16X16;
      if (mb.type == MbType::P_8X8) binarizer.sub_mb_types();
      if (mb.type == MbType::I_4X4) binarizer.intra4x4_modes();
      if (intra16 || mb.type == MbType::I_4X4) {
        binarizer.chroma_mode();
      } else {
        binarizer.vector_differences();
      }
      if (!intra16) binarizer.coded_block_pattern();
      if (intra16 || mb.cbp_luma != 0 || mb.cbp_chroma != 0) {
        binarizer.qp_delta(previous_delta);
        binarizer.residual();
      }
    }
  }
  binarizer.end_of_slice();
  return bins;
}

CabacNeighbour cabac_neighbour(const CabacMacroblock &mb) {
  CabacNeighbour state;
  state.available = true;
  state.type      = mb.type;
  if (mb.type == MbType::P_SKIP || mb.type == MbType::I_PCM) return state;

  const bool intra16 = mb.type == MbType::I_16X16;
  state.chroma_mode  = mb.chroma_mode;
  state.cbp_luma     = mb.cbp_luma;
  state.cbp_chroma   = mb.cbp_chroma;
  if (intra16)
    for (int k = 0; k < 16; k++) state.luma_dc_coded |= mb.luma_dc[k] != 0;
  for (int block = 0; block < 16; block++) {
    if (((mb.cbp_luma >> (2 * (block >> 3) + ((block & 3) >> 1))) & 1) == 0) continue;
    bool coded = false;
    for (int k = intra16 ? 1 : 0; k < 16; k++) coded |= mb.luma[block][k] != 0;
    if (coded) state.luma_coded |= uint16_t(1u << block);
  }
  for (int component = 0; component < 2; component++) {
    if (mb.cbp_chroma != 0) {
      bool coded = false;
      for (int k = 0; k < 4; k++) coded |= mb.chroma_dc[component][k] != 0;
      if (coded) state.chroma_dc_coded |= uint8_t(1u << component);
    }
    if (mb.cbp_chroma != 2) continue;
    for (int block = 0; block < 4; block++) {
      bool coded = false;
      for (int k = 1; k < 16; k++) coded |= mb.chroma_ac[component][block][k] != 0;
      if (coded) state.chroma_ac_coded[component] |= uint8_t(1u << block);
    }
  }

  // vector differences per 4x4 block
  if (!is_intra(mb.type)) {
    for (int block = 0; block < 16; block++) {
      const int x = block & 3;
      const int y = block >> 2;
      int       part = 0;
      switch (mb.type) {
        case MbType::P_16X8: part = y >> 1; break;
        case MbType::P_8X16: part = x >> 1; break;
        case MbType::P_8X8:  part = 2 * (y >> 1) + (x >> 1); break;
        default:             break;
      }
      state.mvd_x[block] = uint16_t(std::abs(mb.mvd_x[part]));
      state.mvd_y[block] = uint16_t(std::abs(mb.mvd_y[part]));
    }
  }
  return state;
}

long cabac_length_bound(const std::vector<CabacBin> &bins) {
  long length = 0;
  for (const CabacBin &bin : bins) {
    switch (bin.kind) {
      case BinKind::DECISION: length += 6; break;
      case BinKind::BYPASS:   length += 1; break;
      default:                length += bin.value ? 10 : 1; break;
    }
  }
  return length;
}

int cabac_ipcm_limit(int ipcm_limit) { return ipcm_limit < cabac_ipcm_limit_cap ? ipcm_limit : cabac_ipcm_limit_cap; }

int cabac_zero_words(int64_t bins, int pic_size_in_mbs, int64_t nal_bytes) {
  const int64_t excess = 3 * bins - 288 * int64_t(pic_size_in_mbs) - 32 * nal_bytes;
  if (excess <= 0) return 0;
  return int((excess + 95) / 96);
}

}  // namespace pav_model
