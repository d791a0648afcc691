// -----------------------------------------------------------------------------
// test_ffmpeg.cpp
// Model streams decoded by ffmpeg against the reconstruction
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <iostream>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "pav_model.h"
#include "test_known.h"

using namespace pav_model;

namespace {

// -----------------------------------------------------------------------------
// Synthetic pictures
// -----------------------------------------------------------------------------
using Generator = std::function<void(Picture &, int)>;

// reconstruction of the previous frame, for generators that reuse it
Picture last_recon;

uint8_t clip_pixel(double value) {
  const long rounded = std::lround(value);
  return uint8_t(rounded < 0 ? 0 : (rounded > 255 ? 255 : rounded));
}

Generator gradient() {
  return [](Picture &picture, int frame) {
    for (int y = 0; y < picture.height; y++)
      for (int x = 0; x < picture.width; x++) picture.y(x, y) = uint8_t((3 * x + 2 * y + 5 * frame) & 255);
    for (int y = 0; y < picture.height / 2; y++) {
      for (int x = 0; x < picture.width / 2; x++) {
        picture.c(0, x, y) = uint8_t(128 + x - y);
        picture.c(1, x, y) = uint8_t((4 * x + frame) & 255);
      }
    }
  };
}

Generator noise(unsigned seed) {
  return [seed](Picture &picture, int frame) {
    std::mt19937 rng(seed + 977u * unsigned(frame));
    for (auto &sample : picture.luma) sample = uint8_t(rng() & 255);
    for (auto &sample : picture.chroma) sample = uint8_t(rng() & 255);
  };
}

// Smooth random texture sampled with a sub-sample pan
class Texture {
 public:
  Texture(unsigned seed, int size) : size_(size), values_(size_t(size) * size) {
    std::mt19937 rng(seed);
    std::vector<double> raw(values_.size());
    for (auto &value : raw) value = double(rng() % 256);
    for (int y = 0; y < size; y++) {
      for (int x = 0; x < size; x++) {
        double sum = 0;
        for (int j = -2; j <= 2; j++)
          for (int i = -2; i <= 2; i++) sum += raw[size_t(wrap(y + j)) * size + wrap(x + i)];
        values_[size_t(y) * size + x] = sum / 25.0;
      }
    }
  }
  double sample(double x, double y) const {
    const int    x0 = int(std::floor(x));
    const int    y0 = int(std::floor(y));
    const double fx = x - x0;
    const double fy = y - y0;
    auto at = [&](int i, int j) { return values_[size_t(wrap(j)) * size_ + wrap(i)]; };
    return (1 - fx) * (1 - fy) * at(x0, y0) + fx * (1 - fy) * at(x0 + 1, y0) +
           (1 - fx) * fy * at(x0, y0 + 1) + fx * fy * at(x0 + 1, y0 + 1);
  }

