// -----------------------------------------------------------------------------
// pav_top_streams.cpp
// Sequence cases, model runs and decoder checks
// -----------------------------------------------------------------------------
#include "pav_top_streams.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>

#include "pav_top_build.h"
#include "pav_top_cover.h"
#include "pav_top_parse.h"

namespace pav_top {

using namespace pav_regs;

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
std::vector<JobSpec> sequence_jobs(const std::string& sequence, unsigned frames, unsigned first) {
  std::vector<JobSpec> jobs;
  for (unsigned index = 0; index < frames; ++index) {
    JobSpec job;
    job.sequence = sequence;
    job.frame    = first + index;
    sequence_size(sequence, job.width, job.height);
    jobs.push_back(job);
  }
  return jobs;
}

namespace {

StreamCase make_case(const std::string& name, const std::string& group, std::vector<JobSpec> jobs) {
  StreamCase entry;
  entry.name  = name;
  entry.group = group;
  entry.jobs  = std::move(jobs);
  return entry;
}

std::vector<JobSpec> with_qp(std::vector<JobSpec> jobs, uint32_t qp_register) {
  for (JobSpec& job : jobs) job.qp = qp_register;
  return jobs;
}

std::vector<JobSpec> with_event(std::vector<JobSpec> jobs, size_t index, FrameEvent event) {
  jobs[index].event = event;
  return jobs;
}

std::vector<JobSpec> joined(std::vector<JobSpec> first, const std::vector<JobSpec>& second) {
  first.insert(first.end(), second.begin(), second.end());
  return first;
}

// -----------------------------------------------------------------------------
// Stream group
// -----------------------------------------------------------------------------
void add_stream_cases(std::vector<StreamCase>& cases) {
  cases.push_back(make_case("seq_testsrc_352x288", "stream", sequence_jobs("testsrc_352x288", 3)));
  cases.push_back(make_case("seq_pan_352x288", "stream", sequence_jobs("pan_352x288", 4)));
  cases.push_back(make_case("seq_mandelbrot_352x288", "stream", sequence_jobs("mandelbrot_352x288", 3)));
  cases.push_back(make_case("seq_testsrc2_640x360", "stream", sequence_jobs("testsrc2_640x360", 3)));
  cases.push_back(make_case("seq_rotate_640x360", "stream", sequence_jobs("rotate_640x360", 3)));
  cases.push_back(make_case("seq_crop_bars_250x134", "stream", sequence_jobs("smptebars_250x134", 3)));
  cases.push_back(make_case("seq_crop_pan_302x170", "stream", sequence_jobs("pan_302x170", 3)));
  cases.push_back(make_case("seq_1920x1080", "stream", sequence_jobs("testsrc2_1920x1080", 2)));

  cases.push_back(make_case("qp0_mandelbrot", "corner", with_qp(sequence_jobs("mandelbrot_352x288", 2),
                                                                 qp(0, 0, 0, 51))));
  cases.push_back(make_case("qp51_testsrc2", "corner", with_qp(sequence_jobs("testsrc2_640x360", 3),
                                                                qp(51, 51, 0, 51))));

  StreamCase noise = make_case("ipcm_noise", "corner", with_qp(sequence_jobs("noise_64x48", 2),
                                                               qp(10, 10, 0, 51)));
  noise.needs.ipcm = true;
  cases.push_back(noise);

  std::vector<JobSpec> limited = sequence_jobs("testsrc_352x288", 3);
  for (JobSpec& job : limited) job.ipcm_limit = 600;
  StreamCase lowered = make_case("ipcm_limit_lowered", "corner", limited);
  lowered.needs.ipcm = true;
  cases.push_back(lowered);

  // Accurate reconstruction keeps the edge matches exact
  StreamCase edges = make_case("far_off_edges", "corner", with_qp(sequence_jobs("edges_352x288", 5),
                                                                   qp(16, 16, 0, 51)));
  edges.needs.far_off = true;
  cases.push_back(edges);

  // Low QP in the IDR picture keeps the equal luma under the skip threshold.
  // The last frame lowers the chroma threshold to 96.
  StreamCase colour = make_case("skip_colour_change", "corner",
                                with_qp(sequence_jobs("colour_256x144", 3), qp(12, 20, 0, 51)));
  colour.jobs[2].skip_threshold     = 0x00600200u;
  colour.needs.chroma_skip_rejected = true;
  cases.push_back(colour);

  StreamCase stripes = make_case("skip_half_sample_stripes", "corner",
                                 with_qp(sequence_jobs("stripes_256x144", 3), qp(12, 14, 0, 51)));
  stripes.needs.half_sample_skip_rejected = true;
  cases.push_back(stripes);
}

// -----------------------------------------------------------------------------
// Robust group
// -----------------------------------------------------------------------------
void add_robust_cases(std::vector<StreamCase>& cases) {
  StreamCase wrap = make_case("ring_wrap_small", "robust", sequence_jobs("pan_302x170", 4));
  wrap.ring_size = 2048;
  cases.push_back(wrap);

  StreamCase stall = make_case("ring_full_late_read", "robust", sequence_jobs("pan_302x170", 3));
  stall.ring_size      = 1024;
  stall.late_ring_read = true;
  cases.push_back(stall);

  const std::vector<JobSpec> four = sequence_jobs("pan_302x170", 4);
  cases.push_back(make_case("read_error_mid_frame", "robust", with_event(four, 1, FrameEvent::kReadError)));
  cases.push_back(make_case("write_error_mid_frame", "robust", with_event(four, 1, FrameEvent::kWriteError)));
  cases.push_back(make_case("error_last_recon_write", "robust",
                            with_event(four, 1, FrameEvent::kLastReconError)));
  cases.push_back(make_case("error_last_stream_write", "robust",
                            with_event(four, 1, FrameEvent::kLastStreamError)));
  cases.push_back(make_case("reset_mid_frame", "robust", with_event(four, 1, FrameEvent::kReset)));

  // Four jobs queued ahead, each change due at its own frame
  std::vector<JobSpec> changes = joined(sequence_jobs("pan_352x288", 3), sequence_jobs("pan_302x170", 3));
  changes[1].qp     = qp(26, 34, 0, 51);
  changes[2].qp     = qp(26, 22, 0, 51);
  changes[3].qp     = qp(30, 40, 0, 51);
  changes[4].coding = coding(0, 0, 2, -2, 3);
  changes[5].qp     = qp(30, 18, 0, 51);
  StreamCase queued = make_case("config_change_queued", "robust", changes);
  queued.jobs_ahead = 4;
  cases.push_back(queued);

  StreamCase sweep = make_case("timing_invariance", "robust", sequence_jobs("pan_302x170", 3));
  sweep.timing_sweep = true;
  cases.push_back(sweep);

  // Low QP in the IDR picture so that the static macroblocks skip early
  StreamCase skip = make_case("early_skip_then_intra", "robust",
                              with_qp(sequence_jobs("skipintra_320x192", 3), qp(12, 28, 0, 51)));
  skip.needs.skip_then_intra = true;
  skip.read_latency_max      = 60;
  skip.stall_percent         = 30;
  cases.push_back(skip);
}

// -----------------------------------------------------------------------------
// Intra 4x4 group
// -----------------------------------------------------------------------------
void add_intra4_cases(std::vector<StreamCase>& cases) {
  StreamCase directions = make_case("intra4_directions_208x96", "intra4",
                                    with_qp(sequence_jobs("directions_208x96", 3), qp(24, 26, 0, 51)));
  directions.needs.cover  = intra4x4_cover_points();
  directions.timing_sweep = true;
  cases.push_back(directions);

  // Large levels of intra 4x4 residual, up to the level clip of CAVLC
  StreamCase low_qp = make_case("intra4_directions_qp6", "intra4",
                                with_qp(sequence_jobs("directions_208x96", 2), qp(6, 8, 0, 51)));
  low_qp.needs.cover = intra4x4_cover_points();
  cases.push_back(low_qp);

  StreamCase text = make_case("intra4_text_184x58", "intra4",
                              with_qp(sequence_jobs("text_184x58", 2), qp(26, 28, 0, 51)));
  // A flat ramp and a last column cropped to eight samples are not in the text
  for (const std::string& point : intra4x4_cover_points()) {
    if (point != "predicted_other_intra" && point != "top_right_last_column") text.needs.cover.push_back(point);
  }
  cases.push_back(text);
}

// -----------------------------------------------------------------------------
// Rate group
// -----------------------------------------------------------------------------
std::vector<JobSpec> with_rate(std::vector<JobSpec> jobs, uint32_t mode_register, uint32_t bitrate,
                               uint32_t cpb_size) {
  for (JobSpec& job : jobs) {
    job.rc_mode     = mode_register;
    job.rc_bitrate  = bitrate;
    job.rc_cpb_size = cpb_size;
    job.qp          = qp(28, 30, 10, 51);
  }
  return jobs;
}

void add_rate_cases(std::vector<StreamCase>& cases) {
  // Ten pictures per second, so the history is full from the eleventh on
  StreamCase cbr = make_case("cbr_pan_320x240", "rate",
                             with_rate(sequence_jobs("pan_320x240", 24), rc_mode(1, 10), 170000, 340000));
  cbr.needs.filler       = true;
  cbr.needs.first_window = 10;
  cases.push_back(cbr);

  std::vector<JobSpec> refresh = with_rate(sequence_jobs("pan_320x240", 8), rc_mode(2, 10), 170000, 340000);
  for (JobSpec& job : refresh) job.gop = kGopRefreshEnable;
  StreamCase column = make_case("refresh_vbr_pan_320x240", "rate", refresh);
  column.needs.refresh = true;
  cases.push_back(column);

  // Four jobs queued ahead, each change due at its own frame
  std::vector<JobSpec> changes = with_rate(sequence_jobs("pan_320x240", 6), rc_mode(1, 10), 170000, 340000);
  changes[2].rc_mode    = rc_mode(2, 10, 4);
  changes[3].rc_bitrate = 120000;
  changes[3].gop        = kGopRefreshEnable;
  changes[4].qp         = qp(28, 30, 20, 36);
  changes[5].rc_mode    = rc_mode(0, 10);
  StreamCase queued = make_case("rate_change_queued", "rate", changes);
  queued.jobs_ahead = 4;
  cases.push_back(queued);
}

}  // namespace

const std::vector<StreamCase>& stream_cases() {
  static const std::vector<StreamCase> cases = [] {
    std::vector<StreamCase> list;
    add_stream_cases(list);
    add_robust_cases(list);
    add_intra4_cases(list);
    add_rate_cases(list);
    return list;
  }();
  return cases;
}

// -----------------------------------------------------------------------------
// Sequence files
// -----------------------------------------------------------------------------
std::string case_folder() {
  const char* folder = std::getenv("PAV_TOP_CASES");
  return folder != nullptr ? folder : "build/cases";
}

bool sequence_size(const std::string& sequence, unsigned& width, unsigned& height) {
  size_t separator = sequence.rfind('_');
  if (separator == std::string::npos) return false;
  return std::sscanf(sequence.c_str() + separator + 1, "%ux%u", &width, &height) == 2;
}

bool load_frame(const std::string& sequence, unsigned index, Nv12& picture, std::string& error) {
  unsigned width = 0;
  unsigned height = 0;
  if (!sequence_size(sequence, width, height)) {
    error = "sequence name " + sequence + " holds no size";
    return false;
  }
  std::string   path = case_folder() + "/" + sequence + ".nv12";
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot read " + path;
    return false;
  }
  size_t luma_bytes  = size_t(width) * height;
  size_t frame_bytes = luma_bytes * 3 / 2;
  file.seekg(static_cast<std::streamoff>(frame_bytes * index));
  std::vector<uint8_t> bytes(frame_bytes);
  file.read(reinterpret_cast<char*>(bytes.data()), static_cast<std::streamsize>(frame_bytes));
  if (static_cast<size_t>(file.gcount()) != frame_bytes) {
    error = path + " holds no frame " + std::to_string(index);
    return false;
  }
  picture.width  = width;
  picture.height = height;
  picture.luma.assign(bytes.begin(), bytes.begin() + long(luma_bytes));
  picture.chroma.assign(bytes.begin() + long(luma_bytes), bytes.end());
  return true;
}

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------
pav_model::JobRegisters job_registers(const JobSpec& job) {
  pav_model::JobRegisters registers;
  registers.pic_size       = pic_size(job.width, job.height);
  registers.coding         = job.coding;
  registers.qp             = job.qp;
  registers.gop            = job.gop;
  registers.rc_mode        = job.rc_mode;
  registers.rc_bitrate     = job.rc_bitrate;
  registers.rc_cpb_size    = job.rc_cpb_size;
  registers.skip_threshold = job.skip_threshold;
  registers.exit_threshold = job.exit_threshold;
  registers.ipcm_limit     = job.ipcm_limit;
  registers.job_flags      = job.flags;
  return registers;
}

