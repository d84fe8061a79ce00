// Register access for the top-level tests

#include "tb_regs.h"

#include <cstdio>
#include <sstream>
#include <utility>
#include <vector>

#include "mh_d2d_regs.h"
#ifndef MH_GATE_NETLIST
#include "Vmh_d2d___024root.h"
#endif
#include "tb_case.h"

namespace tb {

namespace {

std::string hex(uint32_t v) {
  char text[16];
  snprintf(text, sizeof text, "0x%08x", v);
  return text;
}

std::string die_name(int die) { return die == 0 ? "die A" : "die B"; }

bool expect_field(Bench &bench, int die, const char *what, uint32_t seen, uint32_t expected) {
  if (seen == expected) return true;
  bench.fail(die_name(die) + " " + what + " is " + std::to_string(seen) + ", expected " +
             std::to_string(expected));
  return false;
}

uint32_t link_state(uint32_t status) {
  return (status & MH_STATUS_LINK_STATE_MASK) >> MH_STATUS_LINK_STATE_SHIFT;
}

// Expect every message delivered once and none lost
bool nothing_lost(Bench &bench) {
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      const mh::ChannelModel &m = bench.model[d][ch];
      printf("  %s %s: %llu sent, %llu delivered, %llu lost\n", die_name(d).c_str(),
             kChannelName[ch], (unsigned long long)m.accepted(),
             (unsigned long long)m.delivered(), (unsigned long long)m.lost());
      if (m.lost() != 0 || m.delivered() != m.accepted()) {
        bench.fail(die_name(d) + " " + kChannelName[ch] + " lost or repeated messages");
        return false;
      }
    }
  }
  return true;
}

// Acknowledge toggle of the link-domain register file, which flips at the edge that
// performs an access
bool ack_toggle(const Bench &bench, int die) {
#ifdef MH_GATE_NETLIST
  (void)bench;
  (void)die;
  return false;
#else
  return bench.dut(die).rootp->mh_d2d__DOT__u_regs__DOT__u_file__DOT__ack_toggle_r;
#endif
}

}  // namespace

bool read_reg(Bench &bench, int die, uint32_t addr, uint32_t &value) {
  bool slverr = false;
  if (!bench.apb(die, false, addr, 0, &value, &slverr)) return false;
  if (slverr) {
    bench.fail(die_name(die) + " APB read of " + hex(addr) + " ended with PSLVERR");
    return false;
  }
  return true;
}

bool write_reg(Bench &bench, int die, uint32_t addr, uint32_t value) {
  bool slverr = false;
  if (!bench.apb(die, true, addr, value, nullptr, &slverr)) return false;
  if (slverr) {
    bench.fail(die_name(die) + " APB write of " + hex(value) + " to " + hex(addr) +
               " ended with PSLVERR");
    return false;
  }
  return true;
}

bool check_id(Bench &bench, int die) {
  uint32_t id = 0;
  if (!read_reg(bench, die, MH_REG_ID, id)) return false;
  if (id != MH_ID_VALUE) {
    bench.fail(die_name(die) + " ID reads " + hex(id) + ", expected " + hex(MH_ID_VALUE));
    return false;
  }
  return true;
}

bool set_weights(Bench &bench, int die, int message_weight, int stream_weight) {
  uint32_t value = ((uint32_t(message_weight) << MH_WEIGHTS_MSG_SHIFT) & MH_WEIGHTS_MSG_MASK) |
                   ((uint32_t(stream_weight) << MH_WEIGHTS_STR_SHIFT) & MH_WEIGHTS_STR_MASK);
  uint32_t back = 0;
  if (!write_reg(bench, die, MH_REG_WEIGHTS, value)) return false;
  if (!read_reg(bench, die, MH_REG_WEIGHTS, back)) return false;
  if (back != value) {
    bench.fail(die_name(die) + " WEIGHTS reads back " + hex(back) + " after writing " + hex(value));
    return false;
  }
  return true;
}

bool set_low_latency(Bench &bench, int die, bool enable, int message_class) {
  uint32_t ctrl = 0;
  uint32_t value = (uint32_t(message_class) << MH_LL_CLASS_SHIFT) & MH_LL_CLASS_MASK;
  if (!write_reg(bench, die, MH_REG_LL_CLASS, value)) return false;
  if (!read_reg(bench, die, MH_REG_CTRL, ctrl)) return false;
  ctrl = enable ? (ctrl | MH_CTRL_LL_EN_MASK) : (ctrl & ~MH_CTRL_LL_EN_MASK);
  return write_reg(bench, die, MH_REG_CTRL, ctrl & ~MH_CTRL_RETRAIN_MASK);
}