 private:
  int wrap(int value) const { return ((value % size_) + size_) % size_; }
  int                 size_;
  std::vector<double> values_;
};

Generator pan(unsigned seed, double step_x, double step_y) {
  auto texture = std::make_shared<Texture>(seed, 256);
  return [texture, step_x, step_y](Picture &picture, int frame) {
    const double offset_x = step_x * frame;
    const double offset_y = step_y * frame;
    for (int y = 0; y < picture.height; y++)
      for (int x = 0; x < picture.width; x++)
        picture.y(x, y) = clip_pixel(1.6 * texture->sample(x + offset_x, y + offset_y) - 70);
    for (int y = 0; y < picture.height / 2; y++) {
      for (int x = 0; x < picture.width / 2; x++) {
        const double value = texture->sample(2 * x + offset_x + 31, 2 * y + offset_y + 17);
        picture.c(0, x, y) = clip_pixel(128 + 0.8 * (value - 128));
        picture.c(1, x, y) = clip_pixel(255 - value);
      }
    }
  };
}

Generator squares(unsigned seed) {
  auto texture = std::make_shared<Texture>(seed, 128);
  return [texture](Picture &picture, int frame) {
    for (int y = 0; y < picture.height; y++)
      for (int x = 0; x < picture.width; x++)
        picture.y(x, y) = clip_pixel(0.5 * texture->sample(x, y) + 40);
    for (int y = 0; y < picture.height / 2; y++) {
      for (int x = 0; x < picture.width / 2; x++) {
        picture.c(0, x, y) = 120;
        picture.c(1, x, y) = 136;
      }
    }
    // squares of different sizes and speeds, one leaving the picture
    struct Square {
      int x, y, size, dx, dy, luma, cb, cr;
    };
    const Square list[] = {{4, 6, 12, 3, 1, 230, 90, 200},
                           {40, 20, 20, -2, 2, 20, 200, 60},
                           {60, 4, 9, 7, -1, 160, 60, 100},
                           {20, 40, 16, 1, -3, 200, 140, 140}};
    for (const Square &square : list) {
      const int x0 = square.x + square.dx * frame;
      const int y0 = square.y + square.dy * frame;
      for (int y = y0; y < y0 + square.size; y++) {
        for (int x = x0; x < x0 + square.size; x++) {
          if (x < 0 || y < 0 || x >= picture.width || y >= picture.height) continue;
          picture.y(x, y) = uint8_t(square.luma + ((x * 7 + y * 3) & 15));
          picture.c(0, x / 2, y / 2) = uint8_t(square.cb);
          picture.c(1, x / 2, y / 2) = uint8_t(square.cr);
        }
      }
    }
  };
}

// Noise on the left half, a smooth pan on the right
Generator mixed(unsigned seed) {
  Generator left  = noise(seed);
  Generator right = pan(seed + 1, 1.0, 0.0);
  return [left, right](Picture &picture, int frame) {
    Picture other = picture;
    left(picture, 0);
    right(other, frame);
    for (int y = 0; y < picture.height; y++)
      for (int x = picture.width / 2; x < picture.width; x++) picture.y(x, y) = other.y(x, y);
    for (int y = 0; y < picture.height / 2; y++)
      for (int x = picture.width / 4; x < picture.width / 2; x++)
        for (int component = 0; component < 2; component++)
          picture.c(component, x, y) = other.c(component, x, y);
  };
}

// Flat left half, textured right half
Generator half_flat(unsigned seed) {
  Generator right = pan(seed, 0.5, 0.5);
  return [right](Picture &picture, int frame) {
    right(picture, frame);
    for (int y = 0; y < picture.height; y++)
      for (int x = 0; x < picture.width / 2; x++) picture.y(x, y) = uint8_t(90 + (y >> 3));
  };
}

Generator flat() {
  return [](Picture &picture, int) {
    for (auto &sample : picture.luma) sample = 100;
    for (auto &sample : picture.chroma) sample = 128;
  };
}

// Flat areas that match only the left padding, so vectors point far off the edge
Generator edge_match(unsigned seed) {
  Generator base = pan(seed, 0.0, 0.0);
  return [base](Picture &picture, int frame) {
    base(picture, 0);
    for (int y = 0; y < picture.height; y++)
      for (int x = 0; x < 16; x++) picture.y(x, y) = 50;
    if (frame == 0) return;
    const int blocks[3][2] = {{3, 1}, {5, 2}, {2, 3}};
    for (const auto &block : blocks)
      for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) picture.y(16 * block[0] + x, 16 * block[1] + y) = 50;
  };
}

// The previous reconstruction moved by whole samples, edges repeated
Generator shifted_recon(Generator first, int shift_x, int shift_y) {
  return [first, shift_x, shift_y](Picture &picture, int frame) {
    if (frame == 0) {
      first(picture, 0);
      return;
    }
    for (int y = 0; y < picture.height; y++) {
      for (int x = 0; x < picture.width; x++) {
        const int sx = std::min(std::max(x + shift_x, 0), picture.width - 1);
        const int sy = std::min(std::max(y + shift_y, 0), picture.height - 1);
        picture.y(x, y) = last_recon.y(sx, sy);
      }
    }
    for (int y = 0; y < picture.height / 2; y++) {
      for (int x = 0; x < picture.width / 2; x++) {
        const int sx = std::min(std::max(x + shift_x / 2, 0), picture.width / 2 - 1);
        const int sy = std::min(std::max(y + shift_y / 2, 0), picture.height / 2 - 1);
        for (int component = 0; component < 2; component++)
          picture.c(component, x, y) = last_recon.c(component, sx, sy);
      }
    }
  };
}

