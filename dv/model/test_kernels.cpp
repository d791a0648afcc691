// -----------------------------------------------------------------------------
// test_kernels.cpp
// Self-test of the reference model kernels
// -----------------------------------------------------------------------------
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <cstring>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "pav_model.h"

using namespace pav_model;

namespace {

int checks   = 0;
int failures = 0;

void check(bool condition, const std::string &what) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("  mismatch: %s\n", what.c_str());
  }
}

void check_equal(long got, long expected, const std::string &what) {
  check(got == expected, what + " got " + std::to_string(got) + " expected " +
                             std::to_string(expected));
}

std::string bit_string(const BitWriter &bw) {
  std::string text;
  for (size_t k = 0; k < bw.bit_count(); k++)
    text += ((bw.bytes()[k >> 3] >> (7 - (k & 7))) & 1) ? '1' : '0';
  return text;
}

// -----------------------------------------------------------------------------
// Transforms
// -----------------------------------------------------------------------------
void test_transforms(std::mt19937 &rng) {
  // matrix form Cf X Cf^T as an independent check of the butterflies
  const int cf[4][4] = {{1, 1, 1, 1}, {2, 1, -1, -2}, {1, -1, -1, 1}, {1, -2, 2, -1}};
  std::uniform_int_distribution<int> sample(-255, 255);
  for (int trial = 0; trial < 200; trial++) {
    int32_t x[16];
    int32_t w[16];
    for (auto &v : x) v = sample(rng);
    forward_core_4x4(x, w);
    bool same = true;
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < 4; j++) {
        int sum = 0;
        for (int k = 0; k < 4; k++)
          for (int l = 0; l < 4; l++) sum += cf[i][k] * x[4 * k + l] * cf[j][l];
        same &= sum == w[4 * i + j];
      }
    check(same, "forward_core_4x4 equals Cf X Cf^T");

    // Scaling 25 X by (100, 64, 80) per position class makes the inverse exact.
    int32_t x25[16];
    int32_t d[16];
    int32_t back[16];
    for (int k = 0; k < 16; k++) x25[k] = 25 * x[k];
    forward_core_4x4(x25, w);
    for (int k = 0; k < 16; k++) {
      const bool row_even = ((k >> 2) & 1) == 0;
      const bool col_even = (k & 1) == 0;
      const int  factor   = (row_even && col_even) ? 4 : ((!row_even && !col_even) ? 64 : 80);
      d[k]                = (row_even && col_even) ? w[k] * factor : w[k] / 25 * factor;
    }
    inverse_core_4x4(d, back);
    same = true;
    for (int k = 0; k < 16; k++) same &= back[k] == 25 * x[k];
    check(same, "inverse_core_4x4 inverts forward_core_4x4 exactly");

    int32_t h[16];
    int32_t hh[16];
    forward_hadamard_4x4(x, h);
    inverse_hadamard_4x4(h, hh);
    same = true;
    for (int k = 0; k < 16; k++) same &= hh[k] == 16 * x[k];
    check(same, "Hadamard 4x4 twice gives 16 X");

    int32_t h2[4];
    int32_t hh2[4];
    forward_hadamard_2x2(x, h2);
    inverse_hadamard_2x2(h2, hh2);
    same = true;
    for (int k = 0; k < 4; k++) same &= hh2[k] == 4 * x[k];
    check(same, "Hadamard 2x2 twice gives 4 X");
  }

  // DC only
  int32_t ones[16];
  int32_t coef[16];
  for (auto &v : ones) v = 1;
  forward_core_4x4(ones, coef);
  check_equal(coef[0], 16, "forward DC of ones");
  for (int k = 1; k < 16; k++) check_equal(coef[k], 0, "forward AC of ones");

  int32_t dc_only[16] = {64};
  int32_t residual[16];
  inverse_core_4x4(dc_only, residual);
  for (int k = 0; k < 16; k++) check_equal(residual[k], 1, "inverse of d00 64");

  int32_t hadamard_in[16] = {1, 2, 3, 4, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int32_t hadamard_out[16];
  forward_hadamard_4x4(hadamard_in, hadamard_out);
  check_equal(hadamard_out[0], 10, "Hadamard (0,0)");
  check_equal(hadamard_out[1], -4, "Hadamard (0,1)");
  check_equal(hadamard_out[2], 0, "Hadamard (0,2)");
  check_equal(hadamard_out[3], -2, "Hadamard (0,3)");
  check_equal(hadamard_out[4], 10, "Hadamard (1,0)");
}

