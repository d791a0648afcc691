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
// Checks of a case
// -----------------------------------------------------------------------------
std::vector<std::string> check_rate(const StreamCase& entry, const std::vector<CodedFrame>& frames,
                                    const std::vector<JobSpec>& jobs, const std::string& stem) {
  std::vector<std::string> errors;
  const RateChecks&        checks = entry.rate;
  if (!checks.buffer && !checks.windows && !checks.refresh && checks.recovery_starts.empty() &&
      !checks.frame_settings) {
    return errors;
  }

  // Every frame of a rate case is coded, so the stream parses as one
  std::vector<uint8_t>        stream;
  std::vector<AccessUnitSize> sizes(frames.size());
  for (size_t index = 0; index < frames.size(); ++index) {
    if (frames[index].aborted || frames[index].epoch != frames[0].epoch) {
      errors.push_back("frame " + std::to_string(index) + " is aborted or after a reset, which a rate case " +
                       "does not allow");
      return errors;
    }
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

  // Buffer and windows, one trace per run of equal rate settings
  size_t start = 0;
  while (start < frames.size()) {
    RateSettings settings = rate_settings(jobs[frames[start].job]);
    size_t       end      = start + 1;
    while (end < frames.size() && rate_settings(jobs[frames[end].job]) == settings) ++end;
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
      if (checks.windows && settings.mode == kRcModeCbr) {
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

  // Forced pictures and macroblocks as the stream shows them: P pictures that
  // are all P_Skip, intra 16x16 macroblocks with no level and macroblocks at
  // QP 51. The model's own count of forced macroblocks is printed beside them.
  unsigned skip_pictures = 0, bare_intra = 0, top_qp = 0, model_forced = 0;
  for (size_t index = 0; index < parsed.size(); ++index) {
    bool all_skip = parsed[index].p;
    for (const ParsedMacroblock& mb : parsed[index].macroblocks) {
      all_skip = all_skip && mb.type == ParsedType::kSkip;
      bare_intra += mb.type == ParsedType::kIntra16x16 && !mb.levels;
      top_qp += mb.qp == 51 && mb.type != ParsedType::kSkip;
    }
    skip_pictures += all_skip;
    if (frames[index].model != nullptr) {
      for (const pav_model::MbRecord& record : frames[index].model->macroblocks) model_forced += record.forced;
    }
  }
  std::printf("    forced: %u P pictures all P_Skip, %u intra 16x16 macroblocks without a level, %u coded "
              "macroblocks at QP 51 (model: %u forced macroblocks)\n",
              skip_pictures, bare_intra, top_qp, model_forced);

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
    }
  }
  return errors;
}

}  // namespace pav_top