// The previous reconstruction plus one small residual tile in every 4x4 block. At QP 0
// every level is non-zero and the bins repeat, so they cost few bits and the slice needs
// cabac_zero_words.
Generator repeated_residual(Generator first) {
  return [first](Picture &picture, int frame) {
    static const int tile[16] = {-1, -1, 0, -1, -1, 0, -3, -3, 2, -3, -2, 5, -2, 1, -2, 5};
    if (frame == 0) {
      first(picture, 0);
      return;
    }
    for (int y = 0; y < picture.height; y++)
      for (int x = 0; x < picture.width; x++)
        picture.y(x, y) = uint8_t(std::clamp(last_recon.y(x, y) + tile[4 * (y & 3) + (x & 3)], 0, 255));
    for (int y = 0; y < picture.height / 2; y++)
      for (int x = 0; x < picture.width / 2; x++)
        for (int component = 0; component < 2; component++)
          picture.c(component, x, y) =
              uint8_t(std::clamp(last_recon.c(component, x, y) + tile[4 * (x & 3) + (y & 3)], 0, 255));
  };
}

Generator still(Generator base) {
  return [base](Picture &picture, int) { base(picture, 0); };
}

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
struct Case {
  std::string  name;
  int          width  = 0;
  int          height = 0;
  int          frames = 0;
  Generator    generator;
  std::function<void(JobConfig &, BuildOptions &)> setup                              = nullptr;
  std::function<void(JobConfig &, int)>            per_frame                          = nullptr;
  std::string                                      expected_types                     = "";
  std::function<std::string(const std::vector<MbRecord> &, int)> check_frame = nullptr;
};


std::string build_folder;
int         failures = 0;
std::map<MbType, long> type_totals;
long                   off_edge_total = 0;
long                   forced_total   = 0;
long                   filler_sum     = 0;
int                    varied_qp      = 0;
// I_PCM followed by a coded macroblock of the same slice, longest P_Skip run, largest level
long                   pcm_inside_total = 0;
int                    longest_skip_run = 0;
int                    largest_level    = 0;
long                   zero_word_total  = 0;

const char *type_name(MbType type) {
  switch (type) {
    case MbType::P_SKIP:  return "P_Skip";
    case MbType::P_16X16: return "P_L0_16x16";
    case MbType::P_16X8:  return "P_L0_L0_16x8";
    case MbType::P_8X16:  return "P_L0_L0_8x16";
    case MbType::P_8X8:   return "P_8x8";
    case MbType::I_16X16: return "I_16x16";
    case MbType::I_4X4:   return "I_NxN";
    default:              return "I_PCM";
  }
}

pav_test::KnownFailures   known;
std::vector<std::string> names_run;

// check names a failure that the known-failure list may hold
void fail(const std::string &name, const std::string &message, const std::string &check = "") {
  if (!check.empty() && known.listed(name, check, message)) return;
  failures++;
  std::printf("  %s: %s\n", name.c_str(), message.c_str());
}

bool read_file(const std::string &path, std::vector<uint8_t> &data) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  data.assign(std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>());
  return true;
}

// Decodes with ffmpeg and returns false with a message on any error output.
bool decode(const std::string &stream_path, const std::string &output_path, std::string &message) {
  const std::string errors  = output_path + ".log";
  const std::string command = "ffmpeg -nostdin -hide_banner -loglevel error -xerror -y -i '" +
                              stream_path + "' -fps_mode passthrough -f rawvideo -pix_fmt nv12 '" +
                              output_path + "' 2> '" + errors + "'";
  const int status = std::system(command.c_str());
  std::vector<uint8_t> log;
  read_file(errors, log);
  if (status != 0 || !log.empty()) {
    message = "ffmpeg failed (status " + std::to_string(status) + "): " + std::string(log.begin(), log.end());
    return false;
  }
  return true;
}

void append_cropped(const Picture &recon, int width, int height, std::vector<uint8_t> &out) {
  for (int y = 0; y < height; y++)
    out.insert(out.end(), recon.luma.begin() + long(y) * recon.stride,
               recon.luma.begin() + long(y) * recon.stride + width);
  for (int y = 0; y < height / 2; y++)
    out.insert(out.end(), recon.chroma.begin() + long(y) * recon.stride,
               recon.chroma.begin() + long(y) * recon.stride + width);
}

void compare(const std::string &name, const std::vector<uint8_t> &expected,
             const std::vector<uint8_t> &decoded, int width, int height) {
  if (decoded.size() != expected.size()) {
    fail(name, "decoded " + std::to_string(decoded.size()) + " bytes, reconstruction " +
                   std::to_string(expected.size()));
    return;
  }
  const size_t frame_bytes = size_t(width) * height * 3 / 2;
  for (size_t k = 0; k < expected.size(); k++) {
    if (decoded[k] != expected[k]) {
      const size_t frame  = k / frame_bytes;
      const size_t offset = k % frame_bytes;
      std::ostringstream text;
      text << "first difference in frame " << frame << " at byte " << offset << " ("
           << (offset < size_t(width) * height ? "luma" : "chroma") << " x "
           << (offset % width) << " y " << (offset < size_t(width) * height ? offset / width : (offset - size_t(width) * height) / width)
           << "): decoded " << int(decoded[k]) << ", reconstruction " << int(expected[k]);
      fail(name, text.str());
      return;
    }
  }
}