pav_model::Picture to_model_picture(const Nv12& frame) {
  pav_model::Picture picture;
  picture.allocate(static_cast<int>(frame.width), static_cast<int>(frame.height),
                   static_cast<int>(frame.width));
  picture.luma   = frame.luma;
  picture.chroma = frame.chroma;
  return picture;
}

ModelStream::ModelStream(int search_range_x) : encoder_(top_build_options(search_range_x)) {}

void ModelStream::reset() {
  encoder_.reset();
  have_reference_ = false;
}

pav_model::FrameResult ModelStream::encode(const JobSpec& job, const Nv12& source) {
  pav_model::JobConfig   config = pav_model::decode_job(job_registers(job));
  pav_model::Picture     picture = to_model_picture(source);
  bool same_size = have_reference_ && reference_.width == int((job.width + 15) / 16 * 16) &&
                   reference_.height == int((job.height + 15) / 16 * 16);
  pav_model::FrameResult result = encoder_.encode(config, picture, same_size ? &reference_ : nullptr);
  reference_      = result.recon;
  have_reference_ = true;
  return result;
}

int model_frame_type(const pav_model::FrameResult& frame) { return static_cast<int>(frame.type); }

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------
namespace {

bool write_bytes(const std::string& path, const std::vector<uint8_t>& bytes) {
  std::ofstream file(path, std::ios::binary);
  file.write(reinterpret_cast<const char*>(bytes.data()), static_cast<std::streamsize>(bytes.size()));
  return static_cast<bool>(file);
}

std::vector<uint8_t> read_bytes(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  return std::vector<uint8_t>(std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>());
}

}  // namespace

