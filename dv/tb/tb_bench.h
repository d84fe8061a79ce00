// Two-die testbench for mh_d2d

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmh_d2d.h"
#include "mh_tlm.h"
#include "verilated.h"

namespace tb {

using mh::Rat;

constexpr int kDies = 2;

// Reset domains of one die
enum Domain { kLink = 0, kFabric = 1, kApb = 2, kDomains = 3 };
extern const char *const kDomainName[kDomains];

// Link-domain control outputs, as bits of a mask
enum LinkOutput { kOutTxValid = 1, kOutLinkEn = 2, kOutIrq = 4, kOutRatioLoad = 8 };

// Faults of the PLL sync pulse
enum SyncFault { kSyncNone = 0, kSyncLate = 1, kSyncMissing = 2 };

// One finished APB access
struct ApbResult {
  bool write = false;
  uint32_t addr = 0;
  uint32_t rdata = 0;
  bool slverr = false;
  bool aborted = false;
  uint64_t start = 0;
  uint64_t end = 0;
};

// Fabric clock of one die, exact edge times in link periods
struct FabricClock {
  int p = 1;
  int q = 1;
  int64_t start = 0;
  int64_t index = 0;
  Rat next() const { return Rat(start * p + index * q, p); }
  bool boundary_at(int64_t link_edge) const { return index == 0 && start == link_edge; }
  void advance();
};

// Unrelated clock with a fixed rational period
struct FreeClock {
  Rat period{3, 1};
  Rat offset{0, 1};
  int64_t count = 0;
  Rat next() const { return offset + Rat(period.num * count, period.den); }
};

// Transmit traffic settings of one port
struct TxSettings {
  bool enabled = false;
  double rate = 0.5;
  int len_min = 0;
  int len_max = 3;
  double sparse_rate = 0.0;
  double null_rate = 0.0;
  double last_rate = 0.3;
  int ll_class = -1;
  double ll_rate = 0.0;
  int force_class = -1;
  uint64_t limit = UINT64_MAX;
  int64_t phase_period = 0;
  Rat phase;
};

// Receive settings of one port
struct RxSettings {
  double ready_rate = 1.0;
  bool blocked = false;
  int hold_period = 0;
  int hold_length = 0;
  int hold_offset = 0;
};

// Transmit generator state of one port
struct TxPort {
  TxSettings cfg;
  bool valid = false;
  uint64_t data[mh::kMsgBeats] = {};
  int len = 0;
  unsigned keep = 0xf;
  bool last = false;
  uint64_t count = 0;
  uint64_t accepted = 0;
  bool fire = false;
  Rat last_accept;
  Rat max_gap;
  bool record_gaps = false;
  std::vector<std::pair<Rat, Rat>> gaps;
};

// Receive monitor state of one port
struct RxPort {
  RxSettings cfg;
  bool ready = false;
  bool pre_valid = false;
  bool fire = false;
  mh::Msg pre_msg;
  Rat visible;
  uint64_t delivered = 0;
  Rat last_delivery;
  Rat max_gap;
  bool record_gaps = false;
  std::vector<std::pair<Rat, Rat>> gaps;
};

// A corrupted word and the recovery after it, until the receiver accepts the flit it names
// and the sender has finished every replay that the receiver's NAKs asked for meanwhile
struct Recovery {
  int sender = 0;
  uint64_t sent = 0;
  int seq = 0;
  int base_ack = 0;
  bool nul = false;
  bool nak_spent = false;
  bool named = false;
  uint64_t acked = UINT64_MAX;
  uint64_t closed = UINT64_MAX;
  std::vector<std::pair<uint64_t, bool>> naks;
  std::vector<int> nak_acks;
  std::vector<bool> nak_answered;
  size_t copy_run = SIZE_MAX;
};

// A replay run on the wire, and whether a NAK that reached its sender started it
struct ReplayRun {
  uint64_t start = 0;
  bool by_nak = false;
};

// Latency of one delivered message
struct LatencySample {
  int die = 0;
  int channel = 0;
  uint64_t id = 0;
  Rat accept;
  Rat visible;
  Rat taken;
  Rat latency;
  bool low_latency = false;
  bool queued = false;
  int beats = 0;
};

// One sequenced flit as it left a die
struct FlitRecord {
  uint64_t cycle = 0;
  int n0 = 0;
  int ends = 0;
  int cred0 = 0;
  bool replay = false;
  bool nul = false;
};

// What the fabric ports showed in the first cycle after a reset
struct PortOffer {
  bool armed = false;
  bool seen = false;
  bool forced = false;
  Domain domain = kLink;
  int applied = 0;
  uint64_t link_cycle = 0;
  Rat time;
  bool tx_valid[mh::kChannels] = {};
  bool tx_fire[mh::kChannels] = {};
  bool rx_ready[mh::kChannels] = {};
  bool rx_valid[mh::kChannels] = {};
  bool rx_fire[mh::kChannels] = {};
};

// Test-wide settings that the bench needs
struct BenchConfig {
  std::string name;
  uint64_t seed = 1;
  int p[kDies] = {1, 1};
  int q[kDies] = {1, 1};
  int phase[kDies] = {0, 0};
  int delay = 4;
  int reset_cycles[kDies] = {16, 16};
  int link_settle = 20;
  double corrupt_rate = 0.0;
  std::vector<uint64_t> corrupt_words[kDies];
  int corrupt_split_tails = 0;
  int corrupt_naks = 0;
  int corrupt_inits[kDies] = {0, 0};
  int corrupt_cleaned[kDies] = {0, 0};
  int corrupt_wraps = 0;
  bool phy_hold = false;
  int replay_timeout = 0;
  uint64_t watchdog = 4000;
};

class Bench {
 public:
  explicit Bench(const BenchConfig &cfg, VerilatedContext *ctx);
  ~Bench();

