// Moosehead-D2D transaction-level model

#include "mh_tlm.h"

#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace mh {

// Rational time

int64_t gcd64(int64_t a, int64_t b) {
  if (a < 0) a = -a;
  if (b < 0) b = -b;
  while (b != 0) {
    int64_t r = a % b;
    a = b;
    b = r;
  }
  return a;
}

int64_t lcm64(int64_t a, int64_t b) { return a / gcd64(a, b) * b; }

Rat::Rat(int64_t n, int64_t d) {
  if (d < 0) {
    n = -n;
    d = -d;
  }
  int64_t g = gcd64(n, d);
  if (g == 0) g = 1;
  num = n / g;
  den = d / g;
}

std::string Rat::str() const {
  char text[64];
  if (den == 1) {
    snprintf(text, sizeof text, "%lld", (long long)num);
  } else {
    snprintf(text, sizeof text, "%lld/%lld (%.3f)", (long long)num, (long long)den, value());
  }
  return text;
}

bool operator<(const Rat &a, const Rat &b) {
  return (__int128)a.num * b.den < (__int128)b.num * a.den;
}

bool operator==(const Rat &a, const Rat &b) { return a.num == b.num && a.den == b.den; }

Rat operator+(const Rat &a, const Rat &b) {
  int64_t g = gcd64(a.den, b.den);
  int64_t den = a.den / g * b.den;
  return Rat(a.num * (den / a.den) + b.num * (den / b.den), den);
}

Rat operator-(const Rat &a, const Rat &b) { return a + Rat(-b.num, b.den); }

Rat rat_mod(const Rat &a, int64_t m) {
  int64_t span = m * a.den;
  int64_t n = a.num % span;
  if (n < 0) n += span;
  return Rat(n, a.den);
}

bool ratio_legal(int p, int q) {
  return p >= 1 && q >= 1 && p <= q && q <= 32 && 4 * p >= q && gcd64(p, q) == 1;
}

// Messages

bool Msg::operator==(const Msg &o) const {
  return data == o.data && len == o.len && last == o.last && nul == o.nul;
}

std::string Msg::str() const {
  std::ostringstream out;
  out << "len=" << len << " last=" << last << " nul=" << nul << " data=";
  char text[24];
  for (int b = kMsgBeats - 1; b >= 0; b--) {
    snprintf(text, sizeof text, "%016llx%s", (unsigned long long)data[b], b ? "_" : "");
    out << text;
  }
  return out.str();
}

Msg msg_from_port(const uint64_t data[kMsgBeats], int len) {
  Msg m;
  m.len = len;
  for (int b = 0; b <= len; b++) m.data[b] = data[b];
  return m;
}

bool msg_from_stream(const uint64_t data[kMsgBeats], unsigned keep, bool last, Msg &out) {
  out = Msg();
  out.last = last;

  // Drop a null transfer without TLAST
  if ((keep & 0xf) == 0) {
    if (!last) return false;
    out.nul = true;
    return true;
  }

  // Pack the kept granules from granule 0
  int n = 0;
  for (int g = 0; g < kMsgBeats; g++) {
    if ((keep >> g) & 1) out.data[n++] = data[g];
  }
  out.len = n - 1;
  return true;
}

unsigned stream_keep(const Msg &m) { return m.nul ? 0u : (1u << (m.len + 1)) - 1u; }

// Flits

uint32_t flit_crc(const uint8_t bytes[kFlitBytes]) {
  uLong crc = crc32(0L, Z_NULL, 0);
  return uint32_t(crc32(crc, bytes, 60));
}

bool flit_crc_ok(const uint8_t bytes[kFlitBytes]) {
  uint32_t stored = uint32_t(bytes[60]) | uint32_t(bytes[61]) << 8 | uint32_t(bytes[62]) << 16 |
                    uint32_t(bytes[63]) << 24;
  return stored == flit_crc(bytes);
}

