// -----------------------------------------------------------------------------
// pav_model.h
// Bit-exact reference model kernels and encoder
// -----------------------------------------------------------------------------
#ifndef PAV_MODEL_H
#define PAV_MODEL_H

#include <cstddef>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace pav_model {

// -----------------------------------------------------------------------------
// Transforms
// -----------------------------------------------------------------------------
// Forward core transform Cf X Cf^T, raster order in and out.
void forward_core_4x4(const int32_t residual[16], int32_t coef[16]);
// Inverse core transform of H.264 clause 8.5.12.2, including (x + 32) >> 6.
void inverse_core_4x4(const int32_t scaled[16], int32_t residual[16]);
// H X H with no division.
void forward_hadamard_4x4(const int32_t in[16], int32_t out[16]);
void inverse_hadamard_4x4(const int32_t in[16], int32_t out[16]);
void forward_hadamard_2x2(const int32_t in[4], int32_t out[4]);
void inverse_hadamard_2x2(const int32_t in[4], int32_t out[4]);

// -----------------------------------------------------------------------------
// Quantization and scaling
// -----------------------------------------------------------------------------
int     chroma_qp(int qp, int chroma_qp_index_offset);
int32_t quantize_ac(int32_t w, int qp, int raster_pos, bool intra);
int32_t quantize_luma_dc(int32_t d, int qp, bool intra);
int32_t quantize_chroma_dc(int32_t d, int qpc, bool intra);
int32_t clip_level_cavlc(int32_t level);
// Clause 8.5.12.1. With ac_only the DC position is left 0 for the caller.
void dequant_4x4(const int32_t level_raster[16], int qp, bool ac_only, int32_t out[16]);
// Clause 8.5.10, dc_out in raster order of the 4x4 DC array.
void dequant_luma_dc(const int32_t level_raster[16], int qp, int32_t dc_out[16]);
// Clause 8.5.11.
void dequant_chroma_dc(const int32_t level[4], int qpc, int32_t dc_out[4]);

// Scan position to raster index (frame zigzag).
extern const int zigzag_4x4[16];

// -----------------------------------------------------------------------------
// Intra prediction
// -----------------------------------------------------------------------------
// Intra 16x16 modes: 0 vertical, 1 horizontal, 2 DC, 3 plane.
void predict_intra16x16(int mode, const uint8_t top[16], const uint8_t left[16], uint8_t top_left,
                        bool avail_left, bool avail_top, bool avail_top_left, uint8_t pred[256]);
// Chroma modes: 0 DC, 1 horizontal, 2 vertical, 3 plane.
void predict_chroma8x8(int mode, const uint8_t top[8], const uint8_t left[8], uint8_t top_left,
                       bool avail_left, bool avail_top, bool avail_top_left, uint8_t pred[64]);
// Intra 4x4 modes 0..8 of clause 8.3.1.2. top holds 8 samples (4 above, 4 above right).
void predict_intra4x4(int mode, const uint8_t top[8], const uint8_t left[4], uint8_t top_left,
                      bool avail_left, bool avail_top, bool avail_top_right, bool avail_top_left,
                      uint8_t pred[16]);

// -----------------------------------------------------------------------------
// Inter prediction sample interpolation
// -----------------------------------------------------------------------------
// Coordinates are clamped to the coded picture (width, height).
uint8_t luma_sample_qpel(const uint8_t *plane, int stride, int width, int height, int x_qpel,
                         int y_qpel);
// One chroma plane, width and height of that plane.
uint8_t chroma_sample_eighth(const uint8_t *plane, int stride, int width, int height, int x_eighth,
                             int y_eighth);

// -----------------------------------------------------------------------------
// Deblocking
// -----------------------------------------------------------------------------
// nonzero_luma bit n is 4x4 block n in raster order within the macroblock (bit 4*y + x).
// mv_x and mv_y are per 4x4 block in the same raster order, quarter samples.
struct MbDeblockInfo {
  bool     intra;
  bool     pcm;
  int      qp;
  uint16_t nonzero_luma;
  int16_t  mv_x[16];
  int16_t  mv_y[16];
};

