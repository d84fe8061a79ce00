// Resets, sync faults, link-layer corners and register counters

#include <cstdio>
#include <iterator>
#include <map>
#include <sstream>

#include "mh_d2d_regs.h"
#include "tb_case.h"
#include "tb_regs.h"

namespace tb {

namespace {

// Buffer sizes that bound what a reset or sync error may lose, per channel
constexpr size_t kXingSlots = 4;
constexpr size_t kTxqMessages = 8;
constexpr size_t kRxoMessages = 8;
constexpr size_t kRxCredits = mh::kRxCredits;

// Link cycles from a word leaving the transmit register to the far receive buffer
constexpr uint64_t kPhyToBuffer = 4;

// Link cycles from a credit return on the wire until its message is surely in the fabric-side
// receive buffer: the flit body, then the receive crossing of under T + T_fab at 1/4
constexpr uint64_t kCreditToFabric = 16;

// Fabric edges after a sync error's withheld pulse by which the transmit ports have closed:
// two link edges to detect and stop, then the three of the synchronizer, and one to spare
constexpr uint64_t kSyncCloseEdges = 6;

std::string die_text(int die) { return std::string("die ") + kDieName[die]; }

bool read_counter(Bench &bench, int die, uint32_t addr, const char *name, uint32_t &value) {
  if (!read_reg(bench, die, addr, value)) return false;
  printf("  %s %s %u\n", die_text(die).c_str(), name, value);
  return true;
}

bool expect_value(Bench &bench, int die, const char *what, uint64_t seen, uint64_t expected) {
  if (seen == expected) return true;
  bench.fail(die_text(die) + " " + what + " is " + std::to_string(seen) + ", expected " +
             std::to_string(expected));
  return false;
}

// Parse "a.msg b.axis" into die and channel pairs
bool parse_ports(const std::string &text, std::vector<std::pair<int, int>> &out) {
  std::stringstream in(text);
  std::string item;
  while (in >> item) {
    if (item.size() < 5 || (item[0] != 'a' && item[0] != 'b') || item[1] != '.') return false;
    std::string port = item.substr(2);
    if (port != "msg" && port != "axis") return false;
    out.emplace_back(item[0] == 'a' ? 0 : 1, port == "msg" ? mh::kChMsg : mh::kChStr);
  }
  return true;
}

void block_ports(Bench &bench, const std::vector<std::pair<int, int>> &ports, bool on) {
  for (const auto &port : ports) bench.rx[port.first][port.second].cfg.blocked = on;
}

// Count each loss window that may still hold messages at the end as lost
bool settle_losses(Bench &bench) {
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      mh::ChannelModel &m = bench.model[d][ch];
      std::string err = m.close_loss();
      if (!err.empty()) {
        bench.fail(die_text(d) + " to " + die_text(1 - d) + " " + kChannelName[ch] + ": " + err);
        return false;
      }
      if (m.lost() > 0) {
        printf("  %s to %s %s: %zu messages lost in the window the event allows\n",
               die_text(d).c_str(), die_text(1 - d).c_str(), kChannelName[ch], m.lost());
      }
    }
  }
  return true;
}

// Expect every remote credit back once the link is idle
bool credits_home(Bench &bench) {
  if (!bench.run_cycles(300)) return false;
  for (int d = 0; d < kDies; d++) {
    if (!check_remote_credits(bench, d)) return false;
  }
  return true;
}

// Expect counters of faults that the test did not inject to stay zero
bool expect_zero(Bench &bench, int die, const std::vector<std::pair<uint32_t, const char *>> &list) {
  for (const auto &item : list) {
    uint32_t value = 0;
    if (!read_counter(bench, die, item.first, item.second, value)) return false;
    if (!expect_value(bench, die, item.second, value, 0)) return false;
  }
  return true;
}

// Read an access that the bench queued, by position
bool queued_result(Bench &bench, int die, size_t index, ApbResult &out) {
  if (!bench.run_until([&] { return bench.apb_results[die].size() > index; }, 4000,
                       "a queued APB access")) {
    return false;
  }
  out = bench.apb_results[die][index];
  return true;
}

// Read the ID in the first APB cycle after a reset ends, from a read queued before that
bool first_apb_read(Bench &bench, int die, size_t index) {
  ApbResult r;
  if (!queued_result(bench, die, index, r)) return false;
  printf("  %s first APB read after the reset: link cycles %llu to %llu, PSLVERR %d, ID 0x%08x\n",
         die_text(die).c_str(), (unsigned long long)r.start, (unsigned long long)r.end,
         int(r.slverr), r.rdata);
  if (!r.slverr && r.rdata == MH_ID_VALUE) return true;
  bench.violation(die_text(die) + " APB read of ID in the first cycle after the reset ended with " +
                  (r.slverr ? std::string("PSLVERR") : "ID " + std::to_string(r.rdata)));

  // Poll until the registers answer, to go on with the rest of the test
  for (int tries = 0; tries < 50; tries++) {
    uint32_t value = 0;
    bool slverr = false;
    if (!bench.apb(die, false, MH_REG_ID, 0, &value, &slverr)) return false;
    if (!slverr && value == MH_ID_VALUE) {
      printf("  %s registers answer from link cycle %llu\n", die_text(die).c_str(),
             (unsigned long long)bench.apb_results[die].back().start);
      return true;
    }
  }
  bench.fail(die_text(die) + " registers never answered after the reset");
  return false;
}

}  // namespace

