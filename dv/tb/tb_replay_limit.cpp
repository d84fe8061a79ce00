// Replay limit under sustained corruption

#include <cstdio>
#include <iterator>
#include <sstream>
#include <string>
#include <vector>

#include "mh_d2d_regs.h"
#include "tb_case.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr uint64_t kNever = UINT64_MAX;

// Link cycles that o_phy_link_en stays low in a retrain, and the bring-up quiet window
constexpr uint64_t kRetrainLow = 64;
constexpr uint64_t kBringupQuiet = 128;

// Link cycles after a link-enable fall before the counters are read
constexpr uint64_t kReadDelay = 16;

std::string die_text(int die) { return std::string("die ") + kDieName[die]; }

bool expect_count(Bench &bench, int die, const char *what, uint64_t seen, uint64_t expected) {
  printf("  %s %s %llu, expected %llu\n", die_text(die).c_str(), what, (unsigned long long)seen,
         (unsigned long long)expected);
  if (seen == expected) return true;
  bench.fail(die_text(die) + " " + what + " is " + std::to_string(seen) + ", expected " +
             std::to_string(expected));
  return false;
}

uint32_t link_state(uint32_t status) {
  return (status & MH_STATUS_LINK_STATE_MASK) >> MH_STATUS_LINK_STATE_SHIFT;
}

bool any_head_open(const mh::ReceiveMonitor &m) {
  return m.head_open(mh::kChMsg) || m.head_open(mh::kChStr);
}

bool any_partial(const mh::WireMonitor &w) {
  return w.partial_open(mh::kChMsg) || w.partial_open(mh::kChStr);
}

// Reads queued at a link-enable fall, to be checked once the link is back
struct FallReads {
  size_t first = 0;
  size_t count = 0;
  uint64_t replays = 0;
  uint64_t replayed_flits = 0;
};

// One link-enable drop of one die and the bring-up after it
struct Drop {
  uint64_t fall = kNever;
  uint64_t rise = kNever;
  uint64_t back = kNever;
  uint64_t inits_at_fall = 0;
  uint64_t replays_at_fall = 0;
  uint64_t replays_at_back = 0;
  uint64_t flits_at_back = 0;
  bool first_flit_seen = false;
  bool bringup_replayed = false;
  bool heads_at_fall = false;
  bool reads_queued = false;
  FallReads reads;
};

// What the bench saw of one die from the start of the corruption on
struct DieTrace {
  bool enable = true;
  std::vector<Drop> drops;
  uint64_t empty_bringups = 0;
  uint64_t corrupted = 0;
  uint64_t last_corrupt = 0;
};

const uint32_t kFallRegs[] = {MH_REG_STATUS, MH_REG_CNT_REPLAY, MH_REG_CNT_REPLAYED_FLIT,
                              MH_REG_CNT_REPLAY_LIMIT, MH_REG_CNT_RETRAIN};

}  // namespace

// Turn "corrupt_run_a = first count [first count ...]" into word indices of the die's own list
bool corrupt_runs(const CaseFile &cf, BenchConfig &cfg) {
  for (int d = 0; d < kDies; d++) {
    std::string key = std::string("corrupt_run_") + (d == 0 ? "a" : "b");
    if (!cf.has(key)) continue;
    std::stringstream in(cf.get(key));
    unsigned long long first = 0, count = 0;
    int runs = 0;
    while (in >> first >> count) {
      if (first == 0) break;
      for (unsigned long long i = 0; i < count; i++) cfg.corrupt_words[d].push_back(first + i);
      runs++;
    }
    if (runs == 0 || !in.eof()) {
      printf("bad %s line, expected pairs of a first word index (from 1) and a count\n",
             key.c_str());
      return false;
    }
  }
  return true;
}