bool apply_ratio(Bench &bench, int die, int p, int q) {
  if (!write_reg(bench, die, MH_REG_RATIO_SHADOW, MH_RATIO(p, q))) return false;
  return write_reg(bench, die, MH_REG_RATIO_APPLY, MH_RATIO_APPLY_MASK);
}

// Expect the timeout to have started every replay that no NAK started. A NAK that the die acted
// on starts a replay exactly when it found a new flit past its ack on the wire by the cycle that
// checked it, and a NAK that meets the timeout counts as the NAK's.
bool timeouts_exact(Bench &bench, int die, uint32_t replays, uint32_t timeouts) {
  uint64_t by_nak = bench.nak_with_outstanding[die];
  printf("  %s CNT_TIMEOUT %u, %u replays of which %llu started by NAKs with flits outstanding\n",
         die_name(die).c_str(), timeouts, replays, (unsigned long long)by_nak);
  if (by_nak > replays) {
    bench.fail(die_name(die) + " acted on " + std::to_string(by_nak) +
               " NAKs with flits outstanding but counted only " + std::to_string(replays) +
               " replays");
    return false;
  }
  return expect_field(bench, die, "CNT_TIMEOUT", timeouts, uint32_t(replays - by_nak));
}

bool check_counters(Bench &bench, bool error_free) {
  // Stop corrupting and let the last replays finish, so that the reads see the wire's counts
  if (!error_free) {
    bench.set_corrupt_rate(0.0);
    if (!bench.run_cycles(1000)) return false;
  }

  for (int d = 0; d < kDies; d++) {
    // Compare dropped null transfers with the model
    uint32_t value = 0;
    if (!read_reg(bench, d, MH_REG_CNT_NULL_DROP, value)) return false;
    uint64_t expected = bench.model[d][mh::kChStr].nulls_dropped();
    printf("  %s null-drop counter %u, model %llu\n", die_name(d).c_str(), value,
           (unsigned long long)expected);
    if (value != expected) {
      bench.fail(die_name(d) + " null-drop counter " + std::to_string(value) + ", model " +
                 std::to_string(expected));
      return false;
    }

    // Compare the error and NAK counters with the wire when words were corrupted. A link reset
    // of the die clears its counters.
    if (!error_free) {
      if (bench.wire[d]->fresh_allowed != 0) continue;
      bool steady = true;
      for (int e = 0; e < kDies; e++) {
        steady = steady && bench.link_en_falls[e] == 0 && bench.init_restarts[e] == 0;
      }
      uint32_t crc = 0, nak_sent = 0, nak_rcvd = 0, replays = 0, replayed = 0, timeouts = 0;
      uint32_t errors = 0;
      if (!read_reg(bench, d, MH_REG_CNT_CRC_ERR, crc) ||
          !read_reg(bench, d, MH_REG_CNT_NAK_SENT, nak_sent) ||
          !read_reg(bench, d, MH_REG_CNT_NAK_RCVD, nak_rcvd) ||
          !read_reg(bench, d, MH_REG_CNT_REPLAY, replays) ||
          !read_reg(bench, d, MH_REG_CNT_REPLAYED_FLIT, replayed) ||
          !read_reg(bench, d, MH_REG_CNT_TIMEOUT, timeouts) ||
          !read_reg(bench, d, MH_REG_ERR_STATUS, errors)) {
        return false;
      }
      printf("  %s CRC errors %u (wire %llu), NAKs sent %u (wire %llu), NAKs received %u "
             "(wire %llu, acted on %llu), replays %u (wire %llu), replayed flits %u (wire %llu), "
             "timeouts %u\n",
             die_name(d).c_str(), crc, (unsigned long long)bench.crc_bad_received[d], nak_sent,
             (unsigned long long)bench.wire[d]->naks, nak_rcvd,
             (unsigned long long)bench.nak_received[d], (unsigned long long)bench.nak_acted[d],
             replays,
             (unsigned long long)bench.wire[d]->replays, replayed,
             (unsigned long long)bench.wire[d]->replayed_flits, timeouts);
      if (!expect_field(bench, d, "CNT_CRC_ERR", crc, uint32_t(bench.crc_bad_received[d])) ||
          !expect_field(bench, d, "CNT_NAK_SENT", nak_sent, uint32_t(bench.wire[d]->naks)) ||
          !expect_field(bench, d, "CNT_NAK_RCVD", nak_rcvd, uint32_t(bench.nak_acted[d])) ||
          !expect_field(bench, d, "ERR_STATUS.CRC", (errors & MH_ERR_CRC_MASK) != 0, crc != 0)) {
        return false;
      }
      if (steady &&
          (!expect_field(bench, d, "CNT_REPLAY", replays, uint32_t(bench.wire[d]->replays)) ||
           !expect_field(bench, d, "CNT_REPLAYED_FLIT", replayed,
                         uint32_t(bench.wire[d]->replayed_flits)))) {
        return false;
      }
      if (timeouts > replays) {
        bench.fail(die_name(d) + " counted more replay timeouts than replays");
        return false;
      }

      // Expect the timeout to have started every replay that no NAK started, while no bring-up
      // can start one
      if (steady && !timeouts_exact(bench, d, replays, timeouts)) return false;
      continue;
    }

    // Expect no error on a clean link
    const struct {
      uint32_t addr;
      const char *name;
    } clean[] = {{MH_REG_CNT_CRC_ERR, "CRC error"},    {MH_REG_CNT_PROTO_ERR, "protocol error"},
                 {MH_REG_CNT_RETRAIN, "retrain"},      {MH_REG_CNT_SYNC_ERR, "sync error"},
                 {MH_REG_CNT_LOST_FLITS, "lost flit"}, {MH_REG_CNT_TIMEOUT, "replay timeout"}};
    for (const auto &c : clean) {
      if (!read_reg(bench, d, c.addr, value)) return false;
      if (value != 0) {
        bench.fail(die_name(d) + " " + c.name + " counter is " + std::to_string(value) +
                   " on an error-free link");
        return false;
      }
    }
    if (!read_reg(bench, d, MH_REG_ERR_STATUS, value)) return false;
    if (value != 0) {
      bench.fail(die_name(d) + " ERR_STATUS is " + hex(value) + " on an error-free link");
      return false;
    }
  }
  return true;
}

