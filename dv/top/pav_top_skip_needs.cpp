// -----------------------------------------------------------------------------
// pav_top_skip_needs.cpp
// Skip rejections that a case must reach
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "pav_top_streams.h"

namespace pav_top {

namespace {

struct SkipSads {
  int luma = 0;
  int cb   = 0;
  int cr   = 0;
};

// Prediction at the final vector from the model's reference, against the
// source with its last row and column repeated
SkipSads skip_sads(const pav_model::Picture& reference, const Nv12& source, int mb_x, int mb_y, int vector_x,
                   int vector_y) {
  SkipSads sads;
  const int width  = reference.width;
  const int height = reference.height;
  for (int y = 0; y < 16; ++y) {
    for (int x = 0; x < 16; ++x) {
      int column = std::min(16 * mb_x + x, static_cast<int>(source.width) - 1);
      int row    = std::min(16 * mb_y + y, static_cast<int>(source.height) - 1);
      int sample = source.luma[size_t(row) * source.width + column];
      int predicted = pav_model::luma_sample_qpel(reference.luma.data(), reference.stride, width, height,
                                                  4 * (16 * mb_x + x) + vector_x, 4 * (16 * mb_y + y) + vector_y);
      sads.luma += std::abs(sample - predicted);
    }
  }

  std::vector<uint8_t> planes[2];
  for (int component = 0; component < 2; ++component) {
    planes[component].resize(size_t(width / 2) * (height / 2));
    for (int row = 0; row < height / 2; ++row) {
      for (int column = 0; column < width / 2; ++column) {
        planes[component][size_t(row) * (width / 2) + column] = reference.c(component, column, row);
      }
    }
  }
  for (int component = 0; component < 2; ++component) {
    int& sad = component == 0 ? sads.cb : sads.cr;
    for (int y = 0; y < 8; ++y) {
      for (int x = 0; x < 8; ++x) {
        int column = std::min(8 * mb_x + x, static_cast<int>(source.width / 2) - 1);
        int row    = std::min(8 * mb_y + y, static_cast<int>(source.height / 2) - 1);
        int sample = source.chroma[size_t(row) * source.width + 2 * column + component];
        int predicted = pav_model::chroma_sample_eighth(planes[component].data(), width / 2, width / 2,
                                                        height / 2, 8 * (8 * mb_x + x) + vector_x,
                                                        8 * (8 * mb_y + y) + vector_y);
        sad += std::abs(sample - predicted);
      }
    }
  }
  return sads;
}

bool half_sample(int component) { return (component & 3) == 2; }

}  // namespace

std::vector<std::string> unmet_skip_needs(const CaseNeeds& needs, const std::vector<pav_model::FrameResult>& frames,
                                          const std::vector<JobSpec>& jobs) {
  std::vector<std::string> unmet;
  if (!needs.chroma_skip_rejected && !needs.half_sample_skip_rejected) return unmet;

  size_t early = 0, cb_alone = 0, cr_alone = 0, both = 0, half_rejected = 0, half_early = 0;
  for (size_t index = 1; index < frames.size() && index < jobs.size(); ++index) {
    const pav_model::FrameResult& frame = frames[index];
    if (frame.type != pav_model::FrameType::P) continue;
    Nv12        source;
    std::string error;
    if (!load_frame(jobs[index].sequence, jobs[index].frame, source, error)) {
      unmet.push_back(error);
      return unmet;
    }
    const pav_model::Picture& reference = frames[index - 1].recon;
    const int luma_threshold   = static_cast<int>(jobs[index].skip_threshold & 0xFFFFu);
    const int chroma_threshold = static_cast<int>(jobs[index].skip_threshold >> 16);
    const int width_mbs        = reference.width / 16;

    for (size_t number = 0; number < frame.macroblocks.size(); ++number) {
      const pav_model::MbRecord& record = frame.macroblocks[number];
      if (!record.early_skip) continue;
      if (record.type != pav_model::MbType::P_SKIP && record.type != pav_model::MbType::P_16X16) continue;
      ++early;
      const int mb_x  = static_cast<int>(number) % width_mbs;
      const int mb_y  = static_cast<int>(number) / width_mbs;
      SkipSads  sads  = skip_sads(reference, source, mb_x, mb_y, record.mv_x[0], record.mv_y[0]);
      bool      coded = record.type == pav_model::MbType::P_16X16;
      bool      luma_pass = sads.luma < luma_threshold;
      bool      cb_pass   = sads.cb < chroma_threshold;
      bool      cr_pass   = sads.cr < chroma_threshold;

      // Every SAD under its threshold gives P_Skip
      if (luma_pass && cb_pass && cr_pass && coded) {
        unmet.push_back("frame " + std::to_string(index) + " macroblock " + std::to_string(number) +
                        ": every skip SAD is under its threshold, but the model coded P_L0_16x16");
      }
      if (coded && luma_pass && !cb_pass && cr_pass) ++cb_alone;
      if (coded && luma_pass && cb_pass && !cr_pass) ++cr_alone;
      if (coded && luma_pass && !cb_pass && !cr_pass) ++both;

      if (half_sample(record.mv_x[0]) && half_sample(record.mv_y[0])) {
        ++half_early;
        bool integer_pass = record.integer_sad[0] < luma_threshold;
        if (coded && integer_pass && !luma_pass) ++half_rejected;
      }
    }
  }

  std::printf("    %zu early-skip macroblocks; rejected on chroma with luma under its threshold: %zu on Cb alone, "
              "%zu on Cr alone, %zu on both; %zu at a half-sample vector in x and y, %zu of them rejected on "
              "luma after an integer SAD under the threshold\n",
              early, cb_alone, cr_alone, both, half_early, half_rejected);
  if (needs.chroma_skip_rejected && (cb_alone == 0 || cr_alone == 0 || both == 0)) {
    unmet.push_back("no early-skip macroblock with luma under its threshold was coded with residual because of " +
                    std::string(cb_alone == 0 ? "Cb alone" : cr_alone == 0 ? "Cr alone" : "both chroma blocks"));
  }
  if (needs.half_sample_skip_rejected && half_rejected == 0) {
    unmet.push_back("no early-skip macroblock at a half-sample vector was coded with residual after its integer "
                    "skip SAD passed");
  }
  return unmet;
}

}  // namespace pav_top