// Reset one domain of one die in mid-traffic
bool test_reset(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  int die = cf.get("reset_die", "a") == "a" ? 0 : 1;
  int far = 1 - die;
  std::string domain_name = cf.get("reset_domain", "link");
  Domain domain = domain_name == "link" ? kLink : domain_name == "fabric" ? kFabric : kApb;
  std::string when = cf.get("reset_when", "split");
  uint64_t length = uint64_t(cf.number("reset_length", 40));
  std::vector<std::pair<int, int>> stalled;
  if (!parse_ports(cf.get("stall"), stalled)) {
    bench.fail("bad stall line in the case file");
    return false;
  }

  // Mark the register file with values that differ from reset
  if (!bring_up(bench)) return false;
  const uint32_t weights = 0x23;
  printf("  %s WEIGHTS 0x%02x\n", die_text(die).c_str(), weights);
  if (!write_reg(bench, die, MH_REG_WEIGHTS, weights)) return false;

  // Enable every interrupt, so that the link-up event holds o_irq high into the reset
  bool want_active = cf.number("active_at_reset", 0) != 0;
  if (want_active) {
    printf("  %s IRQ_ENABLE 0x%x\n", die_text(die).c_str(), MH_IRQ_ALL_MASK);
    if (!write_reg(bench, die, MH_REG_IRQ_ENABLE, MH_IRQ_ALL_MASK)) return false;
  }
  if (!apply_traffic(cf, bench)) {
    bench.fail("bad traffic settings in the case file");
    return false;
  }
  block_ports(bench, stalled, true);

  // Keep the wire position of each message from here on, and the credits that the die has
  // returned for the far die's messages, each of which has left its link-side receive buffer
  std::map<uint64_t, std::array<size_t, mh::kChannels>> wired;
  std::map<uint64_t, std::array<uint64_t, mh::kChannels>> freed;
  size_t held_at_reset = 0;
  auto note = [&] {
    std::array<size_t, mh::kChannels> &at = wired[bench.link_cycle()];
    std::array<uint64_t, mh::kChannels> &returned = freed[bench.link_cycle()];
    for (int ch = 0; ch < mh::kChannels; ch++) {
      at[ch] = bench.model[die][ch].wired_index();
      returned[ch] = bench.wire[die]->returned[ch];
    }
  };
  uint64_t traffic_end = bench.link_cycle() + uint64_t(cf.number("reset_after", 1000));
  auto traffic_done = [&] {
    note();
    return bench.link_cycle() >= traffic_end;
  };
  if (!bench.run_until(traffic_done, traffic_end - bench.link_cycle() + 1, "the traffic")) {
    return false;
  }

  // Leave an odd or even number of launched accesses on the die before the reset
  if (cf.has("reset_accesses")) {
    std::string parity = cf.get("reset_accesses");
    if (parity != "odd" && parity != "even") {
      bench.fail("reset_accesses must be odd or even");
      return false;
    }
    auto launched = [&] {
      size_t count = 0;
      for (const ApbResult &r : bench.apb_results[die]) count += r.aborted ? 0 : 1;
      return count;
    };
    if ((launched() % 2 == 1) != (parity == "odd")) {
      uint32_t id = 0;
      if (!read_reg(bench, die, MH_REG_ID, id)) return false;
    }
    for (const ApbResult &r : bench.apb_results[die]) {
      if (r.aborted || r.slverr) {
        bench.fail("an access before the reset ended early, so the access count is not known");
        return false;
      }
    }
    printf("  %s %zu accesses before the reset (%s)\n", die_text(die).c_str(), launched(),
           parity.c_str());
  }

  // Wait for the state the reset must meet
  std::function<bool()> ready;
  std::string what;
  // Aim the reset so that the last word the far die takes before the PHY drops is the one
  // sent D cycles before the check, and so that the far die has a message of its own open.
  // The reset is then driven at once, because at D = 0 that word is the last one sent. Only
  // the aim depends on this timing, because the expected losses come from what the far die
  // really accepted and sent up to its clean-up.
  std::map<uint64_t, bool> sent_open;
  bool both_ways = cf.number("split_both", 1) != 0;
  uint64_t wait_limit = uint64_t(cf.number("wait_limit", 20000));
  uint64_t prefer_both_until = bench.link_cycle() + wait_limit / 2;
  bool met_both = false;
  bool held = false;
  uint64_t release_at = bench.link_cycle();
  const uint64_t kSplitLook = 500;
  TxSettings saved_tx[kDies][mh::kChannels];
  RxSettings saved_rx[kDies][mh::kChannels];
  if (when == "split") {
    what = "split messages in flight both ways, one head at the far die";

    // Offer four-beat messages on every port at every fabric edge with every consumer ready.
    // Two such messages that meet in one flit body overflow its seven slots, so a message is
    // split wherever the traffic backs up.
    for (int d = 0; d < kDies; d++) {
      for (int ch = 0; ch < mh::kChannels; ch++) {
        saved_tx[d][ch] = bench.tx[d][ch].cfg;
        saved_rx[d][ch] = bench.rx[d][ch].cfg;
        TxSettings &shaped = bench.tx[d][ch].cfg;
        shaped.enabled = true;
        shaped.rate = 1.0;
        shaped.len_min = shaped.len_max = mh::kMsgBeats - 1;
        shaped.sparse_rate = 0.0;
        shaped.null_rate = 0.0;
        bench.rx[d][ch].cfg.ready_rate = 1.0;
        bench.rx[d][ch].cfg.blocked = false;
      }
    }

    // Back the traffic up where it does not back up by itself. At some ratios the channels
    // reach the transmit queue in different link cycles and the link drains each message
    // whole, so hold the far consumers until the die has spent its remote credits, then
    // release them. Credits then return for both channels together, one message each.
    ready = [&] {
      note();
      uint64_t now = bench.link_cycle();
      bool spent = bench.remote_credits(die, mh::kChMsg) == 0 &&
                   bench.remote_credits(die, mh::kChStr) == 0;
      if (!held && now >= release_at + kSplitLook) {
        held = true;
        for (int ch = 0; ch < mh::kChannels; ch++) bench.rx[far][ch].cfg.blocked = true;
      } else if (held && spent) {
        held = false;
        release_at = now;
        for (int ch = 0; ch < mh::kChannels; ch++) bench.rx[far][ch].cfg.blocked = false;
      }

      // Prefer split messages both ways, and settle for the far die's head alone after half
      // the wait, because at some ratio pairs the two dies split only at fixed distinct phases
      sent_open[now] = bench.wire[die]->partial_open(mh::kChMsg) ||
                       bench.wire[die]->partial_open(mh::kChStr);
      bool far_open = bench.wire[far]->partial_open(mh::kChMsg) ||
                      bench.wire[far]->partial_open(mh::kChStr);
      bool need_both = both_ways && now < prefer_both_until;
      if (now < uint64_t(cfg.delay)) return false;
      auto sent = sent_open.find(now - uint64_t(cfg.delay));
      met_both = far_open;
      return sent != sent_open.end() && sent->second && (far_open || !need_both);
    };
  } else if (when == "far_full") {
    what = "the far die's receive buffer full on both channels";
    ready = [&] {
      note();
      return bench.remote_credits(die, mh::kChMsg) == 0 && bench.remote_credits(die, mh::kChStr) == 0;
    };
  } else if (when == "stalled") {
    what = "every remote credit of both dies spent";
    ready = [&] {
      note();
      for (int d = 0; d < kDies; d++) {
        for (int ch = 0; ch < mh::kChannels; ch++) {
          if (bench.remote_credits(d, ch) != 0) return false;
        }
      }
      return true;
    };
  } else if (when == "now") {
    what = "the traffic";
    ready = [&] {
      note();
      return true;
    };
  } else if (when == "apb_busy") {
    what = "an APB access in progress";
    bench.apb_queue(die, false, MH_REG_STATUS, 0);
    ready = [&] {
      note();
      return bench.apb_busy(die);
    };
  } else {
    bench.fail("unknown reset_when " + when);
    return false;
  }
  printf("  waiting for %s\n", what.c_str());
  if (!bench.run_until(ready, wait_limit, what)) return false;

  // Let the transmit queue fill behind the spent credits
  uint64_t fill = uint64_t(cf.number("fill", 0));
  if (fill > 0 && !bench.run_cycles(fill)) return false;
  uint64_t start = bench.link_cycle();
  size_t far_cleanups = bench.received[far]->cleanups.size();
  uint64_t inits[kDies] = {bench.wire[0]->init_words, bench.wire[1]->init_words};
  int q = bench.fabric[die].q;
  printf("  %s at link cycle %llu, %llu into a hyperperiod of %d\n", what.c_str(),
         (unsigned long long)start,
         (unsigned long long)mh::rat_mod(Rat(int64_t(start)) - bench.fabric[die].next(), q).value(),
         q);

  // Allow the losses that the reset may cause, per channel and direction
  for (int ch = 0; ch < mh::kChannels; ch++) {
    mh::ChannelModel &out = bench.model[die][ch];
    mh::ChannelModel &in = bench.model[far][ch];
    std::string event = die_text(die) + " " + domain_name + " reset";
    if (domain == kLink) {
      // Whole messages that reached the far receive buffer before the reset are kept
      uint64_t sent_by = start > uint64_t(cfg.delay) + kPhyToBuffer
                             ? start - uint64_t(cfg.delay) - kPhyToBuffer
                             : 0;
      auto it = wired.upper_bound(sent_by);
      if (it == wired.begin()) {
        bench.fail("no wire position was noted early enough to tell which messages must be kept");
        return false;
      }
      size_t keep = std::prev(it)->second[size_t(ch)];
      // The reset may lose the flits still on the wire or in the replay buffer, the transmit
      // queue and crossing, and what the port accepts until the link logic enters reset
      const FabricClock &clock = bench.fabric[die];
      size_t entry_edges = size_t(2 * clock.q / clock.p + 4);
      size_t late_accepts = (entry_edges * size_t(clock.p) + size_t(clock.q) - 1) /
                                size_t(clock.q) + 1;
      size_t unaccepted = out.wired_index() - keep;
      printf("  %s %s: %zu messages kept, %zu more on the wire, up to %zu accepted before the "
             "link logic enters reset\n",
             die_text(die).c_str(), kChannelName[ch], keep, unaccepted, late_accepts);
      // A transfer accepted during the reset is a violation of its own, and may be lost
      out.open_loss(event, keep, unaccepted + kTxqMessages + kXingSlots + late_accepts, false);

      // Keep the far die's messages that the fabric-side receive buffer held. After the one
      // fresh bring-up the die returned RX_CREDITS and then one credit per message that left
      // its link-side buffer, in order, so those returned well before the reset are in it.
      size_t keep_in = in.delivered_index();
      auto moved = freed.upper_bound(start > kCreditToFabric ? start - kCreditToFabric : 0);
      if (moved != freed.begin() && bench.wire[die]->fresh_rebases == 0 && in.lost() == 0) {
        uint64_t returned = std::prev(moved)->second[size_t(ch)];
        if (returned > kRxCredits) {
          keep_in = std::max(keep_in, std::min(in.accepted(), size_t(returned - kRxCredits)));
        }
      }
      printf("  %s %s: %zu messages delivered, %zu more held on the fabric side are kept\n",
             die_text(far).c_str(), kChannelName[ch], in.delivered_index(),
             keep_in - in.delivered_index());
      held_at_reset += keep_in - in.delivered_index();
      in.open_loss(event, keep_in, kRxCredits + kXingSlots, false);
    } else if (domain == kFabric) {
      // Only the last XING_SLOTS transfers can still be in the transmit crossing. Leave the
      // far-direction limit open, because the far die's messages enter the receive crossing
      // until the link side stops it, some link edges after the request.
      size_t recent = out.accepted() > kXingSlots ? out.accepted() - kXingSlots : 0;
      out.open_loss(event, std::max(out.delivered_index(), recent), kXingSlots);
      in.open_loss(event, in.delivered_index(), kRxoMessages + kXingSlots, false);
    }
  }

  // Fail a case meant to hold messages on the fabric side that held none, which checks nothing
  if (cf.number("expect_held", 0) != 0 && held_at_reset == 0) {
    bench.fail(die_text(die) + " held no message in its fabric-side receive buffers at the reset");
    return false;
  }

  // Reset, and expect an access while the link domain is in reset to end with PSLVERR.
  // A read queued now waits out an APB reset and starts in its first cycle.
  bench.reset(die, domain, length, when == "split");
  if (when == "split") {
    printf("  split head sent at link cycle %llu, far die's own message %s\n",
           (unsigned long long)(start - uint64_t(cfg.delay)), met_both ? "open" : "not open");
    for (int d = 0; d < kDies; d++) {
      for (int ch = 0; ch < mh::kChannels; ch++) {
        bench.tx[d][ch].cfg = saved_tx[d][ch];
        bench.rx[d][ch].cfg = saved_rx[d][ch];
      }
    }
  }

  // Fix the far-direction limit at the link edge that stops the crossings. A message that
  // had not reached the far die's wire by then cannot be in the receive crossing. The reset
  // loses the fabric-side buffer and the receive crossing, which hold the oldest messages not
  // yet delivered, so a loss must begin at the first of them.
  if (domain == kFabric) {
    auto stopped = [&] {
      return bench.crossing_stop(die) != 0 && bench.link_cycle() >= bench.crossing_stop(die);
    };
    if (!bench.run_until(stopped, 200, "the link side to stop the crossings")) return false;
    for (int ch = 0; ch < mh::kChannels; ch++) {
      mh::ChannelModel &in = bench.model[far][ch];
      size_t limit = std::min(in.accepted(),
                              in.wired_index() + (bench.wire[far]->partial_open(ch) ? 1 : 0));
      in.fix_loss_limit();
      in.cap_loss_limit(limit);
      in.anchor_loss();
      printf("  %s %s: messages from %zu on may not be lost, fixed at link cycle %llu\n",
             die_text(far).c_str(), kChannelName[ch], limit,
             (unsigned long long)bench.link_cycle());
    }
  }
  size_t first_read = bench.apb_results[die].size();
  if (domain == kApb) {
    if (when == "apb_busy") first_read++;
    bench.apb_queue(die, false, MH_REG_ID, 0);
  }
  if (!bench.run_cycles(2)) return false;

  // Expect the link outputs active when the request came, so that the reset had to quiet them
  if (want_active && domain == kLink) {
    unsigned seen = bench.outputs_at_link_reset(die);
    printf("  %s outputs at the request: o_phy_tx_valid %d, o_phy_link_en %d, o_irq %d\n",
           die_text(die).c_str(), int((seen & kOutTxValid) != 0), int((seen & kOutLinkEn) != 0),
           int((seen & kOutIrq) != 0));
    unsigned need = kOutTxValid | kOutLinkEn | kOutIrq;
    if ((seen & need) != need) {
      bench.fail(die_text(die) + " link reset came while some link outputs were already low");
      return false;
    }
  }
  if (domain == kLink) {
    uint32_t value = 0;
    bool slverr = false;
    if (!bench.apb(die, false, MH_REG_ID, 0, &value, &slverr)) return false;
    const ApbResult &r = bench.apb_results[die].back();
    printf("  %s APB read during the link reset: PSLVERR %d, ended at link cycle %llu\n",
           die_text(die).c_str(), int(slverr), (unsigned long long)r.end);
    if (r.end < bench.reset_release(die, kLink) && !slverr) {
      bench.fail(die_text(die) + " APB read while the link domain was in reset ended without "
                 "PSLVERR");
      return false;
    }
  }
  if (!bench.run_until([&] { return !bench.in_reset(die, domain); }, length + 100,
                       "the end of the reset")) {
    return false;
  }

  // Note the far die's outstanding flits, which its clean-up must discard. The last word it
  // took arrived while the PHY link was up and the far die was active, so its ack applies.
  uint64_t outstanding_flits = 0;
  if (domain == kLink) {
    const auto &acks = bench.acks_received(far);
    if (acks.empty()) {
      bench.fail("no word reached " + die_text(far) + " before the link reset");
      return false;
    }
    int last_sent = (bench.wire[far]->next_seq() + mh::kSeqMod - 1) % mh::kSeqMod;
    outstanding_flits = uint64_t((last_sent - acks.back().second + mh::kSeqMod) % mh::kSeqMod);
  }

  // Keep the far die's messages that had not reached a flit when its link went down
  if (domain == kLink) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      mh::ChannelModel &in = bench.model[far][ch];
      in.cap_loss_limit(in.wired_index() + (bench.wire[far]->partial_open(ch) ? 1 : 0));
    }
  }
  for (int ch = 0; ch < mh::kChannels; ch++) {
    bench.model[die][ch].fix_loss_limit();
    bench.model[far][ch].fix_loss_limit();
  }

  // Access every port in the first cycle after the reset; the bench holds the fabric ports
  if (domain != kApb) {
    first_read = bench.apb_results[die].size();
    bench.apb_queue(die, false, MH_REG_ID, 0);
  }
  if (!first_apb_read(bench, die, first_read)) return false;
  if (when == "apb_busy") {
    const ApbResult &cut = bench.apb_results[die][first_read - 1];
    if (!cut.aborted) {
      bench.fail("the APB access meant to be in progress at the reset was not cut off");
      return false;
    }
  }

  // Expect the register file lost with the link domain, and kept otherwise
  uint32_t value = 0;
  uint32_t expected_weights = domain == kLink ? MH_WEIGHTS_RESET : weights;
  if (!read_reg(bench, die, MH_REG_WEIGHTS, value)) return false;
  if (!expect_value(bench, die, "WEIGHTS after the reset", value, expected_weights)) return false;
  if (domain == kLink) {
    const struct {
      uint32_t addr;
      uint32_t value;
      const char *name;
    } fresh[] = {{MH_REG_CTRL, MH_CTRL_RESET, "CTRL"},
                 {MH_REG_REPLAY_TIMEOUT, MH_REPLAY_TIMEOUT_RESET, "REPLAY_TIMEOUT"},
                 {MH_REG_REPLAY_LIMIT, MH_REPLAY_LIMIT_RESET, "REPLAY_LIMIT"},
                 {MH_REG_RATIO_ACTIVE, MH_RATIO(bench.fabric[die].p, bench.fabric[die].q),
                  "RATIO_ACTIVE"}};
    for (const auto &r : fresh) {
      if (!read_reg(bench, die, r.addr, value)) return false;
      if (r.addr == MH_REG_RATIO_ACTIVE) value &= MH_RATIO_P_MASK | MH_RATIO_Q_MASK;
      if (!expect_value(bench, die, (std::string(r.name) + " after the link reset").c_str(), value,
                        r.value)) {
        return false;
      }
    }
  }

  // Release the stalled consumers and keep the traffic going
  if (!bench.run_cycles(uint64_t(cf.number("stall_after", 200)))) return false;
  block_ports(bench, stalled, false);
  if (!bench.run_cycles(uint64_t(cf.number("resume", 3000)))) return false;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    if (bench.tx[die][ch].accepted == 0 || bench.rx[die][ch].delivered == 0) {
      bench.fail(die_text(die) + " " + kChannelName[ch] + " moved nothing");
      return false;
    }
  }
  printf("  drain\n");
  if (!bench.drain(20000) || !settle_losses(bench) || !credits_home(bench)) return false;

  // The fabric and APB resets keep the link up
  for (int d = 0; d < kDies; d++) {
    if (domain != kLink && bench.wire[d]->init_words != inits[d]) {
      bench.fail(die_text(d) + " sent INIT after a " + domain_name +
                 " reset, which must keep the link up");
      return false;
    }
    if (!expect_zero(bench, d,
                     {{MH_REG_CNT_CRC_ERR, "CRC errors"},
                      {MH_REG_CNT_PROTO_ERR, "protocol errors"},
                      {MH_REG_CNT_SYNC_ERR, "sync errors"}})) {
      return false;
    }
  }

  // The far die drops the open head it accepted and the unsent rest of its own open message
  if (domain == kLink) {
    if (bench.received[far]->cleanups.size() <= far_cleanups) {
      bench.fail(die_text(far) + " was never seen to clean up after the link reset");
      return false;
    }
    const mh::ReceiveMonitor::CleanUp &clean = bench.received[far]->cleanups[far_cleanups];
    uint32_t lost_msg = 0, lost_str = 0, lost_flits = 0;
    if (!read_counter(bench, far, MH_REG_CNT_LOST_MSG_MSG, "lost messages", lost_msg) ||
        !read_counter(bench, far, MH_REG_CNT_LOST_MSG_STR, "lost stream messages", lost_str) ||
        !read_counter(bench, far, MH_REG_CNT_LOST_FLITS, "lost flits", lost_flits)) {
      return false;
    }
    if (!expect_value(bench, far, "CNT_LOST_FLITS (flits outstanding at its clean-up)", lost_flits,
                      outstanding_flits)) {
      return false;
    }
    if (!expect_zero(bench, die,
                     {{MH_REG_CNT_LOST_FLITS, "lost flits"},
                      {MH_REG_CNT_LOST_MSG_MSG, "lost messages"},
                      {MH_REG_CNT_LOST_MSG_STR, "lost stream messages"}})) {
      return false;
    }
    if (lost_msg > 2 || lost_str > 2) {
      bench.fail(die_text(far) + " counted more lost messages than its clean-up can drop");
      return false;
    }
    if ((clean.received_open[mh::kChMsg] && lost_msg == 0) ||
        (clean.received_open[mh::kChStr] && lost_str == 0)) {
      bench.fail(die_text(far) + " held the head of a message whose end never arrived, and did "
                 "not count it lost");
      return false;
    }

    // Expect exactly one loss per open head, received or sent, at the far die's clean-up
    const uint32_t lost[mh::kChannels] = {lost_msg, lost_str};
    printf("  %s cleaned up at link cycle %llu\n", die_text(far).c_str(),
           (unsigned long long)clean.cycle);
    for (int ch = 0; ch < mh::kChannels; ch++) {
      uint32_t expected = uint32_t(clean.received_open[size_t(ch)]) +
                          uint32_t(clean.sent_open[size_t(ch)]);
      printf("  %s %s: received head open %d, sent message open %d, lost %u\n",
             die_text(far).c_str(), kChannelName[ch], int(clean.received_open[size_t(ch)]),
             int(clean.sent_open[size_t(ch)]), lost[ch]);
      if (lost[ch] != expected) {
        bench.fail(die_text(far) + " " + kChannelName[ch] + " counted " +
                   std::to_string(lost[ch]) + " lost messages, expected " +
                   std::to_string(expected));
        return false;
      }
    }
    if (when == "split") {
      // Fail a reset that left the far die no open head, which would check nothing. Whether
      // its own message is still open at its clean-up depends on flits it sends after the
      // request, so that half can only be aimed at, and is checked above either way.
      if (!clean.received_open[mh::kChMsg] && !clean.received_open[mh::kChStr]) {
        bench.fail("the reset met no split message: " + die_text(far) +
                   " held no open head at its clean-up");
        return false;
      }
    }
    if (bench.wire[die]->fresh_rebases == 0 || bench.wire[far]->fresh_rebases == 0) {
      bench.fail("no fresh bring-up was seen on the wire after the link reset");
      return false;
    }
  }
  return registers_at_end(cf, cfg, bench);
}

