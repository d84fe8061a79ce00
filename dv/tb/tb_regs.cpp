// Register access for the top-level tests

#include "tb_regs.h"

#include <cstdio>

#include "Vmh_d2d___024root.h"
#include "mh_d2d_regs.h"
#include "tb_case.h"

namespace tb {

namespace {

std::string hex(uint32_t v) {
  char text[16];
  snprintf(text, sizeof text, "0x%08x", v);
  return text;
}

std::string die_name(int die) { return die == 0 ? "die A" : "die B"; }

// Acknowledge toggle of the link-domain register file, which flips at the edge that
// performs an access
bool ack_toggle(const Bench &bench, int die) {
  return bench.dut(die).rootp->mh_d2d__DOT__u_regs__DOT__u_file__DOT__ack_toggle_r;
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

bool check_counters(Bench &bench, bool error_free) {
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

    // Expect no error on a clean link
    if (!error_free) continue;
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
  if (msg != uint32_t(mh::kRxCredits) || str != uint32_t(mh::kRxCredits)) {
    bench.fail(die_name(die) + " remote credits " + std::to_string(msg) + " and " +
               std::to_string(str) + " when idle, expected RX_CREDITS on both");
    return false;
  }
  return true;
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
  (void)cfg;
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

  if (failed_accesses > 0) {
    bench.fail(std::to_string(failed_accesses) +
               " writes ended without PSLVERR although the register file had not performed "
               "them before the link reset request");
    return false;
  }
  return true;
}

}  // namespace tb
