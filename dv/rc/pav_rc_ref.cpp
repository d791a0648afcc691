// -----------------------------------------------------------------------------
// pav_rc_ref.cpp
// Rate control arithmetic of the model for the unit testbench
// -----------------------------------------------------------------------------
#include <algorithm>
#include <cstdint>
#include <deque>

namespace {

// -----------------------------------------------------------------------------
// State of the CPB model and of the current picture
// -----------------------------------------------------------------------------
struct RateState {
  bool                valid      = false;
  int                 mode       = 0;
  int                 frame_rate = 0;
  int                 bound      = 0;
  int64_t             bitrate    = 0;
  int64_t             cpb_size   = 0;
  int64_t             level      = 0;
  int                 qp_p       = 0;
  std::deque<int64_t> history;

  // rate state at frame start, taken back when the picture is aborted
  int64_t             saved_level = 0;
  int                 saved_qp_p  = 0;
  std::deque<int64_t> saved_history;

  // picture
  bool    idr          = true;
  int     qp_min       = 0;
  int     qp_max       = 51;
  int     frame_qp     = 26;
  int64_t target       = 0;
  int     width_mbs    = 1;
  int     count        = 1;
  int     column       = -1;
  int     p_since_idr  = 0;
  int     pic_bound    = 2;
  int64_t hard_limit   = 0;  // Hl
  int64_t header_bits  = 0;  // Hd
  int64_t rmax         = 3200;
};

RateState state;
int       capped_count = 0;
int       full_count   = 0;

int64_t ceil_div(int64_t numerator, int64_t denominator) {
  int64_t quotient = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) == (denominator < 0))) quotient++;
  return quotient;
}

bool rate_enabled() { return state.mode == 1 || state.mode == 2; }

}  // namespace

// -----------------------------------------------------------------------------
// DPI functions
// -----------------------------------------------------------------------------
extern "C" void pav_rc_ref_reset() { state = RateState(); }

// Frame QP of section 9.3 or 9.4 for the next picture
extern "C" int pav_rc_ref_request(int idr, int mode, int frame_rate, int bound, long long bitrate_bits,
                                  long long cpb_bits, int qp_i, int qp_p, int qp_min, int qp_max) {
  RateState    &s        = state;
  const int64_t bitrate  = bitrate_bits;
  const int64_t cpb_size = cpb_bits;
  if (!s.valid || mode != s.mode || frame_rate != s.frame_rate || bound != s.bound ||
      bitrate != s.bitrate || cpb_size != s.cpb_size) {
    s.valid      = true;
    s.mode       = mode;
    s.frame_rate = frame_rate;
    s.bound      = bound;
    s.bitrate    = bitrate;
    s.cpb_size   = cpb_size;
    s.level      = 0;
    s.qp_p       = qp_p;
    s.history.clear();
  }
  s.idr       = idr != 0;
  s.qp_min    = qp_min;
  s.qp_max    = qp_max;
  s.pic_bound = bound;
  if (rate_enabled()) {
    const int64_t f            = frame_rate;
    const bool    cbr          = mode == 1;
    const bool    history_full = cbr && int64_t(s.history.size()) == f - 1;
    int64_t       window       = 0;
    if (history_full)
      for (int64_t entry : s.history) window += entry;
    const int64_t error     = (s.level - ((f * cpb_size) >> 1)) >> 3;
    int64_t       target  = 0;
    int           squeeze = 0;
    if (cbr) {
      target = bitrate - std::max(-(bitrate >> 6), std::min(bitrate >> 6, error));
      if (s.idr) target *= 4;
      const int64_t natural = target;
      if (history_full) target = std::min(target, f * (bitrate + (bitrate >> 5) - window));
      target = std::max(bitrate >> 4, target);
      // smallest s with Tf * 2^(s/6) >= N0, the sixth roots taken as factors over 64
      static const int64_t factor[6] = {64, 72, 81, 91, 102, 114};
      while (squeeze < 54 && (target * factor[squeeze % 6] << (squeeze / 6)) < 64 * natural) squeeze++;
    } else {
      target = std::max(bitrate >> 2, std::min(2 * bitrate, bitrate - error));
      if (s.idr) target *= 4;
    }
    s.target     = target;
    s.hard_limit = f * cpb_size - s.level + bitrate;
    s.frame_qp = std::max(qp_min, std::min(qp_max, s.qp_p - (s.idr ? 2 : 0) + squeeze));
    if (!s.idr && !cbr) s.frame_qp = s.qp_p;
  } else {
    s.frame_qp = s.idr ? qp_i : qp_p;
  }
  return s.frame_qp;
}

