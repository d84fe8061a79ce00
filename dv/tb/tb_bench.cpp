// Two-die testbench for mh_d2d

#include "tb_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace tb {

const char *const kDomainName[kDomains] = {"link", "fabric", "APB"};

namespace {

// Far enough in the future to stand for never
const Rat kNever(int64_t(1) << 40);

// Shortest time the link logic spends in reset, in link cycles
constexpr int64_t kLinkResetCycles = 4;

const char *kDieName[kDies] = {"A", "B"};
const char *kChannelName[mh::kChannels] = {"msg", "axis"};

template <typename Wide>
void put_beats(Wide &port, const uint64_t beats[mh::kMsgBeats]) {
  for (int b = 0; b < mh::kMsgBeats; b++) {
    port[2 * b] = uint32_t(beats[b]);
    port[2 * b + 1] = uint32_t(beats[b] >> 32);
  }
}

template <typename Wide>
void get_beats(const Wide &port, uint64_t beats[mh::kMsgBeats]) {
  for (int b = 0; b < mh::kMsgBeats; b++) {
    beats[b] = uint64_t(port[2 * b]) | uint64_t(port[2 * b + 1]) << 32;
  }
}

}  // namespace

void FabricClock::advance() {
  index++;
  if (index == p) {
    index = 0;
    start += q;
  }
}

Bench::Bench(const BenchConfig &cfg, VerilatedContext *ctx) : cfg_(cfg), ctx_(ctx), rng(cfg.seed) {
  // Keep assertions off until the power-on link reset has taken effect, because the
  // link logic runs from its random start state until the reset controller applies it
  ctx_->assertOn(false);
  for (int d = 0; d < kDies; d++) {
    dut_[d] = std::make_unique<Vmh_d2d>(ctx_, d == 0 ? "die_a" : "die_b");
    wire[d] = std::make_unique<mh::WireMonitor>(&model[d][mh::kChMsg], &model[d][mh::kChStr]);
    received[d] = std::make_unique<mh::ReceiveMonitor>(wire[d].get());

    // Place the first hyperperiod at the die's sync phase
    FabricClock &fc = fabric[d];
    fc.p = cfg_.p[d];
    fc.q = cfg_.q[d];
    fc.start = (cfg_.phase[d] % fc.q) - fc.q;
    while (fc.next() < Rat(0)) fc.advance();

    // Hold every domain in reset for its set time, and accept nothing before the first sync
    for (int k = 0; k < kDomains; k++) reset_until_[d][k] = uint64_t(cfg_.reset_cycles[d]);
    link_reset_from_[d] = Rat(0);
    link_reset_to_[d] = kNever;
    link_reopen_[d] = kNever;
  }

  // Use APB clocks unrelated to the link clock and to each other
  apb_clock_[0].period = Rat(29, 10);
  apb_clock_[0].offset = Rat(1, 7);
  apb_clock_[1].period = Rat(37, 13);
  apb_clock_[1].offset = Rat(2, 5);

  // Hold every input at a known value and every domain in reset
  for (int d = 0; d < kDies; d++) {
    Vmh_d2d &t = *dut_[d];
    t.i_lnk_clk = 0;
    t.i_fab_clk = 0;
    t.i_apb_clk = 0;
    t.i_lnk_rst_n = 0;
    t.i_fab_rst_n = 0;
    t.i_apb_rst_n = 0;
    t.i_lnk_sync = 0;
    t.i_ratio_p = fabric[d].p;
    t.i_ratio_q = fabric[d].q;
    t.i_msg_tx_valid = 0;
    t.i_msg_tx_len = 0;
    t.i_msg_rx_ready = 0;
    t.i_axis_tx_tvalid = 0;
    t.i_axis_tx_tkeep = 0;
    t.i_axis_tx_tlast = 0;
    t.i_axis_rx_tready = 0;
    t.i_phy_rx_valid = 0;
    t.i_phy_link_up = 0;
    t.i_apb_psel = 0;
    t.i_apb_penable = 0;
    t.i_apb_pwrite = 0;
    t.i_apb_paddr = 0;
    t.i_apb_pwdata = 0;
    t.i_apb_pstrb = 0;
    t.i_apb_pprot = 0;
    for (int w = 0; w < 8; w++) {
      t.i_msg_tx_data[w] = 0;
      t.i_axis_tx_tdata[w] = 0;
    }
    for (int w = 0; w < 16; w++) t.i_phy_rx_data[w] = 0;
  }
  eval_all();
}

Bench::~Bench() {
  for (int d = 0; d < kDies; d++) dut_[d]->final();
}

void Bench::eval_all() {
  for (int d = 0; d < kDies; d++) dut_[d]->eval();
  if (ctx_->gotError() || ctx_->gotFinish()) {
    fail("the RTL stopped the simulation (assertion or $fatal, see above)");
  }
}

void Bench::fail(const std::string &what) {
  if (failed_) return;
  failed_ = true;
  char where[160];
  snprintf(where, sizeof where, "link cycle %llu (t=%s T): ", (unsigned long long)link_edge_,
           now_.str().c_str());
  error_ = std::string(where) + what;
  printf("ERROR %s: %s\n", cfg_.name.c_str(), error_.c_str());
  fflush(stdout);
}

// Event loop

void Bench::step() {
  Rat t(next_link_);
  for (int d = 0; d < kDies; d++) {
    if (fabric[d].next() < t) t = fabric[d].next();
    if (apb_clock_[d].next() < t) t = apb_clock_[d].next();
  }
  bool link = Rat(next_link_) == t;
  bool fab[kDies], apb_edge[kDies];
  for (int d = 0; d < kDies; d++) {
    fab[d] = fabric[d].next() == t;
    apb_edge[d] = apb_clock_[d].next() == t;
  }
  now_ = t;
  ctx_->time(uint64_t(t.value() * 1000.0));

  // Probe the fabric ports with the inputs that this edge samples
  for (int d = 0; d < kDies; d++) {
    if (fab[d]) check_port_registers(d);
  }

  // Sample what each flop will see at this edge
  if (link) {
    link_edge_ = next_link_;
    pre_link();
  }
  for (int d = 0; d < kDies; d++) {
    if (fab[d]) pre_fabric(d);
    if (apb_edge[d]) pre_apb(d);
  }

  // Raise every clock that has an edge now, together
  for (int d = 0; d < kDies; d++) {
    dut_[d]->i_lnk_clk = link;
    dut_[d]->i_fab_clk = fab[d];
    dut_[d]->i_apb_clk = apb_edge[d];
  }
  eval_all();

  // Drive new inputs just after the edge
  if (link) post_link();
  for (int d = 0; d < kDies; d++) {
    if (fab[d]) post_fabric(d);
    if (apb_edge[d]) post_apb(d);
  }

  // Lower the clocks with the new inputs, which a rising-edge design cannot tell apart
  for (int d = 0; d < kDies; d++) {
    dut_[d]->i_lnk_clk = 0;
    dut_[d]->i_fab_clk = 0;
    dut_[d]->i_apb_clk = 0;
  }
  eval_all();

  // Advance the schedules
  if (link) next_link_++;
  for (int d = 0; d < kDies; d++) {
    if (fab[d]) {
      fabric[d].advance();
      fabric_edges[d]++;
    }
    if (apb_edge[d]) apb_clock_[d].count++;
  }
}

bool Bench::run_cycles(uint64_t link_cycles) {
  uint64_t end = next_link_ + link_cycles;
  while (next_link_ < end && !failed_) step();
  return !failed_;
}

bool Bench::run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what) {
  uint64_t end = next_link_ + limit;
  while (!failed_) {
    if (done()) return true;
    if (next_link_ >= end) {
      fail("timed out after " + std::to_string(limit) + " link cycles waiting for " + what);
      return false;
    }
    step();
  }
  return false;
}

