// Top-level tests of a die pair

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <set>
#include <sstream>

#include "mh_d2d_regs.h"
#include "tb_bench.h"
#include "tb_case.h"
#include "tb_regs.h"

using mh::Rat;
using tb::Bench;
using tb::BenchConfig;
using tb::CaseFile;
using tb::kChannelName;
using tb::kDieName;

namespace tb {

const char *const kDieName[kDies] = {"A", "B"};
const char *const kChannelName[mh::kChannels] = {"msg", "axis"};

double CaseFile::parse_number(const std::string &text) {
  size_t slash = text.find('/');
  if (slash == std::string::npos) return std::stod(text);
  return std::stod(text.substr(0, slash)) / std::stod(text.substr(slash + 1));
}

bool read_case(const std::string &path, CaseFile &out) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  while (std::getline(in, line)) {
    line = line.substr(0, line.find('#'));
    size_t eq = line.find('=');
    if (eq == std::string::npos) continue;
    auto trim = [](std::string s) {
      size_t a = s.find_first_not_of(" \t\r");
      size_t b = s.find_last_not_of(" \t\r");
      return a == std::string::npos ? std::string() : s.substr(a, b - a + 1);
    };
    std::string key = trim(line.substr(0, eq));
    std::string value = trim(line.substr(eq + 1));
    out.items.emplace_back(key, value);
    out.last[key] = value;
  }
  return true;
}

bool parse_ratio(const std::string &text, int &p, int &q) {
  return sscanf(text.c_str(), "%d/%d", &p, &q) == 2 && mh::ratio_legal(p, q);
}

// Apply port settings such as "msg.rate" or "b.axis.ready" in file order
bool apply_traffic(const CaseFile &cf, Bench &bench) {
  for (const auto &item : cf.items) {
    std::string key = item.first;
    int first_die = 0, last_die = tb::kDies - 1;
    if (key.rfind("a.", 0) == 0 || key.rfind("b.", 0) == 0) {
      first_die = last_die = key[0] == 'a' ? 0 : 1;
      key = key.substr(2);
    }
    size_t dot = key.find('.');
    if (dot == std::string::npos) continue;
    std::string port = key.substr(0, dot);
    std::string field = key.substr(dot + 1);
    int ch = port == "msg" ? mh::kChMsg : port == "axis" ? mh::kChStr : -1;
    if (ch < 0) continue;
    for (int d = first_die; d <= last_die; d++) {
      tb::TxSettings &tx = bench.tx[d][ch].cfg;
      tb::RxSettings &rx = bench.rx[d][ch].cfg;
      const std::string &v = item.second;
      if (field == "rate") {
        tx.rate = CaseFile::parse_number(v);
        tx.enabled = tx.rate > 0.0;
      } else if (field == "len") {
        if (sscanf(v.c_str(), "%d-%d", &tx.len_min, &tx.len_max) != 2) return false;
      } else if (field == "sparse") {
        tx.sparse_rate = CaseFile::parse_number(v);
      } else if (field == "null") {
        tx.null_rate = CaseFile::parse_number(v);
      } else if (field == "last") {
        tx.last_rate = CaseFile::parse_number(v);
      } else if (field == "ll_rate") {
        tx.ll_rate = CaseFile::parse_number(v);
      } else if (field == "ready") {
        rx.ready_rate = CaseFile::parse_number(v);
      } else if (field == "hold") {
        // Read "period length [offset]" in fabric edges
        int fields = sscanf(v.c_str(), "%d %d %d", &rx.hold_period, &rx.hold_length,
                            &rx.hold_offset);
        if (fields < 2 || rx.hold_period <= 0 || rx.hold_length < 0 ||
            rx.hold_length >= rx.hold_period || rx.hold_offset < 0) {
          return false;
        }
      } else {
        printf("unknown case key %s\n", item.first.c_str());
        return false;
      }
    }
  }
  return true;
}

}  // namespace tb

namespace {

using tb::apply_traffic;
using tb::bring_up;
using tb::check_latency;
using tb::LatencyReport;
using tb::parse_ratio;
using tb::registers_at_end;

// Parse a port name such as "a.msg" or "b.axis"
bool parse_port(const std::string &text, int &die, int &ch) {
  if (text != "a.msg" && text != "a.axis" && text != "b.msg" && text != "b.axis") return false;
  die = text[0] == 'a' ? 0 : 1;
  ch = text.substr(2) == "msg" ? mh::kChMsg : mh::kChStr;
  return true;
}

std::vector<uint64_t> parse_list(const std::string &text) {
  std::vector<uint64_t> out;
  std::stringstream in(text);
  std::string part;
  while (std::getline(in, part, ',')) {
    if (!part.empty()) out.push_back(std::stoull(part));
  }
  return out;
}

}  // namespace

namespace tb {

// Bring the link up and wait for the initial credits
bool bring_up(Bench &bench) {
  printf("  bring-up\n");
  if (!bench.run_until([&] { return bench.link_active(); }, 5000, "both dies to go active")) {
    return false;
  }
  printf("  link active at link cycle %llu\n", (unsigned long long)bench.link_cycle());
  auto credited = [&] { return bench.credits_ready(); };
  if (!bench.run_until(credited, 2000, "RX_CREDITS returned on every channel")) {
    return false;
  }
  printf("  credits returned by link cycle %llu\n", (unsigned long long)bench.link_cycle());
  return true;
}

}  // namespace tb

namespace {

// Read the ID and the counters when the case asks for it
bool registers_at_start(const CaseFile &cf, Bench &bench) {
  if (cf.number("check_id", 0) == 0) return true;
  for (int d = 0; d < tb::kDies; d++) {
    printf("  die %s ID\n", kDieName[d]);
    if (!tb::check_id(bench, d)) return false;
  }
  return true;
}

}  // namespace

namespace tb {

bool registers_at_end(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (cf.number("check_counters", 0) == 0) return true;
  bool error_free = cfg.corrupt_rate == 0.0 && cfg.corrupt_words[0].empty() &&
                    cfg.corrupt_words[1].empty() && cfg.corrupt_split_tails == 0 &&
                    cfg.corrupt_naks == 0 && cfg.corrupt_inits[0] == 0 &&
                    cfg.corrupt_inits[1] == 0 && cfg.corrupt_wraps == 0 &&
                    cfg.corrupt_cleaned[0] == 0 && cfg.corrupt_cleaned[1] == 0;
  printf("  counters\n");
  if (!tb::check_counters(bench, error_free)) return false;

  // Prove that a NAK met a bring-up replay request and was left uncounted
  if (cf.number("expect_nak_under_request", 0) != 0) {
    uint64_t met = bench.nak_under_request[0] + bench.nak_under_request[1];
    printf("  NAKs checked in the cycle of a bring-up replay request: %llu\n",
           (unsigned long long)met);
    if (met == 0) {
      bench.fail("no NAK reached a die in the cycle of its bring-up replay request");
      return false;
    }
  }

  // Prove that a lost NAK was recovered by the replay timeout
  if (cf.number("expect_timeouts", 0) == 0) return true;
  uint64_t total = 0;
  for (int d = 0; d < tb::kDies; d++) {
    uint32_t value = 0;
    if (!tb::read_reg(bench, d, MH_REG_CNT_TIMEOUT, value)) return false;
    printf("  die %s replay timeouts %u\n", kDieName[d], value);
    total += value;
  }
  if (total == 0) {
    bench.fail("no replay timeout counted although NAKs were corrupted");
    return false;
  }
  return true;
}

}  // namespace tb

