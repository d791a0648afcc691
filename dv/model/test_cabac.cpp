// -----------------------------------------------------------------------------
// test_cabac.cpp
// CABAC kernel self-test against worked values
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "pav_model.h"

using namespace pav_model;

namespace {

int checks   = 0;
int failures = 0;

void check(bool condition, const std::string &what) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("  mismatch: %s\n", what.c_str());
  }
}

void check_equal(long got, long expected, const std::string &what) {
  check(got == expected, what + " got " + std::to_string(got) + " expected " +
                             std::to_string(expected));
}

void check_text(const std::string &got, const std::string &expected, const std::string &what) {
  check(got == expected, what + "\n    got      " + got + "\n    expected " + expected);
}

std::string bit_string(const BitWriter &bw) {
  std::string text;
  for (size_t k = 0; k < bw.bit_count(); k++)
    text += ((bw.bytes()[k >> 3] >> (7 - (k & 7))) & 1) ? '1' : '0';
  return text;
}

std::string bin_string(const std::vector<CabacBin> &bins) {
  std::string text;
  for (const CabacBin &bin : bins) {
    if (!text.empty()) text += ' ';
    switch (bin.kind) {
      case BinKind::DECISION: text += "c" + std::to_string(bin.context); break;
      case BinKind::BYPASS:   text += "b"; break;
      default:                text += "t"; break;
    }
    text += ":" + std::to_string(bin.value);
  }
  return text;
}

std::string repeat(const std::string &token, int count) {
  std::string text;
  for (int k = 0; k < count; k++) text += (k ? " " : "") + token;
  return text;
}

// -----------------------------------------------------------------------------
// Test tables and decoder
// -----------------------------------------------------------------------------
// Made-up tables in the shape of the standard's, so that the coder can be checked
// without them: LPS ranges falling from 128..224 to 6, one step up on the MPS and
// about a third down on the LPS.
CabacTables synthetic_tables(unsigned seed) {
  CabacTables tables = {};
  for (int state = 0; state < 64; state++) {
    for (int q = 0; q < 4; q++) {
      const int value = int((256 + 64 * q) * 0.5 * std::pow(0.95, state));
      tables.range_lps[state][q] = uint8_t(value < 6 ? 6 : value);
    }
    tables.next_state_mps[state] = uint8_t(state < 62 ? state + 1 : state);
    tables.next_state_lps[state] = uint8_t(state < 63 ? (2 * state) / 3 : 63);
  }
  std::mt19937 rng(seed);
  for (int type = 0; type < 4; type++) {
    for (int index = 0; index < cabac_context_count; index++) {
      tables.m[type][index] = int8_t(int(rng() % 61) - 30);
      tables.n[type][index] = int8_t(rng() % 128);
    }
  }
  return tables;
}

// Arithmetic decoder of clause 9.3.3.2, reading from a bit position of data
class ArithmeticDecoder {
 public:
  ArithmeticDecoder(const std::vector<uint8_t> &data, size_t start) : data_(&data), position_(start) {
    range_  = 510;
    offset_ = int(read(9));
  }

  int decode_decision(CabacContext &context, const CabacTables &tables) {
    const int range_lps = tables.range_lps[context.state][(range_ >> 6) & 3];
    const bool lps      = decode_with_range(range_lps);
    if (lps) {
      const int value = 1 - context.mps;
      if (context.state == 0) context.mps = uint8_t(1 - context.mps);
      context.state = tables.next_state_lps[context.state];
      return value;
    }
    context.state = tables.next_state_mps[context.state];
    return context.mps;
  }

  bool decode_with_range(int range_lps) {
    range_ -= range_lps;
    bool lps = false;
    if (offset_ >= range_) {
      lps = true;
      offset_ -= range_;
      range_ = range_lps;
    }
    renormalize();
    return lps;
  }

  int decode_bypass() {
    offset_ = (offset_ << 1) | int(read(1));
    if (offset_ >= range_) {
      offset_ -= range_;
      return 1;
    }
    return 0;
  }

  int decode_terminate() {
    range_ -= 2;
    if (offset_ >= range_) return 1;
    renormalize();
    return 0;
  }

  size_t position() const { return position_; }

  // bits read for PCM samples and other fixed-length fields after a terminating 1
  uint32_t read(int bits) {
    uint32_t value = 0;
    for (int k = 0; k < bits; k++, position_++) {
      const size_t byte = position_ >> 3;
      const int    bit  = byte < data_->size() ? ((*data_)[byte] >> (7 - (position_ & 7))) & 1 : 0;
      value             = (value << 1) | uint32_t(bit);
    }
    return value;
  }

 private:
  void renormalize() {
    while (range_ < 256) {
      range_ <<= 1;
      offset_ = (offset_ << 1) | int(read(1));
    }
  }

  const std::vector<uint8_t> *data_;
  size_t                      position_;
  int                         range_;
  int                         offset_;
};

// -----------------------------------------------------------------------------
// Context initialization, clause 9.3.1.1
// -----------------------------------------------------------------------------
void test_init() {
  struct Case {
    int m, n, qp, state, mps;
  };
  // preCtxState worked by hand: (20 * 26) >> 4 - 15 = 17; (-28 * 26) >> 4 + 127 = -46 + 127 = 81;
  // (-1 * 1) >> 4 + 64 = 63 needs the floor; QP 60 is clipped to 51, (10 * 51) >> 4 = 31;
  // both ends clip to 1 and 126.
  const Case cases[] = {
      {20, -15, 26, 46, 0}, {-28, 127, 26, 17, 1}, {-1, 64, 1, 0, 0},   {0, 64, 30, 0, 1},
      {10, 0, 60, 32, 0},   {0, 0, 26, 62, 0},     {0, 127, 26, 62, 1}, {-30, 10, 51, 62, 0},
  };
  for (const Case &c : cases) {
    const CabacContext context = cabac_init_context(c.m, c.n, c.qp);
    const std::string  name    = "init m " + std::to_string(c.m) + " n " + std::to_string(c.n) +
                             " qp " + std::to_string(c.qp);
    check_equal(context.state, c.state, name + " pStateIdx");
    check_equal(context.mps, c.mps, name + " valMPS");
  }
}

// -----------------------------------------------------------------------------
// Tables of the standard, structure and known entries
// -----------------------------------------------------------------------------
void test_standard_tables() {
  const CabacTables &tables = standard_cabac_tables();

  // transitions of table 9-45: one step up on the MPS up to state 62, which is the
  // last adapting state; state 63 keeps its value both ways
  for (int state = 0; state < 64; state++) {
    const int mps = tables.next_state_mps[state];
    const int lps = tables.next_state_lps[state];
    const std::string name = "state " + std::to_string(state);
    check_equal(mps, state < 62 ? state + 1 : state, name + " transIdxMPS");
    check(lps < 64, name + " transIdxLPS in range");
    if (state == 63) {
      check_equal(lps, 63, name + " transIdxLPS");
    } else {
      check(lps <= 38 && (state == 0 ? lps == 0 : lps < state), name + " transIdxLPS falls");
      if (state > 0) check(lps >= tables.next_state_lps[state - 1], name + " transIdxLPS monotone");
    }
  }
  check_equal(tables.next_state_lps[1], 0, "transIdxLPS of state 1");
  check_equal(tables.next_state_lps[62], 38, "transIdxLPS of state 62");

  // rangeTabLPS of table 9-44: falls with pStateIdx, rises with qCodIRangeIdx, and holds
  // 2 for state 63, the value that the terminate bins subtract (clause 9.3.4.5)
  for (int state = 0; state < 64; state++) {
    const std::string name = "rangeTabLPS state " + std::to_string(state);
    for (int q = 0; q < 4; q++) {
      const int value = tables.range_lps[state][q];
      if (state == 63) {
        check_equal(value, 2, name);
        continue;
      }
      check(value >= 6 && value <= 240, name + " in range");
      if (q > 0) check(value >= tables.range_lps[state][q - 1], name + " rises with the range");
      if (state > 0) check(value <= tables.range_lps[state - 1][q], name + " falls with the state");
      // the LPS sub-range never exceeds the smallest codIRange of its quarter
      check(value < 256 + 64 * q, name + " below codIRange");
    }
  }
  const int first_row[4] = {128, 176, 208, 240};
  const int last_row[4]  = {6, 7, 8, 9};
  for (int q = 0; q < 4; q++) {
    check_equal(tables.range_lps[0][q], first_row[q], "rangeTabLPS state 0");
    check_equal(tables.range_lps[62][q], last_row[q], "rangeTabLPS state 62");
  }

  // m and n of tables 9-12 to 9-23: tables 9-12 and 9-17 hold one column for every
  // slice type, I slices have no values for ctxIdx 11 to 59, end_of_slice_flag has none,
  // and the only other pairs of zeros are cabac_init_idc 1 at ctxIdx 179 and 193
  for (int index = 0; index < cabac_context_count; index++) {
    const std::string name = "ctxIdx " + std::to_string(index);
    if (index <= 10 || (index >= 60 && index <= 69)) {
      for (int type = 1; type < 4; type++) {
        check_equal(tables.m[type][index], tables.m[0][index], name + " m of every slice type");
        check_equal(tables.n[type][index], tables.n[0][index], name + " n of every slice type");
      }
    }
    for (int type = 0; type < 4; type++) {
      const bool undefined = index == 276 || (type == 0 && index >= 11 && index <= 59) ||
                             (type == 2 && (index == 179 || index == 193));
      const bool zero      = tables.m[type][index] == 0 && tables.n[type][index] == 0;
      check(zero == undefined, name + " init type " + std::to_string(type) + " zero pair");
    }
  }
  struct Entry {
    int index, type, m, n;
  };
  const Entry entries[] = {
      {0, 0, 20, -15},   {6, 3, -28, 127},  {11, 1, 23, 33},   {11, 2, 22, 25},
      {11, 3, 29, 16},   {60, 0, 0, 41},    {63, 2, 0, 63},    {70, 0, 0, 11},
      {73, 1, -27, 126}, {105, 0, -7, 93},  {116, 2, -78, 127}, {178, 2, 102, -94},
      {227, 0, -3, 71},  {275, 3, -10, 87}, {277, 0, -6, 93},  {398, 3, 25, 61},
  };
  for (const Entry &entry : entries) {
    const std::string name =
        "ctxIdx " + std::to_string(entry.index) + " init type " + std::to_string(entry.type);
    check_equal(tables.m[entry.type][entry.index], entry.m, name + " m");
    check_equal(tables.n[entry.type][entry.index], entry.n, name + " n");
  }

  // end_of_slice_flag starts in pStateIdx 63 with valMPS 0 (clause 9.3.1.1)
  CabacEncoder encoder(tables);
  for (int type = 0; type < 4; type++) {
    encoder.init_contexts(26, type);
    check_equal(encoder.context(276).state, 63, "ctxIdx 276 pStateIdx");
    check_equal(encoder.context(276).mps, 0, "ctxIdx 276 valMPS");
  }
}