// Link clock, PLL sync, clock generator and PHY

void Bench::pre_link() {
  for (int d = 0; d < kDies; d++) {
    Vmh_d2d &t = *dut_[d];
    boundary_pre_[d] = fabric[d].boundary_at(int64_t(next_link_));
    if (in_reset_[d]) continue;

    // Follow a ratio load at a boundary
    if (t.o_ratio_load) {
      if (!boundary_pre_[d]) {
        fail(std::string("die ") + kDieName[d] + " o_ratio_load high at link edge " +
             std::to_string(next_link_) + ", not the end of a hyperperiod");
        continue;
      }
      int p = t.o_ratio_p, q = t.o_ratio_q;
      if (!mh::ratio_legal(p, q)) {
        fail(std::string("die ") + kDieName[d] + " requested illegal ratio " + std::to_string(p) +
             "/" + std::to_string(q));
        continue;
      }
      fabric[d].p = p;
      fabric[d].q = q;
      ratio_loads[d]++;
      ratio_load_cycle[d] = next_link_;
      printf("  die %s ratio load %d/%d at link cycle %llu\n", kDieName[d], p, q,
             (unsigned long long)next_link_);
    }
  }
}

void Bench::post_link() {
  for (int d = 0; d < kDies; d++) check_link_outputs(d);
  if (!asserts_live_ && !in_reset_[0] && !in_reset_[1]) {
    ctx_->assertOn(true);
    asserts_live_ = true;
  }

  // Release a link reset that has run its time, then apply a requested one
  for (int d = 0; d < kDies; d++) {
    if (in_reset_[d] && link_edge_ >= reset_until_[d][kLink]) {
      dut_[d]->i_lnk_rst_n = 1;
      in_reset_[d] = false;
      reset_on_[d][kLink] = false;
      if (resets_applied_[d][kLink] > 0) {
        printf("  die %s link reset released at link cycle %llu\n", kDieName[d],
               (unsigned long long)link_edge_);
      }
    }
    if (reset_request_[d][kLink]) {
      reset_request_[d][kLink] = false;
      apply_link_reset(d);
    }
  }

  // Bring the PHY link up once both sides have asked for it long enough. A die in link
  // reset takes the link down through o_phy_link_en alone, which must fall at the first edge.
  bool enabled = true;
  for (int d = 0; d < kDies; d++) enabled = enabled && dut_[d]->o_phy_link_en;
  phy_en_cycles_ = enabled ? phy_en_cycles_ + 1 : 0;
  bool up = phy_en_cycles_ > uint64_t(cfg_.link_settle) && !phy_drop_;
  if (phy_up_ && !up) {
    phy_down_at_ = link_edge_;
    for (int d = 0; d < kDies; d++) {
      if (!cfg_.phy_hold) phy_[d].clear();
      for (PhyWord &w : phy_[d]) w.held = true;
    }
  }

  // Resume a held pipeline where it stopped, so the old words arrive first
  if (!phy_up_ && up && cfg_.phy_hold) {
    for (int d = 0; d < kDies; d++) {
      if (!phy_[d].empty()) {
        printf("  PHY link up at link cycle %llu with %zu held words for die %s\n",
               (unsigned long long)link_edge_, phy_[d].size(), kDieName[d]);
      }
      for (PhyWord &w : phy_[d]) w.due += link_edge_ - phy_down_at_;
    }
  }
  phy_up_ = up;

  // Count link-enable falls, which every retrain but an INIT restart has
  for (int d = 0; d < kDies; d++) {
    bool en = !in_reset_[d] && dut_[d]->o_phy_link_en;
    if (link_en_pre_[d] && !en && !in_reset_[d]) link_en_falls[d]++;
    if (!en) link_en_steady_[d] = false;
    link_en_pre_[d] = en;
  }

  // Take the words registered at this edge onto the wire
  for (int d = 0; d < kDies; d++) phy_capture(d);
  for (int d = 0; d < kDies; d++) classify_naks(d);

  // Deliver words due now, and follow what each die accepts at the edge that samples them
  for (int d = 0; d < kDies; d++) {
    Vmh_d2d &t = *dut_[d];
    bool valid = false;
    bool hold = cfg_.phy_hold && !up;
    if (!up || in_reset_[d] || !t.o_phy_link_en) received[d]->link_down();
    if (!hold && !phy_[d].empty() && phy_[d].front().due <= link_edge_) {
      const PhyWord &w = phy_[d].front();
      for (int k = 0; k < 16; k++) {
        const uint8_t *b = &w.bytes[4 * k];
        t.i_phy_rx_data[k] =
            uint32_t(b[0]) | uint32_t(b[1]) << 8 | uint32_t(b[2]) << 16 | uint32_t(b[3]) << 24;
      }
      valid = up;

      // Name the flit that a corrupted NUL or duplicate holds up once it reaches the receiver,
      // as the first one the receiver has not accepted yet
      if (valid && w.recovery != SIZE_MAX && !recoveries[w.recovery].named) {
        recoveries[w.recovery].seq = received[d]->exp();
        recoveries[w.recovery].named = true;
      }
      if (valid) {
        mh::Flit f = mh::flit_decode(w.bytes);
        received[d]->word(f, mh::flit_crc_ok(w.bytes), link_edge_ + 1);

        // Keep the acks that the die received lately
        if (!w.corrupt && !f.init()) {
          acks_in_[d].emplace_back(link_edge_, f.ack);
          while (acks_in_[d].front().first + 256 < link_edge_) acks_in_[d].pop_front();
        }

        // Restart the replay timer of the die when an ack advances it
        if (!w.corrupt && !f.init() && f.ack != acked_view_[d]) {
          acked_view_[d] = f.ack;
          timer_restart_[d] = link_edge_;
        }
      }
      if (valid && w.corrupt) crc_bad_received[d]++;
      if (valid && !w.corrupt && w.nak) {
        mh::Flit g = mh::flit_decode(w.bytes);
        pending_naks_[d].push_back(PendingNak{link_edge_, g.ack, -1});
        nak_received[d]++;
        nak_cycle[d] = link_edge_;
        naks_unanswered_[d].push_back(link_edge_);
      }
      if (valid && w.injected) injected_received[d]++;
      if (valid && w.held) held_received[d]++;
      phy_[d].pop_front();
    }
    t.i_phy_rx_valid = valid;
    t.i_phy_link_up = up;
  }

  // Raise sync for link cycle 0, unless a fault moves it sync_delay cycles later or drops it
  for (int d = 0; d < kDies; d++) {
    bool pulse = boundary_pre_[d];
    if (sync_late_[d] > 0 && --sync_late_[d] == 0) pulse = true;
    if (boundary_pre_[d] && sync_fault_[d] != kSyncNone && !in_reset_[d]) {
      pulse = false;
      sync_late_[d] = sync_fault_[d] == kSyncLate ? sync_delay[d] : 0;
      sync_fault_at_[d] = link_edge_;
      printf("  die %s sync pulse %s at link cycle %llu\n", kDieName[d],
             sync_late_[d] ? (std::to_string(sync_late_[d]) + " link cycles late").c_str() : "missing",
             (unsigned long long)link_edge_);
      sync_fault_[d] = kSyncNone;
    }
    dut_[d]->i_lnk_sync = pulse;
    dut_[d]->i_ratio_p = fabric[d].p;
    dut_[d]->i_ratio_q = fabric[d].q;

    // The adapter may accept again only after it has seen the first pulse out of reset, and
    // the priming lap of the restart keeps the transmit ports closed for five fabric edges more
    if (pulse && !in_reset_[d] && await_sync_[d] && link_edge_ + 1 >= link_leave_min_[d]) {
      await_sync_[d] = false;
      link_reopen_[d] = Rat(int64_t(link_edge_) + 1);
      FabricClock c = fabric[d];
      while (!(Rat(int64_t(link_edge_)) < c.next())) c.advance();
      for (int edge = 1; edge < 5; edge++) c.advance();
      link_reset_to_[d] = std::max(link_reopen_[d], c.next());
    }
  }

  // Stop a hung test
  if (outstanding() > 0 && link_edge_ > last_progress + cfg_.watchdog) {
    fail("no message accepted or delivered for " + std::to_string(cfg_.watchdog) +
         " link cycles with " + std::to_string(outstanding()) + " messages outstanding");
  }
}

