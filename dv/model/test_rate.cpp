// -----------------------------------------------------------------------------
// test_rate.cpp
// CBR windows, CPB bounds and forced macroblocks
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

int                     failures = 0;
pav_test::KnownFailures known;

// Forced and lifted macroblocks of one case, from the model's records. A case
// that stops before its last picture keeps counted false and is printed as
// missing.
struct Counts {
  std::string name;
  bool        counted         = false;
  int         pictures        = 0;
  long        macroblocks     = 0;
  int         forced_pictures = 0;
  long        forced_skip     = 0;
  long        forced_intra    = 0;
  int         lifted_pictures = 0;
  long        lifted          = 0;
};
std::vector<Counts> table;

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

struct Case {
  const char *name;
  const char *sequence;
  int         width;
  int         height;
  int         entropy_mode;
  uint32_t    bitrate;
  uint32_t    cpb_size;
  int         first_window;  // first picture of the earliest window that must hold the band
  bool        check_windows;
  bool        check_unforced;  // the CPB is never near underflow, so nothing may be forced
};

// Runs one CBR sequence. The CPB check follows the leaky bucket of the encoder
// specification, section 9.4: the encoder buffer is empty before the first picture and
// drains R / F bits per picture, so F times its level after picture k is
// F * (a(0) + ... + a(k)) - (k + 1) * R, which must stay within 0 .. F * B.
void run(const std::string &folder, const Case &test) {
  table.push_back(Counts());
  Counts &counts = table.back();
  counts.name    = test.name;
  std::vector<Picture> frames;
  if (!read_sequence(folder + "/" + test.sequence + ".nv12", test.width, test.height, frames)) {
    fail(test.name, std::string("cannot read sequence ") + test.sequence);
    return;
  }

  JobConfig job;
  job.width        = test.width;
  job.height       = test.height;
  job.entropy_mode = test.entropy_mode;
  job.rc_mode      = 1;
  job.frame_rate   = 30;
  job.rc_bitrate   = test.bitrate;
  job.rc_cpb_size  = test.cpb_size;

  Encoder           encoder;
  Picture           reference;
  std::vector<long> sizes;
  int               forced_pictures = 0;
  int               skip_pictures   = 0;
  long              forced_blocks   = 0;
  long              filler          = 0;
  int               qp_low          = 51;
  int               qp_high         = 0;
  for (size_t index = 0; index < frames.size(); index++) {
    FrameResult result;
    try {
      result = encoder.encode(job, frames[index], index == 0 ? nullptr : &reference);
    } catch (const std::exception &error) {
      fail(test.name, std::string("model: ") + error.what());
      return;
    }
    int forced = 0;
    int skips  = 0;
    int lifted = 0;
    for (const MbRecord &record : result.macroblocks) {
      forced += record.forced;
      skips += record.type == MbType::P_SKIP;
      lifted += record.lifted;
      counts.forced_skip += record.forced && record.type == MbType::P_SKIP;
      counts.forced_intra += record.forced && record.type != MbType::P_SKIP;
    }
    if (result.macroblocks.size() != size_t((test.width + 15) / 16) * size_t((test.height + 15) / 16)) {
      fail(test.name, "picture " + std::to_string(index) + " has " + std::to_string(result.macroblocks.size()) +
                          " macroblock records");
      return;
    }
    counts.pictures++;
    counts.macroblocks += long(result.macroblocks.size());
    counts.forced_pictures += forced > 0;
    counts.lifted_pictures += lifted > 0;
    counts.lifted += lifted;
    forced_blocks += forced;
    forced_pictures += forced > 0;
    skip_pictures += result.type == FrameType::P && skips == int(result.macroblocks.size());
    filler += result.filler_bytes;
    qp_low  = std::min(qp_low, result.qp);
    qp_high = std::max(qp_high, result.qp);
    sizes.push_back(8L * long(result.bytes.size()));
    reference = std::move(result.recon);
  }
  counts.counted = true;

  // CPB bounds from the access unit sizes
  const int  before     = failures;
  const long rate       = long(test.bitrate);
  const long fps        = job.frame_rate;
  long       total      = 0;
  long       level_low  = 0;
  long       level_high = 0;
  for (size_t k = 0; k < sizes.size(); k++) {
    total += sizes[k];
    const long level = fps * total - long(k + 1) * rate;
    level_low        = std::min(level_low, level);
    level_high       = std::max(level_high, level);
    if (level < 0) fail(test.name, "CPB overflow after picture " + std::to_string(k), "cpb");
    if (level > fps * long(test.cpb_size))
      fail(test.name, "CPB underflow at picture " + std::to_string(k), "cpb");
  }

  // one-second windows
  double worst_window = 0;
  int    worst_start  = -1;
  int    windows_out  = 0;
  for (size_t start = size_t(test.first_window); start + size_t(fps) <= sizes.size(); start++) {
    long window = 0;
    for (size_t k = start; k < start + size_t(fps); k++) window += sizes[k];
    const double deviation = 100.0 * double(window - rate) / double(rate);
    if (std::abs(deviation) > std::abs(worst_window) || worst_start < 0) {
      worst_window = deviation;
      worst_start  = int(start);
    }
    if (20 * std::labs(window - rate) > rate) windows_out++;
  }
  if (test.check_unforced && forced_blocks > 0)
    fail(test.name,
         std::to_string(forced_blocks) + " macroblocks forced in " + std::to_string(forced_pictures) +
             " pictures",
         "forced");
  if (test.check_windows && windows_out > 0)
    fail(test.name,
         std::to_string(windows_out) + " windows outside +-5%, worst " + std::to_string(worst_window) +
             "% from picture " + std::to_string(worst_start),
         "window");

  std::printf("%s %s: %zu pictures, QP %d..%d, filler %ld bytes, forced %ld macroblocks in %d pictures, "
              "%ld lifted to QP 51 in %d pictures, %d P pictures all P_Skip, worst window %+.2f%% from "
              "picture %d, %d windows outside +-5%%, encoder buffer %ld..%ld of %u bits\n",
              failures == before ? "ok  " : "FAIL", test.name, sizes.size(), qp_low, qp_high, filler,
              forced_blocks, forced_pictures, counts.lifted, counts.lifted_pictures, skip_pictures, worst_window,
              worst_start, windows_out, level_low / fps, level_high / fps, test.cpb_size);
}