// Inject a sync fault on one die under traffic
bool test_sync(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  int die = cf.get("sync_die", "a") == "a" ? 0 : 1;
  int far = 1 - die;
  std::string kind = cf.get("sync_fault", "late");
  SyncFault fault = kind == "late" ? kSyncLate : kSyncMissing;
  if (!bring_up(bench) || !apply_traffic(cf, bench)) return false;
  if (!bench.run_cycles(uint64_t(cf.number("fault_after", 1500)))) return false;

  // Note the far die's messages that the die has freed from its link-side receive buffer. Once
  // their credits have been on the wire this long they sit in its fabric-side buffer.
  uint64_t returned[mh::kChannels] = {bench.wire[die]->returned[0], bench.wire[die]->returned[1]};
  if (!bench.run_cycles(kCreditToFabric)) return false;

  // Open the loss windows, then inject at the next boundary. Only the last XING_SLOTS
  // transfers of the die's transmit ports can still be in its transmit crossing.
  size_t moved[2][mh::kChannels];
  size_t held_at_fault = 0;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    std::string event = die_text(die) + " sync error";
    mh::ChannelModel &out = bench.model[die][ch];
    size_t recent = out.accepted() > kXingSlots ? out.accepted() - kXingSlots : 0;
    out.open_loss(event, std::max(out.delivered_index(), recent), kXingSlots, false);
    mh::ChannelModel &in = bench.model[far][ch];
    size_t keep_in = in.delivered_index();
    if (bench.wire[die]->fresh_rebases == 0 && in.lost() == 0 && returned[ch] > kRxCredits) {
      keep_in = std::max(keep_in, std::min(in.accepted(), size_t(returned[ch] - kRxCredits)));
    }
    printf("  %s %s: %zu messages delivered, %zu more held on the fabric side are kept\n",
           die_text(far).c_str(), kChannelName[ch], in.delivered_index(),
           keep_in - in.delivered_index());
    held_at_fault += keep_in - in.delivered_index();
    in.open_loss(event, keep_in, kXingSlots, false);
  }
  if (cf.number("expect_held", 0) != 0 && held_at_fault == 0) {
    bench.fail(die_text(die) + " held no message in its fabric-side receive buffers at the fault");
    return false;
  }
  bench.sync_fault(die, fault);
  if (!bench.run_until([&] { return !bench.sync_fault_pending(die); }, 100, "the sync fault")) {
    return false;
  }

  // A far message that had not reached the wire when the link side stopped cannot be in the
  // receive crossing
  for (int ch = 0; ch < mh::kChannels; ch++) {
    mh::ChannelModel &in = bench.model[far][ch];
    in.cap_loss_limit(in.wired_index());
  }

  // Messages accepted until the transmit ports close may be in the stopped crossing too, but
  // none that the restarted crossings take. The crossing is read in order, so a loss is the
  // newest messages before the ports closed.
  uint64_t closed = bench.fabric_edges[die] + kSyncCloseEdges;
  if (!bench.run_until([&] { return bench.fabric_edges[die] >= closed; }, 1000,
                       "the transmit ports to close after the sync error")) {
    return false;
  }
  int q = bench.fabric[die].q;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    bench.model[die][ch].fix_loss_limit();
    bench.model[die][ch].end_loss_at_limit();
    printf("  %s %s: messages accepted from %zu on may not be lost, fixed at link cycle %llu\n",
           die_text(die).c_str(), kChannelName[ch], bench.model[die][ch].accepted(),
           (unsigned long long)bench.link_cycle());
  }
  if (!bench.run_cycles(uint64_t(3 * q + 8))) return false;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    moved[0][ch] = bench.tx[die][ch].accepted;
    moved[1][ch] = bench.rx[die][ch].delivered;
  }
  if (!bench.run_cycles(uint64_t(cf.number("resume", 3000)))) return false;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    if (bench.tx[die][ch].accepted == moved[0][ch] || bench.rx[die][ch].delivered == moved[1][ch]) {
      bench.fail(die_text(die) + " " + kChannelName[ch] + " traffic did not resume after the "
                 "sync error");
      return false;
    }
  }
  printf("  drain\n");
  if (!bench.drain(20000) || !settle_losses(bench) || !credits_home(bench)) return false;

  // Expect the error counted on this die only, and the crossings locked and running
  uint32_t count = 0, status = 0, errors = 0;
  if (!read_counter(bench, die, MH_REG_CNT_SYNC_ERR, "sync errors", count)) return false;
  // A late pulse is a missing pulse and a pulse at a wrong phase, unless every cycle is a boundary
  uint32_t expected = fault == kSyncLate && q > 1 ? 2 : 1;
  if (count != expected) {
    bench.fail(die_text(die) + " counted " + std::to_string(count) + " sync errors for one " +
               kind + " pulse, expected " + std::to_string(expected));
    return false;
  }
  if (!read_reg(bench, die, MH_REG_ERR_STATUS, errors) ||
      !read_reg(bench, die, MH_REG_STATUS, status)) {
    return false;
  }
  printf("  %s ERR_STATUS 0x%02x STATUS 0x%02x\n", die_text(die).c_str(), errors, status);
  if (!(errors & MH_ERR_SYNC_MASK)) {
    bench.fail(die_text(die) + " ERR_STATUS does not show the sync error");
    return false;
  }
  if (!(status & MH_STATUS_LOCKED_MASK) || !(status & MH_STATUS_XING_RUN_MASK)) {
    bench.fail(die_text(die) + " is not locked with its crossings running after the sync error");
    return false;
  }
  if (!expect_zero(bench, far, {{MH_REG_CNT_SYNC_ERR, "sync errors"}})) return false;
  for (int d = 0; d < kDies; d++) {
    if (!expect_zero(bench, d,
                     {{MH_REG_CNT_RETRAIN, "retrains"},
                      {MH_REG_CNT_CRC_ERR, "CRC errors"},
                      {MH_REG_CNT_PROTO_ERR, "protocol errors"}})) {
      return false;
    }
  }
  return registers_at_end(cf, cfg, bench);
}