// -----------------------------------------------------------------------------
// Arithmetic encoder, clause 9.3.4, worked by hand
// -----------------------------------------------------------------------------
void test_engine_worked() {
  const CabacTables tables = synthetic_tables(1);

  // bypass 1, 0, 1 and the terminating 1: low 510, 508 with one outstanding bit, then
  // 502 after writing 1 0; the flush shifts 1 1 1 1 1 1 0 and writes 0 and 11
  {
    BitWriter    out;
    CabacEncoder encoder(tables);
    encoder.start(out);
    encoder.encode_bypass(1);
    check_equal(encoder.low(), 510, "bypass low");
    encoder.encode_bypass(0);
    check_equal(encoder.outstanding(), 1, "bypass outstanding");
    encoder.encode_bypass(1);
    check_equal(encoder.low(), 502, "bypass low after 1 0 1");
    check_text(bit_string(out), "10", "bits after three bypass bins");
    encoder.encode_terminate(1);
    check_text(bit_string(out), "101111110011", "bypass and terminate");
    check_equal(encoder.shifts(), 10, "bypass and terminate shifts");
    check_equal(encoder.bins(), 4, "bypass and terminate bins");
  }

  // codIRangeLPS 128 on the MPS, 100 on the LPS, terminate 0, 6 on the LPS, terminate 1
  {
    BitWriter    out;
    CabacEncoder encoder(tables);
    encoder.start(out);
    encoder.encode_with_range(128, false);
    check_equal(encoder.range(), 382, "range after MPS");
    encoder.encode_with_range(100, true);
    check_equal(encoder.range(), 400, "range after LPS 100");
    check_equal(encoder.low(), 104, "low after LPS 100");
    check_text(bit_string(out), "1", "bits after LPS 100");
    encoder.encode_terminate(0);
    check_equal(encoder.range(), 398, "range after terminate 0");
    encoder.encode_with_range(6, true);
    check_equal(encoder.range(), 384, "range after LPS 6");
    check_equal(encoder.low(), 0, "low after LPS 6");
    check_text(bit_string(out), "1011111", "bits after LPS 6");
    encoder.encode_terminate(1);
    check_text(bit_string(out), "10111110101111111", "decisions and terminate");
    check_equal(encoder.shifts(), 15, "decision shifts");
  }

  // the decoder of clause 9.3.3.2 follows the same ranges
  {
    const std::vector<uint8_t> data = {0xBE, 0xBF, 0x80};
    ArithmeticDecoder          decoder(data, 0);
    check(!decoder.decode_with_range(128), "decoded MPS");
    check(decoder.decode_with_range(100), "decoded LPS 100");
    check_equal(decoder.decode_terminate(), 0, "decoded terminate 0");
    check(decoder.decode_with_range(6), "decoded LPS 6");
    check_equal(decoder.decode_terminate(), 1, "decoded terminate 1");
    check_equal(long(decoder.position()), 17, "decoder position at the stop bit");
  }

  // state transitions of clause 9.3.4.2 on a table with known entries
  {
    BitWriter    out;
    CabacEncoder encoder(tables);
    encoder.start(out);
    encoder.context(5) = CabacContext{0, 0};
    encoder.encode_decision(5, 1);
    check_equal(encoder.context(5).mps, 1, "LPS at state 0 swaps valMPS");
    check_equal(encoder.context(5).state, tables.next_state_lps[0], "transIdxLPS of state 0");
    encoder.context(6) = CabacContext{10, 1};
    encoder.encode_decision(6, 1);
    check_equal(encoder.context(6).state, tables.next_state_mps[10], "transIdxMPS of state 10");
    encoder.encode_decision(6, 0);
    check_equal(encoder.context(6).mps, 1, "LPS above state 0 keeps valMPS");
    check_equal(encoder.context(6).state, tables.next_state_lps[tables.next_state_mps[10]],
                "transIdxLPS");
    CabacContext outside{0, 1};
    encoder.encode_decision(outside, 0);
    check(outside.mps == 0 && outside.state == tables.next_state_lps[0], "caller's context state");
  }
}

// Random bins through the encoder and the decoder of clause 9.3.3.2, with an I_PCM
// style restart in the middle
void test_engine_round_trip(std::mt19937 &rng) {
  for (int seed = 0; seed < 24; seed++) {
    // the last four seeds run on the standard's tables
    const CabacTables tables = seed < 20 ? synthetic_tables(unsigned(seed + 2)) : standard_cabac_tables();
    std::vector<CabacBin> bins;
    std::uniform_int_distribution<int> kind(0, 9);
    std::uniform_int_distribution<int> context(0, 30);
    for (int k = 0; k < 3000; k++) {
      const int  choice = kind(rng);
      const int  ctx    = context(rng);
      // skewed values so that contexts move away from state 0
      const bool value  = (rng() % 8) < (ctx < 15 ? 1u : 6u);
      if (choice < 7) {
        bins.push_back({uint16_t(ctx), BinKind::DECISION, uint8_t(value)});
      } else if (choice < 9) {
        bins.push_back({0, BinKind::BYPASS, uint8_t(rng() & 1)});
      } else {
        bins.push_back({276, BinKind::TERMINATE, uint8_t(k == 1500)});
      }
    }
    bins.push_back({276, BinKind::TERMINATE, 1});

    BitWriter    out;
    CabacEncoder encoder(tables);
    encoder.init_contexts(seed + 20, 1);
    encoder.start(out);
    size_t restart_bit = 0;
    for (size_t k = 0; k < bins.size(); k++) {
      encoder.encode(bins[k]);
      if (bins[k].kind == BinKind::TERMINATE && bins[k].value && k + 1 < bins.size()) {
        while (!out.byte_aligned()) out.u(1, 0);
        out.u(8, 0xA5);
        restart_bit = out.bit_count();
        encoder.start(out);
      }
    }
    const size_t written = out.bit_count();
    while (!out.byte_aligned()) out.u(1, 0);

    CabacContext contexts[cabac_context_count];
    for (int index = 0; index < cabac_context_count; index++)
      contexts[index] = cabac_init_context(tables.m[1][index], tables.n[1][index], seed + 20);
    ArithmeticDecoder decoder(out.bytes(), 0);
    bool              same = true;
    for (size_t k = 0; k < bins.size() && same; k++) {
      int value = 0;
      switch (bins[k].kind) {
        case BinKind::DECISION: value = decoder.decode_decision(contexts[bins[k].context], tables); break;
        case BinKind::BYPASS:   value = decoder.decode_bypass(); break;
        default:                value = decoder.decode_terminate(); break;
      }
      same = value == bins[k].value;
      if (bins[k].kind == BinKind::TERMINATE && value == 1 && k + 1 < bins.size()) {
        const size_t aligned = (decoder.position() + 7) & ~size_t(7);
        check_equal(long(aligned + 8), long(restart_bit), "restart position");
        decoder = ArithmeticDecoder(out.bytes(), restart_bit);
      }
    }
    check(same, "round trip of seed " + std::to_string(seed));
    check_equal(long(decoder.position()), long(written), "decoder ends on the stop bit");
    check_equal(encoder.bins(), long(bins.size()), "bin count");
  }
}

