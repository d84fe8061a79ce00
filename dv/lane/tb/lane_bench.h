// Two-controller testbench for mh_lane_repair

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vmh_lane_repair.h"
#include "lane_model.h"
#include "lane_phy.h"
#include "verilated.h"

#ifndef LANE_SPARES
#define LANE_SPARES 2
#endif

namespace lane {

constexpr int kSides = 2;
constexpr int kSpares = LANE_SPARES;
constexpr int kLanes = kLogicalLanes + kSpares;
constexpr uint32_t kAllLanes = (1u << kLanes) - 1;
constexpr uint64_t kNever = UINT64_MAX / 2;

extern const char *const kSideName[kSides];

// Register offsets
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegCtrl = 0x004,
  kRegLaneDisable = 0x008,
  kRegTestFrames = 0x00C,
  kRegErrLimit = 0x010,
  kRegTrainTimeout = 0x014,
  kRegIrqEnable = 0x018,
  kRegIrqStatus = 0x01C,
  kRegStatus = 0x020,
  kRegRxMask = 0x024,
  kRegTxMask = 0x028,
  kRegLatency = 0x02C,
  kRegLanes = 0x030,
  kRegCntAttempts = 0x040,
  kRegCntFailed = 0x044,
  kRegCntTimeout = 0x048,
  kRegCntEndLinkEn = 0x04C,
  kRegCntEndLane = 0x050,
  kRegCntEndRetrain = 0x054,
  kRegCntLanesBad = 0x058,
  kRegLaneStatus = 0x100
};

// Configuration the bench believes each controller holds
struct SideRegs {
  uint32_t lane_disable = 0;
  int test_frames = kTestFramesDefault;
  int err_limit = kErrLimitDefault;
  int train_timeout = kTrainTimeoutDefault;
  uint32_t irq_enable = 0;
};

// A configuration write performed by the register file in a cycle W of [first, last]
struct ConfigWrite {
  uint32_t addr = 0;
  uint32_t value = 0;
  uint64_t first = 0;
  uint64_t last = 0;
};

struct BenchConfig {
  std::string name;
  uint64_t seed = 1;
  uint64_t watchdog = 200000;
  PhyConfig phy[kSides];
  int apb_period[kSides] = {290, 370};
  int apb_offset[kSides] = {37, 51};
  int raise_min = 1;
  int raise_max = 6;
  int max_attempts = 40;
  int trace_every = 0;
  bool no_assert = false;
};

// One APB access, finished by its callback
struct ApbRequest {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  std::function<void(uint32_t, bool)> done;
};

// A word of one link layer, followed to the far receiver
struct SentWord {
  uint64_t cycle = 0;
  uint32_t data[16] = {};
  int state = 0;
};

// The record of one frame a transmitter sent, and whether the PHY spoiled its info words
struct SentFrame {
  uint64_t marker = 0;
  int flags = 0;
  uint32_t rx_mask = 0;
  uint32_t tx_mask = 0;
  bool spoiled = false;
};

// What the bench follows of one controller's current attempt
struct AttemptTrack {
  bool on = false;
  uint64_t number = 0;
  uint64_t start = 0;
  uint64_t lock_start = kNever;
  uint64_t end = 0;
  bool rx_done = false;
  uint64_t rx_done_cycle = 0;
  uint32_t rx_mask = 0;
  bool tx_mapped = false;
  uint32_t tx_mask = 0;
  bool ready_sent = false;
  bool link_up = false;
  uint64_t link_up_cycle = 0;
  bool tx_data = false;
  uint64_t sod_cycle = 0;
  bool rx_data = false;
  uint64_t rx_data_cycle = 0;
  int latency = -1;
  Prediction prediction;
  bool predicted = false;
  uint32_t lanes_fell = 0;
  uint32_t ok_seen = 0;
  uint64_t sod_base = 0;
  int sod_spoiled = 0;
  int timeout = kTrainTimeoutDefault;
  int test_frames = kTestFramesDefault;
  int err_limit_low = kErrLimitDefault;
  int err_limit_high = kErrLimitDefault;
};

class Bench {
 public:
  Bench(const BenchConfig &cfg, VerilatedContext *ctx);
  ~Bench();