// Whole picture in place. Planes are width_mbs*16 (luma) and width_mbs*8 (cb, cr) wide,
// unpadded, with height_mbs*16 and height_mbs*8 rows.
void deblock_picture(uint8_t *luma, uint8_t *cb, uint8_t *cr, int width_mbs, int height_mbs,
                     const MbDeblockInfo *info, int chroma_qp_offset, int disable_idc,
                     int alpha_offset_div2, int beta_offset_div2);

// -----------------------------------------------------------------------------
// Bit writer and CAVLC
// -----------------------------------------------------------------------------
class BitWriter {
 public:
  void                        u(int bits, uint32_t value);
  void                        ue(uint32_t v);
  void                        se(int32_t v);
  void                        trailing_bits();
  bool                        byte_aligned() const;
  size_t                      bit_count() const;
  const std::vector<uint8_t> &bytes() const;
  void                        append(const BitWriter &other);
  // drops every bit from position bits on
  void                        truncate(size_t bits);

 private:
  std::vector<uint8_t> data_;
  size_t               bits_ = 0;
};

// nC of clause 9.2.1 from the neighbours' total coefficient counts.
int cavlc_nc(int na, int nb, bool avail_a, bool avail_b);
// level_scan in scan order; positions start_idx..end_idx are coded. nc is -1 for chroma DC.
// Returns TotalCoeff.
int write_residual_block_cavlc(BitWriter &bw, const int32_t level_scan[16], int start_idx,
                               int end_idx, int nc);
// Single syntax elements of clause 9.2, for parsers and length estimates
void write_coeff_token(BitWriter &bw, int total_coeff, int trailing_ones, int nc);
void write_total_zeros(BitWriter &bw, int total_zeros, int total_coeff, bool chroma_dc);
void write_run_before(BitWriter &bw, int run_before, int zeros_left);
// Start code 00 00 00 01, NAL header and emulation prevention.
std::vector<uint8_t> nal_wrap(int nal_ref_idc, int nal_unit_type, const std::vector<uint8_t> &rbsp);

// Exp-Golomb code lengths of clause 9.1
int ue_len(uint32_t k);
int se_len(int32_t v);

// -----------------------------------------------------------------------------
// CABAC, clause 9.3
// -----------------------------------------------------------------------------
// Tables of the standard: rangeTabLPS (table 9-44), transIdxLPS and transIdxMPS
// (table 9-45), and m, n of tables 9-12 to 9-23 for ctxIdx 0 to 398. Column 0 of
// m and n is for I slices, columns 1 to 3 for cabac_init_idc 0 to 2.
constexpr int cabac_context_count = 399;

struct CabacTables {
  uint8_t range_lps[64][4];
  uint8_t next_state_lps[64];
  uint8_t next_state_mps[64];
  int8_t  m[4][cabac_context_count];
  int8_t  n[4][cabac_context_count];
};

// The tables of the standard. Throws std::runtime_error while they are not entered.
const CabacTables &standard_cabac_tables();

struct CabacContext {
  uint8_t state = 0;  // pStateIdx
  uint8_t mps   = 0;  // valMPS
};

// Clause 9.3.1.1 for one context
CabacContext cabac_init_context(int m, int n, int slice_qp);

enum class BinKind : uint8_t { DECISION, BYPASS, TERMINATE };

struct CabacBin {
  uint16_t context;  // ctxIdx; 276 for terminate bins, 0 for bypass bins
  BinKind  kind;
  uint8_t  value;
};

// Arithmetic encoder of clause 9.3.4, writing into a bit writer the caller owns
class CabacEncoder {
 public:
  explicit CabacEncoder(const CabacTables &tables);
  // init_type 0 for I slices, 1 + cabac_init_idc for P slices
  void init_contexts(int slice_qp, int init_type);
  // Engine initialization of clause 9.3.4.1, at the slice data and after I_PCM samples
  void start(BitWriter &out);
  void encode_decision(int context, int bin);
  // the same with a context state the caller keeps
  void encode_decision(CabacContext &state, int bin);
  void encode_bypass(int bin);
  // A bin of 1 ends with the flush of clause 9.3.4.6.
  void encode_terminate(int bin);
  void encode(const CabacBin &bin);
  // Clause 9.3.4.2 from codIRangeLPS, without the state tables
  void encode_with_range(int range_lps, bool lps);