bool decode_stream(const std::vector<uint8_t>& stream, unsigned width, unsigned height,
                   const std::string& stem, std::vector<Nv12>& pictures, std::string& error) {
  std::string stream_path  = stem + ".264";
  std::string decoded_path = stem + ".decoded.nv12";
  std::string log_path     = stem + ".ffmpeg.log";
  if (!write_bytes(stream_path, stream)) {
    error = "cannot write " + stream_path;
    return false;
  }
  std::string command = "ffmpeg -nostdin -v error -y -i " + stream_path +
                        " -fps_mode passthrough -f rawvideo -pix_fmt nv12 " + decoded_path + " 2> " +
                        log_path;
  int status = std::system(command.c_str());
  std::vector<uint8_t> log = read_bytes(log_path);
  if (status != 0 || !log.empty()) {
    error = "ffmpeg failed on " + stream_path + " (exit " + std::to_string(status) + "): " +
            std::string(log.begin(), log.end());
    while (!error.empty() && error.back() == '\n') error.pop_back();
    return false;
  }

  std::vector<uint8_t> decoded    = read_bytes(decoded_path);
  size_t               luma_bytes = size_t(width) * height;
  size_t               frame      = luma_bytes * 3 / 2;
  if (decoded.size() % frame != 0) {
    error = "ffmpeg wrote " + std::to_string(decoded.size()) + " bytes, not whole " +
            std::to_string(width) + "x" + std::to_string(height) + " pictures";
    return false;
  }
  pictures.clear();
  for (size_t start = 0; start < decoded.size(); start += frame) {
    Nv12 picture;
    picture.width  = width;
    picture.height = height;
    picture.luma.assign(decoded.begin() + long(start), decoded.begin() + long(start + luma_bytes));
    picture.chroma.assign(decoded.begin() + long(start + luma_bytes), decoded.begin() + long(start + frame));
    pictures.push_back(std::move(picture));
  }
  return true;
}

