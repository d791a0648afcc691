// -----------------------------------------------------------------------------
// pav_sequence.cpp
// Parameter sets, slice header, rate control and frame sequencing
// -----------------------------------------------------------------------------
#include <algorithm>
#include <stdexcept>

#include "pav_frame.h"

namespace pav_model {

// -----------------------------------------------------------------------------
// Pictures and job records
// -----------------------------------------------------------------------------
void Picture::allocate(int picture_width, int picture_height, int row_stride) {
  width  = picture_width;
  height = picture_height;
  stride = row_stride;
  luma.assign(size_t(row_stride) * picture_height, 0);
  chroma.assign(size_t(row_stride) * (picture_height / 2), 0);
}

namespace {

int signed_field(uint32_t word, int low, int bits) {
  const uint32_t field = (word >> low) & ((1u << bits) - 1);
  return (field >> (bits - 1)) ? int(field) - (1 << bits) : int(field);
}

int field(uint32_t word, int low, int bits) { return int((word >> low) & ((1u << bits) - 1)); }

}  // namespace

JobConfig decode_job(const JobRegisters &registers) {
  JobConfig job;
  job.width                 = field(registers.pic_size, 0, 12);
  job.height                = field(registers.pic_size, 16, 12);
  job.entropy_mode          = field(registers.coding, 0, 1);
  job.deblock_idc           = field(registers.coding, 1, 2);
  job.alpha_offset_div2     = signed_field(registers.coding, 4, 4);
  job.beta_offset_div2      = signed_field(registers.coding, 8, 4);
  job.chroma_qp_offset      = signed_field(registers.coding, 16, 5);
  job.qp_i                  = field(registers.qp, 0, 6);
  job.qp_p                  = field(registers.qp, 8, 6);
  job.qp_min                = field(registers.qp, 16, 6);
  job.qp_max                = field(registers.qp, 24, 6);
  job.idr_period            = field(registers.gop, 0, 16);
  job.refresh_enable        = field(registers.gop, 16, 1) != 0;
  job.rc_mode               = field(registers.rc_mode, 0, 2);
  job.frame_rate            = field(registers.rc_mode, 8, 8);
  job.mb_qp_bound           = field(registers.rc_mode, 16, 4);
  job.rc_bitrate            = registers.rc_bitrate;
  job.rc_cpb_size           = registers.rc_cpb_size;
  job.skip_threshold        = field(registers.skip_threshold, 0, 16);
  job.skip_threshold_chroma = field(registers.skip_threshold, 16, 16);
  job.exit_threshold        = field(registers.exit_threshold, 0, 16);
  job.ipcm_limit            = field(registers.ipcm_limit, 0, 16);
  job.force_idr             = field(registers.job_flags, 0, 1) != 0;
  return job;
}

// -----------------------------------------------------------------------------
// Parameter sets and slice header, clauses 7.3.2 and 7.3.3
// -----------------------------------------------------------------------------
namespace {

std::vector<uint8_t> sequence_parameter_set(const JobConfig &job) {
  const int width_mbs  = (job.width + 15) / 16;
  const int height_mbs = (job.height + 15) / 16;
  const bool cropping  = (job.width % 16) != 0 || (job.height % 16) != 0;
  BitWriter bw;
  bw.u(8, 77);
  bw.u(1, 0);
  bw.u(1, 1);
  bw.u(1, 0);
  bw.u(1, 0);
  bw.u(1, 0);
  bw.u(1, 0);
  bw.u(2, 0);
  bw.u(8, 40);
  bw.ue(0);
  bw.ue(0);
  bw.ue(2);
  bw.ue(1);
  bw.u(1, 0);
  bw.ue(uint32_t(width_mbs - 1));
  bw.ue(uint32_t(height_mbs - 1));
  bw.u(1, 1);
  bw.u(1, 1);
  bw.u(1, cropping ? 1 : 0);
  if (cropping) {
    bw.ue(0);
    bw.ue(uint32_t((16 * width_mbs - job.width) / 2));
    bw.ue(0);
    bw.ue(uint32_t((16 * height_mbs - job.height) / 2));
  }
  bw.u(1, 0);
  bw.trailing_bits();
  return nal_wrap(3, 7, bw.bytes());
}

std::vector<uint8_t> picture_parameter_set(const JobConfig &job) {
  BitWriter bw;
  bw.ue(0);
  bw.ue(0);
  bw.u(1, uint32_t(job.entropy_mode));
  bw.u(1, 0);
  bw.ue(0);
  bw.ue(0);
  bw.ue(0);
  bw.u(1, 0);
  bw.u(2, 0);
  bw.se(0);
  bw.se(0);
  bw.se(job.chroma_qp_offset);
  bw.u(1, 1);
  bw.u(1, 0);
  bw.u(1, 0);
  bw.trailing_bits();
  return nal_wrap(3, 8, bw.bytes());
}

void slice_header(BitWriter &bw, const JobConfig &job, FrameType type, int frame_num,
                  int idr_pic_id, int qp) {
  const bool idr = type == FrameType::IDR;
  const bool p   = type == FrameType::P;
  bw.ue(0);
  bw.ue(p ? 5 : 7);
  bw.ue(0);
  bw.u(4, uint32_t(frame_num));
  if (idr) bw.ue(uint32_t(idr_pic_id));
  if (p) {
    bw.u(1, 0);
    bw.u(1, 0);
  }
  if (idr) {
    bw.u(1, 0);
    bw.u(1, 0);
  } else {
    bw.u(1, 0);
  }
  if (job.entropy_mode == 1 && p) bw.ue(0);
  bw.se(qp - 26);
  bw.ue(uint32_t(job.deblock_idc));
  if (job.deblock_idc != 1) {
    bw.se(job.alpha_offset_div2);
    bw.se(job.beta_offset_div2);
  }
}

}  // namespace

// -----------------------------------------------------------------------------
// Frame sequencing
// -----------------------------------------------------------------------------
Encoder::Encoder(const BuildOptions &options) : options_(options) { reset(); }

void Encoder::reset() {
  first_frame_               = true;
  previous_aborted_          = false;
  frames_since_idr_          = 0;
  p_since_idr_               = 0;
  frame_num_                 = 0;
  idr_pic_id_                = 0;
  previous_width_            = 0;
  previous_height_           = 0;
  previous_entropy_mode_     = 0;
  previous_chroma_qp_offset_ = 0;
  rate_valid_                = false;
  rate_mode_                 = 0;
  rate_frame_rate_           = 0;
  rate_bound_                = 0;
  rate_bitrate_              = 0;
  rate_cpb_size_             = 0;
  buffer_level_              = 0;
  qp_p_                      = 0;
  history_.clear();
  saved_buffer_level_ = 0;
  saved_qp_p_         = 0;
  saved_history_.clear();
}

namespace {

int64_t ceil_div(int64_t numerator, int64_t denominator) {
  int64_t quotient = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) == (denominator < 0))) quotient++;
  return quotient;
}

}  // namespace