  CabacContext       &context(int index) { return contexts_[index]; }
  const CabacContext &context(int index) const { return contexts_[index]; }
  int                 low() const { return low_; }
  int                 range() const { return range_; }
  int                 outstanding() const { return outstanding_; }
  // renormalization shifts (one per bypass bin included) and bins since construction
  int64_t shifts() const { return shifts_; }
  int64_t bins() const { return bins_; }

  // Entropy state that coding a macroblock changes, for the I_PCM rewind
  struct Checkpoint {
    CabacContext contexts[cabac_context_count];
    int          low;
    int          range;
    int          outstanding;
    bool         first_bit;
    int64_t      shifts;
    int64_t      bins;
  };
  Checkpoint checkpoint() const;
  void       restore(const Checkpoint &saved);

 private:
  void renormalize();
  void put_bit(int bit);
  void flush();

  const CabacTables &tables_;
  BitWriter         *out_         = nullptr;
  CabacContext       contexts_[cabac_context_count];
  int                low_         = 0;
  int                range_       = 510;
  int                outstanding_ = 0;
  bool               first_bit_   = true;
  int64_t            shifts_      = 0;
  int64_t            bins_        = 0;
};

enum class MbType { P_SKIP, P_16X16, P_16X8, P_8X16, P_8X8, I_16X16, I_4X4, I_PCM };


// Syntax values of one macroblock as CABAC codes them. Levels are in scan order, luma
// blocks in raster order of 4x4 blocks (bit 4 * y + x), position 0 unused in AC blocks.
struct CabacMacroblock {
  MbType  type;
  bool    p_slice;
  bool    end_of_slice;
  int     intra16_mode;
  int     chroma_mode;
  int     intra4_modes[16];      // raster order
  int     intra4_predicted[16];  // predIntra4x4PredMode, raster order
  int     cbp_luma;
  int     cbp_chroma;
  int     mvd_x[4];              // per partition, in partition order
  int     mvd_y[4];
  int     qp_delta;
  int32_t luma_dc[16];
  int32_t luma[16][16];
  int32_t chroma_dc[2][4];
  int32_t chroma_ac[2][4][16];
};

// What the context selection of clause 9.3.3.1.1 needs of a neighbouring macroblock
struct CabacNeighbour {
  bool     available       = false;
  MbType   type            = MbType::P_SKIP;
  int      chroma_mode     = 0;
  int      cbp_luma        = 0;
  int      cbp_chroma      = 0;
  bool     luma_dc_coded   = false;  // coded_block_flag of Intra16x16DCLevel
  uint16_t luma_coded      = 0;      // coded_block_flag per luma 4x4 block, bit 4 * y + x
  uint8_t  chroma_dc_coded = 0;      // bit per component
  uint8_t  chroma_ac_coded[2] = {};  // bit 2 * y + x per component
  uint16_t mvd_x[16]       = {};     // absolute vector differences per 4x4 block
  uint16_t mvd_y[16]       = {};
};

// Bins of one macroblock in coding order, from mb_skip_flag in P slices through
// end_of_slice_flag. In an I_PCM macroblock the samples follow the terminate bin of
// mb_type. previous_delta is set when the previous macroblock of the slice carried a
// non-zero mb_qp_delta.
std::vector<CabacBin> cabac_macroblock_bins(const CabacMacroblock &mb, const CabacNeighbour &left,
                                            const CabacNeighbour &top, bool previous_delta);
