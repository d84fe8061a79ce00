// Two-controller testbench for mh_lane_repair

#include "lane_bench.h"

#include <algorithm>
#include <cctype>
#include <cstdarg>
#include <cstdio>

namespace lane {

const char *const kSideName[kSides] = {"A", "B"};

namespace {

constexpr int64_t kLinkPeriod = 100;
constexpr int kPowerOnReset = 8;

std::string lower(const char *name) {
  std::string text(name);
  for (char &c : text) c = char(std::tolower(static_cast<unsigned char>(c)));
  return text;
}

template <typename Wide>
uint32_t lane_word(const Wide &port, int lane) {
  return port[lane];
}

}  // namespace

Bench::Bench(const BenchConfig &cfg, VerilatedContext *ctx) : rng(cfg.seed), cfg_(cfg), ctx_(ctx) {
  // Keep assertions off until the power-on resets have been sampled, because the
  // logic starts from a random state
  ctx_->assertOn(false);
  for (int s = 0; s < kSides; s++) {
    dut_[s] = std::make_unique<Vmh_lane_repair>(ctx_, s == 0 ? "side_a" : "side_b");
    cfg_.phy[s].lanes = kLanes;
    phy_[s] = std::make_unique<LanePhy>(cfg_.phy[s], cfg.seed * 7919 + s);
    next_apb_[s] = cfg_.apb_offset[s];
    link_reset_left_[s] = kPowerOnReset;
    apb_reset_left_[s] = 4;

    Vmh_lane_repair &t = *dut_[s];
    t.i_lnk_clk = 0;
    t.i_apb_clk = 0;
    t.i_lnk_rst_n = 0;
    t.i_apb_rst_n = 0;
    t.i_tx_valid = 0;
    t.i_link_en = 0;
    t.i_lane_rx_ok = 0;
    t.i_apb_psel = 0;
    t.i_apb_penable = 0;
    t.i_apb_pwrite = 0;
    t.i_apb_paddr = 0;
    t.i_apb_pwdata = 0;
    t.i_apb_pstrb = 0;
    t.i_apb_pprot = 0;
    for (int w = 0; w < 16; w++) t.i_tx_data[w] = 0;
    for (int l = 0; l < kLanes; l++) t.i_lane_rx_data[l] = 0;
  }
  for (int s = 0; s < kSides; s++) dut_[s]->eval();
}

Bench::~Bench() {
  for (int s = 0; s < kSides; s++) dut_[s]->final();
}

void Bench::fail(const std::string &what) {
  if (failed_) return;
  failed_ = true;
  printf("ERROR %s: link cycle %llu: %s\n", cfg_.name.c_str(), (unsigned long long)cycle_,
         what.c_str());
  fflush(stdout);
}

void Bench::note(const char *format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("  %7llu  %s\n", (unsigned long long)cycle_, text);
  fflush(stdout);
}

void Bench::cover(const std::string &name) {
  if (!covered_.insert(name).second) return;
  printf("COVER %s\n", name.c_str());
  fflush(stdout);
}

// Event loop

void Bench::cycle() {
  int64_t link_tick = int64_t(cycle_) * kLinkPeriod;
  for (;;) {
    int side = -1;
    for (int s = 0; s < kSides; s++) {
      if (next_apb_[s] < link_tick && (side < 0 || next_apb_[s] < next_apb_[side])) side = s;
    }
    if (side < 0) break;
    tick_ = next_apb_[side];
    ctx_->time(uint64_t(tick_));
    apb_edge(side);
    next_apb_[side] += cfg_.apb_period[side];
  }
  tick_ = link_tick;
  ctx_->time(uint64_t(tick_));
  link_edge();
  cycle_++;
  if (ctx_->gotError() || ctx_->gotFinish()) fail("the RTL stopped the simulation (assertion)");
  if (cycle_ > cfg_.watchdog) fail("watchdog: the case ran past its cycle limit");
}

bool Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !failed_; i++) cycle();
  return !failed_;
}

bool Bench::run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what) {
  for (uint64_t i = 0; i < limit && !failed_; i++) {
    if (done()) return true;
    cycle();
  }
  if (!failed_ && !done()) fail("timed out after " + std::to_string(limit) + " cycles waiting for " + what);
  return !failed_;
}

bool Bench::both_in_data() const {
  return dut_[0]->o_rx_valid && dut_[1]->o_rx_valid && track_[0].tx_data && track_[1].tx_data;
}

// APB

void Bench::apb_edge(int s) {
  Vmh_lane_repair &t = *dut_[s];
  ApbPort &a = apb_[s];
  bool ready = t.o_apb_pready;
  bool slverr = t.o_apb_pslverr;
  uint32_t rdata = t.o_apb_prdata;
  bool in_reset = !t.i_apb_rst_n;

  // PREADY and PSLVERR low from the first edge that sampled the APB reset
  if (apb_reset_sampled_[s] && (ready || slverr)) {
    char text[120];
    snprintf(text, sizeof text, "%s: PREADY %d PSLVERR %d after an APB edge that sampled the APB reset",
             kSideName[s], int(ready), int(slverr));
    fail(text);
  }
  apb_reset_sampled_[s] = in_reset;

  t.i_apb_clk = 1;
  for (int d = 0; d < kSides; d++) dut_[d]->eval();
  apb_edges_[s]++;

  // Finish the access whose PREADY this edge sampled
  if (!in_reset && a.phase == 2 && ready) {
    if ((a.queue.front().write || slverr) && rdata != 0) {
      char text[120];
      snprintf(text, sizeof text, "%s: PRDATA 0x%08x in the PREADY cycle of a %s to 0x%03x",
               kSideName[s], rdata, slverr ? "refused access" : "write", a.queue.front().addr);
      fail(text);
    }
    ApbRequest done = a.queue.front();
    a.queue.pop_front();
    a.phase = 0;
    access_end_[s] = cycle_;
    if (done.write && done.addr == kRegCtrl && (done.wdata & 1) && !slverr) retrain_done_[s] = cycle_;
    if (done.done) done.done(rdata, slverr);
  }

  // Start an armed APB reset once the access has been driven in its phase
  if (cut_phase_[s] != 0 && a.phase == cut_phase_[s]) {
    cut_phase_[s] = 0;
    apb_reset(s, cut_cycles_[s], nullptr, &cut_bus_[s]);
  }

  // Apply or release the APB reset, dropping any access it cuts short
  if (apb_reset_left_[s] > 0) {
    apb_reset_left_[s]--;
    t.i_apb_rst_n = 0;
    t.i_apb_psel = 0;
    t.i_apb_penable = 0;

    // Drive another access onto the bus while PSEL is low, when the case asks
    if (apb_bus_pending_[s]) {
      const ApbRequest &bus = apb_bus_[s];
      t.i_apb_pwrite = bus.write;
      t.i_apb_paddr = bus.addr;
      t.i_apb_pwdata = bus.wdata;
      t.i_apb_pstrb = bus.strb;
    }
    if (a.phase != 0) {
      note("%s: APB access to 0x%03x cut short by the APB reset", kSideName[s], a.queue.front().addr);
      a.queue.pop_front();
      a.phase = 0;
    }
  } else if (!t.i_apb_rst_n) {
    t.i_apb_rst_n = 1;
    apb_bus_pending_[s] = false;
    if (apb_first_pending_[s]) {
      apb_first_pending_[s] = false;
      a.queue.push_front(apb_first_[s]);
    }
  }

  // Drive the next phase
  if (t.i_apb_rst_n) {
    if (a.phase == 0 && !a.queue.empty()) {
      const ApbRequest &r = a.queue.front();
      t.i_apb_psel = 1;
      t.i_apb_penable = 0;
      t.i_apb_pwrite = r.write;
      t.i_apb_paddr = r.addr;
      t.i_apb_pwdata = r.write ? r.wdata : uint32_t(rng());
      t.i_apb_pstrb = r.write ? r.strb : 0;
      t.i_apb_pprot = uint8_t(rng() & 7);
      if (r.write && r.addr == kRegCtrl && (r.wdata & 1)) retrain_issued_[s] = cycle_;
      a.phase = 1;
      a.start = cycle_;
      access_start_[s] = cycle_;
    } else if (a.phase == 1) {
      t.i_apb_penable = 1;
      a.phase = 2;
    } else if (a.phase == 0) {
      t.i_apb_psel = 0;
      t.i_apb_penable = 0;
    }
  }
  t.i_apb_clk = 0;
  for (int d = 0; d < kSides; d++) dut_[d]->eval();
}