bool check_remote_credits(Bench &bench, int die) {
  uint32_t value = 0;
  if (!read_reg(bench, die, MH_REG_REM_CRED, value)) return false;
  uint32_t msg = (value & MH_REM_CRED_MSG_MASK) >> MH_REM_CRED_MSG_SHIFT;
  uint32_t str = (value & MH_REM_CRED_STR_MASK) >> MH_REM_CRED_STR_SHIFT;
  printf("  %s remote credits %u and %u when idle\n", die_name(die).c_str(), msg, str);

  // Check that the header's fields hold RX_CREDITS, since a narrow mask would hide the top bit
  uint32_t full = uint32_t(mh::kRxCredits);
  if (((full << MH_REM_CRED_MSG_SHIFT) & ~MH_REM_CRED_MSG_MASK) != 0 ||
      ((full << MH_REM_CRED_STR_SHIFT) & ~MH_REM_CRED_STR_MASK) != 0) {
    bench.fail("REM_CRED fields of the register header cannot hold RX_CREDITS (" +
               std::to_string(full) + ")");
    return false;
  }

  // Compare the whole word, so that reserved bits must read zero
  uint32_t want = full << MH_REM_CRED_MSG_SHIFT | full << MH_REM_CRED_STR_SHIFT;
  if (value != want) {
    bench.fail(die_name(die) + " REM_CRED is " + hex(value) + " when idle, expected " + hex(want) +
               " (RX_CREDITS on both channels)");
    return false;
  }
  return true;
}