namespace {

// Set weights and the low-latency class from the case file
bool apply_registers(const CaseFile &cf, Bench &bench) {
  for (int d = 0; d < tb::kDies; d++) {
    std::string suffix = d == 0 ? "_a" : "_b";
    if (cf.has("weights" + suffix)) {
      int w0 = 0, w1 = 0;
      if (sscanf(cf.get("weights" + suffix).c_str(), "%d %d", &w0, &w1) != 2) return false;
      printf("  die %s weights %d %d\n", kDieName[d], w0, w1);
      if (!tb::set_weights(bench, d, w0, w1)) return false;
    }
    if (cf.has("ll_class" + suffix)) {
      int cls = std::stoi(cf.get("ll_class" + suffix));
      printf("  die %s low-latency class %d\n", kDieName[d], cls);
      bench.tx[d][mh::kChMsg].cfg.ll_class = cls;
      if (!tb::set_low_latency(bench, d, true, cls)) return false;
    }
  }
  return true;
}

}  // namespace

namespace tb {

// Latency checks shared by every test
bool check_latency(Bench &bench, const BenchConfig &cfg, bool check_repeat, int64_t phase_period,
                   bool only_low_latency, LatencyReport &report) {
  std::map<std::string, Rat> by_phase;
  for (const tb::LatencySample &s : bench.latencies) {
    if (only_low_latency && !s.low_latency) continue;

    // The class passes stream beats only, so a low-latency message that waited
    // behind an earlier message of its own channel is contended
    if (only_low_latency && s.queued) {
      report.queued++;
      continue;
    }
    int a = 1 - s.die, b = s.die;
    mh::LatencyBounds bound = mh::latency_bounds(cfg.p[a], cfg.q[a], cfg.p[b], cfg.q[b]);
    std::string what = std::string("die ") + kDieName[a] + " to " + kDieName[b] + " " +
                       kChannelName[s.channel] + " message " + std::to_string(s.id) +
                       " accepted at t=" + s.accept.str() + ", valid after t=" + s.visible.str() +
                       ": latency " + s.latency.str();
    if (bound.requirement_ab < s.latency || bound.requirement_bb < s.latency) {
      bench.fail(what + " exceeds the requirement's 8 link cycles plus 2 fabric cycles (" +
                 bound.requirement_ab.str() + ", " + bound.requirement_bb.str() + ")");
      return false;
    }
    if (!(s.latency < bound.specification)) {
      bench.fail(what + " is not below the specified 8T + T_fabB = " + bound.specification.str());
      return false;
    }
    report.samples++;
    if (s.latency < report.min_seen) report.min_seen = s.latency;
    if (report.max_seen < s.latency) report.max_seen = s.latency;

    // Group repeated messages by direction, channel and phase
    if (!check_repeat) continue;
    Rat phase = mh::rat_mod(s.accept, phase_period);
    std::string key = std::to_string(s.die) + ":" + std::to_string(s.channel) + ":" + phase.str();
    auto it = by_phase.find(key);
    if (it == by_phase.end()) {
      by_phase[key] = s.latency;
    } else if (it->second != s.latency) {
      bench.fail(what + " differs from " + it->second.str() + " seen at the same phase " +
                 phase.str());
      return false;
    }
  }
  return true;
}

}  // namespace tb

