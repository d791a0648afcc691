// -----------------------------------------------------------------------------
// pav_top_parse.h
// CAVLC stream parser for the coded vectors
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_PARSE_H
#define PAV_TOP_PARSE_H

#include <cstdint>
#include <string>
#include <vector>

namespace pav_top {

enum class ParsedType { kSkip, kP16x16, kP16x8, kP8x16, kP8x8, kIntra4x4, kIntra16x16, kPcm };

struct ParsedMacroblock {
  ParsedType type   = ParsedType::kSkip;
  int        qp     = 0;      // QP_Y
  int        cbp    = 0;      // coded_block_pattern, 0 for P_Skip and I_PCM
  bool       levels = false;  // some coded level is not zero
  int16_t    mv_x[16] = {};  // per 4x4 block, raster order, quarter samples
  int16_t    mv_y[16] = {};
};

struct ParsedPicture {
  bool                          idr = false;
  bool                          p   = false;
  int                           slice_qp   = 0;
  unsigned                      width_mbs  = 0;
  unsigned                      height_mbs = 0;
  std::vector<ParsedMacroblock> macroblocks;
};

// Parses an Annex B stream of CAVLC I and P slices, one slice per picture,
// down to the vectors of every macroblock. Returns false with error set at the
// first element that does not parse.
bool parse_stream(const std::vector<uint8_t>& stream, std::vector<ParsedPicture>& pictures,
                  std::string& error);

// One line per inter vector outside ±range_x by ±32 samples
std::vector<std::string> parsed_vector_errors(const std::vector<ParsedPicture>& pictures, int range_x);

}  // namespace pav_top

#endif  // PAV_TOP_PARSE_H
