// mh_retry back-to-back unit testbench

#include <zlib.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vmh_retry.h"
#include "verilated.h"

namespace {

constexpr int kWords = 16;
constexpr int kBodyWords = 15;
constexpr int kSlots = 7;
constexpr int kSeqMod = 64;
constexpr int kWindow = 63;
constexpr int kFmtNul = 0x3f;
constexpr int kFmtInit = 0x3e;
constexpr int kDownCycles = 64;
constexpr int kResetCycles = 5;
constexpr int kDefaultTimeout = 256;
constexpr long kDrainLimit = 20000;

// Header fields that mh_retry writes itself
constexpr uint32_t kSeqMask = 0x3fu << 6;
constexpr uint32_t kAckMask = 0x3fu << 12;
constexpr uint32_t kNakMask = 1u << 18;
constexpr uint32_t kFreshMask = kSeqMask | kAckMask | kNakMask;

int fmt_of(uint32_t hdr) { return hdr & 0x3f; }
int n0_of(uint32_t hdr) { return (hdr >> 3) & 7; }
int n1_of(uint32_t hdr) { return hdr & 7; }
int seq_of(uint32_t hdr) { return (hdr >> 6) & 0x3f; }
int ack_of(uint32_t hdr) { return (hdr >> 12) & 0x3f; }
bool nak_of(uint32_t hdr) { return (hdr >> 18) & 1; }
bool is_seqd(uint32_t hdr) { return n0_of(hdr) + n1_of(hdr) <= kSlots; }
int mod64(int value) { return ((value % kSeqMod) + kSeqMod) % kSeqMod; }

struct Word {
  uint32_t w[kWords] = {};
  uint32_t hdr() const { return w[0]; }
  uint64_t beat(int i) const { return w[1 + 2 * i] | (uint64_t(w[2 + 2 * i]) << 32); }
  uint32_t crc_calc() const {
    uint8_t bytes[60];
    std::memcpy(bytes, w, sizeof bytes);
    return crc32(0L, bytes, sizeof bytes);
  }
  bool crc_ok() const { return w[15] == crc_calc(); }
  void seal() { w[15] = crc_calc(); }
};

// A flit body as mh_pack hands it over, and the seq it went out with
struct Body {
  uint32_t w[kBodyWords] = {};
  int seq = 0;
};

bool same_body(const Word& word, const Body& body) {
  if ((word.w[0] & ~kFreshMask) != body.w[0]) return false;
  for (int i = 1; i < kBodyWords; ++i) {
    if (word.w[i] != body.w[i]) return false;
  }
  return true;
}

// One test case
struct Config {
  std::string name;
  int delay = 4;
  long cycles = 20000;
  double load[2] = {0.6, 0.6};
  double corrupt[2] = {0.0, 0.0};  // by sending side
  int timeout = 128;
  int limit = 255;
  bool nak_loss = false;
  bool wrap = false;
  bool forge = false;
  bool early_request = false;
  long burst_every = 0;
  long burst_length = 0;
  int burst_dir = 1;
  long retrain_every = 0;
  long reset_every = 0;
  // Goals the case must reach to count as run
  long min_replays = 0;
  long min_timeouts = 0;
  long min_wrap_replays = 0;
  long min_window_full = 0;
  long min_retrains = 0;
  long min_cleans = 0;
  long min_proto = 0;
  long min_crc_errors = 0;
  long min_timeout_checks = 0;
  long min_skips = 0;
  bool error_free = false;
  // NAKs aimed at the cycle in which the replay timeout expires
  long nak_timeout_episodes = 0;
  long ack_timeout_episodes = 0;
  long timeout_write_episodes = 0;
  // Corrupted idle words, each followed by a corrupted flit
  long idle_nak_episodes = 0;
};

enum class LinkState { kDown, kInit, kCleaning, kCleaned, kActive };

struct Side {
  std::unique_ptr<Vmh_retry> dut;
  int index = 0;
  int reset_left = 0;

  // Flit source, a stand-in for mh_pack
  bool body_valid = false;
  Body body;
  uint64_t next_id = 1;
  std::deque<Body> in_flight;  // taken, not yet accepted by the far side

  // Link control, a stand-in for mh_lctl
  LinkState state = LinkState::kDown;
  int down_timer = 0;
  bool fresh = true;
  bool redo = false;
  int far_exp = 0;
  bool req_now = false;
  int req_seq = 0;
  int early_wait = 0;
  int nul_seq = -1;  // seq that the last NUL promised

  // Mirror of the retry rules
  int next_seq = 0;
  int acked = 63;
  int exp = 0;
  bool episode = false;
  bool nak_pend = false;
  std::array<Body, kSeqMod> copy;
  std::array<bool, kSeqMod> copy_valid{};
  bool last_replayed = false;
  int last_replayed_seq = 0;
  long timer_base = 0;  // last cycle that restarted the replay timer
  long replays_unacked = 0;  // replays since the last ack progress
  bool req_taken = false;
  int first_replay = -1;  // seq that must open the replay after a bring-up
  int nak_replay_from = -1;  // seq that must open the replay after a NAK, when checked
  long skips = 0;

  // Expectations for the coming edge
  bool in_reset_cycle = false;
  bool sent_any = false;
  bool sent_init = false;
  bool took_body = false;
  Body taken;
  int built_exp = 0;
  bool built_nak = false;
  bool built_fresh = false;
  bool built_cleaned = false;
  int built_next_seq = 0;
  int built_acked = 63;
  bool expect_crc_err = false;
  bool expect_nak_rcvd = false;
  bool expect_proto = false;
  bool expect_replay = false;
  int expect_lost = 0;
  bool cleaning = false;

  // Counters
  long accepted = 0;
  long crc_errors = 0;
  long naks_sent = 0;
  long naks_rcvd = 0;
  long replays = 0;
  long replayed_flits = 0;
  long timeouts = 0;
  long wrap_replays = 0;
  long window_full = 0;
  long retrain_reqs = 0;
  long cleans = 0;
  long lost = 0;
  long proto_errors = 0;
  long words_sent = 0;

  int outstanding() const { return mod64(next_seq - acked - 1); }
  bool in_reset() const { return reset_left > 0; }
  bool active() const { return !in_reset() && state == LinkState::kActive; }
  bool send_init() const {
    return !in_reset() && (state == LinkState::kInit || state == LinkState::kCleaning ||
                           state == LinkState::kCleaned);
  }
  bool clean() const { return !in_reset() && state == LinkState::kCleaning && redo; }
};

double uniform(std::mt19937_64& rng) { return std::uniform_real_distribution<double>(0, 1)(rng); }

class Bench {
 public:
  Bench(const Config& cfg, VerilatedContext* context) : cfg_(cfg), rng_(0x5eed0000 + cfg.delay) {
    for (int s = 0; s < 2; ++s) {
      side_[s].index = s;
      side_[s].dut = std::make_unique<Vmh_retry>(context, s == 0 ? "a" : "b");
      channel_[s].assign(cfg_.delay, Word());
      channel_valid_[s].assign(cfg_.delay, false);
    }
  }

