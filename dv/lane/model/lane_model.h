// Transaction-level model of the lane repair controller

#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace lane {

// Constants of the controller
constexpr int kLogicalLanes = 16;
constexpr int kFrameWords = 8;
constexpr uint32_t kFrameMarker = 0xB4F21C6Du;
constexpr uint32_t kSodWord = 0x5A0F96E1u;
constexpr int kFlagRxDone = 0;
constexpr int kFlagTxMapped = 1;
constexpr int kFlagReady = 2;
constexpr int kTxOffCycles = 128;
constexpr int kLockFrames = 4;
constexpr int kLockWaitCycles = 512;
constexpr int kDeskewWords = 5;
constexpr int kSodVotes = 9;
constexpr int kReactionCycles = 3;
constexpr int kDetectMax = 24;
constexpr int kTxLatency = 2;
constexpr int kRxLatency = 4;
constexpr int kTestFramesDefault = 128;
constexpr int kErrLimitDefault = 0;
constexpr int kTrainTimeoutDefault = 16384;
constexpr int kTestStartMax = 40;
constexpr int kEvaluationMax = 3;

enum Reason { kGood, kDisabled, kNoLock, kSkew, kFell, kNumber, kFrame, kErrors, kReasons };
enum FailReason {
  kFailNone,
  kFailFewLanes,
  kFailTimeout,
  kFailFarRestart,
  kFailLaneDown,
  kFailRetrain,
  kFailLinkEn
};
enum EndCause { kEndLinkEn, kEndLaneDown, kEndRetrain };
enum TrainState { kOff, kWaitEn, kLock, kTest, kExchange, kReady, kLinked, kData };

const char *reason_name(int reason);
const char *fail_name(int reason);
const char *end_name(int cause);
const char *state_name(int state);

// Frame contents
uint8_t crc8(uint32_t payload);
uint32_t info_word(uint32_t payload);
bool info_crc_ok(uint32_t word);
uint32_t prbs_seed(int lane);
uint32_t prbs_word(uint32_t history);
uint32_t prbs_history(uint32_t history, uint32_t word);

struct InfoState {
  bool crc_ok = false;
  int lane = 0;
  int frame = 0;
  int flags = 0;
};
InfoState decode_state(uint32_t word);
uint32_t decode_mask(uint32_t word);

// The frame a transmitter sends, word by word, for a reference stream
class FrameSource {
 public:
  explicit FrameSource(int lane);
  uint32_t next(int flags, uint32_t rx_mask, uint32_t tx_mask);

 private:
  int lane_;
  int word_ = 0;
  int frame_ = 0;
  uint32_t history_;
};

// How a receive lane looked during one attempt
struct LaneView {
  int skew = 0;
  int source = 0;
  enum Kind { kClean, kDead, kStuck, kBitErrors, kChanging, kFell } kind = kClean;
  double rate = 0.0;
};

// One direction as the receiver sees it in one attempt
struct DirectionView {
  int lanes = 18;
  int delay = 0;
  uint32_t disabled = 0;
  int test_frames = kTestFramesDefault;
  int err_limit = kErrLimitDefault;
  LaneView lane[20];

  // A configuration write whose cycle may fall on either side of the evaluation
  // leaves these lanes possibly DISABLED and ERR_LIMIT anywhere up to err_limit_max
  uint32_t disabled_open = 0;
  int err_limit_max = kErrLimitDefault;
};

// Allowed results of one lane, as a set of reasons (bit kGood for good)
struct LanePrediction {
  uint32_t allowed = 0;
  int slip = 0;
  int arrival = 0;
  int delay = -1;
  bool window = false;
  bool errors_certain = false;
  bool certain() const { return (allowed & (allowed - 1)) == 0; }
  bool may_be(int reason) const { return (allowed >> reason) & 1; }
};

struct Prediction {
  int lanes = 0;
  LanePrediction lane[20];
  uint32_t must_good = 0;
  uint32_t must_bad = 0;
  int good_min = 0;
  int good_max = 0;
  bool window_certain = true;
  bool order_checked = false;
  int latency_min = 0;
  int latency_max = 0;
  std::string why;

  bool link_certain() const { return good_min >= kLogicalLanes; }
  bool link_impossible() const { return good_max < kLogicalLanes; }
  bool mask_allowed(uint32_t mask, std::string &error) const;
  std::string describe() const;
};

Prediction predict(const DirectionView &view);

// Lane maps built from a receive mask
uint32_t select_lanes(uint32_t mask);
std::vector<int> rx_source(uint32_t mask);
std::vector<int> tx_logical(uint32_t mask, int lanes);

// Arrival of a lane in whole words after the PHY delay, and its aligner slip
int arrival_words(int skew);
int slip_of(int delay, int skew);

// End-to-end latency for a given latest arrival, and the link-up bound
int latency(int delay, int late_arrival);
int t_up(int delay, int test_frames);

// Cycles of the evaluation that samples LANE_DISABLE and ERR_LIMIT, for a lock
// wait from cycle s and the test length sampled at the attempt start, and the
// last cycle in which its RX_DONE reaches the RX_MASK word on the lanes
uint64_t evaluation_first(uint64_t lock_start, int test_frames);
uint64_t evaluation_last(uint64_t lock_start, int test_frames);
uint64_t rx_done_sent_last(uint64_t lock_start, int test_frames);

// Counters, interrupt status and last causes expected of one side
struct CounterModel {
  uint64_t attempts = 0;
  uint64_t failed = 0;
  uint64_t timeouts = 0;
  uint64_t end_link_en = 0;
  uint64_t end_lane = 0;
  uint64_t end_retrain = 0;
  uint64_t lanes_bad_min = 0;
  uint64_t lanes_bad_max = 0;
  uint32_t irq_min = 0;
  uint32_t irq_max = 0;
  int last_fail = kFailNone;
  int last_fail_alt = -1;
  int last_end = -1;
  uint32_t good_min = 0;
  uint32_t good_max = 0;
  bool evaluated = false;

  void reset_counters();
  void reset_lanes();
  void attempt();
  void fail(int reason);
  void end(int cause);
  void evaluation(uint32_t must_good, uint32_t may_good, uint32_t all);
  void clear_irq(uint32_t bits);
};

}  // namespace lane