// -----------------------------------------------------------------------------
// Checkpoint and rewind of the I_PCM check
// -----------------------------------------------------------------------------
// A discarded run of bins between a checkpoint and its restore must leave no
// trace: coding the kept bins after the restore gives the bits, states and
// counts of coding them alone.
void test_checkpoint(std::mt19937 &rng) {
  const CabacTables &tables = standard_cabac_tables();
  for (int trial = 0; trial < 40; trial++) {
    auto random_bins = [&](int count) {
      std::vector<CabacBin> bins;
      for (int k = 0; k < count; k++) {
        const int choice = int(rng() % 10);
        const int ctx    = int(rng() % 40);
        if (choice < 7) {
          bins.push_back({uint16_t(ctx), BinKind::DECISION, uint8_t((rng() % 8) < 2)});
        } else if (choice < 9) {
          bins.push_back({0, BinKind::BYPASS, uint8_t(rng() & 1)});
        } else {
          bins.push_back({276, BinKind::TERMINATE, 0});
        }
      }
      return bins;
    };
    const std::vector<CabacBin> before    = random_bins(int(rng() % 400));
    const std::vector<CabacBin> discarded = random_bins(1 + int(rng() % 3000));
    std::vector<CabacBin>       after     = random_bins(int(rng() % 400));
    after.push_back({276, BinKind::TERMINATE, 1});

    BitWriter    plain_out;
    CabacEncoder plain(tables);
    plain.init_contexts(26, 1);
    plain.start(plain_out);
    for (const CabacBin &bin : before) plain.encode(bin);
    for (const CabacBin &bin : after) plain.encode(bin);

    BitWriter    out;
    CabacEncoder coder(tables);
    coder.init_contexts(26, 1);
    coder.start(out);
    for (const CabacBin &bin : before) coder.encode(bin);
    const CabacEncoder::Checkpoint saved = coder.checkpoint();
    const size_t                   bits  = out.bit_count();
    for (const CabacBin &bin : discarded) coder.encode(bin);
    coder.restore(saved);
    out.truncate(bits);
    for (const CabacBin &bin : after) coder.encode(bin);

    const std::string name = "checkpoint trial " + std::to_string(trial);
    check(out.bytes() == plain_out.bytes() && out.bit_count() == plain_out.bit_count(), name + " bits");
    check_equal(coder.shifts(), plain.shifts(), name + " shifts");
    check_equal(coder.bins(), plain.bins(), name + " bins");
    bool states = true;
    for (int index = 0; index < cabac_context_count; index++)
      states = states && coder.context(index).state == plain.context(index).state &&
               coder.context(index).mps == plain.context(index).mps;
    check(states, name + " context states");
  }
}

// -----------------------------------------------------------------------------
// Binarization and context selection, worked by hand
// -----------------------------------------------------------------------------
CabacMacroblock empty_macroblock(MbType type, bool p_slice) {
  CabacMacroblock mb = {};
  mb.type            = type;
  mb.p_slice         = p_slice;
  return mb;
}

