// -----------------------------------------------------------------------------
// pav_top_ipcm_needs.cpp
// Cover points of the exact CABAC I_PCM check
// -----------------------------------------------------------------------------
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

}  // namespace

const std::vector<std::string>& ipcm_cover_points() {
  static const std::vector<std::string> points = {
      "rewind_idr_i16x16",       "rewind_idr_i4x4",          "rewind_p_inter",
      "rewind_p_i16x16",         "rewind_p_i4x4",            "fits_idr",
      "fits_p",                  "rewind_inter_then_skip",   "rewind_inter_then_inter",
      "rewind_i4x4_then_i4x4",   "rewind_last_column_above_inter", "rewind_zero_words",
      "rewind_after_i4x4",       "rewind_after_skip"};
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
