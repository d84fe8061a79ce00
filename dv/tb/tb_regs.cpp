// Register access for the top-level tests

#include "tb_regs.h"

#include <cstdio>

#include "mh_d2d_regs.h"

namespace tb {

namespace {

std::string hex(uint32_t v) {
  char text[16];
  snprintf(text, sizeof text, "0x%08x", v);
  return text;
}

std::string die_name(int die) { return die == 0 ? "die A" : "die B"; }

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

}  // namespace tb