void test_binarization() {
  const CabacNeighbour none;

  // P_L0_16x16 without neighbours: mvd 5 (TU prefix), mvd -9 (prefix of nine ones and
  // the UEG3 suffix of 0), cbp 0
  {
    CabacMacroblock mb = empty_macroblock(MbType::P_16X16, true);
    mb.mvd_x[0]        = 5;
    mb.mvd_y[0]        = -9;
    const std::vector<CabacBin> bins = cabac_macroblock_bins(mb, none, none, false);
    check_text(bin_string(bins),
               "c11:0 c14:0 c15:0 c16:0 c40:1 c43:1 c44:1 c45:1 c46:1 c46:0 b:0 " +
                   repeat("c47:1", 1) + " c50:1 c51:1 c52:1 " + repeat("c53:1", 5) +
                   " b:0 b:0 b:0 b:0 b:1 c73:0 c74:0 c75:0 c76:0 c77:0 t:0",
               "P_L0_16x16 bins");
    check_equal(cabac_length_bound(bins), 6 * 24 + 6 + 1, "P_L0_16x16 length bound");
  }

  // P_8x8 with a left P_L0_16x16 neighbour (mvd 2, 40) and a top P_Skip: absMvdComp
  // sums across and inside the macroblock, the UEG3 suffix of 11, one luma 4x4 block
  {
    CabacNeighbour left;
    left.available = true;
    left.type      = MbType::P_16X16;
    for (int k = 0; k < 16; k++) {
      left.mvd_x[k] = 2;
      left.mvd_y[k] = 40;
    }
    CabacNeighbour top;
    top.available = true;
    top.type      = MbType::P_SKIP;

    CabacMacroblock mb = empty_macroblock(MbType::P_8X8, true);
    mb.end_of_slice    = true;
    const int mvd_x[4] = {1, 0, -20, 0};
    const int mvd_y[4] = {0, 3, 1, 0};
    for (int part = 0; part < 4; part++) {
      mb.mvd_x[part] = mvd_x[part];
      mb.mvd_y[part] = mvd_y[part];
    }
    mb.cbp_luma    = 1;
    mb.luma[0][1]  = -1;
    const std::vector<CabacBin> bins = cabac_macroblock_bins(mb, left, top, false);
    check_text(bin_string(bins),
               "c12:0 c14:0 c15:0 c16:1 c21:1 c21:1 c21:1 c21:1 "
               "c40:1 c43:0 b:0 c49:0 c40:0 c47:1 c50:1 c51:1 c52:0 b:0 "
               "c41:1 c43:1 c44:1 c45:1 " + repeat("c46:1", 5) + " b:1 b:0 b:0 b:0 b:1 b:1 b:1 "
               "c49:1 c50:0 b:0 c41:0 c48:0 "
               "c76:1 c75:0 c74:0 c76:0 c77:0 c60:0 "
               "c93:1 c134:0 c135:1 c196:1 c248:0 b:1 c94:0 c95:0 c93:0 t:1",
               "P_8x8 bins");
  }

  // I_16x16 in an I slice: mb_type 19 (prediction 2, chroma 1, luma 15), chroma mode 2,
  // mb_qp_delta -3 after a non-zero delta, the UEG0 escape of level 20, a last
  // coefficient at the end of the AC list, chroma DC contexts
  {
    CabacNeighbour left;
    left.available       = true;
    left.type            = MbType::I_4X4;
    left.chroma_mode     = 1;
    left.cbp_luma        = 1;
    left.cbp_chroma      = 1;
    left.luma_coded      = 0x0008;
    left.chroma_dc_coded = 1;

    CabacMacroblock mb = empty_macroblock(MbType::I_16X16, false);
    mb.intra16_mode    = 2;
    mb.chroma_mode     = 2;
    mb.cbp_luma        = 15;
    mb.cbp_chroma      = 1;
    mb.qp_delta        = -3;
    mb.luma_dc[0]      = 20;
    mb.luma_dc[1]      = 1;
    mb.luma_dc[2]      = -2;
    mb.luma[0][15]     = 1;
    mb.chroma_dc[0][3] = 5;
    const std::vector<CabacBin> bins = cabac_macroblock_bins(mb, left, none, true);
    std::string ac_map;
    for (int k = 120; k <= 133; k++) ac_map += " c" + std::to_string(k) + ":0";
    check_text(bin_string(bins),
               "c3:1 t:0 c6:1 c7:1 c8:0 c9:1 c10:0 c65:1 c67:1 c67:0 "
               "c61:1 c62:1 c63:1 c63:1 c63:1 c63:1 c63:0 "
               "c87:1 c105:1 c166:0 c106:1 c167:0 c107:1 c168:1 c228:1 c232:0 b:1 c227:0 b:0 "
               "c227:1 " + repeat("c233:1", 13) + " b:1 b:1 b:0 b:1 b:0 b:0 "
               "c92:1" + ac_map + " c238:0 b:0 c92:0 c91:0 c89:0 c91:0 c91:0 " +
                   repeat("c89:0", 10) +
                   " c100:1 c149:0 c150:0 c151:0 c258:1 c262:1 c262:1 c262:1 c262:0 b:0 c99:0 t:0",
               "I_16x16 bins");

    const CabacNeighbour state = cabac_neighbour(mb);
    check(state.luma_dc_coded, "I_16x16 DC coded_block_flag");
    check_equal(state.luma_coded, 1, "I_16x16 AC coded_block_flags");
    check_equal(state.chroma_dc_coded, 1, "chroma DC coded_block_flags");
    check_equal(state.cbp_luma, 15, "I_16x16 luma pattern");
  }

  // I_NxN in a P slice: prediction mode flags and rem_intra4x4_pred_mode least
  // significant bit first, chroma pattern 2 and chroma AC contexts
  {
    CabacMacroblock mb = empty_macroblock(MbType::I_4X4, true);
    for (int k = 0; k < 16; k++) {
      mb.intra4_modes[k]     = 2;
      mb.intra4_predicted[k] = 2;
    }
    mb.intra4_modes[1]        = 0;
    mb.intra4_modes[4]        = 8;
    mb.intra4_modes[5]        = 3;
    mb.intra4_predicted[5]    = 5;
    mb.cbp_chroma             = 2;
    mb.qp_delta               = 1;
    mb.chroma_ac[0][0][1]     = -1;
    const std::vector<CabacBin> bins = cabac_macroblock_bins(mb, none, none, false);
    check_text(bin_string(bins),
               "c11:0 c14:1 c17:0 c68:1 c68:0 c69:0 c69:0 c69:0 c68:0 c69:1 c69:1 c69:1 "
               "c68:0 c69:1 c69:1 c69:0 " + repeat("c68:1", 12) +
                   " c64:0 c73:0 c74:0 c75:0 c76:0 c77:1 c81:1 c60:1 c62:0 c100:0 c100:0 "
                   "c104:1 c152:1 c213:1 c267:0 b:1 c104:0 c104:0 c101:0 c104:0 c103:0 c102:0 "
                   "c101:0 t:0",
               "I_NxN bins");
  }

  // I_16x16 in a P slice (mb_type suffix at ctxIdxOffset 17), chroma mode 3 at cMax
  {
    CabacMacroblock mb = empty_macroblock(MbType::I_16X16, true);
    mb.intra16_mode    = 3;
    mb.chroma_mode     = 3;
    check_text(bin_string(cabac_macroblock_bins(mb, none, none, false)),
               "c11:0 c14:1 c17:1 t:0 c18:0 c19:0 c20:1 c20:1 c64:1 c67:1 c67:1 c60:0 c88:0 t:0",
               "I_16x16 in a P slice");
  }

  // P_L0_L0_16x8 between an I_PCM left and an I_16x16 top neighbour: coded_block_pattern
  // and coded_block_flag take I_PCM as coded, luma bins inside the macroblock
  {
    CabacNeighbour left;
    left.available = true;
    left.type      = MbType::I_PCM;
    CabacNeighbour top;
    top.available       = true;
    top.type            = MbType::I_16X16;
    top.cbp_luma        = 15;
    top.cbp_chroma      = 2;
    top.luma_coded      = 0xFFFF;
    top.chroma_dc_coded = 3;

    CabacMacroblock mb = empty_macroblock(MbType::P_16X8, true);
    mb.cbp_luma        = 10;
    mb.cbp_chroma      = 1;
    mb.luma[2][0]      = 2;
    mb.chroma_dc[0][1] = -1;
    check_text(bin_string(cabac_macroblock_bins(mb, left, top, false)),
               "c13:0 c14:0 c15:1 c17:1 c40:0 c47:0 c40:0 c47:0 c73:0 c74:1 c75:0 c74:1 c80:1 "
               "c84:0 c60:0 c95:1 c134:1 c195:1 c248:1 c252:0 b:0 c96:0 c95:0 " +
                   repeat("c93:0", 5) + " c100:1 c149:0 c150:1 c211:1 c258:0 b:1 c100:0 t:0",
               "P_L0_L0_16x8 bins");

    CabacMacroblock tall = empty_macroblock(MbType::P_8X16, true);
    check_text(bin_string(cabac_macroblock_bins(tall, none, none, false)),
               "c11:0 c14:0 c15:1 c17:0 c40:0 c47:0 c40:0 c47:0 c73:0 c74:0 c75:0 c76:0 c77:0 t:0",
               "P_L0_L0_8x16 bins");
  }

  // I_PCM and P_Skip, with the neighbour increments of mb_type and mb_skip_flag
  {
    CabacNeighbour intra16;
    intra16.available = true;
    intra16.type      = MbType::I_16X16;
    const std::vector<CabacBin> pcm =
        cabac_macroblock_bins(empty_macroblock(MbType::I_PCM, false), intra16, none, false);
    check_text(bin_string(pcm), "c4:1 t:1 t:0", "I_PCM bins");
    check_equal(cabac_length_bound(pcm), 6 + 10 + 1, "I_PCM length bound");

    CabacNeighbour coded;
    coded.available = true;
    coded.type      = MbType::P_16X16;
    CabacMacroblock skip = empty_macroblock(MbType::P_SKIP, true);
    skip.end_of_slice    = true;
    check_text(bin_string(cabac_macroblock_bins(skip, coded, coded, false)), "c13:1 t:1",
               "P_Skip bins");
  }
}

void test_zero_words() {
  check_equal(cabac_zero_words(10000, 4, 100), 268, "zero words, 25648 over the bound");
  check_equal(cabac_zero_words(1000, 1, 100), 0, "zero words under the bound");
  // one macroblock and 96 bytes allow 1120 bins
  check_equal(cabac_zero_words(1120, 1, 96), 0, "zero words at the bound");
  check_equal(cabac_zero_words(1152, 1, 96), 1, "zero words for an excess of 96");
  check_equal(cabac_zero_words(1153, 1, 96), 2, "zero words for an excess of 99");
}

// -----------------------------------------------------------------------------
// Slice data parser
// -----------------------------------------------------------------------------
// Parses CABAC slice data as a decoder does (clauses 7.3.4, 7.3.5 and 9.3.3), with its
// own neighbour bookkeeping, so that the frame coder's stream is read back bin by bin.
struct ParsedMb {
  MbType  type        = MbType::P_SKIP;
  int     cbp_luma    = 0;
  int     cbp_chroma  = 0;
  int     chroma_mode = 0;
  int     intra16_mode = 0;
  int     qp          = 0;
  bool    has_delta   = false;
  int     qp_delta    = 0;
  int     mvd[16][2]  = {};  // absolute, per 4x4 block
  bool    dc_flag     = false;
  bool    luma_flag[16]      = {};
  bool    chroma_dc_flag[2]  = {};
  bool    chroma_ac_flag[2][4] = {};
  uint8_t pcm[384]    = {};
};

class SliceParser {
 public:
  SliceParser(const std::vector<uint8_t> &rbsp, size_t start, const CabacTables &tables,
              int width_mbs, int height_mbs, bool p_slice, int slice_qp)
      : rbsp_(rbsp), tables_(tables), decoder_(rbsp, start), width_(width_mbs),
        height_(height_mbs), p_slice_(p_slice), qp_(slice_qp), mbs_(size_t(width_mbs) * height_mbs) {
    for (int index = 0; index < cabac_context_count; index++)
      contexts_[index] = cabac_init_context(tables.m[p_slice ? 1 : 0][index],
                                            tables.n[p_slice ? 1 : 0][index], slice_qp);
  }

  // Returns an empty string or the first problem.
  std::string parse() {
    for (current_ = 0; current_ < int(mbs_.size()); current_++) {
      macroblock();
      const int end = terminate();
      if (end != (current_ + 1 == int(mbs_.size())))
        return "end_of_slice_flag " + std::to_string(end) + " at macroblock " + std::to_string(current_);
      if (!problem_.empty()) return problem_;
    }
    return problem_;
  }

  const std::vector<ParsedMb> &macroblocks() const { return mbs_; }
  size_t                       position() const { return decoder_.position(); }
  long                         bins() const { return bins_; }

 private:
  int decision(int context) {
    bins_++;
    return decoder_.decode_decision(contexts_[context], tables_);
  }
  int bypass() {
    bins_++;
    return decoder_.decode_bypass();
  }
  int terminate() {
    bins_++;
    return decoder_.decode_terminate();
  }

  const ParsedMb *left() const { return current_ % width_ > 0 ? &mbs_[current_ - 1] : nullptr; }
  const ParsedMb *top() const { return current_ >= width_ ? &mbs_[current_ - width_] : nullptr; }
  static bool intra(MbType type) { return type == MbType::I_16X16 || type == MbType::I_4X4 || type == MbType::I_PCM; }