namespace {

// Test bodies

bool test_traffic(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (!bring_up(bench) || !registers_at_start(cf, bench) || !apply_registers(cf, bench)) {
    return false;
  }

  // Set up blocking windows: "die.port start end" relative to the traffic start
  struct Window {
    int die, ch;
    uint64_t start, end;
  };
  std::vector<Window> windows;
  for (const auto &item : cf.items) {
    if (item.first != "block") continue;
    char port[8] = {};
    unsigned long long start = 0, end = 0;
    int die = 0, ch = 0;
    if (sscanf(item.second.c_str(), "%7s %llu %llu", port, &start, &end) != 3 ||
        !parse_port(port, die, ch)) {
      bench.fail("bad block line: " + item.second);
      return false;
    }
    windows.push_back(Window{die, ch, start, end});
  }
  uint64_t drop_start = UINT64_MAX, drop_end = 0;
  if (cf.has("link_drop") &&
      sscanf(cf.get("link_drop").c_str(), "%llu %llu", (unsigned long long *)&drop_start,
             (unsigned long long *)&drop_end) != 2) {
    bench.fail("bad link_drop line");
    return false;
  }
  if (cf.has("link_drop")) bench.strict_nul_seq = false;

  if (!apply_traffic(cf, bench)) {
    bench.fail("bad traffic settings in the case file");
    return false;
  }
  uint64_t cycles = uint64_t(cf.number("cycles", 10000));
  uint64_t start = bench.link_cycle();
  printf("  traffic for %llu link cycles\n", (unsigned long long)cycles);

  // Full-rate probe of one port while the windows are closed
  int full_die = -1, full_ch = -1;
  if (cf.has("full_rate") && !parse_port(cf.get("full_rate"), full_die, full_ch)) {
    bench.fail("bad full_rate line: " + cf.get("full_rate"));
    return false;
  }
  uint64_t probe_edges = 0, probe_accepts = 0;

  // Note which senders ran out of remote credits
  bool exhausted[tb::kDies][mh::kChannels] = {};

  // Measure the wire in the second half of the traffic
  uint64_t mark = start + cycles / 2;
  uint64_t words0[tb::kDies] = {}, beats0[tb::kDies] = {}, chan0[tb::kDies][2] = {};
  for (uint64_t n = start; n < start + cycles && !bench.failed(); n++) {
    uint64_t rel = n - start;
    bool any_block = false;
    for (const Window &w : windows) {
      bool on = rel >= w.start && rel < w.end;
      if (rel == w.start || rel == w.end) {
        printf("  %s die %s %s at +%llu\n", rel == w.start ? "block" : "release", kDieName[w.die],
               kChannelName[w.ch], (unsigned long long)rel);
      }
      bench.rx[w.die][w.ch].cfg.blocked = on;
      any_block = any_block || (on && rel >= (w.start + w.end) / 2);
    }
    if (drop_end > 0) {
      if (rel == drop_start) printf("  PHY link down at +%llu\n", (unsigned long long)rel);
      if (rel == drop_end) printf("  PHY link back at +%llu\n", (unsigned long long)rel);
      bench.drop_link(rel >= drop_start && rel < drop_end);
    }
    if (n == mark) {
      for (int d = 0; d < tb::kDies; d++) {
        words0[d] = bench.wire[d]->words;
        beats0[d] = bench.wire[d]->data_beats;
        for (int ch = 0; ch < 2; ch++) chan0[d][ch] = bench.wire[d]->channel_beats[ch];
      }
    }
    uint64_t edges = full_die >= 0 ? bench.fabric_edges[full_die] : 0;
    uint64_t accepts = full_die >= 0 ? bench.tx[full_die][full_ch].accepted : 0;
    if (!bench.run_cycles(1)) return false;
    for (int d = 0; d < tb::kDies; d++) {
      for (int ch = 0; ch < mh::kChannels; ch++) {
        if (bench.remote_credits(d, ch) == 0 && !exhausted[d][ch]) {
          exhausted[d][ch] = true;
          printf("  die %s %s out of remote credits at +%llu\n", kDieName[d], kChannelName[ch],
                 (unsigned long long)rel);
        }
      }
    }
    if (any_block && full_die >= 0) {
      probe_edges += bench.fabric_edges[full_die] - edges;
      probe_accepts += bench.tx[full_die][full_ch].accepted - accepts;
    }
    if (n % 5000 == 0 && n != start) {
      printf("  +%llu: %llu messages outstanding\n", (unsigned long long)rel,
             (unsigned long long)bench.outstanding());
    }
  }

  // Check that the stalled channels really spent every credit
  std::stringstream wanted(cf.get("expect_exhausted"));
  std::string port;
  while (wanted >> port) {
    int d = 0, ch = 0;
    if (!parse_port(port, d, ch)) {
      bench.fail("bad expect_exhausted port " + port);
      return false;
    }
    if (!exhausted[d][ch]) {
      bench.fail(std::string("die ") + kDieName[d] + " " + kChannelName[ch] +
                 " never ran out of remote credits");
      return false;
    }
  }

  // Report the wire over the measured window
  double efficiency[tb::kDies], share[tb::kDies];
  for (int d = 0; d < tb::kDies; d++) {
    uint64_t words = bench.wire[d]->words - words0[d];
    uint64_t beats = bench.wire[d]->data_beats - beats0[d];
    uint64_t msg = bench.wire[d]->channel_beats[0] - chan0[d][0];
    efficiency[d] = words ? double(beats) / double(7 * words) : 0.0;
    share[d] = beats ? double(msg) / double(beats) : 0.0;
    printf("  die %s wire: %llu words, payload use %.4f, message share %.4f\n", kDieName[d],
           (unsigned long long)words, efficiency[d], share[d]);
  }

  // Check the full-rate probe
  if (full_die >= 0) {
    double rate = probe_edges ? double(probe_accepts) / double(probe_edges) : 0.0;
    double need = 0.95 * bench.tx[full_die][full_ch].cfg.rate;
    printf("  die %s %s accept rate while blocked: %.4f (%llu of %llu fabric edges), need %.4f\n",
           kDieName[full_die], kChannelName[full_ch], rate, (unsigned long long)probe_accepts,
           (unsigned long long)probe_edges, need);
    if (probe_edges == 0 || rate < need) {
      bench.fail("the unblocked channel lost its rate while the other was blocked");
      return false;
    }
  }

  // Check throughput and weights
  if (cf.has("min_efficiency")) {
    double need = cf.number("min_efficiency", 0.0);
    for (int d = 0; d < tb::kDies; d++) {
      if (efficiency[d] < need) {
        bench.fail(std::string("die ") + kDieName[d] + " payload use " +
                   std::to_string(efficiency[d]) + " below " + std::to_string(need));
        return false;
      }
    }
  }
  if (cf.has("msg_share")) {
    double want = cf.number("msg_share", 0.5);
    double tolerance = cf.number("share_tolerance", 0.03);
    for (int d = 0; d < tb::kDies; d++) {
      if (share[d] < want - tolerance || share[d] > want + tolerance) {
        bench.fail(std::string("die ") + kDieName[d] + " message beat share " +
                   std::to_string(share[d]) + ", expected " + std::to_string(want) + " +- " +
                   std::to_string(tolerance));
        return false;
      }
    }
  }

  // Drain and check that everything arrived
  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000)))) return false;

  // Fail a run that delivered nothing, because then no message was checked
  size_t checked = 0;
  for (int d = 0; d < tb::kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) checked += bench.model[d][ch].delivered();
  }
  if (checked == 0) {
    bench.fail("no message was delivered, so the traffic checked nothing");
    return false;
  }

  // Check the low-latency class against the uncontended bound
  if (cf.has("ll_class_a") || cf.has("ll_class_b")) {
    LatencyReport report;
    if (!check_latency(bench, cfg, false, 1, true, report)) return false;
    if (report.samples == 0) {
      bench.fail("no low-latency message was delivered without queueing behind another");
      return false;
    }
    printf("  low-latency messages: %zu, latency %s .. %s T, %zu more queued behind a message\n",
           report.samples, report.min_seen.str().c_str(), report.max_seen.str().c_str(),
           report.queued);
  }
  return registers_at_end(cf, cfg, bench);
}

}  // namespace

namespace tb {

// Send one message at a time from every phase of the common period
bool measure_isolated(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (!bring_up(bench)) return false;

  // Let the last credit return cross the PHY, so that no message waits for a credit
  if (!bench.run_cycles(uint64_t(cfg.delay) + 8) || !apply_traffic(cf, bench)) return false;
  bench.stop_traffic();
  int reps = int(cf.number("repeats", 3));
  int max_phases = int(cf.number("phases", 16));
  int64_t period = mh::lcm64(cfg.q[0], cfg.q[1]);

  for (int d = 0; d < tb::kDies; d++) {
    // List the accept phases of this die within one common period
    std::vector<Rat> phases;
    tb::FabricClock clock = bench.fabric[d];
    int64_t edges = period * clock.p / clock.q;
    for (int64_t i = 0; i < edges; i++) {
      phases.push_back(mh::rat_mod(clock.next(), period));
      clock.advance();
    }
    std::shuffle(phases.begin(), phases.end(), bench.rng);
    if (int(phases.size()) > max_phases) phases.resize(size_t(max_phases));

    for (int ch = 0; ch < mh::kChannels; ch++) {
      printf("  die %s %s: %zu phases x %d repeats\n", kDieName[d], kChannelName[ch],
             phases.size(), reps);
      for (int r = 0; r < reps; r++) {
        for (const Rat &phase : phases) {
          // Offer the message for the target phase only
          tb::TxPort &tp = bench.tx[d][ch];
          tp.cfg.enabled = true;
          tp.cfg.rate = 1.0;
          tp.cfg.limit = tp.count + 1;
          tp.cfg.phase_period = period;
          tp.cfg.phase = phase;
          uint64_t before = bench.rx[1 - d][ch].delivered;
          auto arrived = [&] { return bench.rx[1 - d][ch].delivered > before; };
          if (!bench.run_until(arrived, uint64_t(4 * period + 2000), "an isolated message")) {
            return false;
          }
          tp.cfg.enabled = false;
          bench.run_cycles(uint64_t(cf.number("gap", 40)));
        }
      }
    }
  }
  return !bench.failed();
}

}  // namespace tb