  // Simulation control
  void step();
  bool run_cycles(uint64_t link_cycles);
  bool run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what);
  void fail(const std::string &what);
  bool failed() const { return failed_; }
  const std::string &error() const { return error_; }
  uint64_t link_cycle() const { return link_edge_; }
  int delay() const { return cfg_.delay; }
  Rat now() const { return now_; }

  // Link and traffic
  bool link_active() const;
  bool credits_ready() const;
  bool idle() const;
  uint64_t outstanding() const;
  bool drain(uint64_t limit);
  void stop_traffic();
  void drop_link(bool down) { phy_drop_ = down; }
  void set_corrupt_rate(double rate) { cfg_.corrupt_rate = rate; }
  void corrupt_every_word(int die, bool on) { corrupt_all_[die] = on; }
  void aim_at_naks(int count) { cfg_.corrupt_naks += count; }
  void aim_at_new_flit(int die) { aim_new_[die]++; }
  void inject_word(int die, const uint8_t bytes[mh::kFlitBytes]);
  int aims_left() const;
  bool phy_link_en(int die) const { return dut_[die]->o_phy_link_en; }
  const Vmh_d2d &dut(int die) const { return *dut_[die]; }
  bool apb_busy(int die) const { return apb_[die].state != 0; }
  int64_t remote_credits(int sender, int ch) const;

  // Resets and sync faults
  void reset(int die, Domain domain, uint64_t link_cycles, bool at_once = false);
  bool in_reset(int die, Domain domain) const { return reset_on_[die][domain]; }
  uint64_t reset_release(int die, Domain domain) const { return reset_until_[die][domain]; }
  uint64_t crossing_stop(int die) const { return crossing_stop_[die]; }
  uint64_t link_logic_released(int die) const { return link_leave_max_[die]; }
  unsigned outputs_at_link_reset(int die) const { return outputs_at_link_reset_[die]; }
  void sync_fault(int die, SyncFault fault) { sync_fault_[die] = fault; }
  bool sync_fault_pending(int die) const { return sync_fault_[die] != kSyncNone; }
  uint64_t sync_fault_cycle(int die) const { return sync_fault_at_[die]; }
  int sync_delay[kDies] = {1, 1};
  void offer_after_reset(int die, Domain domain);
  PortOffer offers[kDies];
  uint64_t held_offers[kDies] = {0, 0};
  const std::vector<std::string> &violations() const { return violations_; }
  const std::deque<std::pair<uint64_t, int>> &acks_received(int die) const { return acks_in_[die]; }
  void violation(const std::string &what);