// Drive a link reset request low from the current link edge on
void Bench::apply_link_reset(int d) {
  outputs_at_link_reset_[d] = link_outputs(d);
  dut_[d]->i_lnk_rst_n = 0;
  in_reset_[d] = true;
  reset_on_[d][kLink] = true;
  resets_applied_[d][kLink]++;
  received[d]->reset();
  // The ports may accept until the link logic enters reset, at most 2q/p + 4
  // link edges after the edge that samples the request
  int64_t first = int64_t(link_edge_) + 1;
  link_reset_from_[d] = Rat(first + 2 * int64_t(fabric[d].q) / int64_t(fabric[d].p) + 4);
  link_reset_to_[d] = kNever;
  link_reopen_[d] = kNever;

  // A short request is latched, so the link logic may leave reset no sooner than
  // four cycles after the first edge that samples it
  link_leave_min_[d] =
      std::max(reset_until_[d][kLink] + 1, uint64_t(first) + uint64_t(kLinkResetCycles));
  link_leave_max_[d] = std::max(reset_until_[d][kLink] + 1,
                                uint64_t(link_reset_from_[d].num) + uint64_t(kLinkResetCycles));
  await_sync_[d] = true;
  wire[d]->fresh_allowed++;
  printf("  die %s link reset at link cycle %llu until %llu\n", kDieName[d],
         (unsigned long long)link_edge_, (unsigned long long)reset_until_[d][kLink]);
}

unsigned Bench::link_outputs(int d) const {
  const Vmh_d2d &t = *dut_[d];
  return (t.o_phy_tx_valid ? kOutTxValid : 0u) | (t.o_phy_link_en ? kOutLinkEn : 0u) |
         (t.o_irq ? kOutIrq : 0u) | (t.o_ratio_load ? kOutRatioLoad : 0u);
}

// Check the link-domain outputs registered at this edge, before new inputs arrive
void Bench::check_link_outputs(int d) {
  const Vmh_d2d &t = *dut_[d];
  std::string where = std::string("die ") + kDieName[d] + " ";

  // Note the first edge of each link reset
  bool sampled_low = !t.i_lnk_rst_n;
  if (sampled_low && !link_reset_sampled_[d]) link_reset_first_[d] = int64_t(link_edge_);
  link_reset_sampled_[d] = sampled_low;

  // Expect quiet outputs from that edge while the request lasts, and at least as long as the
  // link logic must stay in reset
  int64_t after = int64_t(link_edge_) - link_reset_first_[d];
  if (sampled_low || after <= kLinkResetCycles) {
    static const char *const kNames[] = {"o_phy_tx_valid", "o_phy_link_en", "o_irq",
                                         "o_ratio_load"};
    unsigned active = link_outputs(d);
    std::string seen;
    for (int b = 0; b < 4; b++) {
      if (active & (1u << b)) seen += std::string(seen.empty() ? "" : ", ") + kNames[b];
    }
    if (t.o_ratio_p != 0 || t.o_ratio_q != 0) {
      seen += std::string(seen.empty() ? "" : ", ") + "o_ratio_p or o_ratio_q";
    }
    if (!seen.empty()) {
      fail(where + seen + " not low " + std::to_string(after) +
           " link edges after the first edge that sampled i_lnk_rst_n low");
      return;
    }
  }

  // Expect a zero word whenever its valid is low
  if (!t.o_phy_tx_valid) {
    for (int k = 0; k < 16; k++) {
      if (t.o_phy_tx_data[k] != 0) {
        fail(where + "o_phy_tx_data is not zero while o_phy_tx_valid is low");
        return;
      }
    }
  }
}

// Expect the fabric ports closed at every edge that samples their reset low
void Bench::check_fabric_outputs(int d) {
  const Vmh_d2d &t = *dut_[d];
  if (t.i_fab_rst_n) return;
  if (t.o_msg_tx_ready || t.o_axis_tx_tready || t.o_msg_rx_valid || t.o_axis_rx_tvalid) {
    fail(std::string("die ") + kDieName[d] + " fabric ready or valid high in a fabric reset");
  }
}

// Expect no APB response at every edge that samples its reset low
void Bench::check_apb_outputs(int d) {
  const Vmh_d2d &t = *dut_[d];
  if (t.i_apb_rst_n) return;
  if (t.o_apb_pready || t.o_apb_pslverr) {
    fail(std::string("die ") + kDieName[d] + " PREADY or PSLVERR high in an APB reset");
  }
}

// Expect the ready and valid outputs of both fabric ports, and the receive data, to come from
// registers, so that none of them follows a valid or ready input of either port. Each input is
// flipped alone just before the edge, every output is compared with the value at the driven
// inputs, and the inputs are then restored. A two-state simulation sees a dependence only where
// it changes the output in the state at hand.
namespace {

struct PortOutputs {
  bool msg_ready, msg_valid, axis_ready, axis_valid;
  uint32_t receive[2][8];
  uint32_t receive_side;
};

PortOutputs port_outputs(const Vmh_d2d &t) {
  PortOutputs o;
  o.msg_ready = t.o_msg_tx_ready;
  o.msg_valid = t.o_msg_rx_valid;
  o.axis_ready = t.o_axis_tx_tready;
  o.axis_valid = t.o_axis_rx_tvalid;
  for (int k = 0; k < 8; k++) {
    o.receive[0][k] = t.o_msg_rx_data[k];
    o.receive[1][k] = t.o_axis_rx_tdata[k];
  }
  o.receive_side = uint32_t(t.o_msg_rx_len) | uint32_t(t.o_axis_rx_tkeep) << 2 |
                   uint32_t(t.o_axis_rx_tlast) << 6;
  return o;
}

}  // namespace

void Bench::check_port_registers(int d) {
  Vmh_d2d &t = *dut_[d];
  CData *inputs[] = {&t.i_msg_tx_valid, &t.i_axis_tx_tvalid, &t.i_msg_rx_ready,
                     &t.i_axis_rx_tready};
  const char *input_names[] = {"i_msg_tx_valid", "i_axis_tx_tvalid", "i_msg_rx_ready",
                               "i_axis_rx_tready"};

  // Take the outputs at the driven inputs
  t.eval();
  const PortOutputs base = port_outputs(t);
  port_probes[d]++;
  if (base.msg_ready) port_probes_ready[d]++;
  if (base.msg_valid) port_probes_valid[d]++;
  if (base.axis_ready) port_probes_tready[d]++;
  if (base.axis_valid) port_probes_tvalid[d]++;

  // Flip each input alone and compare
  std::string changed;
  int culprit = -1;
  for (int i = 0; i < 4 && culprit < 0; i++) {
    const CData driven = *inputs[i];
    *inputs[i] = CData(!driven);
    t.eval();
    const PortOutputs flipped = port_outputs(t);
    *inputs[i] = driven;
    if (flipped.msg_ready != base.msg_ready) changed = "o_msg_tx_ready";
    else if (flipped.axis_ready != base.axis_ready) changed = "o_axis_tx_tready";
    else if (flipped.msg_valid != base.msg_valid) changed = "o_msg_rx_valid";
    else if (flipped.axis_valid != base.axis_valid) changed = "o_axis_rx_tvalid";
    else if (memcmp(flipped.receive, base.receive, sizeof base.receive) != 0 ||
             flipped.receive_side != base.receive_side) {
      changed = "the receive data, length, TKEEP or TLAST";
    }
    if (!changed.empty()) culprit = i;
  }

  // Restore the driven inputs
  t.eval();
  if (culprit >= 0) {
    fail(std::string("die ") + kDieName[d] + " at the fabric edge at t=" + now_.str() + ": " +
         changed + " changes when " + input_names[culprit] + " changes from " +
         std::to_string(int(*inputs[culprit])));
  }
}

