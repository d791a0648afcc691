// -----------------------------------------------------------------------------
// pav_cabac_dpi.cpp
// C entry points of the CABAC coder and binarizer
// -----------------------------------------------------------------------------
#include "pav_model.h"

using namespace pav_model;

namespace {

// A coder with the bit writer it owns and the number of bits already handed out
struct DpiCoder {
  DpiCoder() : encoder(standard_cabac_tables()) {}

  CabacEncoder encoder;
  BitWriter    out;
  size_t       drained = 0;
  bool         started = false;
};

CabacMacroblock unpack_record(const int *words) {
  CabacMacroblock mb = {};
  mb.type            = MbType(words[cabac_word_type]);
  mb.p_slice         = words[cabac_word_p_slice] != 0;
  mb.end_of_slice    = words[cabac_word_end_of_slice] != 0;
  mb.intra16_mode    = words[cabac_word_intra16_mode];
  mb.chroma_mode     = words[cabac_word_chroma_mode];
  mb.cbp_luma        = words[cabac_word_cbp_luma];
  mb.cbp_chroma      = words[cabac_word_cbp_chroma];
  mb.qp_delta        = words[cabac_word_qp_delta];
  for (int part = 0; part < 4; part++) {
    mb.mvd_x[part] = words[cabac_word_mvd_x + part];
    mb.mvd_y[part] = words[cabac_word_mvd_y + part];
  }
  for (int k = 0; k < 16; k++) {
    mb.intra4_modes[k]     = words[cabac_word_intra4_modes + k];
    mb.intra4_predicted[k] = words[cabac_word_intra4_predicted + k];
    mb.luma_dc[k]          = words[cabac_word_luma_dc + k];
    for (int scan = 0; scan < 16; scan++) mb.luma[k][scan] = words[cabac_word_luma + 16 * k + scan];
  }
  for (int component = 0; component < 2; component++) {
    for (int k = 0; k < 4; k++) {
      mb.chroma_dc[component][k] = words[cabac_word_chroma_dc + 4 * component + k];
      for (int scan = 0; scan < 16; scan++)
        mb.chroma_ac[component][k][scan] = words[cabac_word_chroma_ac + 64 * component + 16 * k + scan];
    }
  }
  return mb;
}

}  // namespace

extern "C" {

void *pav_cabac_coder_new() { return new DpiCoder(); }

void pav_cabac_coder_free(void *coder) { delete static_cast<DpiCoder *>(coder); }

void pav_cabac_init_contexts(void *coder, int slice_qp, int init_type) {
  static_cast<DpiCoder *>(coder)->encoder.init_contexts(slice_qp, init_type);
}

void pav_cabac_start(void *coder) {
  DpiCoder *state = static_cast<DpiCoder *>(coder);
  state->encoder.start(state->out);
  state->started = true;
}

int pav_cabac_encode_bin(void *coder, int kind, int context, int value) {
  DpiCoder *state = static_cast<DpiCoder *>(coder);
  if (!state->started || kind < 0 || kind > 2 || context < 0 || context >= cabac_context_count) return -1;
  const CabacBin bin = {uint16_t(context), BinKind(kind), uint8_t(value != 0)};
  state->encoder.encode(bin);
  return 0;
}

void pav_cabac_put_bits(void *coder, int value, int count) {
  static_cast<DpiCoder *>(coder)->out.u(count, uint32_t(value));
}

int pav_cabac_drain_bits(void *coder, int *bits, int capacity) {
  DpiCoder     *state = static_cast<DpiCoder *>(coder);
  const auto   &bytes = state->out.bytes();
  const size_t  total = state->out.bit_count();
  int           count = 0;
  for (; state->drained < total && count < capacity; state->drained++, count++) {
    const size_t position = state->drained;
    bits[count]           = (bytes[position >> 3] >> (7 - (position & 7))) & 1;
  }
  return count;
}

int pav_cabac_context_state(void *coder, int context) {
  const CabacContext &state = static_cast<DpiCoder *>(coder)->encoder.context(context);
  return state.state | (state.mps << 6);
}

int pav_cabac_low(void *coder) { return static_cast<DpiCoder *>(coder)->encoder.low(); }

int pav_cabac_range(void *coder) { return static_cast<DpiCoder *>(coder)->encoder.range(); }

int pav_cabac_outstanding(void *coder) { return static_cast<DpiCoder *>(coder)->encoder.outstanding(); }

int pav_cabac_macroblock_bins(const int *record, int left_available, const int *left,
                              int top_available, const int *top, int previous_delta, int *bins,
                              int capacity) {
  const CabacNeighbour none;
  const CabacNeighbour left_state = left_available ? cabac_neighbour(unpack_record(left)) : none;
  const CabacNeighbour top_state  = top_available ? cabac_neighbour(unpack_record(top)) : none;
  const std::vector<CabacBin> list =
      cabac_macroblock_bins(unpack_record(record), left_state, top_state, previous_delta != 0);
  if (int(list.size()) > capacity) return -1;
  for (size_t k = 0; k < list.size(); k++)
    bins[k] = int(list[k].context) | (int(list[k].kind) << 9) | (int(list[k].value) << 11);
  return int(list.size());
}

}  // extern "C"
