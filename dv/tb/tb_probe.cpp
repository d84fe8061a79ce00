// Latency probe against the harness measurement

#include <cstdio>
#include <string>

#include "mh_d2d_regs.h"
#include "tb_case.h"
#include "tb_regs.h"

namespace tb {

namespace {

std::string marker_name(int sender, int ch, int repeat) {
  return std::string("die ") + kDieName[sender] + " to " + kDieName[1 - sender] + " " +
         kChannelName[ch] + " marker " + std::to_string(repeat + 1);
}

// Send exactly one message of a given class and wait for its delivery, noting the link edge
// that put its first beat on the wire
bool send_one(Bench &bench, int sender, int ch, int message_class, size_t &sample,
              uint64_t &first_beat_edge) {
  TxPort &port = bench.tx[sender][ch];
  port.cfg.enabled = true;
  port.cfg.rate = 1.0;
  port.cfg.phase_period = 0;
  port.cfg.force_class = message_class;
  port.cfg.limit = port.count + 1;
  uint64_t before = bench.rx[1 - sender][ch].delivered;
  uint64_t beats = bench.wire[sender]->channel_beats[ch];
  size_t samples = bench.latencies.size();
  first_beat_edge = 0;
  auto arrived = [&] {
    if (first_beat_edge == 0 && bench.wire[sender]->channel_beats[ch] > beats) {
      first_beat_edge = bench.link_cycle();
    }
    return bench.rx[1 - sender][ch].delivered > before;
  };
  bool ok = bench.run_until(arrived, 4000, "a probe message to arrive");
  port.cfg.enabled = false;
  port.cfg.force_class = -1;
  if (!ok) return false;
  if (bench.latencies.size() != samples + 1) {
    bench.fail("expected one latency sample per probe message");
    return false;
  }
  sample = samples;
  return true;
}

// Round a time down to the probe's 1/32 link cycle
uint32_t probe_units(const Rat &time) {
  return uint32_t(time.num * int64_t(MH_PROBE_FRAC_PER_CYCLE) / time.den);
}

bool read_status(Bench &bench, int die, uint32_t &status) {
  return read_reg(bench, die, MH_REG_PROBE_STATUS, status);
}

// Send class 0 messages on the message channel both ways, one at a time
bool send_class_zero(Bench &bench, int rounds) {
  for (int r = 0; r < rounds; r++) {
    for (int sender = 0; sender < kDies; sender++) {
      size_t sample = 0;
      uint64_t first_beat_edge = 0;
      if (!send_one(bench, sender, mh::kChMsg, 0, sample, first_beat_edge)) return false;
    }
  }
  return bench.run_cycles(40);
}

// Expect PROBE_STATUS, PROBE_TX and PROBE_RX to read 0 on both dies
bool expect_idle(Bench &bench, const std::string &when) {
  for (int die = 0; die < kDies; die++) {
    uint32_t status = 0, half_tx = 0, half_rx = 0;
    if (!read_status(bench, die, status) || !read_reg(bench, die, MH_REG_PROBE_TX, half_tx) ||
        !read_reg(bench, die, MH_REG_PROBE_RX, half_rx)) {
      return false;
    }
    printf("    die %s: PROBE_STATUS %u, PROBE_TX %u, PROBE_RX %u\n", kDieName[die], status, half_tx,
           half_rx);
    if (status != 0 || half_tx != 0 || half_rx != 0) {
      bench.fail(std::string("die ") + kDieName[die] + " probe measured a message without an arm " +
                 when + " (PROBE_STATUS " + std::to_string(status) + ", PROBE_TX " +
                 std::to_string(half_tx) + ", PROBE_RX " + std::to_string(half_rx) + ")");
      return false;
    }
  }
  return true;
}

}  // namespace

// Send class 0 messages on the message channel both ways without an arm, after power-up and
// after a link reset of both dies, and expect both probes idle. Then arm for the same channel
// and class and expect the next such message measured.
bool test_probe_unarmed(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  (void)cfg;
  int rounds = int(cf.number("repeats", 2));
  uint64_t length = uint64_t(cf.number("reset_length", 40));
  if (!bring_up(bench)) return false;

  // Send without an arm after power-up
  printf("  class 0 messages both ways without an arm after power-up\n");
  if (!send_class_zero(bench, rounds) || !expect_idle(bench, "after power-up")) return false;

  // Reset the link domain of both dies and wait for the link and its credits
  printf("  link reset of both dies for %llu link cycles\n", (unsigned long long)length);
  bench.reset(0, kLink, length);
  bench.reset(1, kLink, length);
  auto held = [&] { return bench.in_reset(0, kLink) && bench.in_reset(1, kLink); };
  auto released = [&] { return !bench.in_reset(0, kLink) && !bench.in_reset(1, kLink); };
  auto active = [&] { return bench.link_active() && bench.credits_ready(); };
  if (!bench.run_until(held, 10, "the link resets") ||
      !bench.run_until(released, length + 100, "the link reset release") ||
      !bench.run_until(active, 5000, "the link and its credits after the resets")) {
    return false;
  }

  // Send without an arm after the link reset
  printf("  class 0 messages both ways without an arm after the link reset\n");
  if (!send_class_zero(bench, rounds) || !expect_idle(bench, "after a link reset")) return false;

  // Arm both dies for class 0 on the message channel and expect the next message measured
  printf("  armed for class 0 on the message channel\n");
  uint32_t ctrl = MH_PROBE_ARM_MASK | (uint32_t(mh::kChMsg) << MH_PROBE_CHANNEL_SHIFT);
  if (!write_reg(bench, 0, MH_REG_PROBE_CTRL, ctrl) ||
      !write_reg(bench, 1, MH_REG_PROBE_CTRL, ctrl)) {
    return false;
  }
  size_t sample = 0;
  uint64_t first_beat_edge = 0;
  if (!send_one(bench, 0, mh::kChMsg, 0, sample, first_beat_edge)) return false;
  uint32_t tx_status = 0, rx_status = 0;
  bool done = false;
  for (int poll = 0; poll < 20 && !done; poll++) {
    if (!read_status(bench, 0, tx_status) || !read_status(bench, 1, rx_status)) return false;
    done = (tx_status & MH_PROBE_TX_DONE_MASK) && (rx_status & MH_PROBE_RX_DONE_MASK);
  }
  printf("    PROBE_STATUS %u on die A, %u on die B\n", tx_status, rx_status);
  if (!done) {
    bench.fail("done bits never rose after the arm (PROBE_STATUS " + std::to_string(tx_status) +
               " on the sender, " + std::to_string(rx_status) + " on the receiver)");
    return false;
  }
  printf("  drain\n");
  return bench.drain(2000);
}

// Arm the probe on both dies, send one marker and compare the halves with the harness
bool test_probe(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  if (!bring_up(bench)) return false;
  if (!bench.run_cycles(uint64_t(cfg.delay) + 8) || !apply_traffic(cf, bench)) return false;
  bench.stop_traffic();

  int repeats = int(cf.number("repeats", 3));
  int senders = int(cf.number("probe_senders", 1));
  uint64_t gap = uint64_t(cf.number("gap", 40));
  int markers = 0;
  Rat worst_low(0);

  for (int sender = 0; sender < senders; sender++) {
    int receiver = 1 - sender;
    for (int ch = 0; ch < mh::kChannels; ch++) {
      for (int r = 0; r < repeats; r++) {
        std::string what = marker_name(sender, ch, r);
        int marker_class = int(bench.rng() % 8);
        int other_class = (marker_class + 1 + int(bench.rng() % 7)) % 8;

        // Arm both dies
        uint32_t ctrl = MH_PROBE_ARM_MASK | (uint32_t(ch) << MH_PROBE_CHANNEL_SHIFT) |
                        (uint32_t(marker_class) << MH_PROBE_CLASS_SHIFT);
        printf("  %s: class %d, decoy class %d\n", what.c_str(), marker_class, other_class);
        if (!write_reg(bench, sender, MH_REG_PROBE_CTRL, ctrl) ||
            !write_reg(bench, receiver, MH_REG_PROBE_CTRL, ctrl)) {
          return false;
        }

        // Expect clear done bits after arming
        uint32_t tx_status = 0, rx_status = 0;
        if (!read_status(bench, sender, tx_status) || !read_status(bench, receiver, rx_status)) {
          return false;
        }
        if ((tx_status & MH_PROBE_TX_DONE_MASK) || (rx_status & MH_PROBE_RX_DONE_MASK)) {
          bench.fail(what + ": a done bit is set right after ARM");
          return false;
        }

        // Send a message of another class and expect no done bit
        size_t sample = 0;
        uint64_t first_beat_edge = 0;
        if (!send_one(bench, sender, ch, other_class, sample, first_beat_edge) ||
            !bench.run_cycles(gap)) {
          return false;
        }
        if (!read_status(bench, sender, tx_status) || !read_status(bench, receiver, rx_status)) {
          return false;
        }
        if ((tx_status & MH_PROBE_TX_DONE_MASK) || (rx_status & MH_PROBE_RX_DONE_MASK)) {
          bench.fail(what + ": a message of class " + std::to_string(other_class) +
                     " set a done bit of a probe armed for class " +
                     std::to_string(marker_class));
          return false;
        }

        // Send the marker
        if (!send_one(bench, sender, ch, marker_class, sample, first_beat_edge)) return false;
        const LatencySample &seen = bench.latencies[sample];

        // Wait for both done bits, which may lag their events by 8 link cycles
        bool done = false;
        for (int poll = 0; poll < 20 && !done; poll++) {
          if (!read_status(bench, sender, tx_status) ||
              !read_status(bench, receiver, rx_status)) {
            return false;
          }
          done = (tx_status & MH_PROBE_TX_DONE_MASK) && (rx_status & MH_PROBE_RX_DONE_MASK);
        }
        if (!done) {
          bench.fail(what + ": done bits never rose (PROBE_STATUS " + std::to_string(tx_status) +
                     " on the sender, " + std::to_string(rx_status) + " on the receiver)");
          return false;
        }

        // Read the halves and compare their sum with the harness latency
        uint32_t half_tx = 0, half_rx = 0;
        if (!read_reg(bench, sender, MH_REG_PROBE_TX, half_tx) ||
            !read_reg(bench, receiver, MH_REG_PROBE_RX, half_rx)) {
          return false;
        }
        half_tx &= MH_PROBE_TIME_MASK;
        half_rx &= MH_PROBE_TIME_MASK;
        Rat sum(int64_t(half_tx) + int64_t(half_rx), MH_PROBE_FRAC_PER_CYCLE);
        Rat low = seen.latency - Rat(60, 992);
        printf("    PROBE_TX %s + PROBE_RX %s = %s T, harness %s T (accepted at t=%s)\n",
               Rat(half_tx, MH_PROBE_FRAC_PER_CYCLE).str().c_str(),
               Rat(half_rx, MH_PROBE_FRAC_PER_CYCLE).str().c_str(), sum.str().c_str(),
               seen.latency.str().c_str(), seen.accept.str().c_str());
        if (sum < low || seen.latency < sum) {
          bench.fail(what + " at link cycle " + std::to_string(bench.link_cycle()) +
                     ": probe sum " + sum.str() + " T is outside [" + low.str() + ", " +
                     seen.latency.str() + "] for a harness latency of " + seen.latency.str() +
                     " T");
          return false;
        }

        // Expect each half from the link edge that sent the first beat, and the PHY delay later
        Rat sent_edge = Rat(int64_t(first_beat_edge));
        Rat arrived_edge = Rat(int64_t(first_beat_edge) + cfg.delay);
        uint32_t want_tx = probe_units(sent_edge - seen.accept);
        uint32_t want_rx = probe_units(seen.visible - arrived_edge);
        if (first_beat_edge == 0 || half_tx != want_tx || half_rx != want_rx) {
          bench.fail(what + ": PROBE_TX " + std::to_string(half_tx) + " and PROBE_RX " +
                     std::to_string(half_rx) + ", expected " + std::to_string(want_tx) + " and " +
                     std::to_string(want_rx) + " in 1/32 link cycle for a first beat sent at link "
                     "edge " + std::to_string(first_beat_edge));
          return false;
        }
        if (worst_low < seen.latency - sum) worst_low = seen.latency - sum;
        markers++;
        if (!bench.run_cycles(gap)) return false;
      }
    }
  }

  printf("  %d markers, largest shortfall of the probe sum %s T\n", markers,
         worst_low.str().c_str());
  if (markers == 0) {
    bench.fail("no marker was measured");
    return false;
  }
  printf("  drain\n");
  return bench.drain(2000);
}

// Park a decoy message in die B's message output register with the port blocked, send the
// marker behind it, and release the port after decoy_stall link cycles more. The marker
// becomes valid on the port only once the decoy leaves, which PROBE_RX must include.
bool test_probe_stall(const CaseFile &cf, const BenchConfig &cfg, Bench &bench) {
  const int sender = 0;
  const int receiver = 1;
  const int ch = mh::kChMsg;
  const int marker_class = 3;
  const int decoy_class = 5;
  uint64_t stall = uint64_t(cf.number("decoy_stall", 0));
  (void)cfg;
  if (!bring_up(bench) || !bench.run_cycles(50)) return false;

  // Arm both dies and park the decoy
  TxPort &port = bench.tx[sender][ch];
  RxPort &sink = bench.rx[receiver][ch];
  uint32_t ctrl = MH_PROBE_ARM_MASK | (uint32_t(ch) << MH_PROBE_CHANNEL_SHIFT) |
                  (uint32_t(marker_class) << MH_PROBE_CLASS_SHIFT);
  sink.cfg.blocked = true;
  if (!write_reg(bench, sender, MH_REG_PROBE_CTRL, ctrl) ||
      !write_reg(bench, receiver, MH_REG_PROBE_CTRL, ctrl)) {
    return false;
  }
  port.cfg.len_min = 0;
  port.cfg.len_max = 0;
  port.cfg.rate = 1.0;
  port.cfg.phase_period = 0;
  port.cfg.force_class = decoy_class;
  port.cfg.limit = port.count + 1;
  port.cfg.enabled = true;
  if (!bench.run_cycles(200)) return false;

  // Queue the marker behind it, then release the port
  printf("  marker queued behind the decoy, port released after %llu link cycles more\n",
         (unsigned long long)stall);
  port.cfg.force_class = marker_class;
  port.cfg.limit = port.count + 1;
  if (!bench.run_cycles(100 + stall)) return false;
  port.cfg.enabled = false;
  port.cfg.force_class = -1;
  sink.cfg.blocked = false;
  size_t before = bench.latencies.size();
  if (!bench.run_until([&] { return sink.delivered >= 2; }, 2000, "decoy and marker")) {
    return false;
  }

  // Find the marker's harness latency, the last sample on the blocked port
  const LatencySample *seen = nullptr;
  for (size_t i = before; i < bench.latencies.size(); i++) {
    const LatencySample &l = bench.latencies[i];
    if (l.die == receiver && l.channel == ch) seen = &l;
  }
  if (seen == nullptr) {
    bench.fail("no latency sample for the marker");
    return false;
  }

  // Wait for both done bits, which may lag their events by 8 link cycles
  uint32_t tx_status = 0, rx_status = 0;
  bool done = false;
  for (int poll = 0; poll < 20 && !done; poll++) {
    if (!read_reg(bench, sender, MH_REG_PROBE_STATUS, tx_status) ||
        !read_reg(bench, receiver, MH_REG_PROBE_STATUS, rx_status)) {
      return false;
    }
    done = (tx_status & MH_PROBE_TX_DONE_MASK) && (rx_status & MH_PROBE_RX_DONE_MASK);
  }
  if (!done) {
    bench.fail("done bits never rose (PROBE_STATUS " + std::to_string(tx_status) +
               " on the sender, " + std::to_string(rx_status) + " on the receiver)");
    return false;
  }

  // Compare the sum of the halves with the harness latency
  uint32_t half_tx = 0, half_rx = 0;
  if (!read_reg(bench, sender, MH_REG_PROBE_TX, half_tx) ||
      !read_reg(bench, receiver, MH_REG_PROBE_RX, half_rx)) {
    return false;
  }
  half_tx &= MH_PROBE_TIME_MASK;
  half_rx &= MH_PROBE_TIME_MASK;
  Rat sum(int64_t(half_tx) + int64_t(half_rx), MH_PROBE_FRAC_PER_CYCLE);
  Rat low = seen->latency - Rat(60, 992);
  printf("  PROBE_TX %s + PROBE_RX %s = %s T, harness %s T\n",
         Rat(half_tx, MH_PROBE_FRAC_PER_CYCLE).str().c_str(),
         Rat(half_rx, MH_PROBE_FRAC_PER_CYCLE).str().c_str(), sum.str().c_str(),
         seen->latency.str().c_str());
  if (sum < low || seen->latency < sum) {
    bench.fail("probe sum " + sum.str() + " T is outside [" + low.str() + ", " +
               seen->latency.str() + "] for a marker that waited behind the decoy");
    return false;
  }
  printf("  drain\n");
  return bench.drain(2000);
}

}  // namespace tb