void Bench::phy_capture(int d) {
  Vmh_d2d &t = *dut_[d];
  own_word_[d] = kNoWord;
  own_bringup_replay_[d] = false;

  // Skip words only in the power-on reset, whose outputs are unknown. A later
  // request is latched, so the link logic keeps sending until its internal reset.
  bool power_on = in_reset_[d] && resets_applied_[d][kLink] == 0;
  if (power_on || !t.o_phy_tx_valid) return;

  PhyWord w;
  w.due = link_edge_ + uint64_t(cfg_.delay);
  for (int k = 0; k < 16; k++) {
    uint32_t v = t.o_phy_tx_data[k];
    for (int b = 0; b < 4; b++) w.bytes[4 * k + b] = uint8_t(v >> (8 * b));
  }

  // Check the word as sent
  std::string prefix = std::string("word from die ") + kDieName[d] + ": ";
  if (!mh::flit_crc_ok(w.bytes)) {
    char text[96];
    snprintf(text, sizeof text, "CRC field %02x%02x%02x%02x, zlib crc32 %08x", w.bytes[63],
             w.bytes[62], w.bytes[61], w.bytes[60], mh::flit_crc(w.bytes));
    fail(prefix + text);
    return;
  }
  mh::Flit f = mh::flit_decode(w.bytes);
  uint64_t new_before = wire[d]->new_flits;
  check_nul_seq(d, f);
  if (failed_) return;
  std::string err = mh::flit_check(f);
  if (err.empty()) err = wire[d]->word(f, *wire[1 - d], strict_nul_seq);
  if (!err.empty()) {
    fail(prefix + err + "\n  " + mh::flit_str(f));
    return;
  }
  received[d]->own_word(f);
  bool new_flit = wire[d]->new_flits > new_before;

  // Note the state that the word shows, and the bring-up replay request of a first NUL
  own_word_[d] = f.init() ? kInitWord : kActiveWord;
  own_bringup_replay_[d] = !f.init() && last_word_init_[d] && !wire[d]->fresh_bring_up &&
                           !wire[1 - d]->fresh_bring_up;

  // Keep sequenced flits and NULs for tests that follow the packer, a NUL as a replay when it
  // does not carry the next new seq
  if (record_flits && (f.sequenced() || f.nul())) {
    bool replay = f.nul() ? f.seq != wire[d]->next_seq() : !new_flit;
    flits[d].push_back(FlitRecord{link_edge_, f.n0, f.ends, f.cred0, replay, f.nul()});
  }

  // Note an INIT that follows active words while the link enable stayed high
  if (f.init() && !last_word_init_[d] && link_en_steady_[d]) {
    init_restarts[d]++;
    printf("  die %s restarts bring-up at link cycle %llu without dropping its link enable\n",
           kDieName[d], (unsigned long long)link_edge_);
  }
  last_word_init_[d] = f.init();
  if (!f.init()) link_en_steady_[d] = true;
  if (!phy_up_) return;

  // Corrupt the word when the case asks for it, and never let it pass the CRC
  words_sent_[d]++;
  w.nak = f.nak;
  w.corrupt = corrupt_word(d, f, new_flit);
  if (w.corrupt) {
    do {
      int flips = 1 + int(rng() % 3);
      for (int i = 0; i < flips; i++) {
        int bit = int(rng() % 512);
        w.bytes[bit / 8] ^= uint8_t(1u << (bit % 8));
      }
    } while (mh::flit_crc_ok(w.bytes));
    words_corrupted[d]++;
  }
  // Note where each replay run starts, at its leading NUL, and whether a NAK started it. Every
  // good NAK starts or restarts a run a few link cycles after it arrives, so two NAKs that
  // arrive within that delay start two runs, and each run is given the oldest NAK not yet
  // answered. A NAK that started no run, because nothing was outstanding, is dropped after the
  // delay so that it cannot claim a later timeout run.
  bool fresh = new_flit || (f.nul() && f.seq == wire[d]->next_seq());
  const uint64_t nak_to_replay = 8;
  std::deque<uint64_t> &naks = naks_unanswered_[d];
  while (!naks.empty() && naks.front() + nak_to_replay < link_edge_) naks.pop_front();
  if (!fresh && f.nul()) {
    replay_runs[d].push_back(ReplayRun{link_edge_, !naks.empty()});
    if (!naks.empty()) naks.pop_front();
    check_replay_timer(d);
    replay_open_[d] = true;
  }

  // Hold the replay timer at zero until the replay has sent its last word
  if (replay_open_[d] && fresh) {
    timer_restart_[d] = replay_last_[d] + 1;
    replay_open_[d] = false;
  } else if (replay_open_[d]) {
    replay_last_[d] = link_edge_;
  }
  if (new_flit && f.seq == (acked_view_[d] + 1) % mh::kSeqMod) timer_restart_[d] = link_edge_;
  follow_recoveries(d, f, w.corrupt, fresh);
  if (w.corrupt && !f.init()) w.recovery = recoveries.size() - 1;
  phy_[1 - d].push_back(w);
}

// Follow each good NAK word delivered to the die to the cycle that checks it, one link cycle after
// the edge that samples it. The next new seq of that cycle shows once the die's word of the
// following edge is on the wire, and the die's state in that cycle once the word after it is.
void Bench::classify_naks(int d) {
  while (!pending_naks_[d].empty()) {
    PendingNak &nak = pending_naks_[d].front();
    if (link_edge_ == nak.delivered + 1) nak.next_seq = wire[d]->next_seq();
    if (link_edge_ < nak.delivered + 2) return;

    // Count the NAK when the die is active in the check cycle and no bring-up replay request
    // takes its place
    bool acted = own_word_[d] == kActiveWord && !own_bringup_replay_[d];
    if (acted) {
      nak_acted[d]++;
      if (nak.next_seq >= 0 && (nak.ack + 1) % mh::kSeqMod != nak.next_seq) {
        nak_with_outstanding[d]++;
        if (!dut_[d]->o_phy_link_en) nak_replays_unsent[d]++;
      }
    } else {
      if (own_word_[d] == kActiveWord) nak_under_request[d]++;
      printf("  die %s ignores a NAK delivered at link cycle %llu, %s\n", kDieName[d],
             (unsigned long long)nak.delivered,
             own_word_[d] == kActiveWord ? "which meets its bring-up replay request"
                                         : "because it is not active");
    }
    pending_naks_[d].pop_front();
  }
}