void run_case(const Case &test) {
  names_run.push_back(test.name);
  JobConfig    job;
  BuildOptions options;
  job.width  = test.width;
  job.height = test.height;
  if (test.setup) test.setup(job, options);

  Encoder              encoder(options);
  Picture              reference;
  std::vector<uint8_t> stream;
  std::vector<uint8_t> expected;
  std::map<MbType, int> types;
  std::string           frame_types;
  int                   largest_vector = 0;
  int                   off_edge       = 0;
  int                   forced_count   = 0;
  int                   qp_low         = 51;
  int                   qp_high        = 0;
  long                  filler_total   = 0;
  double                worst_fidelity = 0;
  int                   fidelity_exempt = 0;
  std::vector<long>     sizes;
  try {
    for (int frame = 0; frame < test.frames; frame++) {
      Picture source;
      source.allocate(test.width, test.height, ((test.width + 63) / 64) * 64);
      test.generator(source, frame);
      if (test.per_frame) test.per_frame(job, frame);
      FrameResult result = encoder.encode(job, source, frame == 0 ? nullptr : &reference);
      frame_types += result.type == FrameType::IDR ? 'I' : 'P';
      if (result.parameter_sets) frame_types += '+';
      const int width_mbs  = (test.width + 15) / 16;
      const int height_mbs = (test.height + 15) / 16;
      for (size_t n = 0; n < result.macroblocks.size(); n++) {
        const MbRecord &record = result.macroblocks[n];
        bool            off    = false;
        for (int k = 0; k < 16; k++) {
          largest_vector = std::max(largest_vector, std::abs(int(record.mv_x[k])));
          largest_vector = std::max(largest_vector, std::abs(int(record.mv_y[k])));
          // a 4x4 block predicted wholly from the padding outside the coded picture
          const int x = 16 * int(n % width_mbs) + 4 * (k & 3) + (record.mv_x[k] >> 2);
          const int y = 16 * int(n / width_mbs) + 4 * (k >> 2) + (record.mv_y[k] >> 2);
          off |= x <= -4 || y <= -4 || x >= 16 * width_mbs || y >= 16 * height_mbs;
        }
        off_edge += off;
        forced_count += record.forced;
        qp_low  = std::min(qp_low, record.qp);
        qp_high = std::max(qp_high, record.qp);
      }
      filler_total += result.filler_bytes;
      zero_word_total += result.cabac_zero_words;
      sizes.push_back(8L * long(result.bytes.size()));
      stream.insert(stream.end(), result.bytes.begin(), result.bytes.end());
      append_cropped(result.recon, test.width, test.height, expected);
      int skip_run = 0;
      for (size_t n = 0; n < result.macroblocks.size(); n++) {
        const MbRecord &record = result.macroblocks[n];
        types[record.type]++;
        type_totals[record.type]++;
        skip_run         = record.type == MbType::P_SKIP ? skip_run + 1 : 0;
        longest_skip_run = std::max(longest_skip_run, skip_run);
        largest_level    = std::max(largest_level, record.largest_level);
        if (record.type == MbType::I_PCM && n + 1 < result.macroblocks.size() &&
            result.macroblocks[n + 1].type != MbType::I_PCM)
          pcm_inside_total++;
      }
      // the unfiltered reconstruction against the source, every macroblock
      FidelitySettings settings;
      settings.chroma_qp_offset      = job.chroma_qp_offset;
      settings.skip_threshold        = job.skip_threshold;
      settings.skip_threshold_chroma = job.skip_threshold_chroma;
      const FidelityReport fidelity =
          check_fidelity(source, result.unfiltered, fidelity_macroblocks(result.macroblocks, job.entropy_mode == 0),
                         settings);
      for (const std::string &line : fidelity.errors)
        fail(test.name, "frame " + std::to_string(frame) + " fidelity: " + line, "fidelity");
      worst_fidelity = std::max({worst_fidelity, fidelity.worst_rms, fidelity.worst_mean});
      fidelity_exempt += fidelity.exempt;
      if (test.check_frame) {
        const std::string problem = test.check_frame(result.macroblocks, frame);
        if (!problem.empty()) fail(test.name, "frame " + std::to_string(frame) + ": " + problem);
      }
      last_recon = result.recon;
      reference  = std::move(result.recon);
    }
  } catch (const std::exception &error) {
    fail(test.name, std::string("model: ") + error.what());
    return;
  }

  const std::string stream_path = build_folder + "/" + test.name + ".264";
  const std::string output_path = build_folder + "/" + test.name + ".nv12";
  std::ofstream(stream_path, std::ios::binary)
      .write(reinterpret_cast<const char *>(stream.data()), std::streamsize(stream.size()));
  std::string message;
  if (!decode(stream_path, output_path, message)) {
    fail(test.name, message);
    return;
  }
  std::vector<uint8_t> decoded;
  if (!read_file(output_path, decoded)) {
    fail(test.name, "no decoded output");
    return;
  }
  const int before = failures;
  compare(test.name, expected, decoded, test.width, test.height);

  std::ostringstream summary;
  for (const auto &entry : types) summary << " " << type_name(entry.first) << " " << entry.second;
  std::printf("%s %s: %dx%d, frames %s, %zu bytes, filler %ld, QP %d..%d, forced %d, largest vector %d, off-edge %d,%s\n",
              failures == before ? "ok  " : "FAIL", test.name.c_str(), test.width, test.height,
              frame_types.c_str(), stream.size(), filler_total, qp_low, qp_high, forced_count,
              largest_vector, off_edge, summary.str().c_str());
  std::printf("     error at most %.2f of its bound, %d macroblocks exempt\n", worst_fidelity, fidelity_exempt);
  forced_total += forced_count;

  // CBR: every window of one second after the first ten pictures within 5 percent
  if (job.rc_mode == 1) {
    const long rate = long(job.rc_bitrate);
    for (size_t end = std::max<size_t>(10, size_t(job.frame_rate)); end < sizes.size(); end++) {
      long window = 0;
      for (size_t k = end + 1 - size_t(job.frame_rate); k <= end; k++) window += sizes[k];
      if (20 * std::labs(window - rate) > rate)
        fail(test.name,
             "window ending at picture " + std::to_string(end) + " holds " + std::to_string(window) +
                 " bits against " + std::to_string(rate),
             "window");
    }
  }
  filler_sum += filler_total;
  if (qp_high > qp_low) varied_qp++;
  off_edge_total += off_edge;
  if (!test.expected_types.empty() && frame_types != test.expected_types)
    fail(test.name, "frame types " + frame_types + ", expected " + test.expected_types);
}