size_t cropped_differences(const Nv12& decoded, const pav_model::Picture& recon) {
  size_t differences = 0;
  for (unsigned row = 0; row < decoded.height; ++row) {
    for (unsigned column = 0; column < decoded.width; ++column) {
      differences += decoded.luma[size_t(row) * decoded.width + column] !=
                     recon.luma[size_t(row) * recon.stride + column];
    }
  }
  for (unsigned row = 0; row < decoded.height / 2; ++row) {
    for (unsigned column = 0; column < decoded.width; ++column) {
      differences += decoded.chroma[size_t(row) * decoded.width + column] !=
                     recon.chroma[size_t(row) * recon.stride + column];
    }
  }
  return differences;
}

size_t cropped_differences(const Nv12& decoded, const Nv12& recon) {
  size_t differences = 0;
  for (unsigned row = 0; row < decoded.height; ++row) {
    for (unsigned column = 0; column < decoded.width; ++column) {
      differences += decoded.luma[size_t(row) * decoded.width + column] !=
                     recon.luma[size_t(row) * recon.width + column];
    }
  }
  for (unsigned row = 0; row < decoded.height / 2; ++row) {
    for (unsigned column = 0; column < decoded.width; ++column) {
      differences += decoded.chroma[size_t(row) * decoded.width + column] !=
                     recon.chroma[size_t(row) * recon.width + column];
    }
  }
  return differences;
}

