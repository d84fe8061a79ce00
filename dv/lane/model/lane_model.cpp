// Transaction-level model of the lane repair controller

#include "lane_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

namespace lane {

const char *reason_name(int reason) {
  static const char *const names[] = {"GOOD",   "DISABLED", "NO_LOCK", "SKEW",
                                      "FELL",   "NUMBER",   "FRAME",   "ERRORS"};
  return reason >= 0 && reason < kReasons ? names[reason] : "?";
}

const char *fail_name(int reason) {
  static const char *const names[] = {"NONE",      "FEW_LANES", "TIMEOUT", "FAR_RESTART",
                                      "LANE_DOWN", "RETRAIN",   "LINK_EN"};
  return reason >= 0 && reason <= kFailLinkEn ? names[reason] : "?";
}

const char *end_name(int cause) {
  static const char *const names[] = {"LINK_EN", "LANE_DOWN", "RETRAIN"};
  return cause >= 0 && cause <= kEndRetrain ? names[cause] : "?";
}

const char *state_name(int state) {
  static const char *const names[] = {"OFF",      "WAIT_EN", "LOCK",   "TEST",
                                      "EXCHANGE", "READY",   "LINKED", "DATA"};
  return state >= 0 && state <= kData ? names[state] : "?";
}

// Frame contents

uint8_t crc8(uint32_t payload) {
  uint8_t crc = 0xFF;
  for (int i = 23; i >= 0; i--) {
    bool feedback = ((crc >> 7) & 1) ^ ((payload >> i) & 1);
    crc = uint8_t(crc << 1);
    if (feedback) crc ^= 0x07;
  }
  return crc;
}

uint32_t info_word(uint32_t payload) {
  payload &= 0xFFFFFF;
  return payload << 8 | crc8(payload);
}

bool info_crc_ok(uint32_t word) { return crc8(word >> 8) == (word & 0xFF); }

uint32_t prbs_seed(int lane) { return 0x3FFFFFFu << 5 | uint32_t(lane & 31); }

uint32_t prbs_word(uint32_t history) {
  uint32_t word = 0;
  for (int i = 0; i < 32; i++) {
    uint32_t bit = ((history >> 30) ^ (history >> 27)) & 1;
    word |= bit << i;
    history = ((history << 1) | bit) & 0x7FFFFFFFu;
  }
  return word;
}

uint32_t prbs_history(uint32_t history, uint32_t word) {
  for (int i = 0; i < 32; i++) history = ((history << 1) | ((word >> i) & 1)) & 0x7FFFFFFFu;
  return history;
}

InfoState decode_state(uint32_t word) {
  InfoState s;
  s.crc_ok = info_crc_ok(word);
  uint32_t payload = word >> 8;
  s.lane = int((payload >> 19) & 31);
  s.frame = int((payload >> 15) & 15);
  s.flags = int((payload >> 12) & 7);
  return s;
}

uint32_t decode_mask(uint32_t word) { return (word >> 8) & 0xFFFFF; }

FrameSource::FrameSource(int lane) : lane_(lane), history_(prbs_seed(lane)) {}

uint32_t FrameSource::next(int flags, uint32_t rx_mask, uint32_t tx_mask) {
  uint32_t word = 0;
  switch (word_) {
    case 0:
      word = kFrameMarker;
      break;
    case 1:
      word = info_word(uint32_t(lane_) << 19 | uint32_t(frame_) << 15 | uint32_t(flags & 7) << 12);
      break;
    case 2:
      word = info_word(rx_mask & 0xFFFFF);
      break;
    case 3:
      word = info_word(tx_mask & 0xFFFFF);
      break;
    default:
      word = prbs_word(history_);
      history_ = prbs_history(history_, word);
      break;
  }
  if (++word_ == kFrameWords) {
    word_ = 0;
    frame_ = (frame_ + 1) & 15;
  }
  return word;
}

// Lane maps

uint32_t select_lanes(uint32_t mask) {
  uint32_t selected = 0;
  int count = 0;
  for (int l = 0; l < 32 && count < kLogicalLanes; l++) {
    if ((mask >> l) & 1) {
      selected |= 1u << l;
      count++;
    }
  }
  return selected;
}

std::vector<int> rx_source(uint32_t mask) {
  std::vector<int> source;
  for (int l = 0; l < 32 && int(source.size()) < kLogicalLanes; l++) {
    if ((mask >> l) & 1) source.push_back(l);
  }
  return source;
}

std::vector<int> tx_logical(uint32_t mask, int lanes) {
  std::vector<int> logical(lanes, -1);
  int next = 0;
  for (int p = 0; p < lanes; p++) {
    if (((mask >> p) & 1) && next < kLogicalLanes) logical[p] = next++;
  }
  return logical;
}

int arrival_words(int skew) { return (31 + skew) / 32; }

int slip_of(int delay, int skew) { return (32 - (32 * delay + skew) % 32) % 32; }

int latency(int delay, int late_arrival) {
  return kTxLatency + delay + late_arrival + kRxLatency;
}

int t_up(int delay, int test_frames) {
  return kTxOffCycles + kLockWaitCycles + 8 * test_frames + 4 * delay + kDetectMax + 200;
}

// The test starts at a marker after the lock wait, cycles s to s + 511, and the
// evaluation follows the test within kEvaluationMax cycles
uint64_t evaluation_first(uint64_t lock_start, int test_frames) {
  return lock_start + uint64_t(kLockWaitCycles) + 8 * uint64_t(test_frames) - 1;
}

uint64_t evaluation_last(uint64_t lock_start, int test_frames) {
  return lock_start + uint64_t(kLockWaitCycles + kTestStartMax) + 8 * uint64_t(test_frames) +
         uint64_t(kEvaluationMax);
}

// Register the flag, wait up to a frame for the next marker, then TX_LATENCY and
// the STATE and RX_MASK words, as in the exchange step of the link-up time
uint64_t rx_done_sent_last(uint64_t lock_start, int test_frames) {
  return evaluation_last(lock_start, test_frames) + 1 + uint64_t(kFrameWords + kTxLatency) + 2;
}

// Lane results

namespace {

// Chance of at most `limit` events of a Poisson count with the given mean
double poisson_at_most(double mean, int limit) {
  double term = std::exp(-mean);
  double sum = term;
  for (int k = 1; k <= limit; k++) {
    term *= mean / k;
    sum += term;
  }
  return sum;
}

struct Window {
  uint32_t members = 0;
  int delay[20] = {};
  int common = -1;
  bool common_clear = true;
};

// Majority arrival of a group of lanes, or -1 when no value holds more than half
int majority_arrival(const DirectionView &view, uint32_t group, uint32_t sure) {
  std::map<int, int> count;
  int size = 0;
  for (int l = 0; l < view.lanes; l++) {
    if (!((group >> l) & 1)) continue;
    size++;
    if ((sure >> l) & 1) count[arrival_words(view.lane[l].skew)]++;
  }
  for (auto &c : count) {
    if (2 * c.second > size) return c.first;
  }
  return -1;
}

// Lay out a window that starts at phase `start`
Window make_window(const DirectionView &view, uint32_t locked, const int *phase, int start) {
  Window result;
  int late = 0;
  for (int l = 0; l < view.lanes; l++) {
    if (!((locked >> l) & 1)) continue;
    int rel = (phase[l] - start + 8) % 8;
    if (rel < kDeskewWords) {
      result.members |= 1u << l;
      late = std::max(late, rel);
    }
  }

  // Words from transmission to the deskewed register, and the most common figure
  std::map<int, int> totals;
  int members = 0;
  for (int l = 0; l < view.lanes; l++) {
    if (!((result.members >> l) & 1)) continue;
    int rel = (phase[l] - start + 8) % 8;
    result.delay[l] = late - rel;
    totals[arrival_words(view.lane[l].skew) + result.delay[l]]++;
    members++;
  }
  int most = 0;
  for (auto &t : totals) {
    if (t.second > most) {
      most = t.second;
      result.common = t.first;
    }
  }
  result.common_clear = 2 * most > members;
  return result;
}

// Pick the deskew window among the given locked lanes for one phase origin.
// Two windows come back when the order check of two groups four phases apart
// rests on a frame-number vote that the model cannot call.
std::vector<Window> pick_windows(const DirectionView &view, uint32_t locked, uint32_t sure,
                                 int origin, bool &checked) {
  int count[8] = {};
  int phase[20] = {};
  for (int l = 0; l < view.lanes; l++) {
    if (!((locked >> l) & 1)) continue;
    phase[l] = (origin + arrival_words(view.lane[l].skew)) % 8;
    count[phase[l]]++;
  }
  auto held = [&](int w) {
    int sum = 0;
    for (int i = 0; i < kDeskewWords; i++) sum += count[(w + i) % 8];
    return sum;
  };
  int best = -1, start = 0;
  for (int w = 0; w < 8; w++) {
    if (held(w) > best) {
      best = held(w);
      start = w;
    }
  }

  // Order check when the window lanes sit only at rel 0 and rel 4
  int other = (start + 4) % 8;
  uint32_t first = 0, last = 0;
  bool between = false;
  for (int l = 0; l < view.lanes; l++) {
    if (!((locked >> l) & 1)) continue;
    int rel = (phase[l] - start + 8) % 8;
    if (rel == 0) first |= 1u << l;
    if (rel == 4) last |= 1u << l;
    if (rel > 0 && rel < 4) between = true;
  }
  if (held(other) != best || between || !first || !last) {
    return {make_window(view, locked, phase, start)};
  }
  checked = true;

  // The rel 4 lanes show a frame number one more than the rel 0 lanes when they
  // are in fact four words earlier
  int early = majority_arrival(view, first, sure);
  int late = majority_arrival(view, last, sure);
  if (early < 0 || late < 0) {
    return {make_window(view, locked, phase, start), make_window(view, locked, phase, other)};
  }
  int ahead = (((early + 4 - late) / 8) % 16 + 16) % 16;
  bool swap = (early + 4 - late) % 8 == 0 && ahead == 1;
  return {make_window(view, locked, phase, swap ? other : start)};
}

}  // namespace

Prediction predict(const DirectionView &view) {
  Prediction p;
  p.lanes = view.lanes;
  int test_bits = 256 * view.test_frames;

  // Which lanes lock for sure and which may
  uint32_t locks = 0, may_lock = 0;
  for (int l = 0; l < view.lanes; l++) {
    const LaneView &v = view.lane[l];
    LanePrediction &lp = p.lane[l];
    lp.slip = slip_of(view.delay, v.skew);
    lp.arrival = arrival_words(v.skew);
    if (v.kind == LaneView::kClean || v.kind == LaneView::kFell) locks |= 1u << l;
    if (v.kind == LaneView::kBitErrors || v.kind == LaneView::kChanging) may_lock |= 1u << l;
  }

  // Windows for every phase origin, with and without the lanes that may lock
  std::vector<Window> windows;
  for (int origin = 0; origin < 8; origin++) {
    for (const Window &w : pick_windows(view, locks, locks, origin, p.order_checked)) {
      windows.push_back(w);
    }
    if (!may_lock) continue;
    for (const Window &w : pick_windows(view, locks | may_lock, locks, origin, p.order_checked)) {
      windows.push_back(w);
    }
  }
  uint32_t in_all = ~0u, in_any = 0;
  for (const Window &w : windows) {
    in_all &= w.members;
    in_any |= w.members;
  }
  for (int l = 0; l < view.lanes; l++) {
    int delay = windows[0].delay[l];
    bool same = true;
    for (const Window &w : windows) same = same && w.delay[l] == delay;
    if (same && ((in_all >> l) & 1)) p.lane[l].delay = delay;
    p.lane[l].window = (in_all >> l) & 1;
  }
  p.window_certain = (in_all & locks) == (in_any & locks);

  // Allowed reasons of each lane, in the order of precedence
  for (int l = 0; l < view.lanes; l++) {
    const LaneView &v = view.lane[l];
    LanePrediction &lp = p.lane[l];
    uint32_t bit = 1u << l;
    if ((view.disabled >> l) & 1) {
      lp.allowed = 1u << kDisabled;
      continue;
    }
    if (v.kind == LaneView::kDead || v.kind == LaneView::kStuck) {
      lp.allowed = 1u << kNoLock;
      continue;
    }
    if (v.kind == LaneView::kChanging) {
      lp.allowed = (1u << kReasons) - 1 - (1u << kDisabled);
      continue;
    }
    uint32_t allowed = 0;
    if (v.kind == LaneView::kFell) {
      if (in_any & bit) allowed |= 1u << kFell;
      if (~in_all & bit) allowed |= 1u << kSkew;
      lp.allowed = allowed;
      continue;
    }
    if (v.kind == LaneView::kBitErrors) allowed |= 1u << kNoLock;
    if (in_any & bit) {
      bool frame_ok = false, frame_bad = false;
      for (const Window &w : windows) {
        if (!((w.members >> l) & 1)) continue;
        bool same = w.delay[l] + lp.arrival == w.common;
        if (!w.common_clear) frame_ok = frame_bad = true;
        (same ? frame_ok : frame_bad) = true;
      }
      uint32_t inside = 0;
      if (v.source != l) {
        inside = 1u << kNumber;
      } else if (frame_bad) {
        inside = 1u << kFrame;
        if (frame_ok) inside |= 1u << kGood;
      } else {
        inside = 1u << kGood;
      }

      // Bit errors can end in any later reason, a CRC escape giving NUMBER or FRAME
      if (v.kind == LaneView::kBitErrors) {
        double mean = v.rate * test_bits;
        int limit = std::max(view.err_limit, view.err_limit_max);
        bool surely_bad = poisson_at_most(mean, limit) < 1e-9;
        bool surely_clean = v.rate * test_bits * 4 < 1e-9;
        lp.errors_certain = poisson_at_most(mean, 0) < 1e-9;
        if (!surely_clean) {
          inside |= 1u << kErrors | 1u << kNumber | 1u << kFrame;
          if (surely_bad) inside &= ~(1u << kGood);
        }
      }
      allowed |= inside;
    }
    if ((in_any & ~in_all) & bit) allowed |= 1u << kSkew;
    if (!(in_any & bit) && ((locks | may_lock) & bit)) allowed |= 1u << kSkew;
    lp.allowed = allowed;
  }
  for (int l = 0; l < view.lanes; l++) {
    if ((view.disabled_open >> l) & 1) p.lane[l].allowed |= 1u << kDisabled;
  }

  // Good lanes for sure and possibly
  for (int l = 0; l < view.lanes; l++) {
    const LanePrediction &lp = p.lane[l];
    if (lp.allowed == (1u << kGood)) p.must_good |= 1u << l;
    if (!lp.may_be(kGood)) p.must_bad |= 1u << l;
  }
  p.good_min = __builtin_popcount(p.must_good);
  p.good_max = view.lanes - __builtin_popcount(p.must_bad);

  // Latency of every window choice, from the common arrival of the lanes that pass
  p.latency_min = 1 << 30;
  p.latency_max = 0;
  for (const Window &w : windows) {
    if (w.common < 0) continue;
    int l = latency(view.delay, w.common);
    p.latency_min = std::min(p.latency_min, l);
    p.latency_max = std::max(p.latency_max, l);
  }
  if (p.latency_max == 0) p.latency_min = 0;
  return p;
}

bool Prediction::mask_allowed(uint32_t mask, std::string &error) const {
  char text[200];
  for (int l = 0; l < lanes; l++) {
    bool good = (mask >> l) & 1;
    if (good && !lane[l].may_be(kGood)) {
      snprintf(text, sizeof text, "lane %d is in the receive mask 0x%05x but must be bad", l,
               mask);
      error = text;
      return false;
    }
    if (!good && lane[l].allowed == (1u << kGood)) {
      snprintf(text, sizeof text, "lane %d is missing from the receive mask 0x%05x but must be good",
               l, mask);
      error = text;
      return false;
    }
  }
  return true;
}

std::string Prediction::describe() const {
  std::string out;
  char text[64];
  for (int l = 0; l < lanes; l++) {
    std::string reasons;
    for (int r = 0; r < kReasons; r++) {
      if (lane[l].may_be(r)) reasons += std::string(reasons.empty() ? "" : "|") + reason_name(r);
    }
    snprintf(text, sizeof text, "%s%d:%s", l ? " " : "", l, reasons.c_str());
    out += text;
  }
  return out;
}

// Counters

void CounterModel::reset_counters() {
  attempts = failed = timeouts = end_link_en = end_lane = end_retrain = 0;
  lanes_bad_min = lanes_bad_max = 0;
  irq_min = irq_max = 0;
  last_fail = kFailNone;
  last_end = -1;
}

void CounterModel::reset_lanes() { evaluated = false; }

void CounterModel::attempt() { attempts++; }

void CounterModel::fail(int reason) {
  failed++;
  if (reason == kFailTimeout) timeouts++;
  if (reason != kFailLinkEn && reason != kFailRetrain) irq_min |= 1, irq_max |= 1;
  last_fail = reason;
  last_fail_alt = -1;
}

void CounterModel::end(int cause) {
  if (cause == kEndLinkEn) end_link_en++;
  if (cause == kEndLaneDown) end_lane++;
  if (cause == kEndRetrain) end_retrain++;
  irq_min |= 2;
  irq_max |= 2;
  last_end = cause;
}

void CounterModel::evaluation(uint32_t must_good, uint32_t may_good, uint32_t all) {
  uint32_t prev_must = evaluated ? good_min : all;
  uint32_t prev_may = evaluated ? good_max : all;
  uint32_t must_bad = all & ~may_good;
  uint32_t may_bad = all & ~must_good;
  int low = __builtin_popcount(must_bad & prev_must);
  int high = __builtin_popcount(may_bad & prev_may);
  lanes_bad_min += low;
  lanes_bad_max += high;
  if (low > 0) irq_min |= 4;
  if (high > 0) irq_max |= 4;
  good_min = must_good;
  good_max = may_good;
  evaluated = true;
}

void CounterModel::clear_irq(uint32_t bits) {
  irq_min &= ~bits;
  irq_max &= ~bits;
}

}  // namespace lane