// Expect the sequenced word after a NUL to carry the NUL's seq, which names the next sequenced
// flit. A replay may skip flits acknowledged meanwhile, so a later seq is accepted when an ack
// that the die received since shortly before the NUL covers every flit skipped. An INIT ends
// the expectation, because a retrain closes the transmit path after a replay's leading NUL.
void Bench::check_nul_seq(int d, const mh::Flit &f) {
  // Link cycles from an ack's arrival until a word that the die sends must reflect it
  const uint64_t kAckMargin = 8;
  auto distance = [](int from, int to) { return (to - from + mh::kSeqMod) % mh::kSeqMod; };
  if (f.init()) {
    nul_open_[d] = false;
    return;
  }
  // Take a NUL that moves ahead of the open one like a sequenced word, since the flits between
  // never went out, and a NUL at or behind it as the start of a new expectation
  int sent = distance(nul_seq_[d], wire[d]->next_seq());
  int skipped = distance(nul_seq_[d], f.seq);
  bool ahead = nul_open_[d] && skipped > 0 && skipped <= sent;
  if (f.nul() && !ahead) {
    nul_open_[d] = true;
    nul_seq_[d] = f.seq;
    nul_cycle_[d] = link_edge_;
    return;
  }
  if (!nul_open_[d] || !(f.sequenced() || f.nul())) return;
  nul_open_[d] = false;
  if (f.seq == nul_seq_[d]) {
    nuls_followed[d]++;
    return;
  }

  // Allow a skip over flits that an ack received meanwhile covers
  bool covered = false;
  for (const auto &ack : acks_in_[d]) {
    if (ack.first + kAckMargin < nul_cycle_[d]) continue;
    int reach = distance(nul_seq_[d], (ack.second + 1) % mh::kSeqMod);
    if (reach >= skipped && reach <= sent) covered = true;
  }
  if (covered && skipped <= sent) {
    nuls_skipped[d]++;
    if (f.nul()) {
      nul_open_[d] = true;
      nul_seq_[d] = f.seq;
      nul_cycle_[d] = link_edge_;
    }
    return;
  }
  fail(std::string("die ") + kDieName[d] + " sent a NUL with seq " + std::to_string(nul_seq_[d]) +
       " at link cycle " + std::to_string(nul_cycle_[d]) + ", but its next " +
       (f.nul() ? "NUL" : "sequenced word") + " has seq " + std::to_string(f.seq) +
       " and no ack it received covers the flits between");
}

// Expect a replay that no NAK started to come REPLAY_TIMEOUT link cycles after the replay
// timer last restarted, at the end of a replay, an ack that advanced or a flit sent with none
// outstanding. The margin covers the pipeline between the wire and the timer.
void Bench::check_replay_timer(int d) {
  const int64_t margin = 8;
  const ReplayRun &run = replay_runs[d].back();
  int64_t waited = int64_t(run.start) - int64_t(timer_restart_[d]);
  timer_restart_[d] = run.start;
  if (cfg_.replay_timeout == 0 || run.by_nak || !link_active()) return;
  if (waited >= cfg_.replay_timeout - margin && waited <= cfg_.replay_timeout + margin) return;
  violation(std::string("die ") + kDieName[d] + " replay without a NAK started " +
            std::to_string(waited) + " link cycles after its replay timer last restarted, " +
            "REPLAY_TIMEOUT is " + std::to_string(cfg_.replay_timeout));
}

// Open a recovery at a corrupted word. It is acked once the receiver's ack covers its flit,
// and closed at the sender's first word after that which is not part of a replay, once every
// NAK the receiver sent meanwhile has been answered.
void Bench::follow_recoveries(int d, const mh::Flit &f, bool corrupt, bool fresh) {
  auto distance = [](int from, int to) { return (to - from + mh::kSeqMod) % mh::kSeqMod; };

  // Remember a lost NUL, which may lead the replay that the next word starts
  bool lead_lost = lead_nul_lost_[d] && lead_nul_seq_[d] == f.seq && f.sequenced();
  lead_nul_lost_[d] = f.nul() && corrupt;
  lead_nul_seq_[d] = f.seq;
  if (f.init()) return;

  // Note the receiver's NAKs and acks, the copy of the flit that the receiver took, and the end
  // of the sender's replays. A NAK is answered once its sender has replayed after it arrived,
  // or had nothing to replay then.
  for (Recovery &r : recoveries) {
    if (r.closed != UINT64_MAX) continue;
    if (r.sender == d) {
      bool copy = !fresh && f.sequenced() && f.seq == r.seq && !corrupt;
      if (copy && r.acked == UINT64_MAX && !replay_runs[d].empty()) {
        r.copy_run = replay_runs[d].size() - 1;
      }
      bool all_answered = true;
      for (size_t n = 0; n < r.naks.size(); n++) {
        if (r.naks[n].second || r.nak_answered[n]) continue;
        bool arrived = link_edge_ > r.naks[n].first + uint64_t(cfg_.delay);
        bool nothing = fresh && (r.nak_acks[n] + 1) % mh::kSeqMod == f.seq;
        r.nak_answered[n] = arrived && (!fresh || nothing);
        all_answered = all_answered && r.nak_answered[n];
      }
      if (r.acked != UINT64_MAX && fresh && all_answered) r.closed = link_edge_;
      continue;
    }
    if (f.nak) {
      r.naks.emplace_back(link_edge_, corrupt);
      r.nak_acks.push_back(f.ack);
      r.nak_answered.push_back(false);
    }
    if (r.named && r.acked == UINT64_MAX &&
        distance(r.base_ack, f.ack) >= distance(r.base_ack, r.seq)) {
      r.acked = link_edge_;
    }
  }
  if (f.nak) last_nak_ack_[d] = f.ack;
  if (!corrupt) return;

  // Name the flit that the receiver must accept. A NUL carries no flit and a duplicate one
  // that was accepted, so theirs is named when the word reaches the receiver.
  Recovery r;
  r.sender = d;
  r.sent = link_edge_;
  r.base_ack = wire[1 - d]->ack_seen();
  r.nul = f.nul();
  int ahead = distance(r.base_ack, f.seq);
  bool outstanding = !r.nul && ahead >= 1 && ahead < distance(r.base_ack, wire[d]->next_seq());
  r.seq = outstanding ? f.seq : (r.base_ack + 1) % mh::kSeqMod;
  r.named = outstanding;

  // A lost replay of the flit that the receiver's last NAK asked for gets no second NAK only
  // when the NUL leading that replay was lost too, because a good one at exp ends the episode
  int nak_ack = last_nak_ack_[1 - d];
  r.nak_spent = outstanding && nak_ack >= 0 && r.base_ack == nak_ack &&
                r.seq == (nak_ack + 1) % mh::kSeqMod && f.seq == r.seq && lead_lost;
  recoveries.push_back(r);
}

// Put a word of the testbench's own ahead of the next word due at a die
void Bench::inject_word(int die, const uint8_t bytes[mh::kFlitBytes]) {
  PhyWord w;
  w.due = link_edge_ + 1;
  w.corrupt = false;
  w.nak = false;
  w.injected = true;
  std::copy(bytes, bytes + mh::kFlitBytes, w.bytes);
  phy_[die].push_front(w);
  wire[1 - die]->injected++;
  printf("  injecting a word to die %s at link cycle %llu\n", kDieName[die],
         (unsigned long long)link_edge_);
}