void Bench::apb_post(int side, const ApbRequest &request) { apb_[side].queue.push_back(request); }

bool Bench::access(int side, bool write, uint32_t addr, uint32_t wdata, uint8_t strb,
                   uint32_t &rdata, bool &slverr, uint64_t limit) {
  bool finished = false;
  ApbRequest r;
  r.write = write;
  r.addr = addr;
  r.wdata = wdata;
  r.strb = strb;
  r.done = [&](uint32_t data, bool error) {
    rdata = data;
    slverr = error;
    finished = true;
  };
  apb_post(side, r);
  char what[80];
  snprintf(what, sizeof what, "%s APB %s of 0x%03x", kSideName[side], write ? "write" : "read", addr);
  return run_until([&] { return finished; }, limit, what);
}

bool Bench::read(int side, uint32_t addr, uint32_t &value) {
  bool slverr = false;
  if (!access(side, false, addr, 0, 0, value, slverr)) return false;
  if (slverr) {
    char text[80];
    snprintf(text, sizeof text, "%s: read of 0x%03x ended with PSLVERR", kSideName[side], addr);
    fail(text);
  }
  return !failed_;
}

bool Bench::write(int side, uint32_t addr, uint32_t value) {
  uint32_t rdata = 0;
  bool slverr = false;
  if (!access(side, true, addr, value, 0xF, rdata, slverr)) return false;
  if (slverr) {
    char text[80];
    snprintf(text, sizeof text, "%s: write of 0x%03x ended with PSLVERR", kSideName[side], addr);
    fail(text);
    return false;
  }
  SideRegs &r = regs[side];
  if (addr == kRegLaneDisable) r.lane_disable = value & kAllLanes;
  if (addr == kRegTestFrames) r.test_frames = int(value & 0xFFFF);
  if (addr == kRegErrLimit) r.err_limit = int(value & 0xFFFF);
  if (addr == kRegTrainTimeout) r.train_timeout = int(value & 0xFFFFF);
  if (addr == kRegIrqEnable) r.irq_enable = value & 7;
  if (addr == kRegIrqStatus) counters[side].clear_irq(value & 7);

  // Keep the configuration history for the values an attempt or evaluation samples
  ConfigWrite w{addr, 0, access_start_[side], access_end_[side]};
  if (addr == kRegLaneDisable) w.value = r.lane_disable;
  if (addr == kRegTestFrames) w.value = uint32_t(r.test_frames);
  if (addr == kRegErrLimit) w.value = uint32_t(r.err_limit);
  if (addr == kRegTrainTimeout) w.value = uint32_t(r.train_timeout);
  if (addr == kRegLaneDisable || addr == kRegTestFrames || addr == kRegErrLimit ||
      addr == kRegTrainTimeout) {
    config_writes_[side].push_back(w);
  }
  return true;
}

void Bench::config_at(int side, uint32_t addr, uint64_t first, uint64_t last, uint32_t &all,
                      uint32_t &any, uint32_t &low, uint32_t &high) const {
  uint32_t settled = addr == kRegTestFrames     ? uint32_t(kTestFramesDefault)
                     : addr == kRegErrLimit     ? uint32_t(kErrLimitDefault)
                     : addr == kRegTrainTimeout ? uint32_t(kTrainTimeoutDefault)
                                                : 0u;
  std::vector<uint32_t> values;
  for (const ConfigWrite &w : config_writes_[side]) {
    if (w.addr != addr) continue;
    if (w.last < first) settled = w.value;
    else if (w.first <= last) values.push_back(w.value);
  }
  values.push_back(settled);
  all = ~0u;
  any = 0;
  low = ~0u;
  high = 0;
  for (uint32_t v : values) {
    all &= v;
    any |= v;
    low = std::min(low, v);
    high = std::max(high, v);
  }
}

bool Bench::write_refused(int side, uint32_t addr, uint32_t value) {
  uint32_t rdata = 0;
  bool slverr = false;
  if (!access(side, true, addr, value, 0xF, rdata, slverr)) return false;
  if (!slverr) {
    char text[100];
    snprintf(text, sizeof text, "%s: write of 0x%08x to 0x%03x was accepted, PSLVERR expected",
             kSideName[side], value, addr);
    fail(text);
  }
  return !failed_;
}

bool Bench::retrain(int side) {
  note("%s: software retrain", kSideName[side]);
  return write(side, kRegCtrl, 1);
}

// Resets

void Bench::link_reset(int side, int cycles) {
  note("%s: link reset for %d cycles", kSideName[side], cycles);
  link_reset_left_[side] = cycles;
}

void Bench::apb_reset_in_phase(int side, int phase, int apb_cycles, const ApbRequest &bus) {
  cut_phase_[side] = phase;
  cut_cycles_[side] = apb_cycles;
  cut_bus_[side] = bus;
}

void Bench::apb_reset(int side, int apb_cycles, const ApbRequest *first, const ApbRequest *bus) {
  note("%s: APB reset for %d APB cycles", kSideName[side], apb_cycles);
  apb_reset_left_[side] = apb_cycles;
  if (first) {
    apb_first_[side] = *first;
    apb_first_pending_[side] = true;
  }
  apb_bus_pending_[side] = bus != nullptr;
  if (bus) apb_bus_[side] = *bus;
  counters[side].reset_counters();
  regs[side] = SideRegs();

  // The defaults reach the register file through a synchronizer some cycles later
  uint64_t span = uint64_t(apb_cycles + 8) * uint64_t(cfg_.apb_period[side]) / kLinkPeriod + 8;
  const uint32_t defaults[][2] = {{kRegLaneDisable, 0},
                                  {kRegTestFrames, kTestFramesDefault},
                                  {kRegErrLimit, kErrLimitDefault},
                                  {kRegTrainTimeout, kTrainTimeoutDefault}};
  for (const auto &d : defaults) {
    config_writes_[side].push_back({d[0], d[1], cycle_, cycle_ + span});
  }
}

// Link cycle

void Bench::read_outputs(int s) {
  Vmh_lane_repair &t = *dut_[s];
  prev_tx_en_[s] = tx_en_[s];
  prev_link_up_[s] = out_link_up_[s];
  prev_rx_valid_[s] = out_rx_valid_[s];
  for (int l = 0; l < kLanes; l++) tx_data_[s][l] = lane_word(t.o_lane_tx_data, l);
  tx_en_[s] = uint32_t(t.o_lane_tx_en) & kAllLanes;
  out_link_up_[s] = t.o_link_up;
  out_rx_valid_[s] = t.o_rx_valid;
  bool irq_now = t.o_irq;
  if (irq_now != prev_irq_[s]) {
    irq_changed_[s] = cycle_;
    irq_changes_[s]++;
  }
  prev_irq_[s] = irq_now;
  for (int w = 0; w < 16; w++) rx_data_[s][w] = t.o_rx_data[w];
}