  // Registers
  bool apb(int die, bool write, uint32_t addr, uint32_t wdata, uint32_t *rdata, bool *slverr);
  void apb_queue(int die, bool write, uint32_t addr, uint32_t wdata);
  bool apb_idle(int die) const { return apb_[die].queue.empty() && apb_[die].state == 0; }
  std::deque<ApbResult> apb_results[kDies];

  // Access for tests
  TxPort tx[kDies][mh::kChannels];
  RxPort rx[kDies][mh::kChannels];
  mh::ChannelModel model[kDies][mh::kChannels];
  std::unique_ptr<mh::WireMonitor> wire[kDies];
  std::unique_ptr<mh::ReceiveMonitor> received[kDies];
  std::vector<LatencySample> latencies;
  bool record_flits = false;
  std::vector<FlitRecord> flits[kDies];
  FabricClock fabric[kDies];
  std::mt19937_64 rng;
  uint64_t words_corrupted[kDies] = {0, 0};
  uint64_t crc_bad_received[kDies] = {0, 0};
  uint64_t nak_received[kDies] = {0, 0};
  uint64_t nak_acted[kDies] = {0, 0};
  uint64_t nak_with_outstanding[kDies] = {0, 0};
  uint64_t nak_replays_unsent[kDies] = {0, 0};
  uint64_t nak_under_request[kDies] = {0, 0};
  uint64_t inits_corrupted[kDies] = {0, 0};
  uint64_t wraps_corrupted[kDies] = {0, 0};
  uint64_t injected_received[kDies] = {0, 0};
  uint64_t held_received[kDies] = {0, 0};
  uint64_t aimed_cycle[kDies] = {0, 0};
  uint64_t nak_cycle[kDies] = {0, 0};
  uint64_t link_en_falls[kDies] = {0, 0};
  uint64_t init_restarts[kDies] = {0, 0};
  uint64_t fabric_edges[kDies] = {0, 0};
  uint64_t ratio_loads[kDies] = {0, 0};
  uint64_t ratio_load_cycle[kDies] = {0, 0};
  std::vector<Recovery> recoveries;
  std::vector<ReplayRun> replay_runs[kDies];
  bool recovering() const;
  uint64_t nuls_followed[kDies] = {0, 0};
  uint64_t nuls_skipped[kDies] = {0, 0};
  uint64_t port_probes[kDies] = {0, 0};
  uint64_t port_probes_ready[kDies] = {0, 0};
  uint64_t port_probes_valid[kDies] = {0, 0};
  uint64_t port_probes_tready[kDies] = {0, 0};
  uint64_t port_probes_tvalid[kDies] = {0, 0};
  bool strict_nul_seq = true;
  uint64_t last_progress = 0;

 private:
  struct PhyWord {
    uint64_t due;
    bool corrupt;
    bool nak;
    bool injected = false;
    bool held = false;
    size_t recovery = SIZE_MAX;
    uint8_t bytes[mh::kFlitBytes];
  };
  struct PendingNak {
    uint64_t delivered;
    int ack;
    int next_seq;
  };
  enum OwnWord { kNoWord, kInitWord, kActiveWord };
  struct ApbRequest {
    bool write;
    uint32_t addr;
    uint32_t wdata;
  };
  struct ApbPort {
    int state = 0;
    std::deque<ApbRequest> queue;
    bool pre_ready = false;
    bool pre_slverr = false;
    uint32_t pre_rdata = 0;
    uint64_t start = 0;
  };