// Clear LINK_EN with RETRAIN set in the same write, then set it again with RETRAIN set while
// the link is down. Neither write counts a retrain on the die that was written. Then reset the
// die's link domain and time LINK_STATE and the link enable after the reset.
bool test_link_en_clear(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  (void)cfg;
  int die = cf.get("target_die", "a") == "b" ? 1 : 0;
  if (!bring_up(bench) || !apply_traffic(cf, bench)) return false;
  if (!bench.run_cycles(uint64_t(cf.number("clear_after", 1500)))) return false;
  bench.strict_nul_seq = false;

  // Clear LINK_EN and request a retrain in one write
  uint32_t ctrl = 0;
  uint32_t status = 0;
  uint32_t retrains = 0;
  if (!read_reg(bench, die, MH_REG_CTRL, ctrl)) return false;
  uint32_t cleared = (ctrl & ~MH_CTRL_LINK_EN_MASK) | MH_CTRL_RETRAIN_MASK;
  printf("  %s CTRL 0x%08x written at link cycle %llu\n", die_name(die).c_str(), cleared,
         (unsigned long long)bench.link_cycle());
  if (!write_reg(bench, die, MH_REG_CTRL, cleared)) return false;
  if (!bench.run_cycles(200)) return false;
  if (!read_reg(bench, die, MH_REG_STATUS, status)) return false;
  if (!expect_field(bench, die, "STATUS.LINK_STATE", link_state(status), MH_LINK_DOWN)) {
    return false;
  }
  if (bench.phy_link_en(die)) {
    bench.fail(die_name(die) + " o_phy_link_en is high with LINK_EN clear");
    return false;
  }
  if (!read_reg(bench, die, MH_REG_CNT_RETRAIN, retrains)) return false;
  printf("  %s CNT_RETRAIN %u after the clear\n", die_name(die).c_str(), retrains);
  if (!expect_field(bench, die, "CNT_RETRAIN", retrains, 0)) return false;

  // Set LINK_EN again with RETRAIN, which the DOWN state ignores
  uint32_t enabled = (ctrl | MH_CTRL_LINK_EN_MASK) | MH_CTRL_RETRAIN_MASK;
  printf("  %s CTRL 0x%08x written at link cycle %llu\n", die_name(die).c_str(), enabled,
         (unsigned long long)bench.link_cycle());
  if (!write_reg(bench, die, MH_REG_CTRL, enabled)) return false;
  auto back = [&] { return bench.link_active(); };
  if (!bench.run_until(back, 5000, "both dies to go active again")) return false;
  printf("  link active again at link cycle %llu\n", (unsigned long long)bench.link_cycle());
  if (!bench.run_cycles(uint64_t(cf.number("cycles", 3000)))) return false;
  if (!read_reg(bench, die, MH_REG_CNT_RETRAIN, retrains)) return false;
  printf("  %s CNT_RETRAIN %u at the end\n", die_name(die).c_str(), retrains);
  if (!expect_field(bench, die, "CNT_RETRAIN", retrains, 0)) return false;
  if (!read_reg(bench, die, MH_REG_CTRL, ctrl)) return false;
  if (!expect_field(bench, die, "CTRL", ctrl, enabled & ~MH_CTRL_RETRAIN_MASK)) return false;

  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000)))) return false;
  if (!nothing_lost(bench)) return false;

  // Reset the link domain of the idle die and read STATUS until the link enable rises
  bench.reset(die, kLink, 40);
  auto held = [&] { return bench.in_reset(die, kLink); };
  auto released = [&] { return !bench.in_reset(die, kLink); };
  if (!bench.run_until(held, 10, "the link reset") ||
      !bench.run_until(released, 100, "the link reset release")) {
    return false;
  }
  uint64_t release = bench.link_cycle();
  size_t first = bench.apb_results[die].size();
  while (!bench.phy_link_en(die) && !bench.failed()) {
    if (bench.apb_idle(die)) bench.apb_queue(die, false, MH_REG_STATUS, 0);
    bench.step();
    if (bench.link_cycle() > release + 200) {
      bench.fail(die_name(die) + " o_phy_link_en did not rise after the link reset");
      return false;
    }
  }
  if (bench.failed()) return false;

  // Expect the enable 65 link cycles after the first edge that samples the reset high
  uint64_t rise = bench.link_cycle();
  printf("  %s reset released after link edge %llu, o_phy_link_en high after edge %llu\n",
         die_name(die).c_str(), (unsigned long long)release, (unsigned long long)rise);
  if (!expect_field(bench, die, "link edges from the reset release to o_phy_link_en",
                    uint32_t(rise - release - 1), 65)) {
    return false;
  }

  // Keep reading, then expect DOWN before the rise and another state after it
  while (bench.link_cycle() < rise + 100 && !bench.failed()) {
    if (bench.apb_idle(die)) bench.apb_queue(die, false, MH_REG_STATUS, 0);
    bench.step();
  }
  if (!bench.run_until([&] { return bench.apb_idle(die); }, 4000, "the last STATUS read")) {
    return false;
  }
  int before = 0;
  int after = 0;
  for (size_t i = first; i < bench.apb_results[die].size(); i++) {
    const ApbResult &r = bench.apb_results[die][i];
    if (r.aborted || r.slverr) continue;
    uint32_t state = link_state(r.rdata);
    if (r.end < rise) {
      before++;
      if (!expect_field(bench, die, "STATUS.LINK_STATE before o_phy_link_en rose", state,
                        MH_LINK_DOWN)) {
        return false;
      }
    } else if (r.start > rise) {
      after++;
      if (state == MH_LINK_DOWN) {
        bench.fail(die_name(die) + " STATUS.LINK_STATE reads DOWN after o_phy_link_en rose");
        return false;
      }
    }
  }
  printf("  STATUS reads without PSLVERR: %d ended before the rise, %d started after it\n",
         before, after);
  if (before + after == 0) {
    bench.fail("no STATUS read could be placed before or after the link enable rise");
    return false;
  }
  auto active_again = [&] { return bench.link_active(); };
  return bench.run_until(active_again, 5000, "both dies to go active after the link reset") &&
         nothing_lost(bench);
}