Flit flit_decode(const uint8_t bytes[kFlitBytes]) {
  Flit f;
  for (int k = 0; k < kFlitBytes; k++) f.bytes[k] = bytes[k];
  f.hdr = uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 |
          uint32_t(bytes[3]) << 24;
  f.fmt = f.hdr & 0x3f;
  f.n1 = f.hdr & 7;
  f.n0 = (f.hdr >> 3) & 7;
  f.seq = (f.hdr >> 6) & 0x3f;
  f.ack = (f.hdr >> 12) & 0x3f;
  f.nak = (f.hdr >> 18) & 1;
  f.ends = (f.hdr >> 19) & 0x7f;
  f.cred0 = (f.hdr >> 26) & 3;
  f.cred1 = (f.hdr >> 28) & 3;
  f.scode = (f.hdr >> 30) & 3;
  for (int i = 0; i < kFlitSlots; i++) {
    uint64_t beat = 0;
    for (int k = 7; k >= 0; k--) beat = beat << 8 | bytes[4 + 8 * i + k];
    f.beat[i] = beat;
  }
  return f;
}

std::string flit_str(const Flit &f) {
  char text[160];
  snprintf(text, sizeof text,
           "hdr=%08x n0=%d n1=%d seq=%d ack=%d nak=%d ends=%02x cred0=%d cred1=%d scode=%d", f.hdr,
           f.n0, f.n1, f.seq, f.ack, f.nak, f.ends, f.cred0, f.cred1, f.scode);
  return text;
}

std::string flit_check(const Flit &f) {
  // Check INIT layout
  if (f.init()) {
    if (f.hdr != uint32_t(kFmtInit)) return "INIT header has bits set besides fmt";
    if (f.beat[0] & ~uint64_t(0x33f)) return "INIT slot 0 has reserved bits set";
    for (int i = 1; i < kFlitSlots; i++) {
      if (f.beat[i]) return "INIT payload slot " + std::to_string(i) + " is not zero";
    }
    return "";
  }

  // Check NUL layout
  if (f.nul()) {
    if (f.ends || f.cred0 || f.cred1 || f.scode) return "NUL carries end, credit or scode bits";
    for (int i = 0; i < kFlitSlots; i++) {
      if (f.beat[i]) return "NUL payload slot " + std::to_string(i) + " is not zero";
    }
    return "";
  }

  // Reject reserved codes
  if (!f.sequenced()) return "reserved fmt code " + std::to_string(f.fmt);

  // Check a sequenced flit
  int used = f.n0 + f.n1;
  for (int i = used; i < kFlitSlots; i++) {
    if (f.beat[i]) return "unused slot " + std::to_string(i) + " is not zero";
    if ((f.ends >> i) & 1) return "end bit set on unused slot " + std::to_string(i);
  }
  int stream_ends = 0;
  for (int i = f.n0; i < used; i++) stream_ends += (f.ends >> i) & 1;
  if (stream_ends > 1) return "more than one stream message ends in one flit";
  if (f.scode == 3) return "reserved stream end code 3";
  if (stream_ends == 0 && f.scode != 0) return "stream end code set without a stream end";
  if (used == 0 && f.cred0 == 0 && f.cred1 == 0) return "sequenced flit without beat or credit";
  return "";
}

// Channel model

void ChannelModel::accept(const Msg &m, const Rat &t) {
  Entry e;
  e.msg = m;
  e.accept_time = t;
  e.id = entries_.size();
  entries_.push_back(e);
}

std::string ChannelModel::deliver(const Msg &seen, Entry *entry_out) {
  if (delivered_ >= entries_.size()) return "message delivered that was never sent: " + seen.str();
  if (!(entries_[delivered_].msg == seen)) {
    size_t skipped = 0;
    std::string err = skip(loss_, delivered_, seen, &skipped);
    if (!err.empty() && !resume_later(loss_, delivered_, seen, &skipped)) return err;
    lost_ += skipped;
  } else {
    note_match(loss_, delivered_);
  }
  if (entry_out) *entry_out = entries_[delivered_];
  delivered_++;
  if (loss_.open && loss_.limit_fixed && delivered_ >= loss_.limit) loss_.open = false;
  return "";
}