// Compare the error and replay counters with what the wire showed
bool test_counters(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  std::vector<std::pair<int, int>> stalled;
  if (!parse_ports(cf.get("stall"), stalled)) {
    bench.fail("bad stall line in the case file");
    return false;
  }
  if (!bring_up(bench) || !apply_traffic(cf, bench)) return false;
  if (!bench.run_cycles(uint64_t(cf.number("warm_up", 500)))) return false;

  // Stall consumers until the senders have no credit left, then corrupt words
  if (!stalled.empty()) {
    block_ports(bench, stalled, true);
    auto spent = [&] {
      for (const auto &port : stalled) {
        if (bench.remote_credits(1 - port.first, port.second) != 0) return false;
      }
      return true;
    };
    if (!bench.run_until(spent, 20000, "the stalled receive buffers to fill")) return false;
    printf("  receive buffers full at link cycle %llu\n", (unsigned long long)bench.link_cycle());
    bench.set_corrupt_rate(cf.number("stall_corrupt_rate", 0.0));
    bench.aim_at_naks(int(cf.number("stall_naks", 0)));
    bench.strict_nul_seq = false;
    if (!bench.run_cycles(uint64_t(cf.number("stall_hold", 2000)))) return false;
    bench.set_corrupt_rate(cfg.corrupt_rate);
    block_ports(bench, stalled, false);
    printf("  consumers released at link cycle %llu\n", (unsigned long long)bench.link_cycle());
  }
  if (!bench.run_cycles(uint64_t(cf.number("cycles", 6000)))) return false;

  // Stop corrupting and let every replay finish before reading
  bench.set_corrupt_rate(0.0);
  printf("  drain\n");
  if (!bench.drain(20000) || !bench.run_cycles(1000)) return false;
  if (bench.aims_left() > 0) {
    bench.fail(std::to_string(bench.aims_left()) + " aimed corruptions never found their word");
    return false;
  }

  for (int d = 0; d < kDies; d++) {
    int from = 1 - d;
    const mh::WireMonitor &sent = *bench.wire[d];
    uint32_t crc = 0, nak_sent = 0, nak_rcvd = 0, replay = 0, replayed = 0, timeout = 0;
    uint32_t errors = 0, nulls = 0;
    if (!read_counter(bench, d, MH_REG_CNT_CRC_ERR, "CRC errors", crc) ||
        !read_counter(bench, d, MH_REG_CNT_NAK_SENT, "NAKs sent", nak_sent) ||
        !read_counter(bench, d, MH_REG_CNT_NAK_RCVD, "NAKs received", nak_rcvd) ||
        !read_counter(bench, d, MH_REG_CNT_REPLAY, "replays", replay) ||
        !read_counter(bench, d, MH_REG_CNT_REPLAYED_FLIT, "replayed flits", replayed) ||
        !read_counter(bench, d, MH_REG_CNT_TIMEOUT, "replay timeouts", timeout) ||
        !read_counter(bench, d, MH_REG_CNT_NULL_DROP, "null drops", nulls) ||
        !read_reg(bench, d, MH_REG_ERR_STATUS, errors)) {
      return false;
    }
    printf("  %s wire: %llu bad words received, %llu NAK words sent, %llu NAK words received "
           "and %llu acted on, %llu replays, %llu replayed flits\n",
           die_text(d).c_str(), (unsigned long long)bench.crc_bad_received[d],
           (unsigned long long)sent.naks, (unsigned long long)bench.nak_received[d],
           (unsigned long long)bench.nak_acted[d],
           (unsigned long long)sent.replays, (unsigned long long)sent.replayed_flits);

    // Compare each counter with the wire
    if (!expect_value(bench, d, "CRC error counter", crc, bench.crc_bad_received[d]) ||
        !expect_value(bench, d, "NAK-sent counter", nak_sent, sent.naks) ||
        !expect_value(bench, d, "NAK-received counter", nak_rcvd, bench.nak_acted[d]) ||
        !expect_value(bench, d, "replay counter", replay, sent.replays) ||
        !expect_value(bench, d, "replayed-flit counter", replayed, sent.replayed_flits) ||
        !expect_value(bench, d, "null-drop counter", nulls,
                      bench.model[d][mh::kChStr].nulls_dropped())) {
      return false;
    }
    if (!timeouts_exact(bench, d, replay, timeout)) return false;
    if (bench.crc_bad_received[d] != bench.words_corrupted[from]) {
      bench.fail(std::to_string(bench.words_corrupted[from] - bench.crc_bad_received[d]) +
                 " corrupted words never reached " + die_text(d));
      return false;
    }

    // Expect the CRC bit alone in ERR_STATUS, cleared by writing one
    uint32_t expected = crc ? MH_ERR_CRC_MASK : 0;
    if (!expect_value(bench, d, "ERR_STATUS", errors, expected)) return false;
    if (expected) {
      if (!write_reg(bench, d, MH_REG_ERR_STATUS, MH_ERR_CRC_MASK) ||
          !read_reg(bench, d, MH_REG_ERR_STATUS, errors)) {
        return false;
      }
      if (!expect_value(bench, d, "ERR_STATUS after a write of one", errors, 0)) return false;
    }
    if (!expect_zero(bench, d,
                     {{MH_REG_CNT_PROTO_ERR, "protocol errors"},
                      {MH_REG_CNT_RETRAIN, "retrains"},
                      {MH_REG_CNT_SYNC_ERR, "sync errors"},
                      {MH_REG_CNT_LOST_FLITS, "lost flits"}})) {
      return false;
    }
  }

  // Expect at least one timeout when NAKs were corrupted
  if (cf.number("expect_timeouts", 0) != 0) {
    uint32_t total = 0;
    for (int d = 0; d < kDies; d++) {
      uint32_t value = 0;
      if (!read_reg(bench, d, MH_REG_CNT_TIMEOUT, value)) return false;
      total += value;
    }
    if (total == 0) {
      bench.fail("no replay timeout counted although NAKs were corrupted");
      return false;
    }
  }
  return credits_home(bench);
}

