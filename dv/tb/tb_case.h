// Test case files and shared test steps

#pragma once

#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tb_bench.h"

namespace tb {

extern const char *const kDieName[kDies];
extern const char *const kChannelName[mh::kChannels];

// One test case file as ordered key and value pairs
struct CaseFile {
  std::vector<std::pair<std::string, std::string>> items;
  std::map<std::string, std::string> last;

  bool has(const std::string &key) const { return last.count(key) != 0; }
  std::string get(const std::string &key, const std::string &fallback = "") const {
    auto it = last.find(key);
    return it == last.end() ? fallback : it->second;
  }
  double number(const std::string &key, double fallback) const {
    return has(key) ? parse_number(get(key)) : fallback;
  }
  static double parse_number(const std::string &text);
};

// Worst and best latency of a set of samples
struct LatencyReport {
  Rat min_seen{1000000}, max_seen{0};
  size_t samples = 0;
  size_t queued = 0;
};

bool read_case(const std::string &path, CaseFile &out);
bool parse_ratio(const std::string &text, int &p, int &q);
bool apply_traffic(const CaseFile &cf, Bench &bench);
bool bring_up(Bench &bench);
bool registers_at_end(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool check_latency(Bench &bench, const BenchConfig &cfg, bool check_repeat, int64_t phase_period,
                   bool only_low_latency, LatencyReport &report);
bool measure_isolated(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);

// Tests of resets, sync faults, link-layer corners, counters and the latency table
bool test_reset(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_reset_full(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_sync(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_counters(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_bring_up(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_latency_table(const CaseFile &cf, const BenchConfig &base);
bool test_probe(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_retrain(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_held_words(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_nak_timeout(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_lowlat(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_apb_reset(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_probe_stall(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_probe_unarmed(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool corrupt_runs(const CaseFile &cf, BenchConfig &cfg);
bool test_replay_limit(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);
bool test_limit_adjacent(const CaseFile &cf, const BenchConfig &cfg, Bench &bench);

}  // namespace tb