// -----------------------------------------------------------------------------
// Quantization and scaling
// -----------------------------------------------------------------------------
void test_quantization(std::mt19937 &rng) {
  check_equal(chroma_qp(29, 0), 29, "QPc 29");
  check_equal(chroma_qp(30, 0), 29, "QPc 30");
  check_equal(chroma_qp(39, 0), 35, "QPc 39");
  check_equal(chroma_qp(51, 0), 39, "QPc 51");
  check_equal(chroma_qp(45, 12), 39, "QPc 45+12 clipped");
  check_equal(chroma_qp(10, -12), 0, "QPc 10-12 clipped");
  check_equal(chroma_qp(40, -6), 32, "QPc 34");

  // (100 * 8192 + 174762) >> 19
  check_equal(quantize_ac(100, 28, 0, true), 1, "quantize 100 QP 28 intra");
  // (1000 * 5243 + 5461) >> 15
  check_equal(quantize_ac(-1000, 0, 5, false), -160, "quantize -1000 QP 0 inter class b");
  // (500 * 7490 + 10922) >> 15 = 114.6
  check_equal(quantize_ac(500, 1, 1, true), 114, "quantize 500 QP 1 intra class c");
  // (4000 * 13107 + 4 * 10922) >> 17 = 400.3
  check_equal(quantize_luma_dc(4000, 0, true), 400, "luma DC 4000 QP 0");
  // (-20000 * 8192 + 4 * 174762) >> 21 = 78.5
  check_equal(quantize_luma_dc(-20000, 28, true), -78, "luma DC -20000 QP 28");
  // (900 * 13107 + 2 * 87381) >> 20
  check_equal(quantize_chroma_dc(-900, 24, false), -11, "chroma DC -900 QPc 24 inter");
  check_equal(quantize_ac(0, 51, 3, true), 0, "quantize zero");
  check_equal(clip_level_cavlc(5000), 2063, "clip high");
  check_equal(clip_level_cavlc(-2064), -2063, "clip low");
  check_equal(clip_level_cavlc(-2063), -2063, "clip edge");

  int32_t level[16] = {1, 1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int32_t scaled[16];
  dequant_4x4(level, 28, false, scaled);
  check_equal(scaled[0], 256, "dequant QP 28 class a");
  check_equal(scaled[1], 320, "dequant QP 28 class c");
  check_equal(scaled[5], 400, "dequant QP 28 class b");
  dequant_4x4(level, 0, true, scaled);
  check_equal(scaled[0], 0, "dequant AC only leaves DC");
  check_equal(scaled[1], 13, "dequant QP 0 class c");
  check_equal(scaled[5], 16, "dequant QP 0 class b");
  int32_t negative[16] = {0, -3};
  dequant_4x4(negative, 13, false, scaled);
  check_equal(scaled[1], -3 * 14 * 4, "dequant QP 13 negative");

  int32_t dc_levels[16] = {1};
  int32_t dc[16];
  dequant_luma_dc(dc_levels, 0, dc);
  for (int k = 0; k < 16; k++) check_equal(dc[k], 3, "luma DC QP 0");
  dequant_luma_dc(dc_levels, 36, dc);
  for (int k = 0; k < 16; k++) check_equal(dc[k], 160, "luma DC QP 36");
  dequant_luma_dc(dc_levels, 47, dc);
  for (int k = 0; k < 16; k++) check_equal(dc[k], 18 * 16 * 2, "luma DC QP 47");

  int32_t chroma_levels[4] = {1, 0, 0, 0};
  int32_t chroma_dc[4];
  dequant_chroma_dc(chroma_levels, 0, chroma_dc);
  for (int k = 0; k < 4; k++) check_equal(chroma_dc[k], 5, "chroma DC QPc 0");
  int32_t chroma_levels2[4] = {2, -1, 0, 1};
  dequant_chroma_dc(chroma_levels2, 20, chroma_dc);
  // f = {2, 2, 0, 4}, LevelScale 16 * 13 << 3 then >> 5
  check_equal(chroma_dc[0], 104, "chroma DC QPc 20 (0)");
  check_equal(chroma_dc[1], 104, "chroma DC QPc 20 (1)");
  check_equal(chroma_dc[2], 0, "chroma DC QPc 20 (2)");
  check_equal(chroma_dc[3], 208, "chroma DC QPc 20 (3)");

  // At QP 0 the reconstruction error of a residual block stays within one.
  std::uniform_int_distribution<int> sample(-255, 255);
  for (int trial = 0; trial < 200; trial++) {
    int32_t x[16];
    int32_t w[16];
    int32_t q[16];
    int32_t d[16];
    int32_t r[16];
    for (auto &v : x) v = sample(rng);
    forward_core_4x4(x, w);
    for (int k = 0; k < 16; k++) q[k] = quantize_ac(w[k], 0, k, trial & 1);
    dequant_4x4(q, 0, false, d);
    inverse_core_4x4(d, r);
    int worst = 0;
    for (int k = 0; k < 16; k++) worst = std::max(worst, std::abs(r[k] - x[k]));
    check(worst <= 1, "QP 0 round trip error " + std::to_string(worst));
  }

  const int expected_zigzag[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};
  for (int k = 0; k < 16; k++) check_equal(zigzag_4x4[k], expected_zigzag[k], "zigzag");
}

// -----------------------------------------------------------------------------
// DC gain
// -----------------------------------------------------------------------------
// Quantization step of clause 8.5.9 for position class a, normAdjust / 16.
double quant_step(int qp) {
  const double base[6] = {0.625, 0.6875, 0.8125, 0.875, 1.0, 1.125};
  return base[qp % 6] * double(1 << (qp / 6));
}

// Largest sample error of a DC-only path. Each of the n levels that reach a
// block is off by less than 1 - f/2^qbits of a step, a level step moves the
// block by step / divisor, and the decoder rounds once at the end. The 0.05
// covers its intermediate roundings and the multiplier mismatch
// (MF * LevelScale within 5e-5 of 2^(qbits + 6)).
int dc_error_bound(int qp, bool intra, int levels, int divisor) {
  const double dead_zone = intra ? 2.0 / 3.0 : 5.0 / 6.0;
  return int(levels * dead_zone * quant_step(qp) / divisor + 0.5 + 0.05);
}

void reconstruct_dc_block(int32_t dc, int32_t out[16]) {
  int32_t scaled[16] = {dc};
  inverse_core_4x4(scaled, out);
}

// Sixteen constant residual blocks through the intra 16x16 path.
int luma_dc_error(const int32_t residual[16], int qp) {
  int32_t dc_terms[16];
  for (int block = 0; block < 16; block++) {
    int32_t samples[16];
    int32_t coef[16];
    for (auto &v : samples) v = residual[block];
    forward_core_4x4(samples, coef);
    dc_terms[block] = coef[0];
  }
  int32_t transformed[16];
  int32_t levels[16];
  int32_t dc_values[16];
  forward_hadamard_4x4(dc_terms, transformed);
  for (int k = 0; k < 16; k++) levels[k] = quantize_luma_dc(transformed[k], qp, true);
  dequant_luma_dc(levels, qp, dc_values);
  int worst = 0;
  for (int block = 0; block < 16; block++) {
    int32_t back[16];
    reconstruct_dc_block(dc_values[block], back);
    for (int k = 0; k < 16; k++) worst = std::max(worst, std::abs(back[k] - residual[block]));
  }
  return worst;
}

// Four constant residual blocks of one chroma component.
int chroma_dc_error(const int32_t residual[4], int qpc, bool intra) {
  int32_t dc_terms[4];
  for (int block = 0; block < 4; block++) {
    int32_t samples[16];
    int32_t coef[16];
    for (auto &v : samples) v = residual[block];
    forward_core_4x4(samples, coef);
    dc_terms[block] = coef[0];
  }
  int32_t transformed[4];
  int32_t levels[4];
  int32_t dc_values[4];
  forward_hadamard_2x2(dc_terms, transformed);
  for (int k = 0; k < 4; k++) levels[k] = quantize_chroma_dc(transformed[k], qpc, intra);
  dequant_chroma_dc(levels, qpc, dc_values);
  int worst = 0;
  for (int block = 0; block < 4; block++) {
    int32_t back[16];
    reconstruct_dc_block(dc_values[block], back);
    for (int k = 0; k < 16; k++) worst = std::max(worst, std::abs(back[k] - residual[block]));
  }
  return worst;
}

// One constant residual block through the 4x4 path.
int block_dc_error(int32_t residual, int qp, bool intra) {
  int32_t samples[16];
  int32_t coef[16];
  int32_t levels[16];
  int32_t scaled[16];
  int32_t back[16];
  for (auto &v : samples) v = residual;
  forward_core_4x4(samples, coef);
  for (int k = 0; k < 16; k++) levels[k] = quantize_ac(coef[k], qp, k, intra);
  dequant_4x4(levels, qp, false, scaled);
  inverse_core_4x4(scaled, back);
  int worst = 0;
  for (int k = 0; k < 16; k++) worst = std::max(worst, std::abs(back[k] - residual));
  return worst;
}

void test_dc_gain(std::mt19937 &rng) {
  std::uniform_int_distribution<int> sample(-255, 255);
  std::uniform_int_distribution<int> small(-12, 12);

  // the residual of 10 in one block that a DC gain of 2 doubles
  int32_t single[16] = {};
  single[5] = 10;
  for (int qp = 0; qp <= 12; qp++)
    check(luma_dc_error(single, qp) <= dc_error_bound(qp, true, 16, 16),
          "luma DC residual 10 in block 5 at QP " + std::to_string(qp));

  for (int qp = 0; qp <= 12; qp++) {
    int worst_luma   = 0;
    int worst_chroma = 0;
    int worst_block  = 0;
    for (int trial = 0; trial < 400; trial++) {
      const bool intra = (trial & 1) == 0;
      int32_t    luma[16];
      int32_t    chroma[4];
      // uniform, independent and small residuals in turn
      for (int k = 0; k < 16; k++) {
        if (trial % 3 == 0) luma[k] = k == 0 ? sample(rng) : luma[0];
        else if (trial % 3 == 1) luma[k] = sample(rng);
        else luma[k] = small(rng);
      }
      for (int k = 0; k < 4; k++) chroma[k] = luma[4 * k + 1];
      worst_luma   = std::max(worst_luma, luma_dc_error(luma, qp));
      worst_chroma = std::max(worst_chroma, chroma_dc_error(chroma, qp, intra));
      worst_block  = std::max(worst_block, block_dc_error(luma[3], qp, intra));
    }
    check(worst_luma <= dc_error_bound(qp, true, 16, 16),
          "luma DC error " + std::to_string(worst_luma) + " at QP " + std::to_string(qp));
    check(worst_chroma <= dc_error_bound(qp, false, 4, 8),
          "chroma DC error " + std::to_string(worst_chroma) + " at QPc " + std::to_string(qp));
    check(worst_block <= dc_error_bound(qp, false, 1, 4),
          "4x4 DC error " + std::to_string(worst_block) + " at QP " + std::to_string(qp));
  }

  // least-squares gain over a ramp of equal blocks
  for (int qp = 0; qp <= 12; qp++) {
    double cross[3]  = {};
    double energy    = 0;
    for (int value = -255; value <= 255; value++) {
      int32_t luma[16];
      int32_t chroma[4];
      int32_t back[16];
      int32_t levels[16];
      int32_t dc_values[16];
      int32_t dc_terms[16];
      int32_t transformed[16];
      for (auto &v : luma) v = value;
      for (auto &v : chroma) v = value;
      for (int block = 0; block < 16; block++) dc_terms[block] = 16 * value;
      forward_hadamard_4x4(dc_terms, transformed);
      for (int k = 0; k < 16; k++) levels[k] = quantize_luma_dc(transformed[k], qp, true);
      dequant_luma_dc(levels, qp, dc_values);
      reconstruct_dc_block(dc_values[0], back);
      cross[0] += double(back[0]) * value;
      int32_t chroma_transformed[4];
      int32_t chroma_levels[4];
      int32_t chroma_values[4];
      int32_t chroma_terms[4] = {16 * value, 16 * value, 16 * value, 16 * value};
      forward_hadamard_2x2(chroma_terms, chroma_transformed);
      for (int k = 0; k < 4; k++) chroma_levels[k] = quantize_chroma_dc(chroma_transformed[k], qp, true);
      dequant_chroma_dc(chroma_levels, qp, chroma_values);
      reconstruct_dc_block(chroma_values[0], back);
      cross[1] += double(back[0]) * value;
      int32_t samples[16];
      int32_t coef[16];
      int32_t block_levels[16];
      int32_t scaled[16];
      for (auto &v : samples) v = value;
      forward_core_4x4(samples, coef);
      for (int k = 0; k < 16; k++) block_levels[k] = quantize_ac(coef[k], qp, k, true);
      dequant_4x4(block_levels, qp, false, scaled);
      inverse_core_4x4(scaled, back);
      cross[2] += double(back[0]) * value;
      energy += double(value) * value;
    }
    const char *path[3] = {"luma DC", "chroma DC", "4x4 DC"};
    for (int k = 0; k < 3; k++) {
      const double gain = cross[k] / energy;
      check(gain > 0.99 && gain < 1.01, std::string(path[k]) + " gain " + std::to_string(gain) +
                                            " at QP " + std::to_string(qp));
    }
  }
}

// -----------------------------------------------------------------------------
// Intra prediction
// -----------------------------------------------------------------------------
void test_intra() {
  uint8_t top[16];
  uint8_t left[16];
  uint8_t pred[256];

  for (int k = 0; k < 16; k++) {
    top[k]  = 10;
    left[k] = 20;
  }
  predict_intra16x16(2, top, left, 0, true, true, true, pred);
  check_equal(pred[0], 15, "16x16 DC both");
  predict_intra16x16(2, top, left, 0, false, true, false, pred);
  check_equal(pred[77], 10, "16x16 DC top only");
  predict_intra16x16(2, top, left, 0, false, false, false, pred);
  check_equal(pred[255], 128, "16x16 DC none");

  for (int k = 0; k < 16; k++) {
    top[k]  = uint8_t(4 * k + 4);
    left[k] = uint8_t(4 * k + 4);
  }
  predict_intra16x16(3, top, left, 0, true, true, true, pred);
  check_equal(pred[0], 8, "16x16 plane (0,0)");
  check_equal(pred[1], 12, "16x16 plane (1,0)");
  check_equal(pred[255], 128, "16x16 plane (15,15)");
  predict_intra16x16(0, top, left, 0, true, true, true, pred);
  check_equal(pred[16 * 9 + 5], 24, "16x16 vertical");
  predict_intra16x16(1, top, left, 0, true, true, true, pred);
  check_equal(pred[16 * 9 + 5], 40, "16x16 horizontal");

  // plane that saturates
  for (int k = 0; k < 16; k++) {
    top[k]  = uint8_t(k < 8 ? 0 : 255);
    left[k] = uint8_t(k < 8 ? 0 : 255);
  }
  predict_intra16x16(3, top, left, 0, true, true, true, pred);
  check_equal(pred[0], 0, "16x16 plane clip low");
  check_equal(pred[255], 255, "16x16 plane clip high");

  uint8_t ctop[8]  = {10, 10, 10, 10, 30, 30, 30, 30};
  uint8_t cleft[8] = {50, 50, 50, 50, 50, 50, 50, 50};
  uint8_t cpred[64];
  predict_chroma8x8(0, ctop, cleft, 0, false, true, false, cpred);
  check_equal(cpred[0], 10, "chroma DC top only (0,0)");
  check_equal(cpred[4], 30, "chroma DC top only (1,0)");
  check_equal(cpred[32], 10, "chroma DC top only (0,1)");
  check_equal(cpred[36], 30, "chroma DC top only (1,1)");
  predict_chroma8x8(0, ctop, cleft, 0, true, true, true, cpred);
  check_equal(cpred[0], 30, "chroma DC both (0,0)");
  check_equal(cpred[4], 30, "chroma DC both (1,0)");
  check_equal(cpred[32], 50, "chroma DC both (0,1)");
  check_equal(cpred[36], 40, "chroma DC both (1,1)");
  predict_chroma8x8(0, ctop, cleft, 0, true, false, false, cpred);
  check_equal(cpred[4], 50, "chroma DC left only (1,0)");
  check_equal(cpred[63], 50, "chroma DC left only (1,1)");
  predict_chroma8x8(1, ctop, cleft, 0, true, true, true, cpred);
  check_equal(cpred[9], 50, "chroma horizontal");
  predict_chroma8x8(2, ctop, cleft, 0, true, true, true, cpred);
  check_equal(cpred[13], 30, "chroma vertical");

  // chroma plane on ramps 8x + 8 with top-left 0
  for (int k = 0; k < 8; k++) {
    ctop[k]  = uint8_t(8 * k + 8);
    cleft[k] = uint8_t(8 * k + 8);
  }
  // H = V = 16 * 30 = 480, b = c = (34 * 480 + 32) >> 6 = 255, a = 16 * 128
  predict_chroma8x8(3, ctop, cleft, 0, true, true, true, cpred);
  check_equal(cpred[0], (2048 - 6 * 255 + 16) >> 5, "chroma plane (0,0)");
  check_equal(cpred[63], (2048 + 8 * 255 + 16) >> 5, "chroma plane (7,7)");

  uint8_t top4[8] = {0, 10, 20, 30, 40, 50, 60, 70};
  uint8_t left4[4] = {5, 15, 25, 35};
  uint8_t pred4[16];
  predict_intra4x4(3, top4, left4, 0, true, true, true, true, pred4);
  check_equal(pred4[0], 10, "4x4 diagonal down left (0,0)");
  check_equal(pred4[15], 68, "4x4 diagonal down left (3,3)");
  predict_intra4x4(3, top4, left4, 0, true, true, false, true, pred4);
  check_equal(pred4[15], 30, "4x4 diagonal down left without top right");
  predict_intra4x4(4, top4, left4, 2, true, true, true, true, pred4);
  check_equal(pred4[0], (0 + 4 + 5 + 2) >> 2, "4x4 diagonal down right (0,0)");
  check_equal(pred4[1], (2 + 2 * 0 + 10 + 2) >> 2, "4x4 diagonal down right (1,0)");
  check_equal(pred4[4], (2 + 2 * 5 + 15 + 2) >> 2, "4x4 diagonal down right (0,1)");
  predict_intra4x4(8, top4, left4, 0, true, true, true, true, pred4);
  check_equal(pred4[15], 35, "4x4 horizontal up (3,3)");
  check_equal(pred4[0], 10, "4x4 horizontal up (0,0)");
  predict_intra4x4(2, top4, left4, 0, true, true, true, true, pred4);
  check_equal(pred4[0], (60 + 80 + 4) >> 3, "4x4 DC");
  predict_intra4x4(7, top4, left4, 0, true, true, true, true, pred4);
  check_equal(pred4[8 + 3], (40 + 50 + 1) >> 1, "4x4 vertical left (3,2)");
}

// -----------------------------------------------------------------------------
// Inter interpolation
// -----------------------------------------------------------------------------
// Half-sample planes built from the equations of clause 8.4.2.2.1 in a second form.
void test_inter(std::mt19937 &rng) {
  const int width  = 16;
  const int height = 16;
  std::vector<uint8_t> plane(width * height);
  std::uniform_int_distribution<int> sample(0, 255);
  for (auto &v : plane) v = uint8_t(sample(rng));

  auto full = [&](int x, int y) {
    x = std::min(std::max(x, 0), width - 1);
    y = std::min(std::max(y, 0), height - 1);
    return int(plane[y * width + x]);
  };
  const int taps[6] = {1, -5, 20, 20, -5, 1};
  auto clip = [](int v) { return std::min(std::max(v, 0), 255); };
  // up[2y][2x] holds G, b, h and j on a doubled grid
  auto up = [&](int x2, int y2) {
    const int x = x2 >> 1;
    const int y = y2 >> 1;
    if (!(x2 & 1) && !(y2 & 1)) return full(x, y);
    if ((x2 & 1) && !(y2 & 1)) {
      int s = 0;
      for (int k = 0; k < 6; k++) s += taps[k] * full(x - 2 + k, y);
      return clip((s + 16) >> 5);
    }
    if (!(x2 & 1)) {
      int s = 0;
      for (int k = 0; k < 6; k++) s += taps[k] * full(x, y - 2 + k);
      return clip((s + 16) >> 5);
    }
    int s = 0;
    for (int r = 0; r < 6; r++)
      for (int k = 0; k < 6; k++) s += taps[r] * taps[k] * full(x - 2 + k, y - 2 + r);
    return clip((s + 512) >> 10);
  };

  bool same = true;
  for (int y = -24; y < 4 * height + 24; y++) {
    for (int x = -24; x < 4 * width + 24; x++) {
      const int fx = x & 3;
      const int fy = y & 3;
      const int x2 = 2 * (x >> 2);
      const int y2 = 2 * (y >> 2);
      int       expected;
      if (fx % 2 == 0 && fy % 2 == 0) {
        expected = up(x2 + fx / 2, y2 + fy / 2);
      } else {
        // Averages of the two nearest integer or half samples: along a row or
        // column, or across the diagonal of table 8-12 (e, g, p, r).
        int ax, ay, bx, by;
        if (fy == 0 || fy == 2) {
          ax = x2 + (fx >> 1);
          bx = x2 + ((fx + 1) >> 1);
          ay = by = y2 + fy / 2;
        } else if (fx == 0 || fx == 2) {
          ay = y2 + (fy >> 1);
          by = y2 + ((fy + 1) >> 1);
          ax = bx = x2 + fx / 2;
        } else {
          // e (1,1): b + h, g (3,1): b + m, p (1,3): h + s, r (3,3): m + s
          const bool right = fx == 3;
          const bool down  = fy == 3;
          ax = x2 + 1;
          ay = y2 + (down ? 2 : 0);
          bx = x2 + (right ? 2 : 0);
          by = y2 + 1;
        }
        expected = (up(ax, ay) + up(bx, by) + 1) >> 1;
      }
      const int got = luma_sample_qpel(plane.data(), width, width, height, x, y);
      if (got != expected && same) std::printf("  luma (%d, %d) got %d expected %d\n", x, y, got, expected);
      same &= got == expected;
    }
  }
  check(same, "luma quarter samples equal the doubled-grid form");

  // hand-worked step edge, E..J = 0 0 0 100 100 100
  std::vector<uint8_t> step(16 * 4, 0);
  for (int y = 0; y < 4; y++)
    for (int x = 8; x < 16; x++) step[16 * y + x] = 100;
  check_equal(luma_sample_qpel(step.data(), 16, 16, 4, 4 * 7 + 2, 0), 50, "half sample b");
  check_equal(luma_sample_qpel(step.data(), 16, 16, 4, 4 * 7 + 1, 0), 25, "quarter sample a");
  check_equal(luma_sample_qpel(step.data(), 16, 16, 4, 4 * 7 + 3, 0), 75, "quarter sample c");
  check_equal(luma_sample_qpel(step.data(), 16, 16, 4, -1000, 999), 0, "clamped far left");
  check_equal(luma_sample_qpel(step.data(), 16, 16, 4, 1000, -999), 100, "clamped far right");

  std::vector<uint8_t> chroma = {0, 64, 0, 64};
  check_equal(chroma_sample_eighth(chroma.data(), 2, 2, 2, 4, 0), 32, "chroma eighth (4,0)");
  check_equal(chroma_sample_eighth(chroma.data(), 2, 2, 2, 2, 5), 16, "chroma eighth (2,5)");
  check_equal(chroma_sample_eighth(chroma.data(), 2, 2, 2, 20, 3), 64, "chroma clamped right");
}

// -----------------------------------------------------------------------------
// Deblocking
// -----------------------------------------------------------------------------
struct TwoMbPicture {
  std::vector<uint8_t> luma = std::vector<uint8_t>(32 * 16);
  std::vector<uint8_t> cb   = std::vector<uint8_t>(16 * 8);
  std::vector<uint8_t> cr   = std::vector<uint8_t>(16 * 8);
  MbDeblockInfo        info[2];

  TwoMbPicture(int left_value, int right_value, bool intra) {
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 32; x++) luma[32 * y + x] = uint8_t(x < 16 ? left_value : right_value);
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 16; x++) cb[16 * y + x] = cr[16 * y + x] = luma[32 * y + 2 * x];
    for (auto &mb : info) {
      mb = MbDeblockInfo{};
      mb.intra = intra;
      mb.qp    = 30;
    }
  }
  void run(int disable_idc = 0, int alpha_offset = 0, int beta_offset = 0) {
    deblock_picture(luma.data(), cb.data(), cr.data(), 2, 1, info, 0, disable_idc, alpha_offset,
                    beta_offset);
  }
  void check_row(const int expected[8], const std::string &what) const {
    for (int y = 0; y < 16; y++)
      for (int k = 0; k < 8; k++)
        check_equal(luma[32 * y + 12 + k], expected[k], what + " luma column " + std::to_string(12 + k));
  }
};