void Bench::link_edge() {
  uint64_t k = cycle_;
  for (int s = 0; s < kSides; s++) reset_sampled_[s] = !dut_[s]->i_lnk_rst_n;
  for (int s = 0; s < kSides; s++) dut_[s]->i_lnk_clk = 1;
  for (int s = 0; s < kSides; s++) dut_[s]->eval();
  if (!assertions_on_ && k >= kPowerOnReset && !cfg_.no_assert) {
    ctx_->assertOn(true);
    assertions_on_ = true;
  }
  for (int s = 0; s < kSides; s++) read_outputs(s);

  // Carry each transmitter's lanes to the far receiver
  for (int s = 0; s < kSides; s++) {
    phy_[s]->step(tx_data_[s], tx_en_[s]);
    Vmh_lane_repair &far = *dut_[1 - s];
    older_rx_ok_[1 - s] = prev_rx_ok_[1 - s];
    prev_rx_ok_[1 - s] = rx_ok_[1 - s];
    rx_ok_[1 - s] = phy_[s]->rx_ok() & kAllLanes;
    for (int l = 0; l < kLanes; l++) far.i_lane_rx_data[l] = phy_[s]->rx_data(l);
    far.i_lane_rx_ok = rx_ok_[1 - s];
  }

  // Drive the link layers and the link resets for this cycle
  for (int s = 0; s < kSides; s++) {
    Vmh_lane_repair &t = *dut_[s];
    bool was_reset = !t.i_lnk_rst_n;
    if (link_reset_left_[s] > 0) {
      link_reset_left_[s]--;
      t.i_lnk_rst_n = 0;
    } else if (was_reset) {
      t.i_lnk_rst_n = 1;
      link_reset_end_[s] = k;
      off_since_[s] = k;
      off_after_reset_[s] = true;
    }
    drive_link_layer(s);
  }

  // Follow and check both controllers
  for (int s = 0; s < kSides; s++) {
    check_outputs(s);
    follow_attempt(s);
    follow_wire(s);
  }
  for (int s = 0; s < kSides; s++) follow_data(s);
  for (int s = 0; s < kSides; s++) check_reactions(s);

  // Training state of both sides, when the case asks for a trace
  if (cfg_.trace_every > 0 && k % uint64_t(cfg_.trace_every) == 0) {
    for (int s = 0; s < kSides; s++) {
      if (!apb_idle(s)) continue;
      ApbRequest r;
      r.addr = kRegStatus;
      r.done = [this, s](uint32_t value, bool) {
        note("%s: STATUS 0x%08x, state %s, rx_ok 0x%05x", kSideName[s], value,
             state_name(int(value & 7)), rx_ok_[s]);
      };
      apb_post(s, r);
    }
  }

  // Link-up bound
  if (bound_armed_ && k > bound_limit_) {
    char text[160];
    snprintf(text, sizeof text, "link not up on both sides by t0 + T_UP = %llu + %llu",
             (unsigned long long)bound_t0_, (unsigned long long)(bound_limit_ - bound_t0_));
    fail(text);
  }

  for (int s = 0; s < kSides; s++) dut_[s]->i_lnk_clk = 0;
  for (int s = 0; s < kSides; s++) dut_[s]->eval();
}

void Bench::drive_link_layer(int s) {
  Vmh_lane_repair &t = *dut_[s];
  uint64_t k = cycle_;
  bool up = out_link_up_[s];
  t.i_link_en = link_en_[s];
  link_en_in_[s] = link_en_[s];
  if (!link_en_[s]) {
    link_en_low_[s] = k;
    off_link_en_high_[s] = false;
  }

  // Raise valid a few cycles after link-up and keep it while the link is up
  if (!up || !link_en_[s]) {
    tx_valid_[s] = false;
    raise_at_[s] = kNever;
    drop_valid_[s] = false;
  } else if (up && !prev_link_up_[s]) {
    std::uniform_int_distribution<int> wait(cfg_.raise_min, cfg_.raise_max);
    raise_at_[s] = k + uint64_t(wait(rng));
  }
  if (up && link_en_[s] && k >= raise_at_[s]) {
    tx_valid_[s] = true;
    raise_at_[s] = kNever;
  }
  if (drop_valid_[s] && tx_valid_[s]) {
    drop_valid_[s] = false;
    tx_valid_[s] = false;
    valid_drop_[s] = k;
    note("%s: link layer drops i_tx_valid", kSideName[s]);
    if (track_[s].tx_data) pending_[s].push_back({k + kReactionCycles, "i_tx_valid low"});
  }
  t.i_tx_valid = tx_valid_[s];

  // Send a new random word every valid cycle
  SentWord word;
  word.cycle = k;
  for (int w = 0; w < 16; w++) word.data[w] = uint32_t(rng());
  for (int w = 0; w < 16; w++) t.i_tx_data[w] = word.data[w];
  if (tx_valid_[s]) {
    if (queue_[s].empty() || queue_[s].back().cycle != k - 1) {
      uint64_t lost = 0;
      for (const SentWord &q : queue_[s]) lost += q.state == 1;
      if (lost) note("%s: %llu words sent to %s were never delivered", kSideName[s],
                     (unsigned long long)lost, kSideName[1 - s]);
      words_lost[1 - s] += lost;
      queue_[s].clear();
      tx_mode_first_[s] = k;
    }
    queue_[s].push_back(word);
  }
}

void Bench::check_outputs(int s) {
  char text[160];
  if (!out_rx_valid_[s]) {
    for (int w = 0; w < 16; w++) {
      if (rx_data_[s][w] != 0) {
        snprintf(text, sizeof text, "%s: o_rx_data word %d is 0x%08x while o_rx_valid is low",
                 kSideName[s], w, rx_data_[s][w]);
        fail(text);
        return;
      }
    }
  }
  for (int l = 0; l < kLanes; l++) {
    if (!((tx_en_[s] >> l) & 1) && tx_data_[s][l] != 0) {
      snprintf(text, sizeof text, "%s: lane %d sends 0x%08x with its enable low", kSideName[s], l,
               tx_data_[s][l]);
      fail(text);
      return;
    }
  }

  // Outputs are off from the first edge that samples the link reset
  if (reset_sampled_[s] && (tx_en_[s] || out_link_up_[s] || out_rx_valid_[s])) {
    snprintf(text, sizeof text, "%s: outputs active after an edge that sampled the link reset",
             kSideName[s]);
    fail(text);
  }
}

// Attempts, restarts and their causes

