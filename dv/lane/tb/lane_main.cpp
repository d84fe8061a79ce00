// Top-level cases of the lane repair controller

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <sstream>

#include "lane_bench.h"

using namespace lane;

namespace {

// Case file: key = value lines, # comments
struct CaseFile {
  std::map<std::string, std::string> items;
  bool has(const std::string &key) const { return items.count(key) != 0; }
  std::string get(const std::string &key, const std::string &fallback = "") const {
    auto it = items.find(key);
    return it == items.end() ? fallback : it->second;
  }
  long number(const std::string &key, long fallback) const {
    return has(key) ? std::stol(get(key)) : fallback;
  }
  double real(const std::string &key, double fallback) const {
    return has(key) ? std::stod(get(key)) : fallback;
  }
  // A per-side key such as "a.test_frames", falling back to the shared key
  long side_number(int side, const std::string &key, long fallback) const {
    std::string own = std::string(side ? "b." : "a.") + key;
    return has(own) ? number(own, fallback) : number(key, fallback);
  }
};

bool read_case(const std::string &path, CaseFile &out) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  auto trim = [](const std::string &text) {
    size_t a = text.find_first_not_of(" \t\r");
    size_t b = text.find_last_not_of(" \t\r");
    return a == std::string::npos ? std::string() : text.substr(a, b - a + 1);
  };
  while (std::getline(in, line)) {
    line = line.substr(0, line.find('#'));
    size_t eq = line.find('=');
    if (eq == std::string::npos) continue;
    out.items[trim(line.substr(0, eq))] = trim(line.substr(eq + 1));
  }
  return true;
}

