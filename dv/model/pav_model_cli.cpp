// -----------------------------------------------------------------------------
// pav_model_cli.cpp
// Command-line encoder built on the reference model
// -----------------------------------------------------------------------------
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <string>
#include <vector>

#include "pav_model.h"

using namespace pav_model;

namespace {

void usage() {
  std::cerr << "usage: pav_model_cli --width W --height H [options] input.nv12 output.264 [recon.nv12]\n"
               "  --frames N             frames to code (default: all in the input)\n"
               "  --qp-i N --qp-p N      frame QP of IDR and P pictures\n"
               "  --idr-period N         IDR every N frames (0: first frame only)\n"
               "  --deblock-idc N --alpha N --beta N --chroma-qp-offset N\n"
               "  --skip-threshold N --skip-threshold-chroma N --exit-threshold N --ipcm-limit N\n"
               "  --qp-min N --qp-max N --rc-mode N --frame-rate N --bitrate N --cpb-size N\n"
               "  --mb-qp-bound N --refresh\n"
               "  --cabac                CODING.ENTROPY_MODE 1\n"
               "  --search-range N       SEARCH_RANGE_X, 32 or 64\n"
               "  --integer-fractional   first form of the fractional search\n"
               "  --intra4x4             intra 4x4 search built\n"
               "  --report               one line per frame: size, I_PCM, flagged and rewound macroblocks\n"
               "The reconstruction is written cropped to the picture size, as a decoder outputs it.\n";
}

}  // namespace

int main(int argc, char **argv) {
  JobConfig    job;
  BuildOptions options;
  int          frames = -1;
  bool         report = false;
  std::vector<std::string> files;
  job.width  = 0;
  job.height = 0;

  for (int k = 1; k < argc; k++) {
    const std::string argument = argv[k];
    auto value = [&]() {
      if (k + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return std::atoi(argv[++k]);
    };
    if (argument == "--width") job.width = value();
    else if (argument == "--height") job.height = value();
    else if (argument == "--frames") frames = value();
    else if (argument == "--qp-i") job.qp_i = value();
    else if (argument == "--qp-p") job.qp_p = value();
    else if (argument == "--idr-period") job.idr_period = value();
    else if (argument == "--deblock-idc") job.deblock_idc = value();
    else if (argument == "--alpha") job.alpha_offset_div2 = value();
    else if (argument == "--beta") job.beta_offset_div2 = value();
    else if (argument == "--chroma-qp-offset") job.chroma_qp_offset = value();
    else if (argument == "--skip-threshold") job.skip_threshold = value();
    else if (argument == "--skip-threshold-chroma") job.skip_threshold_chroma = value();
    else if (argument == "--exit-threshold") job.exit_threshold = value();
    else if (argument == "--ipcm-limit") job.ipcm_limit = value();
    else if (argument == "--search-range") options.search_range_x = value();
    else if (argument == "--qp-min") job.qp_min = value();
    else if (argument == "--qp-max") job.qp_max = value();
    else if (argument == "--rc-mode") job.rc_mode = value();
    else if (argument == "--frame-rate") job.frame_rate = value();
    else if (argument == "--bitrate") job.rc_bitrate = uint32_t(value());
    else if (argument == "--cpb-size") job.rc_cpb_size = uint32_t(value());
    else if (argument == "--mb-qp-bound") job.mb_qp_bound = value();
    else if (argument == "--refresh") job.refresh_enable = true;
    else if (argument == "--cabac") job.entropy_mode = 1;
    else if (argument == "--integer-fractional") options.full_fractional_search = false;
    else if (argument == "--intra4x4") options.intra4x4_search = true;
    else if (argument == "--report") report = true;
    else if (argument.size() > 1 && argument[0] == '-') {
      usage();
      return 2;
    } else {
      files.push_back(argument);
    }
  }
  if (job.width <= 0 || job.height <= 0 || (job.width & 1) || (job.height & 1) || files.size() < 2 ||
      files.size() > 3) {
    usage();
    return 2;
  }

  std::ifstream input(files[0], std::ios::binary);
  std::ofstream output(files[1], std::ios::binary);
  std::ofstream recon_file;
  if (files.size() == 3) recon_file.open(files[2], std::ios::binary);
  if (!input || !output || (files.size() == 3 && !recon_file)) {
    std::cerr << "pav_model_cli: cannot open the files\n";
    return 1;
  }

  const size_t frame_bytes = size_t(job.width) * job.height * 3 / 2;
  std::vector<char> buffer(frame_bytes);
  Encoder encoder(options);
  Picture reference;
  int     coded = 0;
  try {
    while ((frames < 0 || coded < frames) && input.read(buffer.data(), std::streamsize(frame_bytes))) {
      Picture source;
      source.allocate(job.width, job.height, job.width);
      std::memcpy(source.luma.data(), buffer.data(), source.luma.size());
      std::memcpy(source.chroma.data(), buffer.data() + source.luma.size(), source.chroma.size());
      FrameResult result = encoder.encode(job, source, coded == 0 ? nullptr : &reference);
      output.write(reinterpret_cast<const char *>(result.bytes.data()), std::streamsize(result.bytes.size()));
      if (report) {
        static const char *const names[8] = {"P_Skip", "P_L0_16x16", "P_L0_L0_16x8", "P_L0_L0_8x16",
                                             "P_8x8",  "I_16x16",    "I_NxN",        "I_PCM"};
        int pcm = 0, flagged = 0, rewound = 0;
        int by_type[8] = {};
        for (const MbRecord &record : result.macroblocks) {
          pcm += record.type == MbType::I_PCM;
          flagged += record.ipcm_flagged;
          rewound += record.ipcm_rewound;
          if (record.ipcm_rewound) by_type[int(record.checked_type)]++;
        }
        std::cout << "frame " << coded << " " << (result.type == FrameType::P ? "P" : "IDR") << ": "
                  << result.bytes.size() << " bytes, " << result.macroblocks.size() << " macroblocks, I_PCM "
                  << pcm << ", flagged " << flagged << ", rewound " << rewound;
        for (int type = 0; type < 8; type++)
          if (by_type[type] != 0) std::cout << " " << names[type] << " " << by_type[type];
        std::cout << ", cabac_zero_words " << result.cabac_zero_words << "\n";
      }
      if (recon_file) {
        for (int y = 0; y < job.height; y++)
          recon_file.write(reinterpret_cast<const char *>(&result.recon.luma[size_t(y) * result.recon.stride]), job.width);
        for (int y = 0; y < job.height / 2; y++)
          recon_file.write(reinterpret_cast<const char *>(&result.recon.chroma[size_t(y) * result.recon.stride]), job.width);
      }
      reference = std::move(result.recon);
      coded++;
    }
  } catch (const std::exception &error) {
    std::cerr << "pav_model_cli: " << error.what() << "\n";
    return 1;
  }
  if (frames >= 0 && coded != frames) {
    std::cerr << "pav_model_cli: input holds only " << coded << " frames\n";
    return 1;
  }
  std::cerr << "pav_model_cli: " << coded << " frames\n";
  return 0;
}