std::string ChannelModel::wire(const Msg &seen) {
  if (wired_ >= entries_.size()) return "message on the wire that was never sent: " + seen.str();
  if (!(entries_[wired_].msg == seen)) {
    size_t skipped = 0;
    std::string err = skip(wire_loss_, wired_, seen, &skipped);
    if (!err.empty() && !resume_later(wire_loss_, wired_, seen, &skipped)) {
      return "on the wire, " + err;
    }
  } else {
    note_match(wire_loss_, wired_);
  }
  wired_++;
  if (wire_loss_.open && wire_loss_.limit_fixed && wired_ >= wire_loss_.limit) {
    wire_loss_.open = false;
  }
  return "";
}

// Skip one run of lost messages to reach the message seen, within the window
std::string ChannelModel::skip(LossWindow &window, size_t &next, const Msg &seen,
                               size_t *skipped) {
  const Entry &e = entries_[next];
  std::string wrong = "message " + std::to_string(e.id) + " delivered wrong\n  expected " +
                      e.msg.str() + "\n  seen     " + seen.str();
  if (!window.open) return wrong;
  if (next < window.keep) {
    return wrong + "\n  message " + std::to_string(e.id) + " was accepted before " +
           window.event + " and was not allowed to be lost";
  }
  if (window.anchored && next != window.keep) {
    return wrong + "\n  the messages that " + window.event + " may lose begin at message " +
           std::to_string(entries_[window.keep].id) + ", which was delivered";
  }
  size_t limit = window.limit_fixed ? window.limit : entries_.size();
  size_t last = std::min(next + window.max_lost, limit);
  bool at_limit = limit <= last && limit < entries_.size() && entries_[limit].msg == seen;
  if (window.suffix && !at_limit) {
    return wrong + "\n  and it is not message " + std::to_string(limit) + ", the first after " +
           "the newest messages that " + window.event + " may lose";
  }
  for (size_t j = window.suffix ? limit : next + 1; j <= last && j < entries_.size(); j++) {
    if (entries_[j].msg == seen) {
      *skipped = j - next;
      next = j;
      window.open = false;

      // Keep the later copies of an ambiguous message, such as a null placeholder
      window.resumed = j;
      window.copies.clear();
      for (size_t k = j + 1; k <= last && k < entries_.size(); k++) {
        if (entries_[k].msg == seen) window.copies.push_back(k);
      }
      return "";
    }
  }
  return wrong + "\n  and it is not a later message within the " +
         std::to_string(window.max_lost) + " that " + window.event + " may lose";
}

// Move a run that resumed on an ambiguous message to a later copy of it, when
// that copy and the messages after it explain every delivery since. Messages
// that are equal cannot be told apart, so the run of lost messages then
// reaches up to that copy, still within the window's limit. This is tried only
// after a skip from the expected message has failed, because the copies were
// listed when the ambiguous message matched, and a copy accepted later (such
// as a null placeholder accepted after a link reset) is missing from the list.
bool ChannelModel::resume_later(LossWindow &window, size_t &next, const Msg &seen,
                                size_t *skipped) {
  size_t since = next - window.resumed;
  for (size_t n = 0; n < window.copies.size(); n++) {
    size_t copy = window.copies[n];
    if (copy + since >= entries_.size() || !(entries_[copy + since].msg == seen)) continue;
    bool same = true;
    for (size_t k = 1; k < since && same; k++) {
      same = entries_[copy + k].msg == entries_[window.resumed + k].msg;
    }
    if (!same) continue;
    *skipped = copy - window.resumed;
    next = copy + since;
    window.resumed = copy;
    window.copies.erase(window.copies.begin(), window.copies.begin() + long(n) + 1);
    return true;
  }
  window.copies.clear();
  return false;
}

// Keep the later copies of a message that matched in order while a window is open, because
// it may be a copy accepted after a run of lost messages instead
void ChannelModel::note_match(LossWindow &window, size_t index) {
  if (!window.open || index < window.keep || !window.copies.empty()) return;
  size_t limit = window.limit_fixed ? window.limit : entries_.size();
  size_t last = std::min(index + window.max_lost, limit);
  for (size_t k = index + 1; k <= last && k < entries_.size(); k++) {
    if (entries_[k].msg == entries_[index].msg) window.copies.push_back(k);
  }
  if (!window.copies.empty()) window.resumed = index;
}