void Bench::follow_attempt(int s) {
  AttemptTrack &a = track_[s];
  uint64_t k = cycle_;
  if (reset_sampled_[s]) {
    if (a.on) {
      note("%s: attempt %llu abandoned by the link reset", kSideName[s],
           (unsigned long long)a.number);
      uint64_t number = a.number;
      a = AttemptTrack();
      a.number = number;
    }
    counters[s].reset_lanes();
    return;
  }
  if (!dut_[s]->i_lnk_rst_n) return;
  if (!a.on && tx_en_[s] != 0) {
    uint64_t run = k - off_since_[s];
    char text[160];
    if (run < uint64_t(kTxOffCycles)) {
      snprintf(text, sizeof text, "%s: transmitters off for %llu cycles, at least %d expected",
               kSideName[s], (unsigned long long)run, kTxOffCycles);
      fail(text);
    }
    if (!off_after_reset_[s] && off_link_en_high_[s] && run > uint64_t(kTxOffCycles + 4)) {
      snprintf(text, sizeof text,
               "%s: transmitters off for %llu cycles with i_link_en high, at most %d expected",
               kSideName[s], (unsigned long long)run, kTxOffCycles + 4);
      fail(text);
    }
    if (tx_en_[s] != kAllLanes) {
      snprintf(text, sizeof text, "%s: attempt starts on lanes 0x%05x, not on every lane",
               kSideName[s], tx_en_[s]);
      fail(text);
    }
    uint64_t number = a.number + 1;
    a = AttemptTrack();
    a.on = true;
    a.number = number;
    a.start = k;
    a.sod_base = phy_[s]->sod_tampered;

    // The attempt starts TX_LATENCY (2) cycles before the enables rise, and its
    // lock wait with the first of those cycles in which any lane is up
    if (older_rx_ok_[s]) {
      a.lock_start = k - 2;
    } else if (prev_rx_ok_[s]) {
      a.lock_start = k - 1;
    }
    a.timeout = regs[s].train_timeout;
    a.test_frames = regs[s].test_frames;
    attempts_seen[s]++;
    counters[s].attempt();
    frame_index_[s] = -1;
    frame_number_[s] = 0;
    for (int l = 0; l < kLanes; l++) prbs_[s][l] = prbs_seed(l);
    lane_down_seen_[s] = false;
    far_fall_seen_[s] = false;
    note("%s: attempt %llu starts after %llu cycles off", kSideName[s],
         (unsigned long long)number, (unsigned long long)run);
    if (attempts_seen[s] > uint64_t(cfg_.max_attempts)) {
      fail(std::string(kSideName[s]) + ": more attempts than the case allows (restart loop)");
    }
  } else if (a.on && tx_en_[s] == 0) {
    attempt_ended(s);
    off_since_[s] = k;
    off_link_en_high_[s] = link_en_[s];
    off_after_reset_[s] = false;
  }
  if (!a.on) return;

  // Lock wait, lane falls, receive data mode and link-up
  if (a.lock_start == kNever && rx_ok_[s] != 0) a.lock_start = k;
  a.ok_seen |= rx_ok_[s];
  uint32_t fell = prev_rx_ok_[s] & ~rx_ok_[s] & a.ok_seen;
  if (fell) {
    far_fall_[s] = k;
    far_fall_seen_[s] = true;
    a.lanes_fell |= fell;
  }
  if (a.rx_done && (select_lanes(a.rx_mask) & ~rx_ok_[s])) {
    if (!lane_down_seen_[s]) {
      lane_down_seen_[s] = true;
      lane_down_start_[s] = k;
      pending_[s].push_back({k + kReactionCycles, "a selected lane's i_lane_rx_ok low"});
    }
    lane_down_[s] = k;
  }
  if (out_link_up_[s] && !prev_link_up_[s]) on_link_up(s);
  if (out_link_up_[s] && !a.rx_done) {
    fail(std::string(kSideName[s]) + ": o_link_up without RX_DONE sent in this attempt");
  }
}

void Bench::attempt_ended(int s) {
  if (attempt_end_hook) attempt_end_hook(s);
  AttemptTrack &a = track_[s];
  uint64_t e = cycle_;
  a.on = false;
  a.end = e;
  const uint64_t window = 6;
  int reason = kFailNone;
  int alternative = -1;
  bool link_en_low = link_en_low_[s] + window >= e && link_en_low_[s] >= a.start;
  bool valid_low = valid_drop_[s] + window >= e && valid_drop_[s] >= a.start;
  bool retrained = retrain_issued_[s] != kNever && retrain_issued_[s] <= e;
  if (link_en_low || valid_low) {
    reason = kFailLinkEn;
  } else if (retrained) {
    reason = kFailRetrain;
    retrain_issued_[s] = kNever;
  } else if (lane_down_seen_[s] && lane_down_[s] + window >= e) {
    reason = kFailLaneDown;
  } else if (far_fall_seen_[s] && far_fall_[s] + window >= e) {
    reason = a.rx_done ? kFailLaneDown : kFailFarRestart;
    alternative = kFailLaneDown;
  } else if (a.lock_start != kNever &&
             e + 2 >= a.lock_start + uint64_t(a.timeout)) {
    reason = kFailTimeout;
  } else {
    reason = kFailFewLanes;
  }

  // Data-mode ends and failed attempts
  if (a.rx_data) {
    int cause = reason == kFailLinkEn ? kEndLinkEn : reason == kFailRetrain ? kEndRetrain
                                                                              : kEndLaneDown;
    if (reason == kFailTimeout || reason == kFailFewLanes) {
      fail(std::string(kSideName[s]) + ": receive data mode ended with no cause");
    }
    counters[s].end(cause);
    end_seen[s][cause]++;
    cover(valid_low && !link_en_low ? std::string("end_tx_valid") : "end_" + lower(end_name(cause)));
    note("%s: attempt %llu ends in data mode, cause %s", kSideName[s],
         (unsigned long long)a.number, end_name(cause));
    return;
  }
  if (reason == kFailFewLanes) {
    if (a.rx_done) {
      fail(std::string(kSideName[s]) + ": attempt ended after RX_DONE with no cause");
      return;
    }
    predict_now(s);
    if (a.prediction.link_certain()) {
      fail(std::string(kSideName[s]) + ": attempt ended with no cause although the model "
           "predicts enough good lanes: " + a.prediction.describe());
      return;
    }
    counters[s].evaluation(a.prediction.must_good, kAllLanes & ~a.prediction.must_bad, kAllLanes);
  }
  if (reason == kFailTimeout) {
    uint64_t reached = a.lock_start + uint64_t(a.timeout);
    note("%s: timeout reached in cycle %llu (lock wait from %llu, TRAIN_TIMEOUT %d), transmitters "
         "off from %llu",
         kSideName[s], (unsigned long long)reached, (unsigned long long)a.lock_start, a.timeout,
         (unsigned long long)e);
    if (e < reached + 1 || e > reached + kReactionCycles) {
      char text[160];
      snprintf(text, sizeof text, "%s: timeout restart with transmitters off from cycle %llu, "
               "expected in %llu..%llu",
               kSideName[s], (unsigned long long)e, (unsigned long long)(reached + 1),
               (unsigned long long)(reached + kReactionCycles));
      fail(text);
    }
  }
  counters[s].fail(reason);
  if (alternative != reason) counters[s].last_fail_alt = alternative;
  fail_seen[s][reason]++;
  cover("fail_" + lower(fail_name(reason)));
  note("%s: attempt %llu fails, cause %s", kSideName[s], (unsigned long long)a.number,
       fail_name(reason));
}