  void macroblock();
  void mb_type(ParsedMb &mb);
  int  chroma_mode();
  int  vector_difference(int offset, int sum);
  void coded_block_pattern(ParsedMb &mb);
  int  qp_delta();
  bool block(int category, int count, int flag_increment);
  int  flag_increment_luma(const ParsedMb &mb, int x, int y) const;
  int  flag_increment_chroma(const ParsedMb &mb, int component, int x, int y, bool dc) const;

  const std::vector<uint8_t> &rbsp_;
  const CabacTables          &tables_;
  ArithmeticDecoder           decoder_;
  CabacContext                contexts_[cabac_context_count];
  int                         width_;
  int                         height_;
  bool                        p_slice_;
  int                         qp_;
  bool                        previous_delta_ = false;
  int                         current_        = 0;
  long                        bins_           = 0;
  std::vector<ParsedMb>       mbs_;
  std::string                 problem_;
};

void SliceParser::mb_type(ParsedMb &mb) {
  const ParsedMb *a = left();
  const ParsedMb *b = top();
  int  offset       = 17;
  if (p_slice_) {
    if (decision(14) == 0) {
      if (decision(15) == 0) {
        mb.type = decision(16) ? MbType::P_8X8 : MbType::P_16X16;
      } else {
        mb.type = decision(17) ? MbType::P_16X8 : MbType::P_8X16;
      }
      return;
    }
    if (decision(17) == 0) {
      mb.type = MbType::I_4X4;
      return;
    }
  } else {
    offset = 3;
    const int inc = (a && a->type != MbType::I_4X4) + (b && b->type != MbType::I_4X4);
    if (decision(3 + inc) == 0) {
      mb.type = MbType::I_4X4;
      return;
    }
  }
  if (terminate()) {
    mb.type = MbType::I_PCM;
    return;
  }
  mb.type           = MbType::I_16X16;
  const bool p      = p_slice_;
  mb.cbp_luma       = decision(offset + (p ? 1 : 3)) ? 15 : 0;
  mb.cbp_chroma     = decision(offset + (p ? 2 : 4));
  if (mb.cbp_chroma) mb.cbp_chroma += decision(offset + (p ? 2 : 5));
  const int high    = decision(offset + (p ? 3 : 6));
  const int low     = decision(offset + (p ? 3 : 7));
  mb.intra16_mode   = 2 * high + low;
}

int SliceParser::chroma_mode() {
  auto condition = [](const ParsedMb *n) {
    return n && (n->type == MbType::I_16X16 || n->type == MbType::I_4X4) && n->chroma_mode != 0;
  };
  int mode = 0;
  if (decision(64 + condition(left()) + condition(top()))) {
    mode = 1;
    while (mode < 3 && decision(67)) mode++;
  }
  return mode;
}

int SliceParser::vector_difference(int offset, int sum) {
  int prefix = 0;
  while (prefix < 9) {
    const int increment = prefix == 0 ? (sum < 3 ? 0 : (sum <= 32 ? 1 : 2)) : (prefix < 4 ? prefix + 2 : 6);
    if (!decision(offset + increment)) break;
    prefix++;
  }
  int magnitude = prefix;
  if (prefix == 9) {
    int k = 3;
    while (bypass()) {
      magnitude += 1 << k;
      k++;
    }
    while (k-- > 0) magnitude += bypass() << k;
  }
  if (magnitude != 0 && bypass()) return -magnitude;
  return magnitude;
}

void SliceParser::coded_block_pattern(ParsedMb &mb) {
  const ParsedMb *a = left();
  const ParsedMb *b = top();
  auto outer = [](const ParsedMb *n, int bit) {
    if (!n || n->type == MbType::I_PCM) return 0;
    if (n->type == MbType::P_SKIP) return 1;
    return ((n->cbp_luma >> bit) & 1) ? 0 : 1;
  };
  mb.cbp_luma = 0;
  for (int block = 0; block < 4; block++) {
    const int ca = (block & 1) ? !((mb.cbp_luma >> (block - 1)) & 1) : outer(a, block + 1);
    const int cb = (block >> 1) ? !((mb.cbp_luma >> (block - 2)) & 1) : outer(b, block + 2);
    mb.cbp_luma |= decision(73 + ca + 2 * cb) << block;
  }
  auto chroma = [](const ParsedMb *n, int level) {
    if (!n || n->type == MbType::P_SKIP) return 0;
    if (n->type == MbType::I_PCM) return 1;
    return int(n->cbp_chroma >= level);
  };
  mb.cbp_chroma = 0;
  if (decision(77 + chroma(a, 1) + 2 * chroma(b, 1))) {
    mb.cbp_chroma = 1 + decision(81 + chroma(a, 2) + 2 * chroma(b, 2));
  }
}

int SliceParser::qp_delta() {
  int mapped = 0;
  while (decision(60 + (mapped == 0 ? previous_delta_ : (mapped == 1 ? 2 : 3)))) mapped++;
  return (mapped & 1) ? (mapped + 1) / 2 : -(mapped / 2);
}

// condTermFlagA + 2 condTermFlagB of a luma 4x4 block at (x, y)
int SliceParser::flag_increment_luma(const ParsedMb &mb, int x, int y) const {
  const bool own_intra = intra(mb.type);
  auto term = [own_intra](const ParsedMb *n, int bx, int by) {
    if (!n) return int(own_intra);
    if (n->type == MbType::I_PCM) return 1;
    return int(n->luma_flag[4 * by + bx]);
  };
  const int a = x > 0 ? mb.luma_flag[4 * y + x - 1] : term(left(), 3, y);
  const int b = y > 0 ? mb.luma_flag[4 * (y - 1) + x] : term(top(), x, 3);
  return a + 2 * b;
}

int SliceParser::flag_increment_chroma(const ParsedMb &mb, int component, int x, int y, bool dc) const {
  const bool own_intra = intra(mb.type);
  auto term = [own_intra, component, dc](const ParsedMb *n, int bx, int by) {
    if (!n) return int(own_intra);
    if (n->type == MbType::I_PCM) return 1;
    return int(dc ? n->chroma_dc_flag[component] : n->chroma_ac_flag[component][2 * by + bx]);
  };
  if (dc) return term(left(), 0, 0) + 2 * term(top(), 0, 0);
  const int a = x > 0 ? mb.chroma_ac_flag[component][2 * y] : term(left(), 1, y);
  const int b = y > 0 ? mb.chroma_ac_flag[component][x] : term(top(), x, 1);
  return a + 2 * b;
}

// One residual block of ctxBlockCat category; returns coded_block_flag
bool SliceParser::block(int category, int count, int flag_increment) {
  static const int flag_base[5]  = {85, 89, 93, 97, 101};
  static const int map_base[5]   = {105, 120, 134, 149, 152};
  static const int last_base[5]  = {166, 181, 195, 210, 213};
  static const int level_base[5] = {227, 237, 247, 257, 266};
  if (!decision(flag_base[category] + flag_increment)) return false;
  bool significant[16] = {};
  int  coded           = count - 1;
  for (int index = 0; index < count - 1; index++) {
    const int increment = category == 3 ? std::min(index, 2) : index;
    significant[index]  = decision(map_base[category] + increment);
    if (significant[index] && decision(last_base[category] + increment)) {
      coded = index;
      break;
    }
  }
  significant[coded] = true;
  int ones    = 0;
  int greater = 0;
  for (int index = coded; index >= 0; index--) {
    if (!significant[index]) continue;
    int value = 0;
    if (decision(level_base[category] + (greater ? 0 : std::min(4, 1 + ones)))) {
      value = 1;
      const int increment = 5 + std::min(category == 3 ? 3 : 4, greater);
      while (value < 14 && decision(level_base[category] + increment)) value++;
      if (value == 14) {
        int k = 0;
        while (bypass()) {
          value += 1 << k;
          k++;
        }
        while (k-- > 0) value += bypass() << k;
      }
    }
    bypass();
    if (value == 0) {
      ones++;
    } else {
      greater++;
    }
  }
  return true;
}

