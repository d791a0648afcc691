// -----------------------------------------------------------------------------
// pav_top_parse.h
// Stream parser for the coded vectors
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_PARSE_H
#define PAV_TOP_PARSE_H

#include <cstdint>
#include <string>
#include <vector>

namespace pav_model {
struct CabacTables;
}

namespace pav_top {

enum class ParsedType { kSkip, kP16x16, kP16x8, kP8x16, kP8x8, kIntra4x4, kIntra16x16, kPcm };

struct ParsedMacroblock {
  ParsedType type = ParsedType::kSkip;
  int        longest_suffix = 0;  // bins of the longest coeff_abs_level_minus1 suffix (CABAC)
  int16_t    mv_x[16] = {};  // per 4x4 block, raster order, quarter samples
  int16_t    mv_y[16] = {};
};

struct ParsedPicture {
  bool                          idr = false;
  bool                          p   = false;
  unsigned                      width_mbs  = 0;
  unsigned                      height_mbs = 0;
  bool                          cabac      = false;
  std::vector<ParsedMacroblock> macroblocks;
  // coeff_abs_level_minus1 under CABAC: count of UEG0 suffixes by their number
  // of bypass bins (index 0 counts levels without a suffix), and the largest
  // absolute level
  std::vector<uint64_t>         suffix_bins;
  int64_t                       largest_level = 0;
};

// Parses an Annex B stream of CAVLC or CABAC I and P slices, one slice per
// picture, down to the vectors of every macroblock. Returns false with error
// set at the first element that does not parse. CABAC slices take the tables
// given, or the model's copy of the standard's tables when none are given.
bool parse_stream(const std::vector<uint8_t>& stream, std::vector<ParsedPicture>& pictures,
                  std::string& error, const pav_model::CabacTables* tables = nullptr);

// One line per inter vector outside ±range_x by ±32 samples
std::vector<std::string> parsed_vector_errors(const std::vector<ParsedPicture>& pictures, int range_x);

}  // namespace pav_top

#endif  // PAV_TOP_PARSE_H
