// -----------------------------------------------------------------------------
// pav_top_build.h
// Model build options for top-level comparisons
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_BUILD_H
#define PAV_TOP_BUILD_H

#include "pav_model.h"

namespace pav_top {

// The design has the full form of the fractional search and the intra 4x4
// search with I_NxN coding, so the model is built the same way.
inline pav_model::BuildOptions top_build_options(int search_range_x) {
  pav_model::BuildOptions options;
  options.search_range_x         = search_range_x;
  options.full_fractional_search = true;
  options.intra4x4_search        = true;
  return options;
}

}  // namespace pav_top

#endif  // PAV_TOP_BUILD_H