// The state a coded macroblock presents to later ones
CabacNeighbour cabac_neighbour(const CabacMacroblock &mb);
// Macroblock syntax record of the C entry points, as int words
constexpr int cabac_word_type             = 0;  // MbType in declaration order
constexpr int cabac_word_p_slice          = 1;
constexpr int cabac_word_end_of_slice     = 2;
constexpr int cabac_word_intra16_mode     = 3;
constexpr int cabac_word_chroma_mode      = 4;
constexpr int cabac_word_cbp_luma         = 5;
constexpr int cabac_word_cbp_chroma       = 6;
constexpr int cabac_word_qp_delta         = 7;
constexpr int cabac_word_mvd_x            = 8;    // 4 partitions
constexpr int cabac_word_mvd_y            = 12;   // 4 partitions
constexpr int cabac_word_intra4_modes     = 16;   // 16, raster order
constexpr int cabac_word_intra4_predicted = 32;   // 16, raster order
constexpr int cabac_word_luma_dc          = 48;   // 16, scan order
constexpr int cabac_word_luma             = 64;   // 16 blocks of 16, raster blocks, scan order
constexpr int cabac_word_chroma_dc        = 320;  // 2 components of 4
constexpr int cabac_word_chroma_ac        = 328;  // 2 components of 4 blocks of 16
constexpr int cabac_record_words          = 456;

// Length bound L of the I_PCM check under CABAC (encoder specification, section 7.5)
long cabac_length_bound(const std::vector<CabacBin> &bins);
// Limit of the I_PCM check under CABAC (encoder specification, section 7.5)
constexpr int cabac_ipcm_limit_cap = 3200;
int cabac_ipcm_limit(int ipcm_limit);
// cabac_zero_word count of the encoder specification, section 3.5
int cabac_zero_words(int64_t bins, int pic_size_in_mbs, int64_t nal_bytes);

// -----------------------------------------------------------------------------
// Whole-encoder model
// -----------------------------------------------------------------------------
// NV12 picture: luma rows then interleaved CbCr rows (height / 2), one stride.
struct Picture {
  int                  width  = 0;
  int                  height = 0;
  int                  stride = 0;
  std::vector<uint8_t> luma;
  std::vector<uint8_t> chroma;

  void     allocate(int picture_width, int picture_height, int row_stride);
  uint8_t &y(int x, int row) { return luma[size_t(row) * stride + x]; }
  uint8_t  y(int x, int row) const { return luma[size_t(row) * stride + x]; }
  // component 0 Cb, 1 Cr, chroma sample coordinates
  uint8_t &c(int component, int x, int row) { return chroma[size_t(row) * stride + 2 * x + component]; }
  uint8_t  c(int component, int x, int row) const {
    return chroma[size_t(row) * stride + 2 * x + component];
  }
};

// -----------------------------------------------------------------------------
// Pipeline stages
// -----------------------------------------------------------------------------
// Neighbouring partition of clause 8.4.1.3.2; ref -1 for intra or unavailable.
struct MotionNeighbour {
  bool available = false;
  int  ref       = -1;
  int  x         = 0;
  int  y         = 0;
};

// Clause 8.4.1.3, with c already replaced by d where c is unavailable. shape 0 is
// 16x16 or 8x8, 1 is 16x8 and 2 is 8x16; part is the partition within the shape.
void predict_motion_vector(MotionNeighbour a, MotionNeighbour b, MotionNeighbour c, int shape,
                           int part, int &x, int &y);

// One macroblock searched against the reference picture (coded size, deblocked).
// Partition order 16x16, 16x8 top and bottom, 8x16 left and right, four 8x8.
struct MacroblockSearch {
  const Picture *reference      = nullptr;
  int            mb_x           = 0;
  int            mb_y           = 0;
  const uint8_t *source         = nullptr;  // 256 luma samples, edges repeated
  int            qp             = 26;       // rate control QP of the macroblock
  int            search_range_x = 64;
  // Left of the refresh column: no early skip, and no integer candidate with
  // vx above limit_x (whole samples)
  bool           restricted     = false;
  int            limit_x        = 0;
};

struct IntegerSearchResult {
  bool    early_skip;
  int16_t vector_x[9];  // quarter samples
  int16_t vector_y[9];
  int     sad[9];
};

// Integer search of the encoder specification, sections 4.3 to 4.8. The estimated
// predictor and the speculative skip vector are in quarter samples.
IntegerSearchResult integer_search(const MacroblockSearch &search, int predictor_x,
                                   int predictor_y, int skip_x, int skip_y, int skip_threshold,
                                   int exit_threshold);