void ChannelModel::open_loss(const std::string &event, size_t keep, size_t max_lost,
                             bool fix_limit) {
  loss_.open = true;
  loss_.limit_fixed = fix_limit;
  loss_.keep = keep;
  loss_.limit = entries_.size();
  loss_.max_lost = max_lost;
  loss_.anchored = false;
  loss_.suffix = false;
  loss_.event = event;
  loss_.copies.clear();
  wire_loss_ = loss_;
  wire_loss_.keep = 0;
  if (fix_limit && delivered_ >= loss_.limit) loss_.open = false;
  if (fix_limit && wired_ >= wire_loss_.limit) wire_loss_.open = false;
}

// Fix the limit of a window at the messages accepted so far
void ChannelModel::fix_loss_limit() {
  for (LossWindow *window : {&loss_, &wire_loss_}) {
    if (window->limit_fixed) continue;
    window->limit_fixed = true;
    window->limit = entries_.size();
  }
  if (delivered_ >= loss_.limit) loss_.open = false;
  if (wired_ >= wire_loss_.limit) wire_loss_.open = false;
}

// Lower the limit of a window, so that no message from index limit on may be lost
void ChannelModel::cap_loss_limit(size_t limit) {
  for (LossWindow *window : {&loss_, &wire_loss_}) {
    window->limit = window->limit_fixed ? std::min(window->limit, limit) : limit;
    window->limit_fixed = true;
  }
  if (delivered_ >= loss_.limit) loss_.open = false;
  if (wired_ >= wire_loss_.limit) wire_loss_.open = false;
}

// Require the run of lost messages to begin at the first message not delivered yet, as when an
// event loses the head of the receiving queue
void ChannelModel::anchor_loss() {
  loss_.keep = std::max(loss_.keep, delivered_);
  loss_.anchored = true;
}

// Require the run of lost messages to end at the last message accepted before the limit, as
// when an event loses the newest messages in a queue
void ChannelModel::end_loss_at_limit() {
  loss_.suffix = true;
}

// Count messages still missing when the traffic has ended as lost, if the window allows it
std::string ChannelModel::close_loss() {
  size_t missing = entries_.size() - delivered_;
  if (missing == 0) {
    loss_.open = false;
    return "";
  }
  size_t limit = loss_.limit_fixed ? loss_.limit : entries_.size();
  if (!loss_.open || delivered_ < loss_.keep || entries_.size() > limit ||
      missing > loss_.max_lost || (loss_.anchored && delivered_ != loss_.keep)) {
    return std::to_string(missing) + " messages never delivered, from message " +
           std::to_string(entries_[delivered_].id);
  }
  lost_ += missing;
  delivered_ = entries_.size();
  loss_.open = false;
  return "";
}

// Wire monitor

void WireMonitor::reset_seq() {
  next_seq_ = 0;
  ack_seen_ = kSeqMod - 1;
  sent_valid_.fill(false);
  last_replayed_ = false;
  last_seq_ = -1;
}

// Restart sequence numbers and credits after a fresh bring-up, dropping unfinished messages
void WireMonitor::rebase() {
  reset_seq();
  for (int ch = 0; ch < kChannels; ch++) {
    if (!partial_[ch].empty()) model_[ch]->drop_wire_partial();
    partial_[ch].clear();
    returned[ch] = 0;
    started[ch] = 0;
    ended[ch] = 0;
  }
  fresh_rebases++;
}