void Bench::check_reactions(int s) {
  uint64_t k = cycle_;
  bool active = out_link_up_[s] || out_rx_valid_[s] || tx_en_[s] != 0;

  // Causes present at the inputs in this cycle
  if (!link_en_in_[s] && link_en_low_any_[s] == kNever) link_en_low_any_[s] = k;
  if (link_en_in_[s]) link_en_low_any_[s] = kNever;
  if (retrain_done_[s] != kNever && retrain_done_[s] == k && track_[s].on) {
    pending_[s].push_back({k + kReactionCycles, "the retrain write"});
  }
  if (retrain_done_[s] != kNever && k > retrain_done_[s] + 8) {
    retrain_done_[s] = kNever;
    retrain_issued_[s] = kNever;
  }

  // Every output off by the deadline, and off while i_link_en stays low
  for (auto it = pending_[s].begin(); it != pending_[s].end();) {
    if (it->due == k) {
      if (active) {
        char text[200];
        snprintf(text, sizeof text,
                 "%s: %s in cycle %llu, yet in cycle %llu o_link_up %d o_rx_valid %d "
                 "o_lane_tx_en 0x%05x",
                 kSideName[s], it->cause.c_str(), (unsigned long long)(k - kReactionCycles),
                 (unsigned long long)k, int(out_link_up_[s]), int(out_rx_valid_[s]), tx_en_[s]);
        fail(text);
      }
      it = pending_[s].erase(it);
    } else if (it->due < k) {
      it = pending_[s].erase(it);
    } else {
      ++it;
    }
  }
  if (link_en_low_any_[s] != kNever && k >= link_en_low_any_[s] + kReactionCycles && active) {
    fail(std::string(kSideName[s]) + ": outputs active while i_link_en is held low");
  }
}

// Frames and data on each transmitter's lanes

void Bench::check_frame_word(int s, int lane, uint32_t word, int index) {
  char text[200];
  auto bad = [&](const char *what) {
    snprintf(text, sizeof text, "%s: lane %d frame %d word %d is 0x%08x: %s", kSideName[s], lane,
             frame_number_[s], index, word, what);
    fail(text);
  };
  switch (index) {
    case 0:
      if (word != kFrameMarker) bad("not FRAME_MARKER");
      break;
    case 1: {
      InfoState st = decode_state(word);
      if (!st.crc_ok) bad("bad CRC");
      if (st.lane != lane) bad("wrong lane number");
      if (st.frame != (frame_number_[s] & 15)) bad("wrong frame number");
      if ((word >> 8) & 0xFFF) bad("reserved STATE bits set");
      if (lane == 0) record_flags_[s] = st.flags;
      if (st.flags != record_flags_[s]) bad("flags differ between lanes");
      break;
    }
    case 2:
    case 3:
      if (!info_crc_ok(word)) bad("bad CRC");
      if ((word >> 28) != 0) bad("reserved mask bits set");
      if (decode_mask(word) & ~kAllLanes) bad("mask names a lane beyond LANES");
      break;
    default: {
      uint32_t expected = prbs_word(prbs_[s][lane]);
      prbs_[s][lane] = prbs_history(prbs_[s][lane], expected);
      if (word != expected) bad("not the PRBS-31 word");
      break;
    }
  }
}

// Check that the first TX_MAPPED of an attempt follows two consecutive valid far frames
// with RX_DONE. The vote start is bounded by the end of the lock wait, and the arrivals
// by the earliest and the latest lane, so the bounds hold for any deskew window.
void Bench::check_first_read(int s, uint64_t state_cycle) {
  int far = 1 - s;
  const AttemptTrack &a = track_[s];
  const PhyConfig &pc = phy_[far]->config();
  int early = 1 << 30, late = 0;
  for (int l = 0; l < kLanes; l++) {
    early = std::min(early, arrival_words(pc.skew[l]));
    late = std::max(late, arrival_words(pc.skew[l]));
  }
  char text[220];
  if (a.lock_start == kNever) {
    snprintf(text, sizeof text, "%s: TX_MAPPED in an attempt whose lock wait never started",
             kSideName[s]);
    fail(text);
    return;
  }
  uint64_t votes = a.lock_start + uint64_t(kLockWaitCycles);
  const std::deque<SentFrame> &frames = frames_sent_[far];
  for (size_t i = 1; i < frames.size(); i++) {
    const SentFrame &first = frames[i - 1], &second = frames[i];
    if (second.marker != first.marker + kFrameWords) continue;
    if (first.spoiled || second.spoiled || !((first.flags >> kFlagRxDone) & 1)) continue;
    if (first.flags != second.flags || first.rx_mask != second.rx_mask ||
        first.tx_mask != second.tx_mask) {
      continue;
    }
    bool after_lock_wait = first.marker + uint64_t(pc.delay + late + 5) >= votes;
    bool received = second.marker + uint64_t(3 + pc.delay + early) < state_cycle;
    if (after_lock_wait && received) return;
  }
  snprintf(text, sizeof text,
           "%s: TX_MAPPED sent in cycle %llu before two consecutive valid frames of %s with "
           "RX_DONE reached it after its lock wait (lock wait from %llu)",
           kSideName[s], (unsigned long long)state_cycle, kSideName[far],
           (unsigned long long)a.lock_start);
  fail(text);
}

void Bench::follow_wire(int s) {
  AttemptTrack &a = track_[s];
  uint64_t k = cycle_;
  if (!a.on) return;
  char text[200];

  // SOD in the cycle after the first valid cycle of link-up, then data on the selected lanes
  if (!a.tx_data && tx_mode_first_[s] + 1 == k && a.link_up) {
    uint32_t selected = select_lanes(a.tx_mask);
    for (int l = 0; l < kLanes; l++) {
      if (((selected >> l) & 1) && tx_data_[s][l] != kSodWord) {
        snprintf(text, sizeof text, "%s: lane %d sends 0x%08x where SOD was due", kSideName[s], l,
                 tx_data_[s][l]);
        fail(text);
        return;
      }
    }
    if (tx_en_[s] != selected) {
      snprintf(text, sizeof text, "%s: lanes 0x%05x on with SOD, selected lanes 0x%05x",
               kSideName[s], tx_en_[s], selected);
      fail(text);
      return;
    }
    a.tx_data = true;
    a.sod_cycle = k;
    a.sod_spoiled = int(phy_[s]->sod_tampered - a.sod_base);
    tx_map_[s] = tx_logical(a.tx_mask, kLanes);
    note("%s: SOD sent on lanes 0x%05x", kSideName[s], selected);
    return;
  }
  if (a.tx_data) {
    uint32_t selected = select_lanes(a.tx_mask);
    if (tx_en_[s] != selected && tx_en_[s] != 0 && prev_tx_en_[s] == selected &&
        (tx_en_[s] & ~selected)) {
      snprintf(text, sizeof text, "%s: lanes 0x%05x on in data mode, selected 0x%05x",
               kSideName[s], tx_en_[s], selected);
      fail(text);
    }
    return;
  }
  if (tx_en_[s] != kAllLanes) {
    if (tx_en_[s] & ~prev_tx_en_[s]) {
      snprintf(text, sizeof text, "%s: lanes 0x%05x on while sending frames", kSideName[s],
               tx_en_[s]);
      fail(text);
    }
    return;
  }

  // Frame words on every lane, and the record they carry
  frame_index_[s] = (frame_index_[s] + 1) % kFrameWords;
  int index = frame_index_[s];
  if (index == 0 && k != a.start) frame_number_[s]++;
  for (int l = 0; l < kLanes && !failed_; l++) check_frame_word(s, l, tx_data_[s][l], index);
  for (int l = 1; l < kLanes && index >= 2 && index <= 3; l++) {
    if (decode_mask(tx_data_[s][l]) != decode_mask(tx_data_[s][0])) {
      fail(std::string(kSideName[s]) + ": masks differ between lanes of one frame");
    }
  }
  int flags = record_flags_[s];
  if (index == 2) {
    uint32_t mask = decode_mask(tx_data_[s][0]);
    record_rx_mask_[s] = mask;
    bool done = (flags >> kFlagRxDone) & 1;
    if (!done && mask != 0) fail(std::string(kSideName[s]) + ": RX_MASK sent before RX_DONE");
    if (done && !a.rx_done) {
      a.rx_done = true;
      a.rx_done_cycle = k;
      a.rx_mask = mask;
      on_rx_done(s);
    } else if (done && mask != a.rx_mask) {
      fail(std::string(kSideName[s]) + ": RX_MASK changed after RX_DONE");
    }
  }
  if (index == 3) {
    uint32_t mask = decode_mask(tx_data_[s][0]);
    bool mapped = (flags >> kFlagTxMapped) & 1;
    if (!mapped && mask != 0) fail(std::string(kSideName[s]) + ": TX_MASK sent before TX_MAPPED");
    SentFrame frame;
    frame.marker = k - 3;
    frame.flags = flags;
    frame.rx_mask = record_rx_mask_[s];
    frame.tx_mask = mask;
    frame.spoiled = phy_[s]->info_spoiled(frame.marker);
    frames_sent_[s].push_back(frame);
    if (frames_sent_[s].size() > 256) frames_sent_[s].pop_front();
    if (mapped && !a.tx_mapped) {
      check_first_read(s, k - 2);
      a.tx_mapped = true;
      a.tx_mask = mask;
      const AttemptTrack &far = track_[1 - s];
      if (__builtin_popcount(mask) < kLogicalLanes) {
        fail(std::string(kSideName[s]) + ": TX_MAPPED with fewer than 16 lanes in the mask");
      } else if (far.rx_done && far.rx_mask != mask) {
        snprintf(text, sizeof text, "%s: applies transmit mask 0x%05x, %s sent receive mask 0x%05x",
                 kSideName[s], mask, kSideName[1 - s], far.rx_mask);
        fail(text);
      }
      note("%s: TX_MAPPED with mask 0x%05x", kSideName[s], mask);
    } else if (mapped && mask != a.tx_mask) {
      fail(std::string(kSideName[s]) + ": TX_MASK changed after TX_MAPPED");
    }
    if (((flags >> kFlagReady) & 1) && !a.ready_sent) {
      a.ready_sent = true;
      if ((flags & 3) != 3) fail(std::string(kSideName[s]) + ": READY without RX_DONE and TX_MAPPED");
      note("%s: READY", kSideName[s]);
    }
  }
}