namespace {

ParsedType parsed_type(pav_model::MbType type) {
  switch (type) {
    case pav_model::MbType::P_SKIP: return ParsedType::kSkip;
    case pav_model::MbType::P_16X16: return ParsedType::kP16x16;
    case pav_model::MbType::P_16X8: return ParsedType::kP16x8;
    case pav_model::MbType::P_8X16: return ParsedType::kP8x16;
    case pav_model::MbType::P_8X8: return ParsedType::kP8x8;
    case pav_model::MbType::I_16X16: return ParsedType::kIntra16x16;
    case pav_model::MbType::I_4X4: return ParsedType::kIntra4x4;
    case pav_model::MbType::I_PCM: return ParsedType::kPcm;
  }
  return ParsedType::kPcm;
}

const char* type_name(ParsedType type) {
  switch (type) {
    case ParsedType::kSkip: return "P_Skip";
    case ParsedType::kP16x16: return "P_L0_16x16";
    case ParsedType::kP16x8: return "P_L0_L0_16x8";
    case ParsedType::kP8x16: return "P_L0_L0_8x16";
    case ParsedType::kP8x8: return "P_8x8";
    case ParsedType::kIntra4x4: return "I_NxN";
    case ParsedType::kIntra16x16: return "I_16x16";
    case ParsedType::kPcm: return "I_PCM";
  }
  return "unknown";
}

std::string vector_text(int x, int y) { return "(" + std::to_string(x) + ", " + std::to_string(y) + ")"; }

// First intra 4x4 block whose mode differs from the model's record, or -1
int intra4x4_mode_difference(const ParsedMacroblock& parsed, const pav_model::MbRecord& record) {
  if (parsed.type != ParsedType::kIntra4x4 || record.type != pav_model::MbType::I_4X4) return -1;
  for (int block = 0; block < 16; ++block) {
    if (parsed.intra4[block].mode != record.intra4_modes[block]) return block;
  }
  return -1;
}

// First macroblock whose parsed type or vectors differ from the model's
// record, with the model's stage results of that macroblock
std::string parse_disagreement(const ParsedPicture& parsed, const pav_model::FrameResult& model) {
  if (parsed.macroblocks.size() != model.macroblocks.size()) return "macroblock count differs";
  for (size_t mb = 0; mb < parsed.macroblocks.size(); ++mb) {
    const ParsedMacroblock&    left  = parsed.macroblocks[mb];
    const pav_model::MbRecord& right = model.macroblocks[mb];
    bool inter = left.type != ParsedType::kIntra16x16 && left.type != ParsedType::kIntra4x4 &&
                 left.type != ParsedType::kPcm;
    bool same  = left.type == parsed_type(right.type);
    for (int block = 0; same && inter && block < 16; ++block) {
      same = left.mv_x[block] == right.mv_x[block] && left.mv_y[block] == right.mv_y[block];
    }
    int mode_block = same ? intra4x4_mode_difference(left, right) : -1;
    if (mode_block >= 0) {
      const ParsedIntra4x4& block = left.intra4[mode_block];
      return "macroblock " + std::to_string(mb) + " (row " + std::to_string(mb / parsed.width_mbs) +
             ", column " + std::to_string(mb % parsed.width_mbs) + "): I_NxN block " + std::to_string(mode_block) +
             " (raster) mode " + std::to_string(block.mode) + " in the stream (predicted " +
             std::to_string(block.predicted) + ", flag " + std::to_string(block.flag) + ", remainder " +
             std::to_string(block.remainder) + "), model " + std::to_string(right.intra4_modes[mode_block]);
    }
    if (same) continue;
    return "macroblock " + std::to_string(mb) + " (row " + std::to_string(mb / parsed.width_mbs) +
           ", column " + std::to_string(mb % parsed.width_mbs) + "): stream " + type_name(left.type) + " " +
           vector_text(left.mv_x[0], left.mv_y[0]) + ", model " + type_name(parsed_type(right.type)) + " " +
           vector_text(right.mv_x[0], right.mv_y[0]) + "; model early skip " +
           std::to_string(right.early_skip) + ", skip vector " +
           vector_text(right.skip_vector_x, right.skip_vector_y) + ", integer 16x16 " +
           vector_text(right.integer_x[0], right.integer_y[0]) + " SAD " + std::to_string(right.integer_sad[0]) +
           ", fractional 16x16 " + vector_text(right.fractional_x[0], right.fractional_y[0]) + " cost " +
           std::to_string(right.fractional_cost[0]) + ", intra 16x16 mode " + std::to_string(right.intra16_mode) +
           " SATD " + std::to_string(right.intra16_satd) + ", QP " + std::to_string(right.qp);
  }
  return "";
}

}  // namespace