namespace {

// Send one message at a time and check its latency
bool test_latency(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (!tb::measure_isolated(cf, cfg, bench)) return false;
  int64_t period = mh::lcm64(cfg.q[0], cfg.q[1]);
  LatencyReport report;
  if (!check_latency(bench, cfg, true, period, false, report)) return false;
  if (report.samples == 0) {
    bench.fail("no isolated message was delivered");
    return false;
  }
  printf("  %zu messages, latency %s .. %s T\n", report.samples, report.min_seen.str().c_str(),
         report.max_seen.str().c_str());
  return bench.drain(2000);
}

// Compare goodput with and without corruption under saturated traffic
bool test_recovery(const CaseFile &cf, Bench &bench) {
  if (!bring_up(bench) || !apply_traffic(cf, bench)) return false;
  uint64_t cycles = uint64_t(cf.number("cycles", 30000));
  double rate = cf.number("recovery_rate", 0.001);
  double need = cf.number("min_goodput", 0.9);

  // Measure new data beats per link cycle in one window after a warm-up
  auto measure = [&](const char *what, double &goodput) {
    if (!bench.run_cycles(2000)) return false;
    uint64_t beats = bench.wire[0]->data_beats + bench.wire[1]->data_beats;
    if (!bench.run_cycles(cycles)) return false;
    beats = bench.wire[0]->data_beats + bench.wire[1]->data_beats - beats;
    goodput = double(beats) / double(2 * cycles);
    printf("  %s: %.4f new data beats per link cycle and direction\n", what, goodput);
    return true;
  };

  double clean = 0.0, noisy = 0.0;
  printf("  error-free window of %llu link cycles\n", (unsigned long long)cycles);
  if (!measure("error-free", clean)) return false;
  printf("  corrupting one word in %.0f\n", 1.0 / rate);
  bench.set_corrupt_rate(rate);
  bench.strict_nul_seq = false;
  if (!measure("with corruption", noisy)) return false;
  printf("  goodput ratio %.4f, need %.2f\n", clean > 0 ? noisy / clean : 0.0, need);
  if (clean <= 0.0 || noisy < need * clean) {
    bench.fail("goodput with corruption " + std::to_string(noisy) + " is below " +
               std::to_string(need) + " of the error-free " + std::to_string(clean));
    return false;
  }
  bench.set_corrupt_rate(0.0);
  printf("  drain\n");
  return bench.drain(uint64_t(cf.number("drain", 20000)));
}

// Change one die's ratio repeatedly under traffic and measure the stall
bool test_ratio_change(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (!bring_up(bench) || !apply_registers(cf, bench) || !apply_traffic(cf, bench)) return false;
  int die = cf.get("change_die", "a") == "a" ? 0 : 1;
  std::vector<std::pair<int, int>> ratios;
  std::stringstream list(cf.get("ratios", "7/8 1/1"));
  std::string item;
  while (list >> item) {
    int p = 0, q = 0;
    if (!parse_ratio(item, p, q)) {
      bench.fail("bad ratio in the case file: " + item);
      return false;
    }
    ratios.emplace_back(p, q);
  }
  int changes = int(cf.number("changes", 20));
  Rat stall_limit(int64_t(cf.number("max_stall", 96)));
  if (!bench.run_cycles(1000)) return false;

  Rat worst;
  Rat worst_recovery;
  std::set<size_t> timeout_recoveries;
  const char *side[2] = {"transmit", "receive"};

  // Tell whether only the replay timeout can end a recovery, from the NAKs sent by a time
  auto timeout_only = [](const tb::Recovery &r, const Rat &at) {
    if (r.acked != UINT64_MAX && !(at < Rat(int64_t(r.acked)))) return false;
    bool nak_sent = false, nak_arrived = false;
    for (const auto &n : r.naks) {
      if (at < Rat(int64_t(n.first))) break;
      nak_sent = true;
      nak_arrived = nak_arrived || !n.second;
    }
    return (nak_sent || r.nak_spent) && !nak_arrived;
  };

  // Find a recovery open at a time, one that only the timeout can end first
  auto open_recovery = [&](const Rat &at) -> const tb::Recovery * {
    const tb::Recovery *found = nullptr;
    for (const tb::Recovery &r : bench.recoveries) {
      bool still_open = r.closed == UINT64_MAX || at < Rat(int64_t(r.closed));
      if (!(Rat(int64_t(r.sent)) <= at) || !still_open) continue;
      if (timeout_only(r, at)) return &r;
      if (found == nullptr) found = &r;
    }
    return found;
  };

  // Find the first time in a span at which a recovery is open, and that recovery
  auto first_recovery = [&](const Rat &from, const Rat &to, Rat &opened) -> const tb::Recovery * {
    opened = to;
    for (const tb::Recovery &r : bench.recoveries) {
      Rat sent(int64_t(r.sent));
      bool ends_after = r.closed == UINT64_MAX || from < Rat(int64_t(r.closed));
      if (!(sent < to) || !ends_after) continue;
      Rat start = sent < from ? from : sent;
      if (start < opened) opened = start;
    }
    return opened < to ? open_recovery(opened) : nullptr;
  };

  // Report a long recovery stall apart, with the words that caused it
  auto report_recovery = [&](const Rat &stall, const std::string &port, const Rat &from,
                             const Rat &at, const tb::Recovery &r) {
    if (stall <= stall_limit) return;
    if (worst_recovery < stall) worst_recovery = stall;
    int receiver = 1 - r.sender;
    bool timeout = timeout_only(r, at);
    if (timeout) timeout_recoveries.insert(size_t(&r - bench.recoveries.data()));
    std::string naks;
    for (const auto &n : r.naks) {
      naks += " " + std::to_string(n.first) + (n.second ? " (corrupted)" : "");
    }
    std::string how;
    if (timeout && naks.empty()) {
      how = std::string("die ") + kDieName[receiver] + " had already sent its NAK for this flit, "
            "so only the replay timeout or a replay already under way could recover it";
    } else if (timeout) {
      how = std::string("NAK from die ") + kDieName[receiver] + " at link cycle" + naks +
            ", so only the replay timeout or a replay already under way could recover it";
    } else if (naks.empty()) {
      how = "recovered by a replay already under way";
    } else {
      how = std::string("NAK from die ") + kDieName[receiver] + " at link cycle" + naks;
    }
    printf("    recovery stall of %s link cycles on the %s port from link cycle %s, not "
           "counted against the change\n",
           stall.str().c_str(), port.c_str(), from.str().c_str());
    std::string end = r.acked == UINT64_MAX ? "not yet accepted"
                      : "accepted by link cycle " + std::to_string(r.acked) +
                            (r.closed == UINT64_MAX ? ", replay still running"
                                                    : ", replay over at link cycle " +
                                                          std::to_string(r.closed));
    printf("      %s seq %d from die %s corrupted at link cycle %llu, %s, %s\n",
           r.nul ? "NUL naming" : "flit", r.seq, kDieName[r.sender], (unsigned long long)r.sent,
           how.c_str(), end.c_str());
  };
  for (int i = 0; i < changes; i++) {
    int p = ratios[size_t(i) % ratios.size()].first;
    int q = ratios[size_t(i) % ratios.size()].second;
    Rat old_period(bench.fabric[die].q, bench.fabric[die].p);
    uint64_t moved[2][mh::kChannels];
    for (int ch = 0; ch < mh::kChannels; ch++) {
      bench.tx[die][ch].gaps.clear();
      bench.rx[die][ch].gaps.clear();
      bench.tx[die][ch].record_gaps = true;
      bench.rx[die][ch].record_gaps = true;
      moved[0][ch] = bench.tx[die][ch].accepted;
      moved[1][ch] = bench.rx[die][ch].delivered;
    }

    // Apply the ratio and wait for the clock generator to load it
    Rat apply_time = bench.now();
    printf("  change %d: die %s to %d/%d at link cycle %llu\n", i + 1, kDieName[die], p, q,
           (unsigned long long)bench.link_cycle());
    uint64_t loads = bench.ratio_loads[die];
    if (!tb::apply_ratio(bench, die, p, q)) return false;
    if (!bench.run_until([&] { return bench.ratio_loads[die] > loads; }, 3000, "the ratio load")) {
      return false;
    }
    if (bench.fabric[die].p != p || bench.fabric[die].q != q) {
      bench.fail("loaded ratio " + std::to_string(bench.fabric[die].p) + "/" +
                 std::to_string(bench.fabric[die].q) + " instead of " + std::to_string(p) + "/" +
                 std::to_string(q));
      return false;
    }
    uint64_t restart = bench.ratio_load_cycle[die];
    printf("    crossings restart at link cycle %llu\n", (unsigned long long)restart);

    // Read STATUS behind the traffic, so that the reads do not move it
    size_t status_read = bench.apb_results[die].size();
    bench.apb_queue(die, false, MH_REG_STATUS, 0);
    if (!bench.run_cycles(uint64_t(cf.number("settle", 600)))) return false;

    // Wait on for a port that a long replay recovery still holds, so that its stall is measured
    auto all_moved = [&] {
      for (int ch = 0; ch < mh::kChannels; ch++) {
        if (bench.tx[die][ch].accepted == moved[0][ch]) return false;
        if (bench.rx[die][ch].delivered == moved[1][ch]) return false;
      }
      return true;
    };
    if (!all_moved()) {
      printf("    a port has not moved since the apply, waiting on\n");
      if (!bench.run_until(all_moved, cfg.watchdog, "every port of the changing die to move")) {
        return false;
      }
    }

    // Expect the change finished at the restart, whatever the link is recovering from
    if (bench.apb_results[die].size() <= status_read) {
      bench.fail("the STATUS read after the ratio load never ended");
      return false;
    }
    const tb::ApbResult &status = bench.apb_results[die][status_read];
    printf("    STATUS 0x%02x read by link cycle %llu\n", status.rdata,
           (unsigned long long)status.end);
    if (status.slverr || (status.rdata & MH_STATUS_RATIO_PEND_MASK) ||
        !(status.rdata & MH_STATUS_XING_RUN_MASK)) {
      bench.fail("the change was still pending or the crossings were stopped after the restart");
      return false;
    }

    // Sort each gap on the die's ports into the change's own stall or a recovery stall
    Rat new_period(q, p);
    Rat period = old_period < new_period ? new_period : old_period;
    Rat change_worst;
    for (int ch = 0; ch < mh::kChannels; ch++) {
      std::vector<std::pair<Rat, Rat>> gaps[2] = {bench.tx[die][ch].gaps, bench.rx[die][ch].gaps};
      gaps[0].emplace_back(bench.tx[die][ch].last_accept, bench.now());
      gaps[1].emplace_back(bench.rx[die][ch].last_delivery, bench.now());
      bench.tx[die][ch].record_gaps = false;
      bench.rx[die][ch].record_gaps = false;
      bool idle[2] = {bench.tx[die][ch].accepted == moved[0][ch],
                      bench.rx[die][ch].delivered == moved[1][ch]};
      for (int s = 0; s < 2; s++) {
        std::string port = std::string("die ") + kDieName[die] + " " + kChannelName[ch] + " " +
                           side[s];
        if (idle[s]) {
          bench.fail(port + " port moved nothing during the change, so no stall was measured");
          return false;
        }

        // Find the port's first transfer after the restart
        Rat restart_time = Rat(int64_t(restart));
        Rat resume = bench.now();
        for (const auto &g : gaps[s]) {
          if (!(g.second < restart_time) && g.second < resume) resume = g.second;
        }
        for (const auto &g : gaps[s]) {
          if (!(apply_time < g.second)) continue;
          Rat stall = g.second - g.first - period;

          // A gap that already waited on a recovery before the change was applied counts
          // against the change from the apply on, because the change began there
          Rat start = g.first;
          Rat waited = apply_time;
          const tb::Recovery *before =
              g.first < apply_time ? first_recovery(g.first, apply_time, waited) : nullptr;
          if (before != nullptr) {
            start = apply_time;
            stall = g.second - start - period;
            report_recovery(apply_time - g.first, port, g.first, waited, *before);
          }

          // Past the restart, the rest of a gap from the moment it waits on an open recovery
          // is the recovery's, because no change can cause or shorten it
          bool before_resume = g.first < resume;
          Rat cut = before_resume ? restart_time : g.first;
          Rat opened = cut;
          const tb::Recovery *open = cut < g.second ? first_recovery(cut, g.second, opened)
                                                    : nullptr;

          // Hold the change's own part to the limit
          Rat own = stall;
          if (open != nullptr) {
            own = opened - start;
            if (own < Rat(0)) own = Rat(0);
            stall = g.second - opened;
          }
          if (worst < own) worst = own;
          if (change_worst < own) change_worst = own;
          if (stall_limit < own) {
            bench.fail(port + " stalled for " + own.str() + " link cycles from link cycle " +
                       start.str() + " in a ratio change, limit " + stall_limit.str());
            return false;
          }
          if (open != nullptr) report_recovery(stall, port, opened, opened, *open);
        }
      }
    }
    printf("    longest stall of the change %s link cycles\n", change_worst.str().c_str());
  }
  printf("  %d changes, longest stall %s link cycles, longest recovery stall %s link cycles\n",
         changes, worst.str().c_str(), worst_recovery.str().c_str());

  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000)))) return false;

  // Expect a replay timeout for every recovery stall that a replay run without a NAK ended,
  // read only now so as not to move the traffic. Recoveries that one run ended count once.
  std::set<size_t> timeout_ends[tb::kDies];
  for (size_t index : timeout_recoveries) {
    const tb::Recovery &r = bench.recoveries[index];
    if (r.copy_run == SIZE_MAX || bench.replay_runs[r.sender][r.copy_run].by_nak) continue;
    timeout_ends[r.sender].insert(r.copy_run);
  }
  for (int d = 0; d < tb::kDies; d++) {
    if (timeout_ends[d].empty()) continue;
    uint32_t timeouts = 0;
    if (!tb::read_reg(bench, d, MH_REG_CNT_TIMEOUT, timeouts)) return false;
    printf("  die %s replay timeouts %u, recoveries behind the recovery stalls %zu\n", kDieName[d],
           timeouts, timeout_ends[d].size());
    if (timeouts < timeout_ends[d].size()) {
      bench.fail(std::string("die ") + kDieName[d] + " counted fewer replay timeouts than the "
                 "recovery stalls put down to them");
      return false;
    }
  }
  if (cf.number("check_credits", 0) != 0) {
    // Stop corrupting and let every recovery end, because a credit return may still wait on a
    // replay when the last message is delivered
    bench.set_corrupt_rate(0.0);
    if (!bench.run_until([&] { return !bench.recovering(); }, cfg.watchdog,
                         "every replay recovery to end")) {
      return false;
    }
    if (!bench.run_cycles(300)) return false;
    for (int d = 0; d < tb::kDies; d++) {
      if (!tb::check_remote_credits(bench, d)) return false;
    }
  }
  return registers_at_end(cf, cfg, bench);
}

