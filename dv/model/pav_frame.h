// -----------------------------------------------------------------------------
// pav_frame.h
// Frame coder internals shared by the encoder sources
// -----------------------------------------------------------------------------
#ifndef PAV_FRAME_H
#define PAV_FRAME_H

#include <array>
#include <memory>
#include <vector>

#include "pav_model.h"

namespace pav_model {
namespace detail {

struct Mv {
  int  x = 0;
  int  y = 0;
  bool operator==(const Mv &other) const { return x == other.x && y == other.y; }
  bool operator!=(const Mv &other) const { return !(*this == other); }
};

// Neighbouring partition for vector prediction, clause 8.4.1.3.2
struct Neighbour {
  bool available = false;
  int  ref       = -1;
  Mv   mv;
};

// shape 0: 16x16 or 8x8, 1: 16x8, 2: 8x16; part is the partition index within the shape
Mv predict_mv(Neighbour a, Neighbour b, Neighbour c, int shape, int part);

extern const int lambda_sad[52];
extern const int lambda_satd[52];

// Partitions of the integer and fractional search: x, y, width, height
struct PartitionShape {
  int x;
  int y;
  int width;
  int height;
};
extern const PartitionShape search_partitions[9];

// luma4x4BlkIdx to 4x4 block column and row, clause 6.4.3
extern const int block_column[16];
extern const int block_row[16];

int satd_4x4(const int32_t difference[16]);

// Final state of a coded macroblock, as the neighbours of later ones see it
struct MbState {
  MbType   type               = MbType::P_SKIP;
  bool     intra              = false;
  int      qp                 = 0;
  Mv       mv[16];                    // 4x4 blocks in raster order
  uint8_t  luma_coeff[16]     = {};   // TotalCoeff per luma 4x4 block, raster order
  uint8_t  chroma_coeff[2][4] = {};
  uint16_t nonzero            = 0;
  uint8_t  intra4_modes[16]   = {};   // raster order, meaningful for I_NxN only
  CabacNeighbour cabac;
};

// Integer search result of S1
struct SearchResult {
  bool early_skip = false;
  Mv   skip_vector;
  Mv   vectors[9];
  int  sads[9] = {};
  Mv   result16;
};

// Fractional and intra search result of S2
struct EstimateResult {
  Mv   vectors[9];
  int  costs[9]         = {};
  int  type_costs[4]    = {};
  Mv   result16;
  int  intra16_mode     = 2;
  int  intra16_satd     = 0;
  int  chroma_mode      = 0;
  int  chroma_cost      = 0;
  bool intra4_searched  = false;
  int  intra4_modes[16] = {};  // raster order
  long intra4_cost      = 0;
};

// Picture-level values of rate control used per macroblock (all bit figures times F)
struct RateContext {
  bool    enabled     = false;
  int64_t frame_rate  = 1;
  int64_t target      = 0;  // Tf
  int64_t hard_limit  = 0;  // Hl
  int64_t header_bits = 0;  // Hd, plain bits
  int     bound       = 2;
  int     qp_min      = 0;
  int     qp_max      = 51;
  int     rmax        = 3200;
};

// Working data of the macroblock in S3
struct MbWork {
  MbType  type         = MbType::I_16X16;
  bool    intra        = true;
  int     qp           = 0;
  int     intra16_mode = 2;
  int     chroma_mode  = 0;
  int     part_count   = 0;
  Mv      mvd[4];
  Mv      mv[16];
  uint8_t prediction[256];
  uint8_t chroma_prediction[2][64];
  int32_t luma[16][16];         // levels per raster 4x4 block, scan order
  int32_t luma_dc[16];           // scan order
  int32_t chroma_dc[2][4];
  int32_t chroma_ac[2][4][16];   // scan order, position 0 unused
  int     cbp_luma     = 0;
  int     cbp_chroma   = 0;
  uint8_t luma_coeff[16];
  uint8_t chroma_coeff[2][4];
  int     intra4_modes[16];      // raster order
  int     intra4_predicted[16];  // predIntra4x4PredMode, raster order
  bool    forced_intra16 = false;  // frame bit limit: every level 0, mb_qp_delta 0
};

class FrameCoder {
 public:
  // refresh_column is the forced-intra column of a P picture, or -1
  FrameCoder(const BuildOptions &options, const JobConfig &job, const Picture &source,
             const Picture *reference, FrameType type, int frame_qp, int refresh_column,
             const RateContext &rate);