void SliceParser::macroblock() {
  ParsedMb &mb = mbs_[size_t(current_)];
  mb.qp        = qp_;
  if (p_slice_) {
    const ParsedMb *a = left();
    const ParsedMb *b = top();
    const int inc = (a && a->type != MbType::P_SKIP) + (b && b->type != MbType::P_SKIP);
    if (decision(11 + inc)) {
      mb.type         = MbType::P_SKIP;
      previous_delta_ = false;
      return;
    }
  }
  mb_type(mb);

  if (mb.type == MbType::I_PCM) {
    size_t position = decoder_.position();
    while (position & 7) {
      if (decoder_.read(1) != 0 && problem_.empty()) problem_ = "pcm_alignment_zero_bit is 1";
      position++;
    }
    for (auto &sample : mb.pcm) sample = uint8_t(decoder_.read(8));
    decoder_        = ArithmeticDecoder(rbsp_, decoder_.position());
    previous_delta_ = false;
    return;
  }

  const bool intra16 = mb.type == MbType::I_16X16;
  if (mb.type == MbType::P_8X8)
    for (int part = 0; part < 4; part++)
      if (!decision(21) && problem_.empty()) problem_ = "sub_mb_type other than P_L0_8x8";
  if (mb.type == MbType::I_4X4) {
    for (int block = 0; block < 16; block++)
      if (!decision(68))
        for (int bit = 0; bit < 3; bit++) decision(69);
  }
  if (intra(mb.type)) {
    mb.chroma_mode = chroma_mode();
  } else {
    struct Part {
      int x, y, width, height;
    };
    static const Part layouts[4][4] = {{{0, 0, 4, 4}},
                                       {{0, 0, 4, 2}, {0, 2, 4, 2}},
                                       {{0, 0, 2, 4}, {2, 0, 2, 4}},
                                       {{0, 0, 2, 2}, {2, 0, 2, 2}, {0, 2, 2, 2}, {2, 2, 2, 2}}};
    const int layout = mb.type == MbType::P_16X8 ? 1 : (mb.type == MbType::P_8X16 ? 2 : (mb.type == MbType::P_8X8 ? 3 : 0));
    const int count  = layout == 0 ? 1 : (layout == 3 ? 4 : 2);
    for (int index = 0; index < count; index++) {
      const Part &part = layouts[layout][index];
      int value[2];
      for (int component = 0; component < 2; component++) {
        int sum = 0;
        if (part.x > 0) {
          sum += mb.mvd[4 * part.y + part.x - 1][component];
        } else if (left()) {
          sum += left()->mvd[4 * part.y + 3][component];
        }
        if (part.y > 0) {
          sum += mb.mvd[4 * (part.y - 1) + part.x][component];
        } else if (top()) {
          sum += top()->mvd[12 + part.x][component];
        }
        value[component] = vector_difference(component == 0 ? 40 : 47, sum);
      }
      for (int y = part.y; y < part.y + part.height; y++)
        for (int x = part.x; x < part.x + part.width; x++)
          for (int component = 0; component < 2; component++)
            mb.mvd[4 * y + x][component] = std::abs(value[component]);
    }
  }
  if (!intra16) coded_block_pattern(mb);

  if (!intra16 && mb.cbp_luma == 0 && mb.cbp_chroma == 0) {
    previous_delta_ = false;
    return;
  }
  mb.has_delta    = true;
  mb.qp_delta     = qp_delta();
  previous_delta_ = mb.qp_delta != 0;
  qp_             = (qp_ + mb.qp_delta + 52) % 52;
  mb.qp           = qp_;

  // residual in the order of clause 7.3.5.3
  static const int column[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
  static const int row[16]    = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};
  if (intra16) {
    auto term = [](const ParsedMb *n) {
      if (!n || n->type == MbType::I_PCM) return 1;
      return int(n->type == MbType::I_16X16 && n->dc_flag);
    };
    mb.dc_flag = block(0, 16, term(left()) + 2 * term(top()));
  }
  for (int index = 0; index < 16; index++) {
    if (((mb.cbp_luma >> (index >> 2)) & 1) == 0) continue;
    const int x = column[index];
    const int y = row[index];
    mb.luma_flag[4 * y + x] = block(intra16 ? 1 : 2, intra16 ? 15 : 16, flag_increment_luma(mb, x, y));
  }
  if (mb.cbp_chroma != 0)
    for (int component = 0; component < 2; component++)
      mb.chroma_dc_flag[component] =
          block(3, 4, flag_increment_chroma(mb, component, 0, 0, true));
  if (mb.cbp_chroma == 2)
    for (int component = 0; component < 2; component++)
      for (int index = 0; index < 4; index++)
        mb.chroma_ac_flag[component][index] =
            block(4, 15, flag_increment_chroma(mb, component, index & 1, index >> 1, false));
}

// -----------------------------------------------------------------------------
// Frame coder streams read back
// -----------------------------------------------------------------------------
struct Reader {
  const std::vector<uint8_t> &data;
  size_t                      position = 0;
  uint32_t bit() {
    const size_t byte = position >> 3;
    const int    value = byte < data.size() ? (data[byte] >> (7 - (position & 7))) & 1 : 0;
    position++;
    return uint32_t(value);
  }
  uint32_t u(int bits) {
    uint32_t value = 0;
    for (int k = 0; k < bits; k++) value = (value << 1) | bit();
    return value;
  }
  uint32_t ue() {
    int zeros = 0;
    while (bit() == 0) zeros++;
    return (1u << zeros) - 1 + u(zeros);
  }
  int32_t se() {
    const uint32_t code = ue();
    return (code & 1) ? int32_t((code + 1) / 2) : -int32_t(code / 2);
  }
};

// NAL units of an access unit as (type, payload after emulation prevention is undone)
std::vector<std::pair<int, std::vector<uint8_t>>> nal_units(const std::vector<uint8_t> &bytes,
                                                             std::vector<size_t> &sizes) {
  std::vector<std::pair<int, std::vector<uint8_t>>> units;
  std::vector<size_t>                               starts;
  for (size_t k = 0; k + 3 < bytes.size(); k++)
    if (bytes[k] == 0 && bytes[k + 1] == 0 && bytes[k + 2] == 0 && bytes[k + 3] == 1) starts.push_back(k + 4);
  for (size_t u = 0; u < starts.size(); u++) {
    const size_t end = u + 1 < starts.size() ? starts[u + 1] - 4 : bytes.size();
    sizes.push_back(end - starts[u]);
    std::vector<uint8_t> payload;
    int zeros = 0;
    for (size_t k = starts[u] + 1; k < end; k++) {
      if (zeros >= 2 && bytes[k] == 3) {
        zeros = 0;
        continue;
      }
      payload.push_back(bytes[k]);
      zeros = bytes[k] == 0 ? zeros + 1 : 0;
    }
    units.push_back({bytes[starts[u]] & 31, payload});
  }
  return units;
}

std::string read_back(const FrameResult &result, const JobConfig &job, const CabacTables &tables,
                      int &pcm_count, int &skip_count) {
  std::vector<size_t> sizes;
  const auto units = nal_units(result.bytes, sizes);
  size_t slice_unit = units.size();
  for (size_t u = 0; u < units.size(); u++)
    if (units[u].first == 1 || units[u].first == 5) slice_unit = u;
  if (slice_unit == units.size()) return "no slice NAL unit";
  const std::vector<uint8_t> &rbsp = units[slice_unit].second;

  // slice header of section 3.4
  Reader header{rbsp};
  const bool idr = units[slice_unit].first == 5;
  header.ue();
  const bool p_slice = header.ue() == 5;
  header.ue();
  header.u(4);
  if (idr) header.ue();
  if (p_slice) header.u(2);
  header.u(idr ? 2 : 1);
  if (p_slice && header.ue() != 0) return "cabac_init_idc is not 0";
  const int slice_qp = 26 + header.se();
  if (header.ue() != 1) {
    header.se();
    header.se();
  }
  while (header.position & 7)
    if (header.bit() != 1) return "cabac_alignment_one_bit is 0";

  const int   width_mbs  = (job.width + 15) / 16;
  const int   height_mbs = (job.height + 15) / 16;
  SliceParser parser(rbsp, header.position, tables, width_mbs, height_mbs, p_slice, slice_qp);
  const std::string problem = parser.parse();
  if (!problem.empty()) return problem;
  if (parser.bins() != result.cabac_bins)
    return "read " + std::to_string(parser.bins()) + " bins, the model counts " +
           std::to_string(result.cabac_bins);

  // rbsp_stop_one_bit was the last bit read, then alignment and the cabac_zero_words
  size_t position = parser.position();
  if (((rbsp[(position - 1) >> 3] >> (7 - ((position - 1) & 7))) & 1) != 1) return "stop bit is 0";
  const size_t data_end = (position + 7) / 8;
  for (size_t k = position; k < 8 * data_end; k++)
    if ((rbsp[k >> 3] >> (7 - (k & 7))) & 1) return "alignment bit is 1";
  const size_t words = (rbsp.size() - data_end) / 2;
  if (rbsp.size() != data_end + 2 * words || long(words) != result.cabac_zero_words)
    return "cabac_zero_words do not match";
  for (size_t k = data_end; k < rbsp.size(); k++)
    if (rbsp[k] != 0) return "cabac_zero_word is not 0";
  const int64_t nal_bytes = int64_t(sizes[slice_unit]);
  if (3 * result.cabac_bins > 32 * nal_bytes + 288 * int64_t(width_mbs) * height_mbs)
    return "bin count limit exceeded";
  const bool fits_with_fewer =
      3 * result.cabac_bins <= 32 * (nal_bytes - 3) + 288 * int64_t(width_mbs) * height_mbs;
  if (words > 0 && fits_with_fewer) return "one cabac_zero_word too many";

  // macroblock syntax against the model's records
  for (size_t n = 0; n < result.macroblocks.size(); n++) {
    const MbRecord &record = result.macroblocks[n];
    const ParsedMb &mb     = parser.macroblocks()[n];
    const std::string at   = " at macroblock " + std::to_string(n);
    if (mb.type != record.type) return "type" + at;
    if (mb.type == MbType::P_SKIP) {
      skip_count++;
      continue;
    }
    // exact check: only a flagged macroblock whose shifts pass the capped limit is I_PCM
    const int limit = cabac_ipcm_limit(job.ipcm_limit);
    if (record.ipcm_flagged != (record.syntax_bits > limit)) return "I_PCM flag" + at;
    if (record.ipcm_rewound != (record.ipcm_flagged && record.ipcm_shifts > limit)) return "I_PCM verdict" + at;
    if ((mb.type == MbType::I_PCM) != record.ipcm_rewound) return "I_PCM without a rewind" + at;
    if (record.ipcm_flagged && record.ipcm_shifts > record.syntax_bits) return "shifts above the bound" + at;
    if (mb.type == MbType::I_PCM) {
      pcm_count++;
      const int mb_x = int(n) % width_mbs;
      const int mb_y = int(n) / width_mbs;
      for (int k = 0; k < 256; k++) {
        if (mb.pcm[k] != result.unfiltered.y(16 * mb_x + (k & 15), 16 * mb_y + (k >> 4)))
          return "pcm_sample_luma" + at;
      }
      continue;
    }
    if (mb.cbp_luma != record.cbp_luma || mb.cbp_chroma != record.cbp_chroma) return "coded_block_pattern" + at;
    if (mb.qp != record.qp) return "QP_Y" + at;
    if (mb.type == MbType::I_16X16 && mb.intra16_mode != record.intra16_mode) return "intra 16x16 mode" + at;
    if ((mb.type == MbType::I_16X16 || mb.type == MbType::I_4X4) && mb.chroma_mode != record.chroma_mode)
      return "intra_chroma_pred_mode" + at;
  }
  return std::string();
}