  int run();
  int run_nak_timeout();
  int run_ack_timeout();
  int run_timeout_write();
  int run_idle_nak();

 private:
  void fail(int s, const char* what, long detail = 0) {
    if (errors_ < 20) {
      std::printf("ERROR cycle %ld side %c: %s (%ld)\n", cycle_, 'A' + s, what, detail);
    }
    ++errors_;
  }

  void make_body(Side& side);
  void start_reset(int s);
  void link_down();
  void go_active(Side& side);
  Word receive_word(int s, bool& valid);
  void drive(int s, const Word& rx, bool rx_valid);
  void check_receive(int s, const Word& rx, bool rx_valid);
  void step_link_control(int s);
  void check_transmit(int s);
  void cycle(bool traffic, bool errors);
  bool drained() const;
  bool goal(const char* what, long value, long target);
  bool wait_drained();
  bool nak_episode(long& waited);
  bool ack_episode(long& waited);

  Config cfg_;
  std::mt19937_64 rng_;
  Side side_[2];
  std::deque<Word> channel_[2];  // channel_[s] carries the words that side s sends
  std::deque<bool> channel_valid_[2];
  long cycle_ = 0;
  long errors_ = 0;
  long burst_start_ = -1;
  bool burst_timed_out_ = false;
  long timeout_checks_ = 0;
  long forged_ = 0;
  bool link_drop_ = false;
  bool aim_[2] = {false, false};  // corrupt the next sequenced word from this side
  bool aim_nul_[2] = {false, false};  // corrupt the next NUL from this side
  int aimed_seq_ = -1;
  long nak_cycle_ = -1;
  long nak_waited_ = -1;
  long coincidences_ = 0;
  bool check_nak_start_ = false;
  long ack_cycle_ = -1;
  long ack_waited_ = -1;
  long ack_coincidences_ = 0;
};

// Build a random body with an id in beat 0
void Bench::make_body(Side& side) {
  Body& b = side.body;
  std::memset(b.w, 0, sizeof b.w);
  int n0 = static_cast<int>(rng_() % 8);
  int n1 = static_cast<int>(rng_() % (8 - n0));
  if (rng_() % 16 == 0) n0 = n1 = 0;
  const int used = n0 + n1;
  uint32_t ends = 0;
  for (int i = 0; i < used; ++i) {
    uint64_t beat = rng_();
    if (i == 0) beat = (side.next_id << 8) | (uint64_t(side.index) << 4) | 0x5;
    b.w[1 + 2 * i] = static_cast<uint32_t>(beat);
    b.w[2 + 2 * i] = static_cast<uint32_t>(beat >> 32);
    if (rng_() % 3 == 0) ends |= 1u << i;
  }
  const uint32_t cred0 = rng_() % 4;
  const uint32_t cred1 = rng_() % 4;
  const uint32_t scode = n1 > 0 ? rng_() % 3 : 0;
  b.w[0] = (scode << 30) | (cred1 << 28) | (cred0 << 26) | (ends << 19) |
           (uint32_t(n0) << 3) | uint32_t(n1);
  ++side.next_id;
}

// Drop the PHY link on both sides and flush the channel
void Bench::link_down() {
  for (int s = 0; s < 2; ++s) {
    side_[s].state = LinkState::kDown;
    side_[s].down_timer = kDownCycles;
    side_[s].req_now = false;
    std::fill(channel_valid_[s].begin(), channel_valid_[s].end(), false);
  }
}

void Bench::start_reset(int s) {
  Side& side = side_[s];
  std::printf("tb_retry: cycle %ld, link-domain reset of side %c\n", cycle_, 'A' + s);
  side.reset_left = kResetCycles;
  side.fresh = true;
  side.body_valid = false;
  side.next_seq = 0;
  side.acked = 63;
  side.exp = 0;
  side.episode = false;
  side.nak_pend = false;
  side.last_replayed = false;
  side.copy_valid.fill(false);
  // The far side cleans on the fresh INIT, so these bodies are lost by design
  side.in_flight.clear();
  link_down();
}

// Become active, sometimes sending the replay request a cycle before
void Bench::go_active(Side& side) {
  if (!side.redo) {
    side.req_now = true;
    side.req_seq = side.far_exp;
    if (cfg_.early_request && uniform(rng_) < 0.5) {
      side.early_wait = 1 + static_cast<int>(rng_() % 3);
      return;
    }
  }
  side.state = LinkState::kActive;
  side.fresh = false;
}

// Take the word at the channel output, with corruption or a forged word
Word Bench::receive_word(int s, bool& valid) {
  const int from = 1 - s;
  Word word = channel_[from].front();
  valid = channel_valid_[from].front();
  if (!valid) return word;

  bool corrupt = uniform(rng_) < cfg_.corrupt[from];
  const uint32_t hdr = word.hdr();
  const bool nul_or_seqd = fmt_of(hdr) == kFmtNul || is_seqd(hdr);
  if (cfg_.nak_loss && nul_or_seqd && nak_of(hdr)) corrupt = true;
  if (cfg_.wrap && is_seqd(hdr) && fmt_of(hdr) != kFmtNul) {
    const int seq = seq_of(hdr);
    if ((seq >= 62 || seq <= 1) && uniform(rng_) < 0.25) corrupt = true;
  }
  if (burst_start_ >= 0 && cfg_.burst_dir == from) corrupt = true;
  if (aim_[from] && is_seqd(hdr)) {
    corrupt = true;
    aim_[from] = false;
    aimed_seq_ = seq_of(hdr);
  }
  if (aim_nul_[from] && fmt_of(hdr) == kFmtNul) {
    corrupt = true;
    aim_nul_[from] = false;
  }

  // Replace a word with a forged one that has a good CRC
  Side& me = side_[s];
  if (cfg_.forge && s == 0 && me.active() && side_[1].active() && cycle_ % 1500 == 700 &&
      me.outstanding() < 40) {
    Word forged;
    if ((forged_ & 1) == 0) {
      int n0;
      int n1;
      do {
        n0 = static_cast<int>(rng_() % 8);
        n1 = static_cast<int>(rng_() % 8);
      } while (n0 + n1 <= kSlots || (n0 == 7 && n1 >= 6));
      forged.w[0] = (uint32_t(rng_()) & ~0x3fu) | (uint32_t(n0) << 3) | uint32_t(n1);
    } else {
      const int ack = mod64(me.acked + me.outstanding() + 1 + static_cast<int>(rng_() % 16));
      forged.w[0] = (uint32_t(ack) << 12) | (uint32_t(me.exp) << 6) | kFmtNul;
    }
    forged.seal();
    ++forged_;
    return forged;
  }

  if (corrupt) {
    // Flip one to three distinct bits, which CRC-32 always detects
    const int flips = 1 + static_cast<int>(rng_() % 3);
    int bits[3] = {-1, -1, -1};
    for (int i = 0; i < flips; ++i) {
      int bit;
      do {
        bit = static_cast<int>(rng_() % 512);
      } while (bit == bits[0] || bit == bits[1]);
      bits[i] = bit;
      word.w[bit / 32] ^= 1u << (bit % 32);
    }
  }
  return word;
}

void Bench::drive(int s, const Word& rx, bool rx_valid) {
  Side& side = side_[s];
  Vmh_retry& dut = *side.dut;
  dut.i_rst_n = side.in_reset() ? 0 : 1;
  dut.i_body_valid = side.body_valid;
  for (int i = 0; i < kBodyWords; ++i) dut.i_body[i] = side.body.w[i];
  dut.i_link_active = side.active();
  dut.i_send_init = side.send_init();
  dut.i_init_fresh = side.fresh;
  dut.i_init_cleaned = side.state == LinkState::kCleaned;
  dut.i_clean = side.clean();
  dut.i_replay_req = side.req_now;
  dut.i_replay_seq = side.req_seq;
  for (int i = 0; i < kWords; ++i) dut.i_rx_word[i] = rx.w[i];
  dut.i_rx_valid = rx_valid;
  dut.i_replay_timeout = cfg_.timeout;
  dut.i_replay_limit = cfg_.limit;
}

// Check the receive outputs against the rules and advance the mirror
void Bench::check_receive(int s, const Word& rx, bool rx_valid) {
  Side& side = side_[s];
  Side& far = side_[1 - s];
  Vmh_retry& dut = *side.dut;
  side.in_reset_cycle = side.in_reset();
  if (side.in_reset()) return;

  const bool active = side.active();
  const bool init_out = side.send_init();
  const bool clean = side.clean();
  const bool req = dut.i_replay_req;
  const uint32_t hdr = rx.hdr();
  const bool crc_ok = rx.crc_ok();
  const bool good = rx_valid && crc_ok;
  const bool nul = fmt_of(hdr) == kFmtNul;
  const bool init = fmt_of(hdr) == kFmtInit;
  const bool seqd = is_seqd(hdr);
  const bool live = good && (nul || seqd);
  const bool accept = live && seqd && seq_of(hdr) == side.exp && active;

  if (dut.o_rx_accept != accept) fail(s, "o_rx_accept differs from the rules", accept);
  if (dut.o_rx_good != live) fail(s, "o_rx_good differs", live);
  if (dut.o_rx_init != (good && init)) fail(s, "o_rx_init differs", good && init);
  if (good && init && dut.o_rx_init_info != rx.beat(0)) fail(s, "o_rx_init_info differs");

  // Deliver exactly once and in order
  if (accept) {
    if (far.in_flight.empty()) {
      fail(s, "accepted a flit that was never sent", seq_of(hdr));
    } else if (far.in_flight.front().seq != seq_of(hdr) ||
               !same_body(rx, far.in_flight.front())) {
      fail(s, "accepted flit is not the next one sent", seq_of(hdr));
    } else {
      far.in_flight.pop_front();
    }
    ++side.accepted;
  }

  // Ack, nak and errors
  const int outstanding = side.outstanding();
  const bool check = live && active;
  const int ack = ack_of(hdr);
  const bool ack_ok = mod64(ack - side.acked) <= outstanding;
  const bool ack_apply = check && ack_ok && !req && !clean;
  const bool nak = ack_apply && nak_of(hdr);
  if (nak && active) {
    const long limit = cfg_.timeout == 0 ? kDefaultTimeout : cfg_.timeout;
    nak_cycle_ = cycle_;
    nak_waited_ = cycle_ - side.timer_base - 1;
    if (outstanding != 0 && nak_waited_ >= limit) ++coincidences_;
    if (check_nak_start_ && mod64(ack + 1) != side.next_seq) side.nak_replay_from = mod64(ack + 1);
  }

  // Time the acks that advance side A's acked from the last timer restart
  if (s == 0 && ack_apply && ack != side.acked) {
    const long limit = cfg_.timeout == 0 ? kDefaultTimeout : cfg_.timeout;
    ack_cycle_ = cycle_;
    ack_waited_ = cycle_ - side.timer_base - 1;
    if (outstanding != 0 && ack_waited_ >= limit) ++ack_coincidences_;
  }
  const bool req_ok = mod64(side.req_seq - 1 - side.acked) <= outstanding;
  side.expect_crc_err = rx_valid && !crc_ok;
  side.expect_nak_rcvd = nak;
  side.expect_proto = (good && !nul && !init && !seqd) || (check && !ack_ok) ||
                      (req && !clean && !req_ok);
  if (req && req_ok && side.req_seq != side.next_seq) side.first_replay = side.req_seq;
  side.expect_replay = (req && req_ok && side.req_seq != side.next_seq) ||
                       (!req && nak && mod64(ack + 1) != side.next_seq);
  side.expect_lost = clean ? outstanding : 0;
  side.cleaning = clean;

  // Record what the transmit stage builds from the current state
  side.sent_any = init_out || active;
  side.sent_init = init_out;
  side.built_exp = side.exp;
  side.built_nak = side.nak_pend;
  side.built_fresh = side.fresh;
  side.built_cleaned = side.state == LinkState::kCleaned;
  side.built_next_seq = side.next_seq;
  side.built_acked = side.acked;

  // Body handshake
  const bool ready = dut.o_body_ready;
  if (ready && (!active || init_out || clean)) fail(s, "o_body_ready while the link is not open");
  if (ready && outstanding == kWindow) fail(s, "o_body_ready with a full window");
  if (active && outstanding == kWindow) ++side.window_full;
  side.took_body = side.body_valid && ready;
  if (side.took_body) {
    side.taken = side.body;
    side.taken.seq = side.next_seq;
    side.copy[side.next_seq] = side.taken;
    side.copy_valid[side.next_seq] = true;
    side.in_flight.push_back(side.taken);
    side.next_seq = mod64(side.next_seq + 1);
    side.body_valid = false;
  }

  // Advance the mirror
  const int acked_before = side.acked;
  if (!active || outstanding == 0) side.timer_base = cycle_;
  if (clean) {
    side.acked = 63;
  } else if (req) {
    if (req_ok) side.acked = mod64(side.req_seq - 1);
  } else if (ack_apply) {
    side.acked = ack;
  }
  if (side.acked != acked_before) side.timer_base = cycle_;
  if (side.acked != acked_before || clean || req) side.replays_unacked = 0;
  side.req_taken = req;
  const bool nak_sent = active && !init_out && side.nak_pend;
  side.nak_pend = side.nak_pend && !nak_sent;
  const int dist = mod64(seq_of(hdr) - side.exp);
  const bool gap = check && dist != 0 && dist < 32;
  const bool loss = (rx_valid && !crc_ok && active) || gap;
  if (clean || !active) {
    side.episode = false;
    side.nak_pend = false;
    if (clean) {
      side.exp = 0;
      side.next_seq = 0;
      side.copy_valid.fill(false);
    }
  } else if (check && dist == 0) {
    // A good NUL or flit at exp ends the episode
    if (accept) side.exp = mod64(side.exp + 1);
    side.episode = false;
    side.nak_pend = false;
  } else if (loss) {
    if (!side.episode) side.nak_pend = true;
    side.episode = true;
  }
}

// Decide the link-control inputs of the next cycle
void Bench::step_link_control(int s) {
  Side& side = side_[s];
  Vmh_retry& dut = *side.dut;
  side.req_now = false;
  if (side.in_reset()) return;
  const bool early = side.early_wait > 0;
  const bool rx_init = dut.o_rx_init;
  const uint64_t info = dut.o_rx_init_info;
  const int info_exp = static_cast<int>(info & 0x3f);
  const bool info_fresh = (info >> 8) & 1;
  const bool info_cleaned = (info >> 9) & 1;
  switch (side.state) {
    case LinkState::kDown:
      if (--side.down_timer <= 0) side.state = LinkState::kInit;
      break;
    case LinkState::kInit:
      if (rx_init) {
        side.redo = side.fresh || info_fresh;
        side.far_exp = info_exp;
        side.state = LinkState::kCleaning;
      }
      break;
    case LinkState::kCleaning:
      side.state = LinkState::kCleaned;
      break;
    case LinkState::kCleaned:
      if (early) {
        if (--side.early_wait == 0) {
          side.state = LinkState::kActive;
          side.fresh = false;
        }
      } else if (rx_init && info_cleaned) {
        side.far_exp = info_exp;
        go_active(side);
      } else if (dut.o_rx_good) {
        go_active(side);
      }
      break;
    case LinkState::kActive:
      if (rx_init && !info_cleaned) side.state = LinkState::kInit;
      break;
  }
}

// Check the registered word and events after the edge
void Bench::check_transmit(int s) {
  Side& side = side_[s];
  Vmh_retry& dut = *side.dut;
  Word word;
  for (int i = 0; i < kWords; ++i) word.w[i] = dut.o_tx_word[i];
  const bool valid = dut.o_tx_valid;

  if (side.in_reset_cycle) {
    if (valid || dut.o_evt_crc_err || dut.o_evt_nak_sent || dut.o_evt_replay ||
        dut.o_proto_err || dut.o_retrain_req || dut.o_evt_lost_flits) {
      fail(s, "output active after a reset cycle");
    }
    channel_[s].push_back(word);
    channel_valid_[s].push_back(false);
    channel_[s].pop_front();
    channel_valid_[s].pop_front();
    return;
  }

  if (valid != side.sent_any) fail(s, "o_tx_valid differs from the link state", side.sent_any);
  bool replayed = false;
  bool nak_word = false;
  if (valid) {
    ++side.words_sent;
    const uint32_t hdr = word.hdr();
    if (!word.crc_ok()) fail(s, "transmitted CRC differs from zlib", word.w[15]);
    if (side.sent_init) {
      const uint64_t info = word.beat(0);
      const uint64_t want = uint64_t(side.built_exp) | (uint64_t(side.built_fresh) << 8) |
                            (uint64_t(side.built_cleaned) << 9);
      if (hdr != uint32_t(kFmtInit)) fail(s, "INIT header not zero outside fmt", hdr);
      if (info != want) fail(s, "INIT payload differs", static_cast<long>(info));
      for (int i = 1; i < kBodyWords - 2; ++i) {
        if (word.w[2 + i] != 0) fail(s, "INIT beats above 0 not zero");
      }
    } else {
      const int seq = seq_of(hdr);
      nak_word = nak_of(hdr);
      if (fmt_of(hdr) == kFmtInit) fail(s, "INIT sent while active");
      if (ack_of(hdr) != mod64(side.built_exp - 1)) fail(s, "ack is not exp - 1", ack_of(hdr));
      if (nak_word != side.built_nak) fail(s, "nak differs from the episode rule", side.built_nak);
      if (fmt_of(hdr) == kFmtNul) {
        if (side.nul_seq >= 0 && seq != side.nul_seq) fail(s, "NUL changes the promised seq", seq);
        side.nul_seq = seq;
      } else {
        if (side.nul_seq >= 0 && seq != side.nul_seq) fail(s, "flit after a NUL breaks its seq", seq);
        side.nul_seq = -1;
      }
      if (side.first_replay >= 0 && fmt_of(hdr) != kFmtNul) {
        if (side.took_body || seq != side.first_replay) fail(s, "replay after bring-up starts elsewhere", seq);
        side.first_replay = -1;
      }
      if (side.took_body) {
        if (seq != side.taken.seq || !same_body(word, side.taken)) {
          fail(s, "new flit differs from the body taken", seq);
        }
      } else if (fmt_of(hdr) == kFmtNul) {
        if ((hdr & ~kFreshMask) != uint32_t(kFmtNul)) fail(s, "NUL has stray header bits", hdr);
        for (int i = 1; i < kBodyWords; ++i) {
          if (word.w[i] != 0) fail(s, "NUL payload not zero");
        }
        const int span = mod64(side.built_next_seq - side.built_acked - 1);
        if (mod64(seq - side.built_acked - 1) > span) fail(s, "NUL seq outside the window", seq);
      } else if (!is_seqd(hdr)) {
        fail(s, "reserved fmt sent", fmt_of(hdr));
      } else {
        replayed = true;
        const bool recent = mod64(side.built_next_seq - 1 - seq) < kWindow;
        if (!recent || !side.copy_valid[seq] || !same_body(word, side.copy[seq])) {
          fail(s, "replayed flit differs from the flit first sent", seq);
        }
        if (side.nak_replay_from >= 0) {
          if (seq != side.nak_replay_from) fail(s, "replay after a NAK does not start at its ack + 1", seq);
          side.nak_replay_from = -1;
        }
        if (seq == 0 && side.last_replayed && side.last_replayed_seq == 63) ++side.wrap_replays;
        if (side.last_replayed && seq != mod64(side.last_replayed_seq + 1)) ++side.skips;
        side.last_replayed_seq = seq;
      }
    }
  }
  side.last_replayed = replayed;

  // Events
  if (dut.o_evt_replayed_flit != replayed) fail(s, "o_evt_replayed_flit differs", replayed);
  if (dut.o_evt_nak_sent != (valid && nak_word)) fail(s, "o_evt_nak_sent differs");
  if (dut.o_evt_crc_err != side.expect_crc_err) fail(s, "o_evt_crc_err differs");
  if (dut.o_evt_nak_rcvd != side.expect_nak_rcvd) fail(s, "o_evt_nak_rcvd differs");
  if (dut.o_proto_err != side.expect_proto) fail(s, "o_proto_err differs", side.expect_proto);
  if (side.expect_replay && !dut.o_evt_replay) fail(s, "no o_evt_replay after a NAK or request");
  if (dut.o_evt_lost_flits != side.expect_lost) fail(s, "o_evt_lost_flits differs", side.expect_lost);
  if (dut.o_evt_timeout && !dut.o_evt_replay) fail(s, "timeout without a replay");
  if (dut.o_evt_timeout && dut.o_evt_nak_rcvd) {
    fail(s, "replay timeout counted for a replay that a NAK of the same cycle started");
  }

  side.crc_errors += dut.o_evt_crc_err;
  side.naks_sent += dut.o_evt_nak_sent;
  side.naks_rcvd += dut.o_evt_nak_rcvd;
  side.replays += dut.o_evt_replay;
  side.replayed_flits += dut.o_evt_replayed_flit;
  side.timeouts += dut.o_evt_timeout;
  side.proto_errors += dut.o_proto_err;
  side.retrain_reqs += dut.o_retrain_req;

  // A clean-up discards unacknowledged flits, which bounds what the far side missed
  if (side.cleaning) {
    ++side.cleans;
    side.lost += dut.o_evt_lost_flits;
    if (static_cast<long>(side.in_flight.size()) > side.expect_lost) {
      fail(s, "more flits undelivered than reported lost", static_cast<long>(side.in_flight.size()));
    }
    side.in_flight.clear();
  }

  // Time the first timeout of an ack blackout from the last timer restart
  if (s == 1 - cfg_.burst_dir && burst_start_ >= 0 && !burst_timed_out_ && dut.o_evt_timeout) {
    const long limit = cfg_.timeout == 0 ? kDefaultTimeout : cfg_.timeout;
    const long waited = cycle_ - side.timer_base - 1;
    burst_timed_out_ = true;
    ++timeout_checks_;
    std::printf("tb_retry: cycle %ld, timeout after %ld cycles without progress (limit %ld)\n",
                cycle_, waited, limit);
    if (waited != limit) fail(s, "timeout does not match the limit", waited);
  }
  if (dut.o_evt_replay || dut.o_evt_replayed_flit) side.timer_base = cycle_;
  // A NAK or timeout may overtake the NUL sent in its own cycle, a bring-up request may not
  if ((dut.o_evt_replay && !side.req_taken) || !valid || side.sent_init) side.nul_seq = -1;

  // Retrain on the first replay beyond the limit
  bool over_limit = false;
  if (dut.o_evt_replay && !side.req_taken) {
    ++side.replays_unacked;
    over_limit = side.replays_unacked > cfg_.limit;
  }
  if (dut.o_retrain_req != over_limit) fail(s, "o_retrain_req differs from the replay limit", side.replays_unacked);

  if (dut.o_retrain_req || dut.o_proto_err) link_drop_ = true;

  channel_[s].push_back(word);
  channel_valid_[s].push_back(valid);
  channel_[s].pop_front();
  channel_valid_[s].pop_front();
}

void Bench::cycle(bool traffic, bool errors) {
  // Offer bodies
  for (auto& side : side_) {
    if (traffic && !side.body_valid && !side.in_reset() &&
        uniform(rng_) < cfg_.load[side.index]) {
      make_body(side);
      side.body_valid = true;
    }
  }

  // Present the channel words and evaluate
  Word rx[2];
  bool rx_valid[2];
  const Config saved = cfg_;
  if (!errors) {
    cfg_.corrupt[0] = cfg_.corrupt[1] = 0;
    cfg_.nak_loss = cfg_.wrap = cfg_.forge = false;
  }
  for (int s = 0; s < 2; ++s) rx[s] = receive_word(s, rx_valid[s]);
  cfg_ = saved;
  for (int s = 0; s < 2; ++s) {
    side_[s].dut->i_clk = 0;
    drive(s, rx[s], rx_valid[s]);
    side_[s].dut->eval();
  }
  for (int s = 0; s < 2; ++s) check_receive(s, rx[s], rx_valid[s]);
  for (int s = 0; s < 2; ++s) step_link_control(s);

  // Clock edge
  for (auto& side : side_) {
    side.dut->i_clk = 1;
    side.dut->eval();
  }
  link_drop_ = false;
  for (int s = 0; s < 2; ++s) check_transmit(s);
  for (auto& side : side_) {
    if (side.reset_left > 0) --side.reset_left;
  }
  if (link_drop_ && (side_[0].active() || side_[1].active())) {
    std::printf("tb_retry: cycle %ld, retrain after a retrain request or protocol error\n",
                cycle_);
    link_down();
  }
  ++cycle_;
}

bool Bench::drained() const {
  for (const auto& side : side_) {
    if (!side.active() || side.body_valid || !side.in_flight.empty() || side.outstanding() != 0) {
      return false;
    }
  }
  return true;
}

bool Bench::goal(const char* what, long value, long target) {
  if (value >= target) return true;
  std::printf("ERROR goal not reached: %s %ld, needed %ld\n", what, value, target);
  ++errors_;
  return false;
}

int Bench::run() {
  std::printf("tb_retry: case %s, delay %d, %ld cycles\n", cfg_.name.c_str(), cfg_.delay,
              cfg_.cycles);
  for (int s = 0; s < 2; ++s) start_reset(s);

  // Traffic with errors, bursts, retrains and resets
  long next_burst = cfg_.burst_every;
  for (long n = 0; n < cfg_.cycles; ++n) {
    if (cfg_.burst_every > 0 && cycle_ == next_burst) {
      burst_start_ = cycle_;
      burst_timed_out_ = false;
      std::printf("tb_retry: cycle %ld, corrupting every word from side %c for %ld cycles\n",
                  cycle_, 'A' + cfg_.burst_dir, cfg_.burst_length);
    }
    if (burst_start_ >= 0 && cycle_ == burst_start_ + cfg_.burst_length) {
      burst_start_ = -1;
      next_burst = cycle_ + cfg_.burst_every;
    }
    if (cfg_.retrain_every > 0 && n > 0 && n % cfg_.retrain_every == 0) {
      std::printf("tb_retry: cycle %ld, forced retrain of both sides\n", cycle_);
      link_down();
    }
    if (cfg_.reset_every > 0 && n > 0 && n % cfg_.reset_every == 0) {
      start_reset(static_cast<int>((n / cfg_.reset_every) % 2));
    }
    cycle(true, true);
    if (n % 10000 == 9999) {
      std::printf("tb_retry: cycle %ld, accepted A %ld B %ld, replays A %ld B %ld, errors %ld\n",
                  cycle_, side_[0].accepted, side_[1].accepted, side_[0].replays,
                  side_[1].replays, errors_);
    }
  }

  // Drain without errors
  burst_start_ = -1;
  long waited = 0;
  while (!drained() && waited < kDrainLimit) {
    cycle(false, false);
    ++waited;
  }
  std::printf("tb_retry: drain took %ld cycles\n", waited);
  if (!drained()) fail(0, "link did not drain", waited);

  // Report
  for (const auto& side : side_) {
    std::printf(
        "tb_retry: side %c accepted %ld words %ld crc %ld nak sent %ld rcvd %ld replays %ld "
        "replayed %ld timeouts %ld wrap %ld skips %ld full %ld retrain %ld cleans %ld lost %ld "
        "proto %ld\n",
        'A' + side.index, side.accepted, side.words_sent, side.crc_errors, side.naks_sent,
        side.naks_rcvd, side.replays, side.replayed_flits, side.timeouts, side.wrap_replays, side.skips,
        side.window_full, side.retrain_reqs, side.cleans, side.lost, side.proto_errors);
  }
  const Side& a = side_[0];
  const Side& b = side_[1];
  goal("accepted flits", a.accepted + b.accepted, cfg_.cycles / 10);
  goal("replays", a.replays + b.replays, cfg_.min_replays);
  goal("timeouts", a.timeouts + b.timeouts, cfg_.min_timeouts);
  goal("replays across the seq wrap", a.wrap_replays + b.wrap_replays, cfg_.min_wrap_replays);
  goal("cycles with a full window", a.window_full + b.window_full, cfg_.min_window_full);
  goal("retrain requests", a.retrain_reqs + b.retrain_reqs, cfg_.min_retrains);
  goal("clean-ups", a.cleans + b.cleans, cfg_.min_cleans);
  goal("protocol errors", a.proto_errors + b.proto_errors, cfg_.min_proto);
  goal("crc errors", a.crc_errors + b.crc_errors, cfg_.min_crc_errors);
  goal("timeout measurements", timeout_checks_, cfg_.min_timeout_checks);
  goal("replays skipping acknowledged flits", a.skips + b.skips, cfg_.min_skips);
  if (cfg_.forge && a.proto_errors != forged_) fail(0, "protocol errors differ from forged words", forged_);
  if (cfg_.error_free && a.replays + b.replays + a.crc_errors + b.crc_errors != 0) {
    fail(0, "replay or CRC error on an error-free link");
  }

  for (auto& side : side_) side.dut->final();
  if (errors_ != 0) {
    std::printf("FAIL tb_retry %s: %ld errors\n", cfg_.name.c_str(), errors_);
    return 1;
  }
  std::printf("PASS tb_retry %s\n", cfg_.name.c_str());
  return 0;
}

// Run idle cycles until both sides are active with nothing outstanding
bool Bench::wait_drained() {
  long waited = 0;
  while (!drained() && waited < kDrainLimit) {
    cycle(false, false);
    ++waited;
  }
  if (!drained()) fail(0, "link did not drain", waited);
  return drained();
}

// Send one flit from side A, corrupt it on the way, and wait for the NAK replay to finish
bool Bench::nak_episode(long& waited) {
  Side& a = side_[0];
  const long replays = a.replays;
  const long timeouts = a.timeouts;
  const long naks = a.naks_rcvd;
  make_body(a);
  a.body_valid = true;
  aim_[0] = true;
  nak_cycle_ = -1;
  if (!wait_drained()) return false;
  if (nak_cycle_ < 0) {
    fail(0, "no NAK reached side A");
    return false;
  }
  waited = nak_waited_;
  std::printf("tb_retry: cycle %ld, NAK for seq %d after %ld cycles, timeout %d, replays %ld, "
              "timeouts %ld\n",
              nak_cycle_, aimed_seq_, waited, cfg_.timeout, a.replays - replays,
              a.timeouts - timeouts);

  // One replay, counted as a NAK replay
  if (a.naks_rcvd - naks != 1) fail(0, "NAKs received in the episode", a.naks_rcvd - naks);
  if (a.replays - replays != 1) fail(0, "replays started in the episode", a.replays - replays);
  if (a.timeouts != timeouts) fail(0, "timeouts counted in the episode", a.timeouts - timeouts);
  if (a.nak_replay_from >= 0) fail(0, "no replayed flit after the NAK", a.nak_replay_from);
  return true;
}

// Aim NAKs at the cycle in which the replay timeout of their flit expires
int Bench::run_nak_timeout() {
  std::printf("tb_retry: case %s, delay %d, %ld episodes\n", cfg_.name.c_str(), cfg_.delay,
              cfg_.nak_timeout_episodes);
  cfg_.load[0] = cfg_.load[1] = 0.0;
  for (int s = 0; s < 2; ++s) start_reset(s);
  wait_drained();
  check_nak_start_ = true;

  // Measure the NAK round trip with a timeout far beyond it
  long waited = 0;
  bool running = errors_ == 0 && nak_episode(waited);
  if (running && coincidences_ != 0) fail(0, "NAK met the timeout while measuring", waited);

  // Set the timeout to the round trip, so that every NAK arrives as the timer expires
  cfg_.timeout = static_cast<int>(waited);
  for (long n = 0; n < cfg_.nak_timeout_episodes && running; ++n) {
    long again = 0;
    running = nak_episode(again);
    if (running && again != waited) fail(0, "NAK round trip changed", again);
  }

  std::printf("tb_retry: %ld NAKs met the replay timeout in %ld episodes\n", coincidences_,
              cfg_.nak_timeout_episodes);
  goal("NAKs in the cycle of the replay timeout", coincidences_, cfg_.nak_timeout_episodes);
  for (auto& side : side_) side.dut->final();
  if (errors_ != 0) {
    std::printf("FAIL tb_retry %s: %ld errors\n", cfg_.name.c_str(), errors_);
    return 1;
  }
  std::printf("PASS tb_retry %s\n", cfg_.name.c_str());
  return 0;
}

// Send one flit from side A and wait until its ack has come back
bool Bench::ack_episode(long& waited) {
  Side& a = side_[0];
  const long replays = a.replays;
  const long timeouts = a.timeouts;
  make_body(a);
  a.body_valid = true;
  ack_cycle_ = -1;
  if (!wait_drained()) return false;
  if (ack_cycle_ < 0) {
    fail(0, "no ack reached side A");
    return false;
  }
  waited = ack_waited_;
  std::printf("tb_retry: cycle %ld, ack after %ld cycles, timeout %d, replays %ld, timeouts %ld\n",
              ack_cycle_, waited, cfg_.timeout, a.replays - replays, a.timeouts - timeouts);

  // An ack that meets the timeout starts no replay
  if (a.replays != replays) fail(0, "replays started in the episode", a.replays - replays);
  if (a.timeouts != timeouts) fail(0, "timeouts counted in the episode", a.timeouts - timeouts);
  return true;
}

// Aim acks at the cycle in which the replay timeout of their flit expires
int Bench::run_ack_timeout() {
  std::printf("tb_retry: case %s, delay %d, %ld episodes\n", cfg_.name.c_str(), cfg_.delay,
              cfg_.ack_timeout_episodes);
  cfg_.load[0] = cfg_.load[1] = 0.0;
  for (int s = 0; s < 2; ++s) start_reset(s);
  wait_drained();

  // Measure the ack round trip with a timeout far beyond it
  long waited = 0;
  bool running = errors_ == 0 && ack_episode(waited);
  if (running && ack_coincidences_ != 0) fail(0, "ack met the timeout while measuring", waited);

  // Set the timeout to the round trip, so that every ack arrives as the timer expires
  cfg_.timeout = static_cast<int>(waited);
  for (long n = 0; n < cfg_.ack_timeout_episodes && running; ++n) {
    long again = 0;
    running = ack_episode(again);
    if (running && again != waited) fail(0, "ack round trip changed", again);
  }

  std::printf("tb_retry: %ld acks met the replay timeout in %ld episodes\n", ack_coincidences_,
              cfg_.ack_timeout_episodes);
  goal("acks in the cycle of the replay timeout", ack_coincidences_, cfg_.ack_timeout_episodes);
  for (auto& side : side_) side.dut->final();
  if (errors_ != 0) {
    std::printf("FAIL tb_retry %s: %ld errors\n", cfg_.name.c_str(), errors_);
    return 1;
  }
  std::printf("PASS tb_retry %s\n", cfg_.name.c_str());
  return 0;
}

// Lower the timeout while a flit waits for its ack. The timer is not restarted by the change,
// so the flit times out as soon as it has waited the new value, counted from its own start.
int Bench::run_timeout_write() {
  std::printf("tb_retry: case %s, delay %d, %ld episodes\n", cfg_.name.c_str(), cfg_.delay,
              cfg_.timeout_write_episodes);
  cfg_.load[0] = cfg_.load[1] = 0.0;
  const int slow = cfg_.timeout;
  for (int s = 0; s < 2; ++s) start_reset(s);
  wait_drained();

  // Measure the ack round trip with the slow timeout
  long waited = 0;
  bool running = errors_ == 0 && ack_episode(waited);
  if (running && waited < 4) fail(0, "ack round trip too short to lower the timeout in", waited);

  Side& a = side_[0];
  for (long n = 0; n < cfg_.timeout_write_episodes && running; ++n) {
    // Let the flit wait, then lower the timeout to or below what it has waited, or just above
    const long before_write = 2 + n % (waited - 3);
    const long limit = n % 2 == 0 ? before_write - 1 : before_write + 1;
    const long timeouts = a.timeouts;
    const long replays = a.replays;
    make_body(a);
    a.body_valid = true;
    while (a.body_valid) cycle(false, false);
    const long sent = cycle_;
    while (cycle_ - sent < before_write) cycle(false, false);
    const long waited_at_write = cycle_ - a.timer_base - 1;
    cfg_.timeout = static_cast<int>(limit);
    long fired = -1;
    for (long k = 0; k < 8 && fired < 0; ++k) {
      cycle(false, false);
      if (a.timeouts != timeouts) fired = k;
    }
    cfg_.timeout = slow;
    running = wait_drained();

    // Expect one timeout in the first cycle in which the waited time reaches the new value
    const long expected = limit > waited_at_write ? limit - waited_at_write : 0;
    std::printf("tb_retry: waited %ld, timeout lowered to %ld, fired %ld cycles after the change, "
                "expected %ld\n",
                waited_at_write, limit, fired, expected);
    if (fired != expected) fail(0, "timeout after a lowered REPLAY_TIMEOUT at the wrong cycle", fired);
    if (a.timeouts - timeouts != 1) fail(0, "timeouts in the episode", a.timeouts - timeouts);
    if (a.replays - replays != 1) fail(0, "replays in the episode", a.replays - replays);
  }

  for (auto& side : side_) side.dut->final();
  if (errors_ != 0) {
    std::printf("FAIL tb_retry %s: %ld errors\n", cfg_.name.c_str(), errors_);
    return 1;
  }
  std::printf("PASS tb_retry %s\n", cfg_.name.c_str());
  return 0;
}

// Corrupt an idle NUL, then the first flit after a stretch of good NULs, and expect a NAK
// replay for the flit with the same round trip as for a flit alone
int Bench::run_idle_nak() {
  std::printf("tb_retry: case %s, delay %d, %ld episodes\n", cfg_.name.c_str(), cfg_.delay,
              cfg_.idle_nak_episodes);
  cfg_.load[0] = cfg_.load[1] = 0.0;
  for (int s = 0; s < 2; ++s) start_reset(s);
  wait_drained();
  check_nak_start_ = true;

  // Measure the NAK round trip of a flit alone
  long alone = 0;
  bool running = errors_ == 0 && nak_episode(alone);
  std::printf("tb_retry: NAK round trip of a flit alone %ld cycles\n", alone);

  Side& a = side_[0];
  Side& b = side_[1];
  for (long n = 0; n < cfg_.idle_nak_episodes && running; ++n) {
    // Corrupt one NUL from A, which B answers with one NAK and A replays nothing
    const long naks_sent = b.naks_sent;
    const long naks_rcvd = a.naks_rcvd;
    const long replays = a.replays;
    aim_nul_[0] = true;
    const long idle = 4 * cfg_.delay + 10 + 25 * n;
    for (long i = 0; i < idle; ++i) cycle(false, false);
    if (aim_nul_[0]) fail(0, "no NUL from side A to corrupt");
    std::printf("tb_retry: cycle %ld, corrupted NUL %ld, %ld idle cycles, NAKs sent by B %ld\n",
                cycle_, n, idle, b.naks_sent - naks_sent);
    if (b.naks_sent - naks_sent != 1) fail(1, "NAKs sent for a corrupted NUL", b.naks_sent - naks_sent);
    if (a.naks_rcvd - naks_rcvd != 1) fail(0, "NAKs received for a corrupted NUL", a.naks_rcvd - naks_rcvd);
    if (a.replays != replays) fail(0, "replay after the NAK of a corrupted NUL", a.replays - replays);

    // The flit after the good NULs must be NAKed, not timed out
    long again = 0;
    running = nak_episode(again);
    if (running && again != alone) fail(0, "NAK round trip after a corrupted NUL", again);
  }

  long timeouts = 0;
  for (const auto& side : side_) timeouts += side.timeouts;
  std::printf("tb_retry: %ld idle episodes, replay timeouts %ld\n", cfg_.idle_nak_episodes, timeouts);
  if (timeouts != 0) fail(0, "replay timeouts after corrupted idle words", timeouts);
  for (auto& side : side_) side.dut->final();
  if (errors_ != 0) {
    std::printf("FAIL tb_retry %s: %ld errors\n", cfg_.name.c_str(), errors_);
    return 1;
  }
  std::printf("PASS tb_retry %s\n", cfg_.name.c_str());
  return 0;
}

bool make_config(const std::string& name, Config& cfg) {
  cfg.name = name;
  if (name == "clean") {
    cfg.delay = 4;
    cfg.cycles = 20000;
    cfg.error_free = true;
  } else if (name == "errors") {
    cfg.delay = 8;
    cfg.cycles = 40000;
    cfg.load[0] = cfg.load[1] = 0.8;
    cfg.corrupt[0] = cfg.corrupt[1] = 0.01;
    cfg.min_replays = 50;
    cfg.min_crc_errors = 100;
  } else if (name == "short") {
    cfg.delay = 1;
    cfg.cycles = 30000;
    cfg.load[0] = 1.0;
    cfg.load[1] = 0.5;
    cfg.corrupt[0] = cfg.corrupt[1] = 0.02;
    cfg.timeout = 16;
    cfg.min_replays = 50;
  } else if (name == "nakloss") {
    cfg.delay = 8;
    cfg.cycles = 40000;
    cfg.load[0] = cfg.load[1] = 0.7;
    cfg.corrupt[0] = cfg.corrupt[1] = 0.005;
    cfg.nak_loss = true;
    cfg.timeout = 100;
    cfg.min_timeouts = 20;
  } else if (name == "timeout") {
    cfg.delay = 8;
    cfg.cycles = 30000;
    cfg.load[0] = 1.0;
    cfg.load[1] = 0.3;
    cfg.timeout = 0;
    cfg.burst_every = 3000;
    cfg.burst_length = 400;
    cfg.burst_dir = 1;
    cfg.min_timeouts = 5;
    cfg.min_timeout_checks = 5;
  } else if (name == "skip") {
    cfg.delay = 4;
    cfg.cycles = 30000;
    cfg.load[0] = 1.0;
    cfg.load[1] = 0.3;
    cfg.timeout = 32;
    cfg.burst_every = 500;
    cfg.burst_length = 40;
    cfg.burst_dir = 1;
    cfg.min_skips = 20;
  } else if (name == "wrap") {
    cfg.delay = 8;
    cfg.cycles = 40000;
    cfg.load[0] = cfg.load[1] = 0.9;
    cfg.wrap = true;
    cfg.min_wrap_replays = 5;
  } else if (name == "deep") {
    cfg.delay = 32;
    cfg.cycles = 40000;
    cfg.load[0] = cfg.load[1] = 1.0;
    cfg.corrupt[0] = cfg.corrupt[1] = 0.003;
    cfg.timeout = 200;
    cfg.min_window_full = 100;
    cfg.min_replays = 10;
  } else if (name == "retrain") {
    cfg.delay = 8;
    cfg.cycles = 40000;
    cfg.load[0] = cfg.load[1] = 0.8;
    cfg.corrupt[0] = cfg.corrupt[1] = 0.002;
    cfg.retrain_every = 3333;
    cfg.early_request = true;
    cfg.min_replays = 10;
  } else if (name == "limit") {
    cfg.delay = 4;
    cfg.cycles = 20000;
    cfg.load[0] = cfg.load[1] = 0.8;
    cfg.timeout = 64;
    cfg.limit = 2;
    cfg.burst_every = 5000;
    cfg.burst_length = 1500;
    cfg.burst_dir = 1;
    cfg.min_retrains = 3;
  } else if (name == "reset") {
    cfg.delay = 8;
    cfg.cycles = 40000;
    cfg.load[0] = cfg.load[1] = 0.8;
    cfg.corrupt[0] = cfg.corrupt[1] = 0.002;
    cfg.reset_every = 5000;
    cfg.min_cleans = 14;
  } else if (name == "naktimeout") {
    cfg.delay = 6;
    cfg.cycles = 0;
    cfg.timeout = 1000;
    cfg.nak_timeout_episodes = 20;
  } else if (name == "acktimeout") {
    cfg.delay = 6;
    cfg.cycles = 0;
    cfg.timeout = 1000;
    cfg.ack_timeout_episodes = 20;
  } else if (name == "timeoutwrite") {
    cfg.delay = 6;
    cfg.cycles = 0;
    cfg.timeout = 1000;
    cfg.timeout_write_episodes = 12;
  } else if (name == "idlenak") {
    cfg.delay = 6;
    cfg.cycles = 0;
    cfg.timeout = 1000;
    cfg.idle_nak_episodes = 8;
  } else if (name == "forge") {
    cfg.delay = 4;
    cfg.cycles = 30000;
    cfg.load[0] = cfg.load[1] = 0.5;
    cfg.forge = true;
    cfg.min_proto = 19;
  } else {
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->commandArgs(argc, argv);
  std::string name = "clean";
  for (int i = 1; i + 1 < argc; ++i) {
    if (std::string(argv[i]) == "--case") name = argv[i + 1];
  }
  Config cfg;
  if (!make_config(name, cfg)) {
    std::printf("FAIL tb_retry: unknown case %s\n", name.c_str());
    return 2;
  }
  Bench bench(cfg, context.get());
  if (cfg.idle_nak_episodes > 0) return bench.run_idle_nak();
  if (cfg.nak_timeout_episodes > 0) return bench.run_nak_timeout();
  if (cfg.ack_timeout_episodes > 0) return bench.run_ack_timeout();
  if (cfg.timeout_write_episodes > 0) return bench.run_timeout_write();
  return bench.run();
}