// Pick the words to corrupt: at a rate, by index, or aimed at a chosen kind of word
bool Bench::corrupt_word(int d, const mh::Flit &f, bool new_flit) {
  if (cfg_.corrupt_rate > 0.0 && uniform() < cfg_.corrupt_rate) return true;
  if (corrupt_all_[d]) return true;
  const std::vector<uint64_t> &chosen = cfg_.corrupt_words[d];
  if (std::find(chosen.begin(), chosen.end(), words_sent_[d]) != chosen.end()) return true;

  // Aim at the next new flit
  if (new_flit && aim_new_[d] > 0) {
    aim_new_[d]--;
    aimed_cycle[d] = link_edge_;
    printf("  corrupting seq %d from die %s at link cycle %llu\n", f.seq, kDieName[d],
           (unsigned long long)link_edge_);
    return true;
  }

  // Aim at INIT words during bring-up
  if (f.init() && cfg_.corrupt_inits[d] > 0) {
    cfg_.corrupt_inits[d]--;
    inits_corrupted[d]++;
    printf("  corrupting an INIT from die %s at link cycle %llu\n", kDieName[d],
           (unsigned long long)link_edge_);
    return true;
  }

  // Aim at every n-th cleaned INIT of the first bring-up after the link was active
  int every = cfg_.corrupt_cleaned[d];
  if (every > 0 && !cleaned_aim_done_[d] && wire[d]->bringing_up) {
    if (f.init() && f.init_cleaned() && ++cleaned_inits_[d] % uint64_t(every) == 0) {
      printf("  corrupting cleaned INIT %llu from die %s at link cycle %llu\n",
             (unsigned long long)cleaned_inits_[d], kDieName[d], (unsigned long long)link_edge_);
      return true;
    }
  }
  if (every > 0 && cleaned_inits_[d] > 0 && !f.init()) cleaned_aim_done_[d] = true;

  // Aim at the last sequence number before the wrap, spaced to let each replay finish
  bool spaced = link_edge_ >= last_aimed_ + 500;
  if (spaced && new_flit && f.seq == mh::kSeqMod - 1 && cfg_.corrupt_wraps > 0) {
    cfg_.corrupt_wraps--;
    wraps_corrupted[d]++;
    last_aimed_ = link_edge_;
    printf("  corrupting seq 63 from die %s at link cycle %llu\n", kDieName[d],
           (unsigned long long)link_edge_);
    return true;
  }

  // Aim at the tail of a split message and at a NAK
  if (spaced && cfg_.corrupt_split_tails > 0 && wire[d]->split_tail) {
    cfg_.corrupt_split_tails--;
    last_aimed_ = link_edge_;
    printf("  corrupting a split message tail from die %s at link cycle %llu\n", kDieName[d],
           (unsigned long long)link_edge_);
    return true;
  }
  if (cfg_.corrupt_naks > 0 && f.nak && link_edge_ != last_aimed_) {
    cfg_.corrupt_naks--;
    printf("  corrupting a NAK from die %s at link cycle %llu\n", kDieName[d],
           (unsigned long long)link_edge_);
    return true;
  }
  return false;
}

// Resets and deferred checks

void Bench::reset(int die, Domain domain, uint64_t link_cycles, bool at_once) {
  reset_until_[die][domain] = link_edge_ + link_cycles;

  // Drive a link reset at once when asked, so that the next link edge samples it
  if (domain == kLink && at_once) {
    apply_link_reset(die);
    dut_[die]->eval();
    return;
  }

  // Count a link reset from the edge after the next one, the first to sample it low
  reset_request_[die][domain] = true;
  if (domain == kLink) reset_until_[die][domain]++;
  if (domain == kFabric) crossing_stop_[die] = 0;
}

// Offer a transfer on every fabric port in the first fabric cycle after the next reset of
// the domain ends, and for a link reset in the first cycle the ports may accept again
void Bench::offer_after_reset(int die, Domain domain) {
  PortOffer &o = offers[die];
  o = PortOffer();
  o.armed = true;
  o.domain = domain;
  o.applied = resets_applied_[die][domain];
}

bool Bench::offer_due(int d, const Rat &edge) const {
  const PortOffer &o = offers[d];
  if (!o.armed || resets_applied_[d][o.domain] <= o.applied || reset_on_[d][o.domain]) {
    return false;
  }
  if (o.domain != kLink) return true;
  if (in_reset_[d]) return false;

  // Ports reopen after the first sync pulse out of reset, at the next boundary until it is seen
  if (!await_sync_[d]) return link_reopen_[d] < edge;
  FabricClock c = fabric[d];
  int64_t earliest = std::max(int64_t(next_link_), int64_t(link_leave_min_[d]) - 1);
  while (!(c.index == 0 && c.start >= earliest)) c.advance();
  return Rat(c.start + 1) < edge;
}

void Bench::record_offer(int d) {
  PortOffer &o = offers[d];
  o.armed = false;
  o.seen = true;
  o.link_cycle = link_edge_;
  o.time = now_;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    o.tx_valid[ch] = tx[d][ch].valid;
    o.tx_fire[ch] = tx[d][ch].fire;
    o.rx_ready[ch] = rx[d][ch].ready;
    o.rx_valid[ch] = rx[d][ch].pre_valid;
    o.rx_fire[ch] = rx[d][ch].fire;
  }
}

void Bench::violation(const std::string &what) {
  char where[64];
  snprintf(where, sizeof where, "link cycle %llu: ", (unsigned long long)link_edge_);
  if (violations_.size() < 20) printf("VIOLATION %s%s\n", where, what.c_str());
  violations_.push_back(where + what);
}

// Fabric ports

bool Bench::tx_ready(int d, int ch) const {
  const Vmh_d2d &t = *dut_[d];
  return ch == mh::kChMsg ? t.o_msg_tx_ready : t.o_axis_tx_tready;
}

mh::Msg Bench::rx_sample(int d, int ch) const {
  const Vmh_d2d &t = *dut_[d];
  mh::Msg m;
  if (ch == mh::kChMsg) {
    get_beats(t.o_msg_rx_data, m.data.data());
    m.len = t.o_msg_rx_len;
    return m;
  }
  get_beats(t.o_axis_rx_tdata, m.data.data());
  unsigned keep = t.o_axis_rx_tkeep;
  m.last = t.o_axis_rx_tlast;
  if (keep == 0) {
    m.nul = true;
    m.len = 0;
  } else {
    m.len = __builtin_popcount(keep) - 1;
    if (keep != (1u << (m.len + 1)) - 1) m.len = -1;
  }
  return m;
}

void Bench::pre_fabric(int d) {
  const Vmh_d2d &t = *dut_[d];
  bool in_reset = !t.i_fab_rst_n;
  bool link_held = link_reset_from_[d] <= now_ && now_ <= link_reset_to_[d];
  for (int ch = 0; ch < mh::kChannels; ch++) {
    TxPort &tp = tx[d][ch];
    tp.fire = tp.valid && tx_ready(d, ch) && !in_reset;
    if (tp.fire && link_held) {
      violation(std::string("die ") + kDieName[d] + " " + kChannelName[ch] +
                " port accepted a transfer at t=" + now_.str() +
                " while its link domain was in reset or before the first sync pulse after it");
    }
    RxPort &rp = rx[d][ch];
    rp.pre_valid = !in_reset && (ch == mh::kChMsg ? t.o_msg_rx_valid : t.o_axis_rx_tvalid);
    rp.fire = rp.pre_valid && rp.ready;
    if (rp.pre_valid) rp.pre_msg = rx_sample(d, ch);
  }

  // Count closed-port cycles with a transfer offered on both transmit ports
  if (link_held && tx[d][mh::kChMsg].valid && tx[d][mh::kChStr].valid) held_offers[d]++;
  // The APB clock is unrelated, so after an APB reset the first edge the bench drives counts
  bool driven = offers[d].forced || offers[d].domain != kApb;
  if (!in_reset && driven && offer_due(d, now_)) record_offer(d);
}

