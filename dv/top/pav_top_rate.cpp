// -----------------------------------------------------------------------------
// pav_top_rate.cpp
// Rate control checks from the coded stream
// -----------------------------------------------------------------------------
#include "pav_top_rate.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>

#include "pav_top_parse.h"
#include "pav_top_regs.h"

namespace pav_top {

using pav_regs::kRcModeCbr;
using pav_regs::kRcModeVbr;

namespace {

constexpr uint8_t kFillerHeader   = 0x0C;  // nal_ref_idc 0, nal_unit_type 12
constexpr int     kFillerData     = 12;
constexpr int     kSequenceSet    = 7;
constexpr int     kPictureSet     = 8;
constexpr size_t  kStartCodeBytes = 4;

bool start_code_at(const std::vector<uint8_t>& bytes, size_t index) {
  return index + kStartCodeBytes <= bytes.size() && bytes[index] == 0 && bytes[index + 1] == 0 &&
         bytes[index + 2] == 0 && bytes[index + 3] == 1;
}

// NAL units of one access unit, each with its start code
std::vector<std::pair<size_t, size_t>> nal_spans(const std::vector<uint8_t>& bytes) {
  std::vector<size_t> starts;
  for (size_t index = 0; index + kStartCodeBytes <= bytes.size(); ++index) {
    if (start_code_at(bytes, index)) {
      starts.push_back(index);
      index += kStartCodeBytes - 1;
    }
  }
  std::vector<std::pair<size_t, size_t>> spans;
  for (size_t number = 0; number < starts.size(); ++number) {
    size_t end = number + 1 < starts.size() ? starts[number + 1] : bytes.size();
    spans.emplace_back(starts[number], end);
  }
  return spans;
}

int nal_type(const std::vector<uint8_t>& bytes, const std::pair<size_t, size_t>& span) {
  return bytes[span.first + kStartCodeBytes] & 0x1F;
}

std::string percent(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%+.2f%%", value);
  return text;
}

bool is_intra(ParsedType type) {
  return type == ParsedType::kIntra16x16 || type == ParsedType::kIntra4x4 || type == ParsedType::kPcm;
}

int clip(int low, int high, int value) { return std::max(low, std::min(high, value)); }

bool write_file(const std::string& path, const std::vector<uint8_t>& bytes) {
  std::ofstream file(path, std::ios::binary);
  file.write(reinterpret_cast<const char*>(bytes.data()), static_cast<std::streamsize>(bytes.size()));
  return static_cast<bool>(file);
}

std::vector<uint8_t> read_file(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  return std::vector<uint8_t>(std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>());
}

// -----------------------------------------------------------------------------
// Buffer
// -----------------------------------------------------------------------------
// The decoder's buffer, with every quantity in bits times F. It starts full,
// and over each picture interval it receives R and gives up F times the
// access unit, filler included. The access unit must have arrived at its
// removal, or the buffer underflows. Under CBR the arrival never pauses, so a
// fullness above F * B after the removal is an overflow. Under VBR the
// arrival pauses while the buffer is full.
BufferTrace trace_buffer(const RateSettings& settings, size_t first, const std::vector<AccessUnitSize>& sizes,
                         unsigned first_window, std::vector<std::string>& errors) {
  BufferTrace trace;
  trace.settings = settings;
  trace.first    = first;
  trace.pictures = sizes.size();

  const int64_t rate     = static_cast<int64_t>(settings.bitrate);
  const int64_t frames   = settings.frame_rate;
  const int64_t capacity = frames * static_cast<int64_t>(settings.cpb_size);
  int64_t       fullness = capacity;
  trace.lowest           = capacity;
  trace.highest          = capacity;
  for (size_t index = 0; index < sizes.size(); ++index) {
    const int64_t unit = 8 * static_cast<int64_t>(sizes[index].bytes + sizes[index].filler_bytes);
    trace.filler_bytes += sizes[index].filler_bytes;
    trace.filler_units += sizes[index].filler_units;

    fullness += rate;
    if (fullness < frames * unit) {
      if (trace.underflows++ == 0) trace.first_underflow = first + index;
      errors.push_back("frame " + std::to_string(first + index) + ": CPB underflow, the access unit of " +
                       std::to_string(unit) + " bits is " + std::to_string((frames * unit - fullness) / frames) +
                       " bits short at its removal");
    }
    fullness -= frames * unit;
    if (settings.mode == kRcModeVbr) fullness = std::min(fullness, capacity);
    trace.lowest  = std::min(trace.lowest, fullness);
    trace.highest = std::max(trace.highest, fullness);
    if (fullness > capacity) {
      ++trace.overflows;
      errors.push_back("frame " + std::to_string(first + index) + ": CPB overflow, " +
                       std::to_string((fullness - capacity) / frames) + " bits above " +
                       std::to_string(settings.cpb_size));
    }
  }
  trace.lowest /= frames;
  trace.highest /= frames;

  // One-second windows of F pictures, filler included
  if (settings.mode == kRcModeCbr) {
    const size_t span = settings.frame_rate;
    for (size_t start = first_window; start + span <= sizes.size(); ++start) {
      int64_t bits = 0;
      for (size_t index = start; index < start + span; ++index) {
        bits += 8 * static_cast<int64_t>(sizes[index].bytes + sizes[index].filler_bytes);
      }
      double off = 100.0 * double(bits - rate) / double(rate);
      ++trace.windows;
      if (trace.windows == 1 || std::abs(off) > std::abs(trace.worst_window)) {
        trace.worst_window = off;
        trace.worst_start  = first + start;
      }
      if (20 * std::llabs(bits - rate) > rate) ++trace.windows_out;
    }
  }
  return trace;
}

// -----------------------------------------------------------------------------
// Recovery
// -----------------------------------------------------------------------------
// Decodes from frame `from` on with the parameter sets of the run's first
// access unit and compares the pictures from the end of the first refresh
// sweep (columns 0 to W - 1) that begins at or after `from`. Missing
// references make the decoder complain, so its messages are kept, not failed.
void check_recovery(const std::vector<CodedFrame>& frames, const std::vector<JobSpec>& jobs,
                    const std::vector<ParsedPicture>& parsed, size_t from, const std::string& stem,
                    std::vector<std::string>& errors) {
  if (from == 0 || from >= frames.size() || !parsed[from].p) {
    errors.push_back("recovery: frame " + std::to_string(from) + " is not a P picture of the case");
    return;
  }
  size_t first = from;
  while (first > 0 && !parsed[first].idr) --first;

  std::vector<uint8_t>        stream;
  const std::vector<uint8_t>& opening = *frames[first].bytes;
  for (const auto& span : nal_spans(opening)) {
    int type = nal_type(opening, span);
    if (type == kSequenceSet || type == kPictureSet) {
      stream.insert(stream.end(), opening.begin() + long(span.first), opening.begin() + long(span.second));
    }
  }
  size_t end = from;
  while (end < frames.size() && !parsed[end].idr && jobs[frames[end].job].width == jobs[frames[from].job].width &&
         jobs[frames[end].job].height == jobs[frames[from].job].height) {
    stream.insert(stream.end(), frames[end].bytes->begin(), frames[end].bytes->end());
    ++end;
  }

  // refresh column (j - 1) mod W of the j-th P picture after the IDR picture
  const JobSpec& job       = jobs[frames[from].job];
  const size_t   period    = (job.width + 15) / 16;
  const size_t   column    = (from - first - 1) % period;
  const size_t   sweep     = column == 0 ? from : from + period - column;
  const size_t   recovered = sweep + period - 1;
  if (recovered >= end) {
    errors.push_back("recovery: the sweep from frame " + std::to_string(sweep) + " ends at frame " +
                     std::to_string(recovered) + ", past the last P picture " + std::to_string(end - 1));
    return;
  }

  const std::string tag          = "_recovery" + std::to_string(from);
  std::string       stream_path  = stem + tag + ".264";
  std::string       decoded_path = stem + tag + ".nv12";
  std::string       log_path     = stem + tag + ".log";
  if (!write_file(stream_path, stream)) {
    errors.push_back("recovery: cannot write " + stream_path);
    return;
  }
  std::string command = "ffmpeg -nostdin -v error -y -ec 0 -flags2 +showall -i " + stream_path +
                        " -fps_mode passthrough -f rawvideo -pix_fmt nv12 " + decoded_path + " 2> " + log_path;
  int status = std::system(command.c_str());
  if (status != 0) {
    std::vector<uint8_t> log = read_file(log_path);
    errors.push_back("recovery: ffmpeg exit " + std::to_string(status) + ": " + std::string(log.begin(), log.end()));
    return;
  }
  std::vector<uint8_t> decoded    = read_file(decoded_path);
  const size_t         luma_bytes = size_t(job.width) * job.height;
  const size_t         picture    = luma_bytes * 3 / 2;
  const size_t         count      = decoded.size() / picture;
  if (decoded.size() % picture != 0 || count == 0) {
    errors.push_back("recovery: ffmpeg wrote " + std::to_string(decoded.size()) + " bytes, not whole pictures");
    return;
  }
  if (count != end - from) {
    errors.push_back("recovery: ffmpeg gave " + std::to_string(count) + " pictures for " +
                     std::to_string(end - from) + " access units, compared from the last one back");
  }

  // The decoder's last picture is the run's last frame
  unsigned checked = 0;
  for (size_t back = 0; back < count; ++back) {
    size_t index = end - 1 - back;
    if (index < recovered) break;
    Nv12 picture_out;
    picture_out.width  = job.width;
    picture_out.height = job.height;
    size_t start       = (count - 1 - back) * picture;
    picture_out.luma.assign(decoded.begin() + long(start), decoded.begin() + long(start + luma_bytes));
    picture_out.chroma.assign(decoded.begin() + long(start + luma_bytes), decoded.begin() + long(start + picture));
    size_t differences = frames[index].recon != nullptr ? cropped_differences(picture_out, *frames[index].recon)
                                                        : cropped_differences(picture_out, frames[index].model->recon);
    ++checked;
    if (differences != 0) {
      errors.push_back("recovery: frame " + std::to_string(index) + ", " + std::to_string(index - from) +
                       " pictures after the decode started at frame " + std::to_string(from) +
                       " (sweep ends at frame " + std::to_string(recovered) +
                       "), differs from the reconstruction in " + std::to_string(differences) + " samples");
    }
  }
  std::printf("    recovery from frame %zu: %zu pictures decoded, %u compared from frame %zu on\n", from, count,
              checked, recovered);
  if (checked == 0) errors.push_back("recovery: no picture compared from frame " + std::to_string(from));
}

}  // namespace

// -----------------------------------------------------------------------------
// Access units
// -----------------------------------------------------------------------------
bool measure_access_unit(const std::vector<uint8_t>& bytes, AccessUnitSize& size, std::string& error) {
  size = AccessUnitSize();
  if (!start_code_at(bytes, 0)) {
    error = "the access unit does not start with a 4-byte start code";
    return false;
  }
  for (const auto& span : nal_spans(bytes)) {
    size_t length = span.second - span.first;
    if (length <= kStartCodeBytes) {
      error = "empty NAL unit at byte " + std::to_string(span.first);
      return false;
    }
    if (nal_type(bytes, span) != kFillerData) {
      size.bytes += length;
      continue;
    }

    // Filler: header, m bytes 0xFF with m at least 1, then 0x80
    bool good = bytes[span.first + kStartCodeBytes] == kFillerHeader && length >= kStartCodeBytes + 3 &&
                bytes[span.second - 1] == 0x80;
    for (size_t index = span.first + kStartCodeBytes + 1; good && index + 1 < span.second; ++index) {
      good = bytes[index] == 0xFF;
    }
    if (!good) {
      error = "filler data NAL unit at byte " + std::to_string(span.first) + " is not a header 0x0C, " +
              "0xFF bytes and 0x80";
      return false;
    }
    size.filler_bytes += length;
    ++size.filler_units;
  }
  return true;
}

RateSettings rate_settings(const JobSpec& job) {
  RateSettings settings;
  settings.mode       = job.rc_mode & 3u;
  settings.frame_rate = (job.rc_mode >> 8) & 0xFFu;
  settings.bitrate    = job.rc_bitrate;
  settings.cpb_size   = job.rc_cpb_size;
  return settings;
}

// -----------------------------------------------------------------------------
// Forced and lifted macroblocks
// -----------------------------------------------------------------------------
namespace {

std::vector<ForcedCounts>& forced_rows() {
  static std::vector<ForcedCounts> rows;
  return rows;
}

ForcedCounts& forced_row(const std::string& name) {
  for (ForcedCounts& row : forced_rows()) {
    if (row.name == name) return row;
  }
  forced_rows().push_back(ForcedCounts());
  forced_rows().back().name = name;
  return forced_rows().back();
}

const char* type_name(pav_model::FrameType type) {
  return type == pav_model::FrameType::IDR ? "IDR" : type == pav_model::FrameType::P ? "P" : "I";
}

std::string count_text(bool counted, uint64_t value) {
  return counted ? std::to_string(value) : std::string("missing");
}

}  // namespace

bool rate_control_case(const StreamCase& entry) {
  if (entry.group == "rate" || entry.group == "rc" || entry.group == "rc_long") return true;
  return std::any_of(entry.jobs.begin(), entry.jobs.end(),
                     [](const JobSpec& job) { return (job.rc_mode & 3u) != pav_regs::kRcModeFixedQp; });
}

void expect_forced_counts(const std::string& name) { forced_row(name); }

// A frame without its model record, or with a record per macroblock missing,
// leaves the whole row uncounted rather than low
void count_forced(const StreamCase& entry, const std::vector<CodedFrame>& frames, const std::vector<JobSpec>& jobs,
                  std::vector<std::string>& errors) {
  ForcedCounts counts;
  counts.name    = entry.name;
  counts.counted = true;
  bool forced_idr = false, forced_skip = false;
  for (size_t index = 0; index < frames.size(); ++index) {
    const pav_model::FrameResult* model = frames[index].model;
    const JobSpec&                job   = jobs[frames[index].job];
    const size_t macroblocks = size_t((job.width + 15) / 16) * ((job.height + 15) / 16);
    if (model == nullptr || model->macroblocks.size() != macroblocks) {
      errors.push_back("frame " + std::to_string(index) + ": " +
                       (model == nullptr ? std::string("no model record")
                                         : std::to_string(model->macroblocks.size()) + " model records for " +
                                               std::to_string(macroblocks) + " macroblocks") +
                       ", so the forced and lifted macroblocks cannot be counted");
      counts.counted = false;
      continue;
    }

    unsigned skip = 0, intra = 0, lifted = 0;
    for (size_t number = 0; number < model->macroblocks.size(); ++number) {
      const pav_model::MbRecord& record = model->macroblocks[number];
      lifted += record.lifted;
      if (!record.forced) continue;
      if (record.type == pav_model::MbType::P_SKIP) {
        ++skip;
      } else if (record.type == pav_model::MbType::I_16X16) {
        ++intra;
      } else {
        errors.push_back("frame " + std::to_string(index) + ": forced macroblock " + std::to_string(number) +
                         " is neither P_Skip nor intra 16x16 in the model");
      }
    }
    ++counts.pictures;
    counts.macroblocks += macroblocks;
    counts.forced_pictures += skip + intra != 0;
    counts.lifted_pictures += lifted != 0;
    counts.forced_skip += skip;
    counts.forced_intra += intra;
    counts.lifted += lifted;
    forced_idr  = forced_idr || (model->type == pav_model::FrameType::IDR && intra != 0);
    forced_skip = forced_skip || (model->type == pav_model::FrameType::P && skip != 0);
    if (skip + intra + lifted != 0) {
      std::printf("      frame %zu, %s at QP %d: %u lifted to QP 51, %u forced P_Skip, %u forced intra 16x16 "
                  "of %zu macroblocks\n",
                  index, type_name(model->type), model->qp, lifted, skip, intra, macroblocks);
    }
  }

  std::printf("    model: %s pictures, %s with forced macroblocks (%s P_Skip, %s intra 16x16), %s with "
              "macroblocks lifted to QP 51 (%s)\n",
              count_text(counts.counted, counts.pictures).c_str(),
              count_text(counts.counted, counts.forced_pictures).c_str(),
              count_text(counts.counted, counts.forced_skip).c_str(),
              count_text(counts.counted, counts.forced_intra).c_str(),
              count_text(counts.counted, counts.lifted_pictures).c_str(),
              count_text(counts.counted, counts.lifted).c_str());
  forced_row(entry.name) = counts;

  // Stimulus of the forced-mode cases
  if (!counts.counted) return;
  if (entry.needs.forced_idr && !forced_idr) {
    errors.push_back("stimulus: no IDR picture has a forced intra 16x16 macroblock in the model");
  }
  if (entry.needs.forced_skip && !forced_skip) {
    errors.push_back("stimulus: no P picture has a forced P_Skip macroblock in the model");
  }
  if (entry.needs.lifted && counts.lifted == 0) {
    errors.push_back("stimulus: no macroblock is lifted to QP 51 in the model");
  }
}

void print_forced_table() {
  if (forced_rows().empty()) return;
  std::printf("  Forced and lifted macroblocks of the rate control cases, from the model's records\n");
  std::printf("  %-36s %8s %12s %8s %8s %8s %12s %8s\n", "case", "pictures", "macroblocks", "forced", "P_Skip",
              "intra", "lifted", "lifted");
  std::printf("  %-36s %8s %12s %8s %8s %8s %12s %8s\n", "", "", "", "pictures", "forced", "forced", "pictures",
              "to 51");
  for (const ForcedCounts& row : forced_rows()) {
    std::printf("  %-36s %8s %12s %8s %8s %8s %12s %8s\n", row.name.c_str(),
                count_text(row.counted, row.pictures).c_str(), count_text(row.counted, row.macroblocks).c_str(),
                count_text(row.counted, row.forced_pictures).c_str(),
                count_text(row.counted, row.forced_skip).c_str(),
                count_text(row.counted, row.forced_intra).c_str(),
                count_text(row.counted, row.lifted_pictures).c_str(), count_text(row.counted, row.lifted).c_str());
  }
}

// -----------------------------------------------------------------------------
// Checks of a case
// -----------------------------------------------------------------------------
std::vector<std::string> check_rate(const StreamCase& entry, const std::vector<CodedFrame>& coded,
                                    const std::vector<JobSpec>& jobs, const std::string& stem) {
  std::vector<std::string> errors;
  const RateChecks&        checks = entry.rate;
  if (rate_control_case(entry)) count_forced(entry, coded, jobs, errors);
  if (!checks.buffer && !checks.windows && !checks.refresh && checks.recovery_starts.empty() &&
      !checks.frame_settings && !checks.every_change) {
    return errors;
  }

  // Software drops the bytes of an aborted picture, so the decoder and the CPB
  // see the other pictures in order. A reset starts rate control afresh.
  std::vector<CodedFrame> frames;
  for (const CodedFrame& frame : coded) {
    if (!frame.aborted) frames.push_back(frame);
  }
  const bool interrupted = frames.size() != coded.size() || frames.empty() ||
                           frames.back().epoch != frames.front().epoch;
  if (interrupted && (checks.refresh || !checks.recovery_starts.empty() || checks.frame_settings ||
                      checks.every_change)) {
    errors.push_back("an aborted frame or a reset leaves only the CPB and window checks of a rate case");
    return errors;
  }
  if (frames.empty()) {
    errors.push_back("no frame of the case was coded without an abort");
    return errors;
  }
  std::printf("    rate checks over %zu of %zu frames, %zu aborted frames left out\n", frames.size(),
              coded.size(), coded.size() - frames.size());

  std::vector<uint8_t>        stream;
  std::vector<AccessUnitSize> sizes(frames.size());
  for (size_t index = 0; index < frames.size(); ++index) {
    std::string error;
    if (!measure_access_unit(*frames[index].bytes, sizes[index], error)) {
      errors.push_back("frame " + std::to_string(index) + ": " + error);
    }
    stream.insert(stream.end(), frames[index].bytes->begin(), frames[index].bytes->end());
  }
  std::vector<ParsedPicture> parsed;
  std::string                parse_error;
  if (!parse_stream(stream, parsed, parse_error)) {
    errors.push_back("rate checks: stream does not parse: " + parse_error);
    return errors;
  }
  if (parsed.size() != frames.size()) {
    errors.push_back("rate checks: " + std::to_string(parsed.size()) + " pictures parsed for " +
                     std::to_string(frames.size()) + " frames");
    return errors;
  }

  // Buffer and windows, one trace per run of equal rate settings between resets
  size_t   start        = 0;
  unsigned windows_seen = 0;
  while (start < frames.size()) {
    RateSettings settings = rate_settings(jobs[frames[start].job]);
    size_t       end      = start + 1;
    while (end < frames.size() && rate_settings(jobs[frames[end].job]) == settings &&
           frames[end].epoch == frames[start].epoch) {
      ++end;
    }
    if (settings.mode != pav_regs::kRcModeFixedQp && (checks.buffer || checks.windows)) {
      std::vector<std::string>    trace_errors;
      std::vector<AccessUnitSize> run(sizes.begin() + long(start), sizes.begin() + long(end));
      BufferTrace trace = trace_buffer(settings, start, run, checks.first_window, trace_errors);
      if (checks.buffer) errors.insert(errors.end(), trace_errors.begin(), trace_errors.end());
      std::printf("    frames %zu to %zu, %s at %llu bit/s, CPB %llu bits: fullness %lld to %lld bits, "
                  "%u underflows, %u overflows, filler %llu bytes in %u NAL units",
                  start, end - 1, settings.mode == kRcModeCbr ? "CBR" : "VBR",
                  static_cast<unsigned long long>(settings.bitrate),
                  static_cast<unsigned long long>(settings.cpb_size), static_cast<long long>(trace.lowest),
                  static_cast<long long>(trace.highest), trace.underflows, trace.overflows,
                  static_cast<unsigned long long>(trace.filler_bytes), trace.filler_units);
      if (settings.mode == kRcModeCbr) {
        std::printf(", %u windows, %u outside 5%%, worst %s from frame %zu", trace.windows, trace.windows_out,
                    percent(trace.worst_window).c_str(), trace.worst_start);
      }
      if (trace.underflows != 0) std::printf(", first underflow at frame %zu", trace.first_underflow);
      std::printf("\n");
      windows_seen += trace.windows;
      if (checks.windows && settings.mode == kRcModeCbr && interrupted) {
        if (trace.windows_out != 0) {
          errors.push_back("frames " + std::to_string(start) + " to " + std::to_string(end - 1) + ": " +
                           std::to_string(trace.windows_out) + " of " + std::to_string(trace.windows) +
                           " one-second windows outside 5% of the bit rate, worst " +
                           percent(trace.worst_window) + " from frame " + std::to_string(trace.worst_start));
        }
      } else if (checks.windows && settings.mode == kRcModeCbr) {
        if (trace.windows == 0) {
          errors.push_back("frames " + std::to_string(start) + " to " + std::to_string(end - 1) +
                           ": no whole one-second window to check");
        } else if (trace.windows_out != 0) {
          errors.push_back("frames " + std::to_string(start) + " to " + std::to_string(end - 1) + ": " +
                           std::to_string(trace.windows_out) + " of " + std::to_string(trace.windows) +
                           " one-second windows outside 5% of the bit rate, worst " +
                           percent(trace.worst_window) + " from frame " + std::to_string(trace.worst_start));
        }
      }
    }
    start = end;
  }
  if (checks.windows && interrupted && windows_seen == 0) {
    errors.push_back("no whole one-second window to check between the aborts and resets");
  }

  // Forced pictures and macroblocks as the stream shows them: P pictures that
  // are all P_Skip, intra 16x16 macroblocks with no level and macroblocks at
  // QP 51. The model's own counts are reported apart.
  unsigned skip_pictures = 0, bare_intra = 0, top_qp = 0;
  for (size_t index = 0; index < parsed.size(); ++index) {
    bool all_skip = parsed[index].p;
    for (const ParsedMacroblock& mb : parsed[index].macroblocks) {
      all_skip = all_skip && mb.type == ParsedType::kSkip;
      bare_intra += mb.type == ParsedType::kIntra16x16 && !mb.levels;
      top_qp += mb.qp == 51 && mb.type != ParsedType::kSkip;
    }
    skip_pictures += all_skip;
  }
  std::printf("    stream: %u P pictures all P_Skip, %u intra 16x16 macroblocks without a level, %u coded "
              "macroblocks at QP 51\n",
              skip_pictures, bare_intra, top_qp);

  // Refresh column of every P picture whose job enables it
  if (checks.refresh) {
    unsigned since_idr = 0;
    unsigned columns_checked = 0;
    for (size_t index = 0; index < parsed.size(); ++index) {
      const ParsedPicture& picture = parsed[index];
      since_idr                    = picture.idr ? 0 : since_idr + 1;
      bool enabled = (jobs[frames[index].job].gop & pav_regs::kGopRefreshEnable) != 0;
      if (!picture.p || !enabled) continue;
      const unsigned column = (since_idr - 1) % picture.width_mbs;
      for (unsigned row = 0; row < picture.height_mbs; ++row) {
        const ParsedMacroblock& mb = picture.macroblocks[size_t(row) * picture.width_mbs + column];
        if (!is_intra(mb.type)) {
          errors.push_back("frame " + std::to_string(index) + ": refresh column " + std::to_string(column) +
                           " holds a non-intra macroblock in row " + std::to_string(row));
          break;
        }
      }
      ++columns_checked;
    }

    // Every column is wholly intra at least once in each period of W
    // refreshing P pictures after an IDR picture
    size_t first = 0;
    while (first < parsed.size()) {
      size_t end = first + 1;
      while (end < parsed.size() && !parsed[end].idr) ++end;
      const unsigned width = parsed[first].width_mbs;
      for (size_t begin = first + 1; begin + width <= end; begin += width) {
        std::vector<bool> covered(width, false);
        bool              enabled = true;
        for (size_t index = begin; index < begin + width; ++index) {
          enabled = enabled && (jobs[frames[index].job].gop & pav_regs::kGopRefreshEnable) != 0;
          const ParsedPicture& picture = parsed[index];
          for (unsigned column = 0; column < width; ++column) {
            bool whole = true;
            for (unsigned row = 0; whole && row < picture.height_mbs; ++row) {
              whole = is_intra(picture.macroblocks[size_t(row) * width + column].type);
            }
            covered[column] = covered[column] || whole;
          }
        }
        if (!enabled) continue;
        for (unsigned column = 0; column < width; ++column) {
          if (!covered[column]) {
            errors.push_back("frames " + std::to_string(begin) + " to " + std::to_string(begin + width - 1) +
                             ": column " + std::to_string(column) + " is never wholly intra in the period");
          }
        }
      }
      first = end;
    }
    std::printf("    refresh: %u P pictures with their column checked\n", columns_checked);
    if (columns_checked == 0) errors.push_back("refresh: no P picture with refresh enabled");
  }

  for (int start : checks.recovery_starts) {
    check_recovery(frames, jobs, parsed, static_cast<size_t>(start), stem, errors);
  }

  // Settings of each job seen in its own frame: size, IDR at a size change,
  // slice QP under fixed QP and at the start of a rate run, filler only in CBR
  if (checks.frame_settings) {
    for (size_t index = 0; index < parsed.size(); ++index) {
      const JobSpec&       job     = jobs[frames[index].job];
      const ParsedPicture& picture = parsed[index];
      const std::string    name    = "frame " + std::to_string(index) + ": ";
      if (picture.width_mbs != (job.width + 15) / 16 || picture.height_mbs != (job.height + 15) / 16) {
        errors.push_back(name + "coded as " + std::to_string(16 * picture.width_mbs) + "x" +
                         std::to_string(16 * picture.height_mbs) + ", job is " + std::to_string(job.width) + "x" +
                         std::to_string(job.height));
      }
      const JobSpec* previous = index > 0 ? &jobs[frames[index - 1].job] : nullptr;
      bool           idr      = previous == nullptr || previous->width != job.width ||
                     previous->height != job.height || (job.flags & pav_regs::kJobFlagsForceIdr) != 0;
      if (idr && !picture.idr) errors.push_back(name + "is a P picture, expected an IDR picture");
      if (!idr && (job.gop & pav_regs::kGopIdrPeriodMask) == 0 && picture.idr) {
        errors.push_back(name + "is an IDR picture, expected a P picture");
      }

      const int          qp_i = int(job.qp & 0x3F), qp_p = int((job.qp >> 8) & 0x3F);
      const int          qp_min = int((job.qp >> 16) & 0x3F), qp_max = int((job.qp >> 24) & 0x3F);
      const RateSettings settings = rate_settings(job);
      bool               fresh    = previous == nullptr || !(rate_settings(*previous) == settings);
      int                expected = -1;
      if (settings.mode == pav_regs::kRcModeFixedQp) {
        expected = picture.idr ? qp_i : qp_p;
      } else if (fresh) {
        expected = picture.idr ? clip(qp_min, qp_max, qp_p - 2) : qp_p;
      }
      if (expected >= 0 && picture.slice_qp != expected) {
        errors.push_back(name + "slice QP " + std::to_string(picture.slice_qp) + ", expected " +
                         std::to_string(expected));
      }
      if (settings.mode != kRcModeCbr && sizes[index].filler_units != 0) {
        errors.push_back(name + std::to_string(sizes[index].filler_units) + " filler data NAL units outside CBR");
      }

      // Macroblock QP: the frame QP under fixed QP, else within the bound of
      // the frame QP and the QP range, or lifted to 51
      const int bound = int((job.rc_mode >> 16) & 0xFu);
      const int low   = clip(qp_min, qp_max, picture.slice_qp - bound);
      const int high  = clip(qp_min, qp_max, picture.slice_qp + bound);
      for (size_t number = 0; number < picture.macroblocks.size(); ++number) {
        const int  mb_qp = picture.macroblocks[number].qp;
        const bool fixed = settings.mode == pav_regs::kRcModeFixedQp;
        if (fixed ? mb_qp != picture.slice_qp
                  : mb_qp != picture.slice_qp && mb_qp != 51 && (mb_qp < low || mb_qp > high)) {
          errors.push_back(name + "macroblock " + std::to_string(number) + " at QP " + std::to_string(mb_qp) +
                           (fixed ? ", the frame QP is " + std::to_string(picture.slice_qp)
                                  : ", outside " + std::to_string(low) + " to " + std::to_string(high) +
                                        " and not 51"));
          break;
        }
      }

      // Entropy mode, and parameter sets exactly at an IDR picture or a change
      // of a field of the PPS
      const bool cabac = (job.coding & 1u) != 0;
      if (picture.cabac != cabac) {
        errors.push_back(name + (picture.cabac ? "CABAC" : "CAVLC") + ", job selects " +
                         (cabac ? "CABAC" : "CAVLC"));
      }
      const uint32_t pps_fields = 0x1F0001u;  // ENTROPY_MODE and CHROMA_QP_OFFSET
      const bool     sets_due   = picture.idr || (previous != nullptr &&
                                                  (previous->coding & pps_fields) != (job.coding & pps_fields));
      bool sequence_set = false, picture_set = false;
      for (const auto& span : nal_spans(*frames[index].bytes)) {
        sequence_set = sequence_set || nal_type(*frames[index].bytes, span) == kSequenceSet;
        picture_set  = picture_set || nal_type(*frames[index].bytes, span) == kPictureSet;
      }
      if (sequence_set != sets_due || picture_set != sets_due) {
        errors.push_back(name + (sequence_set ? "SPS" : "no SPS") + " and " + (picture_set ? "PPS" : "no PPS") +
                         ", expected " + (sets_due ? "both" : "neither"));
      }
    }
  }

  // Every kind of change between two consecutive jobs
  if (checks.every_change) {
    const char* const kinds[] = {"rate mode", "bit rate", "CPB size", "frame rate", "QP", "entropy mode",
                                 "refresh", "size"};
    unsigned changes[8] = {};
    for (size_t index = 1; index < frames.size(); ++index) {
      const JobSpec& before = jobs[frames[index - 1].job];
      const JobSpec& job    = jobs[frames[index].job];
      changes[0] += (before.rc_mode & 3u) != (job.rc_mode & 3u);
      changes[1] += before.rc_bitrate != job.rc_bitrate;
      changes[2] += before.rc_cpb_size != job.rc_cpb_size;
      changes[3] += ((before.rc_mode >> 8) & 0xFFu) != ((job.rc_mode >> 8) & 0xFFu);
      changes[4] += before.qp != job.qp;
      changes[5] += (before.coding & 1u) != (job.coding & 1u);
      changes[6] += (before.gop & pav_regs::kGopRefreshEnable) != (job.gop & pav_regs::kGopRefreshEnable);
      changes[7] += before.width != job.width || before.height != job.height;
    }
    std::printf("    changes:");
    for (size_t kind = 0; kind < 8; ++kind) {
      std::printf("%s %u %s", kind == 0 ? "" : ",", changes[kind], kinds[kind]);
      if (changes[kind] == 0) errors.push_back(std::string("stimulus: the ") + kinds[kind] + " never changes");
    }
    std::printf("\n");
  }
  return errors;
}

}  // namespace pav_top