// Drop a sync pulse of an idle die and request a link reset of the die a few link cycles later.
// The reset clears the sync error with the register file, and the sequencer locks again.
bool test_sync_link_reset(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  (void)cfg;
  int die = cf.get("target_die", "a") == "b" ? 1 : 0;
  int delays = int(cf.number("delays", 4));
  if (!bring_up(bench)) return false;

  for (int delay = 0; delay < delays; delay++) {
    bench.sync_fault(die, kSyncMissing);
    auto dropped = [&] { return !bench.sync_fault_pending(die); };
    if (!bench.run_until(dropped, 200, "the missing sync pulse")) return false;
    uint64_t fault = bench.sync_fault_cycle(die);
    if (!bench.run_cycles(uint64_t(delay))) return false;
    uint64_t request = bench.link_cycle();
    bench.reset(die, kLink, 40);
    auto held = [&] { return bench.in_reset(die, kLink); };
    auto released = [&] { return !bench.in_reset(die, kLink); };
    auto active = [&] { return bench.link_active() && bench.credits_ready(); };
    if (!bench.run_until(held, 10, "the link reset") ||
        !bench.run_until(released, 100, "the link reset release") ||
        !bench.run_until(active, 5000, "the link and its credits after the reset")) {
      return false;
    }
    printf("  delay %d: pulse missing at link cycle %llu, link reset requested at %llu\n", delay,
           (unsigned long long)fault, (unsigned long long)request);

    // Expect no trace of the sync error and a locked, running sequencer
    uint32_t value = 0;
    if (!read_reg(bench, die, MH_REG_CNT_SYNC_ERR, value) ||
        !expect_field(bench, die, "CNT_SYNC_ERR after the reset", value, 0) ||
        !read_reg(bench, die, MH_REG_ERR_STATUS, value) ||
        !expect_field(bench, die, "ERR_STATUS.SYNC after the reset",
                      (value & MH_ERR_SYNC_MASK) != 0, 0) ||
        !read_reg(bench, die, MH_REG_STATUS, value) ||
        !expect_field(bench, die, "STATUS.LOCKED after the reset",
                      (value & MH_STATUS_LOCKED_MASK) != 0, 1) ||
        !expect_field(bench, die, "STATUS.XING_RUN after the reset",
                      (value & MH_STATUS_XING_RUN_MASK) != 0, 1)) {
      return false;
    }
  }

  // Carry traffic and expect it all delivered
  if (!apply_traffic(cf, bench)) return false;
  if (!bench.run_cycles(uint64_t(cf.number("cycles", 3000)))) return false;
  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000)))) return false;
  return nothing_lost(bench);
}