// Drive one die past its replay limit, or just short of it, and check the retrains and counters
bool test_replay_limit(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  int lim = cf.get("limit_die", "a") == "b" ? 1 : 0;
  int far = 1 - lim;
  uint32_t limit = uint32_t(cf.number("replay_limit", MH_REPLAY_LIMIT_RESET));
  uint32_t timeout = uint32_t(cf.number("replay_timeout", MH_REPLAY_TIMEOUT_RESET));
  size_t retrains = size_t(cf.number("limit_retrains", 1));
  bool both_ways = cf.has("corrupt_both_after");
  bool need_splits = cf.number("split_both", 0) != 0;
  uint64_t bringup_corrupt = uint64_t(cf.number("bringup_corrupt_replays", 0));
  if (!both_ways && cfg.corrupt_words[lim].empty()) {
    bench.fail("the case corrupts nothing from the limited die");
    return false;
  }

  // Check that the corruption after the first bring-up fits the retrains the case expects
  if (bringup_corrupt > 0 && retrains == 0) {
    bench.fail("bringup_corrupt_replays needs a limit retrain");
    return false;
  }
  if (bringup_corrupt > 0 && retrains > 1 && bringup_corrupt < limit) {
    bench.fail("bringup_corrupt_replays is below the limit, so no second retrain can follow");
    return false;
  }
  if (bringup_corrupt > 0 && retrains == 1 && bringup_corrupt >= limit) {
    bench.fail("bringup_corrupt_replays reaches the limit, so a second retrain must follow");
    return false;
  }

  // Set the limit and the timeout of the limited die
  if (!bring_up(bench)) return false;
  uint32_t back = 0;
  printf("  %s REPLAY_LIMIT %u, REPLAY_TIMEOUT %u\n", die_text(lim).c_str(), limit, timeout);
  if (!write_reg(bench, lim, MH_REG_REPLAY_LIMIT, limit) ||
      !write_reg(bench, lim, MH_REG_REPLAY_TIMEOUT, timeout) ||
      !read_reg(bench, lim, MH_REG_REPLAY_LIMIT, back)) {
    return false;
  }
  if (!expect_count(bench, lim, "REPLAY_LIMIT read back", back, limit)) return false;
  if (!apply_traffic(cf, bench)) {
    bench.fail("bad traffic settings in the case file");
    return false;
  }

  // Start corrupting both ways once both senders have a message split over flits
  if (both_ways) {
    if (!bench.run_cycles(uint64_t(cf.number("corrupt_both_after", 1000)))) return false;
    auto split = [&] { return any_partial(*bench.wire[0]) && any_partial(*bench.wire[1]); };
    if (!bench.run_until(split, 5000, "a split message from both dies")) return false;
    printf("  corrupting every word both ways from link cycle %llu\n",
           (unsigned long long)(bench.link_cycle() + 1));
    bench.strict_nul_seq = false;
    bench.set_corrupt_rate(1.0);
  }

  // Wait for the first corrupted word of the limited die
  auto started = [&] { return bench.words_corrupted[lim] > 0; };
  if (!bench.run_until(started, 20000, "the first corrupted word")) return false;
  uint64_t start = bench.link_cycle();
  uint64_t replays_at_start = bench.wire[lim]->replays;
  uint64_t naks_at_start = bench.nak_received[lim];
  printf("  first corrupted word from %s at link cycle %llu\n", die_text(lim).c_str(),
         (unsigned long long)start);

  // Find the recovery of that word, which closes when the far die accepts the flit again
  size_t recovery_index = bench.recoveries.size();
  for (size_t i = 0; i < bench.recoveries.size(); i++) {
    const Recovery &r = bench.recoveries[i];
    if (r.sender == lim && r.sent == start) recovery_index = i;
  }
  if (recovery_index == bench.recoveries.size()) {
    bench.fail("no recovery opened at the first corrupted word");
    return false;
  }

  // Follow both dies cycle by cycle until the link is back, or the recovery has closed
  DieTrace trace[kDies];
  uint64_t corrupted_before[kDies] = {bench.words_corrupted[0], bench.words_corrupted[1]};
  std::vector<uint64_t> both_enabled;
  uint64_t replays_at_close = kNever;
  uint64_t naks_at_close = 0;
  uint64_t replays_seen = replays_at_start;
  std::string replay_cycles;
  bool corrupting_bringup = false;
  bool bringup_corrupt_done = false;
  auto follow = [&] {
    uint64_t now = bench.link_cycle();
    if (bench.wire[lim]->replays != replays_seen) {
      replays_seen = bench.wire[lim]->replays;
      replay_cycles += " " + std::to_string(now);
    }
    for (int d = 0; d < kDies; d++) {
      DieTrace &t = trace[d];
      if (bench.words_corrupted[d] != corrupted_before[d]) {
        corrupted_before[d] = bench.words_corrupted[d];
        t.corrupted++;
        t.last_corrupt = now;
      }
      bool enable = bench.phy_link_en(d);
      if (t.enable && !enable) {
        Drop drop;
        drop.fall = now;
        drop.inits_at_fall = bench.wire[d]->init_words;
        drop.replays_at_fall = bench.wire[d]->replays;
        drop.heads_at_fall = any_head_open(*bench.received[d]);
        t.drops.push_back(drop);
        printf("  %s o_phy_link_en falls at link cycle %llu\n", die_text(d).c_str(),
               (unsigned long long)now);
        if (both_ways) bench.set_corrupt_rate(0.0);
      }
      if (!t.enable && enable && !t.drops.empty() && t.drops.back().rise == kNever) {
        t.drops.back().rise = now;
        printf("  %s o_phy_link_en rises at link cycle %llu\n", die_text(d).c_str(),
               (unsigned long long)now);
      }
      t.enable = enable;
      if (t.drops.empty()) continue;

      // Read STATUS and the replay counters while the link is down
      Drop &drop = t.drops.back();
      if (!drop.reads_queued && now >= drop.fall + kReadDelay) {
        drop.reads_queued = true;
        drop.reads.first = bench.apb_results[d].size();
        drop.reads.count = d == lim ? std::size(kFallRegs) : 1;
        drop.reads.replays = bench.wire[d]->replays;
        drop.reads.replayed_flits = bench.wire[d]->replayed_flits;
        for (size_t i = 0; i < drop.reads.count; i++) bench.apb_queue(d, false, kFallRegs[i], 0);
      }

      // Note the first word after the bring-up, which ends the retrain on the wire
      if (drop.back == kNever && bench.wire[d]->init_words > drop.inits_at_fall &&
          !bench.wire[d]->bringing_up) {
        drop.back = now;
        drop.replays_at_back = bench.wire[d]->replays;
        drop.flits_at_back = bench.wire[d]->new_flits;
      }

      // Note whether the first flit after the bring-up is a replayed one
      if (drop.back != kNever && !drop.first_flit_seen) {
        if (bench.wire[d]->replays > drop.replays_at_back) {
          drop.first_flit_seen = true;
          drop.bringup_replayed = true;
        } else if (bench.wire[d]->new_flits > drop.flits_at_back) {
          drop.first_flit_seen = true;
        }
      }
    }

    // Corrupt the limited die from its first bring-up replay through the first flit of the
    // chosen replay after it, or until its link enable falls again
    if (bringup_corrupt > 0 && !trace[lim].drops.empty()) {
      const Drop &first = trace[lim].drops.front();
      uint64_t target = first.replays_at_back + 1 + bringup_corrupt;
      if (!corrupting_bringup && !bringup_corrupt_done && first.back != kNever) {
        corrupting_bringup = true;
        bench.corrupt_every_word(lim, true);
        printf("  corrupting every word from %s from link cycle %llu\n", die_text(lim).c_str(),
               (unsigned long long)(now + 1));
      }
      if (corrupting_bringup &&
          (bench.wire[lim]->replays >= target || trace[lim].drops.size() > 1)) {
        corrupting_bringup = false;
        bringup_corrupt_done = true;
        bench.corrupt_every_word(lim, false);
        printf("  corrupted %s through link cycle %llu, the first flit of replay %llu after the "
               "bring-up replay\n",
               die_text(lim).c_str(), (unsigned long long)now,
               (unsigned long long)(bench.wire[lim]->replays - first.replays_at_back - 1));
      }
    }

    // Note when both enables are up again and whether a die has nothing to replay
    size_t k = both_enabled.size();
    if (trace[0].drops.size() > k && trace[1].drops.size() > k &&
        trace[0].drops[k].rise != kNever && trace[1].drops[k].rise != kNever &&
        bench.phy_link_en(0) && bench.phy_link_en(1)) {
      both_enabled.push_back(now);
      for (int d = 0; d < kDies; d++) {
        if (bench.received[1 - d]->exp() == bench.wire[d]->next_seq()) trace[d].empty_bringups++;
      }
    }
    const Recovery &r = bench.recoveries[recovery_index];
    if (r.closed != UINT64_MAX && replays_at_close == kNever) {
      replays_at_close = bench.wire[lim]->replays;
      naks_at_close = bench.nak_received[lim];
      printf("  %s flit seq %d accepted again by link cycle %llu\n", die_text(lim).c_str(), r.seq,
             (unsigned long long)r.closed);
    }
    if (retrains == 0) {
      return replays_at_close != kNever || !trace[0].drops.empty() || !trace[1].drops.empty();
    }
    if (replays_at_close != kNever && trace[lim].drops.size() < retrains) return true;
    for (int d = 0; d < kDies; d++) {
      if (trace[d].drops.size() < retrains || trace[d].drops[retrains - 1].back == kNever) {
        return false;
      }
    }
    return true;
  };
  const char *what = retrains > 0 ? "the retrains and the link to come back"
                                  : "the corrupted flit to be accepted again";
  if (!bench.run_until(follow, uint64_t(cf.number("wait_limit", 20000)), what)) return false;

  // Fail at once when the far die accepts the flit before every expected retrain
  if (trace[lim].drops.size() < retrains) {
    printf("  %s replays began on the wire at link cycles%s\n", die_text(lim).c_str(),
           replay_cycles.c_str());
    bench.fail(die_text(far) + " accepted seq " +
               std::to_string(bench.recoveries[recovery_index].seq) + " from " + die_text(lim) +
               " again at link cycle " + std::to_string(bench.recoveries[recovery_index].closed) +
               " after " + std::to_string(trace[lim].drops.size()) + " of " +
               std::to_string(retrains) + " limit retrains");
    return false;
  }

  // Keep the traffic going, then drain while still following the dies
  uint64_t cycles = uint64_t(cf.number("cycles", 3000));
  for (uint64_t n = 0; n < cycles && !bench.failed(); n++) {
    bench.step();
    follow();
  }
  printf("  drain\n");
  bench.stop_traffic();
  if (!bench.drain(uint64_t(cf.number("drain", 20000)))) return false;
  if (!bench.run_cycles(1000)) return false;
  printf("  %s replays began on the wire at link cycles%s\n", die_text(lim).c_str(),
         replay_cycles.c_str());
  printf("  %s corrupted %llu words, the last at link cycle %llu\n", die_text(lim).c_str(),
         (unsigned long long)trace[lim].corrupted, (unsigned long long)trace[lim].last_corrupt);
  for (int d = 0; d < kDies; d++) {
    if (!expect_count(bench, d, "link-enable drops seen", trace[d].drops.size(), retrains)) {
      return false;
    }
  }

  // Expect no retrain when the replays stop at the limit, and exactly that many replays
  if (retrains == 0) {
    if (replays_at_close == kNever) {
      bench.fail("the corrupted flit was never accepted again");
      return false;
    }
    uint64_t replays = replays_at_close - replays_at_start;
    printf("  %s replays from the first corrupted word until the flit was accepted %llu, "
           "NAKs received %llu\n",
           die_text(lim).c_str(), (unsigned long long)replays,
           (unsigned long long)(naks_at_close - naks_at_start));
    if (trace[lim].last_corrupt >= bench.recoveries[recovery_index].closed) {
      bench.fail("a word was corrupted after the flit was accepted again, so the run is too long");
      return false;
    }
    if (!expect_count(bench, lim, "replays without ack progress", replays, limit)) return false;
  }

  // Expect the far die to take the flit after the bring-up replay and one replay more than were
  // corrupted, since the bring-up replay request cleared the count although it accepted nothing
  if (bringup_corrupt > 0 && retrains == 1) {
    const Drop &last = trace[lim].drops.back();
    if (replays_at_close == kNever) {
      bench.fail("the corrupted flit was never accepted again");
      return false;
    }
    if (!last.bringup_replayed) {
      bench.fail(die_text(lim) + " sent a new flit before any replay after the bring-up at " +
                 "link cycle " + std::to_string(last.back));
      return false;
    }
    if (trace[lim].last_corrupt >= bench.recoveries[recovery_index].closed) {
      bench.fail("a word was corrupted after the flit was accepted again");
      return false;
    }
    uint64_t replays = replays_at_close - last.replays_at_back - 1;
    if (!expect_count(bench, lim, "replays sent in full after the bring-up replay", replays,
                      bringup_corrupt + 1)) {
      return false;
    }
  }

  // Expect the limited die to drop its enable first in every retrain, the far die to follow on
  // the PHY link drop, and the limit replay to send nothing but its NUL
  for (size_t k = 0; k < retrains; k++) {
    const Drop &own = trace[lim].drops[k];
    const Drop &other = trace[far].drops[k];
    printf("  retrain %zu\n", k + 1);
    if (!(own.fall < other.fall)) {
      bench.fail(die_text(far) + " dropped o_phy_link_en at link cycle " +
                 std::to_string(other.fall) + ", not after " + die_text(lim) + " at " +
                 std::to_string(own.fall));
      return false;
    }
    if (k == 0) {
      uint64_t replays = own.replays_at_fall - replays_at_start;
      if (own.fall > trace[lim].last_corrupt && replays < limit) {
        bench.fail("the corruption ended before the limit was reached, so the case is too short");
        return false;
      }
      if (!expect_count(bench, lim, "replays sent in full before the retrain", replays, limit)) {
        return false;
      }
    } else {
      // Expect the bring-up replay and then exactly the limit in full, since the bring-up replay
      // request clears the count although the far die has accepted nothing
      const Drop &before = trace[lim].drops[k - 1];
      if (!before.bringup_replayed) {
        bench.fail(die_text(lim) + " sent a new flit before any replay after the bring-up at " +
                   "link cycle " + std::to_string(before.back));
        return false;
      }
      uint64_t replays = own.replays_at_fall - before.replays_at_back - 1;
      if (!expect_count(bench, lim, "replays sent in full after the bring-up replay", replays,
                        limit)) {
        return false;
      }
    }
    for (int d = 0; d < kDies; d++) {
      const Drop &drop = trace[d].drops[k];
      printf("  %s link enable low for %llu link cycles, back on the wire at link cycle %llu\n",
             die_text(d).c_str(), (unsigned long long)(drop.rise - drop.fall),
             (unsigned long long)drop.back);
      if (drop.rise - drop.fall < kRetrainLow) {
        bench.fail(die_text(d) + " held o_phy_link_en low for only " +
                   std::to_string(drop.rise - drop.fall) + " link cycles in the retrain");
        return false;
      }
    }
  }

  // A corrupted word may reach the far die after the last retrain only in its quiet window,
  // unless the case corrupts the bring-up replay on purpose
  if (retrains > 0 && !(bringup_corrupt > 0 && retrains == 1)) {
    if (both_enabled.size() < retrains) {
      bench.fail("both link enables were up after only " + std::to_string(both_enabled.size()) +
                 " of " + std::to_string(retrains) + " retrains");
      return false;
    }
    uint64_t phy_up = both_enabled[retrains - 1] + uint64_t(cfg.link_settle);
    uint64_t quiet_end = phy_up + kBringupQuiet;
    uint64_t seen = trace[lim].last_corrupt + uint64_t(cfg.delay) + 1;
    printf("  last corrupted word reaches %s at link cycle %llu, its quiet window ends at %llu\n",
           die_text(far).c_str(), (unsigned long long)seen, (unsigned long long)quiet_end);
    if (trace[lim].last_corrupt > trace[lim].drops.back().fall && seen + 8 > quiet_end) {
      bench.fail("the last corrupted word reaches " + die_text(far) + " at link cycle " +
                 std::to_string(seen) + ", too close to the end of its quiet window at " +
                 std::to_string(quiet_end) + ", so the case corrupts the bring-up");
      return false;
    }
  }
  if (need_splits && retrains > 0) {
    for (int d = 0; d < kDies; d++) {
      if (!trace[d].drops.front().heads_at_fall) {
        bench.fail(die_text(d) + " held no split message when the link dropped");
        return false;
      }
    }
    printf("  both dies held the head of a split message when the link dropped\n");
  }

  // Check what each die read while its link was down
  for (size_t k = 0; k < retrains; k++) {
    for (int d = 0; d < kDies; d++) {
      const Drop &drop = trace[d].drops[k];
      std::vector<ApbResult> reads;
      for (size_t i = 0; i < drop.reads.count; i++) {
        ApbResult r = bench.apb_results[d][drop.reads.first + i];
        if (r.slverr || r.aborted) {
          bench.fail(die_text(d) + " register read in the retrain ended with PSLVERR");
          return false;
        }
        reads.push_back(r);
      }
      if (reads.front().end >= drop.rise) {
        bench.fail(die_text(d) + " STATUS read in the retrain ended at link cycle " +
                   std::to_string(reads.front().end) + ", after the link enable rose");
        return false;
      }
      if (!expect_count(bench, d, "LINK_STATE in the retrain", link_state(reads.front().rdata),
                        MH_LINK_RETRAIN)) {
        return false;
      }
      if (d != lim) continue;
      if (reads.back().end >= drop.back) {
        bench.fail(die_text(d) + " counter reads in the retrain ended after the die was back");
        return false;
      }
      if (!expect_count(bench, d, "CNT_REPLAY in the retrain", reads[1].rdata,
                        drop.reads.replays + k + 1) ||
          !expect_count(bench, d, "CNT_REPLAYED_FLIT in the retrain", reads[2].rdata,
                        drop.reads.replayed_flits) ||
          !expect_count(bench, d, "CNT_REPLAY_LIMIT in the retrain", reads[3].rdata, k + 1) ||
          !expect_count(bench, d, "CNT_RETRAIN in the retrain", reads[4].rdata, k + 1)) {
        return false;
      }
    }
  }

  // Expect every message exactly once and in order, and every credit home
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      const mh::ChannelModel &m = bench.model[d][ch];
      printf("  %s to %s %s: %zu sent, %zu delivered, %zu lost\n", die_text(d).c_str(),
             die_text(1 - d).c_str(), kChannelName[ch], m.accepted(), m.delivered(), m.lost());
      if (m.lost() != 0 || m.delivered() != m.accepted()) {
        bench.fail(die_text(d) + " " + kChannelName[ch] + " lost or repeated messages");
        return false;
      }
    }
  }
  if (!bench.run_cycles(300)) return false;
  for (int d = 0; d < kDies; d++) {
    if (!check_remote_credits(bench, d)) return false;
  }

  // Compare each die's counters with the wire and the limit rule
  for (int d = 0; d < kDies; d++) {
    const mh::WireMonitor &w = *bench.wire[d];
    bool own = d == lim;
    uint32_t status = 0, errors = 0, irq = 0;
    uint32_t crc = 0, nak_sent = 0, nak_rcvd = 0, replay = 0, replayed = 0, timeouts = 0;
    uint32_t retrain_count = 0, limits = 0, proto = 0, lost_flits = 0, lost_msg = 0, lost_str = 0;
    if (!read_reg(bench, d, MH_REG_STATUS, status) ||
        !read_reg(bench, d, MH_REG_ERR_STATUS, errors) ||
        !read_reg(bench, d, MH_REG_IRQ_STATUS, irq) ||
        !read_reg(bench, d, MH_REG_CNT_CRC_ERR, crc) ||
        !read_reg(bench, d, MH_REG_CNT_NAK_SENT, nak_sent) ||
        !read_reg(bench, d, MH_REG_CNT_NAK_RCVD, nak_rcvd) ||
        !read_reg(bench, d, MH_REG_CNT_REPLAY, replay) ||
        !read_reg(bench, d, MH_REG_CNT_REPLAYED_FLIT, replayed) ||
        !read_reg(bench, d, MH_REG_CNT_TIMEOUT, timeouts) ||
        !read_reg(bench, d, MH_REG_CNT_RETRAIN, retrain_count) ||
        !read_reg(bench, d, MH_REG_CNT_REPLAY_LIMIT, limits) ||
        !read_reg(bench, d, MH_REG_CNT_PROTO_ERR, proto) ||
        !read_reg(bench, d, MH_REG_CNT_LOST_FLITS, lost_flits) ||
        !read_reg(bench, d, MH_REG_CNT_LOST_MSG_MSG, lost_msg) ||
        !read_reg(bench, d, MH_REG_CNT_LOST_MSG_STR, lost_str)) {
      return false;
    }
    printf("  %s STATUS 0x%02x, ERR_STATUS 0x%02x, IRQ_STATUS 0x%02x\n", die_text(d).c_str(),
           status, errors, irq);
    printf("  %s wire: %llu replays, %llu replayed flits, %llu NAKs sent, link-enable drops "
           "%llu, INIT restarts %llu\n",
           die_text(d).c_str(), (unsigned long long)w.replays,
           (unsigned long long)w.replayed_flits, (unsigned long long)w.naks,
           (unsigned long long)bench.link_en_falls[d], (unsigned long long)bench.init_restarts[d]);
    if (!expect_count(bench, d, "LINK_STATE", link_state(status), MH_LINK_ACTIVE) ||
        !expect_count(bench, d, "CNT_CRC_ERR", crc, bench.crc_bad_received[d]) ||
        !expect_count(bench, d, "CNT_NAK_SENT", nak_sent, w.naks) ||
        !expect_count(bench, d, "CNT_NAK_RCVD", nak_rcvd, bench.nak_acted[d]) ||
        !expect_count(bench, d, "CNT_REPLAYED_FLIT", replayed, w.replayed_flits) ||
        !expect_count(bench, d, "CNT_RETRAIN", retrain_count, retrains) ||
        !expect_count(bench, d, "link-enable drops", bench.link_en_falls[d], retrains) ||
        !expect_count(bench, d, "INIT restarts", bench.init_restarts[d], 0) ||
        !expect_count(bench, d, "CNT_REPLAY_LIMIT", limits, own ? retrains : 0) ||
        !expect_count(bench, d, "ERR_STATUS.REPLAY_LIMIT",
                      (errors & MH_ERR_REPLAY_LIMIT_MASK) != 0, own && retrains > 0) ||
        !expect_count(bench, d, "ERR_STATUS.CRC", (errors & MH_ERR_CRC_MASK) != 0,
                      bench.crc_bad_received[d] > 0) ||
        !expect_count(bench, d, "IRQ_STATUS.ERR", (irq & MH_IRQ_ERR_MASK) != 0, errors != 0) ||
        !expect_count(bench, d, "CNT_PROTO_ERR", proto, 0) ||
        !expect_count(bench, d, "CNT_LOST_FLITS", lost_flits, 0) ||
        !expect_count(bench, d, "CNT_LOST_MSG_MSG", lost_msg, 0) ||
        !expect_count(bench, d, "CNT_LOST_MSG_STR", lost_str, 0)) {
      return false;
    }

    // Count each limit replay, which sent only its NUL, and each NAK replay started in the last
    // active cycle, which sent nothing. A bring-up request with nothing to resend starts no
    // replay and is not counted.
    uint64_t expected = w.replays + (own ? retrains : 0) + bench.nak_replays_unsent[d];
    if (!expect_count(bench, d, "CNT_REPLAY", replay, expected)) return false;

    // Every replay of the limited die is a bring-up, NAK or timeout replay
    if (own) {
      if (trace[d].empty_bringups > 0) {
        bench.fail(die_text(d) + " had nothing to replay after a retrain, so its timeouts "
                   "cannot be told from the wire");
        return false;
      }
      uint64_t others = retrains + bench.nak_with_outstanding[d];
      if (others > expected) {
        bench.fail(die_text(d) + " acted on more NAKs with flits outstanding than it replayed");
        return false;
      }
      if (!expect_count(bench, d, "CNT_TIMEOUT", timeouts, expected - others)) return false;
    }
  }
  return true;
}