// Drop the PHY link while one side is active and the other is still in bring-up
bool test_bring_up(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  auto half = [&] { return bench.wire[0]->active_seen != bench.wire[1]->active_seen; };
  printf("  waiting for one side to go active\n");
  if (!bench.run_until(half, 5000, "one side active and the other not")) return false;
  int active = bench.wire[0]->active_seen ? 0 : 1;
  uint64_t down = uint64_t(cf.number("drop_length", 100));
  printf("  %s active at link cycle %llu, PHY link down for %llu link cycles\n",
         die_text(active).c_str(), (unsigned long long)bench.link_cycle(),
         (unsigned long long)down);
  bench.strict_nul_seq = false;
  bench.drop_link(true);
  if (!bench.run_cycles(down)) return false;
  bench.drop_link(false);
  if (!bring_up(bench) || !apply_traffic(cf, bench)) return false;
  if (!bench.run_cycles(uint64_t(cf.number("cycles", 4000)))) return false;
  printf("  drain\n");
  if (!bench.drain(20000) || !credits_home(bench)) return false;
  for (int d = 0; d < kDies; d++) {
    if (!expect_zero(bench, d, {{MH_REG_CNT_PROTO_ERR, "protocol errors"}})) return false;
  }
  return registers_at_end(cf, cfg, bench);
}

// Worst uncontended latency of every ratio pair, one die pair per ratio pair
bool test_latency_table(const CaseFile &cf, const BenchConfig &base) {
  std::vector<std::pair<int, int>> ratios;
  std::stringstream list(cf.get("pairs", "1/1 7/8 1/4 31/32 8/31 1/2"));
  std::string item;
  while (list >> item) {
    int p = 0, q = 0;
    if (!parse_ratio(item, p, q)) {
      printf("ERROR bad ratio %s in the case file\n", item.c_str());
      return false;
    }
    ratios.emplace_back(p, q);
  }

  std::vector<std::string> rows;
  bool ok = true;
  for (size_t i = 0; i < ratios.size() && ok; i++) {
    for (size_t j = i; j < ratios.size() && ok; j++) {
      BenchConfig cfg = base;
      cfg.p[0] = ratios[i].first;
      cfg.q[0] = ratios[i].second;
      cfg.p[1] = ratios[j].first;
      cfg.q[1] = ratios[j].second;
      cfg.phase[1] = int(cf.number("phase_b", 3));
      printf("  pair %d/%d and %d/%d\n", cfg.p[0], cfg.q[0], cfg.p[1], cfg.q[1]);
      // Start every pair from time zero and random state in a context of its own
      VerilatedContext ctx;
      ctx.fatalOnError(false);
      ctx.randReset(2);
      ctx.randSeed(int(base.seed));
      Bench bench(cfg, &ctx);
      bench.strict_nul_seq = true;

      // Measure, then check every sample against the bounds
      LatencyReport report;
      int64_t period = mh::lcm64(cfg.q[0], cfg.q[1]);
      ok = measure_isolated(cf, cfg, bench) &&
           check_latency(bench, cfg, true, period, false, report) && bench.drain(2000);
      if (!ok) {
        printf("ERROR pair %d/%d and %d/%d: %s\n", cfg.p[0], cfg.q[0], cfg.p[1], cfg.q[1],
               bench.error().c_str());
        break;
      }

      // Report each direction against its own bounds
      for (int from = 0; from < kDies; from++) {
        int to = 1 - from;
        Rat worst(0);
        size_t samples = 0;
        for (const LatencySample &sample : bench.latencies) {
          if (sample.die != to) continue;
          samples++;
          if (worst < sample.latency) worst = sample.latency;
        }
        mh::LatencyBounds bound = mh::latency_bounds(cfg.p[from], cfg.q[from], cfg.p[to], cfg.q[to]);
        char row[200];
        snprintf(row, sizeof row, "| %5d/%-2d | %5d/%-2d | %7zu | %8.3f | %10.3f | %10.3f | %10.3f |",
                 cfg.p[from], cfg.q[from], cfg.p[to], cfg.q[to], samples, worst.value(),
                 bound.requirement_ab.value(), bound.requirement_bb.value(),
                 bound.specification.value());
        rows.push_back(row);
        if (i == j) break;
      }
    }
  }

  // Print the table in link cycles, without the PHY delay
  printf("\nWorst uncontended latency in link cycles, PHY delay %d excluded\n\n", base.delay);
  printf("| From     | To       | Samples | Worst    | 8T+TfA+TfB | 8T+2TfB    | 8T+TfB     |\n");
  printf("|----------|----------|---------|----------|------------|------------|------------|\n");
  for (const std::string &row : rows) printf("%s\n", row.c_str());
  return ok;
}