// The command-line tool on one raw file, against the library run of the same job
void run_cli_case(const std::string &cli_path, const std::string &name, const std::string &options) {
  const int         width  = 66;
  const int         height = 50;
  const int         frames = 3;
  const std::string raw    = build_folder + "/" + name + "_input.nv12";
  const std::string coded  = build_folder + "/" + name + ".264";
  const std::string recon  = build_folder + "/" + name + "_recon.nv12";
  const std::string output = build_folder + "/" + name + "_decoded.nv12";

  std::vector<uint8_t> input;
  Generator            generator = pan(7, 0.75, 1.5);
  for (int frame = 0; frame < frames; frame++) {
    Picture picture;
    picture.allocate(width, height, width);
    generator(picture, frame);
    input.insert(input.end(), picture.luma.begin(), picture.luma.end());
    input.insert(input.end(), picture.chroma.begin(), picture.chroma.end());
  }
  std::ofstream(raw, std::ios::binary)
      .write(reinterpret_cast<const char *>(input.data()), std::streamsize(input.size()));

  const std::string command = "'" + cli_path + "' --width 66 --height 50 --qp-i 24 --qp-p 27 --intra4x4 " +
                              options + " '" + raw + "' '" + coded + "' '" + recon + "' 2> /dev/null";
  if (std::system(command.c_str()) != 0) {
    fail(name, "pav_model_cli failed");
    return;
  }
  std::string message;
  if (!decode(coded, output, message)) {
    fail(name, message);
    return;
  }
  std::vector<uint8_t> decoded;
  std::vector<uint8_t> reconstruction;
  if (!read_file(output, decoded) || !read_file(recon, reconstruction)) {
    fail(name, "missing output files");
    return;
  }
  const int before = failures;
  compare(name, reconstruction, decoded, width, height);
  std::printf("%s %s: %dx%d, %d frames through pav_model_cli\n", failures == before ? "ok  " : "FAIL",
              name.c_str(), width, height, frames);
}

}  // namespace

