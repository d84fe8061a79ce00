// Register map of Moosehead-D2D

package mh_regs_pkg;

  import mh_pkg::*;

  localparam int unsigned REG_WORD_BITS = APB_ADDR_BITS - 2;

  // Byte offsets
  localparam logic [APB_ADDR_BITS-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_BITS-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_BITS-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_BITS-1:0] REG_WEIGHTS = 12'h00C;
  localparam logic [APB_ADDR_BITS-1:0] REG_LL_CLASS = 12'h010;
  localparam logic [APB_ADDR_BITS-1:0] REG_REPLAY_TIMEOUT = 12'h014;
  localparam logic [APB_ADDR_BITS-1:0] REG_REPLAY_LIMIT = 12'h018;
  localparam logic [APB_ADDR_BITS-1:0] REG_RATIO_SHADOW = 12'h020;
  localparam logic [APB_ADDR_BITS-1:0] REG_RATIO_APPLY = 12'h024;
  localparam logic [APB_ADDR_BITS-1:0] REG_RATIO_PENDING = 12'h028;
  localparam logic [APB_ADDR_BITS-1:0] REG_RATIO_ACTIVE = 12'h02C;
  localparam logic [APB_ADDR_BITS-1:0] REG_RATIO_ERR = 12'h030;
  localparam logic [APB_ADDR_BITS-1:0] REG_XING_LAT = 12'h034;
  localparam logic [APB_ADDR_BITS-1:0] REG_REM_CRED = 12'h038;
  localparam logic [APB_ADDR_BITS-1:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_BITS-1:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [APB_ADDR_BITS-1:0] REG_ERR_STATUS = 12'h048;
  localparam logic [APB_ADDR_BITS-1:0] REG_PROBE_CTRL = 12'h050;
  localparam logic [APB_ADDR_BITS-1:0] REG_PROBE_STATUS = 12'h054;
  localparam logic [APB_ADDR_BITS-1:0] REG_PROBE_TX = 12'h058;
  localparam logic [APB_ADDR_BITS-1:0] REG_PROBE_RX = 12'h05C;
  localparam logic [APB_ADDR_BITS-1:0] REG_CNT_BASE = 12'h100;

  // Event counters, one word each from REG_CNT_BASE
  typedef enum int unsigned {
    CNT_CRC_ERR,
    CNT_NAK_SENT,
    CNT_NAK_RCVD,
    CNT_REPLAY,
    CNT_REPLAYED_FLIT,
    CNT_TIMEOUT,
    CNT_RETRAIN,
    CNT_SYNC_ERR,
    CNT_PROTO_ERR,
    CNT_NULL_DROP,
    CNT_LOST_FLITS,
    CNT_LOST_MSG_MSG,
    CNT_LOST_MSG_STR,
    CNT_REPLAY_LIMIT,
    CNT_COUNT
  } mh_cnt_e;

  localparam int unsigned COUNTERS = CNT_COUNT;
  localparam int unsigned COUNT_BITS = 32;

  // Identification, "MH" and version 1.0
  localparam logic [APB_DATA_BITS-1:0] ID_VALUE = 32'h4D48_0100;

  // CTRL fields
  localparam int unsigned CTRL_LINK_EN = 0;
  localparam int unsigned CTRL_RETRAIN = 1;
  localparam int unsigned CTRL_CH_EN = 4;
  localparam int unsigned CTRL_LL_EN = 8;
  localparam logic [APB_DATA_BITS-1:0] CTRL_RW_MASK = 32'h0000_0131;

  // STATUS fields
  localparam int unsigned STATUS_LINK_STATE = 0;
  localparam int unsigned STATUS_PHY_UP = 4;
  localparam int unsigned STATUS_LOCKED = 5;
  localparam int unsigned STATUS_XING_RUN = 6;
  localparam int unsigned STATUS_RATIO_PEND = 7;

  // Ratio fields, shared by the shadow, pending and active ratio
  localparam int unsigned RATIO_P = 0;
  localparam int unsigned RATIO_Q = 8;
  localparam int unsigned RATIO_PEND_VALID = 31;

  // RATIO_ERR fields
  localparam int unsigned RATIO_ERR_INVALID = 0;
  localparam int unsigned RATIO_ERR_BUSY = 1;

  // Paired fields, message channel low, stream channel high
  localparam int unsigned WEIGHT_FIELD = 4;
  localparam int unsigned PAIR_FIELD = 8;
  localparam logic [APB_DATA_BITS-1:0] WEIGHTS_RW_MASK = 32'h0000_00FF;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IRQ_BITS = 4;
  localparam int unsigned IRQ_ERR = 0;
  localparam int unsigned IRQ_LINK_UP = 1;
  localparam int unsigned IRQ_LINK_DOWN = 2;
  localparam int unsigned IRQ_RATIO_DONE = 3;

  // ERR_STATUS bits
  localparam int unsigned ERR_BITS = 5;
  localparam int unsigned ERR_CRC = 0;
  localparam int unsigned ERR_PROTO = 1;
  localparam int unsigned ERR_SYNC = 2;
  localparam int unsigned ERR_REPLAY_LIMIT = 3;
  localparam int unsigned ERR_RATIO = 4;

  // Latency probe fields
  localparam int unsigned PROBE_STAMP_BITS = 16;
  localparam int unsigned PROBE_FRAC_BITS = 5;
  localparam int unsigned PROBE_TIME_BITS = PROBE_STAMP_BITS + PROBE_FRAC_BITS;
  localparam int unsigned PROBE_ARM = 0;
  localparam int unsigned PROBE_CHANNEL = 4;
  localparam int unsigned PROBE_CLASS = 8;
  localparam logic [APB_DATA_BITS-1:0] PROBE_CTRL_RW_MASK = 32'h0000_0710;
  localparam int unsigned PROBE_TX_DONE = 0;
  localparam int unsigned PROBE_RX_DONE = 1;

  // Reset values
  localparam logic [WEIGHT_BITS-1:0] WEIGHT_RESET = 4'd1;
  localparam logic [REPLAY_TIMEOUT_BITS-1:0] REPLAY_TIMEOUT_RESET = 16'd256;
  localparam logic [REPLAY_LIMIT_BITS-1:0] REPLAY_LIMIT_RESET = 8'd8;
  localparam logic [RATIO_BITS-1:0] RATIO_RESET = 6'd1;

  // Multiples of a small prime below 2**RATIO_BITS, one bit per value
  function automatic logic [(1<<RATIO_BITS)-1:0] multiples(int unsigned prime);
    logic [(1<<RATIO_BITS)-1:0] mask;
    mask = '0;
    for (int unsigned value = prime; value < (1 << RATIO_BITS); value += prime) begin
      mask[value] = 1'b1;
    end
    return mask;
  endfunction

endpackage