  // Codes all macroblocks into slice data after the given slice header bits.
  void code_slice(BitWriter &slice);

  // bins of the slice data under CABAC
  int64_t cabac_bins() const { return cabac_ ? cabac_->bins() : 0; }

  Picture               recon;  // coded size, unfiltered until deblock()
  std::vector<MbRecord> records;
  void                  deblock();

 private:
  // source and reference access
  int  source_luma(int mb_x, int mb_y, int x, int y) const;
  int  source_chroma(int component, int mb_x, int mb_y, int x, int y) const;
  void load_source(int mb_x, int mb_y);

  // neighbours
  Neighbour final_block(int mb_x, int mb_y, int block_x, int block_y) const;
  Mv        estimated_predictor(int mb_x, int mb_y, Mv left) const;
  Mv        speculative_skip(int mb_x, int mb_y, Mv left) const;
  Mv        exact_skip(int mb_x, int mb_y) const;

  // S1 and S2
  bool             restricted(int mb_x) const;
  MacroblockSearch search_context(int mb_x, int mb_y) const;
  void integer_search(int mb_x, int mb_y, SearchResult &result);
  void fractional_search(int mb_x, int mb_y, const SearchResult &search, EstimateResult &estimate);
  void intra_search(int mb_x, int mb_y, EstimateResult &estimate);
  void intra4x4_search(int mb_x, int mb_y, EstimateResult &estimate);
  bool block_available(int mb_x, int mb_y, int x, int y, int block_index) const;
  int  intra4x4_predicted_mode(int mb_x, int mb_y, int block_x, int block_y, const int modes[16]) const;
  void intra4x4_code(int mb_x, int mb_y, MbWork &work, bool zero_levels);

  // S3
  void      code_macroblock(int mb_x, int mb_y, BitWriter &slice);
  bool      rate_control(int index);
  int64_t   forced_reserve(int64_t index) const;
  Neighbour neighbour_at(int mb_x, int mb_y, int x, int y, const Mv current[16],
                         const bool decoded[16]) const;
  void      set_inter_vectors(int mb_x, int mb_y, MbWork &work, const Mv *vectors);
  void      predict_inter(int mb_x, int mb_y, MbWork &work) const;
  void      predict_intra(int mb_x, int mb_y, MbWork &work) const;
  void      transform_quantize(MbWork &work, bool zero_levels) const;
  void      reconstruct(int mb_x, int mb_y, const MbWork &work);
  int       luma_nc(int mb_x, int mb_y, int block_x, int block_y, const MbWork &work) const;
  int       chroma_nc(int mb_x, int mb_y, int component, int block_x, int block_y,
                      const MbWork &work) const;
  void      write_macroblock(BitWriter &bw, int mb_x, int mb_y, const MbWork &work,
                             int qp_delta) const;
  CabacMacroblock       cabac_syntax(const MbWork &work, int qp_delta, bool last) const;
  std::vector<CabacBin> cabac_bins(int mb_x, int mb_y, const CabacMacroblock &syntax) const;
  void                  write_cabac(const std::vector<CabacBin> &bins, BitWriter &slice);

  const BuildOptions &options_;
  const JobConfig    &job_;
  const Picture      &source_;
  const Picture      *reference_;
  FrameType           type_;
  int                 frame_qp_;
  int                 width_mbs_;
  int                 height_mbs_;
  int                 chroma_qp_offset_;
  int                 refresh_column_;
  RateContext         rate_;
  int                 current_qp_ = 0;
  bool                lifted_     = false;
  std::vector<int64_t> bits_after_;  // slice data bits once each macroblock is coded
  size_t              slice_data_start_ = 0;

  std::vector<uint8_t> reference_cb_;
  std::vector<uint8_t> reference_cr_;

  std::vector<MbState>        states_;
  std::vector<SearchResult>   searches_;
  std::vector<EstimateResult> estimates_;

  uint8_t source_mb_[256];
  uint8_t source_cb_[64];
  uint8_t source_cr_[64];
  // I_PCM samples: the source under CAVLC, the unfiltered reconstruction after a rewind
  uint8_t pcm_samples_[384];

  int skip_run_ = 0;
  int qp_pred_  = 0;

  // CABAC
  std::unique_ptr<CabacEncoder> cabac_;
  bool                          previous_delta_ = false;
  int64_t                       pcm_bits_       = 0;  // I_PCM bits outside the shift count
};

}  // namespace detail
}  // namespace pav_model

#endif  // PAV_FRAME_H