void test_deblock() {
  {
    TwoMbPicture picture(100, 110, true);
    picture.run();
    const int expected[8] = {100, 100, 100, 103, 108, 110, 110, 110};
    picture.check_row(expected, "intra weak bS 4");
  }
  {
    TwoMbPicture picture(100, 106, true);
    picture.run();
    const int expected[8] = {100, 101, 102, 102, 104, 105, 105, 106};
    picture.check_row(expected, "intra strong bS 4");
    check_equal(picture.cb[7], 102, "chroma bS 4 p0");
    check_equal(picture.cb[8], 105, "chroma bS 4 q0");
    check_equal(picture.cr[16 * 7 + 6], 100, "chroma bS 4 p1 kept");
  }
  {
    TwoMbPicture picture(100, 106, false);
    for (auto &mb : picture.info)
      for (int k = 0; k < 16; k++) mb.mv_x[k] = 0;
    for (int k = 0; k < 16; k++) picture.info[1].mv_x[k] = 4;
    picture.run();
    // delta = (24 - 6 + 4) >> 3 = 2, p1 and q1 move by tC0 1
    const int expected[8] = {100, 100, 101, 102, 104, 105, 106, 106};
    picture.check_row(expected, "inter bS 1");
    check_equal(picture.cb[7], 102, "chroma bS 1 p0");
    check_equal(picture.cb[8], 104, "chroma bS 1 q0");
  }
  {
    TwoMbPicture picture(100, 106, false);
    for (int k = 0; k < 16; k++) picture.info[1].mv_y[k] = -3;
    picture.run();
    const int expected[8] = {100, 100, 100, 100, 106, 106, 106, 106};
    picture.check_row(expected, "inter bS 0");
  }
  {
    TwoMbPicture picture(100, 106, false);
    picture.info[0].nonzero_luma = 1u << 7;  // block (3,1) of the left macroblock
    picture.run();
    for (int y = 0; y < 16; y++) {
      const bool filtered = y >= 4 && y < 8;
      check_equal(picture.luma[32 * y + 15], filtered ? 102 : 100, "bS 2 rows 4..7 only");
    }
  }
  {
    TwoMbPicture picture(100, 110, true);
    picture.run(1);
    const int expected[8] = {100, 100, 100, 100, 110, 110, 110, 110};
    picture.check_row(expected, "disable_deblocking_filter_idc 1");
  }
  {
    // index A 30 - 12 = 18 gives alpha 5, so a step of 10 stays
    TwoMbPicture picture(100, 110, true);
    picture.run(0, -6, 0);
    const int expected[8] = {100, 100, 100, 100, 110, 110, 110, 110};
    picture.check_row(expected, "alpha offset -6");
  }
  {
    // I_PCM filters with qP 0 on its side: (0 + 30 + 1) >> 1 = 15 gives alpha 0
    TwoMbPicture picture(100, 101, true);
    picture.info[0].pcm = true;
    picture.run();
    const int expected[8] = {100, 100, 100, 100, 101, 101, 101, 101};
    picture.check_row(expected, "I_PCM neighbour");
  }
}