std::string count_text(bool counted, long value) { return counted ? std::to_string(value) : "missing"; }

void print_table() {
  std::printf("Forced and lifted macroblocks, from the model's records\n");
  std::printf("%-30s %8s %12s %8s %8s %8s %12s %8s\n", "case", "pictures", "macroblocks", "forced", "P_Skip",
              "intra", "lifted", "lifted");
  std::printf("%-30s %8s %12s %8s %8s %8s %12s %8s\n", "", "", "", "pictures", "forced", "forced", "pictures",
              "to 51");
  for (const Counts &row : table) {
    std::printf("%-30s %8s %12s %8s %8s %8s %12s %8s\n", row.name.c_str(),
                count_text(row.counted, row.pictures).c_str(), count_text(row.counted, row.macroblocks).c_str(),
                count_text(row.counted, row.forced_pictures).c_str(),
                count_text(row.counted, row.forced_skip).c_str(), count_text(row.counted, row.forced_intra).c_str(),
                count_text(row.counted, row.lifted_pictures).c_str(), count_text(row.counted, row.lifted).c_str());
  }
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: test_rate CASES_FOLDER KNOWN_FAILURES\n");
    return 2;
  }
  std::string message;
  if (!known.load(argv[2], "model_rate", message)) {
    std::printf("FAIL model_rate %s\n", message.c_str());
    return 1;
  }
  const Case cases[] = {
      {"cbr_pan_500k", "pan_320x240", 320, 240, 0, 500000, 500000, 10, true, true},
      {"cbr_pan_500k_cabac", "pan_320x240", 320, 240, 1, 500000, 500000, 10, true, true},
      {"cbr_bars_after_pan_300k", "bars_after_pan_320x240", 320, 240, 0, 300000, 300000, 10, true, true},
      {"cbr_detail_after_static_300k", "detail_after_static_320x240", 320, 240, 0, 300000, 300000, 10,
       false, false},
      {"cbr_detail_cut_300k", "rc_detail_cut_320x240", 320, 240, 0, 300000, 300000, 10, false, false},
  };
  std::vector<std::string> names_run;
  for (const Case &test : cases) {
    names_run.push_back(test.name);
    run(argv[1], test);
  }
  print_table();
  known.report_passing(names_run);
  if (failures == 0) {
    std::printf("PASS model_rate\n");
    return 0;
  }
  std::printf("FAIL model_rate %d failures\n", failures);
  return 1;
}