// Reset the link domain of an idle die and give it its first sync pulse after the reset in a
// wrong link cycle. The die locks at that phase, finds the error at the next pulse and locks again.
bool test_sync_after_reset(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  (void)cfg;
  int die = cf.get("target_die", "a") == "b" ? 1 : 0;
  int delay = int(cf.number("sync_delay", 1));
  if (delay < 1 || delay >= bench.fabric[die].q) {
    bench.fail("sync_delay must lie inside the hyperperiod of " + std::to_string(bench.fabric[die].q));
    return false;
  }
  if (!bring_up(bench)) return false;

  // Reset, and move the first pulse after the release
  bench.sync_delay[die] = delay;
  bench.reset(die, kLink, 40);
  bench.sync_fault(die, kSyncLate);
  auto held = [&] { return bench.in_reset(die, kLink); };
  auto released = [&] { return !bench.in_reset(die, kLink); };
  auto moved = [&] { return !bench.sync_fault_pending(die); };

  // Wait for the bring-up that follows the reset. The wire monitors keep their active flag
  // through it, so without this the register reads below can come before the first pulse at
  // the true phase, which a late pulse far into a long hyperperiod puts past them.
  auto restarted = [&] { return bench.wire[die]->bringing_up; };
  auto active = [&] {
    return !bench.wire[0]->bringing_up && !bench.wire[1]->bringing_up && bench.link_active() &&
           bench.credits_ready();
  };
  if (!bench.run_until(held, 10, "the link reset") ||
      !bench.run_until(released, 100, "the link reset release") ||
      !bench.run_until(moved, 200, "the late sync pulse") ||
      !bench.run_until(restarted, 5000, "the bring-up after the reset") ||
      !bench.run_until(active, 5000, "the link and its credits after the reset")) {
    return false;
  }
  printf("  first pulse after the reset %d link cycles late, boundary at link cycle %llu\n", delay,
         (unsigned long long)bench.sync_fault_cycle(die));

  // Expect one sync error, found at the first pulse after the wrong lock, and a locked sequencer
  uint32_t value = 0;
  if (!read_reg(bench, die, MH_REG_CNT_SYNC_ERR, value)) return false;
  printf("  %s CNT_SYNC_ERR %u\n", die_name(die).c_str(), value);
  if (!expect_field(bench, die, "CNT_SYNC_ERR after a wrong first pulse", value, 1) ||
      !read_reg(bench, die, MH_REG_ERR_STATUS, value) ||
      !expect_field(bench, die, "ERR_STATUS.SYNC", (value & MH_ERR_SYNC_MASK) != 0, 1) ||
      !read_reg(bench, die, MH_REG_STATUS, value) ||
      !expect_field(bench, die, "STATUS.LOCKED", (value & MH_STATUS_LOCKED_MASK) != 0, 1) ||
      !expect_field(bench, die, "STATUS.XING_RUN", (value & MH_STATUS_XING_RUN_MASK) != 0, 1) ||
      !read_reg(bench, 1 - die, MH_REG_CNT_SYNC_ERR, value) ||
      !expect_field(bench, 1 - die, "CNT_SYNC_ERR of the far die", value, 0)) {
    return false;
  }

  // Carry traffic and expect it all delivered
  if (!apply_traffic(cf, bench)) return false;
  if (!bench.run_cycles(uint64_t(cf.number("cycles", 3000)))) return false;
  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000)))) return false;
  return nothing_lost(bench);
}