std::string WireMonitor::take_beat(int ch, uint64_t beat, bool end, int scode) {
  std::vector<uint64_t> &part = partial_[ch];
  if (part.empty()) started[ch]++;
  part.push_back(beat);
  if (!end) {
    if (part.size() >= size_t(kMsgBeats)) return "message longer than four beats on the wire";
    return "";
  }

  // Rebuild the finished message
  Msg m;
  m.len = int(part.size()) - 1;
  for (size_t b = 0; b < part.size(); b++) m.data[b] = part[b];
  if (ch == kChStr) {
    m.last = scode == 1 || scode == 2;
    m.nul = scode == 2;
    if (m.nul && m.len != 0) return "null placeholder longer than one beat";
  }
  part.clear();
  ended[ch]++;
  return model_[ch]->wire(m);
}

// Messages that ended in new flits up to the one with this seq, which an ack of it covers
uint64_t WireMonitor::ended_through(int seq, int ch) const {
  if (!sent_valid_[seq]) return ended[ch];
  return ended_at_[seq][ch];
}

std::string WireMonitor::word(const Flit &f, WireMonitor &reverse, bool strict_nul_seq) {
  words++;
  split_tail = false;

  // Follow bring-up, and note whether it is fresh
  if (f.init()) {
    init_words++;
    last_replayed_ = false;
    if (active_seen && !bringing_up) {
      bringing_up = true;
      fresh_bring_up = false;
    }
    if (f.init_fresh()) {
      if (active_seen && uint64_t(fresh_allowed) <= fresh_rebases) {
        return "fresh INIT after the link was active, without a link reset of this die";
      }
      fresh_bring_up = true;
    }
    return "";
  }
  if (bringing_up) {
    bringing_up = false;
    if (fresh_bring_up || reverse.fresh_bring_up) rebase();
  }
  active_seen = true;

  // Check the acknowledgement against the flits sent the other way
  int span = (reverse.next_seq_ - 1 - ack_seen_ + 2 * kSeqMod) % kSeqMod;
  int step = (f.ack - ack_seen_ + kSeqMod) % kSeqMod;
  if (step > span) {
    return "ack " + std::to_string(f.ack) + " beyond the last flit sent the other way (" +
           std::to_string((reverse.next_seq_ + kSeqMod - 1) % kSeqMod) + ") or moved back from " +
           std::to_string(ack_seen_);
  }
  ack_seen_ = f.ack;
  if (f.nak) naks++;

  if (f.nul()) {
    nul_words++;
    last_replayed_ = false;
    if (strict_nul_seq && f.seq != next_seq_) {
      return "NUL seq " + std::to_string(f.seq) + ", next sequenced flit is " +
             std::to_string(next_seq_);
    }
    return "";
  }

  // Compare a replayed flit with its first transmission
  sequenced_seen = true;
  int behind = (next_seq_ - f.seq + kSeqMod) % kSeqMod;
  if (behind != 0) {
    if (!sent_valid_[f.seq]) {
      return "sequenced flit with seq " + std::to_string(f.seq) + " ahead of the next seq " +
             std::to_string(next_seq_);
    }
    const Flit &first = sent_[f.seq];
    const uint32_t fresh_mask = 0x7f000u;
    bool same = (first.hdr & ~fresh_mask) == (f.hdr & ~fresh_mask) && first.beat == f.beat;
    if (!same) {
      return "replay of seq " + std::to_string(f.seq) + " differs from the first transmission\n" +
             "  first  " + flit_str(first) + "\n  replay " + flit_str(f);
    }
    replayed_flits++;
    bool continued = last_replayed_ && f.seq == (last_seq_ + 1) % kSeqMod;
    if (!continued) replays++;
    if (continued && f.seq == 0) wrap_replays++;
    last_replayed_ = true;
    last_seq_ = f.seq;
    return "";
  }

  // Take a new flit
  new_flits++;
  last_replayed_ = false;
  last_seq_ = f.seq;
  sent_[f.seq] = f;
  sent_valid_[f.seq] = true;
  next_seq_ = (next_seq_ + 1) % kSeqMod;
  data_beats += f.n0 + f.n1;
  channel_beats[kChMsg] += f.n0;
  channel_beats[kChStr] += f.n1;

  // Return credits only for messages whose end this word's ack shows as accepted
  int cred[kChannels] = {f.cred0, f.cred1};
  for (int ch = 0; ch < kChannels; ch++) {
    returned[ch] += cred[ch];
    uint64_t freed = reverse.ended_through(f.ack, ch);
    if (returned[ch] > kRxCredits + freed) {
      return "channel " + std::to_string(ch) + " credits returned (" +
             std::to_string(returned[ch]) + ") exceed RX_CREDITS plus the messages that ended " +
             "in flits up to ack " + std::to_string(f.ack) + " (" + std::to_string(freed) + ")";
    }
  }

  // Rebuild messages beat by beat, noting a tail whose head went in an earlier flit
  size_t carried[kChannels] = {partial_[kChMsg].size(), partial_[kChStr].size()};
  for (int i = 0; i < f.n0 + f.n1; i++) {
    int ch = i < f.n0 ? kChMsg : kChStr;
    bool end = (f.ends >> i) & 1;
    if (end && carried[ch] > 0) split_tail = true;
    if (end) carried[ch] = 0;
    uint64_t before = started[ch];
    std::string err = take_beat(ch, f.beat[i], end, f.scode);
    if (!err.empty()) return err;
    if (started[ch] != before && started[ch] > reverse.returned[ch]) {
      return "channel " + std::to_string(ch) + " message started without a remote credit (" +
             std::to_string(started[ch]) + " started, " + std::to_string(reverse.returned[ch]) +
             " returned)";
    }
  }
  for (int ch = 0; ch < kChannels; ch++) ended_at_[f.seq][ch] = ended[ch];
  return "";
}

