// -----------------------------------------------------------------------------
// pav_fidelity.cpp
// Reconstruction error bounds against the source
// -----------------------------------------------------------------------------
#include "pav_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace pav_model {

namespace {

// -----------------------------------------------------------------------------
// Bound terms
// -----------------------------------------------------------------------------
// Quantization step of class a positions, normAdjust4x4 / 16 (clause 8.5.9)
double quant_step(int qp) {
  const double base[6] = {0.625, 0.6875, 0.8125, 0.875, 1.0, 1.125};
  return base[qp % 6] * double(1 << (qp / 6));
}

// Largest level error in steps. A level is floor(x + f/2^qbits) of the exact
// quotient x, so it lies within 1 - f/2^qbits below and f/2^qbits above.
double dead_zone(bool intra) { return intra ? 2.0 / 3.0 : 5.0 / 6.0; }

// The class b and c basis functions of the inverse transform carry up to 2.8%
// more energy per level step than class a (normAdjust against the norms of the
// rows of clause 8.5.12.2).
constexpr double kBasisGain = 1.03;

// Final (x + 32) >> 6 of every sample, plus the truncations of the inverse
// transform, the scaling roundings and the multiplier mismatch
// (MF * LevelScale within 5e-5 of 2^(qbits + 6)), worked out as 0.21 at most.
constexpr double kRounding = 0.75;

struct Component {
  int width;
  int height;
  int index;  // 0 Y, 1 Cb, 2 Cr
};

uint8_t source_sample(const Picture &source, int index, int x, int y) {
  if (index == 0) {
    x = std::min(x, source.width - 1);
    y = std::min(y, source.height - 1);
    return source.y(x, y);
  }
  x = std::min(x, (source.width + 1) / 2 - 1);
  y = std::min(y, (source.height + 1) / 2 - 1);
  return source.c(index - 1, x, y);
}

uint8_t recon_sample(const Picture &recon, int index, int x, int y) {
  return index == 0 ? recon.y(x, y) : recon.c(index - 1, x, y);
}

struct Error {
  long   sad      = 0;
  double sse      = 0;
  double sum      = 0;
  int    count    = 0;
  bool   saturated = false;  // a sample at 0 or 255, where the clip may move the mean
};

Error measure(const Picture &source, const Picture &recon, const Component &component, int mb_x, int mb_y) {
  Error error;
  for (int y = 0; y < component.height; y++) {
    for (int x = 0; x < component.width; x++) {
      const int px        = mb_x * component.width + x;
      const int py        = mb_y * component.height + y;
      const int reference = source_sample(source, component.index, px, py);
      const int sample    = recon_sample(recon, component.index, px, py);
      const int delta     = sample - reference;
      error.sad += std::abs(delta);
      error.sse += double(delta) * delta;
      error.sum += delta;
      error.count++;
      error.saturated |= sample == 0 || sample == 255;
    }
  }
  return error;
}

double psnr(double sse, double count) {
  if (count == 0) return 0;
  if (sse == 0) return 99.0;
  return 10.0 * std::log10(255.0 * 255.0 * count / sse);
}

}  // namespace

// -----------------------------------------------------------------------------
// Bounds
// -----------------------------------------------------------------------------
double fidelity_rms_bound(int qp, bool intra) {
  return kBasisGain * dead_zone(intra) * quant_step(qp) + kRounding;
}

double fidelity_mean_bound(int qp, bool intra, int divisor) {
  return dead_zone(intra) * quant_step(qp) / divisor + kRounding;
}

std::vector<FidelityMacroblock> fidelity_macroblocks(const std::vector<MbRecord> &records, bool cavlc) {
  std::vector<FidelityMacroblock> list;
  list.reserve(records.size());
  for (const MbRecord &record : records) {
    FidelityMacroblock entry;
    // a rewound macroblock carries its own reconstruction as PCM samples
    entry.type   = record.ipcm_rewound ? record.checked_type : record.type;
    entry.qp     = record.rate_qp;
    entry.exempt = record.forced || (cavlc && record.largest_level >= 2063);
    list.push_back(entry);
  }
  return list;
}