void fill_source(Picture &picture, int pattern, int frame, bool still, std::mt19937 &rng) {
  for (int y = 0; y < picture.height; y++) {
    for (int x = 0; x < picture.width; x++) {
      int value = 0;
      switch (pattern) {
        case 0:  value = int(rng() & 255); break;
        case 1:  value = 128 + int(60 * std::sin(0.21 * (x - 2 * frame)) * std::cos(0.17 * (y + frame))); break;
        default: value = (x < picture.width / 2) ? 90 : int((x * 7 + y * 3 + (rng() % 5)) & 255); break;
      }
      picture.y(x, y) = uint8_t(value < 0 ? 0 : (value > 255 ? 255 : value));
    }
  }
  for (int y = 0; y < picture.height / 2; y++) {
    for (int x = 0; x < picture.width / 2; x++) {
      const int noise    = pattern == 0 ? int(rng() & 255) : (still ? 0 : int(rng() % 3));
      picture.c(0, x, y) = uint8_t(pattern == 0 ? noise : 128 + ((x + frame) & 15) + noise);
      picture.c(1, x, y) = uint8_t(pattern == 0 ? 255 - noise : 100 + ((y - frame) & 7));
    }
  }
}

void test_frames(std::mt19937 &rng) {
  const CabacTables  tables   = synthetic_tables(99);
  const CabacTables &standard = standard_cabac_tables();
  struct Case {
    const char        *name;
    int                width;
    int                height;
    int                pattern;
    int                qp;
    bool               intra4x4;
    bool               still;
    const CabacTables *tables;
    bool               cbr = false;
  };
  const Case cases[] = {
      {"noise_qp0", 48, 32, 0, 0, false, false, &tables},
      {"texture_qp26", 80, 48, 1, 26, true, false, &tables},
      {"texture_qp51", 64, 48, 1, 51, false, false, &tables},
      {"half_qp10", 66, 50, 2, 10, true, false, &tables},
      {"still_qp26", 64, 32, 1, 26, false, true, &tables},
      {"noise_qp0_i4", 32, 32, 0, 0, true, false, &tables},
      {"dense_qp0", 128, 64, 3, 0, false, false, &tables},
      {"cbr_forced", 96, 64, 2, 20, true, false, &tables, true},
      {"std_noise_qp0", 48, 32, 0, 0, false, false, &standard},
      {"std_texture_qp26", 80, 48, 1, 26, true, false, &standard},
      {"std_dense_qp0", 128, 64, 3, 0, false, false, &standard},
  };
  int pcm_total       = 0;
  int skip_total      = 0;
  int zero_word_total = 0;
  for (const Case &c : cases) {
    BuildOptions options;
    options.cabac_tables    = c.tables;
    options.intra4x4_search = c.intra4x4;
    JobConfig job;
    job.width        = c.width;
    job.height       = c.height;
    job.entropy_mode = 1;
    job.qp_i         = c.qp;
    job.qp_p         = c.qp;
    if (c.cbr) {
      job.rc_mode        = 1;
      job.frame_rate     = 30;
      job.rc_bitrate     = 60000;
      job.rc_cpb_size    = 3000;
      job.refresh_enable = true;
    }
    Encoder encoder(options);
    int     forced       = 0;
    int     forced_intra = 0;
    Picture reference;
    for (int frame = 0; frame < 3; frame++) {
      Picture source;
      source.allocate(c.width, c.height, c.width);
      fill_source(source, c.pattern, c.still ? 0 : frame, c.still, rng);
      if (c.pattern == 3) {
        // the same residual in every 4x4 block, all sixteen levels non-zero at QP 0, so
        // that the bins repeat, cost little and pass the limit of clause 7.4.2.10
        static const int tile[16] = {-1, -1, 0, -1, -1, 0, -3, -3, 2, -3, -2, 5, -2, 1, -2, 5};
        job.ipcm_limit = 65535;
        for (int y = 0; y < c.height && frame > 0; y++)
          for (int x = 0; x < c.width; x++)
            source.y(x, y) = uint8_t(std::clamp(reference.y(x, y) + tile[4 * (y & 3) + (x & 3)], 0, 255));
        for (int y = 0; y < c.height / 2 && frame > 0; y++)
          for (int x = 0; x < c.width / 2; x++)
            for (int component = 0; component < 2; component++)
              source.c(component, x, y) = uint8_t(
                  std::clamp(reference.c(component, x, y) + tile[4 * (x & 3) + (y & 3)], 0, 255));
      }
      FrameResult result;
      try {
        result = encoder.encode(job, source, frame == 0 ? nullptr : &reference);
      } catch (const std::exception &error) {
        check(false, std::string(c.name) + ": " + error.what());
        break;
      }
      const int         pcm_before  = pcm_total;
      const int         skip_before = skip_total;
      const std::string problem     = read_back(result, job, *c.tables, pcm_total, skip_total);
      check(problem.empty(), std::string(c.name) + " frame " + std::to_string(frame) + ": " + problem);
      std::printf("  %-14s frame %d: %zu bytes, %ld bins, %d zero words, I_PCM %d, P_Skip %d\n", c.name,
                  frame, result.bytes.size(), long(result.cabac_bins), result.cabac_zero_words,
                  pcm_total - pcm_before, skip_total - skip_before);
      zero_word_total += result.cabac_zero_words;
      int qp_pred = result.qp;
      for (const MbRecord &record : result.macroblocks) {
        forced += record.forced;
        if (record.forced)
          check(record.type == MbType::I_16X16 || record.type == MbType::P_SKIP,
                std::string(c.name) + ": a forced macroblock is neither I_16x16 nor P_Skip");
        if (record.forced && record.type == MbType::I_16X16) {
          forced_intra++;
          check(record.cbp_luma == 0 && record.cbp_chroma == 0 && record.largest_level == 0,
                std::string(c.name) + ": a forced intra macroblock has a level");
          check(record.qp == qp_pred,
                std::string(c.name) + ": a forced intra macroblock has a QP_Y other than QP_Y,PRED");
          check(record.syntax_bits <= 96,
                std::string(c.name) + ": a forced intra macroblock bounds more than its 96 reserved bits");
        }
        qp_pred = record.qp;
      }
      reference = std::move(result.recon);
    }
    if (c.cbr) check(forced > 0, std::string(c.name) + ": no macroblock forced");
    if (c.cbr) check(forced_intra > 0, std::string(c.name) + ": no intra macroblock forced");
  }
  check(pcm_total > 0, "no I_PCM macroblock read back");
  check(skip_total > 0, "no P_Skip macroblock read back");
  check(zero_word_total > 0, "no cabac_zero_word written");
}