// -----------------------------------------------------------------------------
// CAVLC parser for the round trip
// -----------------------------------------------------------------------------
class BitReader {
 public:
  explicit BitReader(const std::vector<uint8_t> &data) : data_(data) {}
  int bit() {
    if (position_ >= data_.size() * 8) throw std::runtime_error("read past end");
    const int value = (data_[position_ >> 3] >> (7 - (position_ & 7))) & 1;
    position_++;
    return value;
  }
  uint32_t u(int bits) {
    uint32_t value = 0;
    for (int k = 0; k < bits; k++) value = (value << 1) | uint32_t(bit());
    return value;
  }
  uint32_t ue() {
    int zeros = 0;
    while (bit() == 0) zeros++;
    return (1u << zeros) - 1 + u(zeros);
  }
  int32_t se() {
    const uint32_t code = ue();
    return (code & 1) ? int32_t((code + 1) / 2) : -int32_t(code / 2);
  }
  size_t position() const { return position_; }

 private:
  const std::vector<uint8_t> &data_;
  size_t                      position_ = 0;
};

// Matches the next bits against every candidate code of one syntax element and
// requires exactly one match, which also checks that each table is prefix-free.
template <typename Writer>
int read_symbol(BitReader &reader, const std::vector<uint8_t> &data, int candidates,
                Writer write_candidate) {
  int    found        = -1;
  size_t found_length = 0;
  for (int value = 0; value < candidates; value++) {
    BitWriter code;
    if (!write_candidate(code, value)) continue;
    bool match = true;
    for (size_t k = 0; k < code.bit_count() && match; k++) {
      const size_t position = reader.position() + k;
      if (position >= data.size() * 8) {
        match = false;
        break;
      }
      const int bit = (data[position >> 3] >> (7 - (position & 7))) & 1;
      match         = bit == ((code.bytes()[k >> 3] >> (7 - (k & 7))) & 1);
    }
    if (!match) continue;
    if (found >= 0) throw std::runtime_error("two codes match");
    found        = value;
    found_length = code.bit_count();
  }
  if (found < 0) throw std::runtime_error("no code matches");
  for (size_t k = 0; k < found_length; k++) reader.bit();
  return found;
}

