// -----------------------------------------------------------------------------
// pav_top_model.cpp
// End-to-end comparison with the reference model
// -----------------------------------------------------------------------------
#include <string>
#include <vector>

#include "pav_model.h"
#include "pav_top_build.h"
#include "pav_top_frames.h"
#include "pav_top_harness.h"
#include "pav_top_records.h"

namespace pav_top {

namespace {

pav_model::Picture to_picture(const Nv12& frame) {
  pav_model::Picture picture;
  picture.allocate(static_cast<int>(frame.width), static_cast<int>(frame.height),
                   static_cast<int>(frame.width));
  picture.luma   = frame.luma;
  picture.chroma = frame.chroma;
  return picture;
}

// Returns the index of the first difference, or -1
long first_difference(const std::vector<uint8_t>& left, const std::vector<uint8_t>& right) {
  size_t common = left.size() < right.size() ? left.size() : right.size();
  for (size_t index = 0; index < common; ++index) {
    if (left[index] != right[index]) return static_cast<long>(index);
  }
  return left.size() == right.size() ? -1 : static_cast<long>(common);
}

// The encoder's stream and reconstruction of every frame must equal the
// model's bit for bit, with memory latency and back-pressure applied
void run_model_match(TopHarness& harness, unsigned qp_i, unsigned qp_p, unsigned width,
                     unsigned height, unsigned frames) {
  harness.reset(pav_regs::kResetMinCycles);
  harness.mem().set_read_latency(0, 60);
  harness.mem().set_write_latency(0, 20);
  harness.mem().set_backpressure(20, 20, 20);
  harness.mem().set_response_gaps(20, 20);

  FrameRunner runner(harness);
  runner.width       = width;
  runner.height      = height;
  runner.src_stride  = (runner.width + 63) / 64 * 64;
  runner.pic_stride  = (runner.coded_width() + 63) / 64 * 64;
  runner.qp_register = pav_regs::qp(qp_i, qp_p, 0, 51);
  runner.setup();
  enable_frames(harness);
  runner.run(frames);

  pav_model::Encoder      model(top_build_options(static_cast<int>(kSearchRangeX)));
  pav_model::JobRegisters registers;
  registers.pic_size = pav_regs::pic_size(runner.width, runner.height);
  registers.coding   = runner.coding_value;
  registers.qp       = runner.qp_register;
  registers.gop      = runner.gop;
  registers.rc_mode  = pav_regs::rc_mode(0, 30);
  pav_model::JobConfig job = pav_model::decode_job(registers);

  pav_model::Picture reference;
  size_t             intra4_macroblocks = 0;
  for (size_t index = 0; index < runner.results.size(); ++index) {
    const RtlFrame&        rtl    = runner.results[index];
    pav_model::Picture     source = to_picture(runner.sources[index]);
    pav_model::FrameResult expect = model.encode(job, source, index == 0 ? nullptr : &reference);
    reference                     = expect.recon;
    std::string name              = "frame " + std::to_string(index);
    if (harness.verbose()) print_records(index, expect, static_cast<int>(runner.coded_width() / 16));
    for (const pav_model::MbRecord& record : expect.macroblocks)
      intra4_macroblocks += record.type == pav_model::MbType::I_4X4;

    long byte = first_difference(rtl.stream, expect.bytes);
    harness.check(byte < 0, name + ": stream differs from the model at byte " + std::to_string(byte) +
                                " (" + std::to_string(rtl.stream.size()) + " bytes against " +
                                std::to_string(expect.bytes.size()) + ")");
    harness.check(rtl.status.frame_type() == static_cast<int>(expect.type), name + ": frame type");
    harness.check(rtl.status.frame_num() == expect.frame_num, name + ": frame_num");
    harness.check(rtl.status.qp() == expect.qp, name + ": QP");

    size_t luma_differences   = 0;
    size_t chroma_differences = 0;
    for (unsigned row = 0; row < rtl.recon.height; ++row) {
      for (unsigned column = 0; column < rtl.recon.width; ++column) {
        luma_differences += rtl.recon.luma[size_t(row) * rtl.recon.width + column] !=
                            expect.recon.y(static_cast<int>(column), static_cast<int>(row));
      }
    }
    for (unsigned row = 0; row < rtl.recon.height / 2; ++row) {
      for (unsigned column = 0; column < rtl.recon.width; ++column) {
        chroma_differences += rtl.recon.chroma[size_t(row) * rtl.recon.width + column] !=
                              expect.recon.chroma[size_t(row) * expect.recon.stride + column];
      }
    }
    harness.check(luma_differences == 0 && chroma_differences == 0,
                  name + ": reconstruction differs from the model in " +
                      std::to_string(luma_differences) + " luma and " +
                      std::to_string(chroma_differences) + " chroma bytes, first in macroblock " +
                      std::to_string(first_macroblock_difference(rtl.recon, expect.recon)));
  }
  harness.check(intra4_macroblocks > 0, "no I_NxN macroblock among the model's decisions");
}

void test_model_match(TopHarness& harness) {
  const HarnessOptions& options = harness.options();
  run_model_match(harness, 26, 28, options.width, options.height, options.frames);
}

// Coarser quantization on a picture whose width is not a multiple of 16
void test_model_match_qp30(TopHarness& harness) {
  run_model_match(harness, 30, 30, 120, 64, 4);
}

TestRegistration model_match("model_match", "encode", test_model_match);
TestRegistration model_match_qp30("model_match_qp30", "encode", test_model_match_qp30);

}  // namespace

}  // namespace pav_top
