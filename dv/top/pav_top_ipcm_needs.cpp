// -----------------------------------------------------------------------------
// pav_top_ipcm_needs.cpp
// Cover points of the exact CABAC I_PCM check
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "pav_top_streams.h"

namespace pav_top {

namespace {

using pav_model::MbType;

bool inter_type(MbType type) { return type != MbType::I_16X16 && type != MbType::I_4X4 && type != MbType::I_PCM; }

bool parsed_inter(ParsedType type) {
  return type != ParsedType::kIntra4x4 && type != ParsedType::kIntra16x16 && type != ParsedType::kPcm;
}

// Kind of the type a rewound macroblock had before its verdict
std::string rewound_kind(MbType type) {
  if (type == MbType::I_16X16) return "i16x16";
  if (type == MbType::I_4X4) return "i4x4";
  return "inter";
}

// Block (x, y) of macroblock (column, row) as a vector neighbour, with the
// rewound macroblock at index seen either as coded or with its vectors from
// before the rewind
pav_model::MotionNeighbour motion_neighbour(const ParsedPicture& picture,
                                            const std::vector<pav_model::MbRecord>& records, int column, int row,
                                            int x, int y, size_t rewound, bool before) {
  pav_model::MotionNeighbour neighbour;
  const int width = static_cast<int>(picture.width_mbs);
  if (column < 0 || row < 0 || column >= width) return neighbour;
  const size_t number = size_t(row) * width + column;
  const int    block  = 4 * y + x;
  neighbour.available = true;
  if (number == rewound && before) {
    neighbour.ref = 0;
    neighbour.x   = records[number].checked_mv_x[block];
    neighbour.y   = records[number].checked_mv_y[block];
  } else if (parsed_inter(picture.macroblocks[number].type)) {
    neighbour.ref = 0;
    neighbour.x   = picture.macroblocks[number].mv_x[block];
    neighbour.y   = picture.macroblocks[number].mv_y[block];
  }
  return neighbour;
}

// 16x16 predictor and P_Skip vector of macroblock (column, row), clauses
// 8.4.1.3 and 8.4.1.1, both packed as x * 65536 + y
struct Prediction {
  long predictor = 0;
  long skip      = 0;
};

Prediction predict_16x16(const ParsedPicture& picture, const std::vector<pav_model::MbRecord>& records,
                         int column, int row, size_t rewound, bool before) {
  auto at = [&](int dx, int dy, int x, int y) {
    return motion_neighbour(picture, records, column + dx, row + dy, x, y, rewound, before);
  };
  const pav_model::MotionNeighbour a = at(-1, 0, 3, 0);
  const pav_model::MotionNeighbour b = at(0, -1, 0, 3);
  pav_model::MotionNeighbour       c = at(1, -1, 0, 3);
  if (!c.available) c = at(-1, -1, 3, 3);
  int x = 0;
  int y = 0;
  pav_model::predict_motion_vector(a, b, c, 0, 0, x, y);
  Prediction result;
  result.predictor = long(x) * 65536 + y;
  const bool zero  = !a.available || !b.available || (a.ref == 0 && a.x == 0 && a.y == 0) ||
                    (b.ref == 0 && b.x == 0 && b.y == 0);
  result.skip = zero ? 0 : result.predictor;
  return result;
}

// Whether the predicted mode of a block in column 0 or row 0 of an I_NxN
// macroblock next to the rewound one would differ with the rewound
// macroblock's own modes
bool predicted_mode_changes(const ParsedPicture& picture, const pav_model::MbRecord& rewound, size_t next,
                            bool right) {
  const ParsedMacroblock& mb    = picture.macroblocks[next];
  const int               width = static_cast<int>(picture.width_mbs);
  for (int step = 0; step < 4; ++step) {
    const int             block  = right ? 4 * step : step;
    const ParsedIntra4x4& coded  = mb.intra4[block];
    const ModeSource      other  = right ? coded.source_b : coded.source_a;
    if (other == ModeSource::kUnavailable) continue;
    int other_mode = 2;
    if (other == ModeSource::kInside) {
      other_mode = mb.intra4[right ? block - 4 : block - 1].mode;
    } else if (other == ModeSource::kIntra4x4) {
      const size_t across = right ? next - width : next - 1;
      other_mode          = picture.macroblocks[across].intra4[right ? 12 + step : 4 * step + 3].mode;
    }
    const int own = rewound.intra4_modes[right ? 4 * step + 3 : 12 + step];
    if (std::min(own, other_mode) != coded.predicted) return true;
  }
  return false;
}

}  // namespace

const std::vector<std::string>& ipcm_cover_points() {
  static const std::vector<std::string> points = {
      "rewind_idr_i16x16",       "rewind_idr_i4x4",          "rewind_p_inter",
      "rewind_p_i16x16",         "rewind_p_i4x4",            "fits_idr",
      "fits_p",                  "rewind_inter_then_skip",   "rewind_inter_then_inter",
      "rewind_i4x4_then_i4x4",   "rewind_last_column_above_inter", "rewind_zero_words",
      "rewind_after_i4x4",       "rewind_after_skip",       "verdict_changes_vector_prediction",
      "verdict_changes_skip_vector", "verdict_changes_intra_prediction"};
  return points;
}

// Rewinds are taken from the stream's own parse: under CABAC every I_PCM
// macroblock is a flagged macroblock whose shifts passed the limit. The type
// it had before the verdict is the model's, whose stream the parse must equal.
std::vector<std::string> unmet_ipcm_needs(const CaseNeeds& needs, const std::vector<pav_model::FrameResult>& frames,
                                          const std::vector<ParsedPicture>& pictures) {
  std::vector<std::string> unmet;
  if (needs.ipcm_cover.empty() && needs.rewinds_per_picture == 0) return unmet;
  if (pictures.size() != frames.size()) {
    unmet.push_back("I_PCM cover: " + std::to_string(pictures.size()) + " pictures parsed for " +
                    std::to_string(frames.size()) + " frames");
    return unmet;
  }

  std::set<std::string> hit;
  int                   fewest_rewinds = -1;
  for (size_t index = 0; index < pictures.size(); ++index) {
    const ParsedPicture&                 picture = pictures[index];
    const std::vector<pav_model::MbRecord>& records = frames[index].macroblocks;
    const int                            width   = static_cast<int>(picture.width_mbs);
    if (!picture.cabac || picture.macroblocks.size() != records.size()) continue;
    const std::string prefix = picture.p ? "rewind_p_" : "rewind_idr_";
    int               rewinds = 0;
    for (size_t number = 0; number < records.size(); ++number) {
      const pav_model::MbRecord& record = records[number];
      const ParsedMacroblock&    mb     = picture.macroblocks[number];
      const int                  column = static_cast<int>(number) % width;
      const bool                 pcm    = mb.type == ParsedType::kPcm;
      if (record.ipcm_flagged && !pcm) hit.insert(picture.p ? "fits_p" : "fits_idr");
      if (!pcm) continue;
      ++rewinds;
      if (!record.ipcm_rewound) continue;
      hit.insert(prefix + rewound_kind(record.checked_type));

      // The left neighbour sets the contexts of mb_skip_flag and mb_type
      if (column > 0 && picture.macroblocks[number - 1].type == ParsedType::kIntra4x4) hit.insert("rewind_after_i4x4");
      if (column > 0 && picture.macroblocks[number - 1].type == ParsedType::kSkip) hit.insert("rewind_after_skip");

      const ParsedMacroblock* right = column + 1 < width ? &picture.macroblocks[number + 1] : nullptr;
      const ParsedMacroblock* below =
          number + width < records.size() ? &picture.macroblocks[number + width] : nullptr;
      if (inter_type(record.checked_type) && right != nullptr) {
        if (right->type == ParsedType::kSkip) hit.insert("rewind_inter_then_skip");
        if (right->type != ParsedType::kSkip && parsed_inter(right->type)) hit.insert("rewind_inter_then_inter");
      }
      if (record.checked_type == MbType::I_4X4) {
        for (const ParsedMacroblock* next : {right, below}) {
          if (next != nullptr && next->type == ParsedType::kIntra4x4) hit.insert("rewind_i4x4_then_i4x4");
        }
        if (right != nullptr && right->type == ParsedType::kIntra4x4 &&
            predicted_mode_changes(picture, record, number + 1, true)) {
          hit.insert("verdict_changes_intra_prediction");
        }
        if (below != nullptr && below->type == ParsedType::kIntra4x4 &&
            predicted_mode_changes(picture, record, number + width, false)) {
          hit.insert("verdict_changes_intra_prediction");
        }
      }

      // The next macroblock's predictor and skip vector with the rewound one
      // as coded and as it was before the verdict
      const int row = static_cast<int>(number) / width;
      if (inter_type(record.checked_type)) {
        for (int below_row = 0; below_row < 2; ++below_row) {
          const ParsedMacroblock* next = below_row ? below : right;
          if (next == nullptr) continue;
          const int  next_column = below_row ? column : column + 1;
          const int  next_row    = row + below_row;
          Prediction coded  = predict_16x16(picture, records, next_column, next_row, number, false);
          Prediction before = predict_16x16(picture, records, next_column, next_row, number, true);
          if (next->type == ParsedType::kSkip && coded.skip != before.skip) {
            hit.insert("verdict_changes_skip_vector");
          }
          if (next->type == ParsedType::kP16x16 && coded.predictor != before.predictor) {
            hit.insert("verdict_changes_vector_prediction");
          }
        }
      }
      if (picture.p && column + 1 == width && inter_type(record.checked_type) && below != nullptr &&
          parsed_inter(below->type)) {
        hit.insert("rewind_last_column_above_inter");
      }
    }
    if (rewinds != 0 && frames[index].cabac_zero_words != 0) hit.insert("rewind_zero_words");
    std::printf("    %s picture %zu: %d rewinds to I_PCM, %d cabac_zero_words\n", picture.p ? "P" : "IDR", index,
                rewinds, frames[index].cabac_zero_words);
    if (fewest_rewinds < 0 || rewinds < fewest_rewinds) fewest_rewinds = rewinds;
  }

  for (const std::string& point : needs.ipcm_cover) {
    if (hit.count(point) == 0) unmet.push_back("I_PCM cover point " + point + " not hit");
  }
  if (needs.rewinds_per_picture != 0 && fewest_rewinds < needs.rewinds_per_picture) {
    unmet.push_back("a picture has " + std::to_string(fewest_rewinds) + " rewinds to I_PCM, fewer than " +
                    std::to_string(needs.rewinds_per_picture));
  }
  return unmet;
}

}  // namespace pav_top
