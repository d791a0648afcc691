// -----------------------------------------------------------------------------
// pav_intra_dpi.cpp
// Expected intra 16x16, chroma and 4x4 choices from the model
// -----------------------------------------------------------------------------
#include <cstdint>

#include "pav_model.h"

using namespace pav_model;

extern "C" {

// source: 256 luma samples in raster order, then 64 Cb and 64 Cr.
// neighbours: top 16 luma, 8 Cb, 8 Cr, then left in the same order, then the
// top-left luma, Cb and Cr samples.
// result: intra 16x16 mode, SATD_I16, chroma mode, chroma cost.
void intra_ref(const uint8_t *source, const uint8_t *neighbours, int avail_top, int avail_left,
               int *result) {
  const uint8_t *top       = neighbours;
  const uint8_t *left      = neighbours + 32;
  const uint8_t *top_left  = neighbours + 64;
  uint8_t        chroma_top[2][8];
  uint8_t        chroma_left[2][8];
  uint8_t        chroma_top_left[2] = {top_left[1], top_left[2]};
  for (int component = 0; component < 2; component++) {
    for (int k = 0; k < 8; k++) {
      chroma_top[component][k]  = top[16 + 8 * component + k];
      chroma_left[component][k] = left[16 + 8 * component + k];
    }
  }

  int satd        = 0;
  int chroma_cost = 0;
  result[0] = choose_intra16x16(source, top, left, top_left[0], avail_left != 0, avail_top != 0,
                                satd);
  result[1] = satd;
  result[2] = choose_chroma8x8(source + 256, source + 320, chroma_top, chroma_left,
                               chroma_top_left, avail_left != 0, avail_top != 0, chroma_cost);
  result[3] = chroma_cost;
}

// The model's intra 4x4 search, as the encoder runs it with
// BuildOptions.intra4x4_search set, refresh_column set for the refresh column
// of a P picture. top: the top-left sample, the 16 samples
// above and the 4 above right. modes: the left macroblock's right block column
// (4), then the top macroblock's bottom block row (4). result: sixteen modes in
// raster order, then J_I4.
void intra4_ref(const uint8_t *source, const uint8_t *top, const uint8_t *left,
                const int *modes, int avail_top, int avail_left, int avail_top_right,
                int refresh_column, int qp, int cavlc, int *result) {
  Intra4x4Neighbours neighbours;
  neighbours.top_right_unrefreshed = refresh_column != 0 && avail_top_right != 0;
  neighbours.avail_left      = avail_left != 0;
  neighbours.avail_top       = avail_top != 0;
  neighbours.avail_top_right = avail_top_right != 0;
  neighbours.avail_top_left  = avail_top != 0 && avail_left != 0;
  for (int k = 0; k < 21; k++) neighbours.top[k] = top[k];
  for (int k = 0; k < 16; k++) neighbours.left[k] = left[k];
  for (int k = 0; k < 4; k++) {
    neighbours.left_modes[k] = modes[k];
    neighbours.top_modes[k]  = modes[4 + k];
  }
  int  chosen[16];
  long cost = intra4x4_search(source, neighbours, qp, cavlc != 0, chosen);
  for (int k = 0; k < 16; k++) result[k] = chosen[k];
  result[16] = int(cost);
}

}  // extern "C"
