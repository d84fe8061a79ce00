// Low-latency class under stream load

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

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
  if (!bring_up(bench) || !program_dies(cf, bench, classes)) return false;
  if (classes == 0) {
    bench.fail("the case sets no low-latency class");
    return false;
  }
  if (!apply_traffic(cf, bench)) {
    bench.fail("bad traffic settings in the case file");
    return false;
  }

  // Keep one message length and a ready consumer, so that every wait comes from the adapter
  for (int d = 0; d < kDies; d++) {
    const TxSettings &msg = bench.tx[d][mh::kChMsg].cfg;
    if (msg.enabled && msg.len_min != msg.len_max) {
      bench.fail("the low-latency test needs one message length (msg.len = n-n)");
      return false;
    }
    if (bench.rx[d][mh::kChMsg].cfg.ready_rate < 1.0) {
      bench.fail("the low-latency test needs the message consumers always ready");
      return false;
    }
  }

  // Run the loaded window
  uint64_t cycles = uint64_t(cf.number("cycles", 6000));
  size_t first = bench.latencies.size();
  uint64_t edges[kDies], stream_accepts[kDies];
  for (int d = 0; d < kDies; d++) {
    edges[d] = bench.fabric_edges[d];
    stream_accepts[d] = bench.tx[d][mh::kChStr].accepted;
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

  // Hold every low-latency message to the uncontended latency plus one receiving fabric
  // period per earlier message of its channel that still held the port
  size_t exact[kDies] = {0, 0}, behind[kDies] = {0, 0}, most_ahead[kDies] = {0, 0};
  size_t late_count = 0;
  std::string late;
  for (size_t i = first; i < loaded_end; i++) {
    const LatencySample &s = bench.latencies[i];
    if (!s.low_latency) continue;
    int receiver = s.die, sender = 1 - receiver;
    Rat fabric_period(cfg.q[receiver], cfg.p[receiver]);
    Rat expected = uncontended[ref_key(receiver, mh::rat_mod(s.accept, period))];
    Rat due = s.accept + Rat(cfg.delay) + expected;

    // Count the earlier messages taken after the low-latency one was due, with the consumer
    // always ready, so each was taken one fabric period after it became valid
    size_t ahead = 0;
    for (size_t j = i; j-- > first;) {
      const LatencySample &m = bench.latencies[j];
      if (m.die != receiver || m.channel != mh::kChMsg) continue;
      if (!(due < m.visible + fabric_period)) break;
      ahead++;
    }

    Rat limit = expected;
    for (size_t k = 0; k < ahead; k++) limit = limit + fabric_period;
    std::string what = std::string("die ") + kDieName[sender] + " to " + kDieName[receiver] +
                       " low-latency message " + std::to_string(s.id) + " accepted at t=" +
                       s.accept.str() + ", valid after t=" + s.visible.str() + ": latency " +
                       s.latency.str() + ", uncontended " + expected.str() + " at that phase";
    if (ahead == 0 && s.latency != expected) {
      if (late.empty()) {
        late = what + ", with no earlier message ahead of it";
        show_ahead(bench, first, i);
      }
      late_count++;
      continue;
    }
    if (ahead > 0 && limit < s.latency) {
      if (late.empty()) {
        late = what + ", behind " + std::to_string(ahead) + " earlier messages, limit " +
               limit.str();
        show_ahead(bench, first, i);
      }
      late_count++;
      continue;
    }
    if (ahead == 0) {
      exact[receiver]++;
    } else {
      behind[receiver]++;
      if (most_ahead[receiver] < ahead) most_ahead[receiver] = ahead;
    }
  }

  // Report each direction, then fail on the first late message
  size_t exact_total = exact[0] + exact[1], behind_total = behind[0] + behind[1];
  for (int d = 0; d < kDies; d++) {
    printf("  die %s to %s: %zu low-latency messages at the uncontended latency, %zu behind up "
           "to %zu earlier messages within their limit\n",
           kDieName[1 - d], kDieName[d], exact[d], behind[d], most_ahead[d]);
  }
  if (late_count > 0) {
    bench.fail(std::to_string(late_count) + " low-latency messages late, first: " + late);
    return false;
  }

  // Expect enough messages of each kind to make the checks count
  if (exact_total < size_t(cf.number("min_lowlat", 20))) {
    bench.fail("only " + std::to_string(exact_total) +
               " low-latency messages arrived with no earlier message ahead");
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