void Bench::follow_data(int s) {
  int r = 1 - s;
  uint64_t k = cycle_;
  char text[220];
  AttemptTrack &tx = track_[s];
  AttemptTrack &rx = track_[r];

  // Words of the link layer two cycles ago, on the selected lanes
  for (SentWord &w : queue_[s]) {
    if (w.cycle + kTxLatency > k) break;
    if (w.state != 0 || w.cycle + kTxLatency != k) continue;
    uint32_t selected = select_lanes(tx.tx_mask);
    if (tx.on && tx.tx_data && tx_en_[s] == selected) {
      for (int p = 0; p < kLanes; p++) {
        int logical = tx_map_[s].empty() ? -1 : tx_map_[s][p];
        if (logical < 0) continue;
        if (tx_data_[s][p] != w.data[logical]) {
          snprintf(text, sizeof text,
                   "%s: lane %d sends 0x%08x, logical lane %d of the word of cycle %llu is 0x%08x",
                   kSideName[s], p, tx_data_[s][p], logical, (unsigned long long)w.cycle,
                   w.data[logical]);
          fail(text);
          return;
        }
      }
      w.state = 1;
    } else {
      w.state = 2;
      words_unsent[s]++;
    }
  }

  // Start of receive data mode: the first word of the far link layer's data mode
  if (out_rx_valid_[r] && !prev_rx_valid_[r]) {
    rx.rx_data = true;
    rx.rx_data_cycle = k;
    data_modes[r]++;
    while (!queue_[s].empty() && queue_[s].front().cycle < tx_mode_first_[s]) queue_[s].pop_front();
    if (queue_[s].empty() || queue_[s].front().state != 1) {
      fail(std::string(kSideName[r]) + ": receive data mode starts with no word sent by " +
           kSideName[s]);
      return;
    }
    int latency = int(k - queue_[s].front().cycle);
    rx.latency = latency;
    last_latency[r] = latency;
    predict_now(r);
    const Prediction &p = rx.prediction;
    note("%s: receive data mode, latency %d (model %d..%d)", kSideName[r], latency, p.latency_min,
         p.latency_max);
    if (latency < p.latency_min || latency > p.latency_max ||
        (expect_latency[r] >= 0 && latency != expect_latency[r])) {
      snprintf(text, sizeof text, "%s: latency %d, model %d..%d, case %d", kSideName[r], latency,
               p.latency_min, p.latency_max, expect_latency[r]);
      fail(text);
      return;
    }
    if (!tx.tx_data || tx_mode_first_[s] + 1 != tx.sod_cycle) {
      fail(std::string(kSideName[r]) + ": receive data mode without SOD sent in this attempt");
      return;
    }
    if (kLogicalLanes - tx.sod_spoiled == kSodVotes) {
      note("%s: SOD taken with %d of 16 SOD words intact", kSideName[r], kSodVotes);
      cover("sod_votes_9");
    }
  }

  // Every valid cycle carries the next word at the latency of the data mode
  if (out_rx_valid_[r]) {
    if (!queue_[s].empty() && queue_[s].front().state == 1) {
      SentWord &w = queue_[s].front();
      if (w.cycle + uint64_t(rx.latency) != k) {
        snprintf(text, sizeof text, "%s: receives the word of cycle %llu in cycle %llu, latency %d",
                 kSideName[r], (unsigned long long)w.cycle, (unsigned long long)k, rx.latency);
        fail(text);
        return;
      }
      std::vector<int> source = rx_source(rx.rx_mask);
      for (int i = 0; i < 16; i++) {
        bool tolerated = i < int(source.size()) && ((tolerate_lanes[r] >> source[i]) & 1);
        if (!tolerated && rx_data_[r][i] != w.data[i]) {
          snprintf(text, sizeof text,
                   "%s: word of cycle %llu, logical lane %d received as 0x%08x, sent 0x%08x",
                   kSideName[r], (unsigned long long)w.cycle, i, rx_data_[r][i], w.data[i]);
          fail(text);
          return;
        }
      }
      words_checked[r]++;
      queue_[s].pop_front();
    } else if (tx.on && tx.tx_data && (queue_[s].empty() || queue_[s].front().state == 0)) {
      fail(std::string(kSideName[r]) + ": o_rx_valid high with no word on the way from " +
           kSideName[s]);
      return;
    } else {
      tail_words[r]++;
    }
  }

  // End of receive data mode: words still on the way are lost
  if (!out_rx_valid_[r] && prev_rx_valid_[r]) {
    uint64_t lost = 0, first = 0, last = 0;
    for (SentWord &w : queue_[s]) {
      if (w.state != 1) continue;
      if (!lost) first = w.cycle;
      last = w.cycle;
      lost++;
      w.state = 3;
    }
    words_lost[r] += lost;
    note("%s: receive data mode ends, %llu words delivered in it; %llu words in flight lost "
         "(sent in cycles %llu..%llu); %llu words after the far transmitter stopped",
         kSideName[r], (unsigned long long)words_checked[r], (unsigned long long)lost,
         (unsigned long long)first, (unsigned long long)last, (unsigned long long)tail_words[r]);
  }
}

