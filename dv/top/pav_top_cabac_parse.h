// -----------------------------------------------------------------------------
// pav_top_cabac_parse.h
// CABAC slice data parser for the coded vectors
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_CABAC_PARSE_H
#define PAV_TOP_CABAC_PARSE_H

#include <cstddef>
#include <cstdint>
#include <vector>

#include "pav_model.h"
#include "pav_top_parse.h"

namespace pav_top {

// Slice settings that the slice data depends on
struct CabacSliceSetup {
  int  slice_qp               = 26;
  int  init_type              = 0;  // 0 for I slices, 1 + cabac_init_idc for P slices
  int  ref_count              = 1;
  bool constrained_intra_pred = false;
};

// Parses the slice data of one CABAC slice from bit position of the RBSP, as a
// decoder does (clauses 7.3.4, 7.3.5, 9.3.1 and 9.3.3), into the picture's
// macroblocks and level statistics. Throws std::runtime_error at the first
// element that does not parse.
void parse_cabac_slice_data(const std::vector<uint8_t>& rbsp, size_t position, const CabacSliceSetup& setup,
                            const pav_model::CabacTables& tables, ParsedPicture& picture);

}  // namespace pav_top

#endif  // PAV_TOP_CABAC_PARSE_H
