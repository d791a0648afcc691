// -----------------------------------------------------------------------------
// pav_top_rate.h
// Rate control checks from the coded stream
// -----------------------------------------------------------------------------
#ifndef PAV_TOP_RATE_H
#define PAV_TOP_RATE_H

#include <cstdint>
#include <string>
#include <vector>

#include "pav_top_streams.h"

namespace pav_top {

// -----------------------------------------------------------------------------
// Access units
// -----------------------------------------------------------------------------
// Sizes of one access unit, split at its 4-byte start codes. Filler data NAL
// units are counted apart, start codes included.
struct AccessUnitSize {
  uint64_t bytes        = 0;  // every NAL unit but filler data
  uint64_t filler_bytes = 0;
  unsigned filler_units = 0;
};

// Returns false with error set when the bytes do not start with a start code,
// hold an empty NAL unit or a filler data NAL unit that breaks its format
bool measure_access_unit(const std::vector<uint8_t>& bytes, AccessUnitSize& size, std::string& error);

// -----------------------------------------------------------------------------
// Buffer and windows
// -----------------------------------------------------------------------------
// Rate settings of one job, from its register words
struct RateSettings {
  unsigned mode       = 0;
  unsigned frame_rate = 30;
  uint64_t bitrate    = 0;
  uint64_t cpb_size   = 0;
  bool operator==(const RateSettings& other) const {
    return mode == other.mode && frame_rate == other.frame_rate && bitrate == other.bitrate &&
           cpb_size == other.cpb_size;
  }
};

RateSettings rate_settings(const JobSpec& job);

// What one run of pictures under the same settings did to the decoder's
// buffer, in bits
struct BufferTrace {
  RateSettings settings;
  size_t       first           = 0;  // frame index of the first picture
  size_t       pictures        = 0;
  int64_t      lowest          = 0;  // fullness after a removal
  int64_t      highest         = 0;
  unsigned     underflows      = 0;
  size_t       first_underflow = 0;  // frame index, when there is one
  unsigned     overflows       = 0;
  unsigned     windows         = 0;
  unsigned     windows_out     = 0;
  double       worst_window    = 0;  // percent off the bit rate
  size_t       worst_start     = 0;
  uint64_t     filler_bytes    = 0;
  unsigned     filler_units    = 0;
};

// -----------------------------------------------------------------------------
// Forced and lifted macroblocks
// -----------------------------------------------------------------------------
// Counts of one case from the model's record of each macroblock. A case whose
// records were never counted, or came incomplete, has counted false and its
// figures are printed as missing.
struct ForcedCounts {
  std::string name;
  bool        counted         = false;
  unsigned    pictures        = 0;
  uint64_t    macroblocks     = 0;
  unsigned    forced_pictures = 0;  // pictures with a forced macroblock
  uint64_t    forced_skip     = 0;
  uint64_t    forced_intra    = 0;
  unsigned    lifted_pictures = 0;  // pictures with a macroblock lifted to QP 51
  uint64_t    lifted          = 0;
};

// Cases of the rate groups, and every case that codes under CBR or VBR
bool rate_control_case(const StreamCase& entry);

// Adds the case's row to the table before it runs, so that a case that never
// reaches its checks shows as missing
void expect_forced_counts(const std::string& name);

// Counts the case, prints them with one line per picture that holds a forced or
// lifted macroblock, and stores its row. Adds an error when a count cannot be
// taken or a forced-mode stimulus of the case is unmet.
void count_forced(const StreamCase& entry, const std::vector<CodedFrame>& frames, const std::vector<JobSpec>& jobs,
                  std::vector<std::string>& errors);

// One row per case counted or expected in this run
void print_forced_table();

// -----------------------------------------------------------------------------
// Checks of a case
// -----------------------------------------------------------------------------
// Runs the checks that the case asks for on the stream of every frame and
// prints its figures. Returns one line per error.
std::vector<std::string> check_rate(const StreamCase& entry, const std::vector<CodedFrame>& frames,
                                    const std::vector<JobSpec>& jobs, const std::string& stem);

}  // namespace pav_top

#endif  // PAV_TOP_RATE_H