// -----------------------------------------------------------------------------
// C entry points against the classes
// -----------------------------------------------------------------------------
std::vector<int> pack_record(const CabacMacroblock &mb) {
  std::vector<int> words(cabac_record_words, 0);
  words[cabac_word_type]         = int(mb.type);
  words[cabac_word_p_slice]      = mb.p_slice;
  words[cabac_word_end_of_slice] = mb.end_of_slice;
  words[cabac_word_intra16_mode] = mb.intra16_mode;
  words[cabac_word_chroma_mode]  = mb.chroma_mode;
  words[cabac_word_cbp_luma]     = mb.cbp_luma;
  words[cabac_word_cbp_chroma]   = mb.cbp_chroma;
  words[cabac_word_qp_delta]     = mb.qp_delta;
  for (int part = 0; part < 4; part++) {
    words[cabac_word_mvd_x + part] = mb.mvd_x[part];
    words[cabac_word_mvd_y + part] = mb.mvd_y[part];
  }
  for (int k = 0; k < 16; k++) {
    words[cabac_word_intra4_modes + k]     = mb.intra4_modes[k];
    words[cabac_word_intra4_predicted + k] = mb.intra4_predicted[k];
    words[cabac_word_luma_dc + k]          = mb.luma_dc[k];
    for (int scan = 0; scan < 16; scan++) words[cabac_word_luma + 16 * k + scan] = mb.luma[k][scan];
  }
  for (int component = 0; component < 2; component++) {
    for (int k = 0; k < 4; k++) {
      words[cabac_word_chroma_dc + 4 * component + k] = mb.chroma_dc[component][k];
      for (int scan = 0; scan < 16; scan++)
        words[cabac_word_chroma_ac + 64 * component + 16 * k + scan] = mb.chroma_ac[component][k][scan];
    }
  }
  return words;
}

CabacMacroblock random_macroblock(std::mt19937 &rng, bool p_slice) {
  static const MbType p_types[] = {MbType::P_SKIP, MbType::P_16X16, MbType::P_16X8, MbType::P_8X16,
                                   MbType::P_8X8,  MbType::I_16X16, MbType::I_4X4,  MbType::I_PCM};
  CabacMacroblock mb = empty_macroblock(p_types[rng() % (p_slice ? 8 : 3) + (p_slice ? 0 : 5)], p_slice);
  auto level = [&rng]() {
    const int pick = int(rng() % 16);
    return pick < 9 ? 0 : (pick < 14 ? int(rng() % 5) - 2 : int(rng() % 401) - 200);
  };
  mb.end_of_slice = rng() % 8 == 0;
  mb.intra16_mode = int(rng() % 4);
  mb.chroma_mode  = int(rng() % 4);
  mb.cbp_luma     = int(rng() % 16);
  mb.cbp_chroma   = int(rng() % 3);
  if (mb.type == MbType::I_16X16) mb.cbp_luma = rng() % 2 ? 15 : 0;
  mb.qp_delta = int(rng() % 11) - 5;
  for (int part = 0; part < 4; part++) {
    mb.mvd_x[part] = int(rng() % 81) - 40;
    mb.mvd_y[part] = int(rng() % 21) - 10;
  }
  for (int k = 0; k < 16; k++) {
    mb.intra4_modes[k]     = int(rng() % 9);
    mb.intra4_predicted[k] = int(rng() % 9);
    mb.luma_dc[k]          = level();
    for (int scan = mb.type == MbType::I_16X16 ? 1 : 0; scan < 16; scan++) mb.luma[k][scan] = level();
  }
  for (int component = 0; component < 2; component++) {
    for (int k = 0; k < 4; k++) {
      mb.chroma_dc[component][k] = level();
      for (int scan = 1; scan < 16; scan++) mb.chroma_ac[component][k][scan] = level();
    }
  }
  return mb;
}

void test_dpi(std::mt19937 &rng) {
  // binarizer
  int  bins[4096];
  bool same_bins = true;
  for (int trial = 0; trial < 300 && same_bins; trial++) {
    const bool            p_slice  = trial % 2 == 1;
    const CabacMacroblock mb       = random_macroblock(rng, p_slice);
    const CabacMacroblock left     = random_macroblock(rng, p_slice);
    const CabacMacroblock top      = random_macroblock(rng, p_slice);
    const bool            has_left = trial % 3 != 0;
    const bool            has_top  = trial % 5 != 0;
    const bool            delta    = trial % 7 == 0;
    const std::vector<int> words = pack_record(mb), left_words = pack_record(left), top_words = pack_record(top);
    const int count = pav_cabac_macroblock_bins(words.data(), has_left, left_words.data(), has_top,
                                                top_words.data(), delta, bins, 4096);
    const std::vector<CabacBin> expected =
        cabac_macroblock_bins(mb, has_left ? cabac_neighbour(left) : CabacNeighbour(),
                              has_top ? cabac_neighbour(top) : CabacNeighbour(), delta);
    same_bins = count == int(expected.size());
    for (int k = 0; k < count && same_bins; k++)
      same_bins = bins[k] == (expected[k].context | (int(expected[k].kind) << 9) | (expected[k].value << 11));
    check(same_bins, "entry point bins of trial " + std::to_string(trial));
  }
  const std::vector<int> words = pack_record(random_macroblock(rng, false));
  check_equal(pav_cabac_macroblock_bins(words.data(), 0, words.data(), 0, words.data(), 0, bins, 1), -1,
              "bin list over capacity");

  // coder, with an engine restart inside the bins as after I_PCM samples
  for (int init_type = 0; init_type < 4; init_type++) {
    const CabacTables &tables = standard_cabac_tables();
    void              *coder  = pav_cabac_coder_new();
    check_equal(pav_cabac_encode_bin(coder, 0, 0, 0), -1, "bin before start");
    pav_cabac_init_contexts(coder, 17 + 9 * init_type, init_type);
    pav_cabac_start(coder);
    BitWriter    out;
    CabacEncoder encoder(tables);
    encoder.init_contexts(17 + 9 * init_type, init_type);
    encoder.start(out);
    std::vector<int> drained(64);
    std::string      bits_dpi;
    bool             same_state = true;
    for (int k = 0; k < 4000; k++) {
      const int kind    = k % 11 == 0 ? 1 : (k % 97 == 0 ? 2 : 0);
      const int context = kind == 2 ? 276 : int(rng() % 276);
      const int value   = kind == 2 ? (k == 1940) : int(rng() % 4 == 0);
      same_state &= pav_cabac_encode_bin(coder, kind, context, value) == 0;
      encoder.encode({uint16_t(context), BinKind(kind), uint8_t(value)});
      if (kind == 2 && value) {
        pav_cabac_put_bits(coder, 0xA5, 8);
        out.u(8, 0xA5);
        pav_cabac_start(coder);
        encoder.start(out);
      }
      same_state &= pav_cabac_low(coder) == encoder.low() && pav_cabac_range(coder) == encoder.range() &&
                    pav_cabac_outstanding(coder) == encoder.outstanding() &&
                    pav_cabac_context_state(coder, context) ==
                        (encoder.context(context).state | (encoder.context(context).mps << 6));
      for (int count = pav_cabac_drain_bits(coder, drained.data(), 64); count > 0;
           count     = pav_cabac_drain_bits(coder, drained.data(), 64))
        for (int i = 0; i < count; i++) bits_dpi += char('0' + drained[i]);
    }
    pav_cabac_encode_bin(coder, 2, 276, 1);
    encoder.encode_terminate(1);
    for (int count = pav_cabac_drain_bits(coder, drained.data(), 64); count > 0;
         count     = pav_cabac_drain_bits(coder, drained.data(), 64))
      for (int i = 0; i < count; i++) bits_dpi += char('0' + drained[i]);
    check(same_state, "entry point coder state, init type " + std::to_string(init_type));
    check_text(bits_dpi, bit_string(out), "entry point coder bits, init type " + std::to_string(init_type));
    pav_cabac_coder_free(coder);
  }
}

}  // namespace

int main() {
  std::mt19937 rng(20261221);
  test_init();
  test_standard_tables();
  test_engine_worked();
  test_engine_round_trip(rng);
  test_checkpoint(rng);
  test_binarization();
  test_zero_words();
  test_frames(rng);
  test_dpi(rng);
  if (failures == 0) {
    std::printf("PASS model_cabac (%d checks)\n", checks);
    return 0;
  }
  std::printf("FAIL model_cabac %d of %d checks\n", failures, checks);
  return 1;
}