// Retrain under traffic, by software or by a reserved format, and expect nothing lost
bool test_retrain(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  std::string cause = cf.get("retrain_cause", "software");
  bool software = cause == "software";
  bool restart = cause == "init_restart";
  if (!software && !restart && cause != "reserved_fmt") {
    bench.fail("unknown retrain cause " + cause);
    return false;
  }
  std::string target = cf.get("retrain_die", "a");
  bool both = target == "both";
  if (both && !restart) {
    bench.fail("only an INIT restart can be caused on both dies");
    return false;
  }
  int die = target == "b" ? 1 : 0;
  if (!bring_up(bench) || !apply_traffic(cf, bench)) return false;
  if (!bench.run_cycles(uint64_t(cf.number("retrain_after", 1500)))) return false;

  // Cause the retrain
  // A NUL after the retrain names the first flit to replay, not the next new one, so the monitor
  // takes NUL seq loosely from here on as it does after a PHY link drop.
  bench.strict_nul_seq = false;
  uint64_t inits[kDies] = {bench.wire[0]->init_words, bench.wire[1]->init_words};
  uint64_t cause_cycle = bench.link_cycle();
  if (software) {
    uint32_t ctrl = 0;
    if (!read_reg(bench, die, MH_REG_CTRL, ctrl)) return false;
    cause_cycle = bench.link_cycle();
    printf("  %s CTRL.RETRAIN written at link cycle %llu\n", die_text(die).c_str(),
           (unsigned long long)cause_cycle);
    if (!write_reg(bench, die, MH_REG_CTRL, ctrl | MH_CTRL_RETRAIN_MASK)) return false;
  } else if (restart) {
    // Stand in for a far side that has started a new bring-up: INIT, fresh = 0, cleaned = 0
    uint8_t bytes[mh::kFlitBytes] = {};
    bytes[0] = uint8_t(7 << 3 | 6);
    uint32_t crc = mh::flit_crc(bytes);
    for (int b = 0; b < 4; b++) bytes[60 + b] = uint8_t(crc >> (8 * b));
    for (int d = 0; d < kDies; d++) {
      if (both || d == die) bench.inject_word(d, bytes);
    }
  } else {
    uint8_t bytes[mh::kFlitBytes] = {};
    bytes[0] = uint8_t(5 << 3 | 5);
    uint32_t crc = mh::flit_crc(bytes);
    for (int b = 0; b < 4; b++) bytes[60 + b] = uint8_t(crc >> (8 * b));
    bench.inject_word(die, bytes);
  }

  // Wait for INIT words from both dies, then for the link to come back
  auto retraining = [&] {
    return bench.wire[0]->init_words > inits[0] && bench.wire[1]->init_words > inits[1];
  };
  if (!bench.run_until(retraining, 3000, "INIT words from both dies after the retrain cause")) {
    return false;
  }
  printf("  INIT words from both dies by link cycle %llu\n", (unsigned long long)bench.link_cycle());
  auto back = [&] { return !bench.wire[0]->bringing_up && !bench.wire[1]->bringing_up; };
  if (!bench.run_until(back, 5000, "both dies to leave bring-up")) return false;
  printf("  link back at link cycle %llu, %llu link cycles after the cause\n",
         (unsigned long long)bench.link_cycle(),
         (unsigned long long)(bench.link_cycle() - cause_cycle));
  uint64_t settled[kDies] = {bench.init_restarts[0], bench.init_restarts[1]};

  // Keep traffic going, then drain
  if (!bench.run_cycles(uint64_t(cf.number("cycles", 4000)))) return false;
  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000))) || !credits_home(bench)) return false;
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      const mh::ChannelModel &m = bench.model[d][ch];
      if (m.lost() != 0 || m.delivered() != m.accepted()) {
        bench.fail(die_text(d) + " " + kChannelName[ch] + ": " + std::to_string(m.accepted()) +
                   " sent, " + std::to_string(m.delivered()) + " delivered, " +
                   std::to_string(m.lost()) + " lost");
        return false;
      }
    }
  }

  // Expect both dies active and the retrain counted where it was caused
  for (int d = 0; d < kDies; d++) {
    uint32_t status = 0;
    if (!read_reg(bench, d, MH_REG_STATUS, status)) return false;
    uint32_t state = (status & MH_STATUS_LINK_STATE_MASK) >> MH_STATUS_LINK_STATE_SHIFT;
    if (!expect_value(bench, d, "STATUS.LINK_STATE", state, MH_LINK_ACTIVE)) return false;
  }
  // Expect one retrain on each die, the far one retraining on the link drop or the INIT restart
  for (int d = 0; d < kDies; d++) {
    uint32_t retrains = 0;
    if (!read_counter(bench, d, MH_REG_CNT_RETRAIN, "retrains", retrains) ||
        !expect_value(bench, d, "retrain counter", retrains, 1)) {
      return false;
    }
  }

  // Expect an INIT restart of both dies without a link-enable drop, and none once they are back
  if (restart) {
    for (int d = 0; d < kDies; d++) {
      uint64_t later = bench.init_restarts[d] - settled[d];
      printf("  %s INIT restarts %llu, link-enable drops %llu\n", die_text(d).c_str(),
             (unsigned long long)bench.init_restarts[d], (unsigned long long)bench.link_en_falls[d]);
      if (later != 0) {
        bench.fail(die_text(d) + " restarted bring-up " + std::to_string(later) +
                   " times after both dies were active again");
        return false;
      }
      if (!expect_value(bench, d, "INIT restarts", bench.init_restarts[d], 1) ||
          !expect_value(bench, d, "link-enable drops", bench.link_en_falls[d], 0)) {
        return false;
      }
    }
  }

  // Expect the protocol error on the receiving die only, or on neither
  for (int d = 0; d < kDies; d++) {
    bool hit = !software && !restart && d == die;
    uint32_t proto = 0, errors = 0;
    if (!read_counter(bench, d, MH_REG_CNT_PROTO_ERR, "protocol errors", proto) ||
        !read_reg(bench, d, MH_REG_ERR_STATUS, errors)) {
      return false;
    }
    printf("  %s ERR_STATUS 0x%08x\n", die_text(d).c_str(), errors);
    if (!expect_value(bench, d, "protocol error counter", proto, hit ? 1 : 0) ||
        !expect_value(bench, d, "ERR_STATUS.PROTO", (errors & MH_ERR_PROTO_MASK) != 0, hit)) {
      return false;
    }
    if (hit && !expect_value(bench, d, "injected words received", bench.injected_received[d],
                             bench.wire[1 - d]->injected)) {
      return false;
    }
  }
  return registers_at_end(cf, cfg, bench);
}