std::vector<std::string> check_decoded_runs(const std::vector<CodedFrame>& frames,
                                            const std::vector<JobSpec>& jobs, const std::string& stem,
                                            int search_range_x, std::set<std::string>& cover_hit) {
  std::vector<std::string> errors;
  size_t                   start = 0;
  unsigned                 run   = 0;
  while (start < frames.size()) {
    if (frames[start].aborted) {
      ++start;
      continue;
    }
    const JobSpec& first = jobs[frames[start].job];
    size_t         end   = start + 1;
    while (end < frames.size() && !frames[end].aborted && frames[end].epoch == frames[start].epoch &&
           jobs[frames[end].job].width == first.width && jobs[frames[end].job].height == first.height) {
      ++end;
    }
    std::string name = "frames " + std::to_string(start) + " to " + std::to_string(end - 1);
    if (model_frame_type(*frames[start].model) != 0) {
      errors.push_back(name + ": the run does not start with an IDR picture");
    }

    std::vector<uint8_t> stream;
    for (size_t index = start; index < end; ++index) {
      stream.insert(stream.end(), frames[index].bytes->begin(), frames[index].bytes->end());
    }
    // Vectors as coded in the stream, by an independent parse. Where the bytes
    // are the model's, the parse must also agree with the model's records.
    std::vector<ParsedPicture> parsed;
    std::string                parse_error;
    if (!parse_stream(stream, parsed, parse_error)) {
      errors.push_back(name + ": stream does not parse: " + parse_error);
    } else if (parsed.size() != end - start) {
      errors.push_back(name + ": " + std::to_string(parsed.size()) + " pictures parsed, expected " +
                       std::to_string(end - start));
    } else {
      for (const std::string& line : parsed_vector_errors(parsed, search_range_x)) {
        errors.push_back(name + ": " + line);
      }
      for (const ParsedPicture& picture : parsed) record_intra4x4_cover(picture, cover_hit);
      for (size_t index = start; index < end; ++index) {
        std::string line  = parse_disagreement(parsed[index - start], *frames[index].model);
        bool        equal = *frames[index].bytes == frames[index].model->bytes;
        if (equal && !line.empty()) {
          errors.push_back("frame " + std::to_string(index) + ": parser disagrees with the model at " + line);
        } else if (!equal) {
          errors.push_back("frame " + std::to_string(index) + ": first decision that differs from the model: " +
                           (line.empty() ? std::string("none, every type and vector agrees") : line));
        }
      }
    }

    std::vector<Nv12> pictures;
    std::string       error;
    if (!decode_stream(stream, first.width, first.height, stem + "_run" + std::to_string(run), pictures,
                       error)) {
      errors.push_back(name + ": " + error);
    } else if (pictures.size() != end - start) {
      errors.push_back(name + ": ffmpeg decoded " + std::to_string(pictures.size()) + " pictures, expected " +
                       std::to_string(end - start));
    } else {
      for (size_t index = start; index < end; ++index) {
        const Nv12& picture = pictures[index - start];
        size_t      model   = cropped_differences(picture, frames[index].model->recon);
        if (model != 0) {
          errors.push_back("frame " + std::to_string(index) + ": " + std::to_string(model) +
                           " decoded samples differ from the model's reconstruction");
        }
        if (frames[index].recon != nullptr) {
          size_t design = cropped_differences(picture, *frames[index].recon);
          if (design != 0) {
            errors.push_back("frame " + std::to_string(index) + ": " + std::to_string(design) +
                             " decoded samples differ from the design's reconstruction");
          }
        }
      }
    }
    start = end;
    ++run;
  }
  return errors;
}