// -----------------------------------------------------------------------------
// Check
// -----------------------------------------------------------------------------
FidelityReport check_fidelity(const Picture &source, const Picture &recon,
                              const std::vector<FidelityMacroblock> &macroblocks,
                              const FidelitySettings &settings) {
  FidelityReport report;
  const int      width_mbs = (source.width + 15) / 16;
  const Component components[3] = {{16, 16, 0}, {8, 8, 1}, {8, 8, 2}};
  const char     *names[3]      = {"Y", "Cb", "Cr"};
  double          sse[3]        = {};
  double          allowed[3]    = {};
  double          count[3]      = {};

  for (size_t n = 0; n < macroblocks.size(); n++) {
    const FidelityMacroblock &entry = macroblocks[n];
    const int                 mb_x  = int(n % size_t(width_mbs));
    const int                 mb_y  = int(n / size_t(width_mbs));
    const std::string         where = "macroblock " + std::to_string(n) + " (" + std::to_string(mb_x) + ", " +
                              std::to_string(mb_y) + ")";
    Error error[3];
    for (int k = 0; k < 3; k++) error[k] = measure(source, recon, components[k], mb_x, mb_y);

    if (entry.exempt) {
      report.exempt++;
      continue;
    }

    // I_PCM is the source itself
    if (entry.type == MbType::I_PCM) {
      report.pcm++;
      for (int k = 0; k < 3; k++)
        if (error[k].sad != 0)
          report.errors.push_back(where + " I_PCM " + names[k] + ": SAD " + std::to_string(error[k].sad) +
                                  " against the source");
      continue;
    }

    // An early-skip P_Skip is bounded by the skip thresholds of S3
    if (entry.type == MbType::P_SKIP && settings.skip_threshold != 0 &&
        error[0].sad < settings.skip_threshold && error[1].sad < settings.skip_threshold_chroma &&
        error[2].sad < settings.skip_threshold_chroma) {
      report.skip_by_sad++;
      continue;
    }

    report.bounded++;
    const bool intra = entry.type == MbType::I_16X16 || entry.type == MbType::I_4X4;
    const int  qpc   = chroma_qp(entry.qp, settings.chroma_qp_offset);
    for (int k = 0; k < 3; k++) {
      const int    qp         = k == 0 ? entry.qp : qpc;
      const int    divisor    = k != 0 ? 8 : (entry.type == MbType::I_16X16 ? 16 : 4);
      const double rms_bound  = fidelity_rms_bound(qp, intra);
      const double mean_bound = fidelity_mean_bound(qp, intra, divisor);
      const double rms        = std::sqrt(error[k].sse / error[k].count);
      const double mean       = error[k].sum / error[k].count;
      sse[k] += error[k].sse;
      allowed[k] += rms_bound * rms_bound * error[k].count;
      count[k] += error[k].count;
      report.worst_rms = std::max(report.worst_rms, rms / rms_bound);
      if (rms > rms_bound)
        report.errors.push_back(where + " " + names[k] + ": RMS error " + std::to_string(rms) + " above " +
                                std::to_string(rms_bound) + " at QP " + std::to_string(qp));
      // The clip to 0..255 can shift the mean, so saturated components skip it
      if (error[k].saturated) continue;
      report.worst_mean = std::max(report.worst_mean, std::fabs(mean) / mean_bound);
      if (std::fabs(mean) > mean_bound)
        report.errors.push_back(where + " " + names[k] + ": mean error " + std::to_string(mean) + " above " +
                                std::to_string(mean_bound) + " at QP " + std::to_string(qp));
    }
  }

  for (int k = 0; k < 3; k++) {
    report.psnr[k]       = psnr(sse[k], count[k]);
    report.psnr_floor[k] = count[k] == 0 ? 0 : psnr(allowed[k], count[k]);
    if (count[k] != 0 && report.psnr[k] < report.psnr_floor[k])
      report.errors.push_back(std::string(names[k]) + ": PSNR " + std::to_string(report.psnr[k]) +
                              " dB below the floor of " + std::to_string(report.psnr_floor[k]) + " dB");
  }
  return report;
}

}  // namespace pav_model
