// -----------------------------------------------------------------------------
// pav_cavlc.cpp
// Bit writer, CAVLC residual coding and NAL wrapping
// -----------------------------------------------------------------------------
#include "pav_model.h"

#include <cstdlib>
#include <stdexcept>

namespace pav_model {

namespace {

// -----------------------------------------------------------------------------
// coeff_token, table 9-5
// -----------------------------------------------------------------------------
// Indexed [table][4 * TotalCoeff + TrailingOnes]; tables for 0 <= nC < 2, 2 <= nC < 4,
// 4 <= nC < 8. The table for 8 <= nC is the 6-bit fixed-length code.
const uint8_t coeff_token_length[3][68] = {
    {
        1,  0,  0,  0,
        6,  2,  0,  0,   8,  6,  3,  0,   9,  8,  7,  5,  10,  9,  8,  6,
       11, 10,  9,  7,  13, 11, 10,  8,  13, 13, 11,  9,  13, 13, 13, 10,
       14, 14, 13, 11,  14, 14, 14, 13,  15, 15, 14, 14,  15, 15, 15, 14,
       16, 15, 15, 15,  16, 16, 16, 15,  16, 16, 16, 16,  16, 16, 16, 16,
    },
    {
        2,  0,  0,  0,
        6,  2,  0,  0,   6,  5,  3,  0,   7,  6,  6,  4,   8,  6,  6,  4,
        8,  7,  7,  5,   9,  8,  8,  6,  11,  9,  9,  6,  11, 11, 11,  7,
       12, 11, 11,  9,  12, 12, 12, 11,  12, 12, 12, 11,  13, 13, 13, 12,
       13, 13, 13, 13,  13, 14, 13, 13,  14, 14, 14, 13,  14, 14, 14, 14,
    },
    {
        4,  0,  0,  0,
        6,  4,  0,  0,   6,  5,  4,  0,   6,  5,  5,  4,   7,  5,  5,  4,
        7,  5,  5,  4,   7,  6,  6,  4,   7,  6,  6,  4,   8,  7,  7,  5,
        8,  8,  7,  6,   9,  8,  8,  7,   9,  9,  8,  8,   9,  9,  9,  8,
       10,  9,  9,  9,  10, 10, 10, 10,  10, 10, 10, 10,  10, 10, 10, 10,
    },
};

const uint8_t coeff_token_code[3][68] = {
    {
        1,  0,  0,  0,
        5,  1,  0,  0,   7,  4,  1,  0,   7,  6,  5,  3,   7,  6,  5,  3,
        7,  6,  5,  4,  15,  6,  5,  4,  11, 14,  5,  4,   8, 10, 13,  4,
       15, 14,  9,  4,  11, 10, 13, 12,  15, 14,  9, 12,  11, 10, 13,  8,
       15,  1,  9, 12,  11, 14, 13,  8,   7, 10,  9, 12,   4,  6,  5,  8,
    },
    {
        3,  0,  0,  0,
       11,  2,  0,  0,   7,  7,  3,  0,   7, 10,  9,  5,   7,  6,  5,  4,
        4,  6,  5,  6,   7,  6,  5,  8,  15,  6,  5,  4,  11, 14, 13,  4,
       15, 10,  9,  4,  11, 14, 13, 12,   8, 10,  9,  8,  15, 14, 13, 12,
       11, 10,  9, 12,   7, 11,  6,  8,   9,  8, 10,  1,   7,  6,  5,  4,
    },
    {
       15,  0,  0,  0,
       15, 14,  0,  0,  11, 15, 13,  0,   8, 12, 14, 12,  15, 10, 11, 11,
       11,  8,  9, 10,   9, 14, 13,  9,   8, 10,  9,  8,  15, 14, 13, 13,
       11, 14, 10, 12,  15, 10, 13, 12,  11, 14,  9, 12,   8, 10, 13,  8,
       13,  7,  9, 12,   9, 12, 11, 10,   5,  8,  7,  6,   1,  4,  3,  2,
    },
};

// Chroma DC (nC = -1), indexed [4 * TotalCoeff + TrailingOnes]
const uint8_t chroma_dc_token_length[20] = {2, 0, 0, 0, 6, 1, 0, 0, 6, 6,
                                            3, 0, 6, 7, 7, 6, 6, 8, 8, 7};
const uint8_t chroma_dc_token_code[20]   = {1, 0, 0, 0, 7, 1, 0, 0, 4, 6,
                                            1, 0, 3, 3, 2, 5, 2, 3, 2, 0};

// -----------------------------------------------------------------------------
// total_zeros, tables 9-7, 9-8 and 9-9(a)
// -----------------------------------------------------------------------------
// Indexed [TotalCoeff - 1][total_zeros]
const uint8_t total_zeros_length[15][16] = {
    {1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9},
    {3, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 6, 6, 6, 6},
    {4, 3, 3, 3, 4, 4, 3, 3, 4, 5, 5, 6, 5, 6},
    {5, 3, 4, 4, 3, 3, 3, 4, 3, 4, 5, 5, 5},
    {4, 4, 4, 3, 3, 3, 3, 3, 4, 5, 4, 5},
    {6, 5, 3, 3, 3, 3, 3, 3, 4, 3, 6},
    {6, 5, 3, 3, 3, 2, 3, 4, 3, 6},
    {6, 4, 5, 3, 2, 2, 3, 3, 6},
    {6, 6, 4, 2, 2, 3, 2, 5},
    {5, 5, 3, 2, 2, 2, 4},
    {4, 4, 3, 3, 1, 3},
    {4, 4, 2, 1, 3},
    {3, 3, 1, 2},
    {2, 2, 1},
    {1, 1},
};

const uint8_t total_zeros_code[15][16] = {
    {1, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 1},
    {7, 6, 5, 4, 3, 5, 4, 3, 2, 3, 2, 3, 2, 1, 0},
    {5, 7, 6, 5, 4, 3, 4, 3, 2, 3, 2, 1, 1, 0},
    {3, 7, 5, 4, 6, 5, 4, 3, 3, 2, 2, 1, 0},
    {5, 4, 3, 7, 6, 5, 4, 3, 2, 1, 1, 0},
    {1, 1, 7, 6, 5, 4, 3, 2, 1, 1, 0},
    {1, 1, 5, 4, 3, 3, 2, 1, 1, 0},
    {1, 1, 1, 3, 3, 2, 2, 1, 0},
    {1, 0, 1, 3, 2, 1, 1, 1},
    {1, 0, 1, 3, 2, 1, 1},
    {0, 1, 1, 2, 1, 3},
    {0, 1, 1, 1, 1},
    {0, 1, 1, 1},
    {0, 1, 1},
    {0, 1},
};

// Chroma DC 4:2:0, indexed [TotalCoeff - 1][total_zeros]
const uint8_t chroma_dc_zeros_length[3][4] = {{1, 2, 3, 3}, {1, 2, 2, 0}, {1, 1, 0, 0}};
const uint8_t chroma_dc_zeros_code[3][4]   = {{1, 1, 1, 0}, {1, 1, 0, 0}, {1, 0, 0, 0}};

// -----------------------------------------------------------------------------
// run_before, table 9-10
// -----------------------------------------------------------------------------
// Indexed [min(zerosLeft, 7) - 1][run_before]
const uint8_t run_before_length[7][15] = {
    {1, 1},
    {1, 2, 2},
    {2, 2, 2, 2},
    {2, 2, 2, 3, 3},
    {2, 2, 3, 3, 3, 3},
    {2, 3, 3, 3, 3, 3, 3},
    {3, 3, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11},
};

const uint8_t run_before_code[7][15] = {
    {1, 0},
    {1, 1, 0},
    {3, 2, 1, 0},
    {3, 2, 1, 1, 0},
    {3, 2, 3, 2, 1, 0},
    {3, 0, 1, 3, 2, 5, 4},
    {7, 6, 5, 4, 3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1},
};

// level_prefix and level_suffix, clause 9.2.2.1
void write_level(BitWriter &bw, int level_code, int suffix_length) {
  int      prefix;
  int      suffix_size;
  uint32_t suffix;
  if (suffix_length == 0 && level_code < 14) {
    prefix      = level_code;
    suffix_size = 0;
    suffix      = 0;
  } else if (suffix_length == 0 && level_code < 30) {
    prefix      = 14;
    suffix_size = 4;
    suffix      = uint32_t(level_code - 14);
  } else if (suffix_length > 0 && level_code < (15 << suffix_length)) {
    prefix      = level_code >> suffix_length;
    suffix_size = suffix_length;
    suffix      = uint32_t(level_code & ((1 << suffix_length) - 1));
  } else {
    // level_prefix 15 is the largest that Main profile allows
    prefix      = 15;
    suffix_size = 12;
    suffix      = uint32_t(level_code - (suffix_length == 0 ? 30 : (15 << suffix_length)));
    if (suffix >= 4096) throw std::range_error("CAVLC level out of range");
  }
  bw.u(prefix + 1, 1);
  if (suffix_size > 0) bw.u(suffix_size, suffix);
}

}  // namespace

// -----------------------------------------------------------------------------
// Bit writer
// -----------------------------------------------------------------------------
void BitWriter::u(int bits, uint32_t value) {
  for (int k = bits - 1; k >= 0; k--) {
    if ((bits_ & 7) == 0) data_.push_back(0);
    if ((value >> k) & 1) data_.back() |= uint8_t(0x80 >> (bits_ & 7));
    bits_++;
  }
}

void BitWriter::ue(uint32_t v) {
  const uint64_t code   = uint64_t(v) + 1;
  int            length = 0;
  while ((code >> (length + 1)) != 0) length++;
  u(length, 0);
  for (int k = length; k >= 0; k--) u(1, uint32_t((code >> k) & 1));
}

void BitWriter::se(int32_t v) {
  ue(v > 0 ? uint32_t(2 * int64_t(v) - 1) : uint32_t(-2 * int64_t(v)));
}

void BitWriter::trailing_bits() {
  u(1, 1);
  while (!byte_aligned()) u(1, 0);
}

bool BitWriter::byte_aligned() const { return (bits_ & 7) == 0; }

size_t BitWriter::bit_count() const { return bits_; }

const std::vector<uint8_t> &BitWriter::bytes() const { return data_; }

void BitWriter::append(const BitWriter &other) {
  for (size_t k = 0; k < other.bits_; k++) u(1, (other.data_[k >> 3] >> (7 - (k & 7))) & 1);
}

void BitWriter::truncate(size_t bits) {
  if (bits >= bits_) return;
  bits_ = bits;
  data_.resize((bits + 7) >> 3);
  if ((bits & 7) != 0) data_.back() &= uint8_t(0xFF00 >> (bits & 7));
}

int ue_len(uint32_t k) {
  int length = 0;
  while ((uint64_t(k) + 1) >> (length + 1)) length++;
  return 2 * length + 1;
}

int se_len(int32_t v) { return ue_len(v > 0 ? uint32_t(2 * int64_t(v) - 1) : uint32_t(-2 * int64_t(v))); }

// -----------------------------------------------------------------------------
// CAVLC, clause 9.2
// -----------------------------------------------------------------------------
void write_coeff_token(BitWriter &bw, int total_coeff, int trailing_ones, int nc) {
  const int index = 4 * total_coeff + trailing_ones;
  if (nc == -1) {
    bw.u(chroma_dc_token_length[index], chroma_dc_token_code[index]);
  } else if (nc >= 8) {
    bw.u(6, total_coeff == 0 ? 3u : uint32_t(((total_coeff - 1) << 2) | trailing_ones));
  } else {
    const int table = nc < 2 ? 0 : (nc < 4 ? 1 : 2);
    bw.u(coeff_token_length[table][index], coeff_token_code[table][index]);
  }
}

void write_total_zeros(BitWriter &bw, int total_zeros, int total_coeff, bool chroma_dc) {
  if (chroma_dc) {
    bw.u(chroma_dc_zeros_length[total_coeff - 1][total_zeros],
         chroma_dc_zeros_code[total_coeff - 1][total_zeros]);
  } else {
    bw.u(total_zeros_length[total_coeff - 1][total_zeros],
         total_zeros_code[total_coeff - 1][total_zeros]);
  }
}

void write_run_before(BitWriter &bw, int run_before, int zeros_left) {
  const int table = (zeros_left > 7 ? 7 : zeros_left) - 1;
  bw.u(run_before_length[table][run_before], run_before_code[table][run_before]);
}

int cavlc_nc(int na, int nb, bool avail_a, bool avail_b) {
  if (avail_a && avail_b) return (na + nb + 1) >> 1;
  if (avail_a) return na;
  if (avail_b) return nb;
  return 0;
}

int write_residual_block_cavlc(BitWriter &bw, const int32_t level_scan[16], int start_idx,
                               int end_idx, int nc) {
  const int max_coeff = end_idx - start_idx + 1;

  // levels from the highest frequency down, with the zeros below each
  int32_t levels[16];
  int     runs[16];
  int     total_coeff = 0;
  int     total_zeros = 0;
  int     last        = end_idx;
  while (last >= start_idx && level_scan[last] == 0) last--;
  for (int k = last; k >= start_idx; k--) {
    if (level_scan[k] != 0) {
      levels[total_coeff] = level_scan[k];
      runs[total_coeff]   = 0;
      total_coeff++;
    } else {
      runs[total_coeff - 1]++;
      total_zeros++;
    }
  }

  int trailing_ones = 0;
  while (trailing_ones < total_coeff && trailing_ones < 3 && std::abs(levels[trailing_ones]) == 1)
    trailing_ones++;

  write_coeff_token(bw, total_coeff, trailing_ones, nc);
  if (total_coeff == 0) return 0;

  // trailing_ones_sign_flag
  for (int k = 0; k < trailing_ones; k++) bw.u(1, levels[k] < 0 ? 1 : 0);

  // remaining levels
  int suffix_length = (total_coeff > 10 && trailing_ones < 3) ? 1 : 0;
  for (int k = trailing_ones; k < total_coeff; k++) {
    const int32_t level      = levels[k];
    int           level_code = level > 0 ? 2 * level - 2 : -2 * level - 1;
    if (k == trailing_ones && trailing_ones < 3) level_code -= 2;
    write_level(bw, level_code, suffix_length);
    if (suffix_length == 0) suffix_length = 1;
    if (std::abs(level) > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
  }

  // total_zeros
  if (total_coeff < max_coeff) {
    write_total_zeros(bw, total_zeros, total_coeff, nc == -1);
  }

  // run_before, the last run is inferred
  int zeros_left = total_zeros;
  for (int k = 0; k < total_coeff - 1 && zeros_left > 0; k++) {
    write_run_before(bw, runs[k], zeros_left);
    zeros_left -= runs[k];
  }
  return total_coeff;
}

// -----------------------------------------------------------------------------
// NAL unit, clause 7.3.1 and Annex B
// -----------------------------------------------------------------------------
std::vector<uint8_t> nal_wrap(int nal_ref_idc, int nal_unit_type,
                              const std::vector<uint8_t> &rbsp) {
  std::vector<uint8_t> nal = {0x00, 0x00, 0x00, 0x01,
                              uint8_t(((nal_ref_idc & 3) << 5) | (nal_unit_type & 31))};
  int zeros = 0;
  for (uint8_t byte : rbsp) {
    if (zeros >= 2 && byte <= 3) {
      nal.push_back(0x03);
      zeros = 0;
    }
    nal.push_back(byte);
    zeros = byte == 0 ? zeros + 1 : 0;
  }
  // a payload never ends in a zero byte
  if (!rbsp.empty() && rbsp.back() == 0) nal.push_back(0x03);
  return nal;
}

}  // namespace pav_model
