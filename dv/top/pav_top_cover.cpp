// -----------------------------------------------------------------------------
// pav_top_cover.cpp
// Intra 4x4 cover points of parsed streams
// -----------------------------------------------------------------------------
#include "pav_top_cover.h"

namespace pav_top {

namespace {

const char* const kModeNames[9] = {"vertical",           "horizontal",      "dc",
                                   "diagonal_down_left", "diagonal_down_right", "vertical_right",
                                   "horizontal_down",    "vertical_left",   "horizontal_up"};

// luma4x4BlkIdx of the blocks whose top-right samples are always missing
const int kNoTopRight[5] = {3, 7, 11, 13, 15};

int raster_of(int index) {
  const int column = (index / 4 % 2) * 2 + index % 2;
  const int row    = (index / 8) * 2 + index / 2 % 2;
  return 4 * row + column;
}

bool uses_top_right(int mode) { return mode == 3 || mode == 7; }

bool is_intra4x4(ModeSource source) { return source == ModeSource::kInside || source == ModeSource::kIntra4x4; }

}  // namespace

const std::vector<std::string>& intra4x4_cover_points() {
  static const std::vector<std::string> points = [] {
    std::vector<std::string> list;
    for (const char* name : kModeNames) list.push_back(std::string("mode_") + name);
    for (const char* name : {"predicted_flag", "remainder_below", "remainder_above", "predicted_inside",
                             "predicted_left_macroblock", "predicted_top_macroblock", "predicted_unavailable",
                             "predicted_other_intra", "predicted_inter"}) {
      list.push_back(name);
    }
    for (int index : kNoTopRight) list.push_back("top_right_block_" + std::to_string(index));
    for (const char* name : {"top_right_last_column", "top_edge", "left_edge"}) list.push_back(name);
    return list;
  }();
  return points;
}

void record_intra4x4_cover(const ParsedPicture& picture, std::set<std::string>& hit) {
  const int width = static_cast<int>(picture.width_mbs);
  for (size_t mb = 0; mb < picture.macroblocks.size(); ++mb) {
    const ParsedMacroblock& current = picture.macroblocks[mb];
    if (current.type != ParsedType::kIntra4x4) continue;
    const int mb_column = static_cast<int>(mb) % width;
    const int mb_row    = static_cast<int>(mb) / width;

    for (int index = 0; index < 16; ++index) {
      const int             raster = raster_of(index);
      const int             x      = raster % 4;
      const int             y      = raster / 4;
      const ParsedIntra4x4& block  = current.intra4[raster];

      // Modes and the coded form
      hit.insert(std::string("mode_") + kModeNames[block.mode]);
      if (block.flag) hit.insert("predicted_flag");
      if (!block.flag && block.remainder < block.predicted) hit.insert("remainder_below");
      if (!block.flag && block.remainder >= block.predicted) hit.insert("remainder_above");

      // Neighbours of the predicted mode
      const bool unavailable =
          block.source_a == ModeSource::kUnavailable || block.source_b == ModeSource::kUnavailable;
      if (unavailable) hit.insert("predicted_unavailable");
      if (block.source_a == ModeSource::kInside && block.source_b == ModeSource::kInside) {
        hit.insert("predicted_inside");
      }
      if (block.source_a == ModeSource::kIntra4x4 && is_intra4x4(block.source_b) &&
          block.predicted == picture.macroblocks[mb - 1].intra4[raster + 3].mode) {
        hit.insert("predicted_left_macroblock");
      }
      if (block.source_b == ModeSource::kIntra4x4 && is_intra4x4(block.source_a) &&
          block.predicted == picture.macroblocks[mb - size_t(width)].intra4[raster + 12].mode) {
        hit.insert("predicted_top_macroblock");
      }
      if (!unavailable &&
          (block.source_a == ModeSource::kOtherIntra || block.source_b == ModeSource::kOtherIntra)) {
        hit.insert("predicted_other_intra");
      }
      if (!unavailable && (block.source_a == ModeSource::kInter || block.source_b == ModeSource::kInter)) {
        hit.insert("predicted_inter");
      }

      // Sample availability
      for (int missing : kNoTopRight) {
        if (index == missing && uses_top_right(block.mode)) {
          hit.insert("top_right_block_" + std::to_string(missing));
        }
      }
      if (index == 5 && mb_column == width - 1 && mb_row > 0 && uses_top_right(block.mode)) {
        hit.insert("top_right_last_column");
      }
      if (mb_row == 0 && y == 0 && (mb_column > 0 || x > 0) && (block.mode == 1 || block.mode == 8)) {
        hit.insert("top_edge");
      }
      if (mb_column == 0 && x == 0 && (mb_row > 0 || y > 0) && (block.mode == 0 || uses_top_right(block.mode))) {
        hit.insert("left_edge");
      }
    }
  }
}

}  // namespace pav_top