// Model checks at RX_DONE and link-up

DirectionView Bench::view(int receiver, uint64_t from, uint64_t to) const {
  const PhyConfig &pc = phy_[1 - receiver]->config();
  DirectionView v;
  v.lanes = kLanes;
  v.delay = pc.delay;
  v.disabled = regs[receiver].lane_disable;
  v.test_frames = track_[receiver].on ? track_[receiver].test_frames : regs[receiver].test_frames;
  v.err_limit = regs[receiver].err_limit;
  v.err_limit_max = v.err_limit;

  // LANE_DISABLE and ERR_LIMIT as the evaluation of this attempt samples them
  const AttemptTrack &a = track_[receiver];
  if (a.start == from && a.lock_start != kNever) {
    uint64_t first = evaluation_first(a.lock_start, a.test_frames);
    uint64_t last = evaluation_last(a.lock_start, a.test_frames);
    uint32_t all = 0, any = 0, low = 0, high = 0;
    config_at(receiver, kRegLaneDisable, first, last, all, any, low, high);
    v.disabled = all & kAllLanes;
    v.disabled_open = any & ~all & kAllLanes;
    config_at(receiver, kRegErrLimit, first, last, all, any, low, high);
    v.err_limit = int(low);
    v.err_limit_max = int(high);
  }

  // Every clean lane has locked by the end of the lock wait
  uint64_t locked_by = a.start == from && a.lock_start != kNever
                           ? a.lock_start + uint64_t(kLockWaitCycles)
                           : kNever;
  for (int l = 0; l < kLanes; l++) {
    LaneView &lv = v.lane[l];
    lv.skew = pc.skew[l];
    lv.source = pc.source[l];
    const LaneFault &f = pc.fault[l];
    if (f.kind == Fault::kNone || to < f.from || from >= f.until) continue;
    bool whole = from >= f.from && to < f.until;

    // A lane that dies after its lock and well before RX_DONE, so before the evaluation
    bool fell = f.kind == Fault::kDead && f.from >= locked_by && f.from + 16 < to && to < f.until;
    if (fell) {
      lv.kind = LaneView::kFell;
    } else if (!whole) {
      lv.kind = LaneView::kChanging;
    } else if (f.kind == Fault::kDead) {
      lv.kind = LaneView::kDead;
    } else if (f.kind == Fault::kBitErrors) {
      lv.kind = LaneView::kBitErrors;
      lv.rate = f.rate;
    } else {
      lv.kind = LaneView::kStuck;
    }
  }
  return v;
}

bool Bench::predict_now(int s) {
  AttemptTrack &a = track_[s];
  uint64_t to = a.rx_done ? a.rx_done_cycle : cycle_;
  DirectionView v = view(s, a.start, to);
  a.prediction = predict(v);
  a.predicted = true;
  a.err_limit_low = v.err_limit;
  a.err_limit_high = std::max(v.err_limit, v.err_limit_max);
  return true;
}

void Bench::on_rx_done(int s) {
  AttemptTrack &a = track_[s];
  predict_now(s);
  std::string error;
  note("%s: RX_DONE, receive mask 0x%05x", kSideName[s], a.rx_mask);
  if (__builtin_popcount(a.rx_mask) < kLogicalLanes) {
    fail(std::string(kSideName[s]) + ": RX_DONE with fewer than 16 good lanes");
  }
  if (!a.prediction.mask_allowed(a.rx_mask, error)) {
    fail(std::string(kSideName[s]) + ": " + error + "; model: " + a.prediction.describe());
  }
  counters[s].evaluation(a.rx_mask, a.rx_mask, kAllLanes);
}

void Bench::on_link_up(int s) {
  AttemptTrack &a = track_[s];
  uint64_t k = cycle_;
  a.link_up = true;
  a.link_up_cycle = k;
  link_ups[s]++;
  // TX_MAPPED, READY and link-up can fall within one frame, so only RX_DONE must
  // have been sent, and the far receive mask stands for the applied one
  const AttemptTrack &far = track_[1 - s];
  if (!far.rx_done) {
    fail(std::string(kSideName[s]) + ": o_link_up before the far side sent RX_DONE");
  } else if (!a.tx_mapped) {
    a.tx_mask = far.rx_mask;
  }
  if (bound_armed_) {
    note("%s: link up, %llu cycles after t0 (T_UP %llu)", kSideName[s],
         (unsigned long long)(k - bound_t0_), (unsigned long long)(bound_limit_ - bound_t0_));
    if (track_[0].link_up && track_[1].link_up) bound_armed_ = false;
  } else {
    note("%s: link up", kSideName[s]);
  }

  // Read back the masks while the attempt lasts
  uint64_t number = a.number;
  uint32_t rx_mask = a.rx_mask, tx_mask = a.tx_mask;
  ApbRequest rx;
  rx.addr = kRegRxMask;
  rx.done = [this, s, rx_mask](uint32_t value, bool error) {
    if (error || value != rx_mask) {
      char text[120];
      snprintf(text, sizeof text, "%s: RX_MASK reads 0x%05x%s, the lanes carried 0x%05x",
               kSideName[s], value, error ? " with PSLVERR" : "", rx_mask);
      fail(text);
    }
  };
  apb_post(s, rx);
  ApbRequest tx;
  tx.addr = kRegTxMask;
  tx.done = [this, s, tx_mask, number](uint32_t value, bool error) {
    if (track_[s].number != number || !track_[s].on) return;
    if (error || value != tx_mask) {
      char text[120];
      snprintf(text, sizeof text, "%s: TX_MASK reads 0x%05x%s, the lanes carried 0x%05x",
               kSideName[s], value, error ? " with PSLVERR" : "", tx_mask);
      fail(text);
    }
  };
  apb_post(s, tx);
}

void Bench::set_link_en(int side, bool on) {
  if (link_en_[side] != on) note("%s: i_link_en %d", kSideName[side], int(on));
  link_en_[side] = on;
}

void Bench::arm_link_up_bound(uint64_t t0) {
  int frames = std::max(regs[0].test_frames, regs[1].test_frames);
  int delay = std::max(phy_[0]->config().delay, phy_[1]->config().delay);
  bound_armed_ = true;
  bound_t0_ = t0;
  bound_limit_ = t0 + uint64_t(t_up(delay, frames));
  track_[0].link_up = track_[0].link_up && false;
  track_[1].link_up = track_[1].link_up && false;
  note("link-up bound armed: t0 %llu, T_UP %d", (unsigned long long)t0, t_up(delay, frames));
}

// Registers after a case