// Start a fabric reset at a sweep of delays after a ratio apply, with the link idle. A change
// that is pending when the reset starts must still load during the reset, and the crossings
// must restart at the new ratio once the reset ends.
bool test_fabric_reset_ratio(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  (void)cfg;
  int die = cf.get("target_die", "a") == "b" ? 1 : 0;
  std::vector<std::pair<int, int>> ratios;
  std::stringstream list(cf.get("ratios", "1/2 7/8"));
  std::string item;
  while (list >> item) {
    int p = 0, q = 0;
    if (!parse_ratio(item, p, q)) {
      bench.fail("bad ratio in the case file: " + item);
      return false;
    }
    ratios.emplace_back(p, q);
  }
  int delays = int(cf.number("delays", 24));
  uint64_t length = uint64_t(cf.number("reset_length", 400));
  if (!bring_up(bench)) return false;

  int pending_at_reset = 0;
  for (int delay = 0; delay < delays; delay++) {
    int p = ratios[size_t(delay) % ratios.size()].first;
    int q = ratios[size_t(delay) % ratios.size()].second;
    uint32_t value = 0;
    if (!write_reg(bench, die, MH_REG_IRQ_STATUS, MH_IRQ_ALL_MASK)) return false;

    // Queue the apply, then reset the fabric domain after the delay
    uint64_t loads = bench.ratio_loads[die];
    size_t first = bench.apb_results[die].size();
    if (!bench.run_until([&] { return bench.apb_idle(die); }, 4000, "an idle APB")) return false;
    bench.apb_queue(die, true, MH_REG_RATIO_SHADOW, MH_RATIO(p, q));
    bench.apb_queue(die, true, MH_REG_RATIO_APPLY, MH_RATIO_APPLY_MASK);
    auto applied = [&] { return bench.apb_results[die].size() >= first + 2; };
    if (!bench.run_until(applied, 4000, "the ratio apply")) return false;
    uint64_t apply_end = bench.apb_results[die][first + 1].end;
    if (!bench.run_cycles(uint64_t(delay))) return false;
    uint64_t reset_start = bench.link_cycle();
    bench.reset(die, kFabric, length);
    bool loaded_before = bench.ratio_loads[die] > loads;

    // Expect a change still pending to load before a long reset ends
    auto load = [&] { return bench.ratio_loads[die] > loads; };
    if (!bench.run_until(load, 200, "the ratio load after the fabric reset started")) return false;
    uint64_t load_cycle = bench.ratio_load_cycle[die];
    if (!loaded_before && length >= 200 && !bench.in_reset(die, kFabric)) {
      bench.fail("the ratio loaded only after the fabric reset ended");
      return false;
    }
    if (!bench.run_cycles(2)) return false;
    bool pending = !loaded_before && load_cycle > reset_start;
    pending_at_reset += pending ? 1 : 0;
    printf("  delay %d: %d/%d applied by link cycle %llu, fabric reset at %llu, load at %llu%s\n",
           delay, p, q, (unsigned long long)apply_end, (unsigned long long)reset_start,
           (unsigned long long)load_cycle, pending ? ", pending at the reset" : "");
    if (!read_reg(bench, die, MH_REG_STATUS, value)) return false;
    if (bench.in_reset(die, kFabric)) {
      if (!expect_field(bench, die, "STATUS.RATIO_PEND during the fabric reset",
                        (value & MH_STATUS_RATIO_PEND_MASK) != 0, 0) ||
          !expect_field(bench, die, "STATUS.XING_RUN during the fabric reset",
                        (value & MH_STATUS_XING_RUN_MASK) != 0, 0)) {
        return false;
      }
    }
    if (!read_reg(bench, die, MH_REG_IRQ_STATUS, value)) return false;
    if (!expect_field(bench, die, "IRQ_STATUS.RATIO_DONE", (value & MH_IRQ_RATIO_DONE_MASK) != 0,
                      1)) {
      return false;
    }

    // Expect the crossings back at the new ratio after the reset
    auto released = [&] { return !bench.in_reset(die, kFabric); };
    if (!bench.run_until(released, length + 300, "the end of the fabric reset")) return false;
    if (!bench.run_cycles(300)) return false;
    if (!read_reg(bench, die, MH_REG_STATUS, value)) return false;
    if (!expect_field(bench, die, "STATUS.XING_RUN after the fabric reset",
                      (value & MH_STATUS_XING_RUN_MASK) != 0, 1) ||
        !expect_field(bench, die, "STATUS.RATIO_PEND after the fabric reset",
                      (value & MH_STATUS_RATIO_PEND_MASK) != 0, 0)) {
      return false;
    }
    if (!read_reg(bench, die, MH_REG_RATIO_ACTIVE, value)) return false;
    if (!expect_field(bench, die, "RATIO_ACTIVE", value, MH_RATIO(p, q))) return false;
    if (bench.fabric[die].p != p || bench.fabric[die].q != q) {
      bench.fail("the clock generator runs " + std::to_string(bench.fabric[die].p) + "/" +
                 std::to_string(bench.fabric[die].q) + " instead of " + std::to_string(p) + "/" +
                 std::to_string(q));
      return false;
    }
  }
  printf("  %d of %d changes were pending when the fabric reset started\n", pending_at_reset,
         delays);
  if (pending_at_reset == 0) {
    bench.fail("no change was pending when a fabric reset started");
    return false;
  }

  // Carry traffic at the last ratio and expect it all delivered
  if (!apply_traffic(cf, bench)) return false;
  if (!bench.run_cycles(uint64_t(cf.number("cycles", 3000)))) return false;
  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000)))) return false;
  return nothing_lost(bench);
}