// PHY link dropped during bring-up with its words in flight held and delivered after it returns
bool test_held_words(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (!cfg.phy_hold) {
    bench.fail("the case needs phy_hold = 1");
    return false;
  }
  if (!apply_traffic(cf, bench)) return false;

  // Drop the link as soon as one side is active and the other still sends INIT
  auto half = [&] { return bench.wire[0]->active_seen != bench.wire[1]->active_seen; };
  printf("  waiting for one side to go active\n");
  if (!bench.run_until(half, 5000, "one side active and the other not")) return false;
  int active = bench.wire[0]->active_seen ? 0 : 1;
  uint64_t down = uint64_t(cf.number("drop_length", 100));
  printf("  %s active at link cycle %llu, PHY link down for %llu link cycles\n",
         die_text(active).c_str(), (unsigned long long)bench.link_cycle(),
         (unsigned long long)down);
  bench.strict_nul_seq = false;
  bench.drop_link(true);
  if (!bench.run_cycles(down)) return false;
  bench.drop_link(false);

  // Wait for both dies to come back, then keep the traffic going
  uint64_t inits[kDies] = {bench.wire[0]->init_words, bench.wire[1]->init_words};
  auto retraining = [&] {
    return bench.wire[0]->init_words > inits[0] && bench.wire[1]->init_words > inits[1];
  };
  if (!bench.run_until(retraining, 3000, "INIT words from both dies after the drop")) return false;
  auto back = [&] {
    return bench.wire[0]->active_seen && bench.wire[1]->active_seen &&
           !bench.wire[0]->bringing_up && !bench.wire[1]->bringing_up;
  };
  if (!bench.run_until(back, 5000, "both dies to leave bring-up")) return false;
  printf("  link back at link cycle %llu\n", (unsigned long long)bench.link_cycle());
  uint64_t settled[kDies] = {bench.init_restarts[0], bench.init_restarts[1]};
  if (!bench.run_cycles(uint64_t(cf.number("cycles", 4000)))) return false;
  printf("  drain\n");
  if (!bench.drain(uint64_t(cf.number("drain", 20000))) || !credits_home(bench)) return false;
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      const mh::ChannelModel &m = bench.model[d][ch];
      if (m.lost() != 0 || m.delivered() != m.accepted()) {
        bench.fail(die_text(d) + " " + kChannelName[ch] + ": " + std::to_string(m.accepted()) +
                   " sent, " + std::to_string(m.delivered()) + " delivered, " +
                   std::to_string(m.lost()) + " lost");
        return false;
      }
    }
  }

  // Expect the held words delivered inside the quiet window, so they restart nothing
  uint64_t held = bench.held_received[0] + bench.held_received[1];
  uint64_t restarts = bench.init_restarts[0] + bench.init_restarts[1];
  printf("  held words delivered after the drop %llu, INIT restarts %llu\n",
         (unsigned long long)held, (unsigned long long)restarts);
  if (held == 0) {
    bench.fail("no held word was delivered after the PHY link came back");
    return false;
  }
  if (restarts != 0) {
    bench.fail("words held across the drop restarted bring-up " + std::to_string(restarts) +
               " times");
    return false;
  }

  // Expect the link to stay up once both dies are active again
  for (int d = 0; d < kDies; d++) {
    uint64_t later = bench.init_restarts[d] - settled[d];
    if (later != 0) {
      bench.fail(die_text(d) + " restarted bring-up " + std::to_string(later) +
                 " times after both dies were active again");
      return false;
    }
  }

  // Count every retrain once, with or without a link-enable drop
  for (int d = 0; d < kDies; d++) {
    uint32_t status = 0;
    if (!read_reg(bench, d, MH_REG_STATUS, status)) return false;
    uint32_t state = (status & MH_STATUS_LINK_STATE_MASK) >> MH_STATUS_LINK_STATE_SHIFT;
    if (!expect_value(bench, d, "STATUS.LINK_STATE", state, MH_LINK_ACTIVE)) return false;
    uint32_t retrains = 0;
    if (!read_counter(bench, d, MH_REG_CNT_RETRAIN, "retrains", retrains)) return false;
    printf("  %s link-enable drops %llu, INIT restarts %llu\n", die_text(d).c_str(),
           (unsigned long long)bench.link_en_falls[d], (unsigned long long)bench.init_restarts[d]);
    if (!expect_value(bench, d, "link-enable drops", bench.link_en_falls[d], 1) ||
        !expect_value(bench, d, "retrain counter", retrains,
                      bench.link_en_falls[d] + bench.init_restarts[d])) {
      return false;
    }
    uint32_t crc_errors = 0;
    if (!expect_zero(bench, d, {{MH_REG_CNT_PROTO_ERR, "protocol errors"}}) ||
        !read_counter(bench, d, MH_REG_CNT_CRC_ERR, "CRC errors", crc_errors) ||
        !expect_value(bench, d, "CRC error counter", crc_errors, bench.crc_bad_received[d])) {
      return false;
    }
  }
  return registers_at_end(cf, cfg, bench);
}

// Sweep die A's replay timeout across the NAK round trip, so that one NAK meets the timeout
bool test_nak_timeout(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (!bring_up(bench)) return false;
  bench.strict_nul_seq = false;
  TxPort &port = bench.tx[0][mh::kChMsg];
  port.cfg.rate = 1.0;
  port.cfg.len_min = 0;
  port.cfg.len_max = 0;

  struct Counts {
    uint32_t replay = 0, nak = 0, timeout = 0;
  };
  auto read_counts = [&](Counts &c) {
    return read_reg(bench, 0, MH_REG_CNT_REPLAY, c.replay) &&
           read_reg(bench, 0, MH_REG_CNT_NAK_RCVD, c.nak) &&
           read_reg(bench, 0, MH_REG_CNT_TIMEOUT, c.timeout);
  };

  // Send one message from die A, corrupt its flit and wait for the link to go quiet
  auto episode = [&](uint32_t timeout, Counts &delta, uint64_t &round_trip) {
    Counts before, after;
    if (!write_reg(bench, 0, MH_REG_REPLAY_TIMEOUT, timeout) || !read_counts(before)) return false;
    bench.aim_at_new_flit(0);
    port.cfg.limit = port.count + 1;
    port.cfg.enabled = true;
    if (!bench.run_until([&] { return bench.aims_left() == 0; }, 2000, "the message flit")) {
      return false;
    }
    uint64_t naks = bench.nak_received[0];
    if (!bench.drain(4000) || !bench.run_cycles(300) || !read_counts(after)) return false;
    if (bench.nak_received[0] != naks + 1) {
      bench.fail("die A received " + std::to_string(bench.nak_received[0] - naks) +
                 " NAK words for one corrupted flit");
      return false;
    }
    delta.replay = after.replay - before.replay;
    delta.nak = after.nak - before.nak;
    delta.timeout = after.timeout - before.timeout;
    round_trip = bench.nak_cycle[0] - bench.aimed_cycle[0];
    printf("  REPLAY_TIMEOUT %u: NAK at link cycle %llu, %llu link cycles after the flit, REPLAY +%u, "
           "NAK_RCVD +%u, TIMEOUT +%u\n",
           timeout, (unsigned long long)bench.nak_cycle[0], (unsigned long long)round_trip,
           delta.replay, delta.nak, delta.timeout);
    return true;
  };

  // Measure the round trip with a timeout far beyond it
  Counts delta;
  uint64_t round_trip = 0;
  if (!episode(1000, delta, round_trip)) return false;
  if (delta.replay != 1 || delta.nak != 1 || delta.timeout != 0) {
    bench.fail("a NAK alone did not give one replay and no timeout");
    return false;
  }

  // Every timeout starts a replay and so does the NAK, unless the two meet in one cycle, where
  // the single replay counts as the NAK's. A timeout shorter than the round trip can also fire
  // again after the NAK's replay.
  int span = int(cf.number("sweep", 6));
  int early = 0, late = 0;
  int last_early = -1, first_late = -1;
  std::vector<std::string> wrong;
  for (int timeout = int(round_trip) - span; timeout <= int(round_trip) + span; timeout++) {
    uint64_t again = 0;
    if (!episode(uint32_t(timeout), delta, again)) return false;
    if (again != round_trip) {
      bench.fail("NAK round trip changed from " + std::to_string(round_trip) + " to " +
                 std::to_string(again));
      return false;
    }
    if (delta.nak == 1 && delta.replay == delta.timeout + 1 && delta.timeout > 0) {
      early++;
      last_early = timeout;
    } else if (delta.nak == 1 && delta.replay == 1 && delta.timeout == 0) {
      late++;
      if (first_late < 0) first_late = timeout;
    } else {
      wrong.push_back("REPLAY_TIMEOUT " + std::to_string(timeout) + " gave REPLAY +" +
                      std::to_string(delta.replay) + ", NAK_RCVD +" + std::to_string(delta.nak) +
                      ", TIMEOUT +" + std::to_string(delta.timeout));
    }
  }
  printf("  %d timeouts before the NAK, %d at or after it, %zu other outcomes\n", early, late,
         wrong.size());

  // Expect the sweep to cross the NAK's cycle, with every outcome one that the rules allow
  if (!wrong.empty()) {
    bench.fail(std::to_string(wrong.size()) + " outcomes that no ordering of NAK and timeout "
               "gives, first: " + wrong.front());
    return false;
  }
  if (early == 0 || late == 0 || last_early > first_late) {
    bench.fail("the sweep did not cross the cycle of the NAK");
    return false;
  }
  return registers_at_end(cf, cfg, bench);
}

// Expect the die's transmit queue and fabric-side receive buffer full on both channels. With
// every remote credit spent, the queued messages are those accepted and not yet on the wire, and
// the far die's messages on the wire and not delivered fill the receive buffer and then the
// fabric-side buffer.
bool queues_full(Bench &bench, int die) {
  int far = 1 - die;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    const mh::ChannelModel &out = bench.model[die][ch];
    const mh::ChannelModel &in = bench.model[far][ch];
    size_t queued = out.accepted() - out.wired_index();
    size_t held = in.wired_index() - in.delivered_index();
    printf("  %s %s: %zu messages queued to send, %zu received and not delivered\n",
           die_text(die).c_str(), kChannelName[ch], queued, held);
    if (queued != kTxqMessages || held != kRxCredits + kRxoMessages) {
      bench.fail(die_text(die) + " " + kChannelName[ch] + " queues are not full: " +
                 std::to_string(queued) + " queued, expected " + std::to_string(kTxqMessages) +
                 ", " + std::to_string(held) + " held, expected " +
                 std::to_string(kRxCredits + kRxoMessages));
      return false;
    }
  }
  return true;
}