int pick(std::mt19937_64 &rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

// Lanes not yet used for a fault, in random order
std::vector<int> shuffled_lanes(std::mt19937_64 &rng) {
  std::vector<int> lanes;
  for (int l = 0; l < kLanes; l++) lanes.push_back(l);
  std::shuffle(lanes.begin(), lanes.end(), rng);
  return lanes;
}

// Place faults such as "dead:2,swap:1" on one direction
bool place_faults(const std::string &text, PhyConfig &pc, std::mt19937_64 &rng, double rate,
                  std::string &placed) {
  std::vector<int> free = shuffled_lanes(rng);
  std::stringstream in(text);
  std::string part;
  char note[64];
  while (std::getline(in, part, ',')) {
    size_t colon = part.find(':');
    if (colon == std::string::npos) return false;
    std::string kind = part.substr(0, colon);
    int count = std::stoi(part.substr(colon + 1));
    for (int i = 0; i < count; i++) {
      if (free.size() < 2) return false;
      int lane = free.back();
      free.pop_back();
      if (kind == "swap") {
        int other = free.back();
        free.pop_back();
        pc.swap(lane, other);
        snprintf(note, sizeof note, " swap %d,%d", lane, other);
      } else if (kind == "late") {
        pc.skew[lane] += 256;
        snprintf(note, sizeof note, " late %d", lane);
      } else {
        LaneFault &f = pc.fault[lane];
        if (kind == "dead") f.kind = Fault::kDead;
        else if (kind == "stuck0") f.kind = Fault::kStuck0;
        else if (kind == "stuck1") f.kind = Fault::kStuck1;
        else if (kind == "biterr") f.kind = Fault::kBitErrors, f.rate = rate;
        else return false;
        snprintf(note, sizeof note, " %s %d", kind.c_str(), lane);
      }
      placed += note;
    }
  }
  return true;
}

bool make_config(const CaseFile &cf, BenchConfig &cfg) {
  cfg.name = cf.get("name", "lane");
  cfg.seed = uint64_t(cf.number("seed", 1));
  cfg.watchdog = uint64_t(cf.number("watchdog", 200000));
  cfg.max_attempts = int(cf.number("max_attempts", 40));
  cfg.trace_every = int(cf.number("trace_every", 0));
  std::mt19937_64 rng(cfg.seed * 1000003 + 17);
  for (int d = 0; d < kSides; d++) {
    PhyConfig &pc = cfg.phy[d];
    const char *dir = d == 0 ? "ab." : "ba.";
    pc.lanes = kLanes;
    std::string skew = cf.get(dir + std::string("skew"), cf.get("skew", "none"));
    int skew_max = int(cf.number("skew_max", kMaxSkew));
    pc.delay = cf.get("delay", "0") == "random" ? pick(rng, 0, kMaxDelay) : int(cf.number("delay", 0));
    std::string detect = cf.get("detect", "0");
    for (int l = 0; l < kLanes; l++) {
      pc.detect[l] = detect == "random" ? pick(rng, 0, kMaxDetect) : std::stoi(detect);
      if (skew == "random") pc.skew[l] = pick(rng, 0, skew_max);
    }
    if (skew != "none" && skew != "random") {
      std::stringstream in(skew);
      std::string part;
      for (int l = 0; l < kLanes && std::getline(in, part, ','); l++) pc.skew[l] = std::stoi(part);
    }
    pc.noise_when_off = cf.number("noise", 0) != 0;
    std::string faults = cf.get(dir + std::string("fault"), cf.get("fault", ""));
    if (faults == "random") {
      // Leave at most SPARE_LANES lanes bad, a swap costing two
      static const char *const kinds[] = {"dead", "stuck0", "stuck1", "biterr", "late", "swap"};
      int left = pick(rng, 0, kSpares);
      faults.clear();
      while (left > 0) {
        int kind = pick(rng, 0, left >= 2 ? 5 : 4);
        faults += std::string(faults.empty() ? "" : ",") + kinds[kind] + ":1";
        left -= kind == 5 ? 2 : 1;
      }
    }
    std::string placed;
    if (!faults.empty() && !place_faults(faults, pc, rng, cf.real("biterr_rate", 0.01), placed)) {
      printf("ERROR %s: cannot place faults '%s'\n", cfg.name.c_str(), faults.c_str());
      return false;
    }
    std::string skews;
    for (int l = 0; l < kLanes; l++) skews += (l ? "," : "") + std::to_string(pc.skew[l]);
    printf("  %s: delay %d, skews %s, detect %s,%s%s\n", d == 0 ? "A to B" : "B to A", pc.delay,
           skews.c_str(), detect.c_str(), placed.empty() ? " no faults" : " faults", placed.c_str());
  }
  return true;
}

// Program the registers a case sets, before the links are enabled
bool program(const CaseFile &cf, Bench &bench) {
  for (int s = 0; s < kSides; s++) {
    struct Item {
      const char *key;
      uint32_t addr;
    } items[] = {{"test_frames", kRegTestFrames},
                 {"err_limit", kRegErrLimit},
                 {"train_timeout", kRegTrainTimeout},
                 {"lane_disable", kRegLaneDisable},
                 {"irq_enable", kRegIrqEnable}};
    for (const Item &item : items) {
      long value = cf.side_number(s, item.key, -1);
      if (value < 0) continue;
      printf("  %s: %s = %ld\n", kSideName[s], item.key, value);
      if (!bench.write(s, item.addr, uint32_t(value))) return false;
    }
  }
  return true;
}

// Enable both links, optionally apart, and wait for data mode on both sides
bool bring_up(const CaseFile &cf, Bench &bench, bool bound) {
  int apart[kSides] = {int(cf.number("a.enable_at", 0)), int(cf.number("b.enable_at", 0))};
  uint64_t start = bench.now();
  for (int s = 0; s < kSides; s++) {
    if (apart[s] == 0) bench.set_link_en(s, true);
  }
  for (int s = 0; s < kSides; s++) {
    if (apart[s] > 0) {
      if (!bench.run(start + uint64_t(apart[s]) - bench.now())) return false;
      bench.set_link_en(s, true);
    }
  }
  if (bound) bench.arm_link_up_bound(bench.now());
  int frames = std::max(bench.regs[0].test_frames, bench.regs[1].test_frames);
  uint64_t limit = uint64_t(cf.number("up_limit", 3 * t_up(kMaxDelay, frames)));
  return bench.run_until([&] { return bench.both_in_data(); }, limit, "data mode on both sides");
}

bool settle(const CaseFile &cf, Bench &bench, uint64_t cycles) {
  uint64_t limit = uint64_t(cf.number("recover_limit", 4 * t_up(kMaxDelay, kTestFramesDefault)));
  if (!bench.run_until([&] { return bench.both_in_data(); }, limit, "data mode on both sides")) {
    return false;
  }
  return bench.run(cycles);
}

bool both_certain(Bench &bench) {
  for (int s = 0; s < kSides; s++) {
    if (!predict(bench.view(s, 0, 0)).link_certain()) return false;
  }
  return true;
}

// A selected lane of a receiver, at random
int selected_lane(Bench &bench, int receiver) {
  std::vector<int> lanes = rx_source(bench.attempt(receiver).rx_mask);
  return lanes[size_t(pick(bench.rng, 0, int(lanes.size()) - 1))];
}

// Take both links down, set new skews on both directions, and enable again
bool restart_with(Bench &bench, const std::function<bool(int, PhyConfig &)> &place) {
  for (int s = 0; s < kSides; s++) bench.set_link_en(s, false);
  if (!bench.run_until([&] { return bench.tx_en(0) == 0 && bench.tx_en(1) == 0; }, 100,
                       "transmitters off")) {
    return false;
  }
  if (!bench.run(60)) return false;
  for (int d = 0; d < kSides; d++) {
    if (!place(d, bench.phy(d).config())) {
      bench.fail("cannot place the skews of this attempt");
      return false;
    }
  }
  for (int s = 0; s < kSides; s++) bench.set_link_en(s, true);
  bench.arm_link_up_bound(bench.now());
  return true;
}

std::string skew_text(const PhyConfig &pc) {
  std::string text;
  for (int l = 0; l < kLanes; l++) text += (l ? "," : "") + std::to_string(pc.skew[l]);
  return text;
}

// Skew in UI with the given arrival in words, no lower than `low` and no higher than `high`
int skew_at(Bench &bench, int arrival, int low, int high) {
  int first = std::max(low, arrival == 0 ? 0 : 32 * arrival - 31);
  int last = std::min(high, 32 * arrival);
  return first > last ? -1 : pick(bench.rng, first, last);
}

// Lanes 0 to LANES/2-1 and the rest, four words apart, the earliest lane at `offset` UI
bool place_groups(Bench &bench, PhyConfig &pc, int offset, bool low_early) {
  int arrival = arrival_words(offset);
  int earliest = low_early ? 0 : kLanes - 1;
  for (int l = 0; l < kLanes; l++) {
    bool early = (l < kLanes / 2) == low_early;
    int skew = l == earliest ? offset
                             : skew_at(bench, early ? arrival : arrival + 4, offset, offset + kMaxSkew);
    if (skew < 0) return false;
    pc.skew[l] = skew;
  }
  bench.note("lanes %s early by four words, earliest at %d UI: skews %s",
             low_early ? "0 to 8" : "9 to 17", offset, skew_text(pc).c_str());
  return true;
}

// Two lanes at each of five arrivals from a random earliest lane, the rest between
// them, and one lane `words` words after the earliest; returns that lane
int place_outlier(Bench &bench, PhyConfig &pc, int words) {
  int offset = pick(bench.rng, 1, 31);
  if (offset == 1) offset = 0;
  int arrival = arrival_words(offset);
  std::vector<int> lanes = shuffled_lanes(bench.rng);
  for (int i = 0; i < kLanes; i++) {
    int l = lanes[size_t(i)];
    int skew = i == 0 ? offset
               : i < 10 ? skew_at(bench, arrival + i / 2, offset, offset + kMaxSkew)
                        : pick(bench.rng, offset, offset + kMaxSkew);
    if (skew < 0) return -1;
    pc.skew[l] = skew;
  }
  int outlier = lanes[10];
  pc.skew[outlier] = offset + 32 * words;
  bench.note("lane %d %d words after the earliest lane at %d UI: skews %s", outlier, words, offset,
             skew_text(pc).c_str());
  return outlier;
}

// Cases

bool test_basic(const CaseFile &cf, Bench &bench) {
  if (!bring_up(cf, bench, both_certain(bench))) return false;
  if (!bench.run(uint64_t(cf.number("data_cycles", 2000)))) return false;
  return bench.check_final();
}

bool test_skew_sweep(const CaseFile &cf, Bench &bench) {
  int offsets = int(cf.number("offsets", 32));
  if (!bring_up(cf, bench, true)) return false;
  for (int offset = 0; offset < offsets; offset++) {
    for (int s = 0; s < kSides; s++) bench.set_link_en(s, false);
    if (!bench.run_until([&] { return bench.tx_en(0) == 0 && bench.tx_en(1) == 0; }, 100,
                         "transmitters off")) {
      return false;
    }
    if (!bench.run(60)) return false;
    int spread = int(cf.number("skew_min", 96));
    for (int d = 0; d < kSides; d++) {
      PhyConfig &pc = bench.phy(d).config();
      int earliest = spread + (offset + 7 * d) % 32;
      int first = pick(bench.rng, 0, kLanes - 1);
      for (int l = 0; l < kLanes; l++) pc.skew[l] = l == first ? earliest : pick(bench.rng, earliest, kMaxSkew);
    }
    bench.note("attempt with the earliest lane at bit offset %d", offset);
    for (int s = 0; s < kSides; s++) bench.set_link_en(s, true);
    bench.arm_link_up_bound(bench.now());
    if (!settle(cf, bench, 100)) return false;
    for (int s = 0; s < kSides; s++) {
      if (!bench.check_lane_status(s)) return false;
    }
  }

  // Two groups four words apart, in both orders, at each bit offset the case lists
  std::stringstream list(cf.get("group_offsets", ""));
  std::string item;
  while (std::getline(list, item, ',')) {
    int offset = std::stoi(item);
    for (int order = 0; order < 2; order++) {
      if (!restart_with(bench, [&](int d, PhyConfig &pc) {
            bool low_early = (order + d) % 2 == 0;
            return place_groups(bench, pc, offset, low_early);
          })) {
        return false;
      }
      if (!settle(cf, bench, 100)) return false;
      for (int r = 0; r < kSides; r++) {
        const AttemptTrack &a = bench.attempt(r);
        const Prediction &p = a.prediction;
        bool low_early = (order + 1 - r) % 2 == 0;
        if (!p.order_checked || !p.window_certain || p.latency_min != p.latency_max) {
          bench.fail(std::string(kSideName[r]) + ": the model leaves the order of the lane groups "
                     "open: " + p.describe());
          return false;
        }
        if (a.rx_mask != kAllLanes) {
          char text[120];
          snprintf(text, sizeof text, "%s: receive mask 0x%05x with two groups four words apart",
                   kSideName[r], a.rx_mask);
          bench.fail(text);
          return false;
        }
        if (!bench.check_lane_status(r)) return false;
        bench.cover(low_early ? "deskew_order_low_early" : "deskew_order_high_early");
      }
    }
  }
  return bench.check_final();
}

// A lane 5 to 7 words after the earliest, with the rest over five phases so that
// the window is fixed and leaves it out
bool test_skew_out(const CaseFile &cf, Bench &bench) {
  if (!bring_up(cf, bench, true)) return false;
  std::stringstream list(cf.get("outlier_words", "5,6,7"));
  std::string item;
  while (std::getline(list, item, ',')) {
    int words = std::stoi(item);
    int outlier[kSides] = {};
    if (!restart_with(bench, [&](int d, PhyConfig &pc) {
          outlier[d] = place_outlier(bench, pc, words);
          return outlier[d] >= 0;
        })) {
      return false;
    }
    if (!settle(cf, bench, 100)) return false;
    for (int r = 0; r < kSides; r++) {
      int lane = outlier[1 - r];
      const AttemptTrack &a = bench.attempt(r);
      char text[200];
      if (a.prediction.lane[lane].allowed != 1u << kSkew) {
        bench.fail(std::string(kSideName[r]) + ": the skews do not fix the window: " +
                   a.prediction.describe());
        return false;
      }
      uint32_t status = 0;
      if (!bench.read(r, kRegLaneStatus + 4 * uint32_t(lane), status)) return false;
      int reason = int((status >> 1) & 7);
      bench.note("%s: lane %d %d words late reads LANE_STATUS 0x%08x, %s", kSideName[r], lane,
                 words, status, reason_name(reason));
      if (reason != kSkew || a.rx_mask != (kAllLanes & ~(1u << lane))) {
        snprintf(text, sizeof text, "%s: lane %d %d words late shows %s, receive mask 0x%05x; "
                 "SKEW expected",
                 kSideName[r], lane, words, reason_name(reason), a.rx_mask);
        bench.fail(text);
        return false;
      }
      if (!bench.check_lane_status(r)) return false;
    }
  }
  return bench.check_final();
}

// A locked lane that drops before RX_DONE is FELL, and the link comes up without it
bool test_fell(const CaseFile &cf, Bench &bench) {
  bench.set_link_en(0, true);
  bench.set_link_en(1, true);
  bench.arm_link_up_bound(bench.now());
  uint64_t after = uint64_t(cf.number("fall_after", 600));
  int lane[kSides] = {};
  for (int r = 0; r < kSides; r++) {
    if (!bench.run_until([&] { return bench.attempt(r).lock_start != kNever; }, 2000,
                         "the lock wait")) {
      return false;
    }
  }
  for (int r = 0; r < kSides; r++) {
    uint64_t at = bench.attempt(r).lock_start + after + 40 * uint64_t(r);
    if (!bench.run_until([&] { return bench.now() >= at; }, 2000, "the lane fall")) return false;
    if (bench.attempt(r).rx_done) {
      bench.fail(std::string(kSideName[r]) + ": RX_DONE before the lane fall; raise TEST_FRAMES");
      return false;
    }
    lane[r] = pick(bench.rng, 0, kLanes - 1);
    LaneFault &f = bench.phy(1 - r).config().fault[lane[r]];
    f.kind = Fault::kDead;
    f.from = bench.now();
    bench.note("lane %d into %s dies %llu cycles after its lock wait started", lane[r],
               kSideName[r], (unsigned long long)(bench.now() - bench.attempt(r).lock_start));
  }
  if (!settle(cf, bench, 500)) return false;
  for (int r = 0; r < kSides; r++) {
    char text[200];
    uint32_t status = 0;
    if (!bench.read(r, kRegLaneStatus + 4 * uint32_t(lane[r]), status)) return false;
    int reason = int((status >> 1) & 7);
    bench.note("%s: fallen lane %d reads LANE_STATUS 0x%08x, %s", kSideName[r], lane[r], status,
               reason_name(reason));
    if (reason != kFell || !(status & 1) || ((bench.attempt(r).rx_mask >> lane[r]) & 1)) {
      snprintf(text, sizeof text, "%s: fallen lane %d shows %s, locked %d, receive mask 0x%05x; "
               "FELL and locked expected",
               kSideName[r], lane[r], reason_name(reason), int(status & 1), bench.attempt(r).rx_mask);
      bench.fail(text);
      return false;
    }
    if (bench.attempts_seen[r] != 1) {
      snprintf(text, sizeof text, "%s: %llu attempts, the lane fall must not restart", kSideName[r],
               (unsigned long long)bench.attempts_seen[r]);
      bench.fail(text);
      return false;
    }
  }
  return bench.check_final();
}

bool test_too_few(const CaseFile &cf, Bench &bench) {
  int receiver = 1;
  int retries = int(cf.number("retries", 3));
  if (!bench.write(receiver, kRegIrqEnable, 1)) return false;
  bench.set_link_en(0, true);
  bench.set_link_en(1, true);
  auto few = [&] { return bench.fail_seen[receiver][kFailFewLanes]; };
  if (!bench.run_until([&] { return few() >= 1; }, 6000, "the first FEW_LANES failure")) return false;
  if (!bench.run(10)) return false;
  if (!bench.irq(receiver)) {
    bench.fail("B: o_irq low after a failed attempt with IRQ_ENABLE bit 0 set");
    return false;
  }
  uint32_t status = 0;
  if (!bench.read(receiver, kRegStatus, status)) return false;
  int good = int((status >> 8) & 31), reason = int((status >> 16) & 7);
  bench.note("B: STATUS 0x%08x, GOOD_LANES %d, LAST_FAIL %s", status, good, fail_name(reason));
  if (reason != kFailFewLanes || good != kLogicalLanes - 1) {
    bench.fail("B: STATUS does not show FEW_LANES with 15 good lanes");
    return false;
  }
  if (!bench.write(receiver, kRegIrqStatus, 1) || !bench.run(10)) return false;
  if (bench.irq(receiver) && few() == 1) {
    bench.fail("B: o_irq stays high after IRQ_STATUS bit 0 was cleared");
    return false;
  }
  if (!bench.run_until([&] { return few() >= uint64_t(retries); }, 3000 * uint64_t(retries),
                       "repeated FEW_LANES failures")) {
    return false;
  }
  if (bench.link_up(0) || bench.link_up(1) || bench.link_ups[0] || bench.link_ups[1]) {
    bench.fail("link up with too few good lanes");
    return false;
  }

  // Heal one dead lane and let the next attempt link up
  PhyConfig &pc = bench.phy(0).config();
  for (int l = 0; l < kLanes; l++) {
    if (pc.fault[l].kind != Fault::kNone) {
      pc.fault[l].until = bench.now();
      bench.note("lane %d of A to B heals", l);
      break;
    }
  }
  if (!settle(cf, bench, 1000)) return false;
  return bench.check_final();
}

bool test_fail_in_data(const CaseFile &cf, Bench &bench) {
  if (!bring_up(cf, bench, both_certain(bench))) return false;
  if (!bench.run(500)) return false;
  int lane = selected_lane(bench, 1);
  bench.note("selected lane %d of A to B fails in data mode", lane);
  LaneFault &f = bench.phy(0).config().fault[lane];
  f.kind = Fault::kDead;
  f.from = bench.now();
  uint64_t ends = bench.end_seen[1][kEndLaneDown];
  if (!bench.run_until([&] { return bench.end_seen[1][kEndLaneDown] > ends; }, 20,
                       "B's data mode to end")) {
    return false;
  }
  if (!settle(cf, bench, 1000)) return false;
  if ((bench.attempt(1).rx_mask >> lane) & 1) {
    bench.fail("B still uses the dead lane");
    return false;
  }
  return bench.check_final();
}

bool test_die_before_sod(const CaseFile &cf, Bench &bench) {
  bench.set_link_en(0, true);
  bench.set_link_en(1, true);
  if (!bench.run_until([&] { return bench.attempt(1).rx_done; }, 4000, "B's RX_DONE")) return false;
  if (bench.rx_valid(1)) {
    bench.fail("B in data mode already at RX_DONE");
    return false;
  }
  int lane = selected_lane(bench, 1);
  bench.note("selected lane %d of A to B dies after RX_DONE, before SOD", lane);
  LaneFault &f = bench.phy(0).config().fault[lane];
  f.kind = Fault::kDead;
  f.from = bench.now();
  uint64_t fails = bench.fail_seen[1][kFailLaneDown];
  if (!bench.run_until([&] { return bench.fail_seen[1][kFailLaneDown] > fails; }, 40,
                       "B to fail on LANE_DOWN")) {
    return false;
  }
  if (bench.data_modes[1] != 0) {
    bench.fail("B reached data mode before the restart");
    return false;
  }
  if (!settle(cf, bench, 1000)) return false;
  return bench.check_final();
}

// Retrain A in rounds while B waits past RX_DONE with one unchanged record. The lanes
// to A stay dead until B's RX_DONE, so A's first votes meet the record that its last
// attempt read, and every other frame of B is spoiled around them.
bool far_record_rounds(const CaseFile &cf, Bench &bench) {
  int rounds = int(cf.number("far_record_rounds", 0));
  PhyConfig &back = bench.phy(1).config();
  auto kill = [&] {
    for (int l = 0; l < kLanes; l++) {
      back.fault[l].kind = Fault::kDead;
      back.fault[l].from = bench.now();
      back.fault[l].until = kForever;
    }
    bench.note("every lane from B to A dies");
  };
  if (rounds > 0) kill();
  for (int round = 0; round <= rounds && rounds > 0; round++) {
    uint64_t number = bench.attempt(1).number;
    if (!bench.run_until([&] { return bench.attempt(1).number > number && bench.attempt(1).rx_done; },
                         8000, "B's RX_DONE with the lanes to A down") ||
        !bench.run(100)) {
      return false;
    }
    for (int l = 0; l < kLanes; l++) back.fault[l].until = bench.now();
    bench.note("round %d: every lane from B to A heals", round);
    if (!bench.run_until([&] { return bench.attempt(0).lock_start != kNever; }, 200,
                         "A's lock wait")) {
      return false;
    }

    // Spoil every other frame from well after the lock to well after the votes start
    if (round > 0) {
      uint64_t lock = bench.attempt(0).lock_start;
      back.tamper.info_from = lock + 400 - uint64_t(back.delay);
      back.tamper.info_until = lock + uint64_t(kLockWaitCycles) + 240;
      back.tamper.info_parity = round % 2;
      bench.note("frames of B with %s numbers spoiled from cycle %llu to %llu",
                 round % 2 ? "odd" : "even", (unsigned long long)back.tamper.info_from,
                 (unsigned long long)back.tamper.info_until);
    }
    if (!bench.run_until([&] { return bench.attempt(0).tx_mapped; }, 2000, "A's TX_MAPPED")) {
      return false;
    }
    if (bench.attempt(0).rx_done) {
      bench.fail("A reached RX_DONE before its retrain; the round needs a longer test");
      return false;
    }
    if (!bench.retrain(0) ||
        !bench.run_until([&] { return bench.tx_en(0) == 0; }, 40, "A's transmitters off")) {
      return false;
    }
    if (round < rounds) kill();
  }
  if (rounds > 0) {
    bench.note("%llu frames of B spoiled", (unsigned long long)bench.phy(1).frames_spoiled());
    if (bench.phy(1).frames_spoiled() == 0) {
      bench.fail("no frame of B was spoiled");
      return false;
    }
    if (!settle(cf, bench, 1000)) return false;
  }
  return true;
}

bool test_sod_corrupt(const CaseFile &cf, Bench &bench) {
  int lanes = int(cf.number("sod_lanes", 8));
  std::vector<int> order;
  for (int l = 0; l < kLogicalLanes; l++) order.push_back(l);
  std::shuffle(order.begin(), order.end(), bench.rng);
  Tamper &t = bench.phy(0).config().tamper;
  for (int i = 0; i < lanes; i++) t.sod_lanes |= 1u << order[size_t(i)];
  t.sod_attempts = 1;
  bench.note("SOD corrupted on lanes 0x%05x of A to B in the first attempt", t.sod_lanes);
  bool taken = kLogicalLanes - lanes >= kSodVotes;
  if (!bring_up(cf, bench, taken)) return false;
  if (!bench.run(1000)) return false;
  uint64_t timeouts = bench.fail_seen[1][kFailTimeout];
  bench.note("B: %llu time-outs, %llu attempts", (unsigned long long)timeouts,
             (unsigned long long)bench.attempts_seen[1]);
  if (taken && (bench.attempts_seen[0] != 1 || bench.attempts_seen[1] != 1)) {
    bench.fail("SOD with the smallest vote was not taken in the first attempt");
    return false;
  }
  if (!taken && timeouts != 1) {
    bench.fail("B did not time out once after missing SOD");
    return false;
  }
  if (bench.phy(0).sod_tampered != uint64_t(lanes)) {
    bench.fail("the PHY corrupted another number of SOD words than asked");
    return false;
  }
  if (!far_record_rounds(cf, bench)) return false;
  return bench.check_final();
}

bool test_ready_corrupt(const CaseFile &cf, Bench &bench) {
  Tamper &t = bench.phy(0).config().tamper;
  t.ready_lanes = kAllLanes;
  t.ready_attempts = int(cf.number("ready_attempts", -1));
  bench.note("info words of every READY frame of A corrupted");
  if (!bring_up(cf, bench, cf.number("bound", 1) != 0)) return false;
  if (!bench.run(1000)) return false;
  bench.note("%llu READY info words corrupted", (unsigned long long)bench.phy(0).ready_tampered);
  if (bench.phy(0).ready_tampered == 0) {
    bench.fail("no READY frame was corrupted");
    return false;
  }
  return bench.check_final();
}

// Hold a side in WAIT_EN with its link enable low, where no attempt runs, so
// nothing may end or count
bool wait_en_quiet(Bench &bench, int side, uint64_t raise) {
  if (!bench.run_until([&] { return bench.tx_en(side) == 0; }, 20, "the transmitters off")) {
    return false;
  }
  if (!bench.run(uint64_t(kTxOffCycles + 8))) return false;
  uint32_t failed[2] = {}, status = 0;
  if (!bench.read(side, kRegCntFailed, failed[0])) return false;
  if (!bench.run_until([&] { return bench.now() + 80 >= raise; }, raise, "the end of the wait")) {
    return false;
  }
  if (!bench.read(side, kRegStatus, status) || !bench.read(side, kRegCntFailed, failed[1])) {
    return false;
  }
  bench.note("%s: STATUS 0x%08x, state %s, CNT_FAILED %u then %u with i_link_en low",
             kSideName[side], status, state_name(int(status & 7)), failed[0], failed[1]);
  if ((status & 7) != kWaitEn || failed[1] != failed[0]) {
    bench.fail(std::string(kSideName[side]) + ": WAIT_EN with i_link_en low is not quiet");
    return false;
  }
  return true;
}

// Restart one side alone, in training or in data mode, by retrain or link enable
bool test_restart(const CaseFile &cf, Bench &bench) {
  int side = cf.get("side", "a") == "a" ? 0 : 1;
  bool in_data = cf.get("when", "data") == "data";
  bool by_retrain = cf.get("how", "retrain") == "retrain";
  if (in_data) {
    if (!bring_up(cf, bench, true)) return false;
    if (!bench.run(300)) return false;
  } else {
    bench.set_link_en(0, true);
    bench.set_link_en(1, true);
    uint64_t at = uint64_t(cf.number("restart_after", 700));
    if (!bench.run_until([&] { return bench.attempt(side).lock_start != kNever; }, 2000,
                         "the lock wait")) {
      return false;
    }
    if (!bench.run(at)) return false;
  }
  uint64_t before[kSides] = {bench.attempts_seen[0], bench.attempts_seen[1]};
  if (by_retrain) {
    if (!bench.retrain(side)) return false;
  } else {
    uint64_t low = uint64_t(cf.number("low_cycles", 40));
    uint64_t raise = bench.now() + low;
    bench.set_link_en(side, false);
    if (low > uint64_t(kTxOffCycles + 200) && !wait_en_quiet(bench, side, raise)) return false;
    if (!bench.run(raise - bench.now())) return false;
    bench.set_link_en(side, true);
  }
  if (!settle(cf, bench, 1000)) return false;
  for (int s = 0; s < kSides; s++) {
    uint64_t extra = bench.attempts_seen[s] - before[s];
    bench.note("%s: %llu attempts after the restart", kSideName[s], (unsigned long long)extra);
    if (extra > uint64_t(cf.number("attempts_after", 3))) {
      bench.fail(std::string(kSideName[s]) + ": too many attempts after a single restart");
      return false;
    }
  }
  return bench.check_final();
}

bool test_enable_toggle(const CaseFile &cf, Bench &bench) {
  uint64_t until = bench.now() + uint64_t(cf.number("toggle_cycles", 20000));
  uint64_t next[kSides] = {bench.now(), bench.now() + 5};
  while (bench.now() < until) {
    for (int s = 0; s < kSides; s++) {
      if (bench.now() >= next[s]) {
        bench.set_link_en(s, !bench.link_en(s));
        next[s] = bench.now() + uint64_t(pick(bench.rng, 8, pick(bench.rng, 0, 1) ? 200 : 3000));
      }
    }
    if (!bench.run(1)) return false;
  }

  // Hold both low past the off time, then enable both together
  for (int s = 0; s < kSides; s++) bench.set_link_en(s, false);
  if (!bench.run(200)) return false;
  if (!bring_up(cf, bench, true)) return false;
  if (!bench.run(1000)) return false;
  return bench.check_final();
}

bool test_retrain_sw(const CaseFile &cf, Bench &bench) {
  if (!bring_up(cf, bench, true)) return false;
  if (!bench.run(300)) return false;

  // A write of 0 to CTRL does nothing
  uint64_t attempts = bench.attempts_seen[0] + bench.attempts_seen[1];
  if (!bench.write(0, kRegCtrl, 0) || !bench.run(300)) return false;
  if (bench.attempts_seen[0] + bench.attempts_seen[1] != attempts) {
    bench.fail("a write of 0 to CTRL restarted the link");
    return false;
  }

  // CTRL.RETRAIN reads 0 right after the retrain and once the link is back
  for (int s = 0; s < kSides; s++) {
    uint32_t ctrl[2] = {1, 1};
    if (!bench.retrain(s) || !bench.read(s, kRegCtrl, ctrl[0])) return false;
    if (!settle(cf, bench, 500) || !bench.read(s, kRegCtrl, ctrl[1])) return false;
    bench.note("%s: CTRL reads 0x%08x after the retrain write, 0x%08x in data mode", kSideName[s],
               ctrl[0], ctrl[1]);
    if (ctrl[0] != 0 || ctrl[1] != 0) {
      bench.fail(std::string(kSideName[s]) + ": CTRL does not read 0 after a retrain write");
      return false;
    }
  }
  return bench.check_final();
}

bool test_disable_mask(const CaseFile &cf, Bench &bench) {
  std::vector<int> lanes = shuffled_lanes(bench.rng);
  uint32_t mask = 0;
  for (int i = 0; i < std::min(kSpares, 2); i++) mask |= 1u << lanes[size_t(i)];
  bench.note("A: LANE_DISABLE 0x%05x", mask);
  if (!bench.write(0, kRegLaneDisable, mask)) return false;
  if (!bring_up(cf, bench, true)) return false;
  if (bench.attempt(0).rx_mask & mask) {
    bench.fail("A's receive mask holds a disabled lane");
    return false;
  }
  if (!bench.run(500) || !bench.check_lane_status(0)) return false;

  // A new mask waits for the next attempt
  uint32_t mask_b = 0;
  for (int i = 2; i < 2 + std::min(kSpares, 2); i++) mask_b |= 1u << lanes[size_t(i)];
  bench.note("B: LANE_DISABLE 0x%05x in data mode", mask_b);
  uint64_t attempts = bench.attempts_seen[1];
  if (!bench.write(1, kRegLaneDisable, mask_b) || !bench.run(500)) return false;
  if (bench.attempts_seen[1] != attempts) {
    bench.fail("a LANE_DISABLE write restarted the link");
    return false;
  }
  if (!bench.retrain(1) || !settle(cf, bench, 1000)) return false;
  if (bench.attempt(1).rx_mask & mask_b) {
    bench.fail("B's receive mask holds a disabled lane after the retrain");
    return false;
  }
  return bench.check_final();
}

bool test_reset_link(const CaseFile &cf, Bench &bench) {
  if (!bring_up(cf, bench, true)) return false;
  if (!bench.run(300)) return false;
  int side = 0;
  uint32_t attempts_before = 0;
  if (!bench.read(side, kRegCntAttempts, attempts_before)) return false;
  bench.link_reset(side, 40);
  if (!bench.run(3)) return false;

  // Live status shows reset values during the reset, the configuration stays
  uint32_t status = 0;
  if (!bench.read(side, kRegStatus, status)) return false;
  bench.note("A: STATUS 0x%08x during the link reset", status);
  if ((status & 0x77) != 0) {
    bench.fail("A: STATUS during the link reset shows live state");
    return false;
  }
  if (!bench.run_until([&] { return !bench.in_link_reset(side); }, 100, "the end of the reset")) {
    return false;
  }

  // An access right after the reset ends
  uint32_t frames = 0, attempts = 0;
  if (!bench.read(side, kRegTestFrames, frames) || !bench.read(side, kRegCntAttempts, attempts)) {
    return false;
  }
  bench.note("A: TEST_FRAMES %u and CNT_ATTEMPTS %u after the link reset", frames, attempts);
  if (int(frames) != bench.regs[side].test_frames || attempts != attempts_before) {
    bench.fail("A: registers changed by the link reset");
    return false;
  }
  if (!settle(cf, bench, 1000)) return false;
  return bench.check_final();
}

bool test_reset_apb(const CaseFile &cf, Bench &bench) {
  if (!bring_up(cf, bench, true)) return false;
  if (!bench.run(300)) return false;
  int side = 0;
  uint64_t attempts[kSides] = {bench.attempts_seen[0], bench.attempts_seen[1]};

  // Cut an access short that would end with PSLVERR, while the slave holds it
  ApbRequest refused;
  refused.write = true;
  refused.addr = 0x034;
  refused.wdata = 0xFFFFFFFFu;
  refused.done = [&](uint32_t, bool) { bench.fail("A: the access cut short by the APB reset ended"); };
  bench.apb_post(side, refused);
  if (!bench.run_until([&] { return bench.apb_waiting(side); }, 200, "the access phase")) return false;
  uint64_t edges = bench.apb_edges(side);

  bool done = false, error = false;
  uint32_t frames = 0;
  ApbRequest first;
  first.addr = kRegTestFrames;
  first.done = [&](uint32_t value, bool slverr) {
    frames = value;
    error = slverr;
    done = true;
  };
  bench.apb_reset(side, int(cf.number("apb_reset_cycles", 6)), &first);
  if (!bench.run_until([&] { return done; }, 2000, "the access after the APB reset")) return false;
  bench.note("A: TEST_FRAMES %u right after the APB reset, %llu APB edges after it started",
             frames, (unsigned long long)(bench.apb_edges(side) - edges));
  if (error || frames != uint32_t(kTestFramesDefault)) {
    bench.fail("A: TEST_FRAMES not back to its default after the APB reset");
    return false;
  }
  if (!bench.run(500)) return false;
  if (bench.attempts_seen[0] != attempts[0] || bench.attempts_seen[1] != attempts[1] ||
      !bench.both_in_data()) {
    bench.fail("the APB reset disturbed training or data");
    return false;
  }
  uint32_t enable = 1;
  if (!bench.read(side, kRegIrqEnable, enable)) return false;
  if (enable != 0 || bench.irq(side)) {
    bench.fail("A: IRQ_ENABLE or o_irq not cleared by the APB reset");
    return false;
  }
  return bench.check_final();
}

// Cut a write to ERR_LIMIT short with an APB reset, after its setup phase or its
// first access phase, and drive a CTRL write with RETRAIN onto the bus while PSEL is
// low in the reset. The cut write may or may not take effect, but no other access may.
bool cut_write(Bench &bench, int side, int period, bool at_setup) {
  const uint32_t limit = 0x55;
  bench.set_apb_period(side, period);
  bench.note("%s: APB period %d, write to ERR_LIMIT cut short after its %s phase", kSideName[side],
             period, at_setup ? "setup" : "first access");
  uint64_t attempts[kSides] = {bench.attempts_seen[0], bench.attempts_seen[1]};
  ApbRequest cut;
  cut.write = true;
  cut.addr = kRegErrLimit;
  cut.wdata = limit;
  cut.done = [&bench, side](uint32_t, bool) {
    bench.fail(std::string(kSideName[side]) + ": the write cut short by the APB reset ended");
  };
  ApbRequest retrain;
  retrain.write = true;
  retrain.addr = kRegCtrl;
  retrain.wdata = 1;
  bench.apb_reset_in_phase(side, at_setup ? 1 : 2, 8, retrain);
  bench.apb_post(side, cut);
  if (!bench.run_until([&] { return bench.in_apb_reset(side); }, 200, "the APB reset") ||
      !bench.run_until([&] { return !bench.in_apb_reset(side); }, 200, "the end of the APB reset") ||
      !bench.run(300)) {
    return false;
  }

  // No restart, and every register at its reset value but the one cut short
  char text[160];
  if (bench.attempts_seen[0] != attempts[0] || bench.attempts_seen[1] != attempts[1] ||
      !bench.both_in_data()) {
    bench.fail(std::string(kSideName[side]) + ": a write cut short by the APB reset restarted the link");
    return false;
  }
  const uint32_t defaults[][2] = {{kRegLaneDisable, 0}, {kRegTestFrames, 128},
                                  {kRegTrainTimeout, 16384}, {kRegIrqEnable, 0},
                                  {kRegIrqStatus, 0}, {kRegCtrl, 0}};
  for (const auto &d : defaults) {
    uint32_t value = 0;
    if (!bench.read(side, d[0], value)) return false;
    if (value != d[1]) {
      snprintf(text, sizeof text, "%s: 0x%03x reads 0x%08x after a write to ERR_LIMIT was cut short, "
               "0x%08x expected", kSideName[side], d[0], value, d[1]);
      bench.fail(text);
      return false;
    }
  }
  uint32_t value = 0;
  if (!bench.read(side, kRegErrLimit, value)) return false;
  bench.note("%s: ERR_LIMIT reads 0x%x after the cut write", kSideName[side], value);
  if (value != 0 && value != limit) {
    snprintf(text, sizeof text, "%s: ERR_LIMIT reads 0x%x, the cut write gave 0x%x", kSideName[side],
             value, limit);
    bench.fail(text);
    return false;
  }
  return value == 0 || bench.write(side, kRegErrLimit, 0);
}

// Reset values, access types and status fields
bool test_regs(const CaseFile &cf, Bench &bench) {
  struct Reset {
    uint32_t addr;
    uint32_t value;
    const char *name;
  };
  const Reset resets[] = {
      {kRegId, 0x4D4C0100u, "ID"},
      {kRegLaneDisable, 0, "LANE_DISABLE"},
      {kRegTestFrames, 128, "TEST_FRAMES"},
      {kRegErrLimit, 0, "ERR_LIMIT"},
      {kRegTrainTimeout, 16384, "TRAIN_TIMEOUT"},
      {kRegIrqEnable, 0, "IRQ_ENABLE"},
      {kRegIrqStatus, 0, "IRQ_STATUS"},
      {kRegRxMask, 0, "RX_MASK"},
      {kRegTxMask, 0, "TX_MASK"},
      {kRegLatency, uint32_t(kTxLatency | kRxLatency << 4), "LATENCY"},
      {kRegLanes, uint32_t(kSpares | kLanes << 8), "LANES"},
      {kRegCntAttempts, 0, "CNT_ATTEMPTS"},
      {kRegCntFailed, 0, "CNT_FAILED"},
      {kRegCntTimeout, 0, "CNT_TIMEOUT"},
      {kRegCntEndLinkEn, 0, "CNT_END_LINK_EN"},
      {kRegCntEndLane, 0, "CNT_END_LANE"},
      {kRegCntEndRetrain, 0, "CNT_END_RETRAIN"},
      {kRegCntLanesBad, 0, "CNT_LANES_BAD"},
  };
  char text[160];
  for (int s = 0; s < kSides; s++) {
    printf("  %s reset values\n", kSideName[s]);
    for (const Reset &r : resets) {
      uint32_t value = 0;
      if (!bench.read(s, r.addr, value)) return false;
      if (value != r.value) {
        snprintf(text, sizeof text, "%s: %s reads 0x%08x, reset value 0x%08x", kSideName[s],
                 r.name, value, r.value);
        bench.fail(text);
        return false;
      }
    }
    uint32_t status = 0;
    if (!bench.read(s, kRegStatus, status)) return false;
    if ((status & ~7u) != 0 || (status & 7) > kWaitEn) {
      snprintf(text, sizeof text, "%s: STATUS 0x%08x before the link is enabled", kSideName[s], status);
      bench.fail(text);
      return false;
    }
    for (int l = 0; l < kLanes; l++) {
      uint32_t value = 0;
      if (!bench.read(s, kRegLaneStatus + 4 * uint32_t(l), value)) return false;
      if (value != 0) {
        snprintf(text, sizeof text, "%s: LANE_STATUS[%d] reads 0x%08x at reset", kSideName[s], l, value);
        bench.fail(text);
        return false;
      }
    }
  }

  // Writes to read-only registers and unmapped words end with PSLVERR
  printf("  refused accesses\n");
  const uint32_t read_only[] = {kRegId, kRegStatus, kRegRxMask, kRegTxMask, kRegLatency, kRegLanes,
                                kRegLaneStatus, kRegLaneStatus + 4 * (kLanes - 1)};
  for (uint32_t addr : read_only) {
    if (!bench.write_refused(0, addr, 0xFFFFFFFFu)) return false;
  }
  const uint32_t unmapped[] = {0x034, 0x03C, 0x05C, 0x0FC, kRegLaneStatus + 4 * kLanes, 0xFFC};
  for (uint32_t addr : unmapped) {
    uint32_t value = 0;
    bool slverr = false;
    if (!bench.access(0, false, addr, 0, 0, value, slverr)) return false;
    if (!slverr || value != 0) {
      snprintf(text, sizeof text, "A: read of unmapped 0x%03x gave 0x%08x, PSLVERR %d", addr, value,
               int(slverr));
      bench.fail(text);
      return false;
    }
    if (!bench.write_refused(0, addr, 0x12345678)) return false;
  }
  if (!bench.write_refused(0, kRegTestFrames, 0) || !bench.write_refused(0, kRegTestFrames, 95) ||
      !bench.write_refused(0, kRegTrainTimeout, 0)) {
    return false;
  }
  uint32_t value = 0;
  if (!bench.read(0, kRegId, value) || value != 0x4D4C0100u) {
    bench.fail("A: ID changed by a refused write");
    return false;
  }
  if (!bench.read(0, kRegTestFrames, value) || value != 128 ||
      !bench.read(0, kRegTrainTimeout, value) || value != 16384) {
    bench.fail("A: a refused write of 0 changed TEST_FRAMES or TRAIN_TIMEOUT");
    return false;
  }

  // Field widths of the read-write registers
  printf("  field widths\n");
  struct Width {
    uint32_t addr;
    uint32_t mask;
  } widths[] = {{kRegLaneDisable, kAllLanes}, {kRegTestFrames, 0xFFFF}, {kRegErrLimit, 0xFFFF},
                {kRegTrainTimeout, 0xFFFFF}, {kRegIrqEnable, 7}};
  for (const Width &w : widths) {
    if (!bench.write(1, w.addr, 0xFFFFFFFFu) || !bench.read(1, w.addr, value)) return false;
    if (value != w.mask) {
      snprintf(text, sizeof text, "B: 0x%03x reads 0x%08x after writing all ones, 0x%08x expected",
               w.addr, value, w.mask);
      bench.fail(text);
      return false;
    }
  }
  const uint32_t defaults[][2] = {{kRegLaneDisable, 0}, {kRegTestFrames, 128}, {kRegErrLimit, 0},
                                  {kRegTrainTimeout, 16384}, {kRegIrqEnable, 0}};
  for (const auto &d : defaults) {
    if (!bench.write(1, d[0], d[1])) return false;
  }

  // Configuration registers take only the bytes PSTRB selects
  printf("  partial writes\n");
  uint32_t rdata = 0;
  bool slverr = false;
  struct Partial {
    uint32_t addr;
    uint32_t wdata;
    uint8_t strb;
    bool refused;
    uint32_t expected;
  } partial[] = {
      {kRegTrainTimeout, 0x000ABCDEu, 0xF, false, 0x000ABCDEu},
      {kRegTrainTimeout, 0x55667788u, 0x2, false, 0x000A77DEu},
      {kRegTrainTimeout, 0x11223344u, 0x5, false, 0x00027744u},
      {kRegErrLimit, 0x00001234u, 0xF, false, 0x00001234u},
      {kRegErrLimit, 0xFFFFABCDu, 0x1, false, 0x000012CDu},
      {kRegLaneDisable, 0x00000000u, 0xF, false, 0},
      {kRegLaneDisable, 0xFFFFFFFFu, 0x4, false, kAllLanes & 0x00FF0000u},
      {kRegLaneDisable, 0xFFFFFFFFu, 0x1, false, kAllLanes & 0x00FF00FFu},
      {kRegTestFrames, 0x00000100u, 0xF, false, 0x00000100u},
      {kRegTestFrames, 0x00000000u, 0x2, true, 0x00000100u},
      {kRegTestFrames, 0x0000FF05u, 0x1, false, 0x00000105u},
      {kRegIrqEnable, 0x00000007u, 0x2, false, 0},
  };
  for (const Partial &w : partial) {
    if (!bench.access(1, true, w.addr, w.wdata, w.strb, rdata, slverr)) return false;
    if (!bench.read(1, w.addr, value)) return false;
    printf("    B 0x%03x write 0x%08x PSTRB 0x%x: PSLVERR %d, reads 0x%08x\n", w.addr, w.wdata,
           w.strb, int(slverr), value);
    if (slverr != w.refused || value != w.expected) {
      snprintf(text, sizeof text, "B: 0x%03x reads 0x%08x with PSLVERR %d after writing 0x%08x with "
               "PSTRB 0x%x, 0x%08x and PSLVERR %d expected",
               w.addr, value, int(slverr), w.wdata, w.strb, w.expected, int(w.refused));
      bench.fail(text);
      return false;
    }
  }
  for (const auto &d : defaults) {
    if (!bench.write(1, d[0], d[1])) return false;
  }

  // Counters load the bytes PSTRB selects
  printf("  counter writes\n");
  if (!bench.access(1, true, kRegCntFailed, 0x11223344u, 0xF, rdata, slverr) || slverr) return false;
  if (!bench.access(1, true, kRegCntFailed, 0xAABBCCDDu, 0x5, rdata, slverr) || slverr) return false;
  if (!bench.read(1, kRegCntFailed, value) || value != 0x11BB33DDu) {
    snprintf(text, sizeof text, "B: CNT_FAILED reads 0x%08x after byte writes, 0x11BB33DD expected", value);
    bench.fail(text);
    return false;
  }
  if (!bench.write(1, kRegCntFailed, 0)) return false;
  if (!bench.write(1, kRegCntAttempts, 0xFFFFFFFEu)) return false;
  bench.counters[1].attempts = 0xFFFFFFFEu;
  if (!bench.write(0, kRegCntAttempts, 1000)) return false;
  bench.counters[0].attempts = 1000;

  // A training with known skews and faults, then the per-lane status
  printf("  training with known skews and faults\n");
  if (!bench.write(0, kRegIrqEnable, 7) || !bench.write(1, kRegIrqEnable, 7)) return false;
  if (!bring_up(cf, bench, true)) return false;
  if (!bench.run(300)) return false;
  for (int s = 0; s < kSides; s++) {
    uint32_t status = 0;
    if (!bench.read(s, kRegStatus, status)) return false;
    int good = __builtin_popcount(bench.attempt(s).rx_mask);
    bench.note("%s: STATUS 0x%08x", kSideName[s], status);
    if ((status & 7) != kData || !((status >> 4) & 1) || !((status >> 5) & 1) ||
        !((status >> 6) & 1) || int((status >> 8) & 31) != good) {
      snprintf(text, sizeof text, "%s: STATUS 0x%08x in data mode, %d good lanes", kSideName[s],
               status, good);
      bench.fail(text);
      return false;
    }
    if (!bench.check_lane_status(s)) return false;
  }

  // Interrupt status is sticky and clears on a write of 1
  printf("  interrupt status and timing\n");

  // o_irq changes once, in the link cycles of the last APB access or one after
  auto irq_follows = [&](int s, uint64_t changes, bool level, const char *what) {
    uint64_t at = bench.irq_changed(s);
    uint64_t first = bench.access_start(s) + 1, last = bench.access_end(s) + 1;
    bench.note("%s: o_irq %d from cycle %llu after %s (access %llu..%llu)", kSideName[s],
               int(bench.irq(s)), (unsigned long long)at, what,
               (unsigned long long)bench.access_start(s), (unsigned long long)bench.access_end(s));
    if (bench.irq(s) != level || bench.irq_changes(s) != changes + 1 || at < first || at > last) {
      snprintf(text, sizeof text, "%s: o_irq %d changed %llu times, last in cycle %llu, after %s; "
               "one change to %d in %llu..%llu expected",
               kSideName[s], int(bench.irq(s)), (unsigned long long)(bench.irq_changes(s) - changes),
               (unsigned long long)at, what, int(level), (unsigned long long)first,
               (unsigned long long)last);
      bench.fail(text);
      return false;
    }
    return true;
  };

  // o_irq equals the OR of IRQ_STATUS AND IRQ_ENABLE while neither changes
  auto irq_matches = [&](int s) {
    uint32_t status = 0, enable = 0;
    if (!bench.read(s, kRegIrqStatus, status) || !bench.read(s, kRegIrqEnable, enable)) return false;
    if (bench.irq(s) != ((status & enable) != 0)) {
      snprintf(text, sizeof text, "%s: o_irq %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x",
               kSideName[s], int(bench.irq(s)), status, enable);
      bench.fail(text);
      return false;
    }
    return true;
  };

  // Clear every status bit, then end data mode from A
  for (int s = 0; s < kSides; s++) {
    if (!bench.write(s, kRegIrqStatus, 7) || !bench.run(4) || !irq_matches(s)) return false;
    if (bench.irq(s)) {
      bench.fail(std::string(kSideName[s]) + ": o_irq high after IRQ_STATUS was cleared");
      return false;
    }
  }
  uint64_t changes[kSides] = {bench.irq_changes(0), bench.irq_changes(1)};
  uint64_t cause[kSides] = {bench.now(), 0};
  bench.set_link_en(0, false);
  if (!bench.run(200)) return false;
  cause[1] = bench.lane_down_start(1);
  for (int s = 0; s < kSides; s++) {
    uint64_t at = bench.irq_changed(s);
    bench.note("%s: o_irq rises in cycle %llu, data mode ended by a cause in cycle %llu",
               kSideName[s], (unsigned long long)at, (unsigned long long)cause[s]);
    if (!bench.irq(s) || bench.irq_changes(s) != changes[s] + 1 || at < cause[s] + 1 ||
        at > cause[s] + kReactionCycles + 1) {
      snprintf(text, sizeof text, "%s: o_irq %d, last change in cycle %llu, after a data-mode end "
               "caused in cycle %llu; one rise in %llu..%llu expected",
               kSideName[s], int(bench.irq(s)), (unsigned long long)at,
               (unsigned long long)cause[s], (unsigned long long)(cause[s] + 1),
               (unsigned long long)(cause[s] + kReactionCycles + 1));
      bench.fail(text);
      return false;
    }
    if (!irq_matches(s)) return false;
  }

  // Sticky status, and o_irq following IRQ_ENABLE and W1C writes
  uint32_t irq = 0;
  if (!bench.read(1, kRegIrqStatus, irq)) return false;
  bench.note("B: IRQ_STATUS 0x%x", irq);
  if (!(irq & 2)) {
    bench.fail("B: IRQ_STATUS bit 1 not set after data mode ended");
    return false;
  }
  if (!bench.write(1, kRegIrqStatus, 0) || !bench.read(1, kRegIrqStatus, value) || value != irq) {
    bench.fail("B: a write of 0 changed IRQ_STATUS");
    return false;
  }
  uint64_t before = bench.irq_changes(1);
  if (!bench.write(1, kRegIrqEnable, 0) || !bench.run(4)) return false;
  if (!irq_follows(1, before, false, "IRQ_ENABLE 0") || !irq_matches(1)) return false;
  before = bench.irq_changes(1);
  if (!bench.write(1, kRegIrqEnable, 7) || !bench.run(4)) return false;
  if (!irq_follows(1, before, true, "IRQ_ENABLE 7")) return false;
  before = bench.irq_changes(1);
  if (!bench.write(1, kRegIrqStatus, irq) || !bench.run(4)) return false;
  if (!irq_follows(1, before, false, "the W1C write") || !irq_matches(1)) return false;
  if (!bench.read(1, kRegIrqStatus, value) || value != 0) {
    snprintf(text, sizeof text, "B: IRQ_STATUS reads 0x%x after writing 0x%x", value, irq);
    bench.fail(text);
    return false;
  }
  bench.set_link_en(0, true);
  if (!settle(cf, bench, 500)) return false;

  // APB resets that cut a write short while the bus moves on to a retrain
  printf("  writes cut short by an APB reset\n");
  const int periods[] = {bench.config().apb_period[0], bench.config().apb_period[1], 70};
  for (int s = 0; s < kSides; s++) {
    int own = bench.config().apb_period[s];
    for (int period : periods) {
      for (int setup = 0; setup < 2; setup++) {
        if (!cut_write(bench, s, period, setup != 0)) return false;
      }
    }
    bench.set_apb_period(s, own);
  }
  return bench.check_final();
}

bool test_timeout(const CaseFile &cf, Bench &bench) {
  int side = 1;
  int timeouts = int(cf.number("timeouts", 3));
  bench.set_link_en(0, true);
  bench.set_link_en(1, true);
  if (!bench.run_until([&] { return bench.fail_seen[side][kFailTimeout] >= uint64_t(timeouts); },
                       uint64_t(timeouts) * 3000, "B time-outs")) {
    return false;
  }
  if (!bench.write(side, kRegTrainTimeout, kTrainTimeoutDefault)) return false;
  if (!settle(cf, bench, 1000)) return false;
  return bench.check_final();
}

bool test_tx_valid_drop(const CaseFile &cf, Bench &bench) {
  if (!bring_up(cf, bench, true)) return false;
  if (!bench.run(300)) return false;
  uint64_t ends = bench.end_seen[0][kEndLinkEn];
  bench.drop_tx_valid(0);
  if (!bench.run_until([&] { return bench.end_seen[0][kEndLinkEn] > ends; }, 20,
                       "A's data mode to end on i_tx_valid low")) {
    return false;
  }
  if (!settle(cf, bench, 1000)) return false;
  return bench.check_final();
}

// Configuration writes within an attempt

// Fail as soon as an attempt ends that the case needs to last
struct KeepAttempt {
  Bench &bench;
  int side;
  uint64_t number = 0;
  std::string why;

  KeepAttempt(Bench &owner, int which) : bench(owner), side(which) {
    bench.attempt_end_hook = [this](int ended) {
      if (ended != side || number == 0 || bench.attempt(side).number != number) return;
      const AttemptTrack &a = bench.attempt(side);
      char text[240];
      snprintf(text, sizeof text, "%s: attempt %llu ended at s + %llu, %s", kSideName[side],
               (unsigned long long)number, (unsigned long long)(bench.now() - a.lock_start),
               why.c_str());
      bench.fail(text);
    };
  }
  ~KeepAttempt() { bench.attempt_end_hook = nullptr; }
  void hold(uint64_t attempt, const std::string &reason) {
    number = attempt;
    why = reason;
  }
  void release() { number = 0; }
};

// Wait for the lock wait of an attempt after `number`, and return its first cycle s
bool next_lock_wait(Bench &bench, int side, uint64_t number, uint64_t &s) {
  if (!bench.run_until(
          [&] {
            const AttemptTrack &a = bench.attempt(side);
            return a.on && a.number > number && a.lock_start != kNever;
          },
          4000, "the lock wait of the next attempt")) {
    return false;
  }
  const AttemptTrack &a = bench.attempt(side);
  s = a.lock_start;
  bench.note("%s: attempt %llu, lock wait from s = %llu, TEST_FRAMES %d and TRAIN_TIMEOUT %d "
             "at its start",
             kSideName[side], (unsigned long long)a.number, (unsigned long long)s, a.test_frames,
             a.timeout);
  return true;
}

// Write a register from cycle `at`, and require its cycle W within [from, to]
bool write_in(Bench &bench, int side, uint64_t s, uint32_t addr, uint32_t value, uint64_t at,
              uint64_t from, uint64_t to) {
  if (bench.now() < at && !bench.run(at - bench.now())) return false;
  if (!bench.write(side, addr, value)) return false;
  uint64_t first = bench.access_start(side), last = bench.access_end(side);
  bench.note("%s: 0x%03x = %u written, W in s + %llu to s + %llu", kSideName[side], addr, value,
             (unsigned long long)(first - s), (unsigned long long)(last - s));
  if (first < from || last > to) {
    char text[200];
    snprintf(text, sizeof text, "%s: write to 0x%03x outside s + %llu to s + %llu, where the case "
             "needs it", kSideName[side], addr, (unsigned long long)(from - s),
             (unsigned long long)(to - s));
    bench.fail(text);
    return false;
  }
  return true;
}

// RX_DONE of an attempt on the wire, for the test length sampled at its start.
// The evaluation comes after the lock wait, the deskew and the test, and the
// flag reaches the RX_MASK word of the next frame (Lock, Deskew, Test,
// Evaluation, and the exchange step of Link-up time).
bool check_rx_done(Bench &bench, int side, uint64_t number, uint64_t s, int frames) {
  uint64_t first = evaluation_first(s, frames), last = rx_done_sent_last(s, frames);
  uint64_t deadline = last + 8 * 1024;
  auto done = [&] {
    const AttemptTrack &a = bench.attempt(side);
    return a.number != number || !a.on || a.rx_done;
  };
  while (!done() && bench.now() < deadline) {
    if (!bench.run(1)) return false;
  }
  const AttemptTrack &a = bench.attempt(side);
  char text[240];
  if (a.number != number || !a.rx_done) {
    snprintf(text, sizeof text, "%s: attempt %llu %s without RX_DONE by s + %llu, expected from "
             "s + %llu to s + %llu with TEST_FRAMES %d",
             kSideName[side], (unsigned long long)number, done() ? "ended" : "still runs",
             (unsigned long long)(bench.now() - s), (unsigned long long)(first - s),
             (unsigned long long)(last - s), frames);
    bench.fail(text);
    return false;
  }
  uint64_t seen = a.rx_done_cycle;
  bench.note("%s: RX_DONE on the wire at s + %llu, TEST_FRAMES %d allows s + %llu to s + %llu",
             kSideName[side], (unsigned long long)(seen - s), frames,
             (unsigned long long)(first - s), (unsigned long long)(last - s));
  if (seen < first || seen > last) {
    snprintf(text, sizeof text, "%s: RX_DONE on the wire at s + %llu, expected from s + %llu to "
             "s + %llu for the TEST_FRAMES %d sampled at the attempt start",
             kSideName[side], (unsigned long long)(seen - s), (unsigned long long)(first - s),
             (unsigned long long)(last - s), frames);
    bench.fail(text);
    return false;
  }
  return true;
}

// The attempt must end by the timeout that it sampled at its start, reached in s + timeout
bool expect_timeout(Bench &bench, int side, uint64_t number, uint64_t s, int timeout) {
  uint64_t before = bench.fail_seen[side][kFailTimeout];
  uint64_t deadline = s + uint64_t(timeout + kReactionCycles) + 1;
  auto ended = [&] {
    const AttemptTrack &a = bench.attempt(side);
    return a.number != number || !a.on;
  };
  while (!ended() && bench.now() < deadline) {
    if (!bench.run(1)) return false;
  }
  char text[240];
  if (!ended()) {
    snprintf(text, sizeof text, "%s: attempt %llu still runs at s + %llu, its TRAIN_TIMEOUT %d "
             "ends it with the transmitters off from s + %d to s + %d",
             kSideName[side], (unsigned long long)number, (unsigned long long)(bench.now() - s),
             timeout, timeout + 1, timeout + kReactionCycles);
    bench.fail(text);
    return false;
  }
  if (bench.fail_seen[side][kFailTimeout] != before + 1) {
    snprintf(text, sizeof text, "%s: attempt %llu ended at s + %llu without its timeout",
             kSideName[side], (unsigned long long)number,
             (unsigned long long)(bench.attempt(side).end - s));
    bench.fail(text);
    return false;
  }
  return !bench.failed();
}

// REASON and ERRORS of one lane
bool lane_result(Bench &bench, int side, int lane, int &reason, int &errors) {
  uint32_t value = 0;
  if (!bench.read(side, kRegLaneStatus + 4 * uint32_t(lane), value)) return false;
  reason = int((value >> 1) & 7);
  errors = int(value >> 16);
  bench.note("%s: lane %d reads LANE_STATUS 0x%08x, %s with %d errors", kSideName[side], lane,
             value, reason_name(reason), errors);
  return true;
}

// Every lane's result, to show why a receive mask differs
bool dump_lanes(Bench &bench, int side) {
  for (int l = 0; l < kLanes; l++) {
    int reason = 0, errors = 0;
    if (!lane_result(bench, side, l, reason, errors)) return false;
  }
  return true;
}

bool expect_reason(Bench &bench, int side, int lane, int reason, bool errors_needed,
                   const char *why) {
  int seen = 0, errors = 0;
  if (!lane_result(bench, side, lane, seen, errors)) return false;
  if (seen != reason || (errors_needed && errors == 0)) {
    char text[240];
    snprintf(text, sizeof text, "%s: lane %d reads %s with %d errors, %s expected%s, %s",
             kSideName[side], lane, reason_name(seen), errors, reason_name(reason),
             errors_needed ? " with errors" : "", why);
    bench.fail(text);
    return false;
  }
  return true;
}

// TEST_FRAMES written in A's lock wait: the running attempt keeps the length it
// sampled at its start, and a retrain takes the new one
bool test_cfg_lock_wait(const CaseFile &cf, Bench &bench) {
  const int side = 0;
  const uint32_t frames_new = uint32_t(cf.number("new_test_frames", 300));
  const uint64_t after = uint64_t(cf.number("write_after", 250));
  KeepAttempt keep(bench, side);
  bench.set_link_en(0, true);
  bench.set_link_en(1, true);

  // Write in the lock wait
  uint64_t s = 0;
  if (!next_lock_wait(bench, side, 0, s)) return false;
  uint64_t number = bench.attempt(side).number;
  int frames = bench.attempt(side).test_frames;
  keep.hold(number, "which must run on to data mode");
  if (!write_in(bench, side, s, kRegTestFrames, frames_new, s + after, s,
                s + kLockWaitCycles - 1)) {
    return false;
  }
  uint32_t value = 0;
  if (!bench.read(side, kRegTestFrames, value)) return false;
  if (value != frames_new) {
    bench.fail("A: TEST_FRAMES reads " + std::to_string(value) + " after the write of " +
               std::to_string(frames_new));
    return false;
  }
  if (!check_rx_done(bench, side, number, s, frames)) return false;
  if (!settle(cf, bench, 300)) return false;
  keep.release();

  // The next attempt samples the new length
  if (!bench.retrain(side) || !next_lock_wait(bench, side, number, s)) return false;
  number = bench.attempt(side).number;
  keep.hold(number, "which must run on to data mode");
  if (!check_rx_done(bench, side, number, s, int(frames_new))) return false;
  if (!settle(cf, bench, 300)) return false;
  keep.release();
  return bench.check_final();
}

// TRAIN_TIMEOUT written in A's lock wait: the running attempt keeps the timeout it
// sampled at its start, in both directions of the change
bool test_cfg_timeout(const CaseFile &cf, Bench &bench) {
  const int side = 0;
  const int short_timeout = bench.regs[side].train_timeout;
  const uint64_t after = uint64_t(cf.number("write_after", 250));
  const uint64_t margin = uint64_t(cf.number("margin", 32));
  if (short_timeout >= kLockWaitCycles + 8 * kTestFramesDefault ||
      uint64_t(short_timeout) < after + 2 * margin) {
    bench.fail("the case needs a.train_timeout well past the write and short of the test end");
    return false;
  }
  KeepAttempt keep(bench, side);
  bench.set_link_en(0, true);
  bench.set_link_en(1, true);

  // Short timeout raised to the default in the lock wait
  uint64_t s = 0;
  if (!next_lock_wait(bench, side, 0, s)) return false;
  uint64_t number = bench.attempt(side).number;
  uint64_t write_end = s + uint64_t(short_timeout) - margin;
  if (!write_in(bench, side, s, kRegTrainTimeout, kTrainTimeoutDefault, s + after, s, write_end) ||
      !expect_timeout(bench, side, number, s, short_timeout)) {
    return false;
  }

  // Default timeout lowered in the lock wait of the next attempt
  if (!next_lock_wait(bench, side, number, s)) return false;
  number = bench.attempt(side).number;
  int frames = bench.attempt(side).test_frames;
  keep.hold(number, "although the TRAIN_TIMEOUT it sampled at its start is the default");
  write_end = s + uint64_t(short_timeout) - margin;
  if (!write_in(bench, side, s, kRegTrainTimeout, uint32_t(short_timeout), s + after, s,
                write_end) ||
      !check_rx_done(bench, side, number, s, frames) || !settle(cf, bench, 300)) {
    return false;
  }
  keep.release();

  // A retrain samples the short timeout again, and the default written in it waits
  if (!bench.retrain(side) || !next_lock_wait(bench, side, number, s)) return false;
  number = bench.attempt(side).number;
  write_end = s + uint64_t(short_timeout) - margin;
  if (!write_in(bench, side, s, kRegTrainTimeout, kTrainTimeoutDefault, s + after, s, write_end) ||
      !expect_timeout(bench, side, number, s, short_timeout)) {
    return false;
  }
  if (!settle(cf, bench, 500)) return false;
  return bench.check_final();
}

// LANE_DISABLE and ERR_LIMIT written in A's test are taken by its evaluation, and
// written after it only by the next one. One lane into A has bit errors in each
// test, so ERR_LIMIT decides whether it is good.
bool test_cfg_eval(const CaseFile &cf, Bench &bench) {
  const int side = 0;
  const uint64_t margin = uint64_t(cf.number("margin", 32));
  int noisy = -1;
  for (int l = 0; l < kLanes; l++) {
    if (bench.phy(1).config().fault[l].kind == Fault::kBitErrors) noisy = l;
  }
  if (noisy < 0) {
    bench.fail("the case needs a lane with bit errors into A (ba.fault = biterr:1)");
    return false;
  }
  std::vector<int> lanes;
  for (int l : shuffled_lanes(bench.rng)) {
    if (l != noisy) lanes.push_back(l);
  }
  int early = lanes[0], late = lanes[1];

  // Keep the bit errors out of the lock wait, where they can delay the lock past its end
  LaneFault &errors = bench.phy(1).config().fault[noisy];
  errors.from = kForever;
  bench.note("A: lane %d with bit errors, lane %d disabled in the test, lane %d after the "
             "evaluation", noisy, early, late);
  KeepAttempt keep(bench, side);
  bench.set_link_en(0, true);
  bench.set_link_en(1, true);

  // Writes in the test, clear of the earliest evaluation
  uint64_t s = 0;
  if (!next_lock_wait(bench, side, 0, s)) return false;
  uint64_t number = bench.attempt(side).number;
  int frames = bench.attempt(side).test_frames;
  keep.hold(number, "which must run on to data mode");
  uint64_t test_start = s + uint64_t(kLockWaitCycles + kTestStartMax);
  errors.from = test_start;
  errors.until = kForever;
  uint64_t eval_first = evaluation_first(s, frames), eval_last = evaluation_last(s, frames);
  bench.note("A: evaluation from s + %llu to s + %llu", (unsigned long long)(eval_first - s),
             (unsigned long long)(eval_last - s));
  uint64_t mid = test_start + 4 * uint64_t(frames);
  if (!write_in(bench, side, s, kRegLaneDisable, 1u << early, mid, test_start, eval_first - margin) ||
      !write_in(bench, side, s, kRegErrLimit, 0xFFFF, mid, test_start, eval_first - margin) ||
      !check_rx_done(bench, side, number, s, frames)) {
    return false;
  }
  uint32_t mask = bench.attempt(side).rx_mask;
  errors.until = bench.now();

  // Writes after the latest evaluation
  uint64_t later = eval_last + margin;
  if (!write_in(bench, side, s, kRegLaneDisable, 1u << late, later, later, kNever) ||
      !write_in(bench, side, s, kRegErrLimit, 0, later, later, kNever) || !settle(cf, bench, 300)) {
    return false;
  }
  uint32_t rx_mask = 0;
  if (!bench.read(side, kRegRxMask, rx_mask)) return false;
  bench.note("A: receive mask 0x%05x in the frames, RX_MASK 0x%05x after the later writes", mask,
             rx_mask);
  char text[200];
  if (((mask >> early) & 1) || !((mask >> late) & 1) || !((mask >> noisy) & 1) || rx_mask != mask) {
    dump_lanes(bench, side);
    snprintf(text, sizeof text, "A: receive mask 0x%05x, RX_MASK 0x%05x; lanes %d and %d good and "
             "lane %d out expected", mask, rx_mask, late, noisy, early);
    bench.fail(text);
    return false;
  }
  if (!expect_reason(bench, side, early, kDisabled, false, "LANE_DISABLE written in the test") ||
      !expect_reason(bench, side, late, kGood, false, "LANE_DISABLE written after the evaluation") ||
      !expect_reason(bench, side, noisy, kGood, true, "ERR_LIMIT 0xFFFF written in the test")) {
    return false;
  }
  keep.release();

  // The next evaluation takes the later writes
  if (!bench.retrain(side) || !next_lock_wait(bench, side, number, s)) return false;
  number = bench.attempt(side).number;
  keep.hold(number, "which must run on to data mode");
  errors.from = s + uint64_t(kLockWaitCycles + kTestStartMax);
  errors.until = kForever;
  if (!check_rx_done(bench, side, number, s, frames)) return false;
  errors.until = bench.now();
  if (!settle(cf, bench, 300)) return false;
  mask = bench.attempt(side).rx_mask;
  bench.note("A: receive mask 0x%05x after the retrain", mask);
  if (!((mask >> early) & 1) || ((mask >> late) & 1) || ((mask >> noisy) & 1)) {
    dump_lanes(bench, side);
    snprintf(text, sizeof text, "A: receive mask 0x%05x after the retrain; lane %d good and lanes "
             "%d and %d out expected", mask, early, late, noisy);
    bench.fail(text);
    return false;
  }
  if (!expect_reason(bench, side, early, kGood, false, "LANE_DISABLE cleared before the attempt") ||
      !expect_reason(bench, side, late, kDisabled, false, "LANE_DISABLE written before the attempt") ||
      !expect_reason(bench, side, noisy, kErrors, true, "ERR_LIMIT 0 written before the attempt")) {
    return false;
  }
  keep.release();
  return bench.check_final();
}

// Training progress read from the registers
bool test_probe(const CaseFile &cf, Bench &bench) {
  bench.set_link_en(0, true);
  bench.set_link_en(1, true);
  uint64_t until = bench.now() + uint64_t(cf.number("probe_cycles", 3000));
  while (bench.now() < until) {
    uint32_t status = 0, lanes[3] = {};
    if (!bench.read(1, kRegStatus, status)) return false;
    for (int l = 0; l < 3; l++) {
      if (!bench.read(1, kRegLaneStatus + 4 * uint32_t(l), lanes[l])) return false;
    }
    bench.note("B: STATUS 0x%08x state %s, lanes 0x%08x 0x%08x 0x%08x rx_ok 0x%05x", status,
               state_name(int(status & 7)), lanes[0], lanes[1], lanes[2], bench.rx_ok(1));
    if (!bench.run(uint64_t(cf.number("probe_every", 100)))) return false;
  }
  bench.fail("probe only");
  return false;
}

// Random events in data mode
bool test_random(const CaseFile &cf, Bench &bench) {
  if (!bring_up(cf, bench, both_certain(bench))) return false;
  if (!bench.run(uint64_t(pick(bench.rng, 100, 800)))) return false;
  int events = int(cf.number("events", 6));
  for (int i = 0; i < events; i++) {
    int side = pick(bench.rng, 0, 1);
    int kind = pick(bench.rng, 0, 5);
    if (kind == 0) {
      if (!bench.retrain(side)) return false;
    } else if (kind == 1) {
      bench.set_link_en(side, false);
      if (!bench.run(uint64_t(pick(bench.rng, 1, 400)))) return false;
      bench.set_link_en(side, true);
    } else if (kind == 2) {
      // Fail a selected lane while spares last, else heal every lane
      int receiver = 1 - side;
      uint32_t mask = bench.attempt(receiver).rx_mask;
      if (__builtin_popcount(mask) > kLogicalLanes) {
        int lane = selected_lane(bench, receiver);
        LaneFault &f = bench.phy(side).config().fault[lane];
        // A lane stuck with i_lane_rx_ok high is not detected in data mode, so only dead lanes
        f.kind = Fault::kDead;
        f.from = bench.now();
        f.until = kForever;
        bench.note("lane %d into %s fails", lane, kSideName[receiver]);
      } else {
        for (int l = 0; l < kLanes; l++) bench.phy(side).config().fault[l].until = bench.now();
        bench.note("every lane into %s heals", kSideName[receiver]);
        if (!bench.retrain(side)) return false;
      }
    } else if (kind == 3) {
      bench.drop_tx_valid(side);
    } else if (kind == 4) {
      bench.link_reset(side, pick(bench.rng, 1, 30));
    } else {
      if (!bench.retrain(side) || !bench.run(uint64_t(pick(bench.rng, 0, 900)))) return false;
      if (!bench.retrain(1 - side)) return false;
    }
    if (!settle(cf, bench, uint64_t(pick(bench.rng, 100, 600)))) return false;
  }
  return bench.check_final();
}

}  // namespace

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  if (argc < 2) {
    printf("ERROR usage: %s <case file> [+seed=N]\n", argv[0]);
    return 1;
  }
  CaseFile cf;
  if (!read_case(argv[1], cf)) {
    printf("ERROR cannot read case file %s\n", argv[1]);
    return 1;
  }
  for (int i = 2; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) cf.items["seed"] = arg.substr(6);
  }
  std::string name = cf.get("name", "lane");
  std::string test = cf.get("test", "basic");
  long spare = cf.number("spare", 2);
  printf("case %s: test %s, seed %s, SPARE_LANES %d\n", name.c_str(), test.c_str(),
         cf.get("seed", "1").c_str(), kSpares);
  if (spare != kSpares) {
    printf("ERROR %s: the case needs SPARE_LANES %ld, this build has %d\n", name.c_str(), spare,
           kSpares);
    return 1;
  }

  BenchConfig cfg;
  if (!make_config(cf, cfg)) return 1;

  // Debugging the testbench past a failing RTL assertion; no listed case uses it
  for (int i = 2; i < argc; i++) {
    if (std::string(argv[i]) == "+lane_no_assert") {
      cfg.no_assert = true;
      printf("  RTL assertions off for this run\n");
    }
  }
  Bench bench(cfg, ctx.get());
  if (!bench.run(20) || !program(cf, bench)) return 1;

  static const std::map<std::string, bool (*)(const CaseFile &, Bench &)> tests = {
      {"basic", test_basic},
      {"skew_sweep", test_skew_sweep},
      {"too_few", test_too_few},
      {"fail_in_data", test_fail_in_data},
      {"die_before_sod", test_die_before_sod},
      {"sod_corrupt", test_sod_corrupt},
      {"ready_corrupt", test_ready_corrupt},
      {"restart", test_restart},
      {"enable_toggle", test_enable_toggle},
      {"retrain_sw", test_retrain_sw},
      {"disable_mask", test_disable_mask},
      {"reset_link", test_reset_link},
      {"reset_apb", test_reset_apb},
      {"regs", test_regs},
      {"timeout", test_timeout},
      {"cfg_lock_wait", test_cfg_lock_wait},
      {"cfg_timeout", test_cfg_timeout},
      {"cfg_eval", test_cfg_eval},
      {"tx_valid_drop", test_tx_valid_drop},
      {"random", test_random},
      {"skew_out", test_skew_out},
      {"fell", test_fell},
      {"probe", test_probe},
  };
  auto it = tests.find(test);
  if (it == tests.end()) {
    printf("ERROR %s: unknown test %s\n", name.c_str(), test.c_str());
    return 1;
  }
  bool ok = it->second(cf, bench) && !bench.failed();
  if (!ok) {
    if (!bench.failed()) printf("ERROR %s: the case stopped without a reason\n", name.c_str());
    return 1;
  }
  printf("PASS %s (%llu link cycles)\n", name.c_str(), (unsigned long long)bench.now());
  return 0;
}