// An aborted picture never reaches the decoder, so rate control forgets it
void Encoder::mark_aborted() {
  previous_aborted_ = true;
  buffer_level_     = saved_buffer_level_;
  qp_p_             = saved_qp_p_;
  history_          = saved_history_;
}

FrameResult Encoder::encode(const JobConfig &job, const Picture &source, const Picture *reference) {
  if (job.entropy_mode > 1) throw std::invalid_argument("CODING.ENTROPY_MODE above 1");
  if (job.rc_mode > 2) throw std::invalid_argument("RC_MODE.MODE above 2");
  if (source.width != job.width || source.height != job.height)
    throw std::invalid_argument("source size differs from the job");

  // frame type and numbering
  const bool idr = first_frame_ || job.force_idr || previous_aborted_ ||
                   job.width != previous_width_ || job.height != previous_height_ ||
                   (job.idr_period != 0 && frames_since_idr_ >= job.idr_period);
  FrameResult result;
  result.type = idr ? FrameType::IDR : FrameType::P;
  if (idr) {
    frame_num_        = 0;
    frames_since_idr_ = 0;
    p_since_idr_      = 0;
  } else {
    frame_num_ = (frame_num_ + 1) & 15;
    p_since_idr_++;
  }
  const int width_mbs      = (job.width + 15) / 16;
  const int refresh_column = (!idr && job.refresh_enable) ? (p_since_idr_ - 1) % width_mbs : -1;
  result.frame_num      = frame_num_;
  result.idr_pic_id     = idr_pic_id_;
  // rate control state and frame QP
  const bool    rate_enabled = job.rc_mode == 1 || job.rc_mode == 2;
  const bool    cbr          = job.rc_mode == 1;
  const int64_t frame_rate   = job.frame_rate;
  const int64_t bitrate      = job.rc_bitrate;
  const int64_t cpb_size     = job.rc_cpb_size;
  if (!rate_valid_ || job.rc_mode != rate_mode_ || job.frame_rate != rate_frame_rate_ ||
      job.mb_qp_bound != rate_bound_ || job.rc_bitrate != rate_bitrate_ ||
      job.rc_cpb_size != rate_cpb_size_) {
    rate_valid_      = true;
    rate_mode_       = job.rc_mode;
    rate_frame_rate_ = job.frame_rate;
    rate_bound_      = job.mb_qp_bound;
    rate_bitrate_    = job.rc_bitrate;
    rate_cpb_size_   = job.rc_cpb_size;
    buffer_level_    = 0;
    qp_p_            = job.qp_p;
    history_.clear();
  }
  saved_buffer_level_ = buffer_level_;
  saved_qp_p_         = qp_p_;
  saved_history_      = history_;
  const bool history_full = cbr && int64_t(history_.size()) == frame_rate - 1;
  int64_t    window       = 0;
  if (history_full)
    for (int64_t size : history_) window += size;
  int64_t target = 0;
  int     raise  = 0;
  if (rate_enabled) {
    if (frame_rate < 1 || bitrate == 0 || cpb_size == 0)
      throw std::invalid_argument("CBR and VBR need FRAME_RATE, RC_BITRATE and RC_CPB_SIZE");
    const int64_t error = (buffer_level_ - ((frame_rate * cpb_size) >> 1)) >> 3;
    if (cbr) {
      // The one-second band limits how fast the buffer may move, so the buffer term is
      // held to R / 64 and the trailing second caps the picture target.
      target = bitrate - std::max(-(bitrate >> 6), std::min(bitrate >> 6, error));
      if (idr) target *= 4;
      const int64_t natural = target;
      if (history_full) target = std::min(target, frame_rate * (bitrate + (bitrate >> 5) - window));
      target = std::max(bitrate >> 4, target);
      // squeeze raise, one QP per sixth of an octave
      static const int64_t steps[6] = {64, 72, 81, 91, 102, 114};
      raise = 54;
      for (int s = 0; s < 54; s++) {
        if (target * steps[s % 6] * (int64_t(1) << (s / 6)) >= 64 * natural) {
          raise = s;
          break;
        }
      }
    } else {
      target = std::max(bitrate >> 2, std::min(2 * bitrate, bitrate - error));
      if (idr) target *= 4;
    }
    const int raised = std::max(job.qp_min, std::min(job.qp_max, qp_p_ + raise - (idr ? 2 : 0)));
    result.qp        = (idr || cbr) ? raised : qp_p_;
  } else {
    result.qp = idr ? job.qp_i : job.qp_p;
  }
  result.filler_bytes     = 0;
  result.cabac_bins       = 0;
  result.cabac_zero_words = 0;
  result.parameter_sets = idr || job.entropy_mode != previous_entropy_mode_ ||
                          job.chroma_qp_offset != previous_chroma_qp_offset_;

  // headers
  if (result.parameter_sets) {
    const std::vector<uint8_t> sps = sequence_parameter_set(job);
    const std::vector<uint8_t> pps = picture_parameter_set(job);
    result.bytes.insert(result.bytes.end(), sps.begin(), sps.end());
    result.bytes.insert(result.bytes.end(), pps.begin(), pps.end());
  }
  BitWriter slice;
  slice_header(slice, job, result.type, frame_num_, idr_pic_id_, result.qp);

  // picture budget of the macroblock rules
  detail::RateContext rate;
  if (rate_enabled) {
    BitWriter whole_bytes;
    for (size_t k = 0; k < slice.bit_count() / 8; k++) whole_bytes.u(8, slice.bytes()[k]);
    const size_t escaped = nal_wrap(3, 5, whole_bytes.bytes()).size() - 5 - slice.bit_count() / 8;
    rate.enabled     = true;
    rate.frame_rate  = frame_rate;
    rate.target      = target;
    rate.hard_limit  = frame_rate * cpb_size - buffer_level_ + bitrate;
    rate.header_bits = int64_t(8 * result.bytes.size() + 8 * 5 + slice.bit_count() + 8 * escaped);
    rate.bound       = job.mb_qp_bound;
    rate.qp_min      = job.qp_min;
    rate.qp_max      = job.qp_max;
    rate.rmax        = std::max(job.ipcm_limit, 3200);
  }

  // slice data and reconstruction
  detail::FrameCoder coder(options_, job, source, idr ? nullptr : reference, result.type, result.qp,
                           refresh_column, rate);
  coder.code_slice(slice);
  result.unfiltered = coder.recon;
  coder.deblock();
  std::vector<uint8_t> nal = nal_wrap(3, idr ? 5 : 1, slice.bytes());
  if (job.entropy_mode == 1) {
    const int mbs           = width_mbs * ((job.height + 15) / 16);
    result.cabac_bins       = coder.cabac_bins();
    result.cabac_zero_words = cabac_zero_words(result.cabac_bins, mbs, int64_t(nal.size()) - 4);
    if (result.cabac_zero_words > 0) {
      std::vector<uint8_t> rbsp = slice.bytes();
      rbsp.insert(rbsp.end(), size_t(2 * result.cabac_zero_words), 0x00);
      nal = nal_wrap(3, idr ? 5 : 1, rbsp);
    }
  }
  result.bytes.insert(result.bytes.end(), nal.begin(), nal.end());
  result.recon       = std::move(coder.recon);
  result.macroblocks = std::move(coder.records);

  // rate control update after the picture
  if (rate_enabled) {
    const int64_t size   = 8 * int64_t(result.bytes.size());
    int64_t       filler = 0;
    if (cbr) {
      int64_t shortfall = std::max<int64_t>(0, ceil_div(bitrate - buffer_level_, frame_rate) - size);
      if (history_full) shortfall = std::max(shortfall, bitrate - (bitrate >> 5) - window - size);
      filler = 8 * ceil_div(shortfall, 8);
      if (filler != 0) filler = std::max<int64_t>(filler, 56);
      // filler never empties the CPB
      const int64_t room =
          std::max<int64_t>(0, frame_rate * cpb_size - buffer_level_ + bitrate - frame_rate * size);
      filler = std::min(filler, 8 * (room / (8 * frame_rate)));
      if (filler < 56) filler = 0;
      buffer_level_ += frame_rate * (size + filler) - bitrate;
    } else {
      buffer_level_ = std::max<int64_t>(0, buffer_level_ + frame_rate * size - bitrate);
    }
    if (!idr) {
      const int64_t scaled = 64 * frame_rate * size;
      int           step   = 0;
      if (scaled >= 102 * target) {
        step = 3;
      } else if (scaled >= 81 * target) {
        step = 2;
      } else if (scaled >= 72 * target) {
        step = 1;
      } else if (scaled <= 40 * target) {
        step = -3;
      } else if (scaled <= 51 * target) {
        step = -2;
      } else if (scaled <= 57 * target) {
        step = -1;
      }
      // A picture that is mostly P_Skip is small at any QP. Lowering Qp on it would
      // only leave a low QP for the next detailed scene.
      int skipped = 0;
      for (const MbRecord &record : result.macroblocks) skipped += record.type == MbType::P_SKIP;
      if (step < 0 && 2 * skipped > int(result.macroblocks.size())) step = 0;
      qp_p_ = std::max(job.qp_min, std::min(job.qp_max, qp_p_ + step));
    }
    if (cbr) {
      history_.push_back(size + filler);
      while (int64_t(history_.size()) > frame_rate - 1) history_.pop_front();
    }
    if (filler != 0) {
      // filler data NAL unit of filler / 8 bytes with its start code
      result.filler_bytes = int(filler / 8);
      const std::vector<uint8_t> header = {0x00, 0x00, 0x00, 0x01, 0x0c};
      result.bytes.insert(result.bytes.end(), header.begin(), header.end());
      result.bytes.insert(result.bytes.end(), size_t(filler / 8 - 6), 0xff);
      result.bytes.push_back(0x80);
    }
  }

  // sequence state
  if (idr) idr_pic_id_ = (idr_pic_id_ + 1) & 0xffff;
  frames_since_idr_++;
  first_frame_               = false;
  previous_aborted_          = false;
  previous_width_            = job.width;
  previous_height_           = job.height;
  previous_entropy_mode_     = job.entropy_mode;
  previous_chroma_qp_offset_ = job.chroma_qp_offset;
  return result;
}

}  // namespace pav_model