// Write IRQ_ENABLE on die A and request a one-cycle link reset a given number of link cycles
// after the access starts. The access must end with PSLVERR unless the register file performed
// it before the first link edge that sampled the request. No port shows that edge for an
// access performed just before it, so the register file's acknowledge toggle is read instead.
bool test_apb_reset(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  const int die = 0;
  int first = int(cf.number("lead_min", 0));
  int last = int(cf.number("lead_max", first));
  int failed_accesses = 0;
  int unperformed = 0;
  (void)cfg;
#ifdef MH_GATE_NETLIST
  // The netlist keeps no register names, so the toggle that this test reads is gone
  bench.fail("apb_reset needs the register file's acknowledge toggle, which the netlist lacks");
  return false;
#endif
  if (!bring_up(bench)) return false;

  for (int lead = first; lead <= last; lead++) {
    // Start each lead with the link active again, which sets LINK_UP in IRQ_STATUS
    uint32_t status = 0;
    for (int poll = 0; poll < 200 && !(status & MH_IRQ_LINK_UP_MASK); poll++) {
      if (!read_reg(bench, die, MH_REG_IRQ_STATUS, status)) return false;
      if (!(status & MH_IRQ_LINK_UP_MASK) && !bench.run_cycles(20)) return false;
    }
    if (!(status & MH_IRQ_LINK_UP_MASK)) {
      bench.fail("IRQ_STATUS.LINK_UP never set before lead " + std::to_string(lead));
      return false;
    }
    if (!write_reg(bench, die, MH_REG_IRQ_ENABLE, 0) || !bench.run_cycles(10)) return false;

    // Start the write and request the reset lead link cycles later
    size_t index = bench.apb_results[die].size();
    bench.apb_queue(die, true, MH_REG_IRQ_ENABLE, MH_IRQ_LINK_UP_MASK);
    if (!bench.run_until([&] { return bench.apb_busy(die); }, 1000, "the write to start")) {
      return false;
    }
    bool ack_before = ack_toggle(bench, die);
    if (!bench.run_cycles(uint64_t(lead))) return false;
    uint64_t request = bench.link_cycle();
    bench.reset(die, kLink, 1);

    // The first edge that samples the request is the second one from here
    if (!bench.run_cycles(1)) return false;
    bool performed = ack_toggle(bench, die) != ack_before;
    uint64_t sampled = bench.link_cycle() + 1;
    if (!bench.run_until([&] { return bench.apb_results[die].size() > index; }, 5000,
                         "the write to end")) {
      return false;
    }
    const ApbResult &r = bench.apb_results[die][index];
    printf("  lead %d: write of IRQ_ENABLE from link cycle %llu to %llu, reset requested at %llu "
           "and sampled at %llu, PSLVERR %d, performed before the request %d\n",
           lead, (unsigned long long)r.start, (unsigned long long)r.end,
           (unsigned long long)request, (unsigned long long)sampled, int(r.slverr),
           int(performed));
    if (!performed) unperformed++;
    if (!r.slverr && !performed) {
      printf("  lead %d: the write ended without PSLVERR after meeting the reset\n", lead);
      failed_accesses++;
    }

    // An access after the reset ends without PSLVERR and finds the reset value
    uint32_t enable = 0xffffffffu;
    if (!bench.run_until([&] { return !bench.in_reset(die, kLink); }, 5000, "reset end") ||
        !read_reg(bench, die, MH_REG_IRQ_ENABLE, enable)) {
      return false;
    }
    if (enable != 0) {
      bench.fail("IRQ_ENABLE reads " + hex(enable) + " after the link reset of lead " +
                 std::to_string(lead));
      return false;
    }
  }

  // Expect a write that the reset caught unperformed, since only such a write is checked
  if (unperformed == 0) {
    bench.fail("no lead caught a write before the register file performed it");
    return false;
  }
  if (failed_accesses > 0) {
    bench.fail(std::to_string(failed_accesses) +
               " writes ended without PSLVERR although the register file had not performed "
               "them before the link reset request");
    return false;
  }
  return true;
}

}  // namespace tb