  // Simulation control
  void cycle();
  bool run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what);
  void fail(const std::string &what);
  bool failed() const { return failed_; }
  uint64_t now() const { return cycle_; }
  void note(const char *format, ...);
  void cover(const std::string &name);

  // Link layer
  void set_link_en(int side, bool on);
  bool link_en(int side) const { return link_en_[side]; }
  void drop_tx_valid(int side) { drop_valid_[side] = true; }
  bool link_up(int side) const { return dut_[side]->o_link_up; }
  bool rx_valid(int side) const { return dut_[side]->o_rx_valid; }
  bool irq(int side) const { return dut_[side]->o_irq; }
  uint64_t irq_changed(int side) const { return irq_changed_[side]; }
  uint64_t irq_changes(int side) const { return irq_changes_[side]; }
  uint32_t tx_en(int side) const { return tx_en_[side]; }
  uint32_t rx_ok(int side) const { return rx_ok_[side]; }
  bool both_in_data() const;

  // Registers
  void apb_post(int side, const ApbRequest &request);
  bool access(int side, bool write, uint32_t addr, uint32_t wdata, uint8_t strb, uint32_t &rdata,
              bool &slverr, uint64_t limit = 4000);
  bool read(int side, uint32_t addr, uint32_t &value);
  bool write(int side, uint32_t addr, uint32_t value);
  bool write_refused(int side, uint32_t addr, uint32_t value);
  bool apb_idle(int side) const { return apb_[side].queue.empty() && apb_[side].phase == 0; }
  bool apb_waiting(int side) const { return apb_[side].phase == 2; }
  void set_apb_period(int side, int ticks) { cfg_.apb_period[side] = ticks; }
  uint64_t access_start(int side) const { return access_start_[side]; }
  uint64_t access_end(int side) const { return access_end_[side]; }
  bool retrain(int side);
  SideRegs regs[kSides];
  void config_at(int side, uint32_t addr, uint64_t first, uint64_t last, uint32_t &all,
                 uint32_t &any, uint32_t &low, uint32_t &high) const;

  // Resets
  void link_reset(int side, int cycles);
  void apb_reset(int side, int apb_cycles, const ApbRequest *first = nullptr,
                 const ApbRequest *bus = nullptr);
  void apb_reset_in_phase(int side, int phase, int apb_cycles, const ApbRequest &bus);
  bool in_link_reset(int side) const { return link_reset_left_[side] > 0; }
  bool in_apb_reset(int side) const { return apb_reset_left_[side] > 0; }
  uint64_t apb_edges(int side) const { return apb_edges_[side]; }
  uint64_t lane_down_start(int side) const { return lane_down_start_[side]; }

  // Model and checks
  LanePhy &phy(int from) { return *phy_[from]; }
  DirectionView view(int receiver, uint64_t from, uint64_t to) const;
  void arm_link_up_bound(uint64_t t0);
  void disarm_link_up_bound() { bound_armed_ = false; }
  bool check_counters(int side);
  bool check_lane_status(int side);
  bool check_final(bool lanes = true);
  const AttemptTrack &attempt(int side) const { return track_[side]; }
  std::function<void(int)> attempt_end_hook;
  CounterModel counters[kSides];
  uint64_t attempts_seen[kSides] = {0, 0};
  uint64_t data_modes[kSides] = {0, 0};
  uint64_t link_ups[kSides] = {0, 0};
  uint64_t words_checked[kSides] = {0, 0};
  uint64_t words_lost[kSides] = {0, 0};
  uint64_t words_unsent[kSides] = {0, 0};
  uint64_t tail_words[kSides] = {0, 0};
  uint64_t fail_seen[kSides][8] = {};
  uint64_t end_seen[kSides][3] = {};
  uint32_t tolerate_lanes[kSides] = {0, 0};
  int last_latency[kSides] = {-1, -1};
  int expect_latency[kSides] = {-1, -1};
  std::mt19937_64 rng;
  const BenchConfig &config() const { return cfg_; }

 private:
  struct ApbPort {
    std::deque<ApbRequest> queue;
    int phase = 0;
    bool pready = false;
    bool pslverr = false;
    uint32_t prdata = 0;
    uint64_t start = 0;
  };
  struct Pending {
    uint64_t due;
    std::string cause;
  };

  void link_edge();
  void apb_edge(int side);
  void read_outputs(int side);
  void check_outputs(int side);
  void follow_attempt(int side);
  void attempt_ended(int side);
  void follow_wire(int side);
  void check_frame_word(int side, int lane, uint32_t word, int index);
  void check_first_read(int side, uint64_t state_cycle);
  void drive_link_layer(int side);
  void follow_data(int from);
  void check_reactions(int side);
  void on_link_up(int side);
  void on_rx_done(int side);
  bool predict_now(int side);

  BenchConfig cfg_;
  VerilatedContext *ctx_;
  std::unique_ptr<Vmh_lane_repair> dut_[kSides];
  std::unique_ptr<LanePhy> phy_[kSides];
  uint64_t cycle_ = 0;
  int64_t tick_ = 0;
  int64_t next_apb_[kSides] = {0, 0};
  uint64_t apb_edges_[kSides] = {0, 0};
  bool failed_ = false;
  bool assertions_on_ = false;

  // Outputs of the present cycle
  uint32_t tx_data_[kSides][kLanes] = {};
  uint32_t tx_en_[kSides] = {0, 0};
  uint32_t prev_tx_en_[kSides] = {0, 0};
  bool out_link_up_[kSides] = {false, false};
  bool out_rx_valid_[kSides] = {false, false};
  bool prev_rx_valid_[kSides] = {false, false};
  bool prev_link_up_[kSides] = {false, false};
  uint32_t rx_data_[kSides][16] = {};
  uint32_t rx_ok_[kSides] = {0, 0};
  uint32_t prev_rx_ok_[kSides] = {0, 0};
  uint32_t older_rx_ok_[kSides] = {0, 0};
  bool prev_irq_[kSides] = {false, false};
  uint64_t irq_changed_[kSides] = {0, 0};
  uint64_t irq_changes_[kSides] = {0, 0};
  std::set<std::string> covered_;

  // Link layer
  bool link_en_[kSides] = {false, false};
  bool link_en_in_[kSides] = {false, false};
  bool tx_valid_[kSides] = {false, false};
  bool drop_valid_[kSides] = {false, false};
  uint64_t raise_at_[kSides] = {kNever, kNever};
  uint64_t link_en_low_[kSides] = {0, 0};
  uint64_t link_en_low_any_[kSides] = {kNever, kNever};
  uint64_t valid_drop_[kSides] = {0, 0};
  std::deque<SentWord> queue_[kSides];
  uint64_t tx_mode_first_[kSides] = {kNever, kNever};
  std::vector<int> tx_map_[kSides];

  // Attempts and restarts
  AttemptTrack track_[kSides];
  uint64_t off_since_[kSides] = {0, 0};
  bool off_link_en_high_[kSides] = {false, false};
  bool off_after_reset_[kSides] = {true, true};
  uint64_t retrain_issued_[kSides] = {kNever, kNever};
  uint64_t retrain_done_[kSides] = {kNever, kNever};
  uint64_t lane_down_[kSides] = {0, 0};
  uint64_t lane_down_start_[kSides] = {kNever, kNever};
  bool lane_down_seen_[kSides] = {false, false};
  uint64_t far_fall_[kSides] = {0, 0};
  bool far_fall_seen_[kSides] = {false, false};
  std::vector<Pending> pending_[kSides];
  uint64_t quiet_until_[kSides] = {0, 0};

  // Frame decoding of each transmitter
  int frame_index_[kSides] = {-1, -1};
  int frame_number_[kSides] = {0, 0};
  uint32_t prbs_[kSides][kLanes] = {};
  int record_flags_[kSides] = {0, 0};
  uint32_t record_rx_mask_[kSides] = {0, 0};
  std::deque<SentFrame> frames_sent_[kSides];

  // Resets
  int link_reset_left_[kSides] = {0, 0};
  int apb_reset_left_[kSides] = {0, 0};
  bool apb_first_pending_[kSides] = {false, false};
  ApbRequest apb_first_[kSides];
  bool apb_bus_pending_[kSides] = {false, false};
  ApbRequest apb_bus_[kSides];
  int cut_phase_[kSides] = {0, 0};
  int cut_cycles_[kSides] = {0, 0};
  ApbRequest cut_bus_[kSides];
  uint64_t link_reset_end_[kSides] = {0, 0};
  bool reset_sampled_[kSides] = {true, true};
  ApbPort apb_[kSides];
  bool apb_reset_sampled_[kSides] = {false, false};
  uint64_t access_start_[kSides] = {0, 0};
  uint64_t access_end_[kSides] = {0, 0};
  std::vector<ConfigWrite> config_writes_[kSides];

  // Link-up bound
  bool bound_armed_ = false;
  uint64_t bound_t0_ = 0;
  uint64_t bound_limit_ = 0;
};

}  // namespace lane