// -----------------------------------------------------------------------------
// Vector range and stimulus conditions
// -----------------------------------------------------------------------------
namespace {

bool is_inter(pav_model::MbType type) {
  return type == pav_model::MbType::P_SKIP || type == pav_model::MbType::P_16X16 ||
         type == pav_model::MbType::P_16X8 || type == pav_model::MbType::P_8X16 ||
         type == pav_model::MbType::P_8X8;
}

}  // namespace

std::vector<std::string> vector_range_errors(const pav_model::FrameResult& frame, int search_range_x) {
  std::vector<std::string> errors;
  const int limit_x = 4 * search_range_x;
  const int limit_y = 4 * 32;
  for (size_t index = 0; index < frame.macroblocks.size(); ++index) {
    const pav_model::MbRecord& record = frame.macroblocks[index];
    if (!is_inter(record.type)) continue;
    for (int block = 0; block < 16; ++block) {
      if (std::abs(record.mv_x[block]) <= limit_x && std::abs(record.mv_y[block]) <= limit_y) continue;
      errors.push_back("macroblock " + std::to_string(index) + " block " + std::to_string(block) +
                       ": vector (" + std::to_string(record.mv_x[block]) + ", " +
                       std::to_string(record.mv_y[block]) + ") out of range");
      break;
    }
  }
  return errors;
}

namespace {

// CPB bounds of the leaky bucket of the encoder specification, section 9.4,
// from the access unit sizes with their filler, the one-second windows at the
// first job's rate, the filler and the refresh column
std::vector<std::string> rate_errors(const CaseNeeds& needs, const std::vector<pav_model::FrameResult>& frames,
                                     const std::vector<JobSpec>& jobs) {
  std::vector<std::string> errors;
  if (jobs.empty() || frames.empty()) return errors;
  const int64_t rate    = (jobs[0].rc_mode >> 8) & 0xFFu;
  const int64_t bitrate = jobs[0].rc_bitrate;
  const size_t  count   = std::min(frames.size(), jobs.size());
  bool          filler  = false;
  int64_t       level   = 0;
  std::vector<int64_t> sizes;
  for (size_t index = 0; index < count; ++index) {
    const JobSpec& job  = jobs[index];
    const unsigned mode = job.rc_mode & 3u;
    const int64_t  size = 8 * int64_t(frames[index].bytes.size());
    filler |= frames[index].filler_bytes > 0;
    sizes.push_back(size);
    // The buffer starts empty again with a new rate configuration
    if (index > 0 && (job.rc_mode != jobs[index - 1].rc_mode || job.rc_bitrate != jobs[index - 1].rc_bitrate ||
                      job.rc_cpb_size != jobs[index - 1].rc_cpb_size)) {
      level = 0;
    }
    if (mode != 1 && mode != 2) continue;
    const int64_t job_rate = (job.rc_mode >> 8) & 0xFFu;
    level += job_rate * size - int64_t(job.rc_bitrate);
    if (mode == 2) level = std::max<int64_t>(0, level);
    if (level < 0) {
      errors.push_back("picture " + std::to_string(index) + " overflows the CPB");
    } else if (level > job_rate * int64_t(job.rc_cpb_size)) {
      errors.push_back("picture " + std::to_string(index) + " underflows the CPB");
    }
  }
  if (needs.first_window >= 0) {
    double worst = 0.0;
    for (size_t first = size_t(needs.first_window); first + size_t(rate) <= count; ++first) {
      int64_t window = 0;
      for (size_t index = first; index < first + size_t(rate); ++index) window += sizes[index];
      const double deviation = double(window - bitrate) / double(bitrate);
      if (std::abs(deviation) > std::abs(worst)) worst = deviation;
      if (std::abs(deviation) > 0.05) {
        errors.push_back("window from picture " + std::to_string(first) + " holds " + std::to_string(window) +
                         " bits, " + std::to_string(100.0 * deviation) + "% off RC_BITRATE");
      }
    }
    std::printf("    worst one-second window %+.2f%%\n", 100.0 * worst);
  }
  if (needs.filler && !filler) errors.push_back("no access unit carries filler data");
  if (needs.refresh) {
    int  p_pictures = 0;
    bool refreshed  = false;
    for (size_t index = 0; index < count; ++index) {
      const pav_model::FrameResult& frame = frames[index];
      if (frame.type == pav_model::FrameType::IDR) {
        p_pictures = 0;
        continue;
      }
      ++p_pictures;
      const int width  = static_cast<int>((jobs[index].width + 15) / 16);
      const int column = (p_pictures - 1) % width;
      for (size_t number = size_t(column); number < frame.macroblocks.size(); number += size_t(width)) {
        if (is_inter(frame.macroblocks[number].type)) {
          errors.push_back("picture " + std::to_string(index) + ": macroblock " + std::to_string(number) +
                           " of the refresh column is inter");
        }
        refreshed = true;
      }
    }
    if (!refreshed) errors.push_back("no P picture with a refresh column");
  }
  return errors;
}

}  // namespace

