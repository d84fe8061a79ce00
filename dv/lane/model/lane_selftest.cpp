// Self-test of the lane model and the lane PHY model

#include <cstdio>
#include <algorithm>
#include <cstdlib>
#include <random>
#include <string>

#include "lane_model.h"
#include "lane_phy.h"

using namespace lane;

namespace {

int failures = 0;

void expect(bool ok, const std::string &what) {
  if (!ok) {
    printf("ERROR selftest: %s\n", what.c_str());
    failures++;
  }
}

// Byte-wise CRC-8, written apart from the bit-serial one of the model
uint8_t crc8_bytes(uint32_t payload) {
  static uint8_t table[256];
  static bool built = false;
  if (!built) {
    for (int i = 0; i < 256; i++) {
      uint8_t c = uint8_t(i);
      for (int b = 0; b < 8; b++) c = uint8_t((c & 0x80) ? (c << 1) ^ 0x07 : c << 1);
      table[i] = c;
    }
    built = true;
  }
  uint8_t crc = 0xFF;
  for (int shift = 16; shift >= 0; shift -= 8) crc = table[crc ^ ((payload >> shift) & 0xFF)];
  return crc;
}

void test_crc() {
  printf("crc: 100000 payloads against a byte-wise CRC-8\n");
  std::mt19937 rng(5);
  for (int i = 0; i < 100000; i++) {
    uint32_t payload = rng() & 0xFFFFFF;
    if (crc8(payload) != crc8_bytes(payload)) {
      expect(false, "crc8 differs from the byte-wise CRC-8");
      return;
    }
  }
  expect(!info_crc_ok(kFrameMarker), "FRAME_MARKER is a valid info word");
  expect(!info_crc_ok(kSodWord), "SOD_WORD is a valid info word");
  expect(info_word(0) == 0x0000002Bu, "STATE lane 0 frame 0 check value");
  expect(info_word(5u << 19 | 3u << 15 | 1u << 12) == 0x299000B3u, "STATE lane 5 check value");
  expect(info_word(0x3FFFF) == 0x03FFFFB2u, "RX_MASK 0x3FFFF check value");
  uint32_t word = info_word(0x123456);
  for (int b = 0; b < 32; b++) {
    expect(!info_crc_ok(word ^ (1u << b)), "a one-bit error escapes the CRC");
  }
}

void test_prbs() {
  printf("prbs: check values of lanes 0 and 1, recurrence over 64 words of every lane seed\n");
  const uint32_t check[2][4] = {{0x03800000u, 0x01F80000u, 0x00E38000u, 0x007FF800u},
                                {0x4B800000u, 0x21780000u, 0x12AB8000u, 0x087F7800u}};
  for (int lane = 0; lane < 2; lane++) {
    FrameSource source(lane);
    for (int w = 0; w < 8; w++) {
      uint32_t word = source.next(0, 0, 0);
      if (w >= 4) expect(word == check[lane][w - 4], "PRBS check value of lane " + std::to_string(lane));
    }
  }
  for (int lane = 0; lane < 20; lane++) {
    uint32_t seed = prbs_seed(lane);
    std::vector<int> bits;
    for (int k = 30; k >= 0; k--) bits.push_back((seed >> k) & 1);
    uint32_t history = seed;
    for (int w = 0; w < 64; w++) {
      uint32_t word = prbs_word(history);
      history = prbs_history(history, word);
      for (int b = 0; b < 32; b++) bits.push_back((word >> b) & 1);
    }
    for (size_t n = 31; n < bits.size(); n++) {
      if (bits[n] != (bits[n - 31] ^ bits[n - 28])) {
        expect(false, "PRBS bit breaks x^31 + x^28 + 1 on lane " + std::to_string(lane));
        break;
      }
    }
  }
}

// Aligner of the specification: {in_r, in_rr} shifted right by 32 - slip
struct Aligner {
  uint32_t in_r = 0, in_rr = 0;
  uint32_t step(uint32_t in, int slip) {
    in_rr = in_r;
    in_r = in;
    if (slip == 0) return in_r;
    uint64_t both = uint64_t(in_r) << 32 | in_rr;
    return uint32_t(both >> (32 - slip));
  }
};

void test_phy_alignment() {
  printf("phy: bit order, delay and skew on random lanes\n");
  std::mt19937 rng(11);
  for (int trial = 0; trial < 200; trial++) {
    PhyConfig cfg;
    cfg.lanes = 20;
    cfg.delay = int(rng() % 33);
    for (int l = 0; l < cfg.lanes; l++) {
      cfg.skew[l] = trial % 4 == 3 ? int(rng() % 400) : int(rng() % 128);
      cfg.detect[l] = int(rng() % 25);
    }
    LanePhy phy(cfg, rng());
    FrameSource source[20] = {FrameSource(0),  FrameSource(1),  FrameSource(2),  FrameSource(3),
                              FrameSource(4),  FrameSource(5),  FrameSource(6),  FrameSource(7),
                              FrameSource(8),  FrameSource(9),  FrameSource(10), FrameSource(11),
                              FrameSource(12), FrameSource(13), FrameSource(14), FrameSource(15),
                              FrameSource(16), FrameSource(17), FrameSource(18), FrameSource(19)};
    std::vector<uint32_t> sent[20];
    Aligner align[20];
    int start = 5, stop = 300;
    for (int cycle = 0; cycle < 400; cycle++) {
      uint32_t data[20] = {};
      uint32_t en = 0;
      if (cycle >= start && cycle < stop) {
        en = (1u << cfg.lanes) - 1;
        for (int l = 0; l < cfg.lanes; l++) {
          data[l] = source[l].next(1, 0xABCDE, 0x12345);
          sent[l].push_back(data[l]);
        }
      }
      phy.step(data, en);
      for (int l = 0; l < cfg.lanes; l++) {
        // Check the aligned word of the word that completed in this cycle
        uint32_t aligned = align[l].step(phy.rx_data(l), slip_of(cfg.delay, cfg.skew[l]));
        int index = cycle - start - cfg.delay - arrival_words(cfg.skew[l]);
        if (index >= 0 && index < int(sent[l].size()) && index < stop - start) {
          if (aligned != sent[l][index]) {
            char text[160];
            snprintf(text, sizeof text,
                     "lane %d delay %d skew %d: word %d aligned as %08x, sent %08x", l, cfg.delay,
                     cfg.skew[l], index, aligned, sent[l][index]);
            expect(false, text);
            return;
          }
        }
        bool ok = (phy.rx_ok() >> l) & 1;
        int since = cycle - cfg.delay - cfg.detect[l];
        expect(ok == (since >= start && since < stop), "rx_ok does not follow tx_en");
      }
    }
  }
}

void test_phy_faults() {
  printf("phy: dead, stuck, bit errors, swap, heal and tampering\n");
  PhyConfig cfg;
  cfg.lanes = 18;
  cfg.delay = 2;
  cfg.fault[1].kind = Fault::kDead;
  cfg.fault[2].kind = Fault::kStuck0;
  cfg.fault[3].kind = Fault::kStuck1;
  cfg.fault[4].kind = Fault::kBitErrors;
  cfg.fault[4].rate = 0.01;
  cfg.fault[5].kind = Fault::kDead;
  cfg.fault[5].until = 100;
  cfg.swap(6, 7);
  cfg.tamper.sod_lanes = 1u << 8;
  cfg.tamper.sod_attempts = 1;
  cfg.tamper.ready_lanes = 1u << 9;
  LanePhy phy(cfg, 3);
  FrameSource source[18] = {FrameSource(0),  FrameSource(1),  FrameSource(2),  FrameSource(3),
                            FrameSource(4),  FrameSource(5),  FrameSource(6),  FrameSource(7),
                            FrameSource(8),  FrameSource(9),  FrameSource(10), FrameSource(11),
                            FrameSource(12), FrameSource(13), FrameSource(14), FrameSource(15),
                            FrameSource(16), FrameSource(17)};
  uint32_t prev[18] = {}, prev2[18] = {}, prev3[18] = {};
  int flips = 0, ready_seen = 0, ready_bad = 0;
  for (int cycle = 0; cycle < 400; cycle++) {
    uint32_t data[18] = {};
    for (int l = 0; l < 18; l++) {
      data[l] = source[l].next(cycle >= 200 ? 4 : 0, 0, 0);
      if (cycle == 300) data[l] = kSodWord;
    }
    phy.step(data, (1u << 18) - 1);
    uint32_t ok = phy.rx_ok();
    if (cycle >= 2) {
      expect(!((ok >> 1) & 1) && phy.rx_data(1) == 0, "dead lane shows rx_ok or data");
      expect(((ok >> 2) & 1) && phy.rx_data(2) == 0, "stuck-at-0 lane is wrong");
      expect(((ok >> 3) & 1) && phy.rx_data(3) == 0xFFFFFFFFu, "stuck-at-1 lane is wrong");
      expect(((ok >> 5) & 1) == (cycle >= 100), "healed lane does not come back at cycle 100");
      expect(phy.rx_data(6) == prev2[7] && phy.rx_data(7) == prev2[6], "swapped lanes differ");
      if (cycle >= 100) expect(phy.rx_data(5) == prev2[5], "healed lane carries wrong data");
      if (phy.rx_data(4) != prev2[4]) flips++;
      if (cycle == 302) {
        expect(phy.rx_data(8) != kSodWord, "SOD on lane 8 not tampered");
        expect(phy.rx_data(10) == kSodWord, "SOD on lane 10 tampered");
      }
      InfoState s = decode_state(phy.rx_data(9));
      InfoState t = decode_state(prev2[9]);
      if (t.crc_ok && (t.flags & 4) && prev3[9] == kFrameMarker) {
        ready_seen++;
        if (!s.crc_ok) ready_bad++;
      }
    }
    for (int l = 0; l < 18; l++) {
      prev3[l] = prev2[l];
      prev2[l] = prev[l];
      prev[l] = data[l];
    }
  }
  expect(flips > 100, "bit-error lane shows too few errors");
  expect(ready_seen > 0 && ready_seen == ready_bad, "READY frame info words not all tampered");
  expect(phy.sod_tampered == 1, "SOD tampered more than once");
}

void test_model() {
  printf("model: lane results, windows, latency and the link-up bound\n");
  expect(t_up(32, 128) == 2016, "T_UP at D = 32 is not 2016");
  expect(latency(0, 0) == 6, "latency without skew is not 6");
  expect(select_lanes(0x3FFFD) == 0x1FFFD, "select_lanes");
  std::vector<int> src = rx_source(0x3FFFB);
  expect(src[0] == 0 && src[1] == 1 && src[2] == 3 && src[15] == 16, "rx_source");
  std::vector<int> logical = tx_logical(0x3FFFB, 18);
  expect(logical[2] == -1 && logical[3] == 2 && logical[16] == 15 && logical[17] == -1,
         "tx_logical");

  // Clean lanes with every skew
  DirectionView v;
  v.lanes = 18;
  v.delay = 8;
  for (int l = 0; l < 18; l++) v.lane[l].source = l;
  for (int l = 0; l < 18; l++) v.lane[l].skew = (l * 37) % 128;
  Prediction p = predict(v);
  expect(p.must_good == 0x3FFFF, "clean lanes not all good: " + p.describe());
  expect(p.latency_min == p.latency_max && p.latency_min == latency(8, 4), "clean latency");
  expect(p.lane[0].delay == 4 && p.lane[1].delay == 2, "delays of skewed lanes");

  // One dead lane, one swapped pair, a frame-late lane, a disabled lane
  v.lane[2].kind = LaneView::kDead;
  v.lane[5].source = 6;
  v.lane[6].source = 5;
  v.lane[9].skew = 256 + 10;
  v.disabled = 1u << 12;
  p = predict(v);
  expect(p.lane[2].allowed == 1u << kNoLock, "dead lane not NO_LOCK");
  expect(p.lane[5].allowed == 1u << kNumber && p.lane[6].allowed == 1u << kNumber,
         "swapped lanes not NUMBER");
  expect(p.lane[9].allowed == 1u << kFrame, "late lane not FRAME: " + p.describe());
  expect(p.lane[12].allowed == 1u << kDisabled, "disabled lane not DISABLED");
  expect(p.good_min == 13 && p.link_impossible(), "five bad lanes leave a link");

  // Three groups of lanes three words apart, which no window holds together
  DirectionView w;
  w.lanes = 18;
  for (int l = 0; l < 18; l++) w.lane[l].source = l;
  for (int l = 0; l < 2; l++) w.lane[l].skew = 6 * 32;
  for (int l = 2; l < 6; l++) w.lane[l].skew = 3 * 32;
  p = predict(w);
  expect(p.lane[0].allowed == 1u << kSkew && p.lane[2].allowed == 1u << kGood &&
             p.lane[9].allowed == 1u << kGood,
         "lanes outside the window not SKEW: " + p.describe());

  // A group six words late looks two words early, so it fails on FRAME
  for (int l = 2; l < 6; l++) w.lane[l].skew = 0;
  p = predict(w);
  expect(p.lane[0].allowed == 1u << kFrame, "lanes six words late not FRAME: " + p.describe());

  // Two groups four words apart, in both orders and at several bit offsets
  for (int offset : {0, 2, 9, 31}) {
    for (int low_first = 0; low_first < 2; low_first++) {
      DirectionView g;
      g.lanes = 18;
      int early = offset, late = offset == 0 ? 127 : offset + 127;
      for (int l = 0; l < 18; l++) {
        g.lane[l].source = l;
        g.lane[l].skew = (l < 9) == bool(low_first) ? early : late;
      }
      p = predict(g);
      char what[120];
      snprintf(what, sizeof what, "groups four words apart, offset %d, low lanes %s: ", offset,
               low_first ? "early" : "late");
      int early_lane = low_first ? 0 : 17, late_lane = low_first ? 17 : 0;
      expect(p.order_checked && p.must_good == 0x3FFFF && p.window_certain,
             what + p.describe());
      expect(p.lane[early_lane].delay == 4 && p.lane[late_lane].delay == 0,
             std::string(what) + "delays");
      expect(p.latency_min == p.latency_max &&
                 p.latency_min == latency(0, arrival_words(late)),
             std::string(what) + "latency");
    }
  }

  // A lane that locked and fell before the evaluation
  w.lane[3].kind = LaneView::kFell;
  p = predict(w);
  expect(p.lane[3].allowed == 1u << kFell, "fallen lane not FELL: " + p.describe());
  w.lane[3].kind = LaneView::kClean;

  // One lane five to seven words after lanes spread over five phases
  for (int words = 5; words <= 7; words++) {
    DirectionView o;
    o.lanes = 18;
    for (int l = 0; l < 18; l++) {
      o.lane[l].source = l;
      o.lane[l].skew = std::min(127, (l % 5) * 32);
    }
    o.lane[11].skew = 32 * words;
    p = predict(o);
    expect(p.lane[11].allowed == 1u << kSkew && p.must_good == (0x3FFFFu & ~(1u << 11)),
           "lane " + std::to_string(words) + " words late not SKEW: " + p.describe());
  }

  // Bit errors high and low
  w.lane[0].skew = w.lane[1].skew = 0;
  w.lane[4].kind = LaneView::kBitErrors;
  w.lane[4].rate = 0.01;
  w.lane[7].kind = LaneView::kBitErrors;
  w.lane[7].rate = 1e-6;
  p = predict(w);
  expect(!p.lane[4].may_be(kGood) && p.lane[4].may_be(kNoLock), "high error rate may pass");
  expect(p.lane[7].may_be(kGood) && p.lane[7].may_be(kErrors), "low error rate is decided");
  std::string error;
  expect(p.mask_allowed(0x3FFEF, error), "mask with the low-rate lane good refused: " + error);
  expect(p.mask_allowed(0x3FF6F, error), "mask with the low-rate lane bad refused: " + error);
  expect(!p.mask_allowed(0x3FFFF, error), "mask with the high-rate lane good accepted");

  // Configuration that a write may or may not have reached by the evaluation
  w.disabled_open = 1u << 9;
  w.err_limit_max = 0xFFFF;
  p = predict(w);
  expect(p.lane[9].may_be(kDisabled) && p.lane[9].may_be(kGood), "lane maybe disabled is decided");
  expect(p.lane[4].may_be(kGood), "high error rate fails for sure under an ERR_LIMIT up to 0xFFFF");
  w.disabled_open = 0;
  w.err_limit_max = 0;

  // Evaluation and RX_DONE on the lanes for a lock wait from cycle 1000
  expect(evaluation_first(1000, 128) == 1000 + 512 + 1024 - 1, "first evaluation cycle");
  expect(evaluation_last(1000, 128) == 1000 + 512 + 40 + 1024 + 3, "last evaluation cycle");
  expect(rx_done_sent_last(1000, 300) == 1000 + 512 + 40 + 2400 + 3 + 13, "last RX_DONE on the lanes");

  // Counter model
  CounterModel c;
  c.evaluation(0x3FFFB, 0x3FFFB, 0x3FFFF);
  c.evaluation(0x3FFF3, 0x3FFF3, 0x3FFFF);
  expect(c.lanes_bad_min == 2 && c.lanes_bad_max == 2, "CNT_LANES_BAD model");
}

}  // namespace

int main() {
  test_crc();
  test_prbs();
  test_phy_alignment();
  test_phy_faults();
  test_model();
  if (failures) {
    printf("ERROR selftest: %d checks failed\n", failures);
    return 1;
  }
  printf("PASS\n");
  return 0;
}