struct FractionalSearchResult {
  int16_t vector_x[9];
  int16_t vector_y[9];
  int     cost[9];
};

// Fractional search, sections 5.3 (full_form false) and 5.4, from the integer results.
FractionalSearchResult fractional_search(const MacroblockSearch &search, const int16_t integer_x[9],
                                         const int16_t integer_y[9], int predictor_x,
                                         int predictor_y, bool full_form);

// Intra 16x16 choice of section 6.2. Returns the mode and sets satd to SATD_I16.
int choose_intra16x16(const uint8_t source[256], const uint8_t top[16], const uint8_t left[16],
                      uint8_t top_left, bool avail_left, bool avail_top, int &satd);

// Chroma choice of section 6.3. Returns the mode and sets cost.
int choose_chroma8x8(const uint8_t source_cb[64], const uint8_t source_cr[64],
                     const uint8_t top[2][8], const uint8_t left[2][8], const uint8_t top_left[2],
                     bool avail_left, bool avail_top, int &cost);

// Neighbours of the intra 4x4 search of section 6.4
struct Intra4x4Neighbours {
  uint8_t top[21]         = {};  // [0] top-left, [1..16] row above, [17..20] above right
  uint8_t left[16]        = {};
  bool    avail_left      = false;  // neighbouring macroblocks
  bool    avail_top       = false;
  bool    avail_top_right = false;
  bool    avail_top_left  = false;
  int     left_modes[4]   = {2, 2, 2, 2};  // right column of the left macroblock
  int     top_modes[4]    = {2, 2, 2, 2};  // bottom row of the top macroblock
  // Refresh column below an unrefreshed top-right macroblock: block 5 leaves out
  // modes 3 and 7
  bool    top_right_unrefreshed = false;
};

// Column refresh of the encoder specification, section 9.6. The whole-sample
// limit of a restricted integer candidate, and the quarter-sample limit of a
// restricted final vector.
int refresh_integer_limit(int refresh_column, int mb_x);
int refresh_vector_limit(int refresh_column, int mb_x);

// Intra 4x4 search with its closed loop. Sets modes (raster order), returns J_I4.
long intra4x4_search(const uint8_t source[256], const Intra4x4Neighbours &neighbours, int qp,
                     bool clip_levels, int modes[16]);

// Sample availability of clause 6.4.11.4 for luma4x4BlkIdx block_index at (x, y)
// relative to the macroblock, given the neighbouring macroblocks.
bool intra4x4_sample_available(int x, int y, int block_index, bool avail_left, bool avail_top,
                               bool avail_top_right, bool avail_top_left);

// Build parameters and build choices of the encoder
struct BuildOptions {
  int  search_range_x         = 64;     // SEARCH_RANGE_X, 32 or 64
  bool full_fractional_search = true;   // 49-candidate form of the fractional search
  bool intra4x4_search        = false;  // intra 4x4 search built
  // CABAC tables in place of the standard's, for self-tests of the coder
  const CabacTables *cabac_tables = nullptr;
};

// Staged register fields of one job (interface specification, register map)
struct JobConfig {
  int      width                 = 1920;
  int      height                = 1080;
  int      entropy_mode          = 0;
  int      deblock_idc           = 0;
  int      alpha_offset_div2     = 0;
  int      beta_offset_div2      = 0;
  int      chroma_qp_offset      = 0;
  int      qp_i                  = 26;
  int      qp_p                  = 28;
  int      qp_min                = 0;
  int      qp_max                = 51;
  int      idr_period            = 0;
  bool     refresh_enable        = false;
  int      rc_mode               = 0;
  int      frame_rate            = 30;
  int      mb_qp_bound           = 2;
  uint32_t rc_bitrate            = 0;
  uint32_t rc_cpb_size           = 0;
  int      skip_threshold        = 512;
  int      skip_threshold_chroma = 128;
  int      exit_threshold        = 0;
  int      ipcm_limit            = 3200;
  bool     force_idr             = false;
};

