// Moosehead-D2D transaction-level model

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace mh {

constexpr int kMsgBeats = 4;
constexpr int kFlitSlots = 7;
constexpr int kFlitBytes = 64;
constexpr int kSeqMod = 64;
constexpr int kRxCredits = 64;
constexpr int kCretMax = 3;
constexpr int kFmtNul = 077;
constexpr int kFmtInit = 076;
constexpr int kChannels = 2;
constexpr int kChMsg = 0;
constexpr int kChStr = 1;

// Exact time in link periods
struct Rat {
  int64_t num = 0;
  int64_t den = 1;
  Rat() = default;
  Rat(int64_t n, int64_t d = 1);
  double value() const { return double(num) / double(den); }
  std::string str() const;
};
bool operator<(const Rat &a, const Rat &b);
bool operator==(const Rat &a, const Rat &b);
inline bool operator!=(const Rat &a, const Rat &b) { return !(a == b); }
inline bool operator<=(const Rat &a, const Rat &b) { return !(b < a); }
inline bool operator>(const Rat &a, const Rat &b) { return b < a; }
Rat operator+(const Rat &a, const Rat &b);
Rat operator-(const Rat &a, const Rat &b);
Rat rat_mod(const Rat &a, int64_t m);
int64_t gcd64(int64_t a, int64_t b);
int64_t lcm64(int64_t a, int64_t b);
bool ratio_legal(int p, int q);

// One message as the adapter carries it
struct Msg {
  std::array<uint64_t, kMsgBeats> data{};
  int len = 0;
  bool last = false;
  bool nul = false;
  bool operator==(const Msg &o) const;
  std::string str() const;
};

// Port views of a message
Msg msg_from_port(const uint64_t data[kMsgBeats], int len);
bool msg_from_stream(const uint64_t data[kMsgBeats], unsigned keep, bool last, Msg &out);
unsigned stream_keep(const Msg &m);

// Decoded PHY word
struct Flit {
  std::array<uint8_t, kFlitBytes> bytes{};
  uint32_t hdr = 0;
  int n0 = 0, n1 = 0, fmt = 0, seq = 0, ack = 0, nak = 0, ends = 0;
  int cred0 = 0, cred1 = 0, scode = 0;
  std::array<uint64_t, kFlitSlots> beat{};
  bool sequenced() const { return n0 + n1 <= kFlitSlots; }
  bool nul() const { return fmt == kFmtNul; }
  bool init() const { return fmt == kFmtInit; }
  int init_exp() const { return int(beat[0] & 0x3f); }
  bool init_fresh() const { return (beat[0] >> 8) & 1; }
  bool init_cleaned() const { return (beat[0] >> 9) & 1; }
};
Flit flit_decode(const uint8_t bytes[kFlitBytes]);
uint32_t flit_crc(const uint8_t bytes[kFlitBytes]);
bool flit_crc_ok(const uint8_t bytes[kFlitBytes]);
std::string flit_check(const Flit &f);
std::string flit_str(const Flit &f);

// Expected traffic of one channel in one direction
class ChannelModel {
 public:
  struct Entry {
    Msg msg;
    Rat accept_time;
    uint64_t id = 0;
  };

  // Messages that an event may lose: one contiguous run of at most max_lost
  // messages, none accepted at or after index limit, none before index keep,
  // when anchored none unless the run begins exactly at keep, and as a suffix
  // none unless it ends just before limit.
  // Until the limit is fixed, messages accepted later may be lost too.
  struct LossWindow {
    bool open = false;
    bool limit_fixed = true;
    bool anchored = false;
    bool suffix = false;
    size_t keep = 0;
    size_t limit = 0;
    size_t max_lost = 0;
    std::string event;
    // Where the run resumed, and later copies of the message it resumed on
    size_t resumed = 0;
    std::vector<size_t> copies;
  };

  void accept(const Msg &m, const Rat &t);
  std::string deliver(const Msg &seen, Entry *entry_out);
  std::string wire(const Msg &seen);
  void drop_null() { nulls_dropped_++; }
  void open_loss(const std::string &event, size_t keep, size_t max_lost, bool fix_limit = true);
  void fix_loss_limit();
  void cap_loss_limit(size_t limit);
  void anchor_loss();
  void end_loss_at_limit();
  void drop_wire_partial() { wired_partial_dropped_++; }
  std::string close_loss();
  size_t undelivered() const { return entries_.size() - delivered_; }
  size_t unsent_on_wire() const { return entries_.size() - wired_; }
  size_t accepted() const { return entries_.size(); }
  size_t delivered() const { return delivered_ - lost_; }
  size_t delivered_index() const { return delivered_; }
  size_t wired_index() const { return wired_; }
  size_t lost() const { return lost_; }
  bool loss_open() const { return loss_.open; }
  uint64_t nulls_dropped() const { return nulls_dropped_; }
  uint64_t wire_partials_dropped() const { return wired_partial_dropped_; }

 private:
  std::string skip(LossWindow &window, size_t &next, const Msg &seen, size_t *skipped);
  bool resume_later(LossWindow &window, size_t &next, const Msg &seen, size_t *skipped);
  void note_match(LossWindow &window, size_t index);

  std::vector<Entry> entries_;
  size_t delivered_ = 0;
  size_t wired_ = 0;
  size_t lost_ = 0;
  uint64_t nulls_dropped_ = 0;
  uint64_t wired_partial_dropped_ = 0;
  LossWindow loss_;
  LossWindow wire_loss_;
};

// Flits seen on the wire in one direction, from the sending side
class WireMonitor {
 public:
  WireMonitor(ChannelModel *msg, ChannelModel *str) : model_{msg, str} {}
  std::string word(const Flit &f, WireMonitor &reverse, bool strict_nul_seq);
  void reset_seq();
  bool partial_open(int ch) const { return !partial_[ch].empty(); }
  int next_seq() const { return next_seq_; }
  int ack_seen() const { return ack_seen_; }
  uint64_t ended_through(int seq, int ch) const;

  // Link resets that the test has issued allow a fresh INIT after activity
  int fresh_allowed = 0;

  // Words that the testbench put on this wire itself, never sent by the design
  uint64_t injected = 0;

  bool active_seen = false;
  bool bringing_up = false;
  bool fresh_bring_up = false;
  uint64_t fresh_rebases = 0;
  uint64_t replays = 0;
  uint64_t wrap_replays = 0;
  bool split_tail = false;
  bool sequenced_seen = false;
  uint64_t words = 0;
  uint64_t new_flits = 0;
  uint64_t replayed_flits = 0;
  uint64_t nul_words = 0;
  uint64_t init_words = 0;
  uint64_t naks = 0;
  uint64_t data_beats = 0;
  uint64_t channel_beats[kChannels] = {0, 0};
  uint64_t returned[kChannels] = {0, 0};
  uint64_t started[kChannels] = {0, 0};
  uint64_t ended[kChannels] = {0, 0};

 private:
  std::string take_beat(int ch, uint64_t beat, bool end, int scode);

  void rebase();

  ChannelModel *model_[kChannels];
  bool last_replayed_ = false;
  int last_seq_ = -1;
  int next_seq_ = 0;
  int ack_seen_ = kSeqMod - 1;
  std::array<Flit, kSeqMod> sent_{};
  std::array<bool, kSeqMod> sent_valid_{};
  std::array<std::array<uint64_t, kChannels>, kSeqMod> ended_at_{};
  std::vector<uint64_t> partial_[kChannels];
};

// Flits that one die accepts, followed from the words the PHY delivers to it
class ReceiveMonitor {
 public:
  // Open heads at a fresh clean-up, in the receive buffers and on the die's own wire
  struct CleanUp {
    uint64_t cycle = 0;
    std::array<bool, kChannels> received_open{};
    std::array<bool, kChannels> sent_open{};
  };

  explicit ReceiveMonitor(const WireMonitor *own) : own_(own) {}
  void reset();
  void link_down();
  void own_word(const Flit &f);
  void word(const Flit &f, bool crc_ok, uint64_t cycle);
  bool active() const { return active_; }
  int exp() const { return exp_; }
  bool head_open(int ch) const { return open_[ch] > 0; }

  std::vector<CleanUp> cleanups;
  uint64_t accepted = 0;

 private:
  void leave_active();

  const WireMonitor *own_;
  bool active_ = false;
  bool fresh_ = true;
  bool cleaned_ = false;
  int exp_ = 0;
  std::array<int, kChannels> open_{};
};

// Uncontended latency bounds in link periods, without the PHY delay
struct LatencyBounds {
  Rat requirement_ab;
  Rat requirement_bb;
  Rat specification;
};
LatencyBounds latency_bounds(int pa, int qa, int pb, int qb);

}  // namespace mh