void Bench::post_fabric(int d) {
  Vmh_d2d &t = *dut_[d];
  check_fabric_outputs(d);

  // Hold an access on every port through the reset, so the first edge out of it sees one
  auto hold_ports = [&] {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      TxPort &tp = tx[d][ch];
      if (!tp.valid && tp.cfg.enabled && tp.count < tp.cfg.limit) {
        new_message(d, ch);
        tp.valid = true;
      }
      drive_tx(d, ch);
      rx[d][ch].ready = true;
    }
    t.i_msg_rx_ready = rx[d][mh::kChMsg].ready;
    t.i_axis_rx_tready = rx[d][mh::kChStr].ready;
  };
  if (reset_on_[d][kFabric]) {
    if (link_edge_ >= reset_until_[d][kFabric]) {
      t.i_fab_rst_n = 1;
      reset_on_[d][kFabric] = false;
      if (resets_applied_[d][kFabric] > 0) {
        printf("  die %s fabric reset released at link cycle %llu\n", kDieName[d],
               (unsigned long long)link_edge_);
      }
    }
    hold_ports();
    return;
  }

  for (int ch = 0; ch < mh::kChannels; ch++) {
    std::string where = std::string("die ") + kDieName[d] + " " + kChannelName[ch] + " port: ";

    // Record an accepted message
    TxPort &tp = tx[d][ch];
    if (tp.fire) {
      mh::Msg m;
      if (ch == mh::kChMsg) {
        model[d][ch].accept(mh::msg_from_port(tp.data, tp.len), now_);
      } else if (mh::msg_from_stream(tp.data, tp.keep, tp.last, m)) {
        model[d][ch].accept(m, now_);
      } else {
        model[d][ch].drop_null();
      }
      tp.valid = false;
      tp.accepted++;
      Rat gap = now_ - tp.last_accept;
      if (tp.accepted > 1 && tp.max_gap < gap) tp.max_gap = gap;
      if (tp.accepted > 1 && tp.record_gaps) tp.gaps.emplace_back(tp.last_accept, now_);
      tp.last_accept = now_;
      last_progress = link_edge_;
    }

    // Check a delivered message against the model
    RxPort &rp = rx[d][ch];
    if (rp.fire) {
      if (rp.pre_msg.len < 0) {
        fail(where + "TKEEP is not a packed low mask");
        return;
      }
      if (ch == mh::kChStr && rp.pre_msg.nul && !rp.pre_msg.last) {
        fail(where + "null transfer presented without TLAST");
        return;
      }
      mh::ChannelModel::Entry entry;
      std::string err = model[1 - d][ch].deliver(rp.pre_msg, &entry);
      if (!err.empty()) {
        fail(where + err);
        return;
      }
      LatencySample s;
      s.die = d;
      s.channel = ch;
      s.id = entry.id;
      s.accept = entry.accept_time;
      s.beats = entry.msg.len + 1;
      s.visible = rp.visible;
      s.taken = now_;
      s.latency = rp.visible - entry.accept_time - Rat(cfg_.delay);
      s.low_latency = ch == mh::kChMsg && tx[1 - d][ch].cfg.ll_class >= 0 &&
                      int(entry.msg.data[0] & 7) == tx[1 - d][ch].cfg.ll_class;

      // Mark a message that became valid as the one before it left, which waited behind it
      s.queued = rp.delivered > 0 && !(rp.last_delivery < rp.visible);
      latencies.push_back(s);
      rp.delivered++;
      Rat gap = now_ - rp.last_delivery;
      if (rp.delivered > 1 && rp.max_gap < gap) rp.max_gap = gap;
      if (rp.delivered > 1 && rp.record_gaps) rp.gaps.emplace_back(rp.last_delivery, now_);
      rp.last_delivery = now_;
      last_progress = link_edge_;
    }

    // Keep an offered message stable until it is taken
    bool valid_now = ch == mh::kChMsg ? t.o_msg_rx_valid : t.o_axis_rx_tvalid;
    if (rp.pre_valid && !rp.fire) {
      if (!valid_now) {
        fail(where + "valid dropped before the transfer");
        return;
      }
      if (!(rx_sample(d, ch) == rp.pre_msg)) {
        fail(where + "data changed while valid and not ready");
        return;
      }
    }
    if (valid_now && (!rp.pre_valid || rp.fire)) rp.visible = now_;

    // Offer the next message and set ready
    drive_tx(d, ch);
    // Hold ready low for hold_length fabric edges of every hold_period. The random draw comes
    // first to keep the draws of cases without holds unchanged.
    bool held = rp.cfg.hold_period > 0 &&
                (fabric_edges[d] + uint64_t(rp.cfg.hold_offset)) % uint64_t(rp.cfg.hold_period) <
                    uint64_t(rp.cfg.hold_length);
    rp.ready = !rp.cfg.blocked && uniform() < rp.cfg.ready_rate && !held;
    if (ch == mh::kChMsg) {
      t.i_msg_rx_ready = rp.ready;
    } else {
      t.i_axis_rx_tready = rp.ready;
    }
  }

  // Apply a requested fabric reset only now, because this edge still sampled the reset high
  // and its transfers must be recorded first
  if (reset_request_[d][kFabric]) {
    reset_request_[d][kFabric] = false;
    reset_on_[d][kFabric] = true;
    resets_applied_[d][kFabric]++;
    t.i_fab_rst_n = 0;
    printf("  die %s fabric reset at link cycle %llu until %llu\n", kDieName[d],
           (unsigned long long)link_edge_, (unsigned long long)reset_until_[d][kFabric]);

    // Note the link edge from which the link side stops the crossings, the third after the
    // first fabric edge that samples the reset
    FabricClock sampled = fabric[d];
    sampled.advance();
    Rat first_low = sampled.next();
    crossing_stop_[d] = uint64_t(first_low.num / first_low.den) + 3;
    printf("  die %s fabric edge %s samples the reset, crossings stop at link cycle %llu\n",
           kDieName[d], first_low.str().c_str(), (unsigned long long)crossing_stop_[d]);
    hold_ports();
    return;
  }

  // Offer on every port at the next edge when it is the first one after an awaited reset
  FabricClock after = fabric[d];
  after.advance();
  if (!offer_due(d, after.next())) return;
  offers[d].forced = true;
  for (int ch = 0; ch < mh::kChannels; ch++) {
    TxPort &tp = tx[d][ch];
    if (!tp.valid && tp.cfg.enabled && tp.count < tp.cfg.limit) {
      new_message(d, ch);
      tp.valid = true;
    }
    drive_tx(d, ch);
    rx[d][ch].ready = true;
  }
  t.i_msg_rx_ready = 1;
  t.i_axis_rx_tready = 1;
}

void Bench::new_message(int d, int ch) {
  TxPort &tp = tx[d][ch];
  const TxSettings &c = tp.cfg;
  tp.count++;
  for (int b = 0; b < mh::kMsgBeats; b++) tp.data[b] = rng();
  uint64_t tag = uint64_t(d) << 55 | uint64_t(ch) << 54 | (tp.count & 0xffffffffffffull);
  int span = c.len_max - c.len_min + 1;
  int len = c.len_min + int(rng() % uint64_t(span));

  // Pick a message class, keeping the low-latency class for chosen messages
  if (ch == mh::kChMsg) {
    int cls = int(rng() % 8);
    if (c.ll_class >= 0) {
      if (uniform() < c.ll_rate) {
        cls = c.ll_class;
      } else if (cls == c.ll_class) {
        cls = (cls + 1) % 8;
      }
    }
    if (c.force_class >= 0) cls = c.force_class;
    tp.len = len;
    tp.data[0] = tag << 8 | (tp.data[0] & 0xf8) | uint64_t(cls);
    return;
  }

  // Build TKEEP and TLAST for a stream transfer
  if (uniform() < c.null_rate) {
    tp.keep = 0;
    tp.last = uniform() < 0.5;
    return;
  }
  if (uniform() < c.sparse_rate) {
    tp.keep = 1 + unsigned(rng() % 15);
  } else {
    tp.keep = (1u << (len + 1)) - 1;
  }
  tp.last = uniform() < c.last_rate;
  int first = __builtin_ctz(tp.keep);
  tp.data[first] = tag << 8 | (tp.data[first] & 0xff);

  // Granule packing makes the first kept granule beat 0, so its low bits carry the class
  if (c.force_class >= 0) tp.data[first] = (tp.data[first] & ~uint64_t(7)) | uint64_t(c.force_class);
}