// Register words of a job, at the offsets of the register map
struct JobRegisters {
  uint32_t pic_size       = 0x04380780;
  uint32_t coding         = 0x00000000;
  uint32_t qp             = 0x33001C1A;
  uint32_t gop            = 0x00000000;
  uint32_t rc_mode        = 0x00021E00;
  uint32_t rc_bitrate     = 0;
  uint32_t rc_cpb_size    = 0;
  uint32_t skip_threshold = 0x00800200;
  uint32_t exit_threshold = 0x00000000;
  uint32_t ipcm_limit     = 0x00000C80;
  uint32_t job_flags      = 0;
};

JobConfig decode_job(const JobRegisters &registers);

// Search results and final decision of one macroblock, for unit testbenches.
// Partition order 16x16, 16x8 top and bottom, 8x16 left and right, four 8x8.
struct MbRecord {
  MbType  type;
  int     qp;            // QP_Y
  int     rate_qp;       // rate control QP used for search and quantization
  int     intra16_mode;
  int     chroma_mode;
  int     cbp_luma;
  int     cbp_chroma;
  int16_t mv_x[16];      // final vectors per 4x4 block, raster order
  int16_t mv_y[16];
  bool    early_skip;
  bool    forced;        // forced by the frame bit limit of rate control
  bool    lifted;        // QP lifted to 51 by the frame bit limit
  int     syntax_bits;   // length L of the I_PCM check, 0 for P_Skip
  // Exact check under CABAC: flagged when L passes the capped limit, then the shifts
  // of the trial coding and the type it had before a rewind to I_PCM
  bool    ipcm_flagged;
  bool    ipcm_rewound;
  int     ipcm_shifts;
  MbType  checked_type;
  int16_t checked_mv_x[16];  // vectors of that type, zero for intra
  int16_t checked_mv_y[16];
  int     largest_level; // largest coded level magnitude, 0 for P_Skip and I_PCM
  // S1
  int16_t skip_vector_x;
  int16_t skip_vector_y;
  int16_t integer_x[9];
  int16_t integer_y[9];
  int     integer_sad[9];
  // S2
  int16_t fractional_x[9];
  int16_t fractional_y[9];
  int     fractional_cost[9];
  int     intra16_satd;
  int     chroma_cost;
  int     intra4_modes[16];  // S2 search modes, raster order
  long    intra4_cost;
};

enum class FrameType { IDR = 0, I = 1, P = 2 };

struct FrameResult {
  FrameType             type;
  int                   frame_num;
  int                   idr_pic_id;
  int                   qp;
  bool                  parameter_sets;
  int                   filler_bytes;  // filler data NAL unit, start code included
  int64_t               cabac_bins;    // bins of the slice data under CABAC
  int                   cabac_zero_words;
  std::vector<uint8_t>  bytes;  // Annex B: SPS, PPS when sent, the slice, then filler
  Picture               recon;       // coded size, deblocked
  Picture               unfiltered;  // coded size, before deblocking
  std::vector<MbRecord> macroblocks;
};

class Encoder {
 public:
  explicit Encoder(const BuildOptions &options = BuildOptions());
  // State after reset: the next frame is an IDR picture.
  void reset();
  // Codes one frame. reference is the previous reconstruction (coded size) and is
  // needed for a P picture only.
  FrameResult encode(const JobConfig &job, const Picture &source, const Picture *reference);
  // An aborted frame is first coded with encode(), so that frame_num and idr_pic_id
  // advance, and then marked, which makes the next frame an IDR picture and returns
  // the rate control state to the one before that frame.
  void mark_aborted();

 private:
  BuildOptions options_;
  bool         first_frame_;
  bool         previous_aborted_;
  int          frames_since_idr_;
  int          p_since_idr_;
  int          frame_num_;
  int          idr_pic_id_;
  int          previous_width_;
  int          previous_height_;
  int          previous_entropy_mode_;
  int          previous_chroma_qp_offset_;