std::vector<std::string> unmet_cover(const CaseNeeds& needs, const std::set<std::string>& cover_hit) {
  std::vector<std::string> unmet;
  for (const std::string& point : needs.cover) {
    if (cover_hit.count(point) == 0) unmet.push_back("cover point " + point + " was not hit");
  }
  return unmet;
}

std::vector<std::string> unmet_needs(const CaseNeeds& needs, const std::vector<pav_model::FrameResult>& frames,
                                     const std::vector<JobSpec>& jobs) {
  bool ipcm            = false;
  bool skip_then_intra = false;
  bool off_left = false, off_right = false, off_top = false, off_bottom = false;
  for (size_t index = 0; index < frames.size() && index < jobs.size(); ++index) {
    const pav_model::FrameResult& frame  = frames[index];
    const int                     width  = static_cast<int>((jobs[index].width + 15) / 16);
    const int                     height = static_cast<int>((jobs[index].height + 15) / 16);
    for (size_t number = 0; number < frame.macroblocks.size(); ++number) {
      const pav_model::MbRecord& record = frame.macroblocks[number];
      const int                  column = static_cast<int>(number) % width;
      const int                  row    = static_cast<int>(number) / width;
      ipcm |= record.type == pav_model::MbType::I_PCM;
      if (record.early_skip && column + 1 < width && number + 1 < frame.macroblocks.size()) {
        pav_model::MbType next = frame.macroblocks[number + 1].type;
        skip_then_intra |= next == pav_model::MbType::I_16X16 || next == pav_model::MbType::I_PCM;
      }
      if (!is_inter(record.type)) continue;
      for (int block = 0; block < 16; ++block) {
        int x = 16 * column + 4 * (block % 4) + (record.mv_x[block] >> 2);
        int y = 16 * row + 4 * (block / 4) + (record.mv_y[block] >> 2);
        off_left |= x + 4 < 0;
        off_right |= x > 16 * width;
        off_top |= y + 4 < 0;
        off_bottom |= y > 16 * height;
      }
    }
  }

  std::vector<std::string> unmet;
  for (const std::string& line : rate_errors(needs, frames, jobs)) unmet.push_back(line);
  if (needs.ipcm && !ipcm) unmet.push_back("no macroblock was coded as I_PCM");
  if (needs.skip_then_intra && !skip_then_intra) {
    unmet.push_back("no early-skip macroblock is followed by an intra one");
  }
  if (needs.far_off && !(off_left && off_right && off_top && off_bottom)) {
    unmet.push_back(std::string("no block is predicted from wholly outside the") + (off_left ? "" : " left") +
                    (off_right ? "" : " right") + (off_top ? "" : " top") + (off_bottom ? "" : " bottom") +
                    " edge");
  }
  for (const std::string& line : unmet_skip_needs(needs, frames, jobs)) unmet.push_back(line);
  return unmet;
}

}  // namespace pav_top
