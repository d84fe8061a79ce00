// Moosehead-D2D types and widths

package mh_pkg;

  // Flit geometry
  localparam int unsigned FLIT_BITS = 512;
  localparam int unsigned HDR_BITS = 32;
  localparam int unsigned BEAT_BITS = 64;
  localparam int unsigned FLIT_SLOTS = 7;
  localparam int unsigned PAYLOAD_BITS = FLIT_SLOTS * BEAT_BITS;
  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned BODY_BITS = HDR_BITS + PAYLOAD_BITS;

  // Fabric ports
  localparam int unsigned MSG_BEATS = 4;
  localparam int unsigned PORT_BITS = MSG_BEATS * BEAT_BITS;
  localparam int unsigned LEN_BITS = 2;
  localparam int unsigned KEEP_BITS = MSG_BEATS;
  localparam int unsigned CLASS_BITS = 3;
  localparam int unsigned CHANNELS = 2;
  localparam int unsigned CH_MSG = 0;
  localparam int unsigned CH_STR = 1;

  // Sequence numbers and replay
  localparam int unsigned SEQ_BITS = 6;
  localparam int unsigned REPLAY_DEPTH = 1 << SEQ_BITS;
  localparam int unsigned REPLAY_WINDOW = REPLAY_DEPTH - 1;

  // Buffers and credits
  localparam int unsigned XING_SLOTS = 4;
  localparam int unsigned XING_IDX_BITS = 4;
  localparam int unsigned TXQ_BEATS = 32;
  localparam int unsigned TXQ_CREDITS = TXQ_BEATS / MSG_BEATS;
  localparam int unsigned RX_BUF_BEATS = 256;
  localparam int unsigned RX_CREDITS = RX_BUF_BEATS / MSG_BEATS;
  localparam int unsigned RXO_MSGS = 8;
  localparam int unsigned RCRED_BITS = $clog2(RX_CREDITS + 1);
  localparam int unsigned LCRED_BITS = 4;
  localparam int unsigned NDROP_BITS = 2;
  localparam int unsigned CRET_BITS = 2;
  localparam int unsigned CRET_MAX = 3;

  // Ratios
  localparam int unsigned RATIO_BITS = 6;
  localparam int unsigned Q_MAX = 32;

  // Replay controls
  localparam int unsigned REPLAY_TIMEOUT_BITS = 16;
  localparam int unsigned REPLAY_LIMIT_BITS = 8;

  // Error and loss event widths
  localparam int unsigned PROTO_ERR_BITS = 2;
  localparam int unsigned LOST_MSG_BITS = 2 * CHANNELS;

  // Arbitration weights
  localparam int unsigned WEIGHT_BITS = 4;

  // APB
  localparam int unsigned APB_ADDR_BITS = 12;
  localparam int unsigned APB_DATA_BITS = 32;

  // Format codes
  localparam logic [5:0] FMT_NUL = 6'b111_111;
  localparam logic [5:0] FMT_INIT = 6'b111_110;

  // Stream end codes
  typedef enum logic [1:0] {
    SCODE_OPEN = 2'd0,
    SCODE_LAST = 2'd1,
    SCODE_NULL = 2'd2,
    SCODE_RSVD = 2'd3
  } mh_scode_e;

  // Flit header, word bits [31:0]
  typedef struct packed {
    mh_scode_e scode;
    logic [CRET_BITS-1:0] cred1;
    logic [CRET_BITS-1:0] cred0;
    logic [FLIT_SLOTS-1:0] ends;
    logic nak;
    logic [SEQ_BITS-1:0] ack;
    logic [SEQ_BITS-1:0] seq;
    logic [2:0] n0;
    logic [2:0] n1;
  } mh_hdr_t;

  // Flit body from the packer, with seq, ack and nak zero
  typedef struct packed {
    logic [FLIT_SLOTS-1:0][BEAT_BITS-1:0] beats;
    mh_hdr_t hdr;
  } mh_body_t;

  // Replayed header fields, kept in the replay buffer with the payload
  typedef struct packed {
    mh_scode_e scode;
    logic [CRET_BITS-1:0] cred1;
    logic [CRET_BITS-1:0] cred0;
    logic [FLIT_SLOTS-1:0] ends;
    logic [2:0] n0;
    logic [2:0] n1;
  } mh_rhdr_t;

  localparam int unsigned REPLAY_BITS = $bits(mh_rhdr_t) + PAYLOAD_BITS;

  // INIT payload, beat 0 of an INIT flit
  typedef struct packed {
    logic [BEAT_BITS-11:0] rsvd;
    logic cleaned;
    logic fresh;
    logic [1:0] rsvd_lo;
    logic [SEQ_BITS-1:0] exp_seq;
  } mh_init_t;

  // One message as carried through the crossings and queues
  typedef struct packed {
    logic [MSG_BEATS-1:0][BEAT_BITS-1:0] data;
    logic [LEN_BITS-1:0] len;
    logic last;
    logic nul;
  } mh_msg_t;

  // Transmit crossing slot, fabric to link. The output-register load and its class
  // time the receive half of the latency probe.
  typedef struct packed {
    logic [LCRED_BITS-1:0] rxo_cred_total;
    logic [NDROP_BITS-1:0] null_drop_total;
    logic out_load;
    logic [CLASS_BITS-1:0] out_class;
    logic valid;
    mh_msg_t msg;
  } mh_tx_slot_t;

  // Receive crossing slot, link to fabric
  typedef struct packed {
    logic [LCRED_BITS-1:0] txq_cred_total;
    logic ch_en;
    logic hold;
    logic valid;
    mh_msg_t msg;
  } mh_rx_slot_t;

  // Link states, reported in STATUS
  typedef enum logic [2:0] {
    LINK_DOWN = 3'd0,
    LINK_WAIT_UP = 3'd1,
    LINK_INIT = 3'd2,
    LINK_CLEANED = 3'd3,
    LINK_ACTIVE = 3'd4,
    LINK_RETRAIN = 3'd5
  } mh_link_state_e;

  // Check the ratio range, 1/4 to 1 with q up to Q_MAX. Lowest terms are checked in
  // mh_regs_file.
  function automatic logic ratio_in_range(input logic [RATIO_BITS-1:0] p,
                                          input logic [RATIO_BITS-1:0] q);
    return (p != '0) && (p <= q) && (q <= RATIO_BITS'(Q_MAX)) && ({p, 2'b00} >= {2'b00, q});
  endfunction

endpackage