  // rate control state
  bool                rate_valid_;
  int                 rate_mode_;
  int                 rate_frame_rate_;
  int                 rate_bound_;
  uint32_t            rate_bitrate_;
  uint32_t            rate_cpb_size_;
  int64_t             buffer_level_;  // E
  int                 qp_p_;          // Qp
  std::deque<int64_t> history_;
  int64_t             saved_buffer_level_;
  int                 saved_qp_p_;
  std::deque<int64_t> saved_history_;
};

// -----------------------------------------------------------------------------
// Source fidelity
// -----------------------------------------------------------------------------
// Error bounds that the quantization and scaling arithmetic of clause 8.5 puts
// on a reconstruction before deblocking. A test aid, not part of the encoder.
struct FidelityMacroblock {
  MbType type   = MbType::P_SKIP;
  int    qp     = 0;      // QP the levels were quantized at
  bool   exempt = false;  // levels forced to 0 or clipped, so no bound applies
};

struct FidelitySettings {
  int chroma_qp_offset      = 0;
  int skip_threshold        = 512;  // SKIP_THRESHOLD.LUMA, 0 disables early skip
  int skip_threshold_chroma = 128;
};

struct FidelityReport {
  std::vector<std::string> errors;  // one line per component over a bound
  int    bounded      = 0;          // macroblocks held to the quantization bounds
  int    pcm          = 0;          // I_PCM macroblocks, which must be exact
  int    skip_by_sad  = 0;          // P_Skip held to the skip thresholds only
  int    exempt       = 0;
  double psnr[3]      = {};         // Y, Cb, Cr over the bounded macroblocks
  double psnr_floor[3] = {};        // the PSNR that their bounds allow
  double worst_rms    = 0;          // largest RMS error over its bound
  double worst_mean   = 0;          // largest mean error over its bound
};

// Bound on the RMS error of one component of a macroblock quantized at qp, and on
// its mean error where one step of the DC level moves the mean by Qstep / divisor
// (4 for 4x4 blocks, 16 for the intra 16x16 luma DC, 8 for the chroma DC).
double fidelity_rms_bound(int qp, bool intra);
double fidelity_mean_bound(int qp, bool intra, int divisor);

// source has the picture size and is repeated past its edges, recon has the coded
// size. macroblocks are in raster order.
FidelityReport check_fidelity(const Picture &source, const Picture &recon,
                              const std::vector<FidelityMacroblock> &macroblocks,
                              const FidelitySettings &settings);

// The model's records as fidelity inputs. Under CAVLC a macroblock with a level at
// the clip limit of 2063 is exempt.
std::vector<FidelityMacroblock> fidelity_macroblocks(const std::vector<MbRecord> &records, bool cavlc);

}  // namespace pav_model

// -----------------------------------------------------------------------------
// CABAC entry points for DPI-C
// -----------------------------------------------------------------------------
// A coder is an opaque handle (chandle) on the standard's tables with its own bit
// output. Bins are packed as ctxIdx in bits 8:0, BinKind in bits 10:9 and the value in
// bit 11. Functions returning int give -1 on a call out of order or out of range.
extern "C" {
void *pav_cabac_coder_new();
void  pav_cabac_coder_free(void *coder);
void  pav_cabac_init_contexts(void *coder, int slice_qp, int init_type);
void  pav_cabac_start(void *coder);
int   pav_cabac_encode_bin(void *coder, int kind, int context, int value);
// raw bits into the output, for pcm_alignment_zero_bit and the I_PCM samples
void  pav_cabac_put_bits(void *coder, int value, int count);
// bits written since the last call, one per word, oldest first; returns the count
int   pav_cabac_drain_bits(void *coder, int *bits, int capacity);
// pStateIdx in bits 5:0, valMPS in bit 6
int   pav_cabac_context_state(void *coder, int context);
int   pav_cabac_low(void *coder);
int   pav_cabac_range(void *coder);
int   pav_cabac_outstanding(void *coder);
// Bins of one macroblock from its record and the records of its neighbours; returns
// the bin count
int   pav_cabac_macroblock_bins(const int *record, int left_available, const int *left,
                                int top_available, const int *top, int previous_delta, int *bins,
                                int capacity);
}

#endif  // PAV_MODEL_H