void Bench::drive_tx(int d, int ch) {
  TxPort &tp = tx[d][ch];
  bool offer = !tp.valid && tp.cfg.enabled && tp.count < tp.cfg.limit;

  // Offer only for a chosen phase of the next fabric edge when one is set
  if (offer && tp.cfg.phase_period > 0) {
    FabricClock after = fabric[d];
    after.advance();
    offer = mh::rat_mod(after.next(), tp.cfg.phase_period) == tp.cfg.phase;
  }
  if (offer && uniform() < tp.cfg.rate) {
    new_message(d, ch);
    tp.valid = true;
  }
  Vmh_d2d &t = *dut_[d];
  if (ch == mh::kChMsg) {
    t.i_msg_tx_valid = tp.valid;
    put_beats(t.i_msg_tx_data, tp.data);
    t.i_msg_tx_len = tp.len;
  } else {
    t.i_axis_tx_tvalid = tp.valid;
    put_beats(t.i_axis_tx_tdata, tp.data);
    t.i_axis_tx_tkeep = tp.keep;
    t.i_axis_tx_tlast = tp.last;
  }
}

// APB

void Bench::pre_apb(int d) {
  const Vmh_d2d &t = *dut_[d];
  apb_[d].pre_ready = t.o_apb_pready;
  apb_[d].pre_slverr = t.o_apb_pslverr;
  apb_[d].pre_rdata = t.o_apb_prdata;
}

void Bench::post_apb(int d) {
  Vmh_d2d &t = *dut_[d];
  ApbPort &a = apb_[d];
  check_apb_outputs(d);

  // Apply a requested APB reset, which ends an access in progress
  if (reset_request_[d][kApb]) {
    reset_request_[d][kApb] = false;
    reset_on_[d][kApb] = true;
    resets_applied_[d][kApb]++;
    t.i_apb_rst_n = 0;
    t.i_apb_psel = 0;
    t.i_apb_penable = 0;
    printf("  die %s APB reset at link cycle %llu until %llu\n", kDieName[d],
           (unsigned long long)link_edge_, (unsigned long long)reset_until_[d][kApb]);
    if (a.state != 0) {
      ApbResult r;
      r.write = a.queue.front().write;
      r.addr = a.queue.front().addr;
      r.aborted = true;
      r.start = a.start;
      r.end = link_edge_;
      apb_results[d].push_back(r);
      a.queue.pop_front();
      a.state = 0;
      printf("  die %s APB access to 0x%03x cut off by the reset\n", kDieName[d], r.addr);
    }
    return;
  }

  // Release the reset, and start a queued access in the first cycle after it
  if (reset_on_[d][kApb]) {
    if (link_edge_ < reset_until_[d][kApb]) return;
    t.i_apb_rst_n = 1;
    reset_on_[d][kApb] = false;
    if (resets_applied_[d][kApb] > 0) {
      printf("  die %s APB reset released at link cycle %llu\n", kDieName[d],
             (unsigned long long)link_edge_);
    }
  }

  // Finish the access phase
  if (a.state == 2 && a.pre_ready) {
    ApbResult r;
    r.write = a.queue.front().write;
    r.addr = a.queue.front().addr;
    r.rdata = a.pre_rdata;
    r.slverr = a.pre_slverr;
    r.start = a.start;
    r.end = link_edge_;
    if ((r.write || r.slverr) && r.rdata != 0) {
      char text[128];
      snprintf(text, sizeof text, "die %s PRDATA 0x%08x in the PREADY cycle of a %s to 0x%03x",
               kDieName[d], r.rdata, r.slverr ? "refused access" : "write", r.addr);
      fail(text);
    }
    apb_results[d].push_back(r);
    a.queue.pop_front();
    a.state = 0;
    t.i_apb_psel = 0;
    t.i_apb_penable = 0;
  } else if (a.state == 1) {
    t.i_apb_penable = 1;
    a.state = 2;
  }

  // Start the next setup phase
  if (a.state == 0 && !a.queue.empty()) {
    const ApbRequest &r = a.queue.front();
    t.i_apb_psel = 1;
    t.i_apb_penable = 0;
    t.i_apb_pwrite = r.write;
    t.i_apb_paddr = r.addr;
    t.i_apb_pwdata = r.wdata;
    t.i_apb_pstrb = r.write ? 0xf : 0;
    t.i_apb_pprot = 0;
    a.state = 1;
    a.start = link_edge_;
  }
}

void Bench::apb_queue(int d, bool write, uint32_t addr, uint32_t wdata) {
  apb_[d].queue.push_back(ApbRequest{write, addr, wdata});
}

bool Bench::apb(int d, bool write, uint32_t addr, uint32_t wdata, uint32_t *rdata, bool *slverr) {
  char what[64];
  snprintf(what, sizeof what, "APB %s of 0x%03x on die %s", write ? "write" : "read", addr,
           kDieName[d]);
  if (!run_until([&] { return apb_idle(d); }, 4000, what)) return false;
  size_t before = apb_results[d].size();
  apb_queue(d, write, addr, wdata);
  if (!run_until([&] { return apb_results[d].size() > before; }, 4000, what)) return false;
  const ApbResult &r = apb_results[d].back();
  if (r.aborted) {
    fail(std::string(what) + " was cut off by an APB reset");
    return false;
  }
  if (rdata) *rdata = r.rdata;
  if (slverr) *slverr = r.slverr;
  return true;
}

// Test helpers

int Bench::aims_left() const {
  return cfg_.corrupt_split_tails + cfg_.corrupt_naks + cfg_.corrupt_inits[0] +
         cfg_.corrupt_inits[1] + cfg_.corrupt_wraps + aim_new_[0] + aim_new_[1];
}

// Credits a sender holds as the wire shows them: returned to it less messages it started
int64_t Bench::remote_credits(int sender, int ch) const {
  return int64_t(wire[1 - sender]->returned[ch]) - int64_t(wire[sender]->started[ch]);
}

// Tell whether a recovery is open for a flit that has been sent, which an idle link ends
bool Bench::recovering() const {
  auto distance = [](int from, int to) { return (to - from + mh::kSeqMod) % mh::kSeqMod; };
  for (const Recovery &r : recoveries) {
    if (r.closed != UINT64_MAX) continue;
    if (distance(r.base_ack, r.seq) < distance(r.base_ack, wire[r.sender]->next_seq())) {
      return true;
    }
  }
  return false;
}

bool Bench::link_active() const { return wire[0]->active_seen && wire[1]->active_seen; }

bool Bench::credits_ready() const {
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      if (wire[d]->returned[ch] < uint64_t(mh::kRxCredits)) return false;
    }
  }
  return true;
}

uint64_t Bench::outstanding() const {
  uint64_t n = 0;
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) n += model[d][ch].undelivered();
  }
  return n;
}

bool Bench::idle() const {
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      if (tx[d][ch].valid) return false;
    }
  }
  return outstanding() == 0;
}

void Bench::stop_traffic() {
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) tx[d][ch].cfg.enabled = false;
  }
}

bool Bench::drain(uint64_t limit) {
  stop_traffic();
  for (int d = 0; d < kDies; d++) {
    for (int ch = 0; ch < mh::kChannels; ch++) {
      rx[d][ch].cfg.blocked = false;
      rx[d][ch].cfg.ready_rate = 1.0;
      rx[d][ch].cfg.hold_period = 0;
    }
  }
  last_progress = link_edge_;
  return run_until([this] { return idle(); }, limit, "every accepted message to be delivered");
}

}  // namespace tb