bool Bench::check_counters(int s) {
  struct Item {
    uint32_t addr;
    const char *name;
    uint64_t low, high;
  };
  const CounterModel &c = counters[s];
  Item items[] = {
      {kRegCntAttempts, "CNT_ATTEMPTS", c.attempts, c.attempts},
      {kRegCntFailed, "CNT_FAILED", c.failed, c.failed},
      {kRegCntTimeout, "CNT_TIMEOUT", c.timeouts, c.timeouts},
      {kRegCntEndLinkEn, "CNT_END_LINK_EN", c.end_link_en, c.end_link_en},
      {kRegCntEndLane, "CNT_END_LANE", c.end_lane, c.end_lane},
      {kRegCntEndRetrain, "CNT_END_RETRAIN", c.end_retrain, c.end_retrain},
      {kRegCntLanesBad, "CNT_LANES_BAD", c.lanes_bad_min, c.lanes_bad_max},
  };
  bool ok = true;
  for (const Item &item : items) {
    uint32_t value = 0;
    if (!read(s, item.addr, value)) return false;
    uint64_t low = std::min<uint64_t>(item.low, 0xFFFFFFFFu);
    uint64_t high = std::min<uint64_t>(item.high, 0xFFFFFFFFu);
    printf("    %s %-16s %u (model %llu..%llu)\n", kSideName[s], item.name, value,
           (unsigned long long)low, (unsigned long long)high);
    if (value < low || value > high) ok = false;
  }
  uint32_t status = 0, irq = 0;
  if (!read(s, kRegIrqStatus, irq) || !read(s, kRegStatus, status)) return false;
  int last_fail = int((status >> 16) & 7), last_end = int((status >> 20) & 3);
  printf("    %s IRQ_STATUS 0x%x (model 0x%x..0x%x), STATUS 0x%08x: state %s, LAST_FAIL %s, "
         "LAST_END %s\n",
         kSideName[s], irq, c.irq_min, c.irq_max, status, state_name(int(status & 7)),
         fail_name(last_fail), end_name(last_end));
  if ((irq & c.irq_min) != c.irq_min || (irq & ~c.irq_max)) ok = false;
  if (c.failed > 0) {
    if (last_fail != c.last_fail && last_fail != c.last_fail_alt) ok = false;
  }
  if (c.end_link_en + c.end_lane + c.end_retrain > 0 && last_end != c.last_end) ok = false;
  if (!ok) fail(std::string(kSideName[s]) + ": counters or status differ from the model");
  return ok;
}

bool Bench::check_lane_status(int s) {
  const AttemptTrack &a = track_[s];
  if (!a.rx_done) return true;
  const Prediction &p = a.prediction;
  char text[220];
  int phase_offset = -1;
  for (int l = 0; l < kLanes; l++) {
    uint32_t v = 0;
    if (!read(s, kRegLaneStatus + 4 * uint32_t(l), v)) return false;
    int locked = v & 1, reason = int((v >> 1) & 7), slip = int((v >> 4) & 31);
    int delay = int((v >> 9) & 7), phase = int((v >> 12) & 7), errors = int(v >> 16);
    const LanePrediction &lp = p.lane[l];
    bool good = (a.rx_mask >> l) & 1;
    printf("    %s lane %2d %-8s locked %d slip %2d delay %d phase %d errors %5d (model %s slip %d "
           "delay %d)\n",
           kSideName[s], l, reason_name(reason), locked, slip, delay, phase, errors,
           lp.certain() ? reason_name(__builtin_ctz(lp.allowed)) : "open", lp.slip, lp.delay);
    bool ok = lp.may_be(reason) && (reason == kGood) == good;
    if (!ok) {
      snprintf(text, sizeof text, "%s: lane %d reason %s, receive mask bit %d, model %s",
               kSideName[s], l, reason_name(reason), int(good), p.describe().c_str());
      fail(text);
      return false;
    }
    bool clean = view(s, a.start, a.rx_done_cycle).lane[l].kind == LaneView::kClean;
    if (reason == kGood || reason == kSkew || reason == kNumber || reason == kFrame ||
        (reason == kDisabled && clean)) {
      if (slip != lp.slip && clean) {
        snprintf(text, sizeof text, "%s: lane %d slip %d, model %d", kSideName[s], l, slip, lp.slip);
        fail(text);
        return false;
      }
    }
    if (reason == kSkew && (delay != 0 || errors != 0)) {
      snprintf(text, sizeof text, "%s: lane %d outside the window shows delay %d errors %d",
               kSideName[s], l, delay, errors);
      fail(text);
      return false;
    }
    if (good && (!locked || errors > a.err_limit_high)) {
      snprintf(text, sizeof text, "%s: good lane %d shows locked %d errors %d", kSideName[s], l,
               locked, errors);
      fail(text);
      return false;
    }
    if (good && clean && errors != 0) {
      snprintf(text, sizeof text, "%s: clean lane %d shows %d errors", kSideName[s], l, errors);
      fail(text);
      return false;
    }

    // Error count behind an ERRORS result, and on a window lane with bit errors in the test
    if (reason == kErrors && errors <= a.err_limit_low) {
      snprintf(text, sizeof text, "%s: lane %d reads ERRORS with %d errors, ERR_LIMIT %d sampled",
               kSideName[s], l, errors, a.err_limit_low);
      fail(text);
      return false;
    }
    bool in_window = reason == kGood || reason == kNumber || reason == kFrame || reason == kErrors;
    if (in_window && lp.errors_certain && errors == 0) {
      snprintf(text, sizeof text, "%s: lane %d with bit errors through the test shows no errors",
               kSideName[s], l);
      fail(text);
      return false;
    }
    if (good && lp.delay >= 0 && delay != lp.delay) {
      snprintf(text, sizeof text, "%s: lane %d delay %d, model %d", kSideName[s], l, delay,
               lp.delay);
      fail(text);
      return false;
    }
    if (reason != kGood) cover("reason_" + lower(reason_name(reason)));
    const PhyConfig &pc = phy_[1 - s]->config();
    const LaneFault &f = pc.fault[l];
    bool whole = f.from <= a.start && f.until > a.rx_done_cycle;
    if (!good && whole && f.kind == Fault::kDead) cover("fault_dead");
    if (!good && whole && f.kind == Fault::kStuck0) cover("fault_stuck0");
    if (!good && whole && f.kind == Fault::kStuck1) cover("fault_stuck1");
    if (!good && whole && f.kind == Fault::kBitErrors) cover("fault_biterr");
    if (reason == kNumber && pc.source[l] != l) cover("fault_swap");
    if (reason == kFrame && pc.skew[l] >= 256) cover("fault_late");
    if (good) {
      int offset = (phase - lp.arrival % 8 + 16) % 8;
      if (phase_offset < 0) phase_offset = offset;
      if (offset != phase_offset) {
        snprintf(text, sizeof text, "%s: lane %d marker phase %d does not follow its arrival %d",
                 kSideName[s], l, phase, lp.arrival);
        fail(text);
        return false;
      }
    }
  }
  return true;
}

bool Bench::check_final(bool lanes) {
  for (int s = 0; s < kSides; s++) {
    printf("  %s: %llu attempts, %llu link-ups, %llu data modes, %llu words checked, %llu lost in "
           "flight, %llu not sent, %llu after the far transmitter stopped\n",
           kSideName[s], (unsigned long long)attempts_seen[s], (unsigned long long)link_ups[s],
           (unsigned long long)data_modes[s], (unsigned long long)words_checked[s],
           (unsigned long long)words_lost[s], (unsigned long long)words_unsent[1 - s],
           (unsigned long long)tail_words[s]);
    if (words_checked[s] == 0) fail(std::string(kSideName[s]) + ": no word was checked");
  }
  for (int s = 0; s < kSides && !failed_; s++) {
    if (!run_until([&] { return apb_idle(s); }, 4000, "APB idle")) return false;
    printf("  %s registers\n", kSideName[s]);
    if (!check_counters(s)) return false;
    if (lanes && !check_lane_status(s)) return false;
  }

  // Both directions running on every spare at once
  bool spares_used = kSpares > 0;
  for (int s = 0; s < kSides; s++) {
    const AttemptTrack &a = track_[s];
    spares_used = spares_used && a.on && a.rx_data &&
                  __builtin_popcount(kAllLanes & ~a.rx_mask) == kSpares;
  }
  if (spares_used && !failed_) cover("spare_both_directions");
  return !failed_;
}

}  // namespace lane