  void eval_all();
  void pre_link();
  void post_link();
  unsigned link_outputs(int die) const;
  void apply_link_reset(int die);
  void check_link_outputs(int die);
  void check_fabric_outputs(int die);
  void check_apb_outputs(int die);
  void check_port_registers(int die);
  void pre_fabric(int die);
  void post_fabric(int die);
  void pre_apb(int die);
  void post_apb(int die);
  void drive_tx(int die, int ch);
  void new_message(int die, int ch);
  mh::Msg rx_sample(int die, int ch) const;
  bool tx_ready(int die, int ch) const;
  bool offer_due(int die, const Rat &edge) const;
  void record_offer(int die);
  void phy_capture(int die);
  bool corrupt_word(int die, const mh::Flit &f, bool new_flit);
  void follow_recoveries(int die, const mh::Flit &f, bool corrupt, bool fresh);
  void check_replay_timer(int die);
  void check_nul_seq(int die, const mh::Flit &f);
  void classify_naks(int die);
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

  BenchConfig cfg_;
  VerilatedContext *ctx_;
  std::unique_ptr<Vmh_d2d> dut_[kDies];
  FreeClock apb_clock_[kDies];
  ApbPort apb_[kDies];
  std::deque<PhyWord> phy_[kDies];
  uint64_t link_edge_ = 0;
  uint64_t next_link_ = 0;
  Rat now_;
  bool failed_ = false;
  std::string error_;
  bool phy_up_ = false;
  bool phy_drop_ = false;
  uint64_t phy_down_at_ = 0;
  int aim_new_[kDies] = {0, 0};
  bool corrupt_all_[kDies] = {false, false};
  bool link_en_pre_[kDies] = {false, false};
  bool link_en_steady_[kDies] = {false, false};
  bool last_word_init_[kDies] = {true, true};
  OwnWord own_word_[kDies] = {kNoWord, kNoWord};
  bool own_bringup_replay_[kDies] = {false, false};
  std::deque<PendingNak> pending_naks_[kDies];
  uint64_t cleaned_inits_[kDies] = {0, 0};
  bool cleaned_aim_done_[kDies] = {false, false};
  uint64_t last_aimed_ = 0;
  int last_nak_ack_[kDies] = {-1, -1};
  std::deque<uint64_t> naks_unanswered_[kDies];
  int acked_view_[kDies] = {mh::kSeqMod - 1, mh::kSeqMod - 1};
  bool nul_open_[kDies] = {false, false};
  int nul_seq_[kDies] = {0, 0};
  uint64_t nul_cycle_[kDies] = {0, 0};
  std::deque<std::pair<uint64_t, int>> acks_in_[kDies];
  uint64_t timer_restart_[kDies] = {0, 0};
  bool replay_open_[kDies] = {false, false};
  uint64_t replay_last_[kDies] = {0, 0};
  bool lead_nul_lost_[kDies] = {false, false};
  int lead_nul_seq_[kDies] = {-1, -1};
  uint64_t phy_en_cycles_ = 0;
  uint64_t words_sent_[kDies] = {0, 0};
  bool ratio_load_pre_[kDies] = {false, false};
  bool boundary_pre_[kDies] = {false, false};
  bool in_reset_[kDies] = {true, true};
  bool asserts_live_ = false;
  bool reset_on_[kDies][kDomains] = {{true, true, true}, {true, true, true}};
  bool reset_request_[kDies][kDomains] = {};
  int resets_applied_[kDies][kDomains] = {};
  uint64_t reset_until_[kDies][kDomains] = {};
  uint64_t crossing_stop_[kDies] = {0, 0};
  int64_t link_reset_first_[kDies] = {-100, -100};
  bool link_reset_sampled_[kDies] = {false, false};
  unsigned outputs_at_link_reset_[kDies] = {0, 0};
  Rat link_reset_from_[kDies];
  Rat link_reset_to_[kDies];
  Rat link_reopen_[kDies];
  uint64_t link_leave_min_[kDies] = {0, 0};
  uint64_t link_leave_max_[kDies] = {0, 0};
  bool await_sync_[kDies] = {true, true};
  SyncFault sync_fault_[kDies] = {kSyncNone, kSyncNone};
  uint64_t sync_fault_at_[kDies] = {0, 0};
  int sync_late_[kDies] = {0, 0};
  std::vector<std::string> violations_;
};

}  // namespace tb
