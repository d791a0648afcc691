// -----------------------------------------------------------------------------
// test_fidelity.cpp
// Reconstruction against the source at QP 0 and 26
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>
#include <string>
#include <vector>

#include "pav_model.h"
#include "test_known.h"

using namespace pav_model;

namespace {

int                      failures = 0;
pav_test::KnownFailures  known;
std::vector<std::string> names_run;

// check names a failure that the known-failure list may hold
void fail(const std::string &name, const std::string &message, const std::string &check = "") {
  if (!check.empty() && known.listed(name, check, message)) return;
  failures++;
  std::printf("  %s: %s\n", name.c_str(), message.c_str());
}

bool read_sequence(const std::string &path, int width, int height, std::vector<Picture> &frames) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  const std::vector<uint8_t> data{std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>()};
  const size_t luma_bytes  = size_t(width) * height;
  const size_t frame_bytes = luma_bytes * 3 / 2;
  if (data.empty() || data.size() % frame_bytes != 0) return false;
  for (size_t offset = 0; offset < data.size(); offset += frame_bytes) {
    Picture picture;
    picture.allocate(width, height, width);
    std::copy_n(data.begin() + long(offset), luma_bytes, picture.luma.begin());
    std::copy_n(data.begin() + long(offset + luma_bytes), luma_bytes / 2, picture.chroma.begin());
    frames.push_back(std::move(picture));
  }
  return true;
}

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
struct Sequence {
  const char *name;
  int         width;
  int         height;
};

const Sequence sequences[] = {
    {"testsrc_352x288", 352, 288},   {"mandelbrot_352x288", 352, 288}, {"smptebars_250x134", 250, 134},
    {"pan_302x170", 302, 170},       {"skipintra_320x192", 320, 192},  {"directions_208x96", 208, 96},
};

struct Setting {
  const char *suffix;
  int         qp;
  int         entropy_mode;
  int         deblock_idc;
};

// At QP 0 indexA stays below 16, where alpha' is 0 and no edge is filtered, so
// the reconstruction itself is held to the bounds. At QP 26 the filter is
// switched off for the same reason.
const Setting settings[] = {
    {"qp0_cavlc", 0, 0, 0},
    {"qp0_cabac", 0, 1, 0},
    {"qp26_cavlc", 26, 0, 1},
};

void run(const std::string &folder, const Sequence &sequence, const Setting &setting) {
  const std::string name = std::string(sequence.name) + "_" + setting.suffix;
  names_run.push_back(name);
  std::vector<Picture> frames;
  if (!read_sequence(folder + "/" + sequence.name + ".nv12", sequence.width, sequence.height, frames)) {
    fail(name, std::string("cannot read sequence ") + sequence.name);
    return;
  }

  JobConfig job;
  job.width        = sequence.width;
  job.height       = sequence.height;
  job.qp_i         = setting.qp;
  job.qp_p         = setting.qp;
  job.entropy_mode = setting.entropy_mode;
  job.deblock_idc  = setting.deblock_idc;

  BuildOptions options;
  options.intra4x4_search = true;
  Encoder encoder(options);
  Picture reference;
  FidelitySettings bounds;
  bounds.chroma_qp_offset      = job.chroma_qp_offset;
  bounds.skip_threshold        = job.skip_threshold;
  bounds.skip_threshold_chroma = job.skip_threshold_chroma;

  std::printf("  run  %s\n", name.c_str());
  const int before  = failures;
  int       bounded = 0;
  for (size_t frame = 0; frame < frames.size(); frame++) {
    FrameResult result = encoder.encode(job, frames[frame], frame == 0 ? nullptr : &reference);
    const std::vector<FidelityMacroblock> list = fidelity_macroblocks(result.macroblocks, setting.entropy_mode == 0);
    const FidelityReport report = check_fidelity(frames[frame], result.recon, list, bounds);
    const std::string    where  = "frame " + std::to_string(frame) + ": ";
    for (const std::string &line : report.errors) fail(name, where + line, "bound");
    bounded += report.bounded;
    // CABAC clips no level, so every macroblock must be held to a bound
    if (setting.entropy_mode == 1 && report.exempt != 0)
      fail(name, where + std::to_string(report.exempt) + " macroblocks exempt under CABAC");
    std::printf("    frame %zu: PSNR Y %.2f Cb %.2f Cr %.2f dB, floors %.2f %.2f %.2f dB, worst RMS %.2f and "
                "mean %.2f of the bounds, %d bounded, %d I_PCM, %d skipped by SAD, %d exempt\n",
                frame, report.psnr[0], report.psnr[1], report.psnr[2], report.psnr_floor[0],
                report.psnr_floor[1], report.psnr_floor[2], report.worst_rms, report.worst_mean, report.bounded,
                report.pcm, report.skip_by_sad, report.exempt);
    reference = std::move(result.recon);
  }
  if (bounded == 0) fail(name, "no macroblock held to the bounds");
  std::printf("  %s %s\n", failures == before ? "pass" : "fail", name.c_str());
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: test_fidelity CASE_FOLDER KNOWN_FAILURES\n");
    return 2;
  }
  std::string message;
  if (!known.load(argv[2], "model_fidelity", message)) {
    std::printf("FAIL model_fidelity %s\n", message.c_str());
    return 1;
  }
  for (const Sequence &sequence : sequences)
    for (const Setting &setting : settings) run(argv[1], sequence, setting);
  known.report_passing(names_run);
  if (failures == 0) {
    std::printf("PASS model_fidelity\n");
    return 0;
  }
  std::printf("FAIL model_fidelity %d failures\n", failures);
  return 1;
}