// CABAC streams of I and P pictures at QP 0, 26 and 51
int run_cabac_cases(const std::string &cli_path) {
  auto cabac = [](int qp_i, int qp_p) {
    return [qp_i, qp_p](JobConfig &job, BuildOptions &) {
      job.entropy_mode = 1;
      job.qp_i         = qp_i;
      job.qp_p         = qp_p;
    };
  };
  const std::vector<Case> cases = {
      {"cabac_pan_qp26", 80, 64, 5, pan(31, 1.25, -0.75), cabac(26, 26)},
      {"cabac_noise_qp0_pcm", 48, 32, 3, noise(32), cabac(0, 0)},
      {"cabac_squares_qp51", 100, 70, 5, squares(33), cabac(51, 51)},
      {"cabac_static_skip", 96, 48, 4, still(pan(34, 0, 0)), cabac(26, 30)},
      {"cabac_mixed_qp0_escape", 96, 48, 3, mixed(35),
       [](JobConfig &job, BuildOptions &options) {
         job.entropy_mode        = 1;
         job.qp_i                = 0;
         job.qp_p                = 0;
         job.ipcm_limit          = 65535;
         options.intra4x4_search = true;
       }},
      {"cabac_zero_words_qp0", 128, 64, 3, repeated_residual(pan(37, 0, 0)),
       [](JobConfig &job, BuildOptions &) {
         job.entropy_mode = 1;
         job.qp_i         = 0;
         job.qp_p         = 0;
         job.ipcm_limit   = 65535;
       }},
      {"cabac_cbr_tight_forced", 96, 64, 6, squares(38),
       [](JobConfig &job, BuildOptions &options) {
         job.entropy_mode        = 1;
         job.rc_mode             = 1;
         job.frame_rate          = 30;
         job.rc_bitrate          = 90000;
         job.rc_cpb_size         = 2000;
         job.refresh_enable      = true;
         options.intra4x4_search = true;
       }},
      {"cabac_cbr_static_filler", 64, 48, 8, still(pan(39, 0, 0)),
       [](JobConfig &job, BuildOptions &) {
         job.entropy_mode = 1;
         job.rc_mode      = 1;
         job.frame_rate   = 4;
         job.rc_bitrate   = 60000;
         job.rc_cpb_size  = 150000;
         job.qp_min       = 30;
       }},
      {"cabac_intra4_refresh", 100, 70, 4, squares(36),
       [](JobConfig &job, BuildOptions &options) {
         job.entropy_mode        = 1;
         job.refresh_enable      = true;
         job.chroma_qp_offset    = -3;
         options.intra4x4_search = true;
       }},
  };
  for (const Case &test : cases) run_case(test);
  run_cli_case(cli_path, "cli_cabac", "--cabac");

  const MbType required[] = {MbType::P_SKIP, MbType::P_16X16, MbType::P_16X8, MbType::P_8X16,
                             MbType::P_8X8,  MbType::I_16X16, MbType::I_4X4,  MbType::I_PCM};
  for (MbType type : required)
    if (type_totals[type] == 0) fail("coverage", std::string("no ") + type_name(type) + " macroblock coded");
  // a level of 100 or more codes coeff_abs_level_minus1 with a UEG0 suffix of 13 bypass bins
  if (pcm_inside_total == 0) fail("coverage", "no I_PCM macroblock followed by a coded one in its slice");
  if (longest_skip_run < 8) fail("coverage", "no P_Skip run of 8 macroblocks");
  if (largest_level < 100) fail("coverage", "largest level " + std::to_string(largest_level) + ", below 100");
  if (zero_word_total == 0) fail("coverage", "no cabac_zero_word written");
  if (forced_total == 0) fail("coverage", "no macroblock forced by rate control");
  if (filler_sum == 0) fail("coverage", "no filler data");
  std::printf("  I_PCM inside a slice %ld, longest P_Skip run %d, largest level %d, cabac_zero_words %ld, "
              "forced %ld, filler %ld bytes\n",
              pcm_inside_total, longest_skip_run, largest_level, zero_word_total, forced_total, filler_sum);
  known.report_passing(names_run);
  if (failures == 0) {
    std::printf("PASS model_ffmpeg_cabac\n");
    return 0;
  }
  std::printf("FAIL model_ffmpeg_cabac %d failures\n", failures);
  return 1;
}

