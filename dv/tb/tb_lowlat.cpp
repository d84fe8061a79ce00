// Low-latency class under stream load

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "mh_d2d_regs.h"
#include "tb_case.h"
#include "tb_regs.h"

namespace tb {

namespace {

// Smallest integer at or above a time
int64_t ceil_rat(const Rat &t) {
  int64_t whole = t.num / t.den;
  if (whole * t.den < t.num) whole++;
  return whole;
}

// First fabric edge of a die at or after a link edge
Rat first_edge_at(const BenchConfig &cfg, int die, int64_t link_edge) {
  int64_t p = cfg.p[die], q = cfg.q[die];
  int64_t offset = (link_edge - cfg.phase[die] % q) * p;
  int64_t index = offset >= 0 ? (offset + q - 1) / q : -((-offset) / q);
  return Rat(int64_t(cfg.phase[die] % q) * p + index * q, p);
}

// Uncontended latency by the steps of the data path, without the PHY delay. The transmit queue
// is written at the first link edge at or after F + T, the receive buffer four link edges and
// the PHY later, and the port shows the message from the first fabric edge paired after that.
Rat predicted_latency(const BenchConfig &cfg, int receiver, const Rat &accept) {
  int64_t queue_write = ceil_rat(accept + Rat(1));
  int64_t buffer_write = queue_write + 4 + cfg.delay;
  Rat visible = first_edge_at(cfg, receiver, buffer_write + 2);
  return visible - accept - Rat(cfg.delay);
}

// Print the messages of the channel that became valid after a late message was accepted
void show_ahead(const Bench &bench, size_t first, size_t late) {
  const LatencySample &s = bench.latencies[late];
  for (size_t j = first; j <= late; j++) {
    const LatencySample &m = bench.latencies[j];
    if (m.die != s.die || m.channel != s.channel || m.visible < s.accept) continue;
    printf("    message %llu%s accepted at t=%s, valid after t=%s\n", (unsigned long long)m.id,
           m.low_latency ? " (low-latency)" : "", m.accept.str().c_str(), m.visible.str().c_str());
  }
}

// Link cycles by which a credit return may reach the packer later than the check stage. A credit
// accepted at the check stage can be spent in the next cycle, so none is allowed.
constexpr int64_t kCreditSlack = 0;

// One message of the transmit queue as the testbench follows it
struct QueuedMessage {
  uint64_t id = 0;
  int64_t queued_at = 0;
  int beats = 0;
  int sent = 0;
  bool low_latency = false;
};

// Message beats that the arbitration can send in one flit body
struct Sendable {
  int beats = 0;
  int need = 0;
  bool earlier_ahead = false;
  std::vector<size_t> low_latency;
  std::vector<size_t> credit_held;
};

// Priority check of one direction
struct PriorityReport {
  size_t bodies = 0;
  size_t behind = 0;
  size_t undecided = 0;
  size_t after_stall = 0;
  size_t after_stall_checked = 0;
  size_t stalls = 0;
  size_t credit_stops = 0;
  size_t replayed = 0;
  std::set<uint64_t> stall_held;
  size_t after_credit_stop = 0;
  std::set<uint64_t> credit_held;
  size_t failures = 0;
  int64_t fewest_credits = INT64_MAX;
  std::set<uint64_t> crowded;
  std::set<uint64_t> failed;
  std::string first_failure;
};

// Walk the queue from its head up to seven beats, stopping before a start without a credit
Sendable sendable_beats(const std::vector<QueuedMessage> &queue, size_t head, size_t tail,
                        int64_t credits) {
  Sendable out;
  for (size_t i = head; i < tail && out.beats < mh::kFlitSlots; i++) {
    const QueuedMessage &m = queue[i];
    if (m.sent == 0) {
      if (credits <= 0) {
        for (size_t j = i; j < tail; j++) {
          if (queue[j].low_latency) out.credit_held.push_back(j);
        }
        break;
      }
      credits--;
    }
    int before = out.beats;
    out.beats += std::min(m.beats - m.sent, mh::kFlitSlots - out.beats);
    if (!m.low_latency) continue;
    if (out.need == 0 && before > 0) out.earlier_ahead = true;
    out.need = out.beats;
    out.low_latency.push_back(i);
  }
  return out;
}

// Show the head of the queue
std::string queue_str(const std::vector<QueuedMessage> &queue, size_t head, size_t tail) {
  std::string text;
  for (size_t i = head; i < tail && i < head + 4; i++) {
    const QueuedMessage &m = queue[i];
    text += " " + std::to_string(m.id) + (m.low_latency ? "(LL)" : "") + ":" +
            std::to_string(m.beats - m.sent) + "/" + std::to_string(m.beats);
  }
  return text.empty() ? " none" : text;
}

// Follow the transmit queue of one die through the window and hold every flit body built while
// a low-latency beat is sendable to the priority of the class. A body leaves as the word two
// link edges after its build, and a credit return counts from the far die's check stage.
bool check_priority(const BenchConfig &cfg, Bench &bench, int sender, size_t first,
                    size_t last, uint64_t start, uint64_t end, int64_t credits_at_start,
                    PriorityReport &report) {
  int receiver = 1 - sender;
  std::string direction = std::string("die ") + kDieName[sender] + " to " + kDieName[receiver];

  // List the sender's messages in accept order
  std::vector<QueuedMessage> queue;
  for (size_t i = first; i < last; i++) {
    const LatencySample &s = bench.latencies[i];
    if (s.die != receiver || s.channel != mh::kChMsg) continue;
    QueuedMessage m;
    m.id = s.id;
    m.queued_at = ceil_rat(s.accept + Rat(1));
    m.beats = s.beats;
    m.low_latency = s.low_latency;
    queue.push_back(m);
  }
  std::sort(queue.begin(), queue.end(),
            [](const QueuedMessage &a, const QueuedMessage &b) { return a.id < b.id; });
  for (size_t i = 1; i < queue.size(); i++) {
    if (queue[i].id != queue[i - 1].id + 1) {
      bench.fail(direction + ": message " + std::to_string(queue[i - 1].id + 1) +
                 " of the loaded window was not delivered, so its queue cannot be followed");
      return false;
    }
  }

  // Take the sender's words and the far die's credit returns of the window
  std::map<uint64_t, FlitRecord> words;
  std::set<uint64_t> replay_slots;
  for (const FlitRecord &f : bench.flits[sender]) {
    if (f.cycle < start || f.cycle > end) continue;
    if (f.replay) {
      if (!f.nul) report.replayed++;
      replay_slots.insert(f.cycle);
      continue;
    }
    if (!f.nul) words[f.cycle] = f;
  }
  std::vector<std::pair<uint64_t, int>> returns;
  for (const FlitRecord &f : bench.flits[receiver]) {
    if (f.nul) continue;
    uint64_t applied = f.cycle + uint64_t(cfg.delay) + 2;
    if (f.cycle < start && applied + kCreditSlack >= start) {
      bench.fail(direction + ": flit from die " + kDieName[receiver] + " at link cycle " +
                 std::to_string(f.cycle) + " still in flight when the traffic started");
      return false;
    }
    if (f.cycle >= start && f.cycle <= end && f.cred0 > 0) returns.emplace_back(applied, f.cred0);
  }

  size_t head = 0, tail = 0, early_next = 0, late_next = 0;
  int64_t started = 0, returned_early = 0, returned_late = 0;
  bool after_stall = false;
  bool credit_stop_before = false;
  std::vector<std::pair<Sendable, Sendable>> held;
  for (uint64_t build = start; build + 2 <= end; build++) {
    // Queue the messages written at this edge and count the credits applied by it
    while (tail < queue.size() && queue[tail].queued_at <= int64_t(build)) tail++;
    while (early_next < returns.size() && returns[early_next].first <= build) {
      returned_early += returns[early_next++].second;
    }
    while (late_next < returns.size() && returns[late_next].first + kCreditSlack <= build) {
      returned_late += returns[late_next++].second;
    }
    Sendable early = sendable_beats(queue, head, tail, credits_at_start + returned_early - started);
    Sendable late = sendable_beats(queue, head, tail, credits_at_start + returned_late - started);
    report.fewest_credits =
        std::min(report.fewest_credits, credits_at_start + returned_late - started);

    // Read the word of this body, if it left as a new flit
    auto found = words.find(build + 2);
    bool sent = found != words.end();
    int n0 = sent ? found->second.n0 : 0;
    int ends = sent ? found->second.ends : 0;
    char where[160];
    snprintf(where, sizeof where, ", flit body built at link cycle %llu and sent at %llu: ",
             (unsigned long long)build, (unsigned long long)build + 2);

    // Expect the flit's message slots and end marks to match the queue
    if (n0 > early.beats) {
      bench.fail(direction + where + std::to_string(n0) + " message beats, but only " +
                 std::to_string(early.beats) + " sendable, queue" + queue_str(queue, head, tail));
      return false;
    }
    size_t index = head;
    int offset = queue.empty() ? 0 : queue[head].sent;
    for (int slot = 0; slot < n0; slot++) {
      bool end_mark = offset + 1 == queue[index].beats;
      if (end_mark != (((ends >> slot) & 1) != 0)) {
        bench.fail(direction + where + "end mark of slot " + std::to_string(slot) +
                   " does not match the queue" + queue_str(queue, head, tail));
        return false;
      }
      offset++;
      if (end_mark) {
        index++;
        offset = 0;
      }
    }

    // A body sent after cycles without a new flit may have been built in any of them, so hold it
    // to the priority of at least one of those build cycles
    if (sent && after_stall) {
      held.emplace_back(early, late);
      for (size_t i : early.low_latency) report.stall_held.insert(queue[i].id);
      for (size_t i : late.low_latency) report.stall_held.insert(queue[i].id);
      bool consistent = false, open = false;
      for (const auto &candidate : held) {
        if (candidate.first.need != candidate.second.need) open = true;
        if (candidate.first.need == candidate.second.need && n0 >= candidate.first.need) {
          consistent = true;
        }
      }
      if (open && !consistent) {
        report.after_stall++;
      } else {
        report.after_stall_checked++;
      }
      if (!open && !consistent) {
        report.failures++;
        for (size_t i : early.low_latency) report.failed.insert(queue[i].id);
        if (report.first_failure.empty()) {
          report.first_failure = direction + where + std::to_string(n0) +
                                 " message beats after " + std::to_string(held.size() - 1) +
                                 " cycles without a new flit, below the low-latency demand of " +
                                 "every build cycle since, queue" + queue_str(queue, head, tail);
        }
      }
    }

    // Count the bodies that a credit stop kept a low-latency message out of, and those checked
    // in the cycle after one
    bool credit_stop = !early.credit_held.empty() || !late.credit_held.empty();
    if (credit_stop) {
      report.credit_stops++;
      for (size_t i : early.credit_held) report.credit_held.insert(queue[i].id);
      for (size_t i : late.credit_held) report.credit_held.insert(queue[i].id);
    }
    if (!after_stall && early.need > 0 && early.need == late.need && credit_stop_before) {
      report.after_credit_stop++;
    }
    credit_stop_before = credit_stop;

    // Hold the body to the priority of the class. A body that did not leave in its own cycle is
    // checked with the new flit that ends the wait.
    if ((early.need > 0 || late.need > 0) && sent) {
      if (after_stall) {
        // checked above against every build cycle of the wait
      } else if (early.need != late.need) {
        report.undecided++;
      } else {
        report.bodies++;
        if (early.earlier_ahead) report.behind++;
        if (n0 < early.need) {
          report.failures++;
          for (size_t i : early.low_latency) report.failed.insert(queue[i].id);
          if (report.first_failure.empty()) {
            report.first_failure = direction + where + std::to_string(n0) +
                                   " message beats, low-latency beats sendable up to slot " +
                                   std::to_string(early.need - 1) + ", queue" +
                                   queue_str(queue, head, tail);
          }
        }
      }
    }

    // Note a message that reached the queue behind seven or more sendable beats
    for (size_t i = head; i < tail; i++) {
      if (!queue[i].low_latency || queue[i].queued_at != int64_t(build)) continue;
      bool listed = std::find(early.low_latency.begin(), early.low_latency.end(), i) !=
                    early.low_latency.end();
      if (!listed) report.crowded.insert(queue[i].id);
    }

    // Note a cycle without a new flit while message beats were sendable, or one taken by a
    // replay, because a body held by the link layer may leave later than two edges after its
    // build
    bool held_slot = replay_slots.count(build + 2) != 0;
    if (!sent && (late.beats > 0 || held_slot || after_stall)) {
      if (late.beats > 0) report.stalls++;
      if (!after_stall) held.clear();
      held.emplace_back(early, late);
      after_stall = true;
      for (size_t i : early.low_latency) report.stall_held.insert(queue[i].id);
      for (size_t i : late.low_latency) report.stall_held.insert(queue[i].id);
    } else if (sent) {
      after_stall = false;
      held.clear();
    }

    // Take the sent beats off the queue
    for (int slot = 0; slot < n0; slot++) {
      QueuedMessage &m = queue[head];
      if (m.sent == 0) started++;
      m.sent++;
      if (m.sent == m.beats) head++;
    }
  }
  if (head != queue.size()) {
    bench.fail(direction + ": " + std::to_string(queue.size() - head) +
               " messages still queued at the end of the window, queue" +
               queue_str(queue, head, tail));
    return false;
  }
  return true;
}

std::string ref_key(int receiver, const Rat &phase) {
  return std::to_string(receiver) + ":" + phase.str();
}

// Set the weights and the low-latency class of each die
bool program_dies(const CaseFile &cf, Bench &bench, int &classes) {
  classes = 0;
  for (int d = 0; d < kDies; d++) {
    std::string suffix = d == 0 ? "_a" : "_b";
    if (cf.has("weights" + suffix)) {
      int w0 = 0, w1 = 0;
      if (sscanf(cf.get("weights" + suffix).c_str(), "%d %d", &w0, &w1) != 2) {
        bench.fail("bad weights" + suffix + " line");
        return false;
      }
      printf("  die %s weights %d %d\n", kDieName[d], w0, w1);
      if (!set_weights(bench, d, w0, w1)) return false;
    }
    if (!cf.has("ll_class" + suffix)) continue;
    int cls = std::stoi(cf.get("ll_class" + suffix));
    bool enable = cf.number("ll_enable" + suffix, 1) != 0;
    printf("  die %s low-latency class %d, LL_EN %d\n", kDieName[d], cls, enable ? 1 : 0);
    bench.tx[d][mh::kChMsg].cfg.ll_class = cls;
    if (!set_low_latency(bench, d, enable, cls)) return false;
    classes++;
  }
  return true;
}

}  // namespace

bool test_lowlat(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  int classes = 0;
  bench.record_flits = true;
  if (!bring_up(bench) || !program_dies(cf, bench, classes)) return false;
  if (classes == 0) {
    bench.fail("the case sets no low-latency class");
    return false;
  }
  // Set a replay timeout below the ack round trip when asked, so that timeout replays hold new
  // flits back under load
  uint32_t replay_timeout = uint32_t(cf.number("replay_timeout", 0));
  if (replay_timeout > 0) {
    bench.strict_nul_seq = false;
    for (int d = 0; d < kDies; d++) {
      printf("  die %s REPLAY_TIMEOUT %u\n", kDieName[d], replay_timeout);
      if (!write_reg(bench, d, MH_REG_REPLAY_TIMEOUT, replay_timeout)) return false;
    }
  }

  if (!apply_traffic(cf, bench)) {
    bench.fail("bad traffic settings in the case file");
    return false;
  }

  // Keep one message length and a consumer that is ready outside its timed holds, so that every
  // wait at the port is known from the transfer times
  for (int d = 0; d < kDies; d++) {
    const TxSettings &msg = bench.tx[d][mh::kChMsg].cfg;
    const RxSettings &sink = bench.rx[d][mh::kChMsg].cfg;
    if (msg.enabled && msg.len_min != msg.len_max) {
      bench.fail("the low-latency test needs one message length (msg.len = n-n)");
      return false;
    }
    if (sink.ready_rate < 1.0) {
      bench.fail("the low-latency test needs the message consumers ready outside their holds");
      return false;
    }
    if (sink.hold_period > 0 && sink.hold_length > 0) {
      printf("  die %s message consumer not ready for %d of every %d fabric edges\n",
             kDieName[d], sink.hold_length, sink.hold_period);
    }
  }

  // Run the loaded window
  uint64_t cycles = uint64_t(cf.number("cycles", 6000));
  size_t first = bench.latencies.size();
  uint64_t start = bench.link_cycle();
  uint64_t edges[kDies], stream_accepts[kDies];
  int64_t credits[kDies];
  for (int d = 0; d < kDies; d++) {
    edges[d] = bench.fabric_edges[d];
    stream_accepts[d] = bench.tx[d][mh::kChStr].accepted;
    credits[d] = bench.remote_credits(d, mh::kChMsg);
  }
  printf("  traffic for %llu link cycles\n", (unsigned long long)cycles);
  for (uint64_t n = 0; n < cycles; n += 1000) {
    if (!bench.run_cycles(std::min<uint64_t>(1000, cycles - n))) return false;
    printf("  +%llu: %llu messages outstanding\n", (unsigned long long)(n + 1000),
           (unsigned long long)bench.outstanding());
  }
  // Report how often the stream ports took a transfer
  for (int d = 0; d < kDies; d++) {
    uint64_t e = bench.fabric_edges[d] - edges[d];
    uint64_t a = bench.tx[d][mh::kChStr].accepted - stream_accepts[d];
    printf("  die %s stream port accepted at %llu of %llu fabric edges\n", kDieName[d],
           (unsigned long long)a, (unsigned long long)e);
  }
  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000)))) return false;
  size_t loaded_end = bench.latencies.size();
  uint64_t end = bench.link_cycle();
  if (replay_timeout > 0) {
    for (int d = 0; d < kDies; d++) {
      if (!write_reg(bench, d, MH_REG_REPLAY_TIMEOUT, MH_REPLAY_TIMEOUT_RESET)) return false;
    }
  }

  // Follow each transmit queue through the window
  PriorityReport priority[kDies];
  for (int d = 0; d < kDies; d++) {
    if (!check_priority(cfg, bench, d, first, loaded_end, start, end, credits[d], priority[d])) {
      return false;
    }
  }

  // List the accept phases of the low-latency messages
  int64_t period = mh::lcm64(cfg.q[0], cfg.q[1]);
  std::map<std::string, std::pair<int, Rat>> wanted;
  for (size_t i = first; i < loaded_end; i++) {
    const LatencySample &s = bench.latencies[i];
    if (!s.low_latency) continue;
    Rat phase = mh::rat_mod(s.accept, period);
    wanted[ref_key(s.die, phase)] = {s.die, phase};
  }
  if (wanted.empty()) {
    bench.fail("no low-latency message was delivered");
    return false;
  }

  // Measure an uncontended message twice at each of those phases
  printf("  uncontended messages at %zu phases\n", wanted.size());
  std::map<std::string, Rat> uncontended;
  int repeats = int(cf.number("repeats", 2));
  for (const auto &item : wanted) {
    int receiver = item.second.first, sender = 1 - receiver;
    const Rat &phase = item.second.second;
    TxPort &tp = bench.tx[sender][mh::kChMsg];
    int other_class = (tp.cfg.ll_class + 1) % 8;
    for (int r = 0; r < repeats; r++) {
      tp.cfg.enabled = true;
      tp.cfg.rate = 1.0;
      tp.cfg.limit = tp.count + 1;
      tp.cfg.phase_period = period;
      tp.cfg.phase = phase;
      tp.cfg.force_class = other_class;
      uint64_t before = bench.rx[receiver][mh::kChMsg].delivered;
      auto arrived = [&] { return bench.rx[receiver][mh::kChMsg].delivered > before; };
      if (!bench.run_until(arrived, uint64_t(4 * period + 2000), "an uncontended message")) {
        return false;
      }
      tp.cfg.enabled = false;
      tp.cfg.force_class = -1;
      tp.cfg.phase_period = 0;
      const LatencySample &s = bench.latencies.back();
      if (mh::rat_mod(s.accept, period) != phase) {
        bench.fail("uncontended message accepted at t=" + s.accept.str() + ", off its phase " +
                   phase.str());
        return false;
      }
      auto seen = uncontended.find(item.first);
      if (seen != uncontended.end() && seen->second != s.latency) {
        bench.fail("uncontended latency " + s.latency.str() + " at phase " + phase.str() +
                   " differs from " + seen->second.str() + " seen there before");
        return false;
      }
      mh::LatencyBounds bound = mh::latency_bounds(cfg.p[sender], cfg.q[sender],
                                                   cfg.p[receiver], cfg.q[receiver]);
      if (!(s.latency < bound.specification)) {
        bench.fail("uncontended latency " + s.latency.str() + " is not below 8T + T_fabB = " +
                   bound.specification.str());
        return false;
      }
      Rat predicted = predicted_latency(cfg, receiver, s.accept);
      if (predicted != s.latency) {
        bench.fail("uncontended latency " + s.latency.str() + " at phase " + phase.str() +
                   ", the data path steps give " + predicted.str());
        return false;
      }
      uncontended[item.first] = s.latency;
      if (!bench.run_cycles(uint64_t(cf.number("gap", 40)))) return false;
    }
  }
  printf("  uncontended latency as the data path steps give it at every phase\n");

  // Hold every low-latency message with no earlier message of its channel ahead of it at the
  // port to the uncontended latency, and count the others, which only the priority check holds
  size_t exact[kDies] = {0, 0}, behind[kDies] = {0, 0}, most_ahead[kDies] = {0, 0};
  size_t credit_late[kDies] = {0, 0};
  size_t late_count = 0;
  std::string late;
  for (size_t i = first; i < loaded_end; i++) {
    const LatencySample &s = bench.latencies[i];
    if (!s.low_latency) continue;
    int receiver = s.die, sender = 1 - receiver;
    Rat expected = uncontended[ref_key(receiver, mh::rat_mod(s.accept, period))];
    Rat due = s.accept + Rat(cfg.delay) + expected;

    // Count the earlier messages taken after the low-latency one was due
    size_t ahead = 0;
    for (size_t j = i; j-- > first;) {
      const LatencySample &m = bench.latencies[j];
      if (m.die != receiver || m.channel != mh::kChMsg) continue;
      if (!(due < m.taken)) break;
      ahead++;
    }

    std::string what = std::string("die ") + kDieName[sender] + " to " + kDieName[receiver] +
                       " low-latency message " + std::to_string(s.id) + " accepted at t=" +
                       s.accept.str() + ", valid after t=" + s.visible.str() + ": latency " +
                       s.latency.str() + ", uncontended " + expected.str() + " at that phase";
    // A low-latency message that waited for a remote credit, or whose flit body the link layer
    // held, is held to no latency bound
    bool waited = priority[sender].credit_held.count(s.id) != 0 ||
                  priority[sender].stall_held.count(s.id) != 0;
    if (ahead == 0 && s.latency != expected && waited) {
      credit_late[receiver]++;
      continue;
    }
    if (ahead == 0 && s.latency != expected) {
      if (late.empty()) {
        late = what + ", with no earlier message ahead of it";
        show_ahead(bench, first, i);
      }
      late_count++;
      continue;
    }
    if (ahead == 0) {
      exact[receiver]++;
    } else if (priority[sender].failed.count(s.id) == 0) {
      behind[receiver]++;
      if (most_ahead[receiver] < ahead) most_ahead[receiver] = ahead;
    }
  }

  // Report each direction, then fail on a late message or a body short of the priority
  size_t exact_total = exact[0] + exact[1], behind_total = behind[0] + behind[1];
  size_t short_total = 0, short_messages = 0;
  std::string short_first;
  for (int d = 0; d < kDies; d++) {
    const PriorityReport &r = priority[1 - d];
    printf("  die %s to %s: %zu low-latency messages at the uncontended latency, %zu behind up "
           "to %zu earlier messages at the port\n",
           kDieName[1 - d], kDieName[d], exact[d], behind[d], most_ahead[d]);
    printf("  die %s to %s: %zu flit bodies with a low-latency beat sendable, %zu of them with "
           "earlier message beats ahead, %zu short of the priority\n",
           kDieName[1 - d], kDieName[d], r.bodies, r.behind, r.failures);
    printf("  die %s to %s: %zu low-latency messages queued with no beat sendable, %zu link "
           "cycles without a new flit while message beats were sendable, %lld remote credits "
           "or more\n",
           kDieName[1 - d], kDieName[d], r.crowded.size(), r.stalls,
           (long long)r.fewest_credits);
    printf("  die %s to %s: %zu bodies after such cycles held to one of their build cycles, %zu "
           "bodies in which a credit stop held a low-latency message back, %zu checked in the "
           "cycle after one, %zu low-latency messages delayed by a credit stop or a held body, "
           "%zu replayed words\n",
           kDieName[1 - d], kDieName[d], r.after_stall_checked, r.credit_stops,
           r.after_credit_stop, credit_late[d], r.replayed);
    printf("  die %s to %s: not checked, %zu bodies after such cycles and %zu that the credit "
           "timing decides\n",
           kDieName[1 - d], kDieName[d], r.after_stall, r.undecided);
    short_total += r.failures;
    short_messages += r.failed.size();
    if (short_first.empty()) short_first = r.first_failure;
  }
  std::string failures;
  if (late_count > 0) {
    failures = std::to_string(late_count) + " low-latency messages late, first: " + late;
  }
  if (short_total > 0) {
    if (!failures.empty()) failures += "\n  and ";
    failures += std::to_string(short_total) + " flit bodies short of the priority of " +
                std::to_string(short_messages) + " low-latency messages, first: " + short_first;
  }
  if (!failures.empty()) {
    bench.fail(failures);
    return false;
  }

  // Expect enough messages of each kind to make the checks count
  if (exact_total < size_t(cf.number("min_lowlat", 20))) {
    bench.fail("only " + std::to_string(exact_total) +
               " low-latency messages arrived with no earlier message ahead");
    return false;
  }
  size_t stalls_checked = priority[0].after_stall_checked + priority[1].after_stall_checked;
  size_t credit_checked = priority[0].after_credit_stop + priority[1].after_credit_stop;
  if (stalls_checked < size_t(cf.number("min_stall_bodies", 0))) {
    bench.fail("only " + std::to_string(stalls_checked) +
               " flit bodies after a cycle without a new flit were checked");
    return false;
  }
  if (credit_checked < size_t(cf.number("min_credit_stops", 0))) {
    bench.fail("only " + std::to_string(credit_checked) +
               " flit bodies with a low-latency beat were checked right after a credit stop");
    return false;
  }
  if (behind_total < size_t(cf.number("min_behind", 0))) {
    bench.fail("only " + std::to_string(behind_total) +
               " low-latency messages arrived behind an earlier message");
    return false;
  }
  return registers_at_end(cf, cfg, bench);
}

}  // namespace tb
