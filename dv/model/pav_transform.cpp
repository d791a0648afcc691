// -----------------------------------------------------------------------------
// pav_transform.cpp
// Transforms, quantization and scaling of the reference model
// -----------------------------------------------------------------------------
#include "pav_model.h"

#include <cstdlib>

namespace pav_model {

namespace {

// -----------------------------------------------------------------------------
// Tables
// -----------------------------------------------------------------------------
// Forward multipliers per QP % 6 for position classes a, b, c.
const int32_t quant_multiplier[6][3] = {
    {13107, 5243, 8066},
    {11916, 4660, 7490},
    {10082, 4194, 6554},
    { 9362, 3647, 5825},
    { 8192, 3355, 5243},
    { 7282, 2893, 4559},
};

// normAdjust4x4 of the H.264 standard, clause 8.5.9, for the same classes.
const int32_t norm_adjust[6][3] = {
    {10, 16, 13},
    {11, 18, 14},
    {13, 20, 16},
    {14, 23, 18},
    {16, 25, 20},
    {18, 29, 23},
};

// QPc as a function of qPI, table 8-15 (entries for qPI 30..51).
const int chroma_qp_high[22] = {29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
                                36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};

// Flat weightScale4x4 (16) of Main profile.
constexpr int32_t flat_weight = 16;

int position_class(int raster_pos) {
  const int row = raster_pos >> 2;
  const int col = raster_pos & 3;
  if ((row & 1) == 0 && (col & 1) == 0) return 0;
  if ((row & 1) == 1 && (col & 1) == 1) return 1;
  return 2;
}

int32_t level_scale(int qp_mod, int raster_pos) {
  return flat_weight * norm_adjust[qp_mod][position_class(raster_pos)];
}

int64_t rounding_offset(int qbits, bool intra) {
  const int64_t range = int64_t(1) << qbits;
  return intra ? range / 3 : range / 6;
}

int32_t signed_quant(int64_t value, int64_t multiplier, int64_t offset, int shift) {
  const int64_t magnitude = ((value < 0 ? -value : value) * multiplier + offset) >> shift;
  return int32_t(value < 0 ? -magnitude : magnitude);
}

}  // namespace

const int zigzag_4x4[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};

// -----------------------------------------------------------------------------
// Transforms
// -----------------------------------------------------------------------------
void forward_core_4x4(const int32_t residual[16], int32_t coef[16]) {
  int32_t temp[16];

  // rows
  for (int i = 0; i < 4; i++) {
    const int32_t *x  = residual + 4 * i;
    const int32_t  s03 = x[0] + x[3];
    const int32_t  d03 = x[0] - x[3];
    const int32_t  s12 = x[1] + x[2];
    const int32_t  d12 = x[1] - x[2];
    temp[4 * i + 0]   = s03 + s12;
    temp[4 * i + 1]   = 2 * d03 + d12;
    temp[4 * i + 2]   = s03 - s12;
    temp[4 * i + 3]   = d03 - 2 * d12;
  }

  // columns
  for (int j = 0; j < 4; j++) {
    const int32_t s03 = temp[j] + temp[12 + j];
    const int32_t d03 = temp[j] - temp[12 + j];
    const int32_t s12 = temp[4 + j] + temp[8 + j];
    const int32_t d12 = temp[4 + j] - temp[8 + j];
    coef[j]           = s03 + s12;
    coef[4 + j]       = 2 * d03 + d12;
    coef[8 + j]       = s03 - s12;
    coef[12 + j]      = d03 - 2 * d12;
  }
}

void inverse_core_4x4(const int32_t scaled[16], int32_t residual[16]) {
  int32_t f[16];

  // horizontal, equations 8-338 to 8-345
  for (int i = 0; i < 4; i++) {
    const int32_t *d  = scaled + 4 * i;
    const int32_t  e0 = d[0] + d[2];
    const int32_t  e1 = d[0] - d[2];
    const int32_t  e2 = (d[1] >> 1) - d[3];
    const int32_t  e3 = d[1] + (d[3] >> 1);
    f[4 * i + 0]      = e0 + e3;
    f[4 * i + 1]      = e1 + e2;
    f[4 * i + 2]      = e1 - e2;
    f[4 * i + 3]      = e0 - e3;
  }

  // vertical, equations 8-346 to 8-353
  for (int j = 0; j < 4; j++) {
    const int32_t g0   = f[j] + f[8 + j];
    const int32_t g1   = f[j] - f[8 + j];
    const int32_t g2   = (f[4 + j] >> 1) - f[12 + j];
    const int32_t g3   = f[4 + j] + (f[12 + j] >> 1);
    residual[j]        = (g0 + g3 + 32) >> 6;
    residual[4 + j]    = (g1 + g2 + 32) >> 6;
    residual[8 + j]    = (g1 - g2 + 32) >> 6;
    residual[12 + j]   = (g0 - g3 + 32) >> 6;
  }
}

void forward_hadamard_4x4(const int32_t in[16], int32_t out[16]) {
  int32_t temp[16];

  // rows
  for (int i = 0; i < 4; i++) {
    const int32_t *x  = in + 4 * i;
    const int32_t  s01 = x[0] + x[1];
    const int32_t  d01 = x[0] - x[1];
    const int32_t  s23 = x[2] + x[3];
    const int32_t  d23 = x[2] - x[3];
    temp[4 * i + 0]   = s01 + s23;
    temp[4 * i + 1]   = s01 - s23;
    temp[4 * i + 2]   = d01 - d23;
    temp[4 * i + 3]   = d01 + d23;
  }

  // columns
  for (int j = 0; j < 4; j++) {
    const int32_t s01 = temp[j] + temp[4 + j];
    const int32_t d01 = temp[j] - temp[4 + j];
    const int32_t s23 = temp[8 + j] + temp[12 + j];
    const int32_t d23 = temp[8 + j] - temp[12 + j];
    out[j]            = s01 + s23;
    out[4 + j]        = s01 - s23;
    out[8 + j]        = d01 - d23;
    out[12 + j]       = d01 + d23;
  }
}

void inverse_hadamard_4x4(const int32_t in[16], int32_t out[16]) {
  // The matrix of clause 8.5.10 is the same symmetric H.
  forward_hadamard_4x4(in, out);
}

void forward_hadamard_2x2(const int32_t in[4], int32_t out[4]) {
  out[0] = in[0] + in[1] + in[2] + in[3];
  out[1] = in[0] - in[1] + in[2] - in[3];
  out[2] = in[0] + in[1] - in[2] - in[3];
  out[3] = in[0] - in[1] - in[2] + in[3];
}

void inverse_hadamard_2x2(const int32_t in[4], int32_t out[4]) { forward_hadamard_2x2(in, out); }

// -----------------------------------------------------------------------------
// Quantization
// -----------------------------------------------------------------------------
int chroma_qp(int qp, int chroma_qp_index_offset) {
  int index = qp + chroma_qp_index_offset;
  if (index < 0) index = 0;
  if (index > 51) index = 51;
  return index < 30 ? index : chroma_qp_high[index - 30];
}

int32_t quantize_ac(int32_t w, int qp, int raster_pos, bool intra) {
  const int qbits = 15 + qp / 6;
  return signed_quant(w, quant_multiplier[qp % 6][position_class(raster_pos)],
                      rounding_offset(qbits, intra), qbits);
}

int32_t quantize_luma_dc(int32_t d, int qp, bool intra) {
  const int qbits = 15 + qp / 6;
  return signed_quant(d, quant_multiplier[qp % 6][0], 4 * rounding_offset(qbits, intra),
                      qbits + 2);
}

int32_t quantize_chroma_dc(int32_t d, int qpc, bool intra) {
  const int qbits = 15 + qpc / 6;
  return signed_quant(d, quant_multiplier[qpc % 6][0], 2 * rounding_offset(qbits, intra),
                      qbits + 1);
}

int32_t clip_level_cavlc(int32_t level) {
  constexpr int32_t limit = 2063;
  if (level > limit) return limit;
  if (level < -limit) return -limit;
  return level;
}

// -----------------------------------------------------------------------------
// Scaling
// -----------------------------------------------------------------------------
void dequant_4x4(const int32_t level_raster[16], int qp, bool ac_only, int32_t out[16]) {
  const int qp_div = qp / 6;
  const int qp_mod = qp % 6;
  for (int k = 0; k < 16; k++) {
    if (k == 0 && ac_only) {
      out[0] = 0;
      continue;
    }
    const int32_t product = level_raster[k] * level_scale(qp_mod, k);
    if (qp >= 24) {
      out[k] = product * (1 << (qp_div - 4));
    } else {
      out[k] = (product + (1 << (3 - qp_div))) >> (4 - qp_div);
    }
  }
}

void dequant_luma_dc(const int32_t level_raster[16], int qp, int32_t dc_out[16]) {
  int32_t f[16];
  inverse_hadamard_4x4(level_raster, f);
  const int32_t scale  = level_scale(qp % 6, 0);
  const int     qp_div = qp / 6;
  for (int k = 0; k < 16; k++) {
    if (qp >= 36) {
      dc_out[k] = (f[k] * scale) * (1 << (qp_div - 6));
    } else {
      dc_out[k] = (f[k] * scale + (1 << (5 - qp_div))) >> (6 - qp_div);
    }
  }
}

void dequant_chroma_dc(const int32_t level[4], int qpc, int32_t dc_out[4]) {
  int32_t f[4];
  inverse_hadamard_2x2(level, f);
  const int32_t scale = level_scale(qpc % 6, 0);
  for (int k = 0; k < 4; k++) dc_out[k] = ((f[k] * scale) * (1 << (qpc / 6))) >> 5;
}

}  // namespace pav_model