// residual_block_cavlc of clause 7.3.5.3.2 with the level decoding of clause 9.2.2.1
void read_residual_block(BitReader &reader, const std::vector<uint8_t> &data, int32_t level_scan[16],
                         int start_idx, int end_idx, int nc) {
  const int max_coeff = end_idx - start_idx + 1;
  for (int k = 0; k < 16; k++) level_scan[k] = 0;

  const int token = read_symbol(reader, data, 17 * 4, [&](BitWriter &bw, int value) {
    const int total = value >> 2;
    const int ones  = value & 3;
    if (ones > total || ones > 3 || total > max_coeff) return false;
    write_coeff_token(bw, total, ones, nc);
    return true;
  });
  const int total_coeff   = token >> 2;
  const int trailing_ones = token & 3;
  if (total_coeff == 0) return;

  int32_t level_value[16];
  int     suffix_length = (total_coeff > 10 && trailing_ones < 3) ? 1 : 0;
  for (int i = 0; i < total_coeff; i++) {
    if (i < trailing_ones) {
      level_value[i] = reader.bit() ? -1 : 1;
      continue;
    }
    int level_prefix = 0;
    while (reader.bit() == 0) level_prefix++;
    int level_code = (std::min(15, level_prefix) << suffix_length);
    int suffix_size = suffix_length;
    if (level_prefix == 14 && suffix_length == 0) suffix_size = 4;
    if (level_prefix >= 15) suffix_size = level_prefix - 3;
    if (suffix_size > 0) level_code += int(reader.u(suffix_size));
    if (level_prefix >= 15 && suffix_length == 0) level_code += 15;
    if (level_prefix >= 16) level_code += (1 << (level_prefix - 3)) - 4096;
    if (level_prefix > 15) throw std::runtime_error("level_prefix above 15");
    if (i == trailing_ones && trailing_ones < 3) level_code += 2;
    level_value[i] = (level_code & 1) ? (-level_code - 1) >> 1 : (level_code + 2) >> 1;
    if (suffix_length == 0) suffix_length = 1;
    if (std::abs(level_value[i]) > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
  }

  int zeros_left = 0;
  if (total_coeff < max_coeff) {
    zeros_left = read_symbol(reader, data, 16, [&](BitWriter &bw, int value) {
      if (value > max_coeff - total_coeff) return false;
      write_total_zeros(bw, value, total_coeff, nc == -1);
      return true;
    });
  }

  int run_value[16];
  for (int i = 0; i < total_coeff - 1; i++) {
    if (zeros_left > 0) {
      run_value[i] = read_symbol(reader, data, 15, [&](BitWriter &bw, int value) {
        if (value > zeros_left) return false;
        write_run_before(bw, value, zeros_left);
        return true;
      });
    } else {
      run_value[i] = 0;
    }
    zeros_left -= run_value[i];
  }
  run_value[total_coeff - 1] = zeros_left;

  int coeff_num = -1;
  for (int i = total_coeff - 1; i >= 0; i--) {
    coeff_num += run_value[i] + 1;
    level_scan[start_idx + coeff_num] = level_value[i];
  }
}

// -----------------------------------------------------------------------------
// Bit writer and CAVLC
// -----------------------------------------------------------------------------
void test_cavlc(std::mt19937 &rng) {
  BitWriter golomb;
  golomb.ue(0);
  golomb.ue(1);
  golomb.ue(3);
  golomb.se(-2);
  golomb.se(3);
  golomb.u(3, 5);
  check(bit_string(golomb) == "1" "010" "00100" "00101" "00110" "101", "Exp-Golomb codes");
  check(!golomb.byte_aligned(), "not aligned after 22 bits");
  golomb.trailing_bits();
  check(golomb.byte_aligned() && golomb.bit_count() == 24, "trailing bits align");
  check_equal(golomb.bytes()[2], 0xd6, "trailing bits value");

  check_equal(cavlc_nc(3, 6, true, true), 5, "nC both");
  check_equal(cavlc_nc(3, 6, false, true), 6, "nC top only");
  check_equal(cavlc_nc(3, 6, true, false), 3, "nC left only");
  check_equal(cavlc_nc(3, 6, false, false), 0, "nC none");

  // 0 3 -1 0 / 0 -1 1 0 / 1 0 0 0 / 0 0 0 0 with nC 0, worked through clause 9.2
  const int32_t block[16] = {0, 3, -1, 0, 0, -1, 1, 0, 1, 0, 0, 0, 0, 0, 0, 0};
  int32_t       scan[16];
  for (int k = 0; k < 16; k++) scan[k] = block[zigzag_4x4[k]];
  BitWriter worked;
  check_equal(write_residual_block_cavlc(worked, scan, 0, 15, 0), 5, "worked TotalCoeff");
  check(bit_string(worked) == "0000100" "011" "1" "0010" "111" "10" "1" "1" "01",
        "worked example bits " + bit_string(worked));

  BitWriter empty_dc;
  const int32_t zeros[16] = {};
  write_residual_block_cavlc(empty_dc, zeros, 0, 3, -1);
  check(bit_string(empty_dc) == "01", "chroma DC empty");
  BitWriter empty_high;
  write_residual_block_cavlc(empty_high, zeros, 1, 15, 9);
  check(bit_string(empty_high) == "000011", "empty with nC 9");

  // largest levels: suffixLength 0 escape and every suffix length
  int32_t big[16] = {2063, -2063, 2063, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, -2063};
  BitWriter big_writer;
  write_residual_block_cavlc(big_writer, big, 0, 15, 0);
  BitWriter            big_copy = big_writer;
  big_copy.trailing_bits();
  BitReader            big_reader(big_copy.bytes());
  int32_t              big_back[16];
  read_residual_block(big_reader, big_copy.bytes(), big_back, 0, 15, 0);
  bool same = true;
  for (int k = 0; k < 16; k++) same &= big_back[k] == big[k];
  check(same, "levels of 2063 round trip");

  // random blocks of every kind in one stream
  struct Block {
    int32_t levels[16];
    int     start;
    int     end;
    int     nc;
  };
  const int ncs[] = {-1, 0, 1, 2, 3, 4, 7, 8, 16};
  std::vector<Block> blocks;
  BitWriter          stream;
  std::uniform_int_distribution<int> pick(0, 1 << 20);
  for (int trial = 0; trial < 6000; trial++) {
    Block b{};
    const int kind = pick(rng) % 3;
    b.start        = kind == 1 ? 1 : 0;
    b.end          = kind == 2 ? 3 : 15;
    b.nc           = kind == 2 ? -1 : ncs[1 + pick(rng) % 8];
    const int density = pick(rng) % 17;
    const int scale   = pick(rng) % 6;
    for (int k = b.start; k <= b.end; k++) {
      if (pick(rng) % 16 >= density) continue;
      int magnitude = 1 + (scale == 0 ? 0 : pick(rng) % (scale == 5 ? 2063 : (4 << (2 * scale))));
      if (magnitude > 2063) magnitude = 2063;
      b.levels[k] = (pick(rng) & 1) ? -magnitude : magnitude;
    }
    int count = 0;
    for (int k = 0; k < 16; k++) count += b.levels[k] != 0;
    check_equal(write_residual_block_cavlc(stream, b.levels, b.start, b.end, b.nc), count,
                "TotalCoeff return");
    blocks.push_back(b);
  }
  stream.trailing_bits();

  BitReader reader(stream.bytes());
  int       bad = 0;
  try {
    for (const Block &b : blocks) {
      int32_t back[16];
      read_residual_block(reader, stream.bytes(), back, b.start, b.end, b.nc);
      for (int k = 0; k < 16; k++) bad += back[k] != b.levels[k];
    }
  } catch (const std::exception &error) {
    check(false, std::string("CAVLC parse: ") + error.what());
  }
  check_equal(bad, 0, "CAVLC random round trip mismatching levels");
  check_equal(long(reader.position() + 8 - (reader.position() & 7)), long(stream.bit_count()),
              "CAVLC stream fully consumed");

  // emulation prevention
  const std::vector<uint8_t> nal = nal_wrap(3, 5, {0x00, 0x00, 0x01, 0x00, 0x00, 0x00, 0x00});
  const std::vector<uint8_t> expected = {0x00, 0x00, 0x00, 0x01, 0x65, 0x00, 0x00, 0x03, 0x01,
                                         0x00, 0x00, 0x03, 0x00, 0x00, 0x03};
  check(nal == expected, "nal_wrap emulation prevention");
  const std::vector<uint8_t> plain = nal_wrap(0, 12, {0x00, 0x00, 0x04, 0x80});
  check(plain == std::vector<uint8_t>({0, 0, 0, 1, 0x0c, 0, 0, 4, 0x80}), "nal_wrap no insertion");
}

// -----------------------------------------------------------------------------
// Job record fields
// -----------------------------------------------------------------------------
void test_job_record() {
  const JobConfig reset = decode_job(JobRegisters{});
  check_equal(reset.width, 1920, "reset WIDTH");
  check_equal(reset.height, 1080, "reset HEIGHT");
  check_equal(reset.qp_i, 26, "reset QP_I");
  check_equal(reset.qp_p, 28, "reset QP_P");
  check_equal(reset.qp_min, 0, "reset QP_MIN");
  check_equal(reset.qp_max, 51, "reset QP_MAX");
  check_equal(reset.frame_rate, 30, "reset FRAME_RATE");
  check_equal(reset.mb_qp_bound, 2, "reset MB_QP_BOUND");
  check_equal(reset.skip_threshold, 512, "reset SKIP_THRESHOLD.LUMA");
  check_equal(reset.skip_threshold_chroma, 128, "reset SKIP_THRESHOLD.CHROMA");
  check_equal(reset.ipcm_limit, 3200, "reset IPCM_LIMIT");

  JobRegisters registers;
  registers.pic_size  = (70u << 16) | 100u;
  registers.coding    = 1u | (2u << 1) | (0xau << 4) | (0x6u << 8) | (0x14u << 16);
  registers.gop       = (1u << 16) | 30u;
  registers.rc_mode   = (6u << 16) | (25u << 8) | 1u;
  registers.job_flags = 1;
  const JobConfig job = decode_job(registers);
  check_equal(job.width, 100, "WIDTH");
  check_equal(job.height, 70, "HEIGHT");
  check_equal(job.entropy_mode, 1, "ENTROPY_MODE");
  check_equal(job.deblock_idc, 2, "DEBLOCK_IDC");
  check_equal(job.alpha_offset_div2, -6, "ALPHA_OFFSET_DIV2");
  check_equal(job.beta_offset_div2, 6, "BETA_OFFSET_DIV2");
  check_equal(job.chroma_qp_offset, -12, "CHROMA_QP_OFFSET");
  check_equal(job.idr_period, 30, "IDR_PERIOD");
  check(job.refresh_enable, "REFRESH_ENABLE");
  check_equal(job.rc_mode, 1, "MODE");
  check_equal(job.frame_rate, 25, "FRAME_RATE");
  check_equal(job.mb_qp_bound, 6, "MB_QP_BOUND");
  check(job.force_idr, "FORCE_IDR");

  check_equal(se_len(0), 1, "se_len 0");
  check_equal(se_len(1), 3, "se_len 1");
  check_equal(se_len(-1), 3, "se_len -1");
  check_equal(se_len(2), 5, "se_len 2");
  check_equal(se_len(-4), 7, "se_len -4");
  check_equal(ue_len(6), 5, "ue_len 6");
  check_equal(ue_len(7), 7, "ue_len 7");
}

}  // namespace

int main() {
  std::mt19937 rng(20261220);
  test_transforms(rng);
  test_quantization(rng);
  test_dc_gain(rng);
  test_intra();
  test_inter(rng);
  test_deblock();
  test_cavlc(rng);
  test_job_record();
  if (failures == 0) {
    std::printf("PASS model_kernels (%d checks)\n", checks);
    return 0;
  }
  std::printf("FAIL model_kernels %d of %d checks\n", failures, checks);
  return 1;
}