// Refuse invalid ratios and writes while a change is pending
bool test_ratio_refuse(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (!bring_up(bench) || !apply_traffic(cf, bench)) return false;
  int die = cf.get("change_die", "a") == "a" ? 0 : 1;
  std::stringstream list(cf.get("invalid", "2/4 16/32 0/1 9/8 1/5"));
  std::string item;
  uint32_t active = 0, err = 0;
  if (!tb::read_reg(bench, die, MH_REG_RATIO_ACTIVE, active)) return false;

  // Apply each invalid ratio and expect no load and the error bit
  while (list >> item) {
    int p = 0, q = 0;
    if (sscanf(item.c_str(), "%d/%d", &p, &q) != 2) {
      bench.fail("bad ratio in the case file: " + item);
      return false;
    }
    printf("  die %s applies %d/%d\n", kDieName[die], p, q);
    uint64_t loads = bench.ratio_loads[die];
    if (!tb::apply_ratio(bench, die, p, q) || !bench.run_cycles(300)) return false;
    uint32_t now_active = 0;
    if (!tb::read_reg(bench, die, MH_REG_RATIO_ACTIVE, now_active)) return false;
    if (!tb::read_reg(bench, die, MH_REG_ERR_STATUS, err)) return false;
    if (bench.ratio_loads[die] != loads || now_active != active) {
      bench.fail(item + " was loaded instead of refused");
      return false;
    }
    if (!(err & MH_ERR_RATIO_MASK)) {
      bench.fail(item + " was refused without the ERR_STATUS ratio error bit");
      return false;
    }
    if (!tb::write_reg(bench, die, MH_REG_ERR_STATUS, MH_ERR_RATIO_MASK) ||
        !tb::read_reg(bench, die, MH_REG_ERR_STATUS, err)) {
      return false;
    }
    if (err & MH_ERR_RATIO_MASK) {
      bench.fail("the ERR_STATUS ratio error bit did not clear on a write of one");
      return false;
    }
  }

  // Queue apply and a second shadow write back to back, so that the write lands while the
  // change is pending. The second ratio is valid, so only the pending change can refuse it.
  int p = 0, q = 0, other_p = 0, other_q = 0;
  parse_ratio(cf.get("valid", "7/8"), p, q);
  parse_ratio(cf.get("pending_write", "1/2"), other_p, other_q);
  int old_p = bench.fabric[die].p, old_q = bench.fabric[die].q;
  bool hit = false;
  for (int attempt = 0; attempt < 6 && !hit; attempt++) {
    int target_p = attempt % 2 == 0 ? p : old_p;
    int target_q = attempt % 2 == 0 ? q : old_q;
    if (!tb::write_reg(bench, die, MH_REG_ERR_STATUS, MH_ERR_RATIO_MASK) ||
        !tb::write_reg(bench, die, MH_REG_RATIO_ERR,
                       MH_RATIO_ERR_INVALID_MASK | MH_RATIO_ERR_BUSY_MASK) ||
        !tb::write_reg(bench, die, MH_REG_RATIO_SHADOW, MH_RATIO(target_p, target_q))) {
      return false;
    }
    printf("  die %s applies %d/%d and writes %d/%d while it is pending\n", kDieName[die],
           target_p, target_q, other_p, other_q);
    uint64_t loads = bench.ratio_loads[die];
    size_t before = bench.apb_results[die].size();
    bench.apb_queue(die, true, MH_REG_RATIO_APPLY, MH_RATIO_APPLY_MASK);
    bench.apb_queue(die, true, MH_REG_RATIO_SHADOW, MH_RATIO(other_p, other_q));
    uint64_t load_cycle = 0;
    auto written = [&] {
      if (bench.ratio_loads[die] > loads && load_cycle == 0) load_cycle = bench.link_cycle();
      return bench.apb_results[die].size() >= before + 2;
    };
    if (!bench.run_until(written, 4000, "the apply and shadow writes")) return false;
    uint64_t write_end = bench.apb_results[die][before + 1].end;
    for (size_t i = before; i < before + 2; i++) {
      if (bench.apb_results[die][i].slverr) {
        bench.fail("a ratio register write ended with PSLVERR");
        return false;
      }
    }
    auto loaded = [&] { return bench.ratio_loads[die] > loads; };
    if (!bench.run_until(loaded, 3000, "the pending ratio load")) return false;
    if (load_cycle == 0) load_cycle = bench.link_cycle();
    if (bench.fabric[die].p != target_p || bench.fabric[die].q != target_q) {
      bench.fail("loaded " + std::to_string(bench.fabric[die].p) + "/" +
                 std::to_string(bench.fabric[die].q) + " instead of the applied ratio");
      return false;
    }
    if (load_cycle <= write_end) {
      printf("    the load at link cycle %llu came before the shadow write ended at %llu, "
             "trying again\n",
             (unsigned long long)load_cycle, (unsigned long long)write_end);
      continue;
    }
    hit = true;
    printf("    shadow write ended at link cycle %llu, load at %llu\n",
           (unsigned long long)write_end, (unsigned long long)load_cycle);

    // Expect the refusal flagged and the shadow register unchanged
    uint32_t shadow = 0, ratio_err = 0;
    if (!tb::read_reg(bench, die, MH_REG_ERR_STATUS, err) ||
        !tb::read_reg(bench, die, MH_REG_RATIO_ERR, ratio_err) ||
        !tb::read_reg(bench, die, MH_REG_RATIO_SHADOW, shadow)) {
      return false;
    }
    if (!(err & MH_ERR_RATIO_MASK)) {
      bench.fail("the shadow write while pending was not flagged with the ratio error bit");
      return false;
    }
    if (!(ratio_err & MH_RATIO_ERR_BUSY_MASK)) {
      bench.fail("the shadow write while pending did not set RATIO_ERR.BUSY");
      return false;
    }
    uint32_t mask = MH_RATIO_P_MASK | MH_RATIO_Q_MASK;
    if ((shadow & mask) != MH_RATIO(target_p, target_q)) {
      char text[96];
      snprintf(text, sizeof text, "RATIO_SHADOW reads 0x%08x after a refused write, expected 0x%08x",
               shadow, MH_RATIO(target_p, target_q));
      bench.fail(text);
      return false;
    }
  }
  if (!hit) {
    bench.fail("every change loaded before the shadow write ended, so the refusal while "
               "pending was never exercised");
    return false;
  }
  if (!bench.run_cycles(1000)) return false;
  printf("  drain\n");
  if (!bench.drain(20000)) return false;
  return registers_at_end(cf, cfg, bench);
}

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);

  // Read the case
  std::string path;
  long long seed_override = -1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) {
      seed_override = std::stoll(arg.substr(6));
    } else if (arg[0] != '+') {
      path = arg;
    }
  }
  CaseFile cf;
  if (path.empty() || !read_case(path, cf)) {
    printf("FAIL cannot read test case '%s'\n", path.c_str());
    return 2;
  }

  // Refuse unknown keys so that a misspelt setting cannot weaken a test
  static const char *kKeys[] = {
      "name",          "test",          "ratio_a",       "ratio_b",        "phase_a",
      "phase_b",       "delay",         "seed",          "cycles",         "reset_a",
      "reset_b",       "watchdog",      "corrupt_rate",  "corrupt_a",      "corrupt_b",
      "corrupt_split_tails", "corrupt_naks", "check_id", "check_counters", "expect_timeouts",
      "block",         "full_rate",     "min_efficiency", "msg_share",     "share_tolerance",
      "drain",         "weights_a",     "weights_b",     "ll_class_a",     "ll_class_b",
      "repeats",       "phases",        "gap",           "link_drop",      "recovery_rate",
      "min_goodput",   "change_die",    "ratios",        "changes",        "max_stall",
      "settle",        "check_credits", "invalid",       "valid",          "pending_write",
      "corrupt_init_a", "corrupt_init_b", "corrupt_wraps", "min_wrap_replays", "min_replays",
      "expect_exhausted", "reset_die",   "reset_domain",  "reset_when",     "reset_length",
      "reset_after",   "wait_limit",    "fill",          "stall",          "stall_after",
      "resume",        "sync_die",      "sync_fault",    "fault_after",    "warm_up",
      "stall_corrupt_rate", "stall_naks", "stall_hold",  "drop_length",    "pairs",
      "split_both",    "probe_senders", "retrain_cause", "retrain_die",   "retrain_after",
      "reset_accesses", "phy_hold",      "sweep",         "active_at_reset", "ll_enable_a",
      "ll_enable_b",   "min_lowlat",    "min_behind",    "target_die",      "clear_after",
      "delays",        "check_replay_timer", "lead_min",  "lead_max",        "decoy_stall",
      "sync_delay",    "limit_die",     "replay_limit",  "replay_timeout",  "limit_retrains",
      "corrupt_run_a", "corrupt_run_b", "corrupt_both_after", "bringup_corrupt_replays",
      "min_stall_bodies", "min_credit_stops", "expect_held", "corrupt_cleaned_a",
      "corrupt_cleaned_b", "expect_nak_under_request"};
  static const char *kPortFields[] = {"rate", "len", "sparse", "null", "last", "ll_rate", "ready",
                                      "hold"};
  for (const auto &item : cf.items) {
    // Take a dotted key only as a port setting, so that a misspelt port is not skipped
    bool known = false;
    std::string port_key = item.first;
    if (port_key.rfind("a.", 0) == 0 || port_key.rfind("b.", 0) == 0) port_key = port_key.substr(2);
    for (const char *port : {"msg.", "axis."}) {
      if (port_key.rfind(port, 0) != 0) continue;
      std::string field = port_key.substr(std::string(port).size());
      for (const char *name : kPortFields) known = known || field == name;
    }
    for (const char *key : kKeys) known = known || item.first == key;
    if (!known) {
      printf("FAIL %s: unknown key '%s'\n", path.c_str(), item.first.c_str());
      return 2;
    }
  }

  // Refuse an unknown choice too, because the tests read any other value as one of them
  static const std::map<std::string, std::set<std::string>> kChoices = {
      {"change_die", {"a", "b"}},        {"reset_die", {"a", "b"}},
      {"sync_die", {"a", "b"}},          {"target_die", {"a", "b"}},
      {"limit_die", {"a", "b"}},         {"retrain_die", {"a", "b", "both"}},
      {"sync_fault", {"late", "missing"}}, {"reset_domain", {"link", "fabric", "apb"}}};
  for (const auto &item : cf.items) {
    auto choice = kChoices.find(item.first);
    if (choice != kChoices.end() && choice->second.count(item.second) == 0) {
      printf("FAIL %s: unknown value '%s' of %s\n", path.c_str(), item.second.c_str(),
             item.first.c_str());
      return 2;
    }
  }

  BenchConfig cfg;
  cfg.name = cf.get("name", path);
  if (cf.get("test") == "latency_table") {
    cfg.seed = seed_override >= 0 ? uint64_t(seed_override) : uint64_t(cf.number("seed", 1));
    cfg.delay = int(cf.number("delay", 4));
    bool ok = tb::test_latency_table(cf, cfg);
    printf("%s %s seed=%llu\n", ok ? "PASS" : "FAIL", cfg.name.c_str(),
           (unsigned long long)cfg.seed);
    return ok ? 0 : 1;
  }
  cfg.seed = seed_override >= 0 ? uint64_t(seed_override) : uint64_t(cf.number("seed", 1));
  for (int d = 0; d < tb::kDies; d++) {
    std::string suffix = d == 0 ? "_a" : "_b";
    if (!parse_ratio(cf.get("ratio" + suffix, "1/1"), cfg.p[d], cfg.q[d])) {
      printf("FAIL %s: illegal ratio%s\n", cfg.name.c_str(), suffix.c_str());
      return 2;
    }
    cfg.phase[d] = int(cf.number("phase" + suffix, 0));
    cfg.reset_cycles[d] = int(cf.number("reset" + suffix, 16));
    cfg.corrupt_words[d] = parse_list(cf.get("corrupt" + suffix));
  }
  cfg.delay = int(cf.number("delay", 4));
  cfg.corrupt_rate = cf.number("corrupt_rate", 0.0);
  cfg.corrupt_split_tails = int(cf.number("corrupt_split_tails", 0));
  cfg.corrupt_naks = int(cf.number("corrupt_naks", 0));
  cfg.corrupt_inits[0] = int(cf.number("corrupt_init_a", 0));
  cfg.corrupt_inits[1] = int(cf.number("corrupt_init_b", 0));
  cfg.corrupt_cleaned[0] = int(cf.number("corrupt_cleaned_a", 0));
  cfg.corrupt_cleaned[1] = int(cf.number("corrupt_cleaned_b", 0));
  cfg.corrupt_wraps = int(cf.number("corrupt_wraps", 0));
  cfg.watchdog = uint64_t(cf.number("watchdog", 4000));
  cfg.phy_hold = cf.number("phy_hold", 0) != 0;
  cfg.replay_timeout = cf.number("check_replay_timer", 0) != 0 ? MH_REPLAY_TIMEOUT_RESET : 0;
  // Refuse a case without a test kind, which would otherwise run nothing and pass
  if (!cf.has("test")) {
    printf("FAIL %s: no test kind\n", cfg.name.c_str());
    return 1;
  }
  std::string test = cf.get("test");
  if (test == "replay_limit" && !tb::corrupt_runs(cf, cfg)) {
    printf("FAIL %s: bad corruption run\n", cfg.name.c_str());
    return 2;
  }
  printf("RUN %s test=%s seed=%llu ratio=%d/%d:%d/%d phase=%d:%d D=%d\n", cfg.name.c_str(),
         test.c_str(), (unsigned long long)cfg.seed, cfg.p[0], cfg.q[0], cfg.p[1], cfg.q[1],
         cfg.phase[0], cfg.phase[1], cfg.delay);

  Bench bench(cfg, ctx.get());
  bench.strict_nul_seq = cfg.corrupt_rate == 0.0 && cfg.corrupt_words[0].empty() &&
                         cfg.corrupt_words[1].empty() && cfg.corrupt_split_tails == 0 &&
                         cfg.corrupt_naks == 0 && cfg.corrupt_inits[0] == 0 &&
                         cfg.corrupt_inits[1] == 0 && cfg.corrupt_wraps == 0 &&
                         cfg.corrupt_cleaned[0] == 0 && cfg.corrupt_cleaned[1] == 0;

  // Run the test body
  bool ok = false;
  if (test == "traffic") {
    ok = test_traffic(cf, cfg, bench);
  } else if (test == "latency") {
    ok = test_latency(cf, cfg, bench);
  } else if (test == "ratio_change") {
    ok = test_ratio_change(cf, cfg, bench);
  } else if (test == "ratio_refuse") {
    ok = test_ratio_refuse(cf, cfg, bench);
  } else if (test == "recovery") {
    ok = test_recovery(cf, bench);
  } else if (test == "reset") {
    ok = tb::test_reset(cf, cfg, bench);
  } else if (test == "reset_full") {
    ok = tb::test_reset_full(cf, cfg, bench);
  } else if (test == "sync") {
    ok = tb::test_sync(cf, cfg, bench);
  } else if (test == "counters") {
    ok = tb::test_counters(cf, cfg, bench);
  } else if (test == "bring_up") {
    ok = tb::test_bring_up(cf, cfg, bench);
  } else if (test == "probe") {
    ok = tb::test_probe(cf, cfg, bench);
  } else if (test == "retrain") {
    ok = tb::test_retrain(cf, cfg, bench);
  } else if (test == "held_words") {
    ok = tb::test_held_words(cf, cfg, bench);
  } else if (test == "nak_timeout") {
    ok = tb::test_nak_timeout(cf, cfg, bench);
  } else if (test == "lowlat") {
    ok = tb::test_lowlat(cf, cfg, bench);
  } else if (test == "link_en_clear") {
    ok = tb::test_link_en_clear(cf, cfg, bench);
  } else if (test == "fabric_reset_ratio") {
    ok = tb::test_fabric_reset_ratio(cf, cfg, bench);
  } else if (test == "sync_link_reset") {
    ok = tb::test_sync_link_reset(cf, cfg, bench);
  } else if (test == "apb_reset") {
    ok = tb::test_apb_reset(cf, cfg, bench);
  } else if (test == "probe_stall") {
    ok = tb::test_probe_stall(cf, cfg, bench);
  } else if (test == "probe_unarmed") {
    ok = tb::test_probe_unarmed(cf, cfg, bench);
  } else if (test == "sync_after_reset") {
    ok = tb::test_sync_after_reset(cf, cfg, bench);
  } else if (test == "replay_limit") {
    ok = tb::test_replay_limit(cf, cfg, bench);
  } else if (test == "limit_adjacent") {
    ok = tb::test_limit_adjacent(cf, cfg, bench);
  } else {
    bench.fail("unknown test kind " + test);
  }
  ok = ok && !bench.failed();

  // Check that every aimed corruption found its word and that the wire saw the replays asked for
  if (ok && bench.aims_left() > 0) {
    bench.fail(std::to_string(bench.aims_left()) + " aimed corruptions never found their word");
    ok = false;
  }
  uint64_t replays = bench.wire[0]->replays + bench.wire[1]->replays;
  uint64_t wraps = bench.wire[0]->wrap_replays + bench.wire[1]->wrap_replays;
  if (cf.has("min_replays") || cf.has("min_wrap_replays")) {
    printf("  replays %llu, replays across the sequence wrap %llu\n", (unsigned long long)replays,
           (unsigned long long)wraps);
  }
  if (ok && replays < uint64_t(cf.number("min_replays", 0))) {
    bench.fail("only " + std::to_string(replays) + " replays seen on the wire");
    ok = false;
  }
  if (ok && wraps < uint64_t(cf.number("min_wrap_replays", 0))) {
    bench.fail("only " + std::to_string(wraps) + " replays crossed the sequence wrap");
    ok = false;
  }

  // Fail on ports that accepted while the logic behind them was in reset
  if (ok && !bench.violations().empty()) {
    bench.fail(std::to_string(bench.violations().size()) + " port violations, first: " +
               bench.violations().front());
    ok = false;
  }

  // Summarize
  uint64_t sent = 0, nulls = 0;
  for (int d = 0; d < tb::kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      const mh::ChannelModel &m = bench.model[d][ch];
      sent += m.accepted();
      nulls += m.nulls_dropped();
      printf("  die %s %s: %zu sent, %zu delivered, %llu null transfers dropped\n", kDieName[d],
             kChannelName[ch], m.accepted(), m.delivered(), (unsigned long long)m.nulls_dropped());
    }
    const mh::WireMonitor &w = *bench.wire[d];
    printf("  die %s wire: %llu words, %llu new flits, %llu replayed, %llu NUL, %llu INIT, "
           "%llu NAK, %llu corrupted\n",
           kDieName[d], (unsigned long long)w.words, (unsigned long long)w.new_flits,
           (unsigned long long)w.replayed_flits, (unsigned long long)w.nul_words,
           (unsigned long long)w.init_words, (unsigned long long)w.naks,
           (unsigned long long)bench.words_corrupted[d]);
  }
  for (int d = 0; d < tb::kDies; d++) {
    printf("  die %s NULs followed by a flit of their seq %llu, by a later one after an ack %llu\n",
           kDieName[d], (unsigned long long)bench.nuls_followed[d],
           (unsigned long long)bench.nuls_skipped[d]);
    printf("  die %s fabric ports probed at %llu fabric edges, message ready at %llu and receive "
           "valid at %llu, stream TREADY at %llu and TVALID at %llu\n",
           kDieName[d], (unsigned long long)bench.port_probes[d],
           (unsigned long long)bench.port_probes_ready[d],
           (unsigned long long)bench.port_probes_valid[d],
           (unsigned long long)bench.port_probes_tready[d],
           (unsigned long long)bench.port_probes_tvalid[d]);
  }
  char head[200];
  snprintf(head, sizeof head, "%s seed=%llu ratio=%d/%d:%d/%d D=%d link_cycles=%llu messages=%llu",
           cfg.name.c_str(), (unsigned long long)cfg.seed, cfg.p[0], cfg.q[0], cfg.p[1], cfg.q[1],
           cfg.delay, (unsigned long long)bench.link_cycle(), (unsigned long long)sent);
  if (ok) {
    printf("PASS %s\n", head);
    return 0;
  }
  printf("FAIL %s: %s\n", head, bench.error().c_str());
  return 1;
}