// Picture start: size and the refresh column of section 9.6
extern "C" void pav_rc_ref_begin(int width_mbs, int height_mbs, int refresh_enable) {
  RateState &s = state;
  s.width_mbs  = width_mbs;
  s.count      = width_mbs * height_mbs;
  if (s.idr) {
    s.p_since_idr = 0;
  } else {
    s.p_since_idr++;
  }
  s.column = (!s.idr && refresh_enable) ? (s.p_since_idr - 1) % width_mbs : -1;
  s.saved_level   = s.level;
  s.saved_qp_p    = s.qp_p;
  s.saved_history = s.history;
}

// Aborted picture: the rate state returns to its frame start
extern "C" void pav_rc_ref_abort() {
  RateState &s = state;
  s.level      = s.saved_level;
  s.qp_p       = s.saved_qp_p;
  s.history    = s.saved_history;
}

// Hd of the picture and IPCM_LIMIT, ahead of its first macroblock
extern "C" void pav_rc_ref_header(long long header_bits, int ipcm_limit) {
  state.header_bits = header_bits;
  state.rmax        = std::max(ipcm_limit, 3200);
}

static int64_t forced_reserve(int64_t k);

// Hd + S(n) at which the remaining budget of a macroblock from D - 1 on meets
// the forced (lift 0) or the lift threshold, roughly, for stimulus near them
extern "C" long long pav_rc_ref_room(int ipcm_limit, int lift) {
  const RateState &s    = state;
  const int64_t    rmax = std::max(ipcm_limit, 3200);
  if (s.frame_rate == 0) return 0;
  int64_t reserve = 7 * rmax;
  for (int64_t k = 0; k < s.count; k++) reserve += forced_reserve(k);
  return (2 * s.hard_limit / s.frame_rate - 3 * reserve - 3 * rmax * (lift ? 8 : 1)) / 2;
}

// Reserve a(k) of a forced macroblock
static int64_t forced_reserve(int64_t k) {
  const RateState &s      = state;
  const int        column = int(k % s.width_mbs);
  const bool       intra  = s.idr || (s.column >= 0 && column <= s.column);
  return (intra ? 96 : 8) + (k == s.count - 1 ? 8 : 0);
}