int main(int argc, char **argv) {
  if (argc < 4 || argc > 5 || (argc == 5 && std::string(argv[4]) != "cabac")) {
    std::fprintf(stderr, "usage: test_ffmpeg BUILD_FOLDER PAV_MODEL_CLI KNOWN_FAILURES [cabac]\n");
    return 2;
  }
  build_folder     = argv[1];
  const bool cabac = argc == 5;

  std::string message;
  if (!known.load(argv[3], cabac ? "model_ffmpeg_cabac" : "model_ffmpeg", message)) {
    std::printf("FAIL model_ffmpeg %s\n", message.c_str());
    return 1;
  }
  if (std::system("ffmpeg -version > /dev/null 2>&1") != 0) {
    std::printf("FAIL model_ffmpeg ffmpeg is not installed\n");
    return 1;
  }
  if (cabac) return run_cabac_cases(argv[2]);

  const std::vector<Case> cases = {
      {"gradient_64x48", 64, 48, 4, gradient(), nullptr},
      {"pan_80x64", 80, 64, 5, pan(1, 1.25, -0.75), nullptr},
      {"squares_100x70", 100, 70, 6, squares(2),
       [](JobConfig &job, BuildOptions &) {
         job.qp_i = 22;
         job.qp_p = 24;
       }},
      {"noise_qp0_48x32", 48, 32, 2, noise(3),
       [](JobConfig &job, BuildOptions &) {
         job.qp_i = 0;
         job.qp_p = 0;
       }},
      {"pan_qp51_offsets", 64, 64, 3, pan(4, -2.5, 0.5),
       [](JobConfig &job, BuildOptions &) {
         job.qp_i              = 51;
         job.qp_p              = 51;
         job.alpha_offset_div2 = 3;
         job.beta_offset_div2  = -2;
         job.chroma_qp_offset  = 5;
       }},
      {"squares_range32_integer", 96, 64, 4, squares(5),
       [](JobConfig &job, BuildOptions &options) {
         job.deblock_idc                = 1;
         job.chroma_qp_offset           = -7;
         options.search_range_x         = 32;
         options.full_fractional_search = false;
       }},
      {"idr_period_34x18", 34, 18, 5, pan(6, 0.5, 0.25),
       [](JobConfig &job, BuildOptions &) {
         job.idr_period  = 2;
         job.deblock_idc = 2;
         job.qp_i        = 30;
         job.qp_p        = 33;
       },
       nullptr, "I+PI+PI+"},
      {"no_early_skip", 80, 48, 4, pan(8, 3.0, 2.0),
       [](JobConfig &job, BuildOptions &) {
         job.skip_threshold = 0;
         job.exit_threshold = 300;
         job.qp_p           = 20;
       }},
      {"static_64x32", 64, 32, 3, still(pan(9, 0, 0)), nullptr},
      {"noise_p_qp10", 32, 32, 3, noise(10),
       [](JobConfig &job, BuildOptions &) {
         job.qp_i = 10;
         job.qp_p = 10;
       }},
      {"mixed_pcm_qp4", 96, 48, 3, mixed(11),
       [](JobConfig &job, BuildOptions &) {
         job.qp_i = 4;
         job.qp_p = 4;
       }},
      {"flat_qp3_ties", 64, 48, 3, flat(),
       [](JobConfig &job, BuildOptions &) {
         job.qp_i           = 3;
         job.qp_p           = 3;
         job.skip_threshold = 0;
       }},
      {"reconfigure_refresh", 80, 48, 7, pan(12, -1.5, 1.0),
       [](JobConfig &job, BuildOptions &) { job.refresh_enable = true; },
       [](JobConfig &job, int frame) {
         job.force_idr         = frame == 4;
         job.chroma_qp_offset  = frame >= 2 ? 4 : 0;
         job.deblock_idc       = frame == 3 ? 1 : 0;
         job.alpha_offset_div2 = frame == 5 ? -6 : 6;
         job.beta_offset_div2  = frame == 5 ? 6 : -6;
         job.qp_p              = 24 + 3 * frame;
       },
       "I+PP+PI+PP"},
      {"edge_match_qp5", 96, 64, 3, edge_match(13),
       [](JobConfig &job, BuildOptions &) {
         job.qp_i = 5;
         job.qp_p = 5;
       }},
      {"intra4_half_flat_qp20", 80, 48, 4, half_flat(15),
       [](JobConfig &job, BuildOptions &options) {
         options.intra4x4_search = true;
         job.qp_i                = 20;
         job.qp_p                = 22;
       }},
      {"intra4_squares_refresh", 100, 70, 4, squares(16),
       [](JobConfig &job, BuildOptions &options) {
         options.intra4x4_search = true;
         job.refresh_enable      = true;
         job.chroma_qp_offset    = -3;
       }},
      {"intra4_noise_qp8", 48, 48, 2, mixed(17),
       [](JobConfig &job, BuildOptions &options) {
         options.intra4x4_search        = true;
         options.full_fractional_search = false;
         job.qp_i                       = 8;
         job.qp_p                       = 8;
       }},
      {"cbr_128x96", 128, 96, 16, pan(18, 1.5, -0.5),
       [](JobConfig &job, BuildOptions &) {
         job.rc_mode     = 1;
         job.frame_rate  = 5;
         job.rc_bitrate  = 400000;
         job.rc_cpb_size = 400000;
         job.idr_period  = 12;
       }},
      {"cbr_static_filler", 64, 48, 8, still(pan(19, 0, 0)),
       [](JobConfig &job, BuildOptions &) {
         job.rc_mode     = 1;
         job.frame_rate  = 4;
         job.rc_bitrate  = 60000;
         job.rc_cpb_size = 150000;
         job.qp_min      = 30;
       }},
      {"cbr_tight_forced", 96, 64, 5, squares(20),
       [](JobConfig &job, BuildOptions &options) {
         job.rc_mode             = 1;
         job.frame_rate          = 30;
         job.rc_bitrate          = 90000;
         job.rc_cpb_size         = 2000;
         job.refresh_enable      = true;
         options.intra4x4_search = true;
       }},
      {"vbr_mbqp_bound6", 128, 64, 6, mixed(21),
       [](JobConfig &job, BuildOptions &) {
         job.rc_mode     = 2;
         job.frame_rate  = 25;
         job.rc_bitrate  = 200000;
         job.rc_cpb_size = 100000;
         job.mb_qp_bound = 6;
         job.qp_p        = 20;
         job.qp_min      = 10;
         job.qp_max      = 45;
       }},
      {"qp_sweep_48x32", 48, 32, 104, pan(22, 0.75, 1.25),
       [](JobConfig &, BuildOptions &options) { options.intra4x4_search = true; },
       [](JobConfig &job, int frame) {
         job.qp_i      = frame / 2;
         job.qp_p      = frame / 2;
         job.force_idr = (frame & 1) == 0;
       }},
      {"tiny_16x16", 16, 16, 3, pan(23, 2.0, 1.0), nullptr},
      {"tiny_18x18_crop", 18, 18, 3, squares(24), nullptr},
      {"wide_2048x32", 2048, 32, 2, pan(25, 1.5, 0.5),
       [](JobConfig &job, BuildOptions &options) {
         options.intra4x4_search = true;
         job.qp_i                = 30;
         job.qp_p                = 32;
       }},
      {"shifted_recon", 80, 64, 3, shifted_recon(pan(14, 0.0, 0.0), 3, -2), nullptr, nullptr, "",
       [](const std::vector<MbRecord> &records, int frame) {
         if (frame == 0) return std::string();
         int exact = 0;
         for (const MbRecord &record : records) {
           bool all = true;
           for (int k = 0; k < 16; k++) all &= record.mv_x[k] == 12 && record.mv_y[k] == -8;
           exact += all && record.type != MbType::I_16X16;
         }
         if (2 * exact < int(records.size()))
           return "only " + std::to_string(exact) + " macroblocks found the shift (3, -2)";
         return std::string();
       }},
  };
  for (const Case &test : cases) run_case(test);
  run_cli_case(argv[2], "cli", "");

  // every macroblock type that the model codes appears somewhere
  const MbType required[] = {MbType::P_SKIP,  MbType::P_16X16, MbType::P_16X8, MbType::P_8X16,
                             MbType::P_8X8,   MbType::I_16X16, MbType::I_4X4,  MbType::I_PCM};
  for (MbType type : required)
    if (type_totals[type] == 0) fail("coverage", std::string("no ") + type_name(type) + " macroblock coded");

  if (off_edge_total == 0) fail("coverage", "no block predicted from outside the picture");
  if (forced_total == 0) fail("coverage", "no macroblock forced by rate control");
  if (filler_sum == 0) fail("coverage", "no filler data");
  if (varied_qp == 0) fail("coverage", "no picture with varying macroblock QP");

  known.report_passing(names_run);
  if (failures == 0) {
    std::printf("PASS model_ffmpeg\n");
    return 0;
  }
  std::printf("FAIL model_ffmpeg %d failures\n", failures);
  return 1;
}
