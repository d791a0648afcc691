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

#ifdef PAV_CABAC_OWN_TABLES
#include "pav_ec_cabac_tables.h"
#endif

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

#ifdef PAV_CABAC_OWN_TABLES
// The design's own tables, for runs before the model's tables are entered
const CabacTables &own_tables() {
  static CabacTables tables = [] {
    CabacTables result = {};
    for (int state = 0; state < 64; state++) {
      for (int q = 0; q < 4; q++) result.range_lps[state][q] = kRtlRangeLps[state][q];
      result.next_state_lps[state] = kRtlNextLps[state];
      result.next_state_mps[state] = uint8_t(state < 62 ? state + 1 : state);
    }
    for (int type = 0; type < 4; type++) {
      for (int ctx = 0; ctx < pav_model::cabac_context_count; ctx++) {
        result.m[type][ctx] = kRtlMn[type][ctx][0];
        result.n[type][ctx] = kRtlMn[type][ctx][1];
      }
    }
    return result;
  }();
  return tables;
}
#endif

}  // namespace

// -----------------------------------------------------------------------------
// DPI functions
// -----------------------------------------------------------------------------
extern "C" {

// Returns 0 when the coder is ready, 1 when the model's tables are missing
int cabac_ref_open() {
  try {
#ifdef PAV_CABAC_OWN_TABLES
    reference.tables = &own_tables();
#else
    reference.tables = &pav_model::standard_cabac_tables();
#endif
  } catch (const std::exception &error) {
    std::printf("model tables: %s\n", error.what());
    return 1;
  }
  reference.encoder = std::make_unique<CabacEncoder>(*reference.tables);
  reference.bits    = BitWriter();
  return 0;
}

int cabac_ref_own_tables() {
#ifdef PAV_CABAC_OWN_TABLES
  return 1;
#else
  return 0;
#endif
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

// Written bits
int cabac_ref_bit_count() { return int(reference.bits.bit_count()); }

int cabac_ref_bit(int index) {
  if (index < 0 || size_t(index) >= reference.bits.bit_count()) return -1;
  return (reference.bits.bytes()[size_t(index) >> 3] >> (7 - (index & 7))) & 1;
}

}  // extern "C"