// Sweep die A's replay timeout across the NAK round trip of one corrupted flit with a replay
// limit of 0, so that the first replay of each episode exceeds the limit. At the largest timeout
// that still fires before the NAK, the timeout and the NAK hit the limit in consecutive link
// cycles, and every episode must count one limit request and one retrain.
bool test_limit_adjacent(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  uint32_t limit = uint32_t(cf.number("replay_limit", 0));
  if (!bring_up(bench)) return false;
  bench.strict_nul_seq = false;
  TxPort &port = bench.tx[0][mh::kChMsg];
  port.cfg.rate = 1.0;
  port.cfg.len_min = 0;
  port.cfg.len_max = 0;
  if (!write_reg(bench, 0, MH_REG_REPLAY_LIMIT, limit)) return false;

  struct Counts {
    uint32_t replay = 0, nak = 0, timeout = 0, limits = 0, retrains = 0;
  };
  auto read_counts = [&](Counts &c) {
    return read_reg(bench, 0, MH_REG_CNT_REPLAY, c.replay) &&
           read_reg(bench, 0, MH_REG_CNT_NAK_RCVD, c.nak) &&
           read_reg(bench, 0, MH_REG_CNT_TIMEOUT, c.timeout) &&
           read_reg(bench, 0, MH_REG_CNT_REPLAY_LIMIT, c.limits) &&
           read_reg(bench, 0, MH_REG_CNT_RETRAIN, c.retrains);
  };

  // Send one message from die A, corrupt its flit, and wait for the retrain and the delivery.
  // Every retrain comes from a limit replay that sends only its NUL, and a NAK replay started in
  // the cycle after it sends nothing.
  uint64_t unsent = 0;
  auto episode = [&](uint32_t timeout, Counts &delta, uint64_t &round_trip, uint64_t &drops,
                     uint64_t &nak_words) {
    Counts before, after;
    if (!write_reg(bench, 0, MH_REG_REPLAY_TIMEOUT, timeout) || !read_counts(before)) return false;
    uint64_t falls = bench.link_en_falls[0];
    uint64_t naks = bench.nak_received[0];
    uint64_t acted = bench.nak_acted[0];
    uint64_t unsent_before = bench.nak_replays_unsent[0];
    uint64_t wire_replays = bench.wire[0]->replays;
    bench.aim_at_new_flit(0);
    port.cfg.limit = port.count + 1;
    port.cfg.enabled = true;
    if (!bench.run_until([&] { return bench.aims_left() == 0; }, 2000, "the message flit")) {
      return false;
    }
    if (!bench.drain(6000) || !bench.run_cycles(600) || !read_counts(after)) return false;
    delta.replay = after.replay - before.replay;
    delta.nak = after.nak - before.nak;
    delta.timeout = after.timeout - before.timeout;
    delta.limits = after.limits - before.limits;
    delta.retrains = after.retrains - before.retrains;
    drops = bench.link_en_falls[0] - falls;
    nak_words = bench.nak_received[0] - naks;
    acted = bench.nak_acted[0] - acted;
    unsent = bench.nak_replays_unsent[0] - unsent_before;
    wire_replays = bench.wire[0]->replays - wire_replays;
    round_trip = nak_words > 0 ? bench.nak_cycle[0] - bench.aimed_cycle[0] : 0;
    printf("  REPLAY_TIMEOUT %u: NAK %llu link cycles after the flit, REPLAY +%u, NAK_RCVD +%u, "
           "TIMEOUT +%u, REPLAY_LIMIT +%u, RETRAIN +%u, link-enable drops %llu, NAK words %llu "
           "of which %llu acted on, %llu NAK replays unsent, %llu replays on the wire\n",
           timeout, (unsigned long long)round_trip, delta.replay, delta.nak, delta.timeout,
           delta.limits, delta.retrains, (unsigned long long)drops, (unsigned long long)nak_words,
           (unsigned long long)acted, (unsigned long long)unsent,
           (unsigned long long)wire_replays);
    if (delta.nak != acted) {
      bench.fail("CNT_NAK_RCVD grew by " + std::to_string(delta.nak) + " at REPLAY_TIMEOUT " +
                 std::to_string(timeout) + ", expected the " + std::to_string(acted) +
                 " NAKs that die A was active to check");
      return false;
    }
    uint64_t replays = wire_replays + delta.retrains + unsent;
    if (delta.replay != replays) {
      bench.fail("CNT_REPLAY grew by " + std::to_string(delta.replay) + " at REPLAY_TIMEOUT " +
                 std::to_string(timeout) + ", expected " + std::to_string(replays) +
                 " from the wire, the limit replays and the NAK replays that sent nothing");
      return false;
    }
    return true;
  };

  // Measure the round trip with a timeout far beyond it
  Counts delta;
  uint64_t round_trip = 0, drops = 0, nak_words = 0;
  if (!episode(1000, delta, round_trip, drops, nak_words)) return false;
  if (nak_words != 1 || delta.limits != 1 || delta.retrains != 1 || delta.timeout != 0) {
    bench.fail("a NAK alone past the limit did not give one limit request, one retrain and no "
               "timeout");
    return false;
  }

  // Expect one limit request per retrain and one link-enable drop per retrain in every episode.
  // A retrain's bring-up replay can time out again below the ack round trip and retrain once
  // more. A timeout counted marks a timeout that fired before the NAK.
  int span = int(cf.number("sweep", 6));
  int last_early = -1, first_late = -1;
  uint64_t naks_at_last_early = 0;
  uint32_t counted_at_last_early = 0;
  uint64_t unsent_at_last_early = 0;
  std::vector<std::string> wrong;
  for (int timeout = int(round_trip) - span; timeout <= int(round_trip) + span; timeout++) {
    uint64_t again = 0;
    if (!episode(uint32_t(timeout), delta, again, drops, nak_words)) return false;
    if (nak_words > 0 && again != round_trip) {
      bench.fail("NAK round trip changed from " + std::to_string(round_trip) + " to " +
                 std::to_string(again));
      return false;
    }
    if (delta.timeout > 0) {
      last_early = timeout;
      naks_at_last_early = nak_words;
      counted_at_last_early = delta.nak;
      unsent_at_last_early = unsent;
    }
    if (delta.timeout == 0 && first_late < 0) first_late = timeout;
    if (delta.limits == 0 || delta.limits != delta.retrains || drops != delta.retrains) {
      wrong.push_back("REPLAY_TIMEOUT " + std::to_string(timeout) + " gave REPLAY_LIMIT +" +
                      std::to_string(delta.limits) + ", RETRAIN +" +
                      std::to_string(delta.retrains) + ", link-enable drops " +
                      std::to_string(drops));
    }
  }
  printf("  last timeout before the NAK at REPLAY_TIMEOUT %d with %llu NAK words delivered and %u "
         "counted, first at or after it at %d\n",
         last_early, (unsigned long long)naks_at_last_early, counted_at_last_early, first_late);
  if (!wrong.empty()) {
    bench.fail(std::to_string(wrong.size()) + " episodes without one limit request per retrain, "
               "first: " + wrong.front());
    return false;
  }

  // Expect the sweep to cross the NAK's cycle in one step, with the NAK delivered in the episode
  // whose timeout fired one cycle before it
  if (last_early < 0 || first_late < 0 || last_early + 1 != first_late) {
    bench.fail("the sweep did not cross the cycle of the NAK in one step");
    return false;
  }
  if (naks_at_last_early != 1 || counted_at_last_early != 1 || unsent_at_last_early != 1) {
    bench.fail("die A did not count the NAK and its replay in the cycle after the timeout's limit "
               "replay, so no two limit requests met in consecutive cycles");
    return false;
  }
  return true;
}

}  // namespace tb
