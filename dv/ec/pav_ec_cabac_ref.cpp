// -----------------------------------------------------------------------------
// pav_ec_cabac_ref.cpp
// Reference CABAC coder for the coder testbench over DPI
// -----------------------------------------------------------------------------
#include <cstdint>
#include <cstdio>
#include <exception>
#include <memory>

#include "pav_model.h"
#include "svdpi.h"

// The design's tables as its generator writes them
#include "pav_ec_cabac_tables.h"

namespace {

using pav_model::BitWriter;
using pav_model::CabacEncoder;
using pav_model::CabacTables;

// Bin kinds in the order of bin_kind_e
enum Kind { kDecision = 0, kBypass = 1, kTerminate = 2, kStart = 3 };

struct Reference {
  const CabacTables            *tables = nullptr;
  std::unique_ptr<CabacEncoder> encoder;
  BitWriter                     bits;
};

Reference reference;

// Copy taken ahead of a trial, so the model codes the trial bins and returns
std::unique_ptr<CabacEncoder> saved_encoder;
BitWriter                     saved_bits;


}  // namespace

// -----------------------------------------------------------------------------
// DPI functions
// -----------------------------------------------------------------------------
extern "C" {

// Returns 0 when the coder is ready, 1 when the model's tables are missing
int cabac_ref_open() {
  try {
    reference.tables = &pav_model::standard_cabac_tables();
  } catch (const std::exception &error) {
    std::printf("model tables: %s\n", error.what());
    return 1;
  }
  reference.encoder = std::make_unique<CabacEncoder>(*reference.tables);
  reference.bits    = BitWriter();
  return 0;
}

// Entries where the design's tables and the model's differ. m and n count
// only where the standard gives them: not contexts 11 to 59 of I slices, and
// not the terminate context.
int cabac_ref_table_mismatches() {
  const CabacTables &model = *reference.tables;
  int                count = 0;
  for (int state = 0; state < 64; state++) {
    for (int q = 0; q < 4; q++) count += model.range_lps[state][q] != kRtlRangeLps[state][q];
    count += model.next_state_lps[state] != kRtlNextLps[state];
    count += model.next_state_mps[state] != (state < 62 ? state + 1 : state);
  }
  for (int type = 0; type < 4; type++) {
    for (int ctx = 0; ctx < pav_model::cabac_context_count; ctx++) {
      if (ctx == 276 || (type == 0 && ctx >= 11 && ctx <= 59)) continue;
      const bool differs = model.m[type][ctx] != kRtlMn[type][ctx][0] ||
                           model.n[type][ctx] != kRtlMn[type][ctx][1];
      if (differs && count < 20)
        std::printf("  table entry type %d ctxIdx %d: model %d,%d design %d,%d\n", type, ctx,
                    model.m[type][ctx], model.n[type][ctx], kRtlMn[type][ctx][0],
                    kRtlMn[type][ctx][1]);
      count += differs;
    }
  }
  return count;
}

void cabac_ref_init(int slice_qp, int init_type) { reference.encoder->init_contexts(slice_qp, init_type); }

void cabac_ref_bin(int kind, int value, int context) {
  switch (kind) {
    case kDecision:  reference.encoder->encode_decision(context, value); break;
    case kBypass:    reference.encoder->encode_bypass(value); break;
    case kTerminate: reference.encoder->encode_terminate(value); break;
    case kStart:     reference.encoder->start(reference.bits); break;
    default:         break;
  }
}

// Coder state, for steering bypass values into long outstanding runs
int cabac_ref_low() { return reference.encoder->low(); }
int cabac_ref_range() { return reference.encoder->range(); }
int cabac_ref_outstanding() { return reference.encoder->outstanding(); }

// Written bits, and renormalization shifts with one per bypass bin
int cabac_ref_bit_count() { return int(reference.bits.bit_count()); }
int cabac_ref_shifts() { return int(reference.encoder->shifts()); }

void cabac_ref_save() {
  saved_encoder = std::make_unique<CabacEncoder>(*reference.encoder);
  saved_bits    = reference.bits;
}

void cabac_ref_restore() {
  reference.encoder = std::make_unique<CabacEncoder>(*saved_encoder);
  reference.bits    = saved_bits;
}

int cabac_ref_bit(int index) {
  if (index < 0 || size_t(index) >= reference.bits.bit_count()) return -1;
  return (reference.bits.bytes()[size_t(index) >> 3] >> (7 - (index & 7))) & 1;
}

}  // extern "C"