// Receive monitor

// Start over as a die does after its link reset
void ReceiveMonitor::reset() {
  active_ = false;
  fresh_ = true;
  cleaned_ = false;
  exp_ = 0;
  open_.fill(0);
}

// Begin a new bring-up, whose clean-up has not been done yet
void ReceiveMonitor::leave_active() {
  active_ = false;
  cleaned_ = false;
}

void ReceiveMonitor::link_down() { leave_active(); }

// Follow the die's own INITs, which carry its fresh flag and show it is not active
void ReceiveMonitor::own_word(const Flit &f) {
  if (!f.init()) return;
  if (active_) leave_active();
  if (f.init_fresh()) fresh_ = true;
}

void ReceiveMonitor::word(const Flit &f, bool crc_ok, uint64_t cycle) {
  if (!crc_ok || !flit_check(f).empty()) return;

  // Follow bring-up, and clean up at the first good INIT of a fresh one
  if (f.init()) {
    if (active_) {
      if (f.init_cleaned()) return;
      leave_active();
    }
    if (!cleaned_) {
      cleaned_ = true;
      if (fresh_ || f.init_fresh()) {
        CleanUp c;
        c.cycle = cycle;
        for (int ch = 0; ch < kChannels; ch++) {
          c.received_open[ch] = open_[ch] > 0;
          c.sent_open[ch] = own_->partial_open(ch);
        }
        cleanups.push_back(c);
        open_.fill(0);
        exp_ = 0;
      }
      return;
    }
    if (f.init_cleaned()) {
      active_ = true;
      fresh_ = false;
    }
    return;
  }

  // Become active on the first NUL or sequenced flit after the clean-up, without taking it
  if (!active_) {
    if (cleaned_) {
      active_ = true;
      fresh_ = false;
    }
    return;
  }
  if (f.nul() || f.seq != exp_) return;

  // Take the beats of a flit in sequence
  accepted++;
  exp_ = (exp_ + 1) % kSeqMod;
  for (int i = 0; i < f.n0 + f.n1; i++) {
    int ch = i < f.n0 ? kChMsg : kChStr;
    open_[ch] = (f.ends >> i) & 1 ? 0 : open_[ch] + 1;
  }
}

// Latency bounds

LatencyBounds latency_bounds(int pa, int qa, int pb, int qb) {
  LatencyBounds b;
  Rat fab_a(qa, pa), fab_b(qb, pb);
  b.requirement_ab = Rat(8) + fab_a + fab_b;
  b.requirement_bb = Rat(8) + fab_b + fab_b;
  b.specification = Rat(8) + fab_b;
  return b;
}

}  // namespace mh