// Check the fabric ports in the first cycle after the reset, for the domain that was reset
bool check_offer(Bench &bench, int die, Domain domain) {
  const PortOffer &o = bench.offers[die];
  for (int ch = 0; ch < mh::kChannels; ch++) {
    printf("  %s %s at t=%s: transmit valid %d accepted %d, receive ready %d valid %d taken %d\n",
           die_text(die).c_str(), kChannelName[ch], o.time.str().c_str(), int(o.tx_valid[ch]),
           int(o.tx_fire[ch]), int(o.rx_ready[ch]), int(o.rx_valid[ch]), int(o.rx_fire[ch]));
    std::string where = die_text(die) + " " + kChannelName[ch] + " port in the first cycle after "
                        "the " + kDomainName[domain] + " reset: ";
    if (!o.tx_valid[ch] || !o.rx_ready[ch]) {
      bench.fail(where + "the bench offered no transfer");
      return false;
    }

    // The crossings restart with a priming lap, so the transmit port cannot accept yet
    if (domain != kApb && o.tx_fire[ch]) {
      bench.violation(where + "accepted before the crossings restarted");
    }

    // The fabric-side receive buffer is lost with the fabric reset and kept otherwise
    bool expect_valid = domain != kFabric;
    if (o.rx_valid[ch] != expect_valid) {
      bench.violation(where + (expect_valid ? "no message from the full fabric-side buffer"
                                            : "a message presented from a buffer the reset "
                                              "cleared"));
    }
  }
  return true;
}

// Reset one domain of one die alone with its transmit queue and fabric-side receive buffer full,
// then access every port in the first cycle after the reset
bool test_reset_full(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  int die = cf.get("reset_die", "a") == "a" ? 0 : 1;
  int far = 1 - die;
  std::string domain_name = cf.get("reset_domain", "link");
  if (domain_name != "link" && domain_name != "fabric" && domain_name != "apb") {
    bench.fail("unknown reset_domain " + domain_name);
    return false;
  }
  Domain domain = domain_name == "link" ? kLink : domain_name == "fabric" ? kFabric : kApb;
  uint64_t length = uint64_t(cf.number("reset_length", 40));

  // Mark the register file and run traffic
  if (!bring_up(bench)) return false;
  const uint32_t weights = 0x23;
  if (!write_reg(bench, die, MH_REG_WEIGHTS, weights)) return false;
  if (!apply_traffic(cf, bench)) {
    bench.fail("bad traffic settings in the case file");
    return false;
  }
  if (!bench.run_cycles(uint64_t(cf.number("warm_up", 1000)))) return false;

  // Stall every consumer until both dies have spent every remote credit, then let the queues fill
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) bench.rx[d][ch].cfg.blocked = true;
  }
  auto spent = [&] {
    for (int d = 0; d < kDies; d++) {
      for (int ch = 0; ch < mh::kChannels; ch++) {
        if (bench.remote_credits(d, ch) != 0) return false;
      }
    }
    return true;
  };
  printf("  consumers stalled at link cycle %llu\n", (unsigned long long)bench.link_cycle());
  if (!bench.run_until(spent, uint64_t(cf.number("wait_limit", 20000)), "every remote credit spent")) {
    return false;
  }
  if (!bench.run_cycles(uint64_t(cf.number("fill", 300)))) return false;
  if (!queues_full(bench, die)) return false;

  // Cut off an APB access with an APB reset
  if (domain == kApb) {
    bench.apb_queue(die, false, MH_REG_STATUS, 0);
    if (!bench.run_until([&] { return bench.apb_busy(die); }, 100, "an APB access in progress")) {
      return false;
    }
  }

  // Allow exactly the losses of the reset, from the full state
  std::array<size_t, mh::kChannels> lose_out{}, lose_in{};
  std::string event = die_text(die) + " " + domain_name + " reset";
  for (int ch = 0; ch < mh::kChannels; ch++) {
    mh::ChannelModel &out = bench.model[die][ch];
    mh::ChannelModel &in = bench.model[far][ch];
    if (domain == kLink) {
      // The transmit queue, and the receive buffer behind the kept fabric-side buffer
      lose_out[ch] = out.accepted() - out.wired_index();
      out.open_loss(event, out.wired_index(), lose_out[ch]);
      lose_in[ch] = in.wired_index() - in.delivered_index() - kRxoMessages;
      in.open_loss(event, in.delivered_index() + kRxoMessages, lose_in[ch]);
      in.cap_loss_limit(in.wired_index());
    } else if (domain == kFabric) {
      // The fabric-side receive buffer. The transmit crossing is empty, because the full queue
      // left the port no credit.
      lose_in[ch] = kRxoMessages;
      in.open_loss(event, in.delivered_index(), lose_in[ch]);
      in.cap_loss_limit(in.delivered_index() + kRxoMessages);
    }
  }

  // Reset, offering on every port through the first cycle after it
  uint64_t inits[kDies] = {bench.wire[0]->init_words, bench.wire[1]->init_words};
  bench.offer_after_reset(die, domain);
  uint64_t held_before = bench.held_offers[die];
  size_t first_read = bench.apb_results[die].size();
  bench.reset(die, domain, length);
  if (domain == kApb) {
    first_read++;
    bench.apb_queue(die, false, MH_REG_ID, 0);
  }
  uint64_t release = bench.link_cycle() + length;
  auto ended = [&] {
    bool link_logic_out = domain != kLink || bench.link_cycle() >= bench.link_logic_released(die);
    return bench.link_cycle() >= release && !bench.in_reset(die, domain) && link_logic_out;
  };
  if (!bench.run_until(ended, length + 100, "the end of the reset")) return false;

  // Read the registers from the first APB cycle after the reset. A short link reset request
  // ends before the link logic has left reset, so the read waits for the latest it may leave.
  if (domain != kApb) {
    first_read = bench.apb_results[die].size();
    bench.apb_queue(die, false, MH_REG_ID, 0);
  }
  if (!first_apb_read(bench, die, first_read)) return false;
  if (domain == kApb && !bench.apb_results[die][first_read - 1].aborted) {
    bench.fail("the APB access meant to be in progress at the reset was not cut off");
    return false;
  }

  // Check the ports in their first cycle
  if (!bench.run_until([&] { return bench.offers[die].seen; }, 4000,
                       "the first fabric cycle after the reset")) {
    return false;
  }
  if (!check_offer(bench, die, domain)) return false;
  if (domain == kLink) {
    uint64_t held = bench.held_offers[die] - held_before;
    printf("  %s fabric cycles with both transmit ports offered while closed: %llu\n",
           die_text(die).c_str(), (unsigned long long)held);
    if (held == 0) {
      bench.fail("no transfer was offered while the ports were closed by the link reset");
      return false;
    }
  }
  uint32_t value = 0;
  uint32_t expected_weights = domain == kLink ? MH_WEIGHTS_RESET : weights;
  if (!read_reg(bench, die, MH_REG_WEIGHTS, value) ||
      !expect_value(bench, die, "WEIGHTS after the reset", value, expected_weights)) {
    return false;
  }

  // Release the consumers and expect every port of the die to move again
  size_t moved[2][mh::kChannels];
  for (int ch = 0; ch < mh::kChannels; ch++) {
    moved[0][ch] = bench.tx[die][ch].accepted;
    moved[1][ch] = bench.rx[die][ch].delivered;
  }
  if (!bench.run_cycles(uint64_t(cf.number("stall_after", 300)))) return false;
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) bench.rx[d][ch].cfg.blocked = false;
  }
  if (!bench.run_cycles(uint64_t(cf.number("resume", 3000)))) return false;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    if (bench.tx[die][ch].accepted == moved[0][ch] || bench.rx[die][ch].delivered == moved[1][ch]) {
      bench.fail(die_text(die) + " " + kChannelName[ch] + " port did not move after the reset");
      return false;
    }
  }
  printf("  drain\n");
  if (!bench.drain(20000) || !settle_losses(bench)) return false;

  // Expect exactly the losses the reset allows
  for (int ch = 0; ch < mh::kChannels; ch++) {
    size_t lost_out = bench.model[die][ch].lost();
    size_t lost_in = bench.model[far][ch].lost();
    printf("  %s: %zu of %s's messages lost (expected %zu), %zu of %s's lost (expected %zu)\n",
           kChannelName[ch], lost_out, die_text(die).c_str(), lose_out[ch], lost_in,
           die_text(far).c_str(), lose_in[ch]);
    if (lost_out != lose_out[ch] || lost_in != lose_in[ch]) {
      bench.fail(std::string(kChannelName[ch]) + " lost messages differ from what the " +
                 domain_name + " reset must lose");
      return false;
    }
  }
  if (!credits_home(bench)) return false;
  for (int d = 0; d < kDies; d++) {
    if (domain != kLink && bench.wire[d]->init_words != inits[d]) {
      bench.fail(die_text(d) + " sent INIT after a " + domain_name +
                 " reset, which must keep the link up");
      return false;
    }
    if (!expect_zero(bench, d,
                     {{MH_REG_CNT_CRC_ERR, "CRC errors"},
                      {MH_REG_CNT_PROTO_ERR, "protocol errors"},
                      {MH_REG_CNT_SYNC_ERR, "sync errors"}})) {
      return false;
    }
  }
  return registers_at_end(cf, cfg, bench);
}

}  // namespace tb