// Macroblock QP of section 9.5 from S(n); returns
// qp | force_intra << 8 | forced << 9 | lifted << 10
extern "C" int pav_rc_ref_mb(int index, long long spent_bits) {
  const int64_t spent = spent_bits;
  RateState &s     = state;
  const int  delay = 8;
  int        qp    = s.frame_qp;
  bool       forced = false;
  bool       lifted = false;
  if (rate_enabled()) {
    const int64_t tf    = s.target;
    int           delta = 0;
    if (index >= delay) {
      const int64_t deviation = int64_t(s.frame_rate) * spent * s.count - tf * (index - delay + 1);
      const int64_t scale     = tf * s.count;
      if (4 * deviation >= scale) {
        delta = 2;
      } else if (8 * deviation >= scale) {
        delta = 1;
      } else if (4 * deviation <= -scale) {
        delta = -2;
      } else if (8 * deviation <= -scale) {
        delta = -1;
      }
    }
    delta = std::max(-s.pic_bound, std::min(s.pic_bound, delta));
    qp    = std::max(s.qp_min, std::min(s.qp_max, s.frame_qp + delta));

    // remaining budget, doubled
    int64_t reserve = 0;
    for (int64_t k = index; k < s.count; k++) reserve += forced_reserve(k);
    reserve += int64_t(std::min(index, delay - 1)) * s.rmax;
    const int64_t f          = s.frame_rate;
    const int64_t remaining2 = 2 * s.hard_limit - f * (2 * s.header_bits + 2 * spent + 3 * reserve);
    if (remaining2 < 3 * f * s.rmax) {
      forced = true;
    } else if (remaining2 < 3 * f * delay * s.rmax) {
      lifted = true;
      qp     = 51;
    }
  }
  const bool force_intra = s.column >= 0 && (index % s.width_mbs) == s.column;
  return qp | (force_intra ? 1 << 8 : 0) | (forced ? 1 << 9 : 0) | (lifted ? 1 << 10 : 0);
}

// Picture end with its size in bits; returns the filler in bytes
extern "C" long long pav_rc_ref_end(long long size_bits, int skipped) {
  const int64_t size = size_bits;
  RateState &s = state;
  if (!rate_enabled()) return 0;
  const bool    cbr          = s.mode == 1;
  const int64_t f            = s.frame_rate;
  const bool    history_full = cbr && int64_t(s.history.size()) == f - 1;
  int64_t       window       = 0;
  if (history_full)
    for (int64_t entry : s.history) window += entry;
  int64_t filler = 0;
  if (history_full) full_count++;
  if (cbr) {
    int64_t shortfall = std::max<int64_t>(0, ceil_div(s.bitrate - s.level, f) - size);
    if (history_full) shortfall = std::max(shortfall, s.bitrate - (s.bitrate >> 5) - window - size);
    filler = 8 * ceil_div(shortfall, 8);
    if (filler != 0) filler = std::max<int64_t>(filler, 56);
    const int64_t room = std::max<int64_t>(0, f * s.cpb_size - s.level + s.bitrate - f * size);
    if (filler > 8 * (room / (8 * f))) capped_count++;
    filler             = std::min(filler, 8 * (room / (8 * f)));
    if (filler < 56) filler = 0;
    s.level += f * (size + filler) - s.bitrate;
  } else {
    s.level = std::max<int64_t>(0, s.level + f * size - s.bitrate);
  }
  if (!s.idr) {
    const int64_t scaled = 64 * f * size;
    int           step   = 0;
    if (scaled >= 102 * s.target) {
      step = 3;
    } else if (scaled >= 81 * s.target) {
      step = 2;
    } else if (scaled >= 72 * s.target) {
      step = 1;
    } else if (scaled <= 40 * s.target) {
      step = -3;
    } else if (scaled <= 51 * s.target) {
      step = -2;
    } else if (scaled <= 57 * s.target) {
      step = -1;
    }
    if (step < 0 && 2 * skipped > s.count) step = 0;
    s.qp_p = std::max(s.qp_min, std::min(s.qp_max, s.qp_p + step));
  }
  if (cbr) {
    s.history.push_back(size + filler);
    while (int64_t(s.history.size()) > f - 1) s.history.pop_front();
  }
  return filler / 8;
}

// Rate state after the last request: E, Qp and the sum and count of the window
extern "C" long long pav_rc_ref_level() { return state.level; }
extern "C" int       pav_rc_ref_qp_p() { return state.qp_p; }
extern "C" long long pav_rc_ref_window() {
  int64_t window = 0;
  for (int64_t entry : state.history) window += entry;
  return window;
}
extern "C" int pav_rc_ref_count() { return int(state.history.size()); }

extern "C" int pav_rc_ref_capped() { return capped_count; }
extern "C" int pav_rc_ref_full() { return full_count; }
